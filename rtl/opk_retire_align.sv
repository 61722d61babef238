// ============================================================================
// opk_retire_align.sv  Count-based retire slots with window and hang timers
// ============================================================================

module opk_retire_align
  import opk_pkg::*;
#(
    parameter  opk_cfg_t    Cfg        = OpkCfgLarge,
    parameter  type         lane_t     = logic,
    localparam int unsigned Lanes      = Cfg.ret_lanes,
    localparam int unsigned Depth      = Cfg.slot_depth,
    localparam int unsigned SlotW      = $clog2(Depth),
    localparam int unsigned DecOffsetW = SlotW + 1,
    localparam int unsigned RelW       = SlotW + 3,
    localparam int unsigned StampW     = HangTimeW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Core retire ports and control
    input lane_t [ NumCores-1:0][Lanes-1:0] core_ret_i,
    input logic  [ NumCores-1:0]            vote_mask_i,
    input logic  [HangTimeW-1:0]            hang_time_i,
    input logic                             dual_mode_i,

    // Decision candidate toward the voter
    output logic                            dec_valid_o,
    output logic  [NumCores-1:0]            dec_present_o,
    output logic                            dec_complete_o,
    output lane_t [NumCores-1:0][Lanes-1:0] dec_copy_o,
    input  logic                            dec_take_i,
    input  logic                            dec_forward_i,

    // Closing slot toward the voter
    output logic                            cls_valid_o,
    output logic  [NumCores-1:0]            cls_present_o,
    output logic  [NumCores-1:0]            cls_vote_o,
    output logic                            cls_forward_o,
    output logic                            cls_no_majority_o,
    output logic                            cls_lone_o,
    output logic  [NumCores-1:0]            cls_late_o,
    output lane_t [NumCores-1:0][Lanes-1:0] cls_copy_o,

    // Charges outside a closing slot
    output logic [NumCores-1:0] charge_ahead_o,
    output logic [NumCores-1:0] charge_lone_o,

    output logic busy_o
);

  if ((Depth & (Depth - 1)) != 0 || Depth < 4) begin : g_bad_depth
    $error("opk_retire_align: slot depth must be a power of two");
  end

  localparam logic [RelW-1:0] RelMin = {1'b1, {(RelW - 1) {1'b0}}};
  localparam logic [RelW-1:0] RelDepth = RelW'(Depth);
  localparam logic [StampW-1:0] WindowAge = StampW'(Cfg.window);

  function automatic logic [1:0] count3(logic [NumCores-1:0] x);
    return 2'(x[0]) + 2'(x[1]) + 2'(x[2]);
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  logic  [  NumCores-1:0]                          mask_q;
  logic  [     SlotW-1:0]                          close_ptr_q;
  logic  [DecOffsetW-1:0]                          dec_offset_q;
  logic  [  NumCores-1:0][    RelW-1:0]            rel_q;
  logic  [    StampW-1:0]                          now_q;
  logic  [     Depth-1:0][NumCores-1:0]            present_q;
  logic  [     Depth-1:0][NumCores-1:0]            excl_q;
  logic  [     Depth-1:0]                          decided_q;
  logic  [     Depth-1:0]                          forward_q;
  logic  [     Depth-1:0][  StampW-1:0]            stamp_q;
  logic  [  NumCores-1:0][   Depth-1:0][Lanes-1:0] lane_valid_q;
  logic  [  NumCores-1:0]                          ahead_q;
  logic  [  NumCores-1:0]                          lone_q;

  lane_t                                           ring_data    [NumCores][Depth][Lanes];

  // ==========================================================================
  // Core positions
  // ==========================================================================

  logic  [  NumCores-1:0]                          enter;
  logic  [  NumCores-1:0]                          arrive;
  logic  [  NumCores-1:0][    RelW-1:0]            position;
  logic  [  NumCores-1:0]                          behind;
  logic  [  NumCores-1:0]                          ahead;
  logic  [  NumCores-1:0]                          write;
  logic  [  NumCores-1:0][   SlotW-1:0]            write_slot;
  logic  [     Depth-1:0][NumCores-1:0]            slot_write;
  logic                                            close_now;

  assign enter = vote_mask_i & ~mask_q;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      arrive[c] = core_ret_i[c][0].valid && vote_mask_i[c];
      // Positions are two's complement offsets from the oldest open slot
      position[c] = enter[c] ? '0 : rel_q[c];
      behind[c] = position[c][RelW-1];
      ahead[c] = !behind[c] && position[c] >= RelDepth;
      // A copy for the slot that closes in this cycle comes too late to count
      write[c] = arrive[c] && !behind[c] && !ahead[c] && !(position[c] == 0 && close_now);
      write_slot[c] = close_ptr_q + position[c][SlotW-1:0];
    end
    for (int m = 0; m < Depth; m++) begin
      for (int c = 0; c < NumCores; c++) begin
        slot_write[m][c] = write[c] && (write_slot[c] == SlotW'(m));
      end
    end
  end

  // ==========================================================================
  // Slot evaluation
  // ==========================================================================

  logic [Depth-1:0][NumCores-1:0] slot_vote;
  logic [Depth-1:0][NumCores-1:0] slot_present;
  logic [Depth-1:0][         1:0] slot_count;
  logic [Depth-1:0][  StampW-1:0] slot_age;
  logic [Depth-1:0]               slot_live;
  logic [Depth-1:0]               slot_lone_expired;
  logic [Depth-1:0][NumCores-1:0] discard;

  always_comb begin
    for (int m = 0; m < Depth; m++) begin
      slot_vote[m] = vote_mask_i & ~(excl_q[m] & ~enter);
      slot_present[m] = present_q[m] & ~enter & slot_vote[m];
      slot_count[m] = count3(slot_present[m]);
      slot_age[m] = now_q - stamp_q[m];
      slot_live[m] = (slot_present[m] != '0) || decided_q[m];
      slot_lone_expired[m] = !decided_q[m] && slot_count[m] == 2'd1 &&
          slot_age[m] > StampW'(hang_time_i);
      // Lone copies are dropped in TMR; dual mode closes the slot instead
      discard[m] = (slot_lone_expired[m] && !dual_mode_i) ? slot_present[m] : '0;
    end
  end

  // ==========================================================================
  // Close of the oldest slot
  // ==========================================================================

  logic [NumCores-1:0] close_vote;
  logic [NumCores-1:0] close_present;
  logic                close_decided;
  logic                close_window;
  logic                close_expired;
  logic                close_full;
  logic                close_lone;

  always_comb begin
    close_vote = slot_vote[close_ptr_q];
    close_present = slot_present[close_ptr_q];
    close_decided = decided_q[close_ptr_q];
    close_window = slot_count[close_ptr_q] >= 2'd2 || close_decided;
    close_expired = close_window && slot_age[close_ptr_q] > WindowAge &&
        close_present != close_vote;
    close_full = close_decided && close_present == close_vote;
    close_lone = dual_mode_i && slot_lone_expired[close_ptr_q] && close_present != close_vote;
    close_now = close_full || close_expired || close_lone;
  end

  assign cls_valid_o       = close_now;
  assign cls_present_o     = close_present;
  assign cls_vote_o        = close_vote;
  assign cls_forward_o     = close_decided && forward_q[close_ptr_q];
  assign cls_no_majority_o = close_decided ? !forward_q[close_ptr_q] : close_expired;
  assign cls_lone_o        = close_lone;
  assign cls_late_o        = (close_expired && close_decided) ? close_vote & ~close_present : '0;

  // ==========================================================================
  // Decision of the oldest undecided slot
  // ==========================================================================

  logic [SlotW-1:0] dec_slot;
  logic             close_undecided;
  logic             dec_advance;

  assign dec_slot = close_ptr_q + dec_offset_q[SlotW-1:0];
  assign close_undecided = close_now && !close_decided;

  assign dec_valid_o = dec_offset_q < DecOffsetW'(Depth) && slot_present[dec_slot] != '0 &&
      !(dec_offset_q == '0 && close_undecided);
  assign dec_present_o = slot_present[dec_slot];
  assign dec_complete_o = slot_present[dec_slot] == slot_vote[dec_slot];
  assign dec_advance = (dec_valid_o && dec_take_i) || close_undecided;

  // Stored copies read out with invalid lanes forced to zero
  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      for (int l = 0; l < Lanes; l++) begin
        dec_copy_o[c][l] = lane_valid_q[c][dec_slot][l] ? ring_data[c][dec_slot][l] : '0;
        cls_copy_o[c][l] = lane_valid_q[c][close_ptr_q][l] ? ring_data[c][close_ptr_q][l] : '0;
      end
    end
  end

  // ==========================================================================
  // Next slot state
  // ==========================================================================

  logic [Depth-1:0][NumCores-1:0] present_d;
  logic [Depth-1:0][NumCores-1:0] excl_d;
  logic [Depth-1:0]               decided_d;
  logic [Depth-1:0]               forward_d;
  logic [Depth-1:0]               stamp_en;
  logic [Depth-1:0]               slot_load;

  always_comb begin
    for (int m = 0; m < Depth; m++) begin
      logic [NumCores-1:0] kept;
      logic [NumCores-1:0] counted;
      logic [         1:0] kept_count;
      logic [         1:0] counted_count;
      logic                take;

      excl_d[m]     = (excl_q[m] & ~enter) | discard[m];
      present_d[m]  = (present_q[m] & ~enter) | slot_write[m];
      // Written without a hold mux, so that the slot keeps one enable
      take          = dec_valid_o && dec_take_i && dec_slot == SlotW'(m);
      decided_d[m]  = decided_q[m] | take;
      forward_d[m]  = (forward_q[m] & !take) | (dec_forward_i & take);

      // Stamp the first voting copy (hang timer) and the second (window)
      kept          = present_q[m] & ~enter & vote_mask_i & ~excl_d[m];
      counted       = present_d[m] & vote_mask_i & ~excl_d[m];
      kept_count    = count3(kept);
      counted_count = count3(counted);
      stamp_en[m]   = counted_count > kept_count && kept_count <= 2'd1;

      if (close_now && close_ptr_q == SlotW'(m)) begin
        excl_d[m]    = '0;
        present_d[m] = '0;
        decided_d[m] = 1'b0;
        forward_d[m] = 1'b0;
      end

      // Only a copy, a decision, a drop, a core entering or the close
      // changes a slot
      slot_load[m] = (((present_q[m] | excl_q[m]) & enter) != '0) || (discard[m] != '0)
                  || (slot_write[m] != '0) || take
                  || (close_now && close_ptr_q == SlotW'(m));
    end
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================

  logic [NumCores-1:0][RelW-1:0] rel_d;
  logic [NumCores-1:0]           rel_load;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      logic counted;
      counted = arrive[c] && !ahead[c];
      rel_load[c] = vote_mask_i[c] ? (enter[c] || counted || close_now) : (rel_q[c] != '0);
      if (!vote_mask_i[c]) begin
        rel_d[c] = '0;
      end else if (position[c] == RelMin && close_now && !counted) begin
        // A core this far behind has long been charged late
        rel_d[c] = RelMin;
      end else begin
        rel_d[c] = position[c] + RelW'(counted) - RelW'(close_now);
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic                busy;
  logic [NumCores-1:0] lone_any;

  always_comb begin
    lone_any = '0;
    for (int m = 0; m < Depth; m++) begin
      lone_any = lone_any | discard[m];
    end
  end

  assign busy = (slot_live != '0) || (ahead_q != '0) || (lone_q != '0);

  // A pair core ahead of its partner may be the correct one, so dual mode
  // charges both pair cores
  logic [NumCores-1:0] ahead_charge;

  assign ahead_charge = (dual_mode_i && ((arrive & ahead) != '0)) ? vote_mask_i : (arrive & ahead);

  // Mask copy and charges, one enable for the group
  logic flag_load;

  assign flag_load = (vote_mask_i != mask_q) || (ahead_charge != ahead_q) || (lone_any != lone_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q  <= '0;
      ahead_q <= '0;
      lone_q  <= '0;
    end else if (flag_load) begin
      mask_q  <= vote_mask_i;
      ahead_q <= ahead_charge;
      lone_q  <= lone_any;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_ptr_q <= '0;
    end else if (close_now) begin
      close_ptr_q <= close_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_offset_q <= '0;
    end else if (dec_advance != close_now) begin
      dec_offset_q <= dec_advance ? dec_offset_q + 1'b1 : dec_offset_q - 1'b1;
    end
  end

  // The time base runs while any slot is live or is being written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else if (busy || write != '0) begin
      now_q <= now_q + 1'b1;
    end
  end

  for (genvar c = 0; c < NumCores; c++) begin : g_rel
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rel_q[c] <= '0;
      end else if (rel_load[c]) begin
        rel_q[c] <= rel_d[c];
      end
    end
  end

  // Slot flags and stamps behind one gate, open while any slot holds a copy
  // or a decision, a copy arrives or the mask changes. The enable comes from
  // flops and the input valids, off the decision path.
  logic slot_clk_en;
  logic slot_clk;

  assign slot_clk_en = (present_q != '0) || (decided_q != '0) || (arrive != '0)
                    || (vote_mask_i != mask_q);

  opk_clock_gate u_slot_clock_gate (
      .clk_i    (clk_i),
      .en_i     (slot_clk_en),
      .test_en_i(1'b0),
      .clk_o    (slot_clk)
  );

  for (genvar m = 0; m < Depth; m++) begin : g_slot_state
    always_ff @(posedge slot_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        present_q[m] <= '0;
        excl_q[m]    <= '0;
        decided_q[m] <= 1'b0;
        forward_q[m] <= 1'b0;
      end else if (slot_load[m]) begin
        present_q[m] <= present_d[m];
        excl_q[m]    <= excl_d[m];
        decided_q[m] <= decided_d[m];
        forward_q[m] <= forward_d[m];
      end
    end
  end

  for (genvar m = 0; m < Depth; m++) begin : g_stamp
    always_ff @(posedge slot_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        stamp_q[m] <= '0;
      end else if (stamp_en[m]) begin
        stamp_q[m] <= now_q;
      end
    end
  end

  // ==========================================================================
  // Copy storage
  // ==========================================================================

  // Lane valids of every slot load under one enable, without a hold mux
  logic [NumCores-1:0][Depth-1:0][Lanes-1:0] lane_valid_d;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      for (int m = 0; m < Depth; m++) begin
        for (int l = 0; l < Lanes; l++) begin
          lane_valid_d[c][m][l] = (lane_valid_q[c][m][l] & !slot_write[m][c])
                                | (core_ret_i[c][l].valid & slot_write[m][c]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
    end else if (write != '0) begin
      lane_valid_q <= lane_valid_d;
    end
  end

  // One gate per core ahead of the per-slot gates of its copies, open only
  // in a cycle with a record on the first lane of that core
  logic [NumCores-1:0] copy_clk;

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    opk_clock_gate u_copy_clock_gate (
        .clk_i    (clk_i),
        .en_i     (core_ret_i[c][0].valid),
        .test_en_i(1'b0),
        .clk_o    (copy_clk[c])
    );

    for (genvar m = 0; m < Depth; m++) begin : g_slot

      for (genvar l = 0; l < Lanes; l++) begin : g_lane
        lane_t entry_q;

        always_ff @(posedge copy_clk[c]) begin
          if (slot_write[m][c] && core_ret_i[c][l].valid) begin
            entry_q <= core_ret_i[c][l];
          end
        end

        assign ring_data[c][m][l] = entry_q;
      end
    end
  end

  assign charge_ahead_o = ahead_q;
  assign charge_lone_o  = lone_q;
  assign busy_o         = busy;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The assertions sample the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  logic [NumCores-1:0] written;

  always_comb begin
    written = '0;
    for (int m = 0; m < Depth; m++) begin
      written = written | slot_write[m];
    end
  end

  // Only voting cores write a slot
  assert property (@(posedge clk_i) disable iff (!rst_ni) (written & ~vote_mask_i) == '0)
  else $error("opk_retire_align: copy of a core outside the vote mask counted");

  // A slot is decided at most once
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid_o |-> !decided_q[dec_slot])
  else $error("opk_retire_align: decision candidate already decided");

  // Slots close in order and only after their decision
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cls_valid_o && !close_decided |-> dec_offset_q == '0)
  else $error("opk_retire_align: undecided slot closed behind the decision pointer");

  // Occupancy bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_offset_q <= DecOffsetW'(Depth))
  else $error("opk_retire_align: decision pointer past the ring");

  for (genvar c = 0; c < NumCores; c++) begin : g_assert_core
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rel_q[c][RelW-1] || rel_q[c] <= RelDepth)
    else $error("opk_retire_align: core %0d past the slot depth", c);

    assert property (@(posedge clk_i) disable iff (!rst_ni) write[c] |-> position[c] < RelDepth)
    else $error("opk_retire_align: core %0d wrote outside the open range", c);

    // A core outside the vote mask restarts at the oldest open slot
    assert property (@(posedge clk_i) disable iff (!rst_ni) !vote_mask_i[c] |=> rel_q[c] == '0)
    else $error("opk_retire_align: position of non-voting core %0d kept", c);
  end

  // The slot gate opens for every slot write. Its enable relies on a slot
  // without copies or a decision changing only on a copy or a mask change.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (slot_load != '0) || (stamp_en != '0) |-> slot_clk_en)
  else $error("opk_retire_align: slot state written with its group gate closed");

  for (genvar m = 0; m < Depth; m++) begin : g_assert_slot
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (slot_write[m] & present_q[m] & ~enter) == '0)
    else $error("opk_retire_align: slot %0d written twice by one core", m);
  end

  // An entering core writes the oldest open slot first, and the close of a
  // decided slot takes the majority of the stored copies of every core. A
  // slot closing in the entry cycle would also drop the first copy. Cores
  // therefore enter the vote mask only with no slot decided or live.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enter != '0 |-> (dec_offset_q == '0) && (slot_live == '0))
  else $error("opk_retire_align: core entered the vote mask with a slot open or a copy held");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
