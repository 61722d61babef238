// ============================================================================
// opk_tb_signal_resync.svh  Error pair driven by RESYNC_DONE alone
// ============================================================================

  // One value fault on core 1 with SIGNAL_MASK holding only RESYNC_DONE. The
  // VALUE and TRANSIENT codes must pass with the pair still toggling, and the
  // completed resynchronization must then drive it low.
  localparam int unsigned SignalResyncCore = 1;

  bit signal_resync_test;
  int signal_resync_reset_cycle;
  int signal_resync_low_cycle;

  function automatic bit signal_resync_setup(string test, int length);
    signal_resync_test = (test == "signal_resync_done");
    if (!signal_resync_test) return 0;
    prog = make_random(length, "", 0);
    single_fault("flip_wb", SignalResyncCore, prog.ops.size() / 3);
    prologue(RegSignalMask, 32'd1 << OPK_FAULT_RESYNC_DONE);
    add_result("signal_resync");
    return 1;
  endfunction

  // The completed resynchronization is recorded in FAULT_STATUS and drives
  // the pair, so the readout and the pair checks of every run expect it
  function automatic void signal_resync_start_run();
    signal_resync_reset_cycle = -1;
    signal_resync_low_cycle = -1;
    if (!signal_resync_test) return;
    model.status_must[OPK_FAULT_RESYNC_DONE] = 1'b1;
    model.status_may[OPK_FAULT_RESYNC_DONE] = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (signal_resync_test && running && rst_n) begin
      if (fault_inject_cycle >= 0 && signal_resync_reset_cycle < 0 && core_rst_n != '1)
        signal_resync_reset_cycle = cycle;
      if (!err_p && !err_n && signal_resync_low_cycle < 0) begin
        signal_resync_low_cycle = cycle;
        if (signal_resync_reset_cycle < 0)
          sub_fail("signal_resync", "error pair through the VALUE and TRANSIENT codes",
                   "toggling until the resynchronization resets the cores", "both low");
      end
    end
  end

  function automatic void signal_resync_end_checks();
    int value_cycle;
    int done_cycle;
    if (!signal_resync_test) return;
    value_cycle = -1;
    done_cycle = -1;
    foreach (order_codes[i]) begin
      if (value_cycle < 0 && order_codes[i].code.kind == OPK_FAULT_VALUE) value_cycle = order_codes[i].cycle;
      if (done_cycle < 0 && order_codes[i].code.kind == OPK_FAULT_RESYNC_DONE) done_cycle = order_codes[i].cycle;
    end
    $display("INFO signal_resync VALUE code taken %0d, cores reset %0d, RESYNC_DONE taken %0d, pair low %0d",
             value_cycle, signal_resync_reset_cycle, done_cycle, signal_resync_low_cycle);
    if (value_cycle < 0 || done_cycle < 0)
      sub_fail("signal_resync", "VALUE and RESYNC_DONE codes", "both taken", $sformatf(
               "VALUE %0d RESYNC_DONE %0d", value_cycle, done_cycle));
    else if (signal_resync_low_cycle >= 0 && signal_resync_low_cycle <= value_cycle)
      sub_fail("signal_resync", "error pair when the VALUE code was taken", "toggling", "both low");
    if (signal_resync_low_cycle < 0)
      sub_fail("signal_resync", "error pair after RESYNC_DONE", "both low", "toggling");
  endfunction
