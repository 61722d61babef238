// ============================================================================
// opk_wb_voter.sv  Bitwise majority voter for retire lanes
// ============================================================================

module opk_wb_voter
  import opk_pkg::*;
#(
    parameter  opk_cfg_t    Cfg    = OpkCfgLarge,
    parameter  type         lane_t = logic,
    localparam int unsigned Lanes  = Cfg.ret_lanes,
    localparam int unsigned LaneW  = $bits(lane_t)
) (
    input logic clk_i,
    input logic rst_ni,

    // Self-test requests per lane
    input opk_st_req_t [Lanes-1:0] st_req_i,

    // Decision candidate from the aligner
    input  logic                            dec_valid_i,
    input  logic  [NumCores-1:0]            dec_present_i,
    input  logic                            dec_complete_i,
    input  lane_t [NumCores-1:0][Lanes-1:0] dec_copy_i,
    output logic                            dec_take_o,
    output logic                            dec_forward_o,

    // Closing slot from the aligner
    input logic                            cls_valid_i,
    input logic  [NumCores-1:0]            cls_present_i,
    input logic  [NumCores-1:0]            cls_vote_i,
    input logic                            cls_forward_i,
    input logic                            cls_no_majority_i,
    input logic                            cls_lone_i,
    input logic  [NumCores-1:0]            cls_late_i,
    input lane_t [NumCores-1:0][Lanes-1:0] cls_copy_i,

    // Charges outside a closing slot
    input logic [NumCores-1:0] charge_ahead_i,
    input logic [NumCores-1:0] charge_lone_i,
    input logic                align_busy_i,

    // Voted stream and reports
    output lane_t         [Lanes-1:0] voted_o,
    output opk_vote_rpt_t [Lanes-1:0] rpt_o,
    output logic                      busy_o
);

  function automatic logic [1:0] count3(logic [NumCores-1:0] x);
    return 2'(x[0]) + 2'(x[1]) + 2'(x[2]);
  endfunction

  // ==========================================================================
  // Self-test patterns
  // ==========================================================================

  localparam logic [LaneW-1:0] Checker = LaneW'({LaneW{2'b10}});

  logic [Lanes-1:0]                          st_take;
  logic [Lanes-1:0][NumCores-1:0][LaneW-1:0] st_copy;
  logic [Lanes-1:0][   LaneW-1:0]            st_base;
  logic [Lanes-1:0][NumCores-1:0]            st_expect;

  // Alternate the pattern phase with the core so that every bit is flipped in
  // both directions over one walk of the three core positions.
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      st_base[l] = st_req_i[l].core[0] ? ~Checker : Checker;
      for (int c = 0; c < NumCores; c++) begin
        st_copy[l][c]   = st_base[l];
        st_expect[l][c] = st_req_i[l].core == CoreIdxW'(c);
        for (int b = 0; b < LaneW; b++) begin
          if (st_expect[l][c] && st_req_i[l].bit_index == FirstBitW'(b)) begin
            st_copy[l][c][b] = !st_base[l][b];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Comparison datapaths
  // ==========================================================================

  logic  [   Lanes-1:0][ NumCores-1:0][LaneW-1:0] dec_in;
  lane_t [   Lanes-1:0]                           dec_maj;
  logic  [   Lanes-1:0][ NumCores-1:0]            dec_differs;
  logic  [   Lanes-1:0][ NumCores-1:0][LaneW-1:0] cls_in;
  lane_t [   Lanes-1:0]                           cls_maj;
  logic  [   Lanes-1:0][ NumCores-1:0][LaneW-1:0] cls_diff;
  logic  [   Lanes-1:0][ NumCores-1:0]            cls_differs;
  logic  [   Lanes-1:0][    LaneW-1:0]            cls_union;
  logic  [   Lanes-1:0]                           cls_any;
  logic  [   Lanes-1:0]                           cls_multi;
  logic  [   Lanes-1:0][FirstBitW-1:0]            cls_first;
  logic  [NumCores-1:0]                           union_sel;

  assign union_sel = (count3(cls_present_i) >= 2'd2) ? cls_present_i : '0;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    // The decision needs only the per-core flags of its majority
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NumCores-1:0][LaneW-1:0] dec_diff;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar c = 0; c < NumCores; c++) begin : g_input
      assign dec_in[l][c] = st_take[l] ? st_copy[l][c] : dec_copy_i[c][l];
      assign cls_in[l][c] = st_take[l] ? st_copy[l][c] : cls_copy_i[c][l];
    end

    opk_majority #(
        .Width(LaneW)
    ) u_dec_majority (
        .copy_i   (dec_in[l]),
        .maj_o    (dec_maj[l]),
        .diff_o   (dec_diff),
        .differs_o(dec_differs[l])
    );

    opk_majority #(
        .Width(LaneW)
    ) u_cls_majority (
        .copy_i   (cls_in[l]),
        .maj_o    (cls_maj[l]),
        .diff_o   (cls_diff[l]),
        .differs_o(cls_differs[l])
    );

    always_comb begin
      logic [NumCores-1:0] sel;
      sel = st_take[l] ? '1 : union_sel;
      cls_union[l] = '0;
      for (int c = 0; c < NumCores; c++) begin
        if (sel[c]) begin
          cls_union[l] = cls_union[l] | cls_diff[l][c];
        end
      end
    end

    opk_first_bit #(
        .Width (LaneW),
        .IndexW(FirstBitW)
    ) u_first_bit (
        .mask_i (cls_union[l]),
        .any_o  (cls_any[l]),
        .multi_o(cls_multi[l]),
        .index_o(cls_first[l])
    );
  end

  // ==========================================================================
  // Decision
  // ==========================================================================

  logic [Lanes-1:0] dec_active;
  logic [Lanes-1:0] cls_active;
  logic [      1:0] dec_count;
  logic             dec_agree;
  logic             dec_majority;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      dec_active[l] = (l == 0);
      cls_active[l] = (l == 0);
      for (int c = 0; c < NumCores; c++) begin
        dec_active[l] |= dec_present_i[c] && dec_copy_i[c][l].valid;
        cls_active[l] |= cls_present_i[c] && cls_copy_i[c][l].valid;
      end
    end
  end

  // With two copies present, agreement means neither differs from the majority
  always_comb begin
    dec_agree = 1'b1;
    for (int l = 0; l < Lanes; l++) begin
      if (!st_take[l] && (dec_differs[l] & dec_present_i) != '0) begin
        dec_agree = 1'b0;
      end
    end
  end

  assign dec_count     = count3(dec_present_i);
  assign dec_majority  = dec_count == 2'd3 || (dec_count == 2'd2 && dec_agree);
  assign dec_take_o    = dec_valid_i && (dec_majority || dec_complete_i);
  assign dec_forward_o = dec_majority;

  // ==========================================================================
  // Voted output
  // ==========================================================================

  logic  [Lanes-1:0] voted_load;
  logic  [Lanes-1:0] voted_valid_q;
  lane_t [Lanes-1:0] voted_data_q;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      voted_load[l] = dec_valid_i && dec_majority && dec_maj[l].valid && !st_take[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      voted_valid_q <= '0;
    end else begin
      voted_valid_q <= voted_load;
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_voted
    always_ff @(posedge clk_i) begin
      if (voted_load[l]) begin
        voted_data_q[l] <= dec_maj[l];
      end
    end

    always_comb begin
      voted_o[l] = voted_data_q[l];
      voted_o[l].valid = voted_valid_q[l];
    end
  end

  // ==========================================================================
  // Reports
  // ==========================================================================

  logic          [   Lanes-1:0]               rpt_use;
  logic          [   Lanes-1:0][NumCores-1:0] value_dis;
  logic          [NumCores-1:0]               group_dis;
  logic          [NumCores-1:0]               no_majority_dis;
  logic          [   Lanes-1:0]               no_majority_lane;
  opk_fault_e    [NumCores-1:0]               reason;
  opk_vote_rpt_t [   Lanes-1:0]               rpt_d;
  opk_vote_rpt_t [   Lanes-1:0]               rpt_q;
  logic          [   Lanes-1:0]               st_ok;

  // Charges of the whole group go to lane 0. A no-majority charge goes to the
  // lowest lane in which the voting copies differ, so that its code can name
  // the differing bit of that lane's record.
  always_comb begin
    group_dis = charge_ahead_i | charge_lone_i;
    if (cls_valid_i) begin
      group_dis |= cls_late_i;
      if (cls_lone_i) begin
        group_dis |= cls_vote_i;
      end
    end

    no_majority_dis  = (cls_valid_i && cls_no_majority_i) ? cls_vote_i : '0;
    no_majority_lane = '0;
    for (int l = Lanes - 1; l >= 0; l--) begin
      if (cls_active[l] && cls_any[l]) begin
        no_majority_lane = '0;
        no_majority_lane[l] = 1'b1;
      end
    end
    if (no_majority_lane == '0) begin
      no_majority_lane[0] = 1'b1;
    end

    for (int l = 0; l < Lanes; l++) begin
      value_dis[l] = (cls_valid_i && cls_forward_i) ? cls_present_i & cls_differs[l] : '0;
      rpt_use[l]   = (cls_valid_i && cls_active[l]) || (l == 0 && group_dis != '0);
    end

    for (int c = 0; c < NumCores; c++) begin
      if (no_majority_lane[0] && no_majority_dis[c]) begin
        reason[c] = OPK_FAULT_NO_MAJORITY;
      end else if (cls_valid_i && cls_lone_i && cls_vote_i[c]) begin
        reason[c] = OPK_FAULT_LONE;
      end else if (value_dis[0][c]) begin
        reason[c] = OPK_FAULT_VALUE;
      end else if (cls_valid_i && cls_late_i[c]) begin
        reason[c] = OPK_FAULT_LATE;
      end else if (charge_lone_i[c]) begin
        reason[c] = OPK_FAULT_LONE;
      end else if (charge_ahead_i[c]) begin
        reason[c] = OPK_FAULT_AHEAD;
      end else begin
        reason[c] = OPK_FAULT_VALUE;
      end
    end
  end

  // A lane is idle when neither the decision nor a report needs its datapath
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      st_take[l] = st_req_i[l].valid && !(dec_valid_i && dec_active[l]) && !rpt_use[l];
      st_ok[l] = dec_maj[l] == st_base[l] && cls_maj[l] == st_base[l] &&
          dec_differs[l] == st_expect[l] && cls_differs[l] == st_expect[l] &&
          cls_any[l] && !cls_multi[l] && cls_first[l] == st_req_i[l].bit_index;
    end
  end

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      logic [NumCores-1:0] dis;
      dis = value_dis[l] | (no_majority_lane[l] ? no_majority_dis : '0);
      if (l == 0) begin
        dis |= group_dis;
      end

      rpt_d[l]         = '0;
      rpt_d[l].valid   = rpt_use[l] || st_take[l];
      rpt_d[l].forward = rpt_use[l] && cls_valid_i && cls_forward_i;
      rpt_d[l].dis     = st_take[l] ? cls_differs[l] : dis;
      rpt_d[l].kind    = OPK_FAULT_VALUE;
      if (!st_take[l]) begin
        if (dis[0]) begin
          rpt_d[l].kind = reason[0];
        end else if (dis[1]) begin
          rpt_d[l].kind = reason[1];
        end else if (dis[2]) begin
          rpt_d[l].kind = reason[2];
        end
        if (l != 0) begin
          rpt_d[l].kind = no_majority_lane[l] && (no_majority_dis != '0) ?
              OPK_FAULT_NO_MAJORITY : OPK_FAULT_VALUE;
        end
      end
      if (st_take[l] || (rpt_use[l] && cls_valid_i)) begin
        rpt_d[l].multi_bit = cls_multi[l];
        rpt_d[l].first_bit = cls_first[l];
      end
      rpt_d[l].self_test    = st_take[l];
      rpt_d[l].self_test_ok = st_take[l] && st_ok[l];
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_rpt
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rpt_q[l] <= '0;
      end else if (rpt_d[l].valid || rpt_q[l].valid) begin
        rpt_q[l] <= rpt_d[l];
      end
    end
  end

  assign rpt_o = rpt_q;

  always_comb begin
    busy_o = align_busy_i || voted_valid_q != '0;
    for (int l = 0; l < Lanes; l++) begin
      busy_o |= rpt_q[l].valid && !rpt_q[l].self_test;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The assertions sample the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  // No forward without two agreeing voting copies or all three present
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      voted_load != '0 |-> dec_valid_i && (dec_count == 2'd3 || (dec_count == 2'd2 && dec_agree)))
  else $error("opk_wb_voter: forward without majority");

  // A decision is taken only for a candidate
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_take_o |-> dec_valid_i)
  else $error("opk_wb_voter: decision without candidate");

  // Charged cores are voting cores of the slot or cores with a pending charge
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !st_take[0] |-> (rpt_d[0].dis & ~(cls_vote_i | charge_ahead_i | charge_lone_i)) == '0)
  else $error("opk_wb_voter: non-voting core charged");

  // Self test never loads the voted output
  assert property (@(posedge clk_i) disable iff (!rst_ni) (st_take & voted_load) == '0)
  else $error("opk_wb_voter: voted output loaded in a self-test cycle");

  for (genvar l = 1; l < Lanes; l++) begin : g_assert_lane
    assert property (@(posedge clk_i) disable iff (!rst_ni) voted_valid_q[l] |-> voted_valid_q[0])
    else $error("opk_wb_voter: lane %0d forwarded without lane 0", l);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
