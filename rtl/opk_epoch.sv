// ============================================================================
// opk_epoch.sv  Epoch-close triggers and device-read bracket
// ============================================================================

module opk_epoch
  import opk_pkg::*;
#(
    parameter opk_cfg_t Cfg = OpkCfgLarge,
    localparam int unsigned HeldW = $clog2(Cfg.hold_entries) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     dual_mode_i,
    input logic [    EpochLenW-1:0] epoch_len_i,
    input logic [Cfg.ret_lanes-1:0] lead_ret_i,

    // Buffer events and state
    input logic [HeldW-1:0] held_count_i,
    input logic             device_write_i,
    input logic             ack_enter_i,
    input logic             released_done_i,

    // Sequence engine and classifier
    input logic hold_release_i,
    input logic hold_discard_i,
    input logic settled_i,
    input logic mismatch_i,
    input logic halt_i,
    input logic resume_i,
    input logic safe_i,

    // Device read at the head of the read channel
    input  logic dev_request_i,
    input  logic dev_take_i,
    input  logic dev_done_i,
    output logic dev_release_o,
    output logic dev_issue_o,
    output logic dev_drop_o,
    output logic dev_busy_o,

    output logic close_req_o,
    output logic safe_req_o,
    output logic watchdog_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  // A trigger reaches the leading core as a halt 4 cycles later (close
  // request, manager, engine), and the halt lets 16 instructions complete
  localparam int unsigned MarkToHalt = 4;
  localparam int unsigned HaltRetires = 16;

  // Retires that can still follow a close request: the 16 instructions plus
  // every lane for 8 cycles, twice the halt latency. The lanes less one are
  // added because two lanes can step past the threshold in one cycle.
  localparam int unsigned RequestCycles = 8;
  localparam int unsigned EpochMargin = HaltRetires + RequestCycles * Cfg.ret_lanes
                                      + Cfg.ret_lanes - 1;
  localparam int unsigned IdleLimit = 64;

  // Cycles from the halt of a close to its checkpoint. A device-read bracket
  // can drain 32 released writes to one word, each after the response of the
  // one before, which takes about 1,400 cycles at 40 cycles of chip latency,
  // so the rollback watchdog of 400 would end a legal close.
  localparam int unsigned CloseWatchdog = 3000;

  // Stores that can still need an entry once the mark is reached, one per
  // cycle: those handed over by the leading core from S + 2 cycles before the
  // mark until the halt reaches it, the two retired stores a core may hold
  // back and the 16 instructions
  localparam int unsigned VoterCycles = 2;
  localparam int unsigned CoreHeldStores = 2;
  localparam int unsigned StoresAfterMark = MaxStagger + VoterCycles + MarkToHalt + 1
                                          + CoreHeldStores + HaltRetires;

  localparam int unsigned RetCountW = EpochLenW + 1;
  localparam int unsigned IdleW = $clog2(IdleLimit + 1);
  localparam int unsigned LaneCountW = $clog2(Cfg.ret_lanes + 1);
  localparam int unsigned WatchW = $clog2(CloseWatchdog + 1);

  localparam logic [HeldW-1:0] HighWater = HeldW'(Cfg.hold_high_water);
  localparam logic [RetCountW-1:0] Margin = RetCountW'(EpochMargin);
  localparam logic [IdleW-1:0] IdleLast = IdleW'(IdleLimit);

  // The count starts in the cycle after the halt and the request is
  // registered, so the request rises exactly CloseWatchdog cycles after it
  localparam logic [WatchW-1:0] WatchLast = WatchW'(CloseWatchdog - 2);

  typedef enum logic [2:0] {
    DevIdle  = 3'd0,
    DevWait  = 3'd1,
    DevDrain = 3'd2,
    DevIssue = 3'd3,
    DevOut   = 3'd4,
    DevClose = 3'd5
  } dev_state_e;

  // ==========================================================================
  // Epoch length
  // ==========================================================================

  logic [ RetCountW-1:0] ret_count_q;
  logic [ RetCountW-1:0] ret_count_d;
  logic [LaneCountW-1:0] ret_lanes;
  logic                  epoch_end;

  always_comb begin
    ret_lanes = '0;
    for (int l = 0; l < Cfg.ret_lanes; l++) begin
      ret_lanes += LaneCountW'(lead_ret_i[l]);
    end
  end

  assign epoch_end = hold_release_i || hold_discard_i || !dual_mode_i;

  always_comb begin
    ret_count_d = ret_count_q + RetCountW'(ret_lanes);
    if (ret_count_d < ret_count_q) begin
      ret_count_d = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_count_q <= '0;
    end else if (epoch_end) begin
      if (ret_count_q != '0) begin
        ret_count_q <= '0;
      end
    end else if (ret_lanes != '0) begin
      ret_count_q <= ret_count_d;
    end
  end

  // ==========================================================================
  // Idle retire cycles
  // ==========================================================================

  logic [IdleW-1:0] idle_q;
  logic             idle_run;

  assign idle_run = dual_mode_i && (ret_lanes == '0) && (held_count_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
    end else if (!idle_run || epoch_end) begin
      if (idle_q != '0) begin
        idle_q <= '0;
      end
    end else if (idle_q != IdleLast) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // ==========================================================================
  // Halt of the pair
  // ==========================================================================

  // Open from a halt sent to the pair until its checkpoint, resume or
  // rollback. The cores stand in reset after a rollback and need no resume.
  logic halt_open_q;
  logic halt_open_d;
  logic flag_load;

  assign halt_open_d = !(resume_i || hold_release_i || hold_discard_i || !dual_mode_i)
                    && (halt_open_q || halt_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_open_q <= 1'b0;
    end else if (flag_load) begin
      halt_open_q <= halt_open_d;
    end
  end

  // ==========================================================================
  // Device-read bracket
  // ==========================================================================

  // A slot decided in the cycle of a check may still turn into a mismatch,
  // so the release needs settled and no mismatch over two cycles
  dev_state_e dev_state_q;
  dev_state_e dev_state_d;
  logic       settled_q;
  logic       mismatch_q;
  logic       clear_ok;
  logic       safe_window;
  logic       safe_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q  <= 1'b0;
      mismatch_q <= 1'b0;
    end else if (flag_load) begin
      settled_q  <= settled_i;
      mismatch_q <= mismatch_i;
    end
  end

  // The safe state releases nothing, so a read still held is never issued
  assign clear_ok = settled_i && settled_q && !mismatch_i && !mismatch_q && !safe_i;

  // The classifier pulses a mismatch once per rollback, and the discard
  // follows only after the stop step. Until then the epoch is lost: a held
  // device read is dropped, because the outstanding read would keep the stop
  // step from ending, and nothing of the epoch is released or closed.
  logic lost_q;
  logic lost_d;
  logic lost;

  assign lost_d = !(hold_discard_i || !dual_mode_i) && (lost_q || mismatch_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= 1'b0;
    end else if (flag_load) begin
      lost_q <= lost_d;
    end
  end

  assign lost = (mismatch_i && dual_mode_i) || lost_q;

  logic dev_entry;

  assign dev_entry = (dev_state_q == DevIdle) && dev_request_i;

  always_comb begin
    dev_state_d = dev_state_q;
    case (dev_state_q)
      DevIdle: begin
        if (dev_entry) begin
          dev_state_d = DevWait;
        end
      end
      DevWait: begin
        if (hold_discard_i || lost) begin
          dev_state_d = DevIdle;
        end else if (clear_ok) begin
          dev_state_d = DevDrain;
        end
      end
      DevDrain: begin
        if (hold_discard_i) begin
          dev_state_d = DevIdle;
        end else if (released_done_i) begin
          dev_state_d = DevIssue;
        end
      end
      DevIssue: begin
        if (dev_take_i) begin
          dev_state_d = DevOut;
        end
      end
      DevOut: begin
        if (dev_done_i) begin
          dev_state_d = DevClose;
        end
      end
      DevClose: begin
        if (hold_release_i || hold_discard_i) begin
          dev_state_d = DevIdle;
        end
      end
      default: dev_state_d = DevIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dev_state_q <= DevIdle;
    end else if (flag_load) begin
      dev_state_q <= dev_state_d;
    end
  end

  // The read never went out, so a rollback drops it and the replay asks again
  assign dev_drop_o = ((dev_state_q == DevWait) && (hold_discard_i || lost))
                   || ((dev_state_q == DevDrain) && hold_discard_i);
  assign dev_release_o = (dev_state_q == DevWait) && !hold_discard_i && !lost && clear_ok;
  // The read goes out only once the halt of its close has been sent. Its data
  // then reaches each core after the halt, so the halt lands at the read's
  // retire boundary whenever the close command was taken. The halt of the
  // safe state opens no read, because that state starts no new transaction,
  // but a read already shown on the master stays until it is taken.
  logic dev_shown_q;
  logic dev_shown_d;

  assign dev_issue_o = (dev_state_q == DevIssue) && (dev_shown_q || (halt_open_q && !safe_i));
  assign dev_shown_d = dev_issue_o && !dev_take_i;
  assign dev_busy_o = (dev_state_q != DevIdle) && (dev_state_q != DevClose);

  // From the release to the close the read cannot be replayed
  assign safe_window = (dev_state_q == DevDrain) || (dev_state_q == DevIssue)
                    || (dev_state_q == DevOut) || (dev_state_q == DevClose);

  logic safe_sent_d;
  logic safe_req_d;

  assign safe_req_d  = safe_window && mismatch_i && !safe_sent_q;
  assign safe_sent_d = safe_window && (mismatch_i || safe_sent_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      safe_sent_q <= 1'b0;
      safe_req_o  <= 1'b0;
      dev_shown_q <= 1'b0;
    end else if (flag_load) begin
      safe_req_o  <= safe_req_d;
      safe_sent_q <= safe_sent_d;
      dev_shown_q <= dev_shown_d;
    end
  end

  // ==========================================================================
  // Close request
  // ==========================================================================

  logic trigger_length;
  logic trigger_high_water;
  logic trigger_event;
  logic trigger_idle;
  logic trigger_device;
  logic trigger;

  assign trigger_length     = (ret_count_d != '0) && ((ret_count_d + Margin) >= RetCountW'(epoch_len_i));
  assign trigger_high_water = held_count_i >= HighWater;
  assign trigger_event = device_write_i || ack_enter_i;
  assign trigger_idle = idle_q == IdleLast;

  // The close is requested as the read enters the bracket, so the halt
  // meets the leading core while its read is out and lands at the read's
  // retire boundary. The request stands until the bracket is left.
  assign trigger_device = dev_entry || dev_busy_o;

  assign trigger = trigger_length || trigger_high_water || trigger_event || trigger_idle
                || trigger_device;

  logic close_req_d;

  assign close_req_d = !(epoch_end || lost) && (close_req_o || trigger);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_req_o <= 1'b0;
    end else if (flag_load) begin
      close_req_o <= close_req_d;
    end
  end

  // ==========================================================================
  // Close watchdog
  // ==========================================================================

  logic [WatchW-1:0] watch_q;
  logic              watch_run;
  logic              watch_fired_q;

  assign watch_run = dual_mode_i && halt_open_q && !lost && !safe_i && !watch_fired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= '0;
    end else if (!watch_run) begin
      if (watch_q != '0) begin
        watch_q <= '0;
      end
    end else if (watch_q != WatchLast) begin
      watch_q <= watch_q + 1'b1;
    end
  end

  // One expiry per halt. The safe state that it requests is sticky.
  logic watch_expired;
  logic watch_fired_d;

  assign watch_expired = watch_run && (watch_q == WatchLast);
  assign watch_fired_d = watch_expired || (halt_open_q && watch_fired_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_fired_q <= 1'b0;
      watchdog_o    <= 1'b0;
    end else if (flag_load) begin
      watchdog_o    <= watch_expired;
      watch_fired_q <= watch_fired_d;
    end
  end

  // ==========================================================================
  // Flag enable
  // ==========================================================================

  // The single-bit flags and the bracket state share one enable, high only
  // when one of them changes, so that they sit behind one clock gate
  assign flag_load = (halt_open_d != halt_open_q) || (settled_i != settled_q)
                  || (mismatch_i != mismatch_q) || (lost_d != lost_q)
                  || (dev_state_d != dev_state_q) || (safe_req_d != safe_req_o)
                  || (safe_sent_d != safe_sent_q) || (close_req_d != close_req_o)
                  || (watch_expired != watchdog_o) || (watch_fired_d != watch_fired_q)
                  || (dev_shown_d != dev_shown_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset synchronously, which is intended here
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Cfg.hold_high_water + StoresAfterMark <= Cfg.hold_entries)
    else $fatal(1, "opk_epoch: high-water mark leaves no room for the stores before the halt");
  end

  a_release_discard :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(hold_release_i && hold_discard_i));

  // A close never lands while the bracket holds the read back or has it out
  a_close_outside_bracket :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_release_i |-> !dev_busy_o);

  a_take_when_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dev_take_i |-> dev_issue_o);

  a_done_when_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dev_done_i && dual_mode_i |-> dev_state_q == DevOut);

  // The close covers the device read from its entry until the bracket ends
  a_device_close_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dev_entry || dev_busy_o) && !epoch_end && !lost |=> close_req_o);

  // A lost epoch releases nothing and asks for no close
  a_lost_no_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lost |-> !dev_release_o);

  a_safe_no_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_i |-> !dev_release_o);

  a_lost_no_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lost |=> !close_req_o);

  a_safe_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_req_o |=> !safe_req_o);

  // A bracket ends at its close or rollback, so a device read never stays
  // held, out or waiting for its close outside dual mode
  a_bracket_in_dual :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dual_mode_i |-> dev_state_q == DevIdle);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
