// ============================================================================
// opk_tb_bucket_leak.svh  Leaky-bucket drain and its transient decision
// ============================================================================

  // Two charges of core 1 would reach the threshold without the leak, so
  // the second fault is transient only if the bucket drained in between.
  localparam int unsigned LeakCore       = 1;
  localparam int unsigned LeakIncrement  = 4;
  localparam int unsigned LeakPeriod     = 64;
  localparam int unsigned LeakThreshold  = 2 * LeakIncrement;
  localparam int unsigned LeakFaults     = 2;
  localparam int unsigned LeakFaultSpace = 1000;

  bit          leak_test;
  bit          leak_busy;
  int unsigned leak_cycle [$];
  logic [31:0] leak_value [$];

  function automatic void leak_clear();
    leak_test = 0;
    leak_busy = 0;
    leak_cycle.delete();
    leak_value.delete();
  endfunction

  // ==========================================================================
  // Setup and prediction
  // ==========================================================================

  function automatic bit leak_setup(string test, string words[$]);
    int from;
    int at;
    if (test != "bucket_leak") return 0;
    prog = make_seq_program(8000, "", 0, from);
    at = from;
    for (int i = 0; i < int'(LeakFaults); i++) begin
      at = find_op(at, 0);
      add_fault(int'(LeakCore), FLT_FLIP_WB, at, int'($urandom % Xlen));
      at += int'(LeakFaultSpace);
    end
    prologue(RegBucketInc, LeakIncrement);
    prologue(RegLeakPeriod, LeakPeriod);
    prologue(RegBucketThreshold, LeakThreshold);
    leak_test = 1;
    seq_test = 1;
    seq_own_codes = 1;
    seq_core = int'(LeakCore);
    seq_expected = int'(LeakFaults);
    cfg.max_cycles = 60000;
    $display("INFO bucket_leak core=%0d increment=%0d period=%0d threshold=%0d faults at ops %0d %0d",
             LeakCore, LeakIncrement, LeakPeriod, LeakThreshold, faults[0].at_op, faults[1].at_op);
    return 1;
  endfunction

  // Each fault charges its own lane once and is repaired, so the voted
  // streams are the fault-free ones and no safe state follows
  function automatic void leak_predict();
    model.safe_expected = 0;
    model.min_records = model.exp_ret.size();
    model.drop_record = -1;
    model.drop_count = 0;
    model.drop_aw = -1;
    model.w_check_limit = 0;
    model.same_slot = 0;
    model.common_lanes.delete();
    model.counters_known = 1;
    model.counter_exact = 1;
    foreach (model.exp_counter[c, l]) model.exp_counter[c][l] = 0;
    foreach (model.counter_from_codes[c]) model.counter_from_codes[c] = 0;
    foreach (faults[i]) begin
      int lane;
      lane = int'(model.value_lane(faults[i]));
      model.exp_counter[faults[i].core][lane] += 1;
    end
    model.status_must = '0;
    model.status_must[OPK_FAULT_VALUE] = 1'b1;
    model.status_must[OPK_FAULT_TRANSIENT] = 1'b1;
    model.status_must[OPK_FAULT_RESYNC_DONE] = 1'b1;
    model.status_may = model.status_must;
    model.exp_lost = 0;
  endfunction

  // ==========================================================================
  // Bucket polling
  // ==========================================================================

  // BUCKET1 is read back to back from the end of the setup writes until the
  // second charge has drained, which keeps the run going meanwhile
  task automatic leak_poll();
    logic [31:0] value;
    int          rises;
    logic [31:0] previous;
    leak_busy = 1;
    wait (!prologue_busy);
    rises = 0;
    previous = 0;
    while (int'(cycle) < int'(cfg.max_cycles) - 1000) begin
      reg_read(RegBucket0 + 12'(4 * LeakCore), value);
      leak_cycle.push_back(cycle);
      leak_value.push_back(value);
      if (previous == 0 && value != 0) rises++;
      previous = value;
      if (rises == int'(LeakFaults) && value == 0) break;
      if (fail_count != 0) break;
    end

    // The second resynchronization ends before STATUS is read again
    while (seq_rounds_logged < int'(LeakFaults) && fail_count == 0 &&
           int'(cycle) < int'(cfg.max_cycles) - 1000)
      @(posedge clk);
    leak_busy = 0;
  endtask

  // ==========================================================================
  // End checks
  // ==========================================================================

  // Each charge takes the bucket from 0 to BUCKET_INC, and it then drains by
  // one every LEAK_PERIOD cycles from the charge to zero, where it stays
  // until the next charge. A sample shows a step up to one read after it
  // happened, so step times carry the largest read spacing as tolerance.
  function automatic void leak_check_samples();
    int gap;
    int rises;
    int last_step;
    int steps;
    gap = 0;
    for (int i = 1; i < leak_value.size(); i++)
      if (int'(leak_cycle[i] - leak_cycle[i-1]) > gap) gap = int'(leak_cycle[i] - leak_cycle[i-1]);
    rises = 0;
    last_step = -1;
    steps = 0;
    for (int i = 1; i < leak_value.size(); i++) begin
      logic [31:0] old_value;
      logic [31:0] new_value;
      int          at;
      old_value = leak_value[i-1];
      new_value = leak_value[i];
      at = int'(leak_cycle[i]);
      if (new_value == old_value) continue;
      if (old_value == 0) begin
        rises++;
        if (new_value != LeakIncrement)
          fail($sformatf("BUCKET%0d at charge %0d", LeakCore, rises), $sformatf(
               "0 to %0d", LeakIncrement), $sformatf("0 to %0d at cycle %0d", new_value, at));
        last_step = at;
        steps = 0;
      end else if (new_value == old_value - 1) begin
        steps++;
        if (last_step < 0 || at - last_step < int'(LeakPeriod) - gap ||
            at - last_step > int'(LeakPeriod) + gap)
          fail($sformatf("BUCKET%0d drain step %0d of charge %0d", LeakCore, steps, rises), $sformatf(
               "%0d cycles new_value the previous change, within %0d", LeakPeriod, gap), $sformatf(
               "%0d cycles at cycle %0d", at - last_step, at));
        last_step = at;
      end else begin
        fail($sformatf("BUCKET%0d change", LeakCore), "a charge from 0 or a drain by 1",
             $sformatf("%0d to %0d at cycle %0d", old_value, new_value, at));
      end
      if (new_value == 0 && steps != int'(LeakIncrement))
        fail($sformatf("BUCKET%0d drain of charge %0d", LeakCore, rises), $sformatf(
             "%0d steps", LeakIncrement), $sformatf("%0d", steps));
    end
    $display("MEASURE bucket_leak charges=%0d reads=%0d read_spacing=%0d period=%0d", rises,
             leak_value.size(), gap, LeakPeriod);
    if (rises != int'(LeakFaults))
      fail($sformatf("charges seen in BUCKET%0d", LeakCore), $sformatf("%0d", LeakFaults), $sformatf(
           "%0d", rises));
    if (leak_value.size() == 0 || leak_value[leak_value.size()-1] != 0)
      fail($sformatf("BUCKET%0d new_value the second charge", LeakCore), "drained to 0", "not drained");
  endfunction

  // VALUE and TRANSIENT of each fault in either order, then its RESYNC_DONE,
  // and nothing else: a PERMANENT code would mean the bucket did not drain
  function automatic void leak_check_codes();
    if (codes.size() != 3 * int'(LeakFaults))
      code_fail($sformatf("%0d codes", 3 * LeakFaults), $sformatf("%0d", codes.size()));
    for (int i = 0; i < codes.size() && i < 3 * int'(LeakFaults); i++) begin
      tb_fault_t fault;
      int        lane;
      bit        ok;
      fault = faults[i / 3];
      lane = int'(model.value_lane(fault));
      if (i % 3 == 2) ok = codes[i].kind == OPK_FAULT_RESYNC_DONE && codes[i].lane == 0 &&
          codes[i].first_bit == 0;
      else begin
        if (codes[i].kind == OPK_FAULT_VALUE) ok = int'(codes[i].first_bit) == model.value_bit(fault);
        else ok = codes[i].kind == OPK_FAULT_TRANSIENT && codes[i].first_bit == 0;
        ok = ok && int'(codes[i].lane) == lane && !(i % 3 == 1 && codes[i].kind == codes[i-1].kind);
      end
      if (!ok || int'(codes[i].core) != fault.core)
        code_fail($sformatf("code %0d: VALUE core %0d lane %0d bit %0d, TRANSIENT or RESYNC_DONE", i,
                            fault.core, lane, model.value_bit(fault)), $sformatf(
                  "%s core %0d lane %0d bit %0d", codes[i].kind.name(), codes[i].core, codes[i].lane,
                  codes[i].first_bit));
    end
  endfunction

  task automatic leak_end_checks();
    logic [31:0] status;
    int          charges[NumCores];
    leak_check_samples();
    leak_check_codes();
    foreach (charges[c]) charges[c] = 0;
    check_counter_values(charges);
    reg_read(RegFaultStatus, status);
    if (status != model.status_must)
      fail("FAULT_STATUS", $sformatf("%h", model.status_must), $sformatf("%h", status));
    reg_expect(RegFaultLost, 0);
  endtask
