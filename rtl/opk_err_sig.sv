// ============================================================================
// opk_err_sig.sv  Error pair, fault-code FIFO and voter self test
// ============================================================================

`include "opk_typedef.svh"

module opk_err_sig
  import opk_pkg::*;
#(
    parameter opk_cfg_t Cfg = OpkCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input logic [NumFaultKinds-1:0] signal_mask_i,
    input logic [SelfTestRateW-1:0] self_test_rate_i,

    // Events from the fault classifier
    input logic                           fault_valid_i,
    input opk_fault_code_t                fault_code_i,
    input logic            [CounterW-1:0] class_lost_i,
    input logic                           safe_req_i,
    input logic                           parity_error_i,

    // Chip side
    output logic            err_p_o,
    output logic            err_n_o,
    output logic            fcu_valid_o,
    input  logic            fcu_ready_i,
    output opk_fault_code_t fcu_code_o,
    output logic            safe_state_o,
    output logic            safe_vote_o,

    // Fault status and loss count toward the registers
    output logic [NumFaultKinds-1:0] fault_set_o,
    output logic [     CounterW-1:0] fault_lost_o,

    // Voter self test
    output opk_st_req_t   [NumLanes-1:0] st_req_o,
    input  opk_vote_rpt_t [NumLanes-1:0] st_rpt_i,
    output logic                         st_fail_o,

    // Walk position and passed positions per lane toward the registers
    output logic [NumLanes-1:0][ CoreIdxW-1:0] st_core_o,
    output logic [NumLanes-1:0][FirstBitW-1:0] st_bit_o,
    output logic [NumLanes-1:0][ CounterW-1:0] st_passed_o
);

  `OPK_TYPEDEF_ALL(Cfg)

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoIdxW = $clog2(FifoDepth);
  localparam int unsigned FifoPtrW = FifoIdxW + 1;

  localparam int unsigned RetRecW = $bits(opk_ret_lane_t);
  localparam int unsigned AxRecW = $bits(opk_ax_t);
  localparam int unsigned WRecW = $bits(opk_w_t);
  localparam int unsigned IackRecW = $bits(opk_iack_t);

  // Width of the record that one voter lane compares
  function automatic int unsigned record_width(input opk_lane_e lane);
    case (lane)
      OPK_LANE_RET0, OPK_LANE_RET1: return RetRecW;
      OPK_LANE_AW, OPK_LANE_AR:     return AxRecW;
      OPK_LANE_W:                   return WRecW;
      default:                      return IackRecW;
    endcase
  endfunction

  localparam opk_fault_code_t OverflowCode = '{
      kind: OPK_FAULT_OVERFLOW,
      core: OpkCoreNone,
      lane: '0,
      first_bit: '0
  };

  localparam opk_fault_code_t ParityCode = '{
      kind: OPK_FAULT_CFG_PARITY,
      core: OpkCoreNone,
      lane: '0,
      first_bit: '0
  };

  typedef logic [FifoPtrW-1:0] ptr_t;

  // ==========================================================================
  // Self test
  // ==========================================================================

  logic                               safe_q;
  logic                               test_enable;
  logic [NumLanes-1:0]                test_miss;
  logic [NumLanes-1:0][ CoreIdxW-1:0] test_core;
  logic [NumLanes-1:0][FirstBitW-1:0] test_bit;
  logic [NumLanes-1:0]                lane_request;
  logic [NumLanes-1:0]                lane_timing;
  logic                               walk_clk;
  logic                               timer_clk;
  logic                               err_clk;

  assign test_enable = (self_test_rate_i != '0) && !safe_q;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    if (opk_lane_present(Cfg, l)) begin : g_present
      localparam int unsigned Width = record_width(opk_lane_e'(l));
      localparam logic [FirstBitW-1:0] LastBit = FirstBitW'(Width - 1);

      logic                     request_q;
      logic [     CoreIdxW-1:0] core_q;
      logic [    FirstBitW-1:0] bit_q;
      logic [SelfTestRateW-1:0] timer_q;
      logic [     CounterW-1:0] passed_q;
      logic                     tested;
      logic                     served;
      logic                     raise;

      // A voter serves a held request in every idle cycle until its report
      // returns, so only the passing report that names the current bit
      // counts as service. Repeats of the previous position are checked
      // like any other report.
      assign tested = st_rpt_i[l].valid && st_rpt_i[l].self_test;
      assign served = tested && st_rpt_i[l].self_test_ok && request_q
                   && (st_rpt_i[l].first_bit == bit_q);
      assign raise  = test_enable && !request_q
                   && ({1'b0, timer_q} + 1'b1 >= {1'b0, self_test_rate_i});

      // Tests still in flight when the safe state is entered would repeat the
      // miss that caused it, so their reports are not checked
      assign test_miss[l] = tested && !st_rpt_i[l].self_test_ok && !safe_q;

      // Request after the rate in cycles without one
      always_ff @(posedge walk_clk or negedge rst_ni) begin
        if (!rst_ni) begin
          request_q <= 1'b0;
        end else if (!test_enable || served || raise) begin
          request_q <= test_enable && !served;
        end
      end

      always_ff @(posedge timer_clk or negedge rst_ni) begin
        if (!rst_ni) begin
          timer_q <= '0;
        end else if (!test_enable || request_q || raise) begin
          if (timer_q != '0) begin
            timer_q <= '0;
          end
        end else begin
          timer_q <= timer_q + 1'b1;
        end
      end

      // Walk over every bit, then over every core
      always_ff @(posedge walk_clk or negedge rst_ni) begin
        if (!rst_ni) begin
          core_q <= '0;
          bit_q  <= '0;
        end else if (served) begin
          if (bit_q == LastBit) begin
            bit_q  <= '0;
            core_q <= (core_q == CoreIdxW'(NumCores - 1)) ? '0 : core_q + 1'b1;
          end else begin
            bit_q <= bit_q + 1'b1;
          end
        end
      end

      // Passed positions, wrapping so that software keeps seeing progress
      always_ff @(posedge walk_clk or negedge rst_ni) begin
        if (!rst_ni) begin
          passed_q <= '0;
        end else if (served) begin
          passed_q <= passed_q + 1'b1;
        end
      end

      assign lane_request[l]       = request_q;
      assign lane_timing[l]        = timer_q != '0;
      assign st_req_o[l].valid     = request_q;
      assign st_req_o[l].core      = core_q;
      assign st_req_o[l].bit_index = bit_q;
      assign test_core[l]          = core_q;
      assign test_bit[l]           = bit_q;
      assign st_core_o[l]          = core_q;
      assign st_bit_o[l]           = bit_q;
      assign st_passed_o[l]        = passed_q;

`ifndef SYNTHESIS
      /* verilator lint_off SYNCASYNCNET */
      // The assertions sample the asynchronous reset as their disable condition
      // Registered copies, so that the checks compare flops of one edge only
      logic served_q;
      logic enable_q;
      logic request_past_q;
      logic [CoreIdxW-1:0] core_past_q;
      logic [FirstBitW-1:0] bit_past_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          served_q       <= 1'b0;
          enable_q       <= 1'b0;
          request_past_q <= 1'b0;
          core_past_q    <= '0;
          bit_past_q     <= '0;
        end else begin
          served_q       <= served;
          enable_q       <= test_enable;
          request_past_q <= request_q;
          core_past_q    <= core_q;
          bit_past_q     <= bit_q;
        end
      end

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          request_past_q && !request_q |-> served_q || !enable_q)
      else $error("opk_err_sig: lane %0d request dropped before service", l);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          request_past_q && request_q |-> core_q == core_past_q && bit_q == bit_past_q)
      else $error("opk_err_sig: lane %0d request changed before service", l);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(core_q) < NumCores && bit_q <= LastBit)
      else $error("opk_err_sig: lane %0d test position outside the record", l);
      /* verilator lint_on SYNCASYNCNET */
`endif
    end else begin : g_absent
      // The absent lane has no voter behind it
      assign st_req_o[l]     = '0;
      assign lane_request[l] = 1'b0;
      assign lane_timing[l]  = 1'b0;
      assign test_miss[l]    = 1'b0;
      assign test_core[l]    = '0;
      assign test_bit[l]     = '0;
      assign st_core_o[l]    = '0;
      assign st_bit_o[l]     = '0;
      assign st_passed_o[l]  = '0;

      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_report;
      assign unused_report = ^st_rpt_i[l];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  end

  // Group gates of the walk and the timers. A held request, a running timer
  // or an enabled test opens them.
  logic walk_clk_en;
  logic timer_clk_en;

  assign walk_clk_en  = test_enable || (lane_request != '0);
  assign timer_clk_en = test_enable || (lane_timing != '0);

  opk_clock_gate u_walk_clock_gate (
      .clk_i    (clk_i),
      .en_i     (walk_clk_en),
      .test_en_i(1'b0),
      .clk_o    (walk_clk)
  );

  opk_clock_gate u_timer_clock_gate (
      .clk_i    (clk_i),
      .en_i     (timer_clk_en),
      .test_en_i(1'b0),
      .clk_o    (timer_clk)
  );

  // Lowest missing lane names the code
  logic            test_fail;
  opk_fault_code_t test_code;

  always_comb begin
    test_fail           = test_miss != '0;
    test_code.kind      = OPK_FAULT_SELF_TEST;
    test_code.core      = '0;
    test_code.lane      = '0;
    test_code.first_bit = '0;
    for (int l = NumLanes - 1; l >= 0; l--) begin
      if (test_miss[l]) begin
        test_code.core      = test_core[l];
        test_code.lane      = LaneIdxW'(unsigned'(l));
        test_code.first_bit = test_bit[l];
      end
    end
  end

  logic st_fail_q;
  logic flag_load;

  always_ff @(posedge err_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      st_fail_q <= 1'b0;
    end else if (flag_load) begin
      st_fail_q <= test_fail;
    end
  end

  assign st_fail_o = st_fail_q;

  // ==========================================================================
  // Fault-code FIFO
  // ==========================================================================

  // Up to two codes enter per cycle. The internal slot (overflow, parity,
  // then self test) goes ahead of the classifier event, because the loss it
  // reports happened before the event.
  ptr_t                         write_ptr_q;
  ptr_t                         read_ptr_q;
  ptr_t                         fill;
  logic            [FifoIdxW:0] space;
  logic                         pop;
  logic                         overflow_pending_q;
  logic                         parity_seen_q;
  logic                         parity_pending_q;
  logic                         parity_rise;
  logic                         parity_push;
  logic                         test_pending_q;
  opk_fault_code_t              test_pending_code_q;
  logic                         internal_valid;
  opk_fault_code_t              internal_code;
  logic                         internal_push;
  logic                         event_push;
  logic                         event_lost;
  logic                         test_lost;
  logic                         class_lost;
  logic                         any_lost;
  logic                         test_push;
  logic            [       1:0] push_count;
  opk_fault_code_t              first_code;

  opk_fault_code_t              fifo_q              [FifoDepth];

  assign fill           = write_ptr_q - read_ptr_q;
  assign pop            = fcu_valid_o && fcu_ready_i;
  assign space          = (FifoIdxW + 1)'(FifoDepth) - fill + (FifoIdxW + 1)'(pop);

  assign internal_valid = overflow_pending_q || parity_pending_q || test_pending_q;
  assign internal_push  = internal_valid && (space != '0);
  assign event_push     = fault_valid_i && (space >= (FifoIdxW + 1)'(internal_valid) + 1'b1);
  assign event_lost     = fault_valid_i && !event_push;
  assign parity_push    = internal_push && !overflow_pending_q && parity_pending_q;
  assign test_push      = internal_push && !overflow_pending_q && !parity_pending_q;
  assign test_lost      = test_fail && test_pending_q && !test_push;
  assign class_lost     = class_lost_i != '0;
  assign any_lost       = event_lost || test_lost || class_lost;
  assign push_count     = 2'(internal_push) + 2'(event_push);
  assign first_code     = internal_push ? internal_code : fault_code_i;

  always_comb begin
    if (overflow_pending_q) begin
      internal_code = OverflowCode;
    end else if (parity_pending_q) begin
      internal_code = ParityCode;
    end else begin
      internal_code = test_pending_code_q;
    end
  end

  always_ff @(posedge err_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
    end else if (push_count != '0) begin
      write_ptr_q <= write_ptr_q + FifoPtrW'(push_count);
    end
  end

  always_ff @(posedge err_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
    end else if (pop) begin
      read_ptr_q <= read_ptr_q + 1'b1;
    end
  end

  // The entry gates sit behind one gate that opens for a code on its way in
  logic fifo_clk_en;
  logic fifo_clk;

  assign fifo_clk_en = fault_valid_i || internal_valid;

  opk_clock_gate u_fifo_clock_gate (
      .clk_i    (err_clk),
      .en_i     (fifo_clk_en),
      .test_en_i(1'b0),
      .clk_o    (fifo_clk)
  );

  for (genvar e = 0; e < FifoDepth; e++) begin : g_entry
    logic write_first;
    logic write_second;

    assign write_first = (push_count != '0) && (write_ptr_q[FifoIdxW-1:0] == FifoIdxW'(e));
    assign write_second = (push_count == 2'd2)
                       && (write_ptr_q[FifoIdxW-1:0] + 1'b1 == FifoIdxW'(e));

    always_ff @(posedge fifo_clk) begin
      if (write_first || write_second) begin
        fifo_q[e] <= write_first ? first_code : fault_code_i;
      end
    end
  end

  assign fcu_valid_o = fill != '0;
  assign fcu_code_o  = fcu_valid_o ? fifo_q[read_ptr_q[FifoIdxW-1:0]] : '0;

  // Pending internal codes
  logic overflow_pending_d;
  logic parity_seen_d;
  logic parity_pending_d;
  logic test_pending_d;

  // One parity code, since the parity error holds until reset
  assign parity_rise        = parity_error_i && !parity_seen_q;
  assign overflow_pending_d = (overflow_pending_q && !internal_push) || any_lost;
  assign parity_seen_d      = parity_seen_q || parity_error_i;
  assign parity_pending_d   = parity_rise || (parity_pending_q && !parity_push);
  assign test_pending_d     = test_fail || (test_pending_q && !test_push);

  always_ff @(posedge err_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_pending_q <= 1'b0;
      parity_seen_q      <= 1'b0;
      parity_pending_q   <= 1'b0;
      test_pending_q     <= 1'b0;
    end else if (flag_load) begin
      overflow_pending_q <= overflow_pending_d;
      parity_seen_q      <= parity_seen_d;
      parity_pending_q   <= parity_pending_d;
      test_pending_q     <= test_pending_d;
    end
  end

  always_ff @(posedge err_clk) begin
    if (test_fail && (!test_pending_q || test_push)) begin
      test_pending_code_q <= test_code;
    end
  end

  // Lost codes here and in the classifier's queue, saturating
  logic [CounterW-1:0] lost_q;
  logic [CounterW+1:0] lost_sum;

  assign lost_sum = (CounterW + 2)'(lost_q) + (CounterW + 2)'(class_lost_i)
                  + (CounterW + 2)'(event_lost) + (CounterW + 2)'(test_lost);

  always_ff @(posedge err_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else if (any_lost) begin
      lost_q <= (lost_sum[CounterW+1:CounterW] != '0) ? '1 : lost_sum[CounterW-1:0];
    end
  end

  assign fault_lost_o = lost_q;

  // ==========================================================================
  // Fault status
  // ==========================================================================

  logic                     event_kind_ok;
  logic [NumFaultKinds-1:0] event_onehot;
  logic [NumFaultKinds-1:0] fault_set_d;
  logic [NumFaultKinds-1:0] fault_set_q;

  assign event_kind_ok = 32'(fault_code_i.kind) < NumFaultKinds;

  always_comb begin
    event_onehot = '0;
    if (fault_valid_i && event_kind_ok) begin
      event_onehot[fault_code_i.kind] = 1'b1;
    end
    fault_set_d                       = event_onehot;
    fault_set_d[OPK_FAULT_CFG_PARITY] = event_onehot[OPK_FAULT_CFG_PARITY] || parity_rise;
    fault_set_d[OPK_FAULT_SELF_TEST]  = event_onehot[OPK_FAULT_SELF_TEST] || test_fail;
    fault_set_d[OPK_FAULT_OVERFLOW]   = event_onehot[OPK_FAULT_OVERFLOW] || any_lost;
  end

  always_ff @(posedge err_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_set_q <= '0;
    end else if ((fault_set_d != '0) || (fault_set_q != '0)) begin
      fault_set_q <= fault_set_d;
    end
  end

  assign fault_set_o = fault_set_q;

  // ==========================================================================
  // Safe state and error pair
  // ==========================================================================

  logic safe_d;
  logic signaled_q;
  logic signaled_d;
  logic err_p_q;
  logic err_n_q;

  assign safe_d     = safe_q || safe_req_i || parity_error_i || test_fail;
  assign signaled_d = signaled_q || safe_d || ((fault_set_d & signal_mask_i) != '0);

  always_ff @(posedge err_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      safe_q     <= 1'b0;
      signaled_q <= 1'b0;
    end else if (flag_load) begin
      safe_q     <= safe_d;
      signaled_q <= signaled_d;
    end
  end

  // The safe state leaves the unit from a copy of safe_q, so that the loads
  // inside the unit do not slow the vote mask of the mode and power manager.
  // The copy is written as a set, because synthesis merges two flops with
  // the same inputs. A rising safe_d always opens the group gate.
  logic safe_out_q;

  always_ff @(posedge err_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      safe_out_q <= 1'b0;
    end else if (safe_d) begin
      safe_out_q <= 1'b1;
    end
  end

  // A second copy serves only the vote mask, whose path through the aligner
  // and the writeback voter is the longest of the large build. It is set by
  // the request terms rather than by safe_d, so that synthesis keeps it apart
  // from safe_out_q.
  logic safe_vote_q;

  always_ff @(posedge err_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      safe_vote_q <= 1'b0;
    end else if (safe_req_i || parity_error_i || test_fail) begin
      safe_vote_q <= 1'b1;
    end
  end

  // The single-bit flags share one enable, high only when one of them
  // changes, so that they sit behind one clock gate
  assign flag_load = (test_fail != st_fail_q) || (overflow_pending_d != overflow_pending_q)
                  || (parity_seen_d != parity_seen_q) || (parity_pending_d != parity_pending_q)
                  || (test_pending_d != test_pending_q) || (safe_d != safe_q)
                  || (signaled_d != signaled_q);

  // Group gate of the FIFO, the flags and the status. It opens for a code or
  // a flag change on its way in, while codes wait and while a status bit is
  // set.
  logic err_clk_en;

  assign err_clk_en = fault_valid_i || internal_valid || fcu_valid_o || flag_load || test_fail
                   || class_lost || (fault_set_q != '0);

  opk_clock_gate u_err_clock_gate (
      .clk_i    (clk_i),
      .en_i     (err_clk_en),
      .test_en_i(1'b0),
      .clk_o    (err_clk)
  );

  // Both lines low once signaled, a level that no healthy cycle produces
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_p_q <= 1'b0;
      err_n_q <= 1'b1;
    end else if (!signaled_q) begin
      err_p_q <= !signaled_d && !err_p_q;
      err_n_q <= !signaled_d && !err_n_q;
    end
  end

  assign err_p_o      = err_p_q;
  assign err_n_o      = err_n_q;
  assign safe_state_o = safe_out_q;
  assign safe_vote_o  = safe_vote_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the asynchronous reset as their disable condition

  // FIFO occupancy
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill <= FifoPtrW'(FifoDepth))
  else $error("opk_err_sig: FIFO fill past its depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fcu_valid_o && !fcu_ready_i |=> fcu_valid_o && $stable(
      fcu_code_o
  ))
  else $error("opk_err_sig: fault code changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_valid_i && (fill < FifoPtrW'(FifoDepth - 1)) |-> event_push)
  else $error("opk_err_sig: event dropped with room left");

  // FIFO order, by a sequence number kept beside every entry
  logic [31:0] push_total_q;
  logic [31:0] pop_total_q;
  logic [31:0] tag_q[FifoDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_total_q <= '0;
      pop_total_q  <= '0;
    end else begin
      push_total_q <= push_total_q + 32'(push_count);
      pop_total_q  <= pop_total_q + 32'(pop);
    end
  end

  for (genvar e = 0; e < FifoDepth; e++) begin : g_tag
    always_ff @(posedge clk_i) begin
      if (g_entry[e].write_first) begin
        tag_q[e] <= push_total_q;
      end else if (g_entry[e].write_second) begin
        tag_q[e] <= push_total_q + 1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fill) == push_total_q - pop_total_q)
  else $error("opk_err_sig: FIFO fill disagrees with its traffic");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fcu_valid_o |-> tag_q[read_ptr_q[FifoIdxW-1:0]] == pop_total_q)
  else $error("opk_err_sig: fault code out of order");

  // Nothing behind the status gate changes while it is closed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !err_clk_en |-> push_count == '0 && !any_lost && fault_set_d == fault_set_q)
  else $error("opk_err_sig: status gate closed on a change");

  // Error pair
  assert property (@(posedge clk_i) disable iff (!rst_ni) !signaled_q |-> err_p_o != err_n_o)
  else $error("opk_err_sig: error pair not complementary while healthy");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !signaled_q ##1 !signaled_q |-> err_p_o != $past(
      err_p_o
  ))
  else $error("opk_err_sig: error pair stopped toggling while healthy");

  assert property (@(posedge clk_i) disable iff (!rst_ni) signaled_q |-> !err_p_o && !err_n_o)
  else $error("opk_err_sig: error pair not equal after a signaled fault");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_valid_i && event_kind_ok && signal_mask_i[fault_code_i.kind] |=> signaled_q)
  else $error("opk_err_sig: signaled fault missed by the error pair");

  // Safe state
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_out_q == safe_q)
  else $error("opk_err_sig: safe state copy differs from safe_q");

  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_vote_q == safe_q)
  else $error("opk_err_sig: vote-mask safe copy differs from safe_q");

  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_state_o |=> safe_state_o)
  else $error("opk_err_sig: safe state dropped");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      safe_req_i || test_fail |=> safe_state_o && signaled_q)
  else $error("opk_err_sig: safe request missed");

  // Self-test miss and lost codes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      test_fail |=> st_fail_o && fault_set_o[OPK_FAULT_SELF_TEST])
  else $error("opk_err_sig: self-test miss not flagged");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      any_lost |=> overflow_pending_q && fault_lost_o != '0 && fault_set_o[OPK_FAULT_OVERFLOW])
  else $error("opk_err_sig: lost code not counted");

  // Loss count against a wide total of every lost code
  logic [31:0] lost_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_total_q <= '0;
    end else begin
      lost_total_q <= lost_total_q + 32'(class_lost_i) + 32'(event_lost) + 32'(test_lost);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lost_total_q < 32'(2 ** CounterW - 1) ? 32'(fault_lost_o) == lost_total_q : fault_lost_o == '1)
  else $error("opk_err_sig: loss count differs from the lost codes");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_lost_o >= $past(fault_lost_o))
  else $error("opk_err_sig: loss count decreased");

  // Parity error
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      parity_rise |=> parity_pending_q && safe_state_o && fault_set_o[OPK_FAULT_CFG_PARITY])
  else $error("opk_err_sig: parity error not flagged");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      parity_pending_q && !parity_push |=> parity_pending_q)
  else $error("opk_err_sig: parity code dropped before it was queued");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
