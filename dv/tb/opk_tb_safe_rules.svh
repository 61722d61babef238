// ============================================================================
// opk_tb_safe_rules.svh  Safe-state port rules checked in every run
// ============================================================================

  // Largest core offset, 2S at the largest stagger, so the bound holds for
  // every setting a test may write
  localparam int unsigned SafeOffsetMax = 2 * 3;

  bit          safe_rule_seen;
  bit          safe_rule_from_tmr;
  int unsigned safe_rule_cycle;
  opk_mode_e   safe_rule_mode;
  bit          safe_rule_aw_wait;
  bit          safe_rule_ar_wait;
  logic [NumCores-1:0] safe_rule_rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      safe_rule_seen    <= 0;
      safe_rule_aw_wait <= 0;
      safe_rule_ar_wait <= 0;
      safe_rule_rst_n   <= '0;
      safe_rule_mode    <= OPK_MODE_TMR;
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
        safe_rule_seen     <= 1;
        safe_rule_cycle    <= cycle;
        safe_rule_from_tmr <= safe_rule_mode == OPK_MODE_TMR;
      end

      // From TMR mode no address is presented that the voted master did
      // not already present when safe_state_o rose
      if (safe_rule_seen && safe_rule_from_tmr) begin
        if (m_aw_valid && !safe_rule_aw_wait)
          sub_fail("safe_rules", "no new voted AW from the cycle after safe_state_o rose",
                   $sformatf("none after cycle %0d", safe_rule_cycle), hex_ax(voted_aw()));
        if (m_ar_valid && !safe_rule_ar_wait)
          sub_fail("safe_rules", "no new voted AR from the cycle after safe_state_o rose",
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

      safe_rule_mode    <= mode;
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
