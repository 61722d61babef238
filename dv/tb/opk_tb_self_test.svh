// ============================================================================
// opk_tb_self_test.svh  Self-test misses forced on each voter lane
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
    int width;
    int found;
    string lane_text;
    width = walk_width(stuck_lane);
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

    // One walk period, 3 W positions at the pace seen under traffic
    period = (3 * width * walk_cycles + passed - 1) / passed;
    $display("INFO cycle=%0d SELF_TEST[%0d] passed %0d positions in %0d cycles, walk period %0d cycles",
             cycle, stuck_lane, passed, walk_cycles, period);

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

    // Code within one walk period
    found = -1;
    start = cycle;
    while (found < 0 && cycle - start < period) begin
      @(posedge clk);
      #1;
      foreach (codes[i]) if (found < 0 && codes[i].kind == OPK_FAULT_SELF_TEST) found = i;
    end
    if (found < 0) begin
      fail($sformatf("SELF_TEST code of lane %0d", stuck_lane), $sformatf(
           "within one walk period of %0d cycles", period), "none");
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

  initial begin
    wait (running);
    if (stuck_on) begin
      while (!rst_n) @(posedge clk);
      while (prologue_busy || prologue_done_cycle < 0) @(posedge clk);
      register_busy = 1;
      stuck_sequence();
      register_busy = 0;
    end
  end
