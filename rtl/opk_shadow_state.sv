// ============================================================================
// opk_shadow_state.sv  Live and verified architectural state copies
// ============================================================================

module opk_shadow_state
  import opk_pkg::*;
  import opk_secded_pkg::*;
#(
    parameter  opk_cfg_t    Cfg    = OpkCfgLarge,
    parameter  type         lane_t = logic,
    localparam int unsigned Lanes  = Cfg.ret_lanes,
    localparam int unsigned Xlen   = Cfg.xlen,
    localparam int unsigned IndexW = 6
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  lane_t             [ Lanes-1:0] voted_i,
    input  logic                           halt_capture_i,
    input  logic              [  Xlen-1:0] resume_pc_i,
    input  logic                           resume_priv_i,
    input  logic                           count_cycle_i,
    input  logic                           dual_mode_i,
    input  logic                           epoch_close_i,
    input  logic                           rollback_i,
    input  logic                           rs_req_i,
    input  opk_copy_e                      rs_copy_i,
    input  opk_restore_kind_e              rs_kind_i,
    input  logic              [IndexW-1:0] rs_index_i,
    output logic                           rs_valid_o,
    output logic              [  Xlen-1:0] rs_data_o,
    output logic                           rs_priv_o,
    output logic                           ecc_corr_o,
    output logic                           ecc_uncorr_o,
    output logic                           idle_o
);

  localparam int unsigned NumRegs = opk_num_regs(Cfg);
  localparam int unsigned RegW = $clog2(NumRegs);
  localparam int unsigned RamDepth = 2 * NumRegs;
  localparam int unsigned RamAddrW = RegW + 1;
  localparam int unsigned CodeW = Xlen + opk_secded_check_w(Xlen);
  localparam int unsigned PrivCodeW = 1 + opk_secded_check_w(1);
  localparam int unsigned LaneCountW = $clog2(Lanes + 1);

  // ==========================================================================
  // Encode stage
  // ==========================================================================

  logic [    Lanes-1:0]               rd_we;
  logic [    Lanes-1:0]               csr_we;
  logic [    Lanes-1:0]               trap;
  logic [    Lanes-1:0][    RegW-1:0] rd_reg;
  logic [    Lanes-1:0][CsrSlotW-1:0] csr_slot;
  logic [    Lanes-1:0][   CodeW-1:0] rd_code;
  logic [    Lanes-1:0][   CodeW-1:0] csr_code;
  logic [    Lanes-1:0][   CodeW-1:0] pc_code;
  logic [    CodeW-1:0]               resume_pc_code;
  logic [PrivCodeW-1:0]               resume_priv_code;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic                  reg_present;
    logic                  csr_tracked;
    logic [  CsrSlotW-1:0] csr_lookup;
    logic [LaneCountW-1:0] younger;
    logic [      Xlen-1:0] csr_value;

    // Register number, FP registers above the integer ones
    if (Cfg.has_fp) begin : g_fp
      assign rd_reg[lane] = {voted_i[lane].rd_fp, voted_i[lane].rd_idx};
      assign reg_present  = voted_i[lane].rd_fp || (voted_i[lane].rd_idx != '0);
    end else begin : g_int
      assign rd_reg[lane] = voted_i[lane].rd_idx;
      assign reg_present  = !voted_i[lane].rd_fp && (voted_i[lane].rd_idx != '0);
    end

    // x0 and, in the small build, FP targets are dropped
    assign rd_we[lane] = voted_i[lane].valid && voted_i[lane].rd_valid
                      && !voted_i[lane].trap_valid && reg_present;
    assign trap[lane] = voted_i[lane].valid && voted_i[lane].trap_valid;

    // Tracked CSR lookup
    always_comb begin
      csr_tracked = 1'b0;
      csr_lookup  = '0;
      for (int unsigned slot = 0; slot < NumTrackedCsrs; slot++) begin
        if ((voted_i[lane].csr_addr == opk_csr_addr(
                opk_csr_slot_e'(slot)
            )) && ((slot != 32'(OPK_CSR_FCSR)) || Cfg.has_fp)) begin
          csr_tracked = 1'b1;
          csr_lookup  = CsrSlotW'(slot);
        end
      end
    end

    // A trap record carries the new mstatus in its CSR field
    assign csr_we[lane] = trap[lane]
                       || (voted_i[lane].valid && voted_i[lane].csr_valid && csr_tracked);
    assign csr_slot[lane] = trap[lane] ? CsrSlotW'(OPK_CSR_MSTATUS) : csr_lookup;

    // A minstret write is the value seen after its own instruction, so the
    // younger lanes of the group still count on top of it. Trap records
    // retire nothing.
    always_comb begin
      younger = '0;
      for (int other = lane + 1; other < Lanes; other++) begin
        younger = younger + ((voted_i[other].valid && !voted_i[other].trap_valid) ? LaneCountW'(1) : '0);
      end
    end

    assign csr_value = (csr_slot[lane] == CsrSlotW'(OPK_CSR_MINSTRET))
                     ? voted_i[lane].csr_value + Xlen'(younger)
                     : voted_i[lane].csr_value;

    opk_secded_enc #(
        .DataW(Xlen)
    ) u_rd_enc (
        .data_i(voted_i[lane].rd_value),
        .code_o(rd_code[lane])
    );

    opk_secded_enc #(
        .DataW(Xlen)
    ) u_csr_enc (
        .data_i(csr_value),
        .code_o(csr_code[lane])
    );

    opk_secded_enc #(
        .DataW(Xlen)
    ) u_pc_enc (
        .data_i(voted_i[lane].pc),
        .code_o(pc_code[lane])
    );
  end

  opk_secded_enc #(
      .DataW(Xlen)
  ) u_resume_pc_enc (
      .data_i(resume_pc_i),
      .code_o(resume_pc_code)
  );

  opk_secded_enc #(
      .DataW(1)
  ) u_resume_priv_enc (
      .data_i(resume_priv_i),
      .code_o(resume_priv_code)
  );

  // Stage, read and pulse registers, on the pipeline group gate below
  logic                                 pipe_clk_en;
  logic                                 pipe_clk;

  // Stage registers
  logic [    Lanes-1:0]                 lane_valid_q;
  logic [    Lanes-1:0]                 rd_we_q;
  logic [    Lanes-1:0]                 csr_we_q;
  logic [    Lanes-1:0]                 trap_q;
  logic [    Lanes-1:0][      RegW-1:0] rd_reg_q;
  logic [    Lanes-1:0][  CsrSlotW-1:0] csr_slot_q;
  logic [    Lanes-1:0][     CodeW-1:0] rd_code_q;
  logic [    Lanes-1:0][     CodeW-1:0] csr_code_q;
  logic [    Lanes-1:0][     CodeW-1:0] pc_code_q;
  logic [    Lanes-1:0][TrapCauseW-1:0] cause_q;
  logic                                 count_q;
  logic                                 capture_q;
  logic                                 close_q;
  logic                                 rollback_q;
  logic                                 dual_q;
  logic [    CodeW-1:0]                 resume_pc_code_q;
  logic [PrivCodeW-1:0]                 resume_priv_code_q;

  // Stage flags and sequence strobes load together, and only when one of
  // them changes, so that a steady idle stage keeps its clock gated
  logic [    Lanes-1:0]                 lane_valid_d;
  logic                                 close_d;
  logic                                 stage_load;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_valid_d[lane] = voted_i[lane].valid && !voted_i[lane].trap_valid;
    end
  end

  assign close_d = epoch_close_i | (dual_q & ~dual_mode_i);
  assign stage_load = ({lane_valid_d, rd_we, csr_we, trap} != {lane_valid_q, rd_we_q, csr_we_q, trap_q})
                   || ({count_cycle_i, halt_capture_i, close_d, rollback_i, dual_mode_i}
                       != {count_q, capture_q, close_q, rollback_q, dual_q});

  // Leaving dual mode closes the open epoch, because TMR mode keeps the
  // verified copy equal to the live one
  always_ff @(posedge pipe_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
      rd_we_q      <= '0;
      csr_we_q     <= '0;
      trap_q       <= '0;
      count_q      <= 1'b0;
      capture_q    <= 1'b0;
      close_q      <= 1'b0;
      rollback_q   <= 1'b0;
      dual_q       <= 1'b0;
    end else if (stage_load) begin
      lane_valid_q <= lane_valid_d;
      rd_we_q      <= rd_we;
      csr_we_q     <= csr_we;
      trap_q       <= trap;
      count_q      <= count_cycle_i;
      capture_q    <= halt_capture_i;
      close_q      <= close_d;
      rollback_q   <= rollback_i;
      dual_q       <= dual_mode_i;
    end
  end

  always_ff @(posedge pipe_clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (rd_we[lane]) begin
        rd_reg_q[lane] <= rd_reg[lane];
      end
      if (rd_we[lane] || trap[lane]) begin
        rd_code_q[lane] <= rd_code[lane];
      end
      if (csr_we[lane]) begin
        csr_slot_q[lane] <= csr_slot[lane];
        csr_code_q[lane] <= csr_code[lane];
      end
      if (trap[lane]) begin
        pc_code_q[lane] <= pc_code[lane];
        cause_q[lane]   <= voted_i[lane].trap_cause;
      end
    end
  end


  always_ff @(posedge pipe_clk) begin
    if (halt_capture_i) begin
      resume_pc_code_q   <= resume_pc_code;
      resume_priv_code_q <= resume_priv_code;
    end
  end

  // ==========================================================================
  // Write stage
  // ==========================================================================

  logic [Lanes-1:0] write_slot;
  logic             reg_read;
  logic [ RegW-1:0] read_reg;
  logic             read_reg_valid;
  logic             read_reg_slot;
  logic             read_reg_bank;
  logic             flags_corr;
  logic             flags_uncorr;

  opk_shadow_reg_flags #(
      .NumRegs(NumRegs),
      .Lanes  (Lanes)
  ) u_reg_flags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dual_i      (dual_q),
      .close_i     (close_q),
      .rollback_i  (rollback_q),
      .we_i        (rd_we_q),
      .reg_i       (rd_reg_q),
      .slot_o      (write_slot),
      .read_i      (reg_read),
      .read_reg_i  (read_reg),
      .read_copy_i (rs_copy_i),
      .read_valid_o(read_reg_valid),
      .read_slot_o (read_reg_slot),
      .read_bank_o (read_reg_bank),
      .corr_o      (flags_corr),
      .uncorr_o    (flags_uncorr)
  );

  // Register banks, one per retire lane
  logic [   Lanes-1:0]            bank_re;
  logic [RamAddrW-1:0]            bank_raddr;
  logic [   Lanes-1:0][CodeW-1:0] bank_rdata;

  for (genvar bank = 0; bank < Lanes; bank++) begin : g_bank
    // The row gates of the RAM sit behind one gate per bank, open for a
    // write or a read of that bank
    logic ram_clk;

    opk_clock_gate u_ram_clock_gate (
        .clk_i    (clk_i),
        .en_i     (rd_we_q[bank] || bank_re[bank]),
        .test_en_i(1'b0),
        .clk_o    (ram_clk)
    );

    opk_ram_1r1w #(
        .Depth(RamDepth),
        .Width(CodeW)
    ) u_ram (
        .clk_i  (ram_clk),
        .we_i   (rd_we_q[bank]),
        .waddr_i({write_slot[bank], rd_reg_q[bank]}),
        .wdata_i(rd_code_q[bank]),
        .re_i   (bank_re[bank]),
        .raddr_i(bank_raddr),
        .rdata_o(bank_rdata[bank])
    );
  end

  // CSR, counter, PC and privilege words
  logic                 csr_read;
  logic                 csr_read_valid;
  logic [    CodeW-1:0] csr_read_code;
  logic                 priv_read_valid;
  logic [PrivCodeW-1:0] priv_read_code;
  logic                 csr_corr;
  logic                 csr_uncorr;

  opk_shadow_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dual_i            (dual_q),
      .close_i           (close_q),
      .rollback_i        (rollback_q),
      .valid_i           (lane_valid_q),
      .csr_we_i          (csr_we_q),
      .csr_slot_i        (csr_slot_q),
      .csr_code_i        (csr_code_q),
      .trap_i            (trap_q),
      .pc_code_i         (pc_code_q),
      .value_code_i      (rd_code_q),
      .cause_i           (cause_q),
      .count_i           (count_q),
      .capture_i         (capture_q),
      .resume_pc_code_i  (resume_pc_code_q),
      .resume_priv_code_i(resume_priv_code_q),
      .read_i            (csr_read),
      .read_pc_i         (rs_kind_i == OPK_RESTORE_PC),
      .read_slot_i       (rs_index_i[CsrSlotW-1:0]),
      .read_copy_i       (rs_copy_i),
      .read_valid_o      (csr_read_valid),
      .read_code_o       (csr_read_code),
      .priv_valid_o      (priv_read_valid),
      .priv_code_o       (priv_read_code),
      .corr_o            (csr_corr),
      .uncorr_o          (csr_uncorr)
  );

  // ==========================================================================
  // Restore read
  // ==========================================================================

  typedef enum logic [1:0] {
    SourceZero = 2'd0,
    SourceBank = 2'd1,
    SourceCsr  = 2'd2
  } source_e;

  // Request stage
  logic    csr_index_ok;
  source_e source;

  assign csr_index_ok = (rs_index_i < IndexW'(NumTrackedCsrs));

  if (Cfg.has_fp) begin : g_read_fp
    logic kind_fp;

    assign kind_fp  = (rs_kind_i == OPK_RESTORE_FP);
    assign read_reg = {kind_fp, rs_index_i[RegIdxW-1:0]};
    assign reg_read = rs_req_i && ((rs_kind_i == OPK_RESTORE_INT) || kind_fp);
  end else begin : g_read_int
    assign read_reg = rs_index_i[RegIdxW-1:0];
    assign reg_read = rs_req_i && (rs_kind_i == OPK_RESTORE_INT);
  end

  assign csr_read = rs_req_i && ((rs_kind_i == OPK_RESTORE_PC)
                              || ((rs_kind_i == OPK_RESTORE_CSR) && csr_index_ok));

  // Only the bank that holds the newest value of the slot is read
  for (genvar bank = 0; bank < Lanes; bank++) begin : g_bank_re
    assign bank_re[bank] = reg_read && read_reg_valid && (read_reg_bank == 1'(bank));
  end

  assign bank_raddr = {read_reg_slot, read_reg};

  always_comb begin
    source = SourceZero;
    if (reg_read && read_reg_valid) begin
      source = SourceBank;
    end else if (csr_read && csr_read_valid) begin
      source = SourceCsr;
    end
  end

  // RAM stage
  logic                    read_valid_q;
  source_e                 source_q;
  logic                    read_bank_q;
  logic                    read_pc_q;
  logic                    priv_valid_q;
  logic    [    CodeW-1:0] read_csr_code_q;
  logic    [PrivCodeW-1:0] read_priv_code_q;

  always_ff @(posedge pipe_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q     <= SourceZero;
      read_bank_q  <= 1'b0;
      read_pc_q    <= 1'b0;
      priv_valid_q <= 1'b0;
    end else if (rs_req_i) begin
      source_q     <= source;
      read_bank_q  <= read_reg_bank;
      read_pc_q    <= (rs_kind_i == OPK_RESTORE_PC);
      priv_valid_q <= (rs_kind_i == OPK_RESTORE_PC) && priv_read_valid;
    end
  end

  always_ff @(posedge pipe_clk) begin
    if (csr_read && csr_read_valid) begin
      read_csr_code_q <= csr_read_code;
    end
    if (rs_req_i && (rs_kind_i == OPK_RESTORE_PC)) begin
      read_priv_code_q <= priv_read_code;
    end
  end

  // Decode stage
  logic [CodeW-1:0] read_code;
  logic [ Xlen-1:0] read_data;
  logic             read_single;
  logic             read_double;
  logic             priv_data;
  logic             priv_single;
  logic             priv_double;
  logic             data_used;
  logic             priv_used;

  always_comb begin
    read_code = read_csr_code_q;
    if (source_q == SourceBank) begin
      read_code = bank_rdata[0];
      for (int bank = 1; bank < Lanes; bank++) begin
        if (read_bank_q == 1'(bank)) begin
          read_code = bank_rdata[bank];
        end
      end
    end
  end

  opk_secded_dec #(
      .DataW(Xlen)
  ) u_read_dec (
      .code_i  (read_code),
      .data_o  (read_data),
      .single_o(read_single),
      .double_o(read_double)
  );

  opk_secded_dec #(
      .DataW(1)
  ) u_priv_dec (
      .code_i  (read_priv_code_q),
      .data_o  (priv_data),
      .single_o(priv_single),
      .double_o(priv_double)
  );

  assign data_used = read_valid_q && (source_q != SourceZero);
  assign priv_used = read_valid_q && read_pc_q && priv_valid_q;

  // Output stage
  logic            rs_valid_q;
  logic [Xlen-1:0] rs_data_q;
  logic            rs_priv_q;


  always_ff @(posedge pipe_clk) begin
    if (read_valid_q) begin
      rs_data_q <= data_used ? read_data : '0;
      rs_priv_q <= priv_used & priv_data;
    end
  end

  assign rs_valid_o = rs_valid_q;
  assign rs_data_o  = rs_data_q;
  assign rs_priv_o  = rs_priv_q;

  // ==========================================================================
  // Error pulses and status
  // ==========================================================================

  logic ecc_corr_q;
  logic ecc_uncorr_q;

  logic ecc_corr_d;
  logic ecc_uncorr_d;

  assign ecc_corr_d = flags_corr | csr_corr | (data_used & read_single) | (priv_used & priv_single);
  assign ecc_uncorr_d = flags_uncorr | csr_uncorr | (data_used & read_double)
                      | (priv_used & priv_double);

  // Read valids and error pulses, one enable for the group
  logic pulse_load;

  assign pulse_load = rs_req_i || read_valid_q || rs_valid_q
                   || ({ecc_corr_d, ecc_uncorr_d} != {ecc_corr_q, ecc_uncorr_q});

  always_ff @(posedge pipe_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      rs_valid_q   <= 1'b0;
      ecc_corr_q   <= 1'b0;
      ecc_uncorr_q <= 1'b0;
    end else if (pulse_load) begin
      read_valid_q <= rs_req_i;
      rs_valid_q   <= read_valid_q;
      ecc_corr_q   <= ecc_corr_d;
      ecc_uncorr_q <= ecc_uncorr_d;
    end
  end

  // ==========================================================================
  // Pipeline group gate
  // ==========================================================================

  // Open for a record, a flag or strobe change, a halt capture or a restore
  // read, the only cycles in which a register of this level loads
  assign pipe_clk_en = stage_load || pulse_load || halt_capture_i || ({rd_we, csr_we, trap} != '0);

  opk_clock_gate u_pipe_clock_gate (
      .clk_i    (clk_i),
      .en_i     (pipe_clk_en),
      .test_en_i(1'b0),
      .clk_o    (pipe_clk)
  );

  assign ecc_corr_o = ecc_corr_q;
  assign ecc_uncorr_o = ecc_uncorr_q;

  assign idle_o = !((|lane_valid_q) || (|csr_we_q) || (|trap_q) || count_q || capture_q
                    || close_q || rollback_q || read_valid_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The multi-cycle sequence samples the reset on the clock for its disable
  /* verilator lint_off SYNCASYNCNET */
  a_restore_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_req_i |-> ##2 rs_valid_o);
  /* verilator lint_on SYNCASYNCNET */

  a_restore_no_spurious :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_valid_o |-> $past(rs_req_i, 2));

  // The pipeline gate is open for every write behind it
  a_pipe_gate_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_load || ({rd_we, csr_we, trap} != '0) || halt_capture_i || rs_req_i || read_valid_q
      || pulse_load |-> pipe_clk_en);

  a_close_rollback_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(epoch_close_i && rollback_i));

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_assert_lane
    a_write_only_forwarded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_we_q[lane] |-> $past(
        voted_i[lane].valid && voted_i[lane].rd_valid
    ));

    a_csr_only_forwarded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) csr_we_q[lane] |-> $past(
        voted_i[lane].valid
    ));
  end
`endif

endmodule
