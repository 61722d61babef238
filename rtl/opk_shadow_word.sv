// ============================================================================
// opk_shadow_word.sv  Two-slot protected shadow word with flags
// ============================================================================

module opk_shadow_word
  import opk_pkg::*;
  import opk_secded_pkg::*;
#(
    parameter  int unsigned DataW    = 64,
    parameter  int unsigned UpperLsb = DataW,
    localparam int unsigned CodeW    = DataW + opk_secded_check_w(DataW)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  dual_i,
    input  logic                  close_i,
    input  logic                  rollback_i,
    input  logic                  we_i,
    input  logic      [CodeW-1:0] wdata_i,
    input  logic                  upper_i,
    input  logic                  read_i,
    input  opk_copy_e             read_copy_i,
    output logic                  live_valid_o,
    output logic      [CodeW-1:0] live_code_o,
    output logic                  in_place_o,
    output logic                  read_valid_o,
    output logic      [CodeW-1:0] read_code_o,
    output logic                  corr_o,
    output logic                  uncorr_o
);

  // --------------------------------------------------------------------------
  // Flag word
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [1:0] valid;
    logic       written;
    logic       verified;
  } flags_t;

  localparam int unsigned FlagW = $bits(flags_t);
  localparam int unsigned FlagCodeW = FlagW + opk_secded_check_w(FlagW);

  logic   [FlagCodeW-1:0] flag_q;
  logic   [FlagCodeW-1:0] flag_d;
  flags_t                 flags;
  flags_t                 flags_next;
  logic                   flag_single;
  logic                   flag_double;
  logic                   flag_update;
  logic                   flag_use;
  logic                   flag_en;
  logic                   live_slot;
  logic                   target_slot;
  logic                   read_slot;
  logic   [    CodeW-1:0] slot_q      [2];

  opk_secded_dec #(
      .DataW(FlagW)
  ) u_flag_dec (
      .code_i  (flag_q),
      .data_o  (flags),
      .single_o(flag_single),
      .double_o(flag_double)
  );

  // A write in dual mode always lands in the slot that is not verified, so
  // the checkpoint stays intact until the epoch closes. TMR writes in place.
  assign live_slot   = flags.verified ^ flags.written;
  assign target_slot = dual_i ? ~flags.verified : live_slot;

  always_comb begin
    flags_next = flags;

    if (we_i) begin
      flags_next.valid[target_slot] = 1'b1;
      flags_next.written            = flags.written | dual_i;
    end

    if (close_i) begin
      flags_next.verified = flags_next.verified ^ flags_next.written;
      flags_next.written  = 1'b0;
    end else if (rollback_i) begin
      flags_next.written = 1'b0;
    end
  end

  opk_secded_enc #(
      .DataW(FlagW)
  ) u_flag_enc (
      .data_i(flags_next),
      .code_o(flag_d)
  );

  // Corrected flags are written back on every use. A word with an
  // uncorrectable error is held so that each later use reports it again.
  assign flag_update = we_i | close_i | rollback_i;
  assign flag_use = flag_update | read_i;
  // A clean flag word that would be written with its own value is left alone,
  // so that a counter word stepping every cycle keeps its flags unclocked
  assign flag_en = flag_use & ~flag_double & ((flag_update & (flags_next != flags)) | flag_single);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= '0;
    end else if (flag_en) begin
      flag_q <= flag_d;
    end
  end

  // --------------------------------------------------------------------------
  // Data slots
  // --------------------------------------------------------------------------

  // Data bits from UpperLsb up load only with upper_i. The writer lowers it
  // only where it knows that these bits keep their value.
  localparam logic [CodeW-1:0] UpperMask = CodeW'(((CodeW + 1)'(1) << DataW) - ((CodeW + 1)'(1) << UpperLsb));

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    always_ff @(posedge clk_i) begin
      for (int index = 0; index < CodeW; index++) begin
        if (we_i && (target_slot == 1'(slot)) && (!UpperMask[index] || upper_i)) begin
          slot_q[slot][index] <= wdata_i[index];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign live_valid_o = flags.valid[live_slot];
  assign live_code_o  = slot_q[live_slot];
  assign in_place_o   = (target_slot == live_slot);

  assign read_slot    = (read_copy_i == OPK_COPY_VERIFIED) ? flags.verified : live_slot;
  assign read_valid_o = flags.valid[read_slot];
  assign read_code_o  = slot_q[read_slot];

  assign corr_o       = flag_use & flag_single;
  assign uncorr_o     = flag_use & flag_double;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_flags_clean_after_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      flag_en
  ) |-> !flag_single && !flag_double);

  a_close_rollback_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(close_i && rollback_i && dual_i));
`endif

endmodule
