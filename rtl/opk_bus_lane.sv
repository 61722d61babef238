// ============================================================================
// opk_bus_lane.sv  Slot alignment and vote of one bus channel
// ============================================================================

module opk_bus_lane
  import opk_pkg::*;
#(
    parameter opk_cfg_t Cfg = OpkCfgLarge,
    parameter type rec_t = logic,
    parameter bit KeepDropped = 1'b0,
    localparam int unsigned Depth = Cfg.bus_slot_depth,
    localparam int unsigned RecW = $bits(rec_t)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ NumCores-1:0] vote_mask_i,
    input logic                 dual_mode_i,
    input logic [HangTimeW-1:0] hang_time_i,

    input  logic [NumCores-1:0] core_valid_i,
    input  rec_t [NumCores-1:0] core_rec_i,
    input  logic [NumCores-1:0] core_ready_i,
    output logic                lead_ready_o,

    input  logic allow_i,
    input  logic flush_i,
    output logic out_valid_o,
    output logic out_forward_o,
    output rec_t out_rec_o,
    input  logic out_ready_i,

    output logic dec_valid_o,
    output logic dec_forward_o,
    output rec_t dec_rec_o,

    input  opk_st_req_t   st_req_i,
    output opk_vote_rpt_t rpt_o,
    output logic          idle_o,
    output logic          slot_active_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  localparam int unsigned SlotIdxW = $clog2(Depth);
  localparam int unsigned PtrW = SlotIdxW + 3;
  localparam int unsigned AgeW = $clog2(Cfg.window);
  localparam int unsigned EncLevels = $clog2(RecW);
  localparam int unsigned EncWidth = 2 ** EncLevels;

  localparam logic [PtrW-1:0] DepthPtr = PtrW'(Depth);
  localparam logic [PtrW-1:0] ReadyLimit = PtrW'(Depth - 2 * MaxStagger);
  localparam logic [AgeW-1:0] AgeLast = AgeW'(Cfg.window - 1);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [NumCores-1:0] core_mask_t;

  typedef enum logic [1:0] {
    ReportClose    = 2'd0,
    ReportSelfTest = 2'd1,
    ReportEvent    = 2'd2
  } report_source_e;

  function automatic logic two_of_three(input core_mask_t mask);
    return (mask[0] & mask[1]) | (mask[0] & mask[2]) | (mask[1] & mask[2]);
  endfunction

  function automatic rec_t majority(input rec_t a, input rec_t b, input rec_t c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  // ==========================================================================
  // Pointers and slot state
  // ==========================================================================

  ptr_t                                    head_q;
  ptr_t                                    head_d;
  ptr_t                                    decide_q;
  ptr_t                                    decide_d;
  ptr_t       [NumCores-1:0]               count_q;
  ptr_t       [NumCores-1:0]               count_d;

  core_mask_t [   Depth-1:0]               have_q;
  core_mask_t [   Depth-1:0]               have_d;
  core_mask_t [   Depth-1:0]               lost_q;
  core_mask_t [   Depth-1:0]               lost_d;
  logic       [   Depth-1:0]               window_q;
  logic       [   Depth-1:0]               window_d;
  logic       [   Depth-1:0][    AgeW-1:0] age_q;
  logic       [   Depth-1:0][    AgeW-1:0] age_d;
  logic       [   Depth-1:0]               forward_q;

  rec_t                                    slot_q      [NumCores][Depth];

  // Lane registers outside the slots, on the lane group gate below
  logic                                    lane_clk_en;
  logic                                    lane_clk;

  // ==========================================================================
  // Core side acceptance
  // ==========================================================================

  ptr_t       [NumCores-1:0]               distance;
  core_mask_t                              handshake;
  core_mask_t                              store;
  core_mask_t                              ahead;
  logic       [NumCores-1:0][SlotIdxW-1:0] write_index;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      distance[c]    = count_q[c] - head_q;
      handshake[c]   = core_valid_i[c] & core_ready_i[c] & vote_mask_i[c];
      write_index[c] = count_q[c][SlotIdxW-1:0];
      if (distance[c][PtrW-1]) begin
        store[c] = 1'b0;
        ahead[c] = 1'b0;
      end else begin
        store[c] = handshake[c] & (distance[c] < DepthPtr);
        ahead[c] = handshake[c] & (distance[c] >= DepthPtr);
      end
    end
  end

  // Free slot condition, with room for the beats that a core with the
  // largest offset can still send on readies it already holds
  logic       [NumCores-1:0]               below_limit;
  core_mask_t                              runs_ahead;
  core_mask_t                              runs_ahead_q;
  ptr_t       [NumCores-1:0][NumCores-1:0] lead_by;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      below_limit[c] = !vote_mask_i[c] || distance[c][PtrW-1] || (distance[c] < ReadyLimit);
      runs_ahead[c]  = vote_mask_i[c] && ($countones(vote_mask_i) > 1);
      for (int o = 0; o < NumCores; o++) begin
        lead_by[c][o] = count_q[c] - count_q[o];
        if ((o != c) && vote_mask_i[o] && (lead_by[c][o][PtrW-1] || (lead_by[c][o] < DepthPtr))) begin
          runs_ahead[c] = 1'b0;
        end
      end
    end
  end

  assign lead_ready_o = (vote_mask_i != '0) && (&below_limit);

  // Payload storage, behind one gate for the whole array so that the clock
  // pins of the per-slot gates stop while no core hands over a beat
  logic payload_clk_en;
  logic payload_clk;

  assign payload_clk_en = handshake != '0;

  opk_clock_gate u_payload_clock_gate (
      .clk_i    (clk_i),
      .en_i     (payload_clk_en),
      .test_en_i(1'b0),
      .clk_o    (payload_clk)
  );

  always_ff @(posedge payload_clk) begin
    for (int c = 0; c < NumCores; c++) begin
      for (int i = 0; i < Depth; i++) begin
        if (store[c] && (write_index[c] == SlotIdxW'(i))) begin
          slot_q[c][i] <= core_rec_i[c];
        end
      end
    end
  end

  // ==========================================================================
  // Windows per slot
  // ==========================================================================

  core_mask_t [Depth-1:0] eligible;
  core_mask_t [Depth-1:0] present;
  logic       [Depth-1:0] expired;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      eligible[i] = vote_mask_i & ~lost_q[i];
      present[i]  = eligible[i] & have_q[i];
      expired[i]  = window_q[i] & (age_q[i] == AgeLast);
    end
  end

  // ==========================================================================
  // Self-test stimulus
  // ==========================================================================

  rec_t                      test_pattern;
  rec_t                      test_flip;
  rec_t       [NumCores-1:0] test_copy;
  logic                      test_bit_ok;
  logic                      lane_empty;
  logic                      test_go;
  core_mask_t                lone_pending_q;
  core_mask_t                ahead_pending_q;
  logic                      event_pending;

  always_comb begin
    for (int b = 0; b < RecW; b++) begin
      test_pattern[b] = (b % 2) == 0;
    end
    test_bit_ok = 32'(st_req_i.bit_index) < RecW;
    test_flip   = test_bit_ok ? (RecW'(1) << st_req_i.bit_index) : '0;
    for (int c = 0; c < NumCores; c++) begin
      test_copy[c] = (st_req_i.core == CoreIdxW'(c)) ? (test_pattern ^ test_flip) : test_pattern;
    end
  end

  assign lane_empty    = (have_q == '0) && (decide_q == head_q);
  assign event_pending = |{lone_pending_q, ahead_pending_q};
  assign test_go       = st_req_i.valid && lane_empty && !event_pending;

  // ==========================================================================
  // Decision at the oldest undecided slot
  // ==========================================================================

  logic       [SlotIdxW-1:0] decide_index;
  logic                      decide_room;
  logic                      decide_exists;
  core_mask_t                decide_eligible;
  core_mask_t                decide_present;
  logic                      decide_complete;
  rec_t       [NumCores-1:0] decide_copy;
  rec_t       [NumCores-1:0] decide_masked;
  logic                      equal01;
  logic                      equal02;
  logic                      equal12;
  logic                      agree;
  rec_t                      decide_majority;
  logic                      decide_ready;
  logic                      decide_forward;
  logic                      decide_go;
  logic                      load_out;
  logic                      out_valid_q;
  logic                      out_forward_q;
  rec_t                      out_rec_q;

  assign decide_index = decide_q[SlotIdxW-1:0];
  assign decide_room = (decide_q - head_q) < DepthPtr;
  assign decide_exists = decide_room && (have_q[decide_index] != '0);
  assign decide_eligible = eligible[decide_index];
  assign decide_present = test_go ? '1 : present[decide_index];
  // A copy still missing at the window end no longer blocks the decision
  assign decide_complete = ((decide_eligible & ~have_q[decide_index]) == '0)
                         || expired[decide_index];

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      decide_copy[c]   = test_go ? test_copy[c] : slot_q[c][decide_index];
      decide_masked[c] = decide_present[c] ? decide_copy[c] : '0;
    end
  end

  assign equal01 = decide_copy[0] == decide_copy[1];
  assign equal02 = decide_copy[0] == decide_copy[2];
  assign equal12 = decide_copy[1] == decide_copy[2];
  assign agree = (decide_present[0] & decide_present[1] & equal01)
               | (decide_present[0] & decide_present[2] & equal02)
               | (decide_present[1] & decide_present[2] & equal12);

  // A missing copy reads as zero, so two differing copies give their AND
  assign decide_majority = majority(decide_masked[0], decide_masked[1], decide_masked[2]);

  assign decide_ready = decide_exists && (agree || decide_complete);
  assign decide_forward = agree || (decide_complete && (decide_present == '1));
  assign decide_go = decide_ready && allow_i && (!out_valid_q || out_ready_i);
  assign load_out = decide_go && (decide_forward || KeepDropped) && !flush_i;

  assign dec_valid_o = decide_go;
  assign dec_forward_o = decide_forward;
  assign dec_rec_o = decide_majority;

  // Self-test check of the decision comparators
  logic test_decide_ok;

  always_comb begin
    logic [2:0] equal_expected;
    equal_expected = 3'b000;
    case (st_req_i.core)
      2'd0:    equal_expected = 3'b100;
      2'd1:    equal_expected = 3'b010;
      2'd2:    equal_expected = 3'b001;
      default: equal_expected = 3'b111;
    endcase
    test_decide_ok = ({equal12, equal02, equal01} == equal_expected)
                   && (decide_majority == test_pattern);
  end

  // ==========================================================================
  // Hang time of lone copies
  // ==========================================================================

  // Every slot keeps the time of the store that found it without a voting
  // copy, so the hang time of a lone copy runs from its own transfer while
  // older slots wait for the voted master. A waiting copy is charged before
  // its age passes HANG_TIME, so one bit above HANG_TIME tells a negative
  // remainder from a wrapped one.
  localparam int unsigned TickW = HangTimeW + 1;

  typedef logic [TickW-1:0] tick_t;

  tick_t                  tick_q;
  tick_t                  tick_d;
  tick_t                  hang_limit;
  tick_t      [Depth-1:0] stamp_q;
  tick_t      [Depth-1:0] hang_left;
  logic       [Depth-1:0] stamp_load;
  logic       [Depth-1:0] lone;
  logic       [Depth-1:0] lone_go;
  logic                   lone_any;
  core_mask_t             lone_charge;

  assign tick_d     = tick_q + 1'b1;
  assign hang_limit = tick_q - TickW'(hang_time_i);

  always_comb begin
    lone_charge = '0;
    for (int i = 0; i < Depth; i++) begin
      // A slot whose window runs has held two voting copies and is decided at
      // its window end, so a copy left alone there by a mask change waits
      hang_left[i] = hang_limit - stamp_q[i];
      lone[i] = !window_q[i] && ($countones(present[i]) == 1) && ((eligible[i] & ~have_q[i]) != '0);
      lone_go[i] = lone[i] && !hang_left[i][TickW-1];
      if (lone_go[i]) begin
        lone_charge |= dual_mode_i ? eligible[i] : present[i];
      end

      // A copy that arrives as the lone copy is discarded starts its own time
      stamp_load[i] = 1'b0;
      for (int c = 0; c < NumCores; c++) begin
        if (store[c] && (write_index[c] == SlotIdxW'(i)) && ((present[i] == '0) || lone_go[i])) begin
          stamp_load[i] = 1'b1;
        end
      end
    end
  end

  assign lone_any = lone_go != '0;

  // Runs whenever a slot holds a copy, which the lane gate covers
  always_ff @(posedge lane_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= '0;
    end else begin
      tick_q <= tick_d;
    end
  end

  // Taken with the tick of the next cycle, so the age is zero in the cycle
  // after the transfer. The reset keeps the compare known in a gate-level run.
  always_ff @(posedge payload_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (stamp_load[i]) begin
          stamp_q[i] <= tick_d;
        end
      end
    end
  end

  // ==========================================================================
  // Close of the oldest slot
  // ==========================================================================

  logic [SlotIdxW-1:0] head_index;
  logic                head_complete;
  logic                close_go;

  // A decided slot closes at its window end, as a retire slot does, and its
  // missing copies are reported late there
  assign head_index = head_q[SlotIdxW-1:0];
  assign head_complete = ((eligible[head_index] & ~have_q[head_index]) == '0) || expired[head_index];
  assign close_go = (head_q != decide_q) && head_complete;

  // ==========================================================================
  // Next state
  // ==========================================================================

  core_mask_t             count_load;
  logic       [Depth-1:0] slot_load;

  always_comb begin
    head_d   = head_q + ptr_t'(close_go);
    decide_d = decide_q + ptr_t'(decide_go);

    for (int c = 0; c < NumCores; c++) begin
      if (!vote_mask_i[c]) begin
        count_d[c]    = head_d;
        count_load[c] = count_q[c] != head_d;
      end else begin
        count_d[c]    = count_q[c] + 1'b1;
        count_load[c] = handshake[c] && !ahead[c];
      end
    end

    for (int i = 0; i < Depth; i++) begin
      // Only an open window, a new copy, a mask change, a lone drop or the
      // close changes a slot, so a closed slot keeps its clock gated
      slot_load[i] = window_q[i] || two_of_three(present[i]) ||
          (((have_q[i] | lost_q[i]) & ~vote_mask_i) != '0) || lone_go[i] ||
          (close_go && (head_index == SlotIdxW'(i)));

      // A core outside the vote mask drops its copies and its late or lone
      // marks, because it restarts at the oldest open slot when it returns
      have_d[i] = have_q[i] & vote_mask_i;
      lost_d[i] = lost_q[i] & vote_mask_i;
      window_d[i] = window_q[i] | two_of_three(present[i]);
      age_d[i] = age_q[i] + AgeW'(window_q[i] && !expired[i]);

      for (int c = 0; c < NumCores; c++) begin
        if (store[c] && (write_index[c] == SlotIdxW'(i))) begin
          slot_load[i] = 1'b1;
          if (!lost_q[i][c] && !expired[i]) begin
            have_d[i][c] = 1'b1;
          end
        end
      end

      // Missing copies at window close are late and never counted again
      if (expired[i]) begin
        lost_d[i] = lost_q[i] | (eligible[i] & ~have_q[i]);
      end

      if (lone_go[i]) begin
        lost_d[i] = lost_q[i] | present[i];
      end

      // With no core voting every copy is gone, and so is the window that
      // the copies opened. An undecided slot that kept its window would
      // expire while the cores are away and mark them late on their return,
      // so that the slot swallowed their first copy and was never decided.
      if (vote_mask_i == '0) begin
        window_d[i] = 1'b0;
        age_d[i]    = '0;
      end

      if (close_go && (head_index == SlotIdxW'(i))) begin
        have_d[i]   = '0;
        lost_d[i]   = '0;
        window_d[i] = 1'b0;
        age_d[i]    = '0;
      end
    end
  end

  always_ff @(posedge lane_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (close_go) begin
      head_q <= head_d;
    end
  end

  always_ff @(posedge lane_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_q <= '0;
    end else if (decide_go) begin
      decide_q <= decide_d;
    end
  end

  for (genvar c = 0; c < NumCores; c++) begin : g_count
    always_ff @(posedge lane_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[c] <= '0;
      end else if (count_load[c]) begin
        count_q[c] <= count_d[c];
      end
    end
  end

  // Slot state behind one gate, open while any slot holds a copy, a mark or a
  // decision, or a beat arrives. The enable comes from flops and the handshake.
  logic slot_clk_en;
  logic slot_clk;

  assign slot_clk_en = (have_q != '0) || (lost_q != '0) || (window_q != '0) || (head_q != decide_q)
                    || (handshake != '0);

  assign slot_active_o = slot_clk_en;

  opk_clock_gate u_slot_clock_gate (
      .clk_i    (clk_i),
      .en_i     (slot_clk_en),
      .test_en_i(1'b0),
      .clk_o    (slot_clk)
  );

  for (genvar i = 0; i < Depth; i++) begin : g_slot_state
    always_ff @(posedge slot_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        have_q[i]   <= '0;
        lost_q[i]   <= '0;
        window_q[i] <= 1'b0;
        age_q[i]    <= '0;
      end else if (slot_load[i]) begin
        have_q[i]   <= have_d[i];
        lost_q[i]   <= lost_d[i];
        window_q[i] <= window_d[i];
        age_q[i]    <= age_d[i];
      end
    end
  end

  // One enable for the whole vector, so that the flags share a clock gate.
  // The next value is written without a hold mux, which synthesis would
  // otherwise turn into one enable per flag.
  logic [Depth-1:0] forward_d;
  logic [Depth-1:0] decide_select;

  assign decide_select = Depth'(1) << decide_index;
  assign forward_d = (forward_q & ~decide_select) | (decide_select & {Depth{decide_forward}});

  always_ff @(posedge lane_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= '0;
    end else if (decide_go) begin
      forward_q <= forward_d;
    end
  end

  // ==========================================================================
  // Voted output register
  // ==========================================================================

  logic out_valid_d;
  logic out_forward_d;

  // Written without hold muxes, so that both flags stay in the control group
  assign out_valid_d   = !flush_i && (load_out || (out_valid_q && !out_ready_i));
  assign out_forward_d = (out_forward_q && !load_out) || (decide_forward && load_out);

  always_ff @(posedge lane_clk) begin
    if (load_out) begin
      out_rec_q <= decide_majority;
    end
  end

  assign out_valid_o   = out_valid_q;
  assign out_forward_o = out_forward_q;
  assign out_rec_o     = out_rec_q;

  // ==========================================================================
  // Event charges
  // ==========================================================================

  logic event_take;

  assign event_take = !close_go && event_pending;

  // ==========================================================================
  // Report stage A: capture
  // ==========================================================================

  logic                           capture_valid_q;
  logic                           capture_valid_d;
  report_source_e                 capture_source_q;
  rec_t           [ NumCores-1:0] capture_copy_q;
  core_mask_t                     capture_present_q;
  core_mask_t                     capture_late_q;
  core_mask_t                     capture_lone_q;
  core_mask_t                     capture_ahead_q;
  logic                           capture_forward_q;
  logic           [ CoreIdxW-1:0] capture_test_core_q;
  logic           [FirstBitW-1:0] capture_test_bit_q;
  logic                           capture_test_ok_q;
  logic                           capture_load;

  assign capture_load    = close_go || test_go;
  assign capture_valid_d = close_go || test_go || event_take;

  always_ff @(posedge lane_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_source_q  <= ReportClose;
      capture_present_q <= '0;
      capture_late_q    <= '0;
      capture_lone_q    <= '0;
      capture_ahead_q   <= '0;
      capture_forward_q <= 1'b0;
      capture_test_ok_q <= 1'b0;
    end else begin
      if (close_go) begin
        capture_source_q <= ReportClose;
        capture_present_q <= present[head_index];
        capture_late_q    <= vote_mask_i & ~have_q[head_index]
                           & (lost_q[head_index] | (expired[head_index] ? eligible[head_index] : '0));
        capture_forward_q <= forward_q[head_index];
      end else if (event_take) begin
        capture_source_q <= ReportEvent;
        capture_lone_q   <= lone_pending_q;
        capture_ahead_q  <= ahead_pending_q;
      end else if (test_go) begin
        capture_source_q  <= ReportSelfTest;
        capture_present_q <= '1;
        capture_late_q    <= '0;
        capture_forward_q <= 1'b0;
        capture_test_ok_q <= test_decide_ok && test_bit_ok;
      end
    end
  end

  always_ff @(posedge lane_clk) begin
    if (capture_load) begin
      for (int c = 0; c < NumCores; c++) begin
        capture_copy_q[c] <= close_go ? slot_q[c][head_index] : test_copy[c];
      end
    end
    if (test_go) begin
      capture_test_core_q <= st_req_i.core;
      capture_test_bit_q  <= st_req_i.bit_index;
    end
  end

  // ==========================================================================
  // Report stage B: compare against the majority
  // ==========================================================================

  rec_t       [ NumCores-1:0] report_masked;
  rec_t                       report_majority;
  rec_t                       report_union;
  core_mask_t                 value_dis;
  logic       [FirstBitW-1:0] first_bit;
  logic                       multi_bit;

  // A forwarded slot is compared with the stored copies of every core, whose
  // majority is the voted value. A core that left the vote mask after the
  // decision then still counts toward the reference, and a copy that stayed
  // alone in the slot is not compared with empty copies.
  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      report_masked[c] = (capture_present_q[c] || capture_forward_q) ? capture_copy_q[c] : '0;
    end
    report_majority = majority(report_masked[0], report_masked[1], report_masked[2]);
    report_union = '0;
    for (int c = 0; c < NumCores; c++) begin
      value_dis[c] = capture_present_q[c] && ((report_masked[c] ^ report_majority) != '0);
      if (capture_present_q[c]) begin
        report_union = report_union | (report_masked[c] ^ report_majority);
      end
    end
  end

  // Lowest set bit and more-than-one flag as a balanced tree, node n has
  // children 2n+1 and 2n+2 and the leaves start at EncWidth-1
  localparam int unsigned EncNodes = 2 * EncWidth - 1;
  localparam int unsigned EncIndexW = (EncLevels > 0) ? EncLevels : 1;

  logic [EncNodes-1:0]                node_any;
  logic [EncNodes-1:0]                node_many;
  logic [EncNodes-1:0][EncIndexW-1:0] node_index;

  always_comb begin
    for (int n = EncNodes - 1; n >= 0; n--) begin
      if (n >= EncWidth - 1) begin
        node_any[n]   = ((n - (EncWidth - 1)) < RecW) ? report_union[(n-(EncWidth-1))%RecW] : 1'b0;
        node_many[n]  = 1'b0;
        node_index[n] = EncIndexW'(n - (EncWidth - 1));
      end else begin
        node_any[n]   = node_any[2*n+1] | node_any[2*n+2];
        node_many[n]  = node_many[2*n+1] | node_many[2*n+2] | (node_any[2*n+1] & node_any[2*n+2]);
        node_index[n] = node_any[2*n+1] ? node_index[2*n+1] : node_index[2*n+2];
      end
    end
    first_bit = node_any[0] ? FirstBitW'(node_index[0]) : '0;
    multi_bit = node_many[0];
  end

  // Kind is the reason of the lowest charged core
  opk_vote_rpt_t report_d;
  opk_vote_rpt_t report_q;
  logic          report_valid_q;

  always_comb begin
    core_mask_t charged;
    report_d       = '0;
    report_d.valid = capture_valid_q;
    report_d.kind  = OPK_FAULT_VALUE;
    charged        = '0;
    case (capture_source_q)
      ReportClose: begin
        report_d.forward = capture_forward_q;
        if (capture_forward_q) begin
          charged = value_dis | capture_late_q;
          for (int c = NumCores - 1; c >= 0; c--) begin
            if (charged[c]) begin
              report_d.kind = value_dis[c] ? OPK_FAULT_VALUE : OPK_FAULT_LATE;
            end
          end
        end else begin
          charged = capture_late_q;
          if (two_of_three(capture_present_q) || (capture_present_q == '1)) begin
            charged = charged | capture_present_q;
          end
          report_d.kind = OPK_FAULT_NO_MAJORITY;
        end
        report_d.first_bit = first_bit;
        report_d.multi_bit = multi_bit;
      end
      ReportEvent: begin
        charged = capture_lone_q | capture_ahead_q;
        for (int c = NumCores - 1; c >= 0; c--) begin
          if (charged[c]) begin
            report_d.kind = capture_lone_q[c] ? OPK_FAULT_LONE : OPK_FAULT_AHEAD;
          end
        end
      end
      default: begin
        charged = value_dis;
        report_d.first_bit = first_bit;
        report_d.multi_bit = multi_bit;
        report_d.self_test = 1'b1;
        report_d.self_test_ok  = capture_test_ok_q
                              && (report_majority == test_pattern)
                              && (32'(capture_test_core_q) < NumCores)
                              && (value_dis == core_mask_t'(1 << capture_test_core_q))
                              && (first_bit == capture_test_bit_q)
                              && !multi_bit;
      end
    endcase
    report_d.dis = charged;
  end

  // ==========================================================================
  // Control flags
  // ==========================================================================

  // The small flags of the lane share one enable, which is low whenever
  // nothing arrives and no report or voted beat is in flight
  logic       control_load;
  core_mask_t lone_pending_d;
  core_mask_t ahead_pending_d;
  core_mask_t ahead_new;
  core_mask_t ahead_charge;

  // A pair core ahead of its partner may be the correct one, so dual mode
  // charges both pair cores, as for a lone copy
  assign ahead_new = ahead | (runs_ahead & ~runs_ahead_q);
  assign ahead_charge = (dual_mode_i && (ahead_new != '0)) ? vote_mask_i : ahead_new;

  assign lone_pending_d = (event_take ? '0 : lone_pending_q) | lone_charge;
  assign ahead_pending_d = (event_take ? '0 : ahead_pending_q) | ahead_charge;

  assign control_load = event_take || lone_any || (ahead != '0) || (runs_ahead != runs_ahead_q)
                     || capture_valid_d || capture_valid_q || report_valid_q
                     || (out_valid_d != out_valid_q) || load_out;

  // A close or charge report in its capture stage has not reached the
  // classifier yet. Self-test captures are left out, because the walk can
  // take every idle slot and would otherwise keep the lane busy for good.
  assign idle_o = lane_empty && !out_valid_q
                && !(capture_valid_q && (capture_source_q != ReportSelfTest));

  always_ff @(posedge lane_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      runs_ahead_q    <= '0;
      lone_pending_q  <= '0;
      ahead_pending_q <= '0;
      capture_valid_q <= 1'b0;
      report_valid_q  <= 1'b0;
      out_valid_q     <= 1'b0;
      out_forward_q   <= 1'b0;
    end else if (control_load) begin
      runs_ahead_q    <= runs_ahead;
      lone_pending_q  <= lone_pending_d;
      ahead_pending_q <= ahead_pending_d;
      capture_valid_q <= capture_valid_d;
      report_valid_q  <= report_d.valid;
      out_valid_q     <= out_valid_d;
      out_forward_q   <= out_forward_d;
    end
  end

  always_ff @(posedge lane_clk) begin
    if (capture_valid_q) begin
      report_q <= report_d;
    end
  end

  always_comb begin
    rpt_o       = report_q;
    rpt_o.valid = report_valid_q;
  end

  // ==========================================================================
  // Lane group gate
  // ==========================================================================

  // Every lane register write needs a held copy or mark, an undecided slot, a
  // count off the oldest slot, a pending charge, a report or voted beat in
  // flight, a handshake or a self-test request. The enable is taken from
  // those flops and inputs rather than from the close and decision strobes,
  // which depend on the vote mask.
  logic count_off_head;

  always_comb begin
    count_off_head = 1'b0;
    for (int c = 0; c < NumCores; c++) begin
      count_off_head |= count_q[c] != head_q;
    end
  end

  assign lane_clk_en = slot_clk_en || count_off_head || event_pending
                    || (runs_ahead_q != '0) || capture_valid_q || report_valid_q || out_valid_q
                    || st_req_i.valid;

  opk_clock_gate u_lane_clock_gate (
      .clk_i    (clk_i),
      .en_i     (lane_clk_en),
      .test_en_i(1'b0),
      .clk_o    (lane_clk)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the asynchronous reset as their disable condition
  for (genvar c = 0; c < NumCores; c++) begin : g_core_assert
    // Occupancy of a voting core never passes the slot depth
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        vote_mask_i[c] && !distance[c][PtrW-1] |-> distance[c] <= DepthPtr)
    else $error("opk_bus_lane: core %0d past slot depth", c);

    // A core outside the vote mask never holds a copy
    logic [Depth-1:0] held_copy;
    logic [Depth-1:0] held_mark;
    for (genvar i = 0; i < Depth; i++) begin : g_slot
      assign held_copy[i] = have_q[i][c];
      assign held_mark[i] = lost_q[i][c];
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !vote_mask_i[c] |=> held_copy == '0 || vote_mask_i[c])
    else $error("opk_bus_lane: copy held for non-voting core %0d", c);

    // Nor a late or lone mark, and its count stays on the oldest open slot,
    // where it restarts on its return
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !vote_mask_i[c] |=> held_mark == '0 || vote_mask_i[c])
    else $error("opk_bus_lane: mark held for non-voting core %0d", c);

    assert property (@(posedge clk_i) disable iff (!rst_ni) !vote_mask_i[c] |=> count_q[c] == head_q)
    else $error("opk_bus_lane: count of non-voting core %0d off the oldest open slot", c);

    // Charges name voting cores only
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        capture_valid_q && (capture_source_q == ReportClose)
        && (capture_present_q[c] || capture_late_q[c]) |-> $past(
        vote_mask_i[c]
    ))
    else $error("opk_bus_lane: non-voting core %0d charged", c);

    // A returning core restarts its count at the oldest open slot, and the
    // report of a decided slot reads the stored copies of every core. A core
    // therefore enters the vote mask only with no slot open, no copy held and
    // no window left running, which would mark it late in a slot it never
    // saw.
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        vote_mask_i[c]
    ) |-> (head_q == decide_q) && (have_q == '0) && (window_q == '0))
    else $error("opk_bus_lane: core %0d entered the vote mask with a slot open", c);
  end

  initial begin
    assert (Depth > 2 * MaxStagger + 1)
    else $fatal(1, "opk_bus_lane: slot depth too small for the stagger");
  end

  // Forward only with a majority
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_go && decide_forward |-> two_of_three(
      decide_present
  ) && (agree || decide_present == '1))
  else $error("opk_bus_lane: forward without majority");

  // Slots are decided once and in order
  assert property (@(posedge clk_i) disable iff (!rst_ni) (decide_q - head_q) <= DepthPtr)
  else $error("opk_bus_lane: decision pointer outside the ring");

  assert property (@(posedge clk_i) disable iff (!rst_ni) close_go |-> head_q != decide_q)
  else $error("opk_bus_lane: undecided slot closed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_go |-> !test_go)
  else $error("opk_bus_lane: decision in a self-test cycle");

  // The age of a waiting lone copy stays below the extra stamp bit
  for (genvar i = 0; i < Depth; i++) begin : g_stamp_assert
    tick_t age;

    assign age = tick_q - stamp_q[i];

    assert property (@(posedge clk_i) disable iff (!rst_ni) lone[i] |-> !age[TickW-1])
    else $error("opk_bus_lane: lone copy in slot %0d past the stamp range", i);
  end

  // The slot gate opens for every slot write. Its enable relies on a closed
  // slot holding no copy, mark or window.
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_load != '0 |-> slot_clk_en)
  else $error("opk_bus_lane: slot state written with its group gate closed");

  // The lane gate opens for every write of a lane register
  logic lane_write;

  assign lane_write = close_go || decide_go || (count_load != '0) || lone_any || capture_load
                   || event_take || control_load || capture_valid_q;

  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_write |-> lane_clk_en)
  else $error("opk_bus_lane: lane register written with its group gate closed");

  // Voted output holds until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && !out_ready_i && !flush_i |=> out_valid_q && $stable(
      out_rec_q
  ) && $stable(
      out_forward_q
  ))
  else $error("opk_bus_lane: voted beat changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> !out_valid_q)
  else $error("opk_bus_lane: voted beat kept over a flush");

  // Every close and self test reaches the report two cycles later
  assert property (@(posedge clk_i) disable iff (!rst_ni) (close_go || test_go) |-> ##2 rpt_o.valid)
  else $error("opk_bus_lane: slot closed without report");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
