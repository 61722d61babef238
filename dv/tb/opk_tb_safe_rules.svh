// ============================================================================
// opk_tb_safe_rules.svh  Safe-state and voted-master rules of every run
// ============================================================================

  // Largest core offset, 2S at the largest stagger, so the bound holds for
  // every setting a test may write
  localparam int unsigned SafeOffsetMax = 2 * 3;

  bit          safe_rule_seen;
  int unsigned safe_rule_cycle;
  bit          safe_rule_aw_wait;
  bit          safe_rule_ar_wait;
  logic [NumCores-1:0] safe_rule_rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      safe_rule_seen    <= 0;
      safe_rule_aw_wait <= 0;
      safe_rule_ar_wait <= 0;
      safe_rule_rst_n   <= '0;
    end else if (running) begin
      // Error pair and mode follow the safe state in the same cycle
      if (safe_state && (err_p || err_n))
        sub_fail("safe_rules", "error pair low while safe_state_o is high", "both low", $sformatf(
                 "p %b n %b", err_p, err_n));
      if (safe_state != (mode == OPK_MODE_SAFE))
        sub_fail("safe_rules", "mode_o 2 exactly while safe_state_o is high", $sformatf(
                 "safe %b", safe_state), $sformatf("mode %0d", mode));

      if (safe_state && !safe_rule_seen) begin
        if (!extra_count.exists("safe_rules")) add_result("safe_rules");
        safe_rule_seen  <= 1;
        safe_rule_cycle <= cycle;
      end

      // No acknowledge reaches the chip while safe_state_o is high
      if (safe_state && irq_ack_valid)
        sub_fail("safe_rules", "no acknowledge on irq_ack_valid_o while safe_state_o is high", "none",
                 $sformatf("cause %0d", irq_ack_cause));

      // In every mode, only an address already presented in the rise cycle
      // may stay until its handshake. An address raised in the rise cycle
      // itself was decided in the cycle before and is allowed.
      if (safe_rule_seen) begin
        if (m_aw_valid && !safe_rule_aw_wait)
          sub_fail("safe_rules", "no new voted AW after the rise of safe_state_o",
                   $sformatf("none after cycle %0d", safe_rule_cycle), hex_ax(voted_aw()));
        if (m_ar_valid && !safe_rule_ar_wait)
          sub_fail("safe_rules", "no new voted AR after the rise of safe_state_o",
                   $sformatf("none after cycle %0d", safe_rule_cycle), hex_ax(voted_ar()));
      end

      // A release that left before the safe state reaches the last core
      // 2S + 2 cycles after its pulse, and none starts later
      if (safe_rule_seen && int'(cycle) > int'(safe_rule_cycle) + 1 + int'(SafeOffsetMax))
        for (int c = 0; c < int'(NumCores); c++) begin
          if (core_rst_n[c] && !safe_rule_rst_n[c])
            sub_fail("safe_rules", $sformatf("core %0d kept in reset in the safe state", c), $sformatf(
                     "no release after cycle %0d", safe_rule_cycle), "released");
          if (core_resume[c])
            sub_fail("safe_rules", $sformatf("core %0d not resumed in the safe state", c), $sformatf(
                     "no resume after cycle %0d", safe_rule_cycle), "resumed");
        end

      safe_rule_aw_wait <= m_aw_valid && !m_aw_ready;
      safe_rule_ar_wait <= m_ar_valid && !m_ar_ready;
      safe_rule_rst_n   <= core_rst_n;
    end
  end

  // The safe state halts every core it finds running, so by the end of the
  // run no core out of reset is still in its run state
  function automatic void check_safe_halts();
    if (!safe_rule_seen || !rst_n) return;
    for (int c = 0; c < int'(NumCores); c++)
      if (core_rst_n[c] && cores[c].state == CORE_RUN)
        sub_fail("safe_rules", $sformatf("core %0d halted by the safe state of cycle %0d", c,
                 safe_rule_cycle), "halt", "still running");
  endfunction

  // ==========================================================================
  // Outstanding limit on the voted master
  // ==========================================================================

  // A write is in flight from its AW handshake to its B handshake, a read
  // from its AR handshake to its last R beat, counted per ID so that a beat
  // left over from before a block reset is not taken off a newer transaction.
  // A transaction that ends in a cycle no longer counts in that cycle.
  int          master_writes_open [int];
  int          master_reads_open  [int];
  int          master_writes;
  int          master_reads;
  int          master_writes_peak;
  int          master_reads_peak;

  always @(posedge clk) begin
    if (!rst_n) begin
      master_writes_open.delete();
      master_reads_open.delete();
      master_writes = 0;
      master_reads = 0;
    end else if (running) begin
      if ((m_aw_valid && m_aw_ready) || (m_ar_valid && m_ar_ready))
        if (!extra_count.exists("outstanding")) add_result("outstanding");
      if (m_aw_valid && m_aw_ready) begin
        master_writes_open[int'(m_aw_id)] = master_writes_open.exists(int'(m_aw_id)) ?
            master_writes_open[int'(m_aw_id)] + 1 : 1;
        master_writes++;
      end
      if (m_b_valid && m_b_ready && master_writes_open.exists(int'(m_b_id)) &&
          master_writes_open[int'(m_b_id)] > 0) begin
        master_writes_open[int'(m_b_id)]--;
        master_writes--;
      end
      if (m_ar_valid && m_ar_ready) begin
        master_reads_open[int'(m_ar_id)] = master_reads_open.exists(int'(m_ar_id)) ?
            master_reads_open[int'(m_ar_id)] + 1 : 1;
        master_reads++;
      end
      if (m_r_valid && m_r_ready && m_r_last && master_reads_open.exists(int'(m_r_id)) &&
          master_reads_open[int'(m_r_id)] > 0) begin
        master_reads_open[int'(m_r_id)]--;
        master_reads--;
      end
      if (master_writes > master_writes_peak) master_writes_peak = master_writes;
      if (master_reads > master_reads_peak) master_reads_peak = master_reads;
      if (master_writes > int'(Cfg.outstanding))
        sub_fail("outstanding", "voted writes in flight", $sformatf("at most %0d", Cfg.outstanding),
                 $sformatf("%0d", master_writes));
      if (master_reads > int'(Cfg.outstanding))
        sub_fail("outstanding", "voted reads in flight", $sformatf("at most %0d", Cfg.outstanding),
                 $sformatf("%0d", master_reads));
    end
  end
