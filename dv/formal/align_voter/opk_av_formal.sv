// ============================================================================
// opk_av_formal.sv  Single-fault masking proof of the aligner and voter
// ============================================================================

module opk_av_formal
  import opk_pkg::*;
#(
    localparam int unsigned RecW      = 8,
    localparam int unsigned RecValueW = RecW - 1,
    localparam int unsigned CountW    = 6,

    // Slot depth and window are reduced with the stagger so that two
    // correct cores keep the margin of the shipped builds:
    // 2 * stagger + window + 2 <= slot depth
    parameter int unsigned ProofDepth   = 8,
    parameter int unsigned ProofWindow  = 4,
    parameter int unsigned ProofStagger = 1
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        ref_valid_i,
    input logic        [RecValueW-1:0] ref_value_i,
    input logic        [     RecW-1:0] bad_ret_i,
    input opk_st_req_t                 st_req_i,

    // Scenario constants, held after the first cycle
    input logic [ CoreIdxW-1:0]      bad_core,
    input logic [ StaggerW-1:0]      stagger,
    input logic [ NumCores-1:0][1:0] rank,
    input logic [HangTimeW-1:0]      hang_time,
    input logic [   CountW-1:0]      watch
);

  localparam int unsigned MaxDelay = 2 * ProofStagger;

  // Retire record reduced to eight bits
  typedef struct packed {
    logic                 valid;
    logic [RecValueW-1:0] value;
  } rec_t;

  localparam opk_cfg_t FormalCfg = '{
      ret_lanes: 1,
      xlen: 8,
      has_fp: 1'b0,
      axi_addr_w: 32,
      axi_data_w: 64,
      axi_id_w: 4,
      outstanding: 4,
      slot_depth: ProofDepth,
      bus_slot_depth: 16,
      resp_entries: 12,
      hold_entries: 32,
      hold_high_water: 24,
      epoch_len: 256,
      window: ProofWindow,
      ram_max_flop_bits: 4096
  };

  // ==========================================================================
  // Scenario constants
  // ==========================================================================

  logic init_q = 1'b1;
  logic [CoreIdxW+StaggerW+2*NumCores+HangTimeW+CountW-1:0] constants_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    constants_q <= {bad_core, stagger, rank, hang_time, watch};
  end

  always_comb begin
    if (!init_q) begin
      assume ({bad_core, stagger, rank, hang_time, watch} == constants_q);
    end
  end

  // Reset in the first cycle only, ranks a permutation, hang time above the
  // largest skew of two correct cores
  always_comb begin
    assume (init_q == !rst_ni);
    assume (bad_core < NumCores);
    assume (stagger <= StaggerW'(ProofStagger));
    assume (rank[0] < 3 && rank[1] < 3 && rank[2] < 3);
    assume (rank[0] != rank[1] && rank[0] != rank[2] && rank[1] != rank[2]);
    assume (hang_time >= HangTimeW'(MaxDelay));
  end

  // ==========================================================================
  // Cores
  // ==========================================================================

  rec_t                     lead;
  rec_t [  MaxDelay:0]      history;
  rec_t [NumCores-1:0][0:0] core_ret;

  assign lead = '{valid: ref_valid_i, value: ref_value_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history[MaxDelay:1] <= '0;
    end else begin
      history[MaxDelay:1] <= history[MaxDelay-1:0];
    end
  end

  assign history[0] = lead;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      logic [OffsetW-1:0] offset;
      case (rank[c])
        2'd1:    offset = OffsetW'(stagger);
        2'd2:    offset = OffsetW'({stagger, 1'b0});
        default: offset = '0;
      endcase
      core_ret[c][0] = (CoreIdxW'(c) == bad_core) ? rec_t'(bad_ret_i) : history[offset];
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                              dec_valid;
  logic          [NumCores-1:0]      dec_present;
  logic                              dec_complete;
  rec_t          [NumCores-1:0][0:0] dec_copy;
  logic                              dec_take;
  logic                              dec_forward;
  logic                              cls_valid;
  logic          [NumCores-1:0]      cls_present;
  logic          [NumCores-1:0]      cls_vote;
  logic                              cls_forward;
  logic                              cls_no_majority;
  logic                              cls_lone;
  logic          [NumCores-1:0]      cls_late;
  rec_t          [NumCores-1:0][0:0] cls_copy;
  logic          [NumCores-1:0]      charge_ahead;
  logic          [NumCores-1:0]      charge_lone;
  logic                              align_busy;
  rec_t          [         0:0]      voted;
  opk_vote_rpt_t [         0:0]      rpt;
  logic                              busy;

  opk_retire_align #(
      .Cfg   (FormalCfg),
      .lane_t(rec_t)
  ) u_align (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .core_ret_i       (core_ret),
      .vote_mask_i      ('1),
      .hang_time_i      (hang_time),
      .dual_mode_i      (1'b0),
      .dec_valid_o      (dec_valid),
      .dec_present_o    (dec_present),
      .dec_complete_o   (dec_complete),
      .dec_copy_o       (dec_copy),
      .dec_take_i       (dec_take),
      .dec_forward_i    (dec_forward),
      .cls_valid_o      (cls_valid),
      .cls_present_o    (cls_present),
      .cls_vote_o       (cls_vote),
      .cls_forward_o    (cls_forward),
      .cls_no_majority_o(cls_no_majority),
      .cls_lone_o       (cls_lone),
      .cls_late_o       (cls_late),
      .cls_copy_o       (cls_copy),
      .charge_ahead_o   (charge_ahead),
      .charge_lone_o    (charge_lone),
      .busy_o           (align_busy)
  );

  opk_wb_voter #(
      .Cfg   (FormalCfg),
      .lane_t(rec_t)
  ) u_voter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .st_req_i         (st_req_i),
      .dec_valid_i      (dec_valid),
      .dec_present_i    (dec_present),
      .dec_complete_i   (dec_complete),
      .dec_copy_i       (dec_copy),
      .dec_take_o       (dec_take),
      .dec_forward_o    (dec_forward),
      .cls_valid_i      (cls_valid),
      .cls_present_i    (cls_present),
      .cls_vote_i       (cls_vote),
      .cls_forward_i    (cls_forward),
      .cls_no_majority_i(cls_no_majority),
      .cls_lone_i       (cls_lone),
      .cls_late_i       (cls_late),
      .cls_copy_i       (cls_copy),
      .charge_ahead_i   (charge_ahead),
      .charge_lone_i    (charge_lone),
      .align_busy_i     (align_busy),
      .voted_o          (voted),
      .rpt_o            (rpt),
      .busy_o           (busy)
  );

  // ==========================================================================
  // Reference bookkeeping
  // ==========================================================================

  // Watch one symbolic group: its fault-free value and its forward position
  logic [CountW-1:0] ref_count_q;
  logic [CountW-1:0] fwd_count_q;
  logic              watch_seen_q;
  rec_t              watch_rec_q;
  logic              majority_q;

  logic [       1:0] present_count;
  logic              pair_equal;

  always_comb begin
    present_count = 2'(dec_present[0]) + 2'(dec_present[1]) + 2'(dec_present[2]);
    pair_equal = 1'b0;
    for (int a = 0; a < NumCores; a++) begin
      for (int b = a + 1; b < NumCores; b++) begin
        if (dec_present[a] && dec_present[b] && dec_copy[a][0] == dec_copy[b][0]) begin
          pair_equal = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q  <= '0;
      fwd_count_q  <= '0;
      watch_seen_q <= 1'b0;
      watch_rec_q  <= '0;
      majority_q   <= 1'b0;
    end else begin
      if (lead.valid && ref_count_q != '1) begin
        ref_count_q <= ref_count_q + 1'b1;
        if (ref_count_q == watch) begin
          watch_seen_q <= 1'b1;
          watch_rec_q  <= lead;
        end
      end
      if (voted[0].valid && fwd_count_q != '1) begin
        fwd_count_q <= fwd_count_q + 1'b1;
      end
      majority_q <= dec_valid && (present_count == 2'd3 || pair_equal);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The forwarded record at the watched position is the fault-free record
  always_comb begin
    if (rst_ni && voted[0].valid && fwd_count_q == watch) begin
      assert (watch_seen_q && voted[0] == watch_rec_q);
    end
  end

  // Nothing is forwarded ahead of the fault-free stream, so no slot twice
  always_comb begin
    if (rst_ni && voted[0].valid && fwd_count_q != '1) begin
      assert (fwd_count_q < ref_count_q);
    end
  end

  // Nothing is forwarded without two agreeing copies or all three present
  always_comb begin
    if (rst_ni && voted[0].valid) begin
      assert (majority_q);
    end
  end

endmodule
