// ============================================================================
// opk_pnr_retire_align.sv  Retire aligner at reduced slot depth for layout
// ============================================================================

module opk_pnr_retire_align
  import opk_pkg::*;
  import opk_pnr_pkg::*;
#(
    localparam opk_cfg_t    Cfg   = PnrAlignCfg,
    localparam int unsigned Lanes = Cfg.ret_lanes
) (
    input logic clk_i,
    input logic rst_ni,

    input opk_ret_lane_t [ NumCores-1:0][Lanes-1:0] core_ret_i,
    input logic          [ NumCores-1:0]            vote_mask_i,
    input logic          [HangTimeW-1:0]            hang_time_i,
    input logic                                     dual_mode_i,

    output logic                                     dec_valid_o,
    output logic          [NumCores-1:0]             dec_present_o,
    output logic                                     dec_complete_o,
    output opk_ret_lane_t [NumCores-1:0][Lanes-1:0]  dec_copy_o,
    input  logic                                     dec_take_i,
    input  logic                                     dec_forward_i,

    output logic                                     cls_valid_o,
    output logic          [NumCores-1:0]             cls_present_o,
    output logic          [NumCores-1:0]             cls_vote_o,
    output logic                                     cls_forward_o,
    output logic                                     cls_no_majority_o,
    output logic                                     cls_lone_o,
    output logic          [NumCores-1:0]             cls_late_o,
    output opk_ret_lane_t [NumCores-1:0][Lanes-1:0]  cls_copy_o,

    output logic [NumCores-1:0] charge_ahead_o,
    output logic [NumCores-1:0] charge_lone_o,

    output logic busy_o
);

  if (Cfg.slot_depth <= 2 * MaxStagger + 1) begin : g_bad_depth
    $error("opk_pnr_retire_align: slot depth must exceed 2 x MaxStagger + 1");
  end

  opk_retire_align #(
      .Cfg   (Cfg),
      .lane_t(opk_ret_lane_t)
  ) u_retire_align (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .core_ret_i       (core_ret_i),
      .vote_mask_i      (vote_mask_i),
      .hang_time_i      (hang_time_i),
      .dual_mode_i      (dual_mode_i),
      .dec_valid_o      (dec_valid_o),
      .dec_present_o    (dec_present_o),
      .dec_complete_o   (dec_complete_o),
      .dec_copy_o       (dec_copy_o),
      .dec_take_i       (dec_take_i),
      .dec_forward_i    (dec_forward_i),
      .cls_valid_o      (cls_valid_o),
      .cls_present_o    (cls_present_o),
      .cls_vote_o       (cls_vote_o),
      .cls_forward_o    (cls_forward_o),
      .cls_no_majority_o(cls_no_majority_o),
      .cls_lone_o       (cls_lone_o),
      .cls_late_o       (cls_late_o),
      .cls_copy_o       (cls_copy_o),
      .charge_ahead_o   (charge_ahead_o),
      .charge_lone_o    (charge_lone_o),
      .busy_o           (busy_o)
  );

endmodule
