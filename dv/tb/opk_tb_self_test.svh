// ============================================================================
// opk_tb_self_test.svh  Self-test walk checks and forced misses per lane
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  localparam int unsigned StuckRate       = 4;
  localparam int unsigned StuckLength     = 3000;
  localparam int unsigned StuckMinRecords = 200;
  localparam int unsigned StuckWalkLimit  = 60000;

  bit          stuck_on;
  int          stuck_lane;
  int          stuck_offset;
  logic [31:0] stuck_position;
  int          stuck_force_cycle;
  int          stuck_records;
  bit          stuck_forced;

  bit          walk_watch;
  bit          walk_poll_on;
  int unsigned walk_rate;
  int unsigned walk_fast_rate;
  int unsigned walk_step_now;
  bit          walk_held;
  bit          walk_safe_seen;
  int unsigned walk_stretch;
  int          walk_settle;
  int          walk_setup_cycle;
  bit          walk_order_added;
  bit          walk_period_added;

  bit          walk_lane_seen   [NumLanes];
  logic [15:0] walk_lane_raw    [NumLanes];
  longint      walk_lane_count  [NumLanes];
  int unsigned walk_lane_stretch[NumLanes];
  bit          walk_lane_anchor [NumLanes];
  int unsigned walk_windows     [NumLanes];
  longint      walk_slow_mark   [NumLanes];
  longint      walk_slow_count  [NumLanes];
  int          walk_slow_cycle  [NumLanes];
  longint      walk_fast_mark   [NumLanes];
  longint      walk_fast_count  [NumLanes];
  int          walk_fast_cycle  [NumLanes];

  function automatic string stuck_lane_name(int lane);
    case (lane)
      0:       return "ret0";
      1:       return "ret1";
      2:       return "aw";
      3:       return "w";
      4:       return "ar";
      5:       return "iack";
      default: return "";
    endcase
  endfunction

  // ==========================================================================
  // Walk period
  // ==========================================================================

  // Longest spacing of two passed positions of an idle lane. The request is
  // raised SELF_TEST_RATE cycles after the previous test and the report of a
  // test is taken two cycles after it, as a slot report after its close. At
  // rates 1 and 2 a test can start before that report moves the walk, so it
  // repeats the position, which still stays within the rate plus two.
  function automatic int unsigned walk_step(int unsigned rate);
    return rate + 2;
  endfunction

  function automatic int unsigned walk_period(int lane, int unsigned rate);
    return 3 * walk_width(lane) * walk_step(rate);
  endfunction

  // ==========================================================================
  // Walk monitor
  // ==========================================================================

  function automatic bit walk_run(string test);
    return (test.len() > 10 && test.substr(0, 9) == "self_test_") ||
           (test.len() > 5 && test.substr(0, 4) == "walk_");
  endfunction

  // A rate change or the safe state starts a new stretch of the walk. Tests
  // served up to the change still report two cycles later, so the reads of
  // the new stretch are judged only from the settle cycle on.
  function automatic void walk_new_stretch(int unsigned rate, int settle);
    int unsigned previous;
    previous = walk_rate;
    walk_rate = rate;
    walk_held = (rate == 0) || walk_safe_seen;
    walk_step_now = walk_step(rate);
    walk_fast_rate = rate;
    if (previous != 0 && rate != 0) begin
      if (walk_step(previous) > walk_step_now) walk_step_now = walk_step(previous);
      if (previous < walk_fast_rate) walk_fast_rate = previous;
    end
    walk_stretch++;
    walk_settle = settle;
  endfunction

  function automatic void walk_order_fail(string what, string expected, string seen);
    if (!walk_order_added) add_result("order");
    walk_order_added = 1;
    sub_fail("order", what, expected, seen);
  endfunction

  // One read of SELF_TEST[lane], holding the walk as it stood in the setup
  // cycle of the access
  function automatic void walk_check_read(int lane, int setup, logic [31:0] value);
    logic [15:0] delta;
    longint count;
    longint slow;
    longint fast;
    longint least;
    longint most;
    if (!opk_lane_present(Cfg, lane)) return;
    if (!walk_order_added) add_result("order");
    walk_order_added = 1;

    // Position and count
    if (!walk_consistent(lane, value))
      walk_order_fail($sformatf("SELF_TEST[%0d] position after %0d passed", lane, value[31:16]),
                      $sformatf("%h", walk_expected(lane, value[31:16])), $sformatf("%h", value));
    if (walk_lane_seen[lane]) begin
      delta = value[31:16] - walk_lane_raw[lane];
      if (delta[15])
        walk_order_fail($sformatf("SELF_TEST[%0d] count", lane), $sformatf(
                        "at least %0d", walk_lane_raw[lane]), $sformatf("%0d", value[31:16]));
      count = walk_lane_count[lane] + longint'(delta);
    end else begin
      count = longint'(value[31:16]);
    end
    walk_lane_seen[lane] = 1;
    walk_lane_raw[lane] = value[31:16];
    walk_lane_count[lane] = count;
    if (setup < walk_settle) return;
    if (walk_lane_stretch[lane] != walk_stretch) begin
      walk_lane_stretch[lane] = walk_stretch;
      walk_lane_anchor[lane] = 0;
    end

    // Held at rate 0 and in the safe state
    if (walk_held) begin
      if (!walk_lane_anchor[lane]) begin
        walk_lane_anchor[lane] = 1;
        walk_slow_count[lane] = count;
        walk_slow_cycle[lane] = setup;
      end else if (count != walk_slow_count[lane]) begin
        walk_order_fail($sformatf("SELF_TEST[%0d] %s from cycle %0d", lane, walk_safe_seen ?
                        "in the safe state" : "at SELF_TEST_RATE 0", walk_slow_cycle[lane]),
                        $sformatf("count held at %0d", 16'(walk_slow_count[lane])), $sformatf(
                        "%0d at cycle %0d", value[31:16], setup));
      end
      return;
    end

    // Passed positions against any earlier read of the stretch: no more than
    // one per SELF_TEST_RATE cycles, no fewer than one per walk step
    slow = longint'(walk_step_now) * count - setup;
    fast = longint'(walk_fast_rate) * count - setup;
    if (walk_lane_anchor[lane]) begin
      walk_windows[lane]++;
      if (!walk_period_added) add_result("period");
      walk_period_added = 1;
      if (slow < walk_slow_mark[lane] - longint'(walk_step_now - 1)) begin
        least = (setup - walk_slow_cycle[lane]) / walk_step_now;
        sub_fail("period", $sformatf(
                 "SELF_TEST[%0d] positions passed at SELF_TEST_RATE %0d from cycle %0d to %0d",
                 lane, walk_rate, walk_slow_cycle[lane], setup), $sformatf(
                 "at least %0d (one per %0d cycles, walk period %0d)", least, walk_step_now,
                 3 * walk_width(lane) * walk_step_now), $sformatf(
                 "%0d", count - walk_slow_count[lane]));
      end
      if (fast > walk_fast_mark[lane] + longint'(walk_fast_rate)) begin
        most = (setup - walk_fast_cycle[lane]) / walk_fast_rate + 1;
        walk_order_fail($sformatf(
                        "SELF_TEST[%0d] positions passed at SELF_TEST_RATE %0d from cycle %0d to %0d",
                        lane, walk_rate, walk_fast_cycle[lane], setup), $sformatf(
                        "at most %0d (one test per %0d cycles)", most, walk_fast_rate), $sformatf(
                        "%0d", count - walk_fast_count[lane]));
      end
    end
    if (!walk_lane_anchor[lane] || slow > walk_slow_mark[lane]) begin
      walk_slow_mark[lane] = slow;
      walk_slow_count[lane] = count;
      walk_slow_cycle[lane] = setup;
    end
    if (!walk_lane_anchor[lane] || fast < walk_fast_mark[lane]) begin
      walk_fast_mark[lane] = fast;
      walk_fast_count[lane] = count;
      walk_fast_cycle[lane] = setup;
    end
    walk_lane_anchor[lane] = 1;
  endfunction

  function automatic void walk_monitor_reset();
    walk_safe_seen = 0;
    walk_rate = 0;
    walk_new_stretch(0, 0);
    foreach (walk_lane_seen[l]) walk_lane_seen[l] = 0;
  endfunction

  // APB transfers as the block sees them: a write takes effect at the end of
  // its access cycle, a read returns the walk of its setup cycle
  always @(posedge clk) begin
    if (running && walk_watch) begin
      if (!rst_n) begin
        walk_monitor_reset();
      end else begin
        if (safe_state && !walk_safe_seen) begin
          walk_safe_seen = 1;
          walk_new_stretch(walk_rate, int'(cycle) + 1);
        end
        if (apb_psel && !apb_penable) walk_setup_cycle = cycle;
        if (apb_psel && apb_penable && apb_pready && !apb_pslverr) begin
          if (apb_pwrite && apb_paddr == RegSelfTestRate && 32'(apb_pwdata[7:0]) != walk_rate)
            walk_new_stretch(apb_pwdata[7:0], int'(cycle) + 3);
          else if (!apb_pwrite && apb_paddr >= RegSelfTest &&
                   apb_paddr < RegSelfTest + 12'(4 * NumLanes))
            walk_check_read(int'(apb_paddr - RegSelfTest) / 4, walk_setup_cycle, apb_prdata);
        end
      end
    end
  end

  // ==========================================================================
  // Hooks of the harness
  // ==========================================================================

  // self_test_stuck_LANE, LANE one of ret0, ret1, aw, w, ar and iack
  function automatic bit stuck_setup(string test, string words[$]);
    stuck_on = 0;
    stuck_forced = 0;
    if (!(words.size() == 4 && words[0] == "self" && words[1] == "test" && words[2] == "stuck"))
      return 0;
    stuck_lane = -1;
    for (int l = 0; l < int'(NumLanes); l++) if (words[3] == stuck_lane_name(l)) stuck_lane = l;
    if (stuck_lane < 0 || !opk_lane_present(Cfg, stuck_lane)) begin
      fail("setup", "voter lane of the build", words[3]);
      prog = new();
      return 1;
    end
    prog = make_random(StuckLength, "", 0);
    stuck_offset = 1 + int'($urandom % (2 * walk_width(stuck_lane)));
    prologue(RegSelfTestRate, StuckRate);
    stuck_on = 1;
    return 1;
  endfunction

  // A miss requests the safe state, and the only code is SELF_TEST
  function automatic void stuck_start_run();
    if (!stuck_on) return;
    model.safe_expected = 1;
    model.min_records = StuckMinRecords;
    model.status_must[OPK_FAULT_SELF_TEST] = 1'b1;
    model.status_may[OPK_FAULT_SELF_TEST] = 1'b1;
  endfunction

  function automatic bit stuck_own_codes();
    return stuck_on;
  endfunction

  // Exactly one code, SELF_TEST with the lane and the position held by its walk
  function automatic void stuck_check_codes();
    opk_fault_code_t expected;
    check_code_fields();
    if (!stuck_forced) begin
      code_fail("a forced self-test miss", "the run stopped before the force");
      return;
    end
    expected = make_code(OPK_FAULT_SELF_TEST, int'(stuck_position[9:8]), stuck_lane,
                         int'(stuck_position[7:0]));
    if (codes.size() != 1 || codes[0] != expected)
      code_fail($sformatf("exactly one code, %s", code_text(expected)), codes.size() == 0 ? "none" :
                $sformatf("%0d codes, first %s", codes.size(), code_text(codes[0])));
  endfunction

  // ==========================================================================
  // Force and release of the compare of one lane
  // ==========================================================================

  // Compare upset points
  task automatic stuck_force(int lane);
    case (lane)
      0:       force dut.u_vote_path.u_wb_voter.st_ok[0] = 1'b0;
      1:       force dut.u_vote_path.u_wb_voter.st_ok[Lanes-1] = 1'b0;
      2:       force dut.u_vote_path.u_bus_voter.u_aw_lane.capture_test_ok_q = 1'b0;
      3:       force dut.u_vote_path.u_bus_voter.u_w_lane.capture_test_ok_q = 1'b0;
      4:       force dut.u_vote_path.u_bus_voter.u_ar_lane.capture_test_ok_q = 1'b0;
      default: force dut.u_vote_path.u_bus_voter.u_iack_lane.capture_test_ok_q = 1'b0;
    endcase
  endtask

  task automatic stuck_release(int lane);
    case (lane)
      0:       release dut.u_vote_path.u_wb_voter.st_ok[0];
      1:       release dut.u_vote_path.u_wb_voter.st_ok[Lanes-1];
      2:       release dut.u_vote_path.u_bus_voter.u_aw_lane.capture_test_ok_q;
      3:       release dut.u_vote_path.u_bus_voter.u_w_lane.capture_test_ok_q;
      4:       release dut.u_vote_path.u_bus_voter.u_ar_lane.capture_test_ok_q;
      default: release dut.u_vote_path.u_bus_voter.u_iack_lane.capture_test_ok_q;
    endcase
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // The walk runs under traffic, is paused at SELF_TEST_RATE 0 so that its
  // position is known, and the compare is stuck before the rate is restored.
  // The first test served afterwards must miss at that position.
  task automatic stuck_sequence();
    logic [31:0] value;
    logic [31:0] held;
    logic [31:0] rdata;
    int unsigned first_count;
    int unsigned first_cycle;
    int unsigned walk_cycles;
    int unsigned passed;
    int unsigned period;
    int unsigned start;
    int found;
    string lane_text;
    lane_text = stuck_lane_name(stuck_lane);

    // Walk under traffic, from a point where enough records are voted that
    // the run can end on the safe state
    start = cycle;
    while (mon_count < StuckMinRecords && cycle - start < StuckWalkLimit) @(posedge clk);
    reg_read(self_test_addr(stuck_lane), value);
    first_count = value[31:16];
    first_cycle = cycle;
    while (value[31:16] < first_count + stuck_offset && !stream_done() &&
           cycle - first_cycle < StuckWalkLimit) begin
      if (!walk_consistent(stuck_lane, value))
        fail($sformatf("SELF_TEST[%0d] position after %0d passed", stuck_lane, value[31:16]),
             $sformatf("%h", walk_expected(stuck_lane, value[31:16])), $sformatf("%h", value));
      reg_read(self_test_addr(stuck_lane), value);
    end
    walk_cycles = cycle - first_cycle;
    passed = value[31:16] - first_count;
    if (passed < stuck_offset) begin
      fail($sformatf("SELF_TEST[%0d] under traffic", stuck_lane), $sformatf(
           "%0d positions passed before the end of the program", stuck_offset), $sformatf(
           "%0d in %0d cycles", passed, walk_cycles));
      return;
    end
    if (walk_windows[stuck_lane] == 0)
      sub_fail("period", $sformatf("SELF_TEST[%0d] reads under traffic", stuck_lane),
               "two in one stretch of the walk", "fewer");

    // One walk period at the restored rate
    period = walk_period(stuck_lane, StuckRate);
    $display("INFO cycle=%0d SELF_TEST[%0d] passed %0d positions in %0d cycles, walk period %0d cycles at %0d cycles a position",
             cycle, stuck_lane, passed, walk_cycles, period, walk_step(StuckRate));

    // Walk held at rate 0, then the compare stuck
    reg_write(RegSelfTestRate, 32'd0);
    repeat (8) @(posedge clk);
    reg_read(self_test_addr(stuck_lane), held);
    repeat (2 * StuckRate + 8) @(posedge clk);
    reg_expect(self_test_addr(stuck_lane), held);
    if (!walk_consistent(stuck_lane, held))
      fail($sformatf("SELF_TEST[%0d] held position", stuck_lane), $sformatf(
           "%h", walk_expected(stuck_lane, held[31:16])), $sformatf("%h", held));
    if (safe_state || codes.size() != 0 || fcu_valid || !err_p == !err_n)
      fail("before the forced miss", "healthy block", $sformatf(
           "safe %b codes %0d fcu_valid %b pair %b%b", safe_state, codes.size(), fcu_valid, err_p,
           err_n));
    if (stream_done())
      fail("traffic at the force", "program still running", "program ended");
    stuck_position = held;
    stuck_force(stuck_lane);
    stuck_forced = 1;
    stuck_force_cycle = cycle;
    stuck_records = mon_count;
    fault_inject_cycle = cycle;
    hit($sformatf("walk.stuck_%s", lane_text));
    $display("INFO cycle=%0d compare of lane %0d stuck at position core %0d bit %0d, count %0d, record %0d",
             cycle, stuck_lane, held[9:8], held[7:0], held[31:16], mon_count);
    reg_write(RegSelfTestRate, StuckRate);

    // Code within one walk period of the stuck point, the last cycle at rate 0
    found = -1;
    start = cycle;
    while (found < 0 && cycle - start < period) begin
      @(posedge clk);
      #1;
      foreach (codes[i]) if (found < 0 && codes[i].kind == OPK_FAULT_SELF_TEST) found = i;
    end
    if (found < 0) begin
      fail($sformatf("SELF_TEST code of lane %0d", stuck_lane), $sformatf(
           "within one walk period of %0d cycles after cycle %0d", period, start), "none");
      stuck_release(stuck_lane);
      return;
    end
    $display("INFO cycle=%0d SELF_TEST code %0d cycles after the rate write, %0d records after the force",
             cycle, cycle - start, mon_count - stuck_records);
    $display("MEASURE self_test_miss_cycles build=%s lane=%s value=%0d target=<=%0d rate=%0d",
             cfg.build_name, lane_text, cycle - start, period, StuckRate);
    hit("walk.stuck_reported");

    // Safe state, the walk held at the missed position
    repeat (4) @(posedge clk);
    #1;
    if (!safe_state || err_p || err_n || mode != OPK_MODE_SAFE)
      fail("after the forced miss", "safe state, pair low, mode 2", $sformatf(
           "safe %b pair %b%b mode %0d", safe_state, err_p, err_n, mode));
    reg_read(RegFaultStatus, rdata);
    if (rdata != (32'd1 << OPK_FAULT_SELF_TEST))
      fail("FAULT_STATUS after the forced miss", $sformatf("%h", 32'd1 << OPK_FAULT_SELF_TEST),
           $sformatf("%h", rdata));
    reg_expect(self_test_addr(stuck_lane), stuck_position);
    check_walk_held("in the safe state after the forced miss");

    // Codes still in flight reach the collection unit before the release
    repeat (200) @(posedge clk);
    stuck_release(stuck_lane);
  endtask

  // ==========================================================================
  // Walk read under traffic
  // ==========================================================================

  // self_test_r1 and self_test_r4 read every lane's walk while the program
  // runs. The runs with a fault leave the bus to the resynchronization.
  task automatic walk_poll_sequence();
    logic [31:0] value;
    while (prologue_busy || prologue_done_cycle < 0) @(posedge clk);
    while (!stream_done() && !safe_state)
      for (int l = 0; l < int'(NumLanes); l++)
        if (opk_lane_present(Cfg, l)) reg_read(self_test_addr(l), value);
    for (int l = 0; l < int'(NumLanes); l++)
      if (opk_lane_present(Cfg, l) && walk_windows[l] == 0)
        sub_fail("period", $sformatf("SELF_TEST[%0d] reads under traffic", l),
                 "two in one stretch of the walk", "fewer");
  endtask

  initial begin
    wait (running);
    walk_order_added = 0;
    walk_period_added = 0;
    walk_stretch = 0;
    foreach (walk_windows[l]) walk_windows[l] = 0;
    foreach (walk_lane_stretch[l]) walk_lane_stretch[l] = 0;
    walk_monitor_reset();
    walk_watch = walk_run(cfg.test);
    walk_poll_on = (cfg.test == "self_test_r1" || cfg.test == "self_test_r4");
    if (walk_poll_on) begin
      register_busy = 1;
      while (!rst_n) @(posedge clk);
      walk_poll_sequence();
      register_busy = 0;
    end
    if (stuck_on) begin
      while (!rst_n) @(posedge clk);
      while (prologue_busy || prologue_done_cycle < 0) @(posedge clk);
      register_busy = 1;
      stuck_sequence();
      register_busy = 0;
    end
  end
