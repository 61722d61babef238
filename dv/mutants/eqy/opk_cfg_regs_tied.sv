// ============================================================================
// opk_cfg_regs_tied.sv  Register block with absent-lane counters at zero
// ============================================================================

module opk_cfg_regs_tied
  import opk_pkg::*;
#(
    parameter opk_cfg_t Cfg = OpkCfgSmall
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [  ApbAddrW-1:0] apb_paddr_i,
    input  logic [  ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbDataW/8-1:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic [  ApbDataW-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    output opk_ctrl_t ctrl_o,
    output logic      mode_wr_o,
    output logic      counter_clear_o,
    output logic      parity_error_o,

    input opk_mode_e                mode_i,
    input logic      [NumCores-1:0] vote_mask_i,
    input logic      [NumCores-1:0] run_mask_i,
    input logic      [NumCores-1:0] excluded_i,
    input logic      [NumCores-1:0] permanent_i,
    input logic      [NumCores-1:0] deny_i,
    input logic                     safe_i,
    input logic                     resync_active_i,
    input logic                     rollback_active_i,
    input logic                     rejoin_active_i,

    input logic [     NumCores-1:0][NumLanes-1:0][CounterW-1:0] counter_i,
    input logic [     NumCores-1:0][ BucketW-1:0]               bucket_i,
    input logic [      BucketW-1:0]                             pair_bucket_i,
    input logic [NumFaultKinds-1:0]                             fault_set_i,
    input logic [     CounterW-1:0]                             fault_lost_i,

    input logic [NumLanes-1:0][ CoreIdxW-1:0] st_core_i,
    input logic [NumLanes-1:0][FirstBitW-1:0] st_bit_i,
    input logic [NumLanes-1:0][ CounterW-1:0] st_passed_i
);

  // Counters of a lane the build leaves out read zero, as opk_fault_class
  // drives them from reset on
  logic [NumCores-1:0][NumLanes-1:0][CounterW-1:0] counter;

  always_comb begin
    counter = counter_i;
    for (int c = 0; c < NumCores; c++) begin
      for (int l = 0; l < NumLanes; l++) begin
        if (!opk_lane_present(Cfg, l)) begin
          counter[c][l] = '0;
        end
      end
    end
  end

  opk_cfg_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .apb_psel_i       (apb_psel_i),
      .apb_penable_i    (apb_penable_i),
      .apb_pwrite_i     (apb_pwrite_i),
      .apb_paddr_i      (apb_paddr_i),
      .apb_pwdata_i     (apb_pwdata_i),
      .apb_pstrb_i      (apb_pstrb_i),
      .apb_pprot_i      (apb_pprot_i),
      .apb_prdata_o     (apb_prdata_o),
      .apb_pready_o     (apb_pready_o),
      .apb_pslverr_o    (apb_pslverr_o),
      .ctrl_o           (ctrl_o),
      .mode_wr_o        (mode_wr_o),
      .counter_clear_o  (counter_clear_o),
      .parity_error_o   (parity_error_o),
      .mode_i           (mode_i),
      .vote_mask_i      (vote_mask_i),
      .run_mask_i       (run_mask_i),
      .excluded_i       (excluded_i),
      .permanent_i      (permanent_i),
      .deny_i           (deny_i),
      .safe_i           (safe_i),
      .resync_active_i  (resync_active_i),
      .rollback_active_i(rollback_active_i),
      .rejoin_active_i  (rejoin_active_i),
      .counter_i        (counter),
      .bucket_i         (bucket_i),
      .pair_bucket_i    (pair_bucket_i),
      .fault_set_i      (fault_set_i),
      .fault_lost_i     (fault_lost_i),
      .st_core_i        (st_core_i),
      .st_bit_i         (st_bit_i),
      .st_passed_i      (st_passed_i)
  );

endmodule
