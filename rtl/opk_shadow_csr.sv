// ============================================================================
// opk_shadow_csr.sv  Shadow CSRs, counters, resume PC and privilege
// ============================================================================

module opk_shadow_csr
  import opk_pkg::*;
  import opk_secded_pkg::*;
#(
    parameter  opk_cfg_t    Cfg       = OpkCfgLarge,
    localparam int unsigned Lanes     = Cfg.ret_lanes,
    localparam int unsigned Xlen      = Cfg.xlen,
    localparam int unsigned CodeW     = Xlen + opk_secded_check_w(Xlen),
    localparam int unsigned PrivCodeW = 1 + opk_secded_check_w(1)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      dual_i,
    input  logic                                      close_i,
    input  logic                                      rollback_i,
    input  logic      [    Lanes-1:0]                 valid_i,
    input  logic      [    Lanes-1:0]                 csr_we_i,
    input  logic      [    Lanes-1:0][  CsrSlotW-1:0] csr_slot_i,
    input  logic      [    Lanes-1:0][     CodeW-1:0] csr_code_i,
    input  logic      [    Lanes-1:0]                 trap_i,
    input  logic      [    Lanes-1:0][     CodeW-1:0] pc_code_i,
    input  logic      [    Lanes-1:0][     CodeW-1:0] value_code_i,
    input  logic      [    Lanes-1:0][TrapCauseW-1:0] cause_i,
    input  logic                                      count_i,
    input  logic                                      capture_i,
    input  logic      [    CodeW-1:0]                 resume_pc_code_i,
    input  logic      [PrivCodeW-1:0]                 resume_priv_code_i,
    input  logic                                      read_i,
    input  logic                                      read_pc_i,
    input  logic      [ CsrSlotW-1:0]                 read_slot_i,
    input  opk_copy_e                                 read_copy_i,
    output logic                                      read_valid_o,
    output logic      [    CodeW-1:0]                 read_code_o,
    output logic                                      priv_valid_o,
    output logic      [PrivCodeW-1:0]                 priv_code_o,
    output logic                                      corr_o,
    output logic                                      uncorr_o
);

  // The resume PC sits after the tracked CSRs in one word array
  localparam int unsigned NumWords = NumTrackedCsrs + 1;
  localparam int unsigned PcWord = NumTrackedCsrs;
  localparam int unsigned CauseCodeW = 5;
  localparam int unsigned LaneCountW = $clog2(Lanes + 1);

  // --------------------------------------------------------------------------
  // Trap causes
  // --------------------------------------------------------------------------

  logic [Lanes-1:0][CodeW-1:0] cause_code;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_cause
    logic [Xlen-1:0] mcause;

    assign mcause = {
      cause_i[lane][TrapCauseW-1], {(Xlen - CauseCodeW - 1) {1'b0}}, cause_i[lane][CauseCodeW-1:0]
    };

    opk_secded_enc #(
        .DataW(Xlen)
    ) u_enc (
        .data_i(mcause),
        .code_o(cause_code[lane])
    );
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  // Only the counter words read their live slot
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  NumWords-1:0]            live_valid;
  logic [  NumWords-1:0][CodeW-1:0] live_code;
  logic [  NumWords-1:0]            in_place;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      Xlen-1:0]            mcycle_live;
  logic [      Xlen-1:0]            minstret_live;
  logic [      Xlen-1:0]            mcycle_next;
  logic [      Xlen-1:0]            minstret_next;
  logic [     CodeW-1:0]            mcycle_next_code;
  logic [     CodeW-1:0]            minstret_next_code;
  logic                             mcycle_single;
  logic                             mcycle_double;
  logic                             minstret_single;
  logic                             minstret_double;
  logic [LaneCountW-1:0]            retired;
  logic                             mcycle_step;
  logic                             minstret_step;
  logic                             mcycle_written;
  logic                             minstret_written;

  opk_secded_dec #(
      .DataW(Xlen)
  ) u_mcycle_dec (
      .code_i  (live_code[OPK_CSR_MCYCLE]),
      .data_o  (mcycle_live),
      .single_o(mcycle_single),
      .double_o(mcycle_double)
  );

  opk_secded_dec #(
      .DataW(Xlen)
  ) u_minstret_dec (
      .code_i  (live_code[OPK_CSR_MINSTRET]),
      .data_o  (minstret_live),
      .single_o(minstret_single),
      .double_o(minstret_double)
  );

  // A counter that was never written counts up from zero
  always_comb begin
    retired = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      retired = retired + (valid_i[lane] ? LaneCountW'(1) : '0);
    end
  end

  assign mcycle_next   = (live_valid[OPK_CSR_MCYCLE] ? mcycle_live : '0) + Xlen'(1'b1);
  assign minstret_next = (live_valid[OPK_CSR_MINSTRET] ? minstret_live : '0) + Xlen'(retired);

  opk_secded_enc #(
      .DataW(Xlen)
  ) u_mcycle_enc (
      .data_i(mcycle_next),
      .code_o(mcycle_next_code)
  );

  opk_secded_enc #(
      .DataW(Xlen)
  ) u_minstret_enc (
      .data_i(minstret_next),
      .code_o(minstret_next_code)
  );

  // A CSR write to a counter replaces the step of that cycle
  always_comb begin
    mcycle_written   = 1'b0;
    minstret_written = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (csr_we_i[lane] && (csr_slot_i[lane] == CsrSlotW'(OPK_CSR_MCYCLE))) begin
        mcycle_written = 1'b1;
      end
      if (csr_we_i[lane] && (csr_slot_i[lane] == CsrSlotW'(OPK_CSR_MINSTRET))) begin
        minstret_written = 1'b1;
      end
    end
  end

  assign mcycle_step   = count_i & ~mcycle_written;
  assign minstret_step = (|valid_i) & ~minstret_written;

  // mcycle write mask
  localparam int unsigned CycleLowW = 4;

  logic mcycle_clean_step;
  logic mcycle_upper;

  // A step of a clean count in its own slot changes the check bits and the
  // low data bits, and the upper data bits only on a carry out of the low
  // ones. The upper bits therefore load once in 2**CycleLowW steps.
  assign mcycle_clean_step = mcycle_step & live_valid[OPK_CSR_MCYCLE] & in_place[OPK_CSR_MCYCLE]
                           & ~mcycle_single & ~mcycle_double;
  assign mcycle_upper = !mcycle_clean_step || (&mcycle_live[CycleLowW-1:0]);

  // --------------------------------------------------------------------------
  // Word writes
  // --------------------------------------------------------------------------

  // The FP status word is absent in the small build
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumWords-1:0]            word_we;
  logic [NumWords-1:0][CodeW-1:0] word_code;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lanes are applied oldest first so that lane 1 wins a shared target
  always_comb begin
    word_we   = '0;
    word_code = '0;

    for (int lane = 0; lane < Lanes; lane++) begin
      for (int slot = 0; slot < NumTrackedCsrs; slot++) begin
        if (csr_we_i[lane] && (csr_slot_i[lane] == CsrSlotW'(slot))) begin
          word_we[slot]   = 1'b1;
          word_code[slot] = csr_code_i[lane];
        end
      end

      if (trap_i[lane]) begin
        word_we[OPK_CSR_MEPC]     = 1'b1;
        word_code[OPK_CSR_MEPC]   = pc_code_i[lane];
        word_we[OPK_CSR_MCAUSE]   = 1'b1;
        word_code[OPK_CSR_MCAUSE] = cause_code[lane];
        word_we[OPK_CSR_MTVAL]    = 1'b1;
        word_code[OPK_CSR_MTVAL]  = value_code_i[lane];
      end
    end

    if (mcycle_step) begin
      word_we[OPK_CSR_MCYCLE]   = 1'b1;
      word_code[OPK_CSR_MCYCLE] = mcycle_next_code;
    end

    if (minstret_step) begin
      word_we[OPK_CSR_MINSTRET]   = 1'b1;
      word_code[OPK_CSR_MINSTRET] = minstret_next_code;
    end

    if (capture_i) begin
      word_we[PcWord]   = 1'b1;
      word_code[PcWord] = resume_pc_code_i;
    end
  end

  // --------------------------------------------------------------------------
  // Words
  // --------------------------------------------------------------------------

  // One gate ahead of the word gates, open for any use of a word. mcycle
  // steps in every cycle while the cores run, so it takes the clock directly.
  // The reset is asynchronous and needs no clock, so it is kept out of the
  // enable.
  localparam logic [NumWords-1:0] CycleWord = NumWords'(1) << OPK_CSR_MCYCLE;

  logic words_clk_en;
  logic words_clk;
  logic priv_we;

  assign words_clk_en = ((word_we & ~CycleWord) != '0) | priv_we | close_i | rollback_i | read_i;

  opk_clock_gate u_words_clock_gate (
      .clk_i    (clk_i),
      .en_i     (words_clk_en),
      .test_en_i(1'b0),
      .clk_o    (words_clk)
  );

  logic [NumWords-1:0]            word_read;
  logic [NumWords-1:0]            word_read_valid;
  logic [NumWords-1:0][CodeW-1:0] word_read_code;
  logic [NumWords-1:0]            word_corr;
  logic [NumWords-1:0]            word_uncorr;

  for (genvar word = 0; word < NumWords; word++) begin : g_word
    // The FP status register exists only with the FP register file
    localparam bit Present = (word != int'(OPK_CSR_FCSR)) || Cfg.has_fp;

    assign word_read[word] = read_i && (read_pc_i ? (word == PcWord)
                                                  : (read_slot_i == CsrSlotW'(word)));

    if (Present) begin : g_on
      localparam bit Cycle = (word == int'(OPK_CSR_MCYCLE));

      opk_shadow_word #(
          .DataW   (Xlen),
          .UpperLsb(Cycle ? CycleLowW : Xlen)
      ) u_word (
          .clk_i       (Cycle ? clk_i : words_clk),
          .rst_ni      (rst_ni),
          .dual_i      (dual_i),
          .close_i     (close_i),
          .rollback_i  (rollback_i),
          .we_i        (word_we[word]),
          .wdata_i     (word_code[word]),
          .upper_i     (Cycle ? mcycle_upper : 1'b1),
          .read_i      (word_read[word]),
          .read_copy_i (read_copy_i),
          .live_valid_o(live_valid[word]),
          .live_code_o (live_code[word]),
          .in_place_o  (in_place[word]),
          .read_valid_o(word_read_valid[word]),
          .read_code_o (word_read_code[word]),
          .corr_o      (word_corr[word]),
          .uncorr_o    (word_uncorr[word])
      );
    end else begin : g_off
      assign live_valid[word]      = 1'b0;
      assign live_code[word]       = '0;
      assign in_place[word]        = 1'b0;
      assign word_read_valid[word] = 1'b0;
      assign word_read_code[word]  = '0;
      assign word_corr[word]       = 1'b0;
      assign word_uncorr[word]     = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Privilege
  // --------------------------------------------------------------------------

  logic [PrivCodeW-1:0] priv_machine_code;
  logic [PrivCodeW-1:0] priv_code;
  // The privilege word never steps, so its live slot is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 priv_live_valid;
  logic [PrivCodeW-1:0] priv_live_code;
  logic                 priv_in_place;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 priv_corr;
  logic                 priv_uncorr;

  opk_secded_enc #(
      .DataW(1)
  ) u_priv_machine_enc (
      .data_i(OPK_PRIV_M),
      .code_o(priv_machine_code)
  );

  // A halt capture is younger than any trap of the same cycle
  assign priv_we   = capture_i | (|trap_i);
  assign priv_code = capture_i ? resume_priv_code_i : priv_machine_code;

  opk_shadow_word #(
      .DataW(1)
  ) u_priv (
      .clk_i       (words_clk),
      .rst_ni      (rst_ni),
      .dual_i      (dual_i),
      .close_i     (close_i),
      .rollback_i  (rollback_i),
      .we_i        (priv_we),
      .wdata_i     (priv_code),
      .upper_i     (1'b1),
      .read_i      (read_i & read_pc_i),
      .read_copy_i (read_copy_i),
      .live_valid_o(priv_live_valid),
      .live_code_o (priv_live_code),
      .in_place_o  (priv_in_place),
      .read_valid_o(priv_valid_o),
      .read_code_o (priv_code_o),
      .corr_o      (priv_corr),
      .uncorr_o    (priv_uncorr)
  );

  // --------------------------------------------------------------------------
  // Read select and errors
  // --------------------------------------------------------------------------

  always_comb begin
    read_valid_o = 1'b0;
    read_code_o  = '0;
    for (int word = 0; word < NumWords; word++) begin
      if (word_read[word]) begin
        read_valid_o = word_read_valid[word];
        read_code_o  = word_read_code[word];
      end
    end
  end

  assign corr_o = (|word_corr) | priv_corr
                | (mcycle_step & live_valid[OPK_CSR_MCYCLE] & mcycle_single)
                | (minstret_step & live_valid[OPK_CSR_MINSTRET] & minstret_single);

  assign uncorr_o = (|word_uncorr) | priv_uncorr
                  | (mcycle_step & live_valid[OPK_CSR_MCYCLE] & mcycle_double)
                  | (minstret_step & live_valid[OPK_CSR_MINSTRET] & minstret_double);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_word_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(word_read));

  // The upper mcycle bits already hold their next value when left unloaded
  a_mcycle_upper_unchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_we[OPK_CSR_MCYCLE] && !mcycle_upper |-> in_place[OPK_CSR_MCYCLE]
      && word_code[OPK_CSR_MCYCLE][Xlen-1:CycleLowW] == live_code[OPK_CSR_MCYCLE][Xlen-1:CycleLowW]);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_assert
    a_csr_slot_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_we_i[lane] |-> (csr_slot_i[lane] < CsrSlotW'(NumTrackedCsrs)));
  end
`endif

endmodule
