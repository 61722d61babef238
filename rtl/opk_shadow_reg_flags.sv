// ============================================================================
// opk_shadow_reg_flags.sv  Protected slot and bank flags per register
// ============================================================================

module opk_shadow_reg_flags
  import opk_pkg::*;
  import opk_secded_pkg::*;
#(
    parameter  int unsigned NumRegs = 64,
    parameter  int unsigned Lanes   = 2,
    localparam int unsigned RegW    = $clog2(NumRegs)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            dual_i,
    input  logic                            close_i,
    input  logic                            rollback_i,
    input  logic      [Lanes-1:0]           we_i,
    input  logic      [Lanes-1:0][RegW-1:0] reg_i,
    output logic      [Lanes-1:0]           slot_o,
    input  logic                            read_i,
    input  logic      [ RegW-1:0]           read_reg_i,
    input  opk_copy_e                       read_copy_i,
    output logic                            read_valid_o,
    output logic                            read_slot_o,
    output logic                            read_bank_o,
    output logic                            corr_o,
    output logic                            uncorr_o
);

  // --------------------------------------------------------------------------
  // Flag word layout
  // --------------------------------------------------------------------------

  // The bank field records the lane that wrote the newest value of each slot.
  // It is left out of the code when a single bank exists.
  typedef struct packed {
    logic [1:0] bank;
    logic [1:0] valid;
    logic       written;
    logic       verified;
  } flags_t;

  localparam int unsigned BankFieldW = 2;
  localparam int unsigned FlagW = (Lanes > 1) ? $bits(flags_t) : $bits(flags_t) - BankFieldW;
  localparam int unsigned FlagCodeW = FlagW + opk_secded_check_w(FlagW);

  logic   [FlagCodeW-1:0] flag_q      [NumRegs];
  logic   [FlagCodeW-1:0] flag_d      [NumRegs];
  flags_t                 flags       [NumRegs];
  logic   [  NumRegs-1:0] flag_single;
  logic   [  NumRegs-1:0] flag_double;
  logic   [  NumRegs-1:0] flag_use;
  logic   [  NumRegs-1:0] flag_en;
  logic   [  NumRegs-1:0] target_slot;

  // --------------------------------------------------------------------------
  // Per-register decode, update and encode
  // --------------------------------------------------------------------------

  for (genvar index = 0; index < NumRegs; index++) begin : g_reg
    logic   [FlagW-1:0] data;
    logic   [Lanes-1:0] hit;
    logic               written_now;
    logic               newest_lane;
    logic               live_slot;
    logic               update;
    // The bank field is dropped from the code when one bank exists
    /* verilator lint_off UNUSEDSIGNAL */
    flags_t             next;
    /* verilator lint_on UNUSEDSIGNAL */

    opk_secded_dec #(
        .DataW(FlagW)
    ) u_dec (
        .code_i  (flag_q[index]),
        .data_o  (data),
        .single_o(flag_single[index]),
        .double_o(flag_double[index])
    );

    always_comb begin
      flags[index]            = '0;
      flags[index][FlagW-1:0] = data;
    end

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_hit
      assign hit[lane] = we_i[lane] && (reg_i[lane] == RegW'(index));
    end

    // Lane 1 is younger than lane 0 when both write the register
    always_comb begin
      newest_lane = 1'b0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (hit[lane]) begin
          newest_lane = (lane != 0);
        end
      end
    end

    assign written_now = |hit;
    assign live_slot = flags[index].verified ^ flags[index].written;
    assign target_slot[index] = dual_i ? ~flags[index].verified : live_slot;

    always_comb begin
      next = flags[index];

      if (written_now) begin
        next.valid[target_slot[index]] = 1'b1;
        next.bank[target_slot[index]]  = newest_lane;
        next.written                   = flags[index].written | dual_i;
      end

      if (close_i) begin
        next.verified = next.verified ^ next.written;
        next.written  = 1'b0;
      end else if (rollback_i) begin
        next.written = 1'b0;
      end
    end

    opk_secded_enc #(
        .DataW(FlagW)
    ) u_enc (
        .data_i(next[FlagW-1:0]),
        .code_o(flag_d[index])
    );

    // Corrected flags are written back on every use. A word with an
    // uncorrectable error is held so that each later use reports it again.
    assign update = written_now | close_i | rollback_i;
    assign flag_use[index] = update | (read_i && (read_reg_i == RegW'(index)));
    assign flag_en[index] = flag_use[index] & ~flag_double[index] & (update | flag_single[index]);
  end

  // One gate ahead of the per-register gates, open for any write, close,
  // rollback or read
  logic flags_clk_en;
  logic flags_clk;

  assign flags_clk_en = (we_i != '0) | close_i | rollback_i | read_i;

  opk_clock_gate u_flags_clock_gate (
      .clk_i    (clk_i),
      .en_i     (flags_clk_en),
      .test_en_i(1'b0),
      .clk_o    (flags_clk)
  );

  always_ff @(posedge flags_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < NumRegs; index++) begin
        flag_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NumRegs; index++) begin
        if (flag_en[index]) begin
          flag_q[index] <= flag_d[index];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lookups
  // --------------------------------------------------------------------------

  // Both lanes of a group that write one register get the same slot
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign slot_o[lane] = target_slot[reg_i[lane]];
  end

  flags_t read_flags;

  assign read_flags = flags[read_reg_i];
  assign read_slot_o = (read_copy_i == OPK_COPY_VERIFIED) ? read_flags.verified
                                                         : read_flags.verified ^ read_flags.written;
  assign read_valid_o = read_flags.valid[read_slot_o];
  assign read_bank_o = read_flags.bank[read_slot_o];

  assign corr_o = |(flag_use & flag_single);
  assign uncorr_o = |(flag_use & flag_double);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar index = 0; index < NumRegs; index++) begin : g_assert
    a_flags_clean_after_update :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        flag_en[index]
    ) |-> !flag_single[index] && !flag_double[index]);
  end
`endif

endmodule
