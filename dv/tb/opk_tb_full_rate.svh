// ============================================================================
// opk_tb_full_rate.svh  Added latency bounds at the full retire rate
// ============================================================================

  // Share of the lead core's retire span with every lane valid, in percent
  localparam int unsigned FullRateShareMin = 90;

  bit full_rate_check;
  int full_rate_first;
  int full_rate_last;
  int full_rate_cycles;

  function automatic void full_rate_clear();
    full_rate_check = 0;
    full_rate_first = -1;
    full_rate_last = -1;
    full_rate_cycles = 0;
  endfunction

  // Cycles in which core 0 retires on every lane
  always @(posedge clk) begin
    if (running && rst_n && full_rate_check && core_rst_n[0] && (&core_ret_valid[0])) begin
      if (full_rate_first < 0) full_rate_first = int'(cycle);
      full_rate_last = int'(cycle);
      full_rate_cycles++;
    end
  end

  // The bounds of the latency test on the channels that the full-rate
  // program drives. It has no interrupt, so the acknowledge and irq_i paths
  // stay with the latency and stagger tests.
  function automatic void check_full_rate();
    int bound;
    int span;
    int share;
    bound = int'(cfg.stagger) + 2;
    span = full_rate_last - full_rate_first + 1;
    share = (span > 0) ? (100 * full_rate_cycles) / span : 0;
    $display("MEASURE full_rate_share value=%0d target=>=%0d cycles=%0d span=%0d", share,
             FullRateShareMin, full_rate_cycles, span);
    if (share < int'(FullRateShareMin))
      fail("retire rate of core 0", $sformatf("every lane valid in at least %0d %% of its span",
           FullRateShareMin), $sformatf("%0d %%", share));
    if (max_ret_latency < 0 || max_aw_latency < 0 || max_w_latency < 0 || max_ar_latency < 0 ||
        max_r_latency[0] < -100 || max_b_latency[0] < -100)
      fail("full-rate latency", "retire, AW, W, AR, R and B measured", "a figure without samples");
    if (max_ret_latency > bound)
      fail("retire latency at full rate", $sformatf("<= %0d", bound), $sformatf("%0d",
           max_ret_latency));
    if (max_aw_latency > bound)
      fail("AW latency at full rate", $sformatf("<= %0d", bound), $sformatf("%0d", max_aw_latency));
    if (max_w_latency > bound)
      fail("W latency at full rate", $sformatf("<= %0d", bound), $sformatf("%0d", max_w_latency));
    if (max_ar_latency > bound)
      fail("AR latency at full rate", $sformatf("<= %0d", bound), $sformatf("%0d", max_ar_latency));
    for (int c = 0; c < int'(NumCores); c++) begin
      if (max_r_latency[c] > 2)
        fail($sformatf("R delivery core %0d at full rate", c), "<= 2+d", $sformatf("%0d+d",
             max_r_latency[c]));
      if (max_b_latency[c] > 2)
        fail($sformatf("B delivery core %0d at full rate", c), "<= 2+d", $sformatf("%0d+d",
             max_b_latency[c]));
    end
    if (r_stall_cycles != 0)
      fail("R throughput at full rate", "no stall cycle", $sformatf("%0d stall cycles",
           r_stall_cycles));
  endfunction
