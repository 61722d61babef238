// ============================================================================
// opk_tb_throughput.svh  Trace throughput and epoch closes in dual mode
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  // The window starts at a fixed record in both modes, well after the entry
  // at record 200, and ends with the last record of the trace
  localparam int unsigned TpStart     = 600;
  localparam int unsigned TpHighWater = 4;
  localparam int unsigned TpIdle      = 64;

  typedef enum int {
    TP_HIGH_WATER,
    TP_EPOCH_LEN,
    TP_DEVICE_READ,
    TP_IACK,
    TP_DEVICE_WRITE,
    TP_IDLE,
    TP_NONE
  } tp_trigger_e;

  localparam int unsigned TpTriggers = 7;

  bit          tp_on;
  bit          tp_dual;
  string       tp_trace;
  int unsigned tp_records;
  int          tp_window_from;
  int          tp_window_to;
  int unsigned tp_off_cycles;
  int unsigned tp_rollbacks;

  // Current epoch at the leading pair core
  bit          tp_epoch_open;
  int unsigned tp_epoch_retires;
  int unsigned tp_epoch_normal;
  int unsigned tp_epoch_held;
  int unsigned tp_epoch_idle;
  int          tp_when          [TpTriggers];
  bit          tp_halt_seen;
  int          tp_halt_cycle;
  bit          tp_halted_prev;
  bit          tp_rst_prev;

  // Closes in the window
  int unsigned tp_closes;
  int unsigned tp_by_trigger    [TpTriggers];
  int unsigned tp_ambiguous;
  int unsigned tp_close_retires;

  function automatic string tp_trigger_name(int trigger);
    case (trigger)
      TP_HIGH_WATER:   return "high_water";
      TP_EPOCH_LEN:    return "epoch_len";
      TP_DEVICE_READ:  return "device_read";
      TP_IACK:         return "iack";
      TP_DEVICE_WRITE: return "device_write";
      TP_IDLE:         return "idle";
      default:         return "none";
    endcase
  endfunction

  // ==========================================================================
  // Setup
  // ==========================================================================

  // throughput_dual_NAME and throughput_tmr_NAME replay the trace NAME of
  // the build, or the one given with +trace
  function automatic bit throughput_setup(string test, string words[$]);
    tb_trace_loader loader;
    string name;
    tp_on = 0;
    if (!(words.size() >= 3 && words[0] == "throughput" && words[1] inside {"dual", "tmr"}))
      return 0;
    name = words[2];
    for (int i = 3; i < words.size(); i++) name = {name, "_", words[i]};
    tp_trace = (cfg.trace != "") ? cfg.trace : {"dv/tests/cases/traces/", name,
                                               (Xlen == 64) ? "_rv64.log" : "_rv32.log"};
    tp_dual = words[1] == "dual";

    // Dual-mode entry of the dual harness at record 200, then the trace
    if (tp_dual) begin
      string entry[$];
      entry = '{"dual", "entry"};
      void'(dual_setup("dual_entry", entry));
    end
    loader = new(cfg);
    prog = loader.load(tp_trace);
    if (prog == null) begin
      fail("trace", "parsed trace", loader.error);
      prog = new();
    end
    tp_on = 1;
    tp_records = 0;
    tp_window_from = -1;
    tp_window_to = -1;
    tp_off_cycles = 0;
    tp_rollbacks = 0;
    tp_closes = 0;
    tp_ambiguous = 0;
    tp_close_retires = 0;
    foreach (tp_by_trigger[k]) tp_by_trigger[k] = 0;
    tp_epoch_open = 0;
    tp_halted_prev = 0;
    tp_rst_prev = 0;
    return 1;
  endfunction

  function automatic void tp_epoch_start();
    tp_epoch_open = 1;
    tp_epoch_retires = 0;
    tp_epoch_normal = 0;
    tp_epoch_held = 0;
    tp_epoch_idle = 0;
    tp_halt_seen = 0;
    tp_halt_cycle = -1;
    foreach (tp_when[k]) tp_when[k] = -1;
  endfunction

  function automatic void tp_note(tp_trigger_e trigger);
    if (tp_when[trigger] < 0 && !tp_halt_seen) tp_when[trigger] = cycle;
  endfunction

  // ==========================================================================
  // Close triggers seen at the leading core's ports
  // ==========================================================================

  // The earliest condition met before the halt was sent is taken as the
  // trigger. A second condition within 2 S + 4 cycles of it cannot be told
  // apart at the ports, because each rule is judged on the slot of the
  // trailing copy, so such a close is counted as ambiguous as well.
  function automatic void tp_classify();
    int first;
    int window;
    bit ambiguous;
    first = TP_NONE;
    foreach (tp_when[k])
      if (tp_when[k] >= 0 && (first == TP_NONE || tp_when[k] < tp_when[first])) first = k;
    window = 2 * int'(dual_s) + 4;
    ambiguous = 0;
    if (first != TP_NONE)
      foreach (tp_when[k])
        if (k != first && tp_when[k] >= 0 && tp_when[k] - tp_when[first] <= window) ambiguous = 1;
    tp_closes++;
    tp_by_trigger[first]++;
    tp_close_retires += tp_epoch_retires;
    if (ambiguous) tp_ambiguous++;
    hit($sformatf("throughput.close.%s", tp_trigger_name(first)));
  endfunction

  always @(posedge clk) begin
    if (running && rst_n && tp_on) begin
      int lead;
      int lanes;
      bit in_window;
      for (int l = 0; l < int'(Lanes); l++) if (mon_valid[l]) tp_records++;
      if (tp_window_from < 0 && tp_records >= TpStart) tp_window_from = cycle;
      if (tp_window_to < 0 && tp_records >= model.exp_ret.size()) tp_window_to = cycle;
      in_window = tp_window_from >= 0 && tp_window_to < 0;
      if (in_window && mode != (tp_dual ? OPK_MODE_DUAL : OPK_MODE_TMR)) tp_off_cycles++;

      if (tp_dual && dm != null && mode == OPK_MODE_DUAL) begin
        lead = dm.lead();

        // Epochs start at a release or resume of the leading core
        if (!tp_rst_prev && core_rst_n[lead]) tp_epoch_start();
        if (tp_rst_prev && !core_rst_n[lead] && tp_epoch_open) tp_rollbacks++;
        if (core_resume[lead] && core_rst_n[lead]) tp_epoch_start();

        if (tp_epoch_open && core_rst_n[lead]) begin
          lanes = 0;
          for (int l = 0; l < int'(Lanes); l++) if (core_ret_valid[lead][l]) lanes++;
          tp_epoch_retires += lanes;
          if (tp_epoch_retires + 16 + 8 * Lanes + Lanes - 1 >= regs.read(RegEpochLen)) tp_note(TP_EPOCH_LEN);

          // Writes and acknowledges held in this epoch
          if (core_aw_valid[lead] && core_aw_ready[lead]) begin
            if (is_device(64'(core_aw_addr[lead]))) begin
              tp_note(TP_DEVICE_WRITE);
            end else begin
              tp_epoch_normal++;
              if (tp_epoch_normal >= TpHighWater) tp_note(TP_HIGH_WATER);
            end
            tp_epoch_held++;
          end
          if (core_iack_valid[lead]) begin
            tp_note(TP_IACK);
            tp_epoch_held++;
          end

          // A device read releases the older held entries without a close
          if (core_ar_valid[lead] && core_ar_ready[lead] && is_device(64'(core_ar_addr[lead]))) begin
            tp_note(TP_DEVICE_READ);
            tp_epoch_normal = 0;
            tp_epoch_held = 0;
          end

          if (lanes > 0) tp_epoch_idle = 0;
          else if (tp_epoch_held > 0) begin
            tp_epoch_idle++;
            if (tp_epoch_idle >= TpIdle) tp_note(TP_IDLE);
          end

          if (core_halt[lead] && !tp_halt_seen) begin
            tp_halt_seen = 1;
            tp_halt_cycle = cycle;
          end

          // The close is complete at the halt acknowledge
          if (core_halted[lead] && !tp_halted_prev) begin
            if (in_window) tp_classify();
            tp_epoch_open = 0;
          end
        end
        tp_rst_prev = core_rst_n[lead];
        tp_halted_prev = core_halted[lead];
      end
    end
  end

  // ==========================================================================
  // Figures
  // ==========================================================================

  function automatic string tp_ratio(int unsigned numerator, int unsigned denominator, int scale);
    longint value;
    if (denominator == 0) return "none";
    value = (longint'(numerator) * scale * 1000 + denominator / 2) / denominator;
    return $sformatf("%0d.%03d", value / 1000, value % 1000);
  endfunction

  function automatic void throughput_report();
    int unsigned retires;
    int unsigned cycles;
    string mode_name;
    string shares;
    int unsigned other;
    if (!tp_on) return;
    mode_name = tp_dual ? "dual" : "tmr";
    if (tp_window_from < 0 || tp_window_to < 0) begin
      $display("MEASURE throughput build=%s trace=%s mode=%s retires_per_cycle=none", cfg.build_name,
               tp_trace, mode_name);
      fail("throughput window", $sformatf("records %0d to %0d on the monitor port", TpStart,
           model.exp_ret.size()), $sformatf("%0d records", tp_records));
      return;
    end
    retires = model.exp_ret.size() - TpStart;
    cycles = tp_window_to - tp_window_from;
    $display("MEASURE throughput build=%s trace=%s mode=%s latency=%0d records=%0d-%0d cycles=%0d retires_per_cycle=%s",
             cfg.build_name, tp_trace, mode_name, cfg.latency, TpStart, model.exp_ret.size(),
             cycles, tp_ratio(retires, cycles, 1));
    if (tp_off_cycles != 0)
      fail($sformatf("mode in the throughput window"), mode_name, $sformatf(
           "another mode in %0d cycles", tp_off_cycles));
    if (!tp_dual) return;

    other = tp_by_trigger[TP_DEVICE_WRITE] + tp_by_trigger[TP_IDLE] + tp_by_trigger[TP_NONE];
    $display("MEASURE epoch_rate build=%s trace=%s closes=%0d epochs_per_1000_retires=%s mean_retires=%s rollbacks=%0d",
             cfg.build_name, tp_trace, tp_closes, tp_ratio(tp_closes, retires, 1000), tp_ratio(
             tp_close_retires, tp_closes, 1), tp_rollbacks);
    shares = "";
    for (int k = 0; k < int'(TpTriggers); k++)
      shares = {shares, $sformatf(" %s=%0d", tp_trigger_name(k), tp_by_trigger[k])};
    $display("MEASURE close_triggers build=%s trace=%s high_water=%s epoch_len=%s device_read=%s iack=%s other=%s ambiguous=%0d high_water_dominant=%s counts:%s",
             cfg.build_name, tp_trace, tp_ratio(tp_by_trigger[TP_HIGH_WATER], tp_closes, 100),
             tp_ratio(tp_by_trigger[TP_EPOCH_LEN], tp_closes, 100), tp_ratio(
             tp_by_trigger[TP_DEVICE_READ], tp_closes, 100), tp_ratio(tp_by_trigger[TP_IACK],
             tp_closes, 100), tp_ratio(other, tp_closes, 100), tp_ambiguous,
             (2 * tp_by_trigger[TP_HIGH_WATER] > tp_closes) ? string'("yes") : string'("no"), shares);
    if (tp_closes == 0) fail("epoch closes in the throughput window", "at least one", "none");
  endfunction
