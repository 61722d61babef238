// ============================================================================
// opk_fc_formal.sv  Counters of the absent voter lane stay at zero
// ============================================================================

module opk_fc_formal
  import opk_pkg::*;
#(
    parameter opk_cfg_t Cfg = OpkCfgSmall
) (
    input logic clk_i,
    input logic rst_ni,

    input opk_mode_e                         mode_i,
    input logic            [   NumCores-1:0] vote_mask_i,
    input opk_vote_rpt_t   [   NumLanes-1:0] rpt_i,
    input logic            [   NumCores-1:0] late_r_i,
    input logic            [   NumCores-1:0] late_b_i,
    input logic                              ecc_corr_i,
    input logic                              ecc_uncorr_i,
    input logic                              seq_fault_valid_i,
    input opk_fault_code_t                   seq_fault_code_i,
    input logic                              bus_fault_valid_i,
    input opk_fault_code_t                   bus_fault_code_i,
    input logic                              pc_mismatch_i,
    input logic            [    BucketW-1:0] bucket_inc_i,
    input logic            [LeakPeriodW-1:0] leak_period_i,
    input logic            [    BucketW-1:0] bucket_threshold_i,
    input logic            [    BucketW-1:0] pair_threshold_i,
    input logic                              cnt_clear_i,
    input logic            [   NumCores-1:0] readmit_i
);

  logic            [NumCores-1:0]                             excluded;
  logic            [NumCores-1:0]                             permanent;
  logic                                                       resync_req;
  logic            [CoreIdxW-1:0]                             resync_core;
  logic                                                       perm_req;
  logic            [CoreIdxW-1:0]                             perm_core;
  logic                                                       rollback_req;
  logic                                                       safe_req;
  logic                                                       idle;
  logic                                                       fault_valid;
  opk_fault_code_t                                            fault_code;
  logic            [CounterW-1:0]                             drop_count;
  logic            [NumCores-1:0][NumLanes-1:0][CounterW-1:0] counter;
  logic            [NumCores-1:0][ BucketW-1:0]               bucket;
  logic            [ BucketW-1:0]                             pair_bucket;

  opk_fault_class #(
      .Cfg(Cfg)
  ) u_fault_class (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mode_i            (mode_i),
      .vote_mask_i       (vote_mask_i),
      .rpt_i             (rpt_i),
      .late_r_i          (late_r_i),
      .late_b_i          (late_b_i),
      .ecc_corr_i        (ecc_corr_i),
      .ecc_uncorr_i      (ecc_uncorr_i),
      .seq_fault_valid_i (seq_fault_valid_i),
      .seq_fault_code_i  (seq_fault_code_i),
      .bus_fault_valid_i (bus_fault_valid_i),
      .bus_fault_code_i  (bus_fault_code_i),
      .pc_mismatch_i     (pc_mismatch_i),
      .bucket_inc_i      (bucket_inc_i),
      .leak_period_i     (leak_period_i),
      .bucket_threshold_i(bucket_threshold_i),
      .pair_threshold_i  (pair_threshold_i),
      .cnt_clear_i       (cnt_clear_i),
      .readmit_i         (readmit_i),
      .excluded_o        (excluded),
      .permanent_o       (permanent),
      .resync_req_o      (resync_req),
      .resync_core_o     (resync_core),
      .perm_req_o        (perm_req),
      .perm_core_o       (perm_core),
      .rollback_req_o    (rollback_req),
      .safe_req_o        (safe_req),
      .idle_o            (idle),
      .fault_valid_o     (fault_valid),
      .fault_code_o      (fault_code),
      .drop_count_o      (drop_count),
      .counter_o         (counter),
      .bucket_o          (bucket),
      .pair_bucket_o     (pair_bucket)
  );

  // Reset in the first cycle only, every input free after it
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (init_q == !rst_ni);
  end

  always_comb begin
    if (!init_q) begin
      for (int c = 0; c < NumCores; c++) begin
        for (int l = 0; l < NumLanes; l++) begin
          if (!opk_lane_present(Cfg, l)) begin
            assert (counter[c][l] == '0);
          end
        end
      end
    end
  end

endmodule
