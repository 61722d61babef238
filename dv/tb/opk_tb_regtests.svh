// ============================================================================
// opk_tb_regtests.svh  Register, parity, fault-code and self-test walk tests
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  typedef struct {
    string       name;
    logic [11:0] addr;
    int          low;
    int          width;
    int          parity;
  } tb_cfg_flop_t;

  localparam int unsigned NumCfgRegs = 12;
  localparam int unsigned WalkRate = 6;
  localparam logic [31:0] LaneFields = 32'hFFFF_03FF;

  string       regs_kind;
  bit          regs_done;
  bit          regs_codes_own;
  int unsigned regs_edges;
  int          regs_flop;
  int          trial_codes;
  bit          regs_counter_cleared;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) regs_edges <= 0;
    else regs_edges <= regs_edges + 1;
  end

  // Configuration flops and parity bits
  function automatic tb_cfg_flop_t cfg_flop(int index);
    case (index)
      0:       return '{"mode", RegMode, 116, 2, 0};
      1:       return '{"stagger", RegStagger, 114, 2, 1};
      2:       return '{"bucket_inc", RegBucketInc, 98, 16, 2};
      3:       return '{"leak_period", RegLeakPeriod, 82, 16, 3};
      4:       return '{"bucket_threshold", RegBucketThreshold, 66, 16, 4};
      5:       return '{"pair_threshold", RegPairThreshold, 50, 16, 5};
      6:       return '{"hang_time", RegHangTime, 38, 12, 6};
      7:       return '{"epoch_len", RegEpochLen, 29, 9, 7};
      8:       return '{"self_test_rate", RegSelfTestRate, 21, 8, 8};
      9:       return '{"signal_mask", RegSignalMask, 2, 19, 9};
      10:      return '{"control", RegControl, 1, 1, 10};
      default: return '{"lock", RegLock, 0, 1, 11};
    endcase
  endfunction

  // Record width of each lane
  function automatic int walk_width(int lane);
    case (lane)
      0, 1:    return (Build == OPK_BUILD_SMALL) ? 124 : 220;
      2, 4:    return (Build == OPK_BUILD_SMALL) ? 61 : 69;
      3:       return (Build == OPK_BUILD_SMALL) ? 73 : 145;
      default: return 5;
    endcase
  endfunction

  function automatic opk_fault_code_t make_code(opk_fault_e kind, int core, int lane, int first_bit);
    opk_fault_code_t code;
    code.kind = kind;
    code.core = CoreIdxW'(core);
    code.lane = LaneIdxW'(lane);
    code.first_bit = FirstBitW'(first_bit);
    return code;
  endfunction

  function automatic string code_text(opk_fault_code_t code);
    return $sformatf("%s core %0d lane %0d bit %0d", code.kind.name(), code.core, code.lane,
                     code.first_bit);
  endfunction

  // ==========================================================================
  // Hooks of the harness
  // ==========================================================================

  function automatic bit regs_setup(string test, string words[$]);
    int length;
    length = 1500;
    regs_kind = "";
    regs_done = 0;
    regs_codes_own = 0;
    regs_flop = -1;
    regs_counter_cleared = 0;
    if (words[0] == "parity" && words.size() >= 2) begin
      string name;
      name = words[1];
      for (int i = 2; i < words.size(); i++) name = {name, "_", words[i]};
      for (int r = 0; r < int'(NumCfgRegs); r++) if (cfg_flop(r).name == name) regs_flop = r;
      if (regs_flop < 0) return 0;
      prog = make_random(length, "", 0);
      hold_domains(32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
      regs_kind = "parity";
      regs_codes_own = 1;
    end else if (test == "regs_rules") begin
      prog = make_random(length, "", 0);
      hold_domains(32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
      regs_kind = "rules";
    end else if (test == "regs_same_w1c" || test == "regs_same_clear") begin
      prog = make_random(length, "", 0);
      single_fault("flip_wb", 1, 100);
      regs_kind = "same";
    end else if (test == "walk_order") begin
      prog = make_random(length, "", 0);
      hold_domains(32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
      regs_kind = "walk";
      regs_codes_own = 1;
    end else if (test == "walk_traffic") begin
      prog = make_random(length, "", 0);
      prologue(RegSelfTestRate, 32'd1);
      hold_domains(30, 30, 30);
      regs_kind = "walk_traffic";
    end else if (test == "ecc_corr" || test == "ecc_uncorr") begin
      prog = make_random(length, "", 0);
      regs_kind = test;
      regs_codes_own = 1;
    end else if (test == "walk_miss_iack") begin
      prog = make_random(length, "", 0);
      hold_domains(32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
      regs_kind = "walk_miss";
      regs_codes_own = 1;
    end else if (test == "perm_code") begin
      prog = make_random(length, "", 0);
      single_fault("flip_wb", 1, prog.ops.size() / 3);
      prologue(RegBucketThreshold, OpkCtrlReset.bucket_inc);
      regs_kind = "perm";
      regs_codes_own = 1;
    end else begin
      return 0;
    end
    return 1;
  endfunction

  // Model settings of the tests, applied after each prediction
  function automatic void regs_start_run();
    model.predict_code_fields();
    case (regs_kind)
      "parity", "walk", "ecc_uncorr", "walk_miss": begin
        model.safe_expected = 1;
        model.min_records = 0;
        check_counters = 0;
      end
      "rules", "same", "walk_traffic", "ecc_corr": check_counters = 0;
      "perm": begin
        model.transient_expected = 0;
        model.status_must[OPK_FAULT_TRANSIENT] = 1'b0;
        model.status_may[OPK_FAULT_TRANSIENT] = 1'b0;
        model.status_must[OPK_FAULT_PERMANENT] = 1'b1;
        model.status_may[OPK_FAULT_PERMANENT] = 1'b1;
      end
      default: ;
    endcase
  endfunction

  function automatic bit regs_forks();
    return regs_kind inside {"parity", "rules", "same", "walk", "walk_traffic", "perm", "ecc_corr",
                             "ecc_uncorr", "walk_miss"};
  endfunction

  // A corrected shadow-state error drives the pair without a safe state
  function automatic bit regs_pair_falls();
    logic [31:0] mask;
    mask = signal_mask();
    return regs_kind == "ecc_corr" && mask[OPK_FAULT_ECC_CORR];
  endfunction

  function automatic bit regs_finished();
    return regs_done;
  endfunction

  function automatic bit regs_own_codes();
    return regs_codes_own;
  endfunction

  // ==========================================================================
  // Timed accesses and resets
  // ==========================================================================

  // Returns just after the edge that starts cycle k after reset
  task automatic wait_cycle(int unsigned k);
    while (regs_edges < k) begin
      @(posedge clk);
      #1;
    end
    if (regs_edges != k) fail("setup", $sformatf("access in cycle %0d", k), $sformatf(
                              "cycle %0d", regs_edges));
  endtask

  // Access with its setup phase in cycle k
  task automatic access_at(int unsigned k, bit write, logic [11:0] addr, logic [31:0] data,
                           output logic [31:0] rdata, output bit error);
    wait_cycle(k);
    apb_access(write, addr, data, 1, rdata, error);
    #1;
  endtask

  // Block reset with fresh cores, plant and model, the run starting over
  task automatic regs_restart();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    start_run();
    codes.delete();
    safe_seen = 0;
    signaled_code_cycle = -1;
    fault_inject_cycle = -1;
    regs.reset();
    rst_n = 1'b1;

    // No leak inside a run, so the bucket reads BUCKET_INC after a charge
    if (regs_kind == "same") begin
      reg_write(RegLeakPeriod, 32'hFFFF, 1);
      #1;
    end
  endtask

  // Write with chosen byte strobes, which the block must ignore
  task automatic strobe_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobes);
    bit expected;
    @(posedge clk);
    #1;
    expected = regs.write(addr, data);
    apb.psel_o <= 1'b1;
    apb.penable_o <= 1'b0;
    apb.pwrite_o <= 1'b1;
    apb.paddr_o <= addr;
    apb.pwdata_o <= data;
    apb.pstrb_o <= strobes;
    @(posedge clk);
    apb.penable_o <= 1'b1;
    do @(posedge clk); while (!apb_pready);
    if (apb_pslverr != expected)
      fail($sformatf("PSLVERR of write %h with strobes %b to %h", data, strobes, addr), $sformatf(
           "%b", expected), $sformatf("%b", apb_pslverr));
    apb.psel_o <= 1'b0;
    apb.penable_o <= 1'b0;
    apb.pstrb_o <= '1;
  endtask

  // ==========================================================================
  // Register rules
  // ==========================================================================

  task automatic rules_sequence();
    logic [31:0] rdata;
    logic [11:0] bad[$];
    logic [31:0] mode_words[$];
    logic [31:0] epoch_words[$];
    logic [31:0] status;
    logic [31:0] lane_value[NumLanes];

    // A write in the first cycle after reset, then read back
    reg_write(RegStagger, 32'h1, 1);
    reg_read(RegStagger, rdata);
    reg_write(RegStagger, 32'h2);
    #1;
    check_read_timing();

    // SELF_TEST and COUNTER at reset, lane 1 of the small build included
    for (int l = 0; l < int'(NumLanes); l++) begin
      reg_expect(self_test_addr(l), 0);
      for (int c = 0; c < int'(NumCores); c++) reg_expect(counter_addr(c, l), 0);
    end

    // Unmapped and misaligned addresses around the new registers
    bad = '{12'h060, 12'h07C, 12'h098, 12'h09C, 12'h0A0, 12'h0FC, 12'h118, 12'h11C, 12'h138,
            12'h13C, 12'h158, 12'h15C, 12'h160, 12'h17C, 12'h081, 12'h082, 12'h083, 12'h096,
            12'h103, 12'h3FC, 12'hFFF};
    foreach (bad[i]) begin
      reg_read(bad[i], rdata);
      reg_write(bad[i], 32'hFFFF_FFFF);
    end

    // Read-only SELF_TEST registers refuse writes
    for (int l = 0; l < int'(NumLanes); l++) begin
      reg_write(self_test_addr(l), 32'hFFFF_FFFF);
      reg_expect(self_test_addr(l), 0);
    end

    // MODE and EPOCH_LEN judged on the whole word
    mode_words = '{32'h4, 32'h5, 32'h8, 32'h100, 32'h101, 32'h8000_0000, 32'hFFFF_FFFC,
                   32'hFFFF_FFFD, 32'h2, 32'h3};
    foreach (mode_words[i]) begin
      reg_write(RegMode, mode_words[i]);
      reg_read(RegMode, rdata);
    end
    reg_write(RegMode, 32'h0);
    epoch_words = '{32'h300, 32'h201, 32'h200, 32'h101, 32'h1_0001, 32'h1_0100, 32'h8000_0040,
                    32'hFFFF_FE01, 32'h0, 32'h1FF};
    foreach (epoch_words[i]) begin
      reg_write(RegEpochLen, epoch_words[i]);
      reg_read(RegEpochLen, rdata);
    end
    reg_write(RegEpochLen, 32'd1);
    reg_read(RegEpochLen, rdata);
    reg_write(RegEpochLen, 32'd256);
    reg_read(RegEpochLen, rdata);
    reg_write(RegEpochLen, 32'd255);
    reg_read(RegEpochLen, rdata);

    // Byte strobes are ignored, a write writes the whole register
    strobe_write(RegBucketInc, 32'h0000_1234, 4'b0000);
    reg_read(RegBucketInc, rdata);
    strobe_write(RegBucketInc, 32'h0000_ABCD, 4'b0010);
    reg_read(RegBucketInc, rdata);
    strobe_write(RegSignalMask, 32'h0005_A5A5, 4'b0100);
    reg_read(RegSignalMask, rdata);
    strobe_write(RegEpochLen, 32'h0000_0300, 4'b0001);
    reg_read(RegEpochLen, rdata);
    reg_write(RegBucketInc, regs.info(RegBucketInc).reset);
    reg_write(RegSignalMask, regs.info(RegSignalMask).reset);
    reg_write(RegEpochLen, regs.info(RegEpochLen).reset);

    // Write-only and W1C registers with nothing to clear
    reg_write(RegCounterClear, 32'hFFFF_FFFF);
    reg_read(RegCounterClear, rdata);
    reg_write(RegFaultStatus, 32'hFFFF_FFFF);
    reg_expect(RegFaultStatus, 0);

    // Domains come up one at a time: a run bit only for a domain whose
    // QACCEPTn is high, and the vote mask inside the run bits
    reg_expect(RegStatus, 0);
    reg_write(RegSelfTestRate, 32'd2);
    for (int c = 0; c < int'(NumCores); c++) begin
      case (c)
        0:       qch[0].hold_cycles = 0;
        1:       qch[1].hold_cycles = 0;
        default: qch[2].hold_cycles = 0;
      endcase
      for (int k = 0; k < 8; k++) begin
        reg_read(RegStatus, status);
        check_status_run(status);
      end
    end
    do begin
      reg_read(RegStatus, status);
      check_status_run(status);
    end while (status[7:5] != 3'b111 && mon_count == 0);
    while (mon_count < 200) @(posedge clk);
    reg_expect(RegStatus, StatusRunning);

    // Locked registers during traffic, and the registers that stay writable
    reg_write(RegLock, 32'h0);
    reg_read(RegLock, rdata);
    reg_write(RegLock, 32'h3);
    reg_read(RegLock, rdata);
    reg_expect(RegStatus, StatusRunning | StatusLock);
    for (int a = 'hC; a <= 'h30; a += 4) begin
      reg_write(12'(a), (12'(a) == RegEpochLen) ? 32'd9 : 32'h5A5A_5A5A);
      reg_read(12'(a), rdata);
    end
    reg_write(RegMode, 32'h0);
    reg_write(RegMode, 32'h4);
    reg_write(RegLock, 32'h0);
    reg_read(RegLock, rdata);
    reg_write(RegCounterClear, 32'h1);
    reg_write(RegFaultStatus, FaultKindMask);
    reg_expect(RegFaultStatus, 0);

    // Lane 1 of the small build reads zero while the other lanes walk
    for (int l = 0; l < int'(NumLanes); l++) reg_read(self_test_addr(l), lane_value[l]);
    for (int l = 0; l < int'(NumLanes); l++) begin
      if (!opk_lane_present(Cfg, l)) begin
        if (lane_value[l] != 0)
          fail($sformatf("SELF_TEST[%0d] of an absent lane", l), "0", $sformatf("%h", lane_value[l]));
        for (int c = 0; c < int'(NumCores); c++) reg_expect(counter_addr(c, l), 0);
      end else if (lane_value[l][31:16] == 0) begin
        fail($sformatf("SELF_TEST[%0d] count at SELF_TEST_RATE 2", l), "above 0", "0");
      end
    end
    reg_expect(RegStatus, StatusRunning | StatusLock);
  endtask

  // Run bits only for domains in run state at the ports, vote mask inside
  function automatic void check_status_run(logic [31:0] status);
    logic [2:0] accepted;
    for (int c = 0; c < int'(NumCores); c++) accepted[c] = core_qacceptn[c] && core_qreqn[c];
    if ((status[7:5] & ~accepted) != 0)
      fail("STATUS run bits", $sformatf("within domains in run state %b", accepted), $sformatf(
           "%b", status[7:5]));
    if ((status[4:2] & ~status[7:5]) != 0)
      fail("STATUS vote mask", $sformatf("within run bits %b", status[7:5]), $sformatf(
           "%b", status[4:2]));
    if (status[1:0] != 0 || status[21:8] != 0 || status[31:22] != 0)
      fail("STATUS while domains come up", "mode 0, nothing excluded or active", $sformatf(
           "%h", status));
  endfunction

  // ==========================================================================
  // Same-cycle set and clear
  // ==========================================================================

  // A read set up in the cycle after a write's access cycle sees the write,
  // and one set up with the write's setup sees the old value. The same-cycle
  // tests rest on this timing.
  task automatic check_read_timing();
    logic [31:0] rdata;
    bit error;
    int unsigned k;
    k = regs_edges + 4;
    access_at(k, 1, RegPairThreshold, 32'h0000_1234, rdata, error);
    access_at(k + 2, 0, RegPairThreshold, 0, rdata, error);
    if (rdata != 32'h1234)
      fail("read set up in the cycle after a write", "the written value 1234", $sformatf("%h", rdata));
    access_at(k + 4, 1, RegPairThreshold, 32'h0000_0040, rdata, error);
    access_at(k + 6, 0, RegPairThreshold, 0, rdata, error);
    if (rdata != 32'h40)
      fail("read set up in the cycle after a write", "the written value 40", $sformatf("%h", rdata));
    regs.value[RegPairThreshold] = 32'h40;
  endtask

  // Cycle of the first read after reset that shows the event: polling in
  // one run, then one read per run on each cycle in between
  task automatic find_visible(logic [11:0] addr, logic [31:0] mask, output int visible);
    logic [31:0] rdata;
    bit error;
    int last_clear;
    int first_set;
    visible = -1;
    last_clear = -1;
    first_set = -1;
    regs_restart();
    for (int k = 2; k < 4000 && first_set < 0; k += 2) begin
      access_at(k, 0, addr, 0, rdata, error);
      if ((rdata & mask) != 0) first_set = k;
      else last_clear = k;
    end
    if (first_set < 0 || last_clear < 0) begin
      fail($sformatf("event at %h", addr), "seen within 4000 cycles after reset", "none");
      return;
    end
    visible = first_set;
    for (int k = last_clear + 1; k < first_set; k++) begin
      regs_restart();
      access_at(k, 0, addr, 0, rdata, error);
      if ((rdata & mask) != 0) begin
        visible = k;
        break;
      end
    end
    $display("INFO cycle=%0d event at %h first read in cycle %0d after reset", cycle, addr, visible);
  endtask

  // Clear writes whose access cycle falls before, in and after the cycle
  // that sets the bit. The cycle is taken from the runs. In the same cycle a
  // COUNTER_CLEAR wins over the count and a FAULT_STATUS clear loses.
  task automatic same_cycle_sequence(bit counter);
    logic [11:0] read_addr;
    logic [11:0] clear_addr;
    logic [31:0] mask;
    logic [31:0] clear_data;
    logic [31:0] rdata;
    bit error;
    int visible;
    int lane;
    lane = model.decision_lane;
    if (lane < 0) begin
      fail("setup", "fault with one known lane", "none");
      return;
    end
    if (counter) begin
      read_addr = counter_addr(1, lane);
      mask = 32'hFFFF;
      clear_addr = RegCounterClear;
      clear_data = 32'h1;
    end else begin
      read_addr = RegFaultStatus;
      mask = 32'd1 << OPK_FAULT_VALUE;
      clear_addr = RegFaultStatus;
      clear_data = mask;
    end
    regs_restart();
    check_read_timing();
    find_visible(read_addr, mask, visible);
    if (visible < 2) return;

    // The read in cycle v is the first to see the event, so the edge that
    // ends cycle v - 1 sets it, which is also the edge at the end of the
    // access cycle of a write set up in cycle v - 2
    for (int offset = -1; offset <= 1; offset++) begin
      int setup;
      bit expected;
      setup = visible - 2 + offset;
      regs_restart();
      access_at(setup, 1, clear_addr, clear_data, rdata, error);
      if (error) fail($sformatf("PSLVERR of write to %h", clear_addr), "0", "1");
      wait_cycle(visible + 20);
      reg_read(read_addr, rdata);
      if (counter) expected = (offset < 0);
      else expected = (offset <= 0);
      regs_counter_cleared = counter && !expected;
      if (counter) hit($sformatf("same_cycle.counter_clear.%0d", offset + 1));
      else hit($sformatf("same_cycle.w1c.%0d", offset + 1));
      if (((rdata & mask) != 0) != expected)
        fail($sformatf("%s after a clear with access cycle %0d, event set at the end of cycle %0d",
                       counter ? "COUNTER[1]" : "FAULT_STATUS VALUE", setup + 1, visible - 1),
             expected ? "set" : "clear", $sformatf("%h", rdata));
      reg_expect(RegBucket0 + 12'd4, OpkCtrlReset.bucket_inc);
      reg_read(RegFaultStatus, rdata);
      if (counter && !rdata[OPK_FAULT_VALUE])
        fail("FAULT_STATUS VALUE after COUNTER_CLEAR", "set", $sformatf("%h", rdata));
      wait_resync_status(visible, rdata);
    end

    // Finish the last run so that the streams are checked to the end
    while (!stream_done()) @(posedge clk);
  endtask

  // The charge of core 1 starts its resynchronization, so STATUS moves
  // through the drain, the reset and the release. It is polled until the
  // three cores vote again, within the 3,000-cycle watchdog of the sequence,
  // and must then read TMR mode with nothing excluded and no sequence bit.
  task automatic wait_resync_status(int visible, output logic [31:0] status);
    bit seen_sequence;
    seen_sequence = 0;
    reg_read(RegStatus, status);
    while (regs_edges < visible + 3000 && (status[15] || status[4:2] != 3'b111)) begin
      if (status[15]) seen_sequence = 1;
      reg_read(RegStatus, status);
    end
    if (seen_sequence) hit("same_cycle.status_resync");
    if (status[21:0] != 22'h0000FC)
      fail("STATUS after the resynchronization of core 1", $sformatf(
           "000000fc within %0d cycles of the charge", 3000), $sformatf("%h", status));
  endtask

  // A charged core leaves the vote mask and shows as excluded
  function automatic void check_excluded_status(logic [31:0] status, int core, bit permanent);
    logic [2:0] others;
    others = 3'b111 & ~(3'b001 << core);
    if (status[4:2] != others || status[10:8] != ~others || status[13:11] != (permanent ? ~others : 3'b000) ||
        status[7:5] != 3'b111 || status[1:0] != 0 || status[14])
      fail($sformatf("STATUS after a %s fault of core %0d", permanent ? "permanent" : "transient",
                     core), $sformatf("vote mask %b, excluded %b, permanent %b, run 111, mode 0",
                     others, ~others, permanent ? ~others : 3'b000), $sformatf("%h", status));
  endfunction

  // ==========================================================================
  // Configuration parity
  // ==========================================================================

  task automatic parity_sequence();
    tb_cfg_flop_t flop;
    int field_bit;
    flop = cfg_flop(regs_flop);
    field_bit = int'($urandom % flop.width);

    // A field bit after a write of a legal value
    begin
      logic [31:0] value;
      case (flop.addr)
        RegMode:     value = 32'h0;
        RegEpochLen: value = 32'd1 + ($urandom % 256);
        RegLock:     value = 32'h1;
        default:     value = $urandom & regs.info(flop.addr).mask;
      endcase
      reg_write(flop.addr, value, 1);
      reg_read(flop.addr, value);
      parity_trial(flop, 0, flop.low + field_bit);
    end

    // The parity bit of the register at its reset value
    regs_restart();
    parity_trial(flop, 1, flop.parity);
  endtask

  task automatic parity_trial(tb_cfg_flop_t flop, bit parity_bit, int index);
    int unsigned upset_cycle;
    int parity_codes;
    logic [31:0] rdata;
    string what;
    what = parity_bit ? $sformatf("%s parity_q[%0d]", flop.name, index) : $sformatf(
        "%s ctrl_q[%0d]", flop.name, index);
    upset_cycle = regs_edges + 6;
    wait_cycle(upset_cycle);
    if (safe_state || fcu_valid || dut.u_control.u_cfg_regs.parity_error_q || !err_p == !err_n)
      fail($sformatf("before the upset of %s", what), "healthy block", $sformatf(
           "safe %b fcu_valid %b parity error %b pair %b%b", safe_state, fcu_valid,
           dut.u_control.u_cfg_regs.parity_error_q, err_p, err_n));
    fault_inject_cycle = cycle;
    if (parity_bit) dut.u_control.u_cfg_regs.parity_q[index] <= !dut.u_control.u_cfg_regs.parity_q[index];
    else dut.u_control.u_cfg_regs.ctrl_q[index] <= !dut.u_control.u_cfg_regs.ctrl_q[index];
    if (parity_bit) hit($sformatf("parity.%s.parity_bit", flop.name));
    else hit($sformatf("parity.%s.field_bit", flop.name));

    // Flag at the next edge, safe state and error pair one edge later, code
    // on the collection port two edges after the flag
    wait_cycle(upset_cycle + 1);
    if (!dut.u_control.u_cfg_regs.parity_error_q || safe_state || fcu_valid)
      fail($sformatf("one edge after the upset of %s", what),
           "parity error flagged, safe state low, no code", $sformatf(
           "parity error %b safe %b fcu_valid %b", dut.u_control.u_cfg_regs.parity_error_q, safe_state,
           fcu_valid));
    wait_cycle(upset_cycle + 2);
    if (!safe_state || err_p || err_n || mode != OPK_MODE_SAFE)
      fail($sformatf("two edges after the upset of %s", what), "safe state, pair low, mode 2",
           $sformatf("safe %b pair %b%b mode %0d", safe_state, err_p, err_n, mode));
    if (fcu_valid)
      fail($sformatf("two edges after the upset of %s", what), "no code yet", code_text(fcu_code));
    wait_cycle(upset_cycle + 3);
    if (!fcu_valid || opk_fault_code_t'(fcu_code) != make_code(OPK_FAULT_CFG_PARITY, 3, 0, 0))
      fail($sformatf("three edges after the upset of %s", what), "CFG_PARITY core 3 lane 0 bit 0",
           fcu_valid ? code_text(fcu_code) : "no code");
    wait_cycle(upset_cycle + 40);
    parity_codes = check_parity_codes(what, 1);

    // Status registers, then a rewrite that leaves the flag and one code
    reg_read(RegFaultStatus, rdata);
    if (!rdata[OPK_FAULT_CFG_PARITY] ||
        (rdata & ~((32'd1 << OPK_FAULT_CFG_PARITY) | (32'd1 << OPK_FAULT_COMMON_CAUSE))) != 0)
      fail($sformatf("FAULT_STATUS after the upset of %s", what), "CFG_PARITY, COMMON_CAUSE allowed",
           $sformatf("%h", rdata));
    reg_read(RegStatus, rdata);
    if (rdata[1:0] != 2'd2 || !rdata[14])
      fail($sformatf("STATUS after the upset of %s", what), "mode 2 and the safe bit", $sformatf(
           "%h", rdata));
    if (flop.addr != RegLock && !(regs.info(flop.addr).lockable && regs.locked))
      reg_write(flop.addr, regs.read(flop.addr));
    reg_write(RegFaultStatus, 32'd1 << OPK_FAULT_CFG_PARITY);
    reg_read(RegFaultStatus, rdata);
    $display("INFO cycle=%0d FAULT_STATUS %h after a W1C of CFG_PARITY with the parity error flagged",
             cycle, rdata);
    repeat (20) @(posedge clk);
    #1;
    if (!dut.u_control.u_cfg_regs.parity_error_q || !safe_state)
      fail($sformatf("after a rewrite following the upset of %s", what), "flag and safe state kept",
           $sformatf("parity error %b safe %b", dut.u_control.u_cfg_regs.parity_error_q, safe_state));
    void'(check_parity_codes(what, 1));
  endtask

  // Exactly one CFG_PARITY code, and besides it a COMMON_CAUSE code at most
  function automatic int check_parity_codes(string what, int expected);
    int parity_codes;
    int others;
    parity_codes = 0;
    others = 0;
    foreach (codes[i]) begin
      if (codes[i].kind == OPK_FAULT_CFG_PARITY) begin
        parity_codes++;
        if (codes[i] != make_code(OPK_FAULT_CFG_PARITY, 3, 0, 0))
          fail($sformatf("CFG_PARITY code after the upset of %s", what), "core 3 lane 0 bit 0",
               code_text(codes[i]));
      end else if (codes[i].kind == OPK_FAULT_COMMON_CAUSE) begin
        others++;
        if (codes[i].core != OpkCoreNone || codes[i].first_bit != 0)
          fail($sformatf("COMMON_CAUSE code after the upset of %s", what), "core 3 bit 0",
               code_text(codes[i]));
      end else begin
        fail($sformatf("codes after the upset of %s", what), "CFG_PARITY, COMMON_CAUSE allowed",
             code_text(codes[i]));
      end
    end
    if (parity_codes != expected || others > 1)
      fail($sformatf("codes after the upset of %s", what), $sformatf(
           "%0d CFG_PARITY and at most one COMMON_CAUSE", expected), $sformatf(
           "%0d CFG_PARITY and %0d COMMON_CAUSE", parity_codes, others));
    return parity_codes;
  endfunction

  // ==========================================================================
  // Self-test walk
  // ==========================================================================

  // Walk position after a count of passed positions
  function automatic logic [31:0] walk_expected(int lane, int unsigned count);
    int width;
    width = walk_width(lane);
    return {16'(count), 6'd0, 2'((count / width) % 3), 8'(count % width)};
  endfunction

  function automatic bit walk_consistent(int lane, logic [31:0] value);
    return (value & LaneFields) == walk_expected(lane, int'(value[31:16]));
  endfunction

  // Every position of one lane in order over a whole walk and a step past it
  task automatic observe_lane(int lane);
    logic [31:0] value;
    int unsigned start;
    int unsigned previous;
    int unsigned span;
    int unsigned reads;
    span = 3 * walk_width(lane) + 1;
    reg_read(self_test_addr(lane), value);
    start = value[31:16];
    previous = start;
    reads = 0;
    while (value[31:16] - start < span) begin
      if (!walk_consistent(lane, value)) begin
        fail($sformatf("SELF_TEST[%0d] position after %0d passed", lane, value[31:16]),
             $sformatf("%h", walk_expected(lane, value[31:16])), $sformatf("%h", value));
        return;
      end
      if (int'(value[31:16]) - int'(previous) > 1 || value[31:16] < previous) begin
        fail($sformatf("SELF_TEST[%0d] count at SELF_TEST_RATE %0d", lane, WalkRate),
             $sformatf("%0d or %0d", previous, previous + 1), $sformatf("%0d", value[31:16]));
        return;
      end
      previous = value[31:16];
      reads++;
      if (reads > 40 * span) begin
        fail($sformatf("SELF_TEST[%0d] walk", lane), $sformatf("%0d positions passed", span),
             $sformatf("%0d in %0d reads", value[31:16] - start, reads));
        return;
      end
      reg_read(self_test_addr(lane), value);
    end
    if (value[31:16] - previous > 1)
      fail($sformatf("SELF_TEST[%0d] count", lane), $sformatf("%0d or %0d", previous, previous + 1),
           $sformatf("%0d", value[31:16]));
    hit($sformatf("walk.lane%0d", lane));
    $display("INFO cycle=%0d SELF_TEST[%0d] walked %0d positions from count %0d in %0d reads",
             cycle, lane, value[31:16] - start, start, reads);
  endtask

  // Every lane holds its position over an interval
  task automatic check_walk_held(string reason);
    logic [31:0] earlier[NumLanes];
    logic [31:0] after;
    for (int l = 0; l < int'(NumLanes); l++) reg_read(self_test_addr(l), earlier[l]);
    repeat (100) @(posedge clk);
    for (int l = 0; l < int'(NumLanes); l++) begin
      reg_read(self_test_addr(l), after);
      if (after != earlier[l])
        fail($sformatf("SELF_TEST[%0d] %s", l, reason), $sformatf("%h held", earlier[l]), $sformatf(
             "%h", after));
      if (opk_lane_present(Cfg, l) && !walk_consistent(l, after))
        fail($sformatf("SELF_TEST[%0d] position", l), $sformatf(
             "%h", walk_expected(l, after[31:16])), $sformatf("%h", after));
    end
  endtask

  task automatic walk_sequence();
    logic [31:0] rdata;
    for (int l = 0; l < int'(NumLanes); l++) reg_expect(self_test_addr(l), 0, l == 0);
    check_walk_held("at SELF_TEST_RATE 0 after reset");
    reg_write(RegSelfTestRate, WalkRate);
    for (int l = 0; l < int'(NumLanes); l++) if (opk_lane_present(Cfg, l)) observe_lane(l);
    for (int l = 0; l < int'(NumLanes); l++)
      if (!opk_lane_present(Cfg, l)) reg_expect(self_test_addr(l), 0);

    // COUNTER_CLEAR leaves the counts, rate 0 holds the walk
    reg_write(RegSelfTestRate, 32'd0);
    repeat (4) @(posedge clk);
    check_walk_held("at SELF_TEST_RATE 0");
    reg_read(self_test_addr(0), rdata);
    reg_write(RegCounterClear, 32'h1);
    reg_expect(self_test_addr(0), rdata);

    // The safe state holds the walk at any rate
    reg_write(RegSelfTestRate, 32'd1);
    parity_trial(cfg_flop(8), 1, cfg_flop(8).parity);
    check_walk_held("in the safe state");
  endtask

  // Under traffic: every read consistent, counts never fall, every present
  // lane passes positions, and rate 0 then holds the walk
  task automatic walk_traffic_sequence();
    logic [31:0] value;
    logic [31:0] first[NumLanes];
    logic [31:0] last[NumLanes];
    bit seen[NumLanes];
    while (prologue_busy) @(posedge clk);
    foreach (seen[l]) seen[l] = 0;
    while (!stream_done()) begin
      for (int l = 0; l < int'(NumLanes); l++) begin
        if (!opk_lane_present(Cfg, l)) continue;
        reg_read(self_test_addr(l), value);
        if (!walk_consistent(l, value))
          fail($sformatf("SELF_TEST[%0d] position after %0d passed", l, value[31:16]), $sformatf(
               "%h", walk_expected(l, value[31:16])), $sformatf("%h", value));
        if (seen[l] && value[31:16] < last[l][31:16])
          fail($sformatf("SELF_TEST[%0d] count", l), $sformatf("at least %0d", last[l][31:16]),
               $sformatf("%0d", value[31:16]));
        if (!seen[l]) first[l] = value;
        seen[l] = 1;
        last[l] = value;
      end
    end
    for (int l = 0; l < int'(NumLanes); l++) begin
      if (!opk_lane_present(Cfg, l)) continue;
      if (last[l][31:16] == first[l][31:16])
        fail($sformatf("SELF_TEST[%0d] under traffic", l), "positions passed", $sformatf(
             "count held at %0d", first[l][31:16]));
      $display("INFO SELF_TEST[%0d] passed %0d positions under traffic", l, last[l][31:16] -
               first[l][31:16]);
    end
    reg_write(RegSelfTestRate, 32'd0);
    repeat (4) @(posedge clk);
    check_walk_held("at SELF_TEST_RATE 0 after traffic");
  endtask

  // ==========================================================================
  // Shadow-state SEC-DED
  // ==========================================================================

  // Code width of one mcycle slot
  localparam int unsigned EccCodeW = (Xlen == 64) ? 72 : 39;

  // Upsets one bit (or two) of the mcycle word in both slots while the cores
  // run. Both slots are hit because only the live one is read in TMR mode.
  task automatic ecc_sequence(bit double_error);
    opk_fault_e kind;
    opk_fault_code_t expected;
    int unsigned first;
    int unsigned second;
    int unsigned start;
    int found;
    logic [31:0] rdata;
    string what;

    // Cores released and retiring, block healthy
    start = cycle;
    while (mon_count < 100 && cycle - start < 20000) @(posedge clk);
    #1;
    if (mon_count < 100) begin
      fail("ECC setup", "100 records retired", $sformatf("%0d", mon_count));
      return;
    end
    if (safe_state || codes.size() != 0 || fcu_valid || !err_p == !err_n)
      fail("before the ECC upset", "healthy block", $sformatf(
           "safe %b codes %0d fcu_valid %b pair %b%b", safe_state, codes.size(), fcu_valid, err_p,
           err_n));

    // Upset
    kind = double_error ? OPK_FAULT_ECC_UNCORR : OPK_FAULT_ECC_CORR;
    expected = make_code(kind, OpkCoreNone, 0, 0);
    first = $urandom % EccCodeW;
    second = (first + 1 + $urandom % (EccCodeW - 1)) % EccCodeW;
    what = double_error ? $sformatf("mcycle slot bits %0d and %0d", first, second) : $sformatf(
        "mcycle slot bit %0d", first);
    $display("INFO cycle=%0d upset of %s at record %0d", cycle, what, mon_count);
    fault_inject_cycle = cycle;
    for (int slot = 0; slot < 2; slot++) begin
      logic [EccCodeW-1:0] word;
      word = dut.u_control.u_shadow_state.u_csr.g_word[8].g_on.u_word.slot_q[slot];
      word[first] = !word[first];
      if (double_error) word[second] = !word[second];
      dut.u_control.u_shadow_state.u_csr.g_word[8].g_on.u_word.slot_q[slot] <= word;
    end
    hit($sformatf("ecc.%s", kind.name()));

    // Code on the collection port
    found = -1;
    start = cycle;
    while (found < 0 && cycle - start < 200) begin
      @(posedge clk);
      #1;
      foreach (codes[i]) if (found < 0 && codes[i].kind == kind) found = i;
    end
    if (found < 0) begin
      fail($sformatf("after the upset of %s", what), code_text(expected), "no code");
      regs_done = double_error;
      return;
    end
    $display("INFO cycle=%0d %s code %0d cycles after the upset", cycle, kind.name(),
             cycle - start);
    if (codes[found] != expected)
      fail($sformatf("code after the upset of %s", what), code_text(expected), code_text(codes[found]));

    // Safe state only for an uncorrectable error
    repeat (100) @(posedge clk);
    #1;
    if (double_error) begin
      if (!safe_state || err_p || err_n || mode != OPK_MODE_SAFE)
        fail($sformatf("after the upset of %s", what), "safe state, pair low, mode 2", $sformatf(
             "safe %b pair %b%b mode %0d", safe_state, err_p, err_n, mode));
    end else begin
      if (safe_state || mode != OPK_MODE_TMR)
        fail($sformatf("after the upset of %s", what), "no safe state, mode 0", $sformatf(
             "safe %b mode %0d", safe_state, mode));
      if (regs_pair_falls() && (err_p || err_n))
        fail($sformatf("after the upset of %s", what), "pair low", $sformatf("pair %b%b", err_p,
             err_n));
    end

    // Registers
    reg_read(RegFaultStatus, rdata);
    if (rdata != (32'd1 << kind))
      fail($sformatf("FAULT_STATUS after the upset of %s", what), $sformatf("%h", 32'd1 << kind),
           $sformatf("%h", rdata));
    reg_read(RegStatus, rdata);
    if (double_error ? (rdata[1:0] != 2'd2 || !rdata[14]) : (rdata != StatusRunning))
      fail($sformatf("STATUS after the upset of %s", what), double_error ? "mode 2 and the safe bit" :
           $sformatf("%h", StatusRunning), $sformatf("%h", rdata));
    if (double_error) regs_done = 1;
  endtask

  // ==========================================================================
  // Self-test miss
  // ==========================================================================

  // The IACK compare is forced to fail before the walk starts, so the first
  // IACK test misses at the position held after reset
  task automatic walk_miss_sequence();
    opk_fault_code_t expected;
    logic [31:0] position;
    logic [31:0] rdata;
    int unsigned start;
    int found;
    position = walk_expected(int'(OPK_LANE_IACK), 0);
    expected = make_code(OPK_FAULT_SELF_TEST, int'(position[9:8]), int'(OPK_LANE_IACK),
                         int'(position[7:0]));

    reg_expect(self_test_addr(int'(OPK_LANE_IACK)), position, 1);
    force dut.u_vote_path.u_bus_voter.u_iack_lane.capture_test_ok_q = 1'b0;
    if (safe_state || codes.size() != 0 || fcu_valid || !err_p == !err_n)
      fail("before the self-test miss", "healthy block", $sformatf(
           "safe %b codes %0d fcu_valid %b pair %b%b", safe_state, codes.size(), fcu_valid, err_p,
           err_n));
    fault_inject_cycle = cycle;
    reg_write(RegSelfTestRate, 32'd4);
    hit("walk.miss_iack");

    // Code, safe state and pair
    found = -1;
    start = cycle;
    while (found < 0 && cycle - start < walk_period(int'(OPK_LANE_IACK), 4)) begin
      @(posedge clk);
      #1;
      foreach (codes[i]) if (found < 0 && codes[i].kind == OPK_FAULT_SELF_TEST) found = i;
    end
    if (found < 0) begin
      fail("after the forced IACK miss", $sformatf("%s within one walk period of %0d cycles",
           code_text(expected), walk_period(int'(OPK_LANE_IACK), 4)), "no code");
      release dut.u_vote_path.u_bus_voter.u_iack_lane.capture_test_ok_q;
      regs_done = 1;
      return;
    end
    $display("INFO cycle=%0d SELF_TEST code %0d cycles after the rate write", cycle, cycle - start);
    if (codes[found] != expected)
      fail("code after the forced IACK miss", code_text(expected), code_text(codes[found]));
    repeat (4) @(posedge clk);
    #1;
    if (!safe_state || err_p || err_n || mode != OPK_MODE_SAFE)
      fail("after the forced IACK miss", "safe state, pair low, mode 2", $sformatf(
           "safe %b pair %b%b mode %0d", safe_state, err_p, err_n, mode));

    // Registers, and the walk held in the safe state
    reg_read(RegFaultStatus, rdata);
    if (rdata != (32'd1 << OPK_FAULT_SELF_TEST))
      fail("FAULT_STATUS after the forced IACK miss", $sformatf("%h", 32'd1 << OPK_FAULT_SELF_TEST),
           $sformatf("%h", rdata));
    reg_read(RegStatus, rdata);
    if (rdata[1:0] != 2'd2 || !rdata[14])
      fail("STATUS after the forced IACK miss", "mode 2 and the safe bit", $sformatf("%h", rdata));
    reg_expect(self_test_addr(int'(OPK_LANE_IACK)), position);
    check_walk_held("in the safe state after the miss");
    release dut.u_vote_path.u_bus_voter.u_iack_lane.capture_test_ok_q;
    regs_done = 1;
  endtask

  // ==========================================================================
  // Sequence and end checks
  // ==========================================================================

  task automatic regs_sequence();
    register_busy = 1;
    while (prologue_busy) @(posedge clk);
    case (regs_kind)
      "rules":        rules_sequence();
      "same":         same_cycle_sequence(cfg.test == "regs_same_clear");
      "parity":       parity_sequence();
      "walk":         walk_sequence();
      "walk_traffic": walk_traffic_sequence();
      "ecc_corr":     ecc_sequence(0);
      "ecc_uncorr":   ecc_sequence(1);
      "walk_miss":    walk_miss_sequence();
      "perm":         ;
      default:        ;
    endcase
    register_busy = 0;
    if (regs_kind inside {"parity", "walk"}) regs_done = 1;
  endtask

  task automatic regs_end_checks();
    logic [31:0] status;
    apb_result = "";
    case (regs_kind)
      "perm": begin
        reg_read(RegStatus, status);
        check_excluded_status(status, 1, 1);
      end
      default: ;
    endcase

    // Counters of the kinds that leave the full register check out. Parity,
    // ECC and self-test events charge no counter, and a clear that came after
    // the charge of a same-cycle run leaves zero.
    if (regs_kind != "" && !check_counters) begin
      int charges[NumCores];
      apb_result = "counters";
      for (int c = 0; c < int'(NumCores); c++) begin
        charges[c] = 0;
        for (int l = 0; l < int'(NumLanes); l++) charges[c] += model.exp_counter[c][l];
      end
      if (regs_counter_cleared) model.clear_counters();
      check_counter_values(charges);
      apb_result = "";
    end
  endtask

  // ==========================================================================
  // Fault-code fields
  // ==========================================================================

  // Fields of every code by its kind
  function automatic void check_code_fields();
    foreach (codes[i]) begin
      opk_fault_code_t code;
      bit no_core;
      bit no_lane;
      bit no_bit;
      code = codes[i];
      hit($sformatf("code_kind.%s", code.kind.name()));
      no_core = code.kind inside {OPK_FAULT_NO_MAJORITY, OPK_FAULT_COMMON_CAUSE, OPK_FAULT_ROLLBACK,
                                  OPK_FAULT_WATCHDOG, OPK_FAULT_ECC_CORR, OPK_FAULT_ECC_UNCORR,
                                  OPK_FAULT_CFG_PARITY, OPK_FAULT_BUS_ERROR, OPK_FAULT_OVERFLOW};
      no_lane = code.kind inside {OPK_FAULT_RESYNC_DONE, OPK_FAULT_WATCHDOG, OPK_FAULT_ECC_CORR,
                                  OPK_FAULT_ECC_UNCORR, OPK_FAULT_CFG_PARITY, OPK_FAULT_QCH_DENY,
                                  OPK_FAULT_OVERFLOW, OPK_FAULT_REJOIN_DONE};
      no_bit = !(code.kind inside {OPK_FAULT_VALUE, OPK_FAULT_NO_MAJORITY, OPK_FAULT_SELF_TEST});
      if (no_core != (code.core == OpkCoreNone))
        code_fail($sformatf("%s code with core %s", code.kind.name(), no_core ? "3" : "0 to 2"),
                  code_text(code));
      if (no_lane && code.lane != 0)
        code_fail($sformatf("%s code with lane 0", code.kind.name()), code_text(code));
      if (code.kind == OPK_FAULT_BUS_ERROR && code.lane != OPK_LANE_AW)
        code_fail("BUS_ERROR code with lane AW", code_text(code));
      if (code.lane >= NumLanes || !opk_lane_present(Cfg, code.lane))
        code_fail("code with a lane of the build", code_text(code));
      if (no_bit && code.first_bit != 0)
        code_fail($sformatf("%s code with bit 0", code.kind.name()), code_text(code));
      if (code.kind == OPK_FAULT_SELF_TEST && int'(code.first_bit) >= walk_width(code.lane))
        code_fail("SELF_TEST code with a bit of the lane record", code_text(code));
    end
  endfunction

  function automatic int first_charge_code();
    foreach (codes[i])
      if (codes[i].kind inside {OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD, OPK_FAULT_LONE})
        return i;
    return -1;
  endfunction

  // First disagreement code against the model's prediction for its fault
  function automatic void check_first_charge(int first);
    bit kind_ok;
    bit lane_ok;
    if (first < 0) begin
      code_fail($sformatf("disagreement code naming core %0d", model.code_core), "none");
      return;
    end
    kind_ok = 0;
    lane_ok = 0;
    foreach (model.code_kinds[i]) if (codes[first].kind == model.code_kinds[i]) kind_ok = 1;
    foreach (model.code_lanes[i]) if (codes[first].lane == model.code_lanes[i]) lane_ok = 1;
    if (int'(codes[first].core) != model.code_core || !kind_ok || !lane_ok ||
        (model.code_bit >= 0 && int'(codes[first].first_bit) != model.code_bit))
      code_fail($sformatf("first disagreement core %0d kind %s lane %s bit %0d", model.code_core,
                          model.code_kinds[0].name(), model.code_lanes[0].name(), model.code_bit),
                code_text(codes[first]));
  endfunction

  // A decision names the decided core and the lane of its charge
  function automatic void check_decision(opk_fault_e kind, int core);
    bit found;
    found = 0;
    foreach (codes[i]) begin
      if (codes[i].kind != kind || int'(codes[i].core) != core) continue;
      found = 1;
      if (model.decision_lane >= 0 && int'(codes[i].lane) != model.decision_lane)
        code_fail($sformatf("%s of core %0d on lane %0d", kind.name(), core, model.decision_lane),
                  code_text(codes[i]));
      if (model.decision_lane < 0) begin
        bit charged;
        charged = 0;
        foreach (codes[j])
          if (codes[j].kind inside {OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD, OPK_FAULT_LONE}
              && int'(codes[j].core) == core && codes[j].lane == codes[i].lane)
            charged = 1;
        if (!charged)
          code_fail($sformatf("%s of core %0d on a lane it was charged on", kind.name(), core),
                    code_text(codes[i]));
      end
    end
    if (!found) code_fail($sformatf("%s code naming core %0d", kind.name(), core), "none");
  endfunction

  function automatic void regs_check_codes();
    case (regs_kind)
      "parity", "walk": begin
        foreach (codes[i])
          if (!(codes[i].kind inside {OPK_FAULT_CFG_PARITY, OPK_FAULT_COMMON_CAUSE}))
            code_fail("CFG_PARITY and COMMON_CAUSE codes only", code_text(codes[i]));
      end
      "ecc_corr", "ecc_uncorr": begin
        opk_fault_e kind;
        kind = (regs_kind == "ecc_corr") ? OPK_FAULT_ECC_CORR : OPK_FAULT_ECC_UNCORR;
        if (codes.size() != 1 || codes[0].kind != kind)
          code_fail($sformatf("exactly one %s code", kind.name()), codes.size() == 0 ? "none" :
                    $sformatf("%0d codes, first %s", codes.size(), code_text(codes[0])));
      end
      // The miss is reported again each cycle the held request is served
      // before the safe state stops the walk, so the count of codes is open
      "walk_miss": begin
        opk_fault_code_t expected;
        logic [31:0] position;
        position = walk_expected(int'(OPK_LANE_IACK), 0);
        expected = make_code(OPK_FAULT_SELF_TEST, int'(position[9:8]), int'(OPK_LANE_IACK),
                             int'(position[7:0]));
        if (codes.size() == 0) code_fail(code_text(expected), "none");
        foreach (codes[i])
          if (codes[i] != expected) code_fail(code_text(expected), code_text(codes[i]));
        $display("INFO %0d SELF_TEST codes after the forced IACK miss", codes.size());
      end
      "perm": begin
        check_first_charge(first_charge_code());
        check_decision(OPK_FAULT_PERMANENT, model.code_core);
        foreach (codes[i]) begin
          if (codes[i].kind inside {OPK_FAULT_TRANSIENT, OPK_FAULT_COMMON_CAUSE,
                                    OPK_FAULT_NO_MAJORITY, OPK_FAULT_SELF_TEST})
            code_fail("disagreement and PERMANENT codes only", code_text(codes[i]));
          if (codes[i].core != OpkCoreNone && int'(codes[i].core) != model.code_core)
            code_fail($sformatf("codes of core %0d only", model.code_core), code_text(codes[i]));
        end
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // First charge from the port transfers
  // ==========================================================================

  // Every copy that a core transferred on each lane, counted from its last
  // release, so that slot n of a lane is the n-th copy of every voting core
  typedef struct {
    int unsigned  at;
    logic [255:0] copy;
  } tb_copy_t;

  localparam int   CopyWindow = 8;
  localparam int   CopyLate   = CopyWindow + 1;
  localparam int   TakenAfterClose = 2;

  tb_copy_t    lane_copies   [NumCores] [NumLanes] [$];
  bit          copy_trace;
  int unsigned copy_release  [NumCores];
  bit          copy_rst_prev [NumCores];

  // Lanes of the first mismatch of each dual-mode epoch that ended in a reset
  // of the pair, taken from the copies just before that reset
  typedef struct {
    int unsigned at;
    int          taken;
    logic [2:0]  named [NumLanes];
  } tb_pair_charge_t;

  tb_pair_charge_t pair_charges [$];

  // First charge of each core in TMR mode, taken at the first core reset
  // after the release, before a resynchronization restarts the slot counts
  bit          tmr_first_taken;
  int          tmr_first_cycle [NumCores];
  bit          tmr_first_lanes [NumCores] [NumLanes];

  function automatic logic [255:0] ret_copy(int core, int lane);
    logic [255:0] bits;
    bits = '0;
    if (!core_ret_valid[core][lane]) return bits;
    bits = {1'b1, 64'(core_ret_pc[core][lane]), core_ret_rd_valid[core][lane],
            core_ret_rd_fp[core][lane], 8'(core_ret_rd_idx[core][lane]),
            64'(core_ret_rd_value[core][lane]), core_ret_csr_valid[core][lane],
            12'(core_ret_csr_addr[core][lane]), 64'(core_ret_csr_value[core][lane]),
            core_ret_trap_valid[core][lane], 8'(core_ret_trap_cause[core][lane])};
    return bits;
  endfunction

  function automatic void push_copy(int core, int lane, logic [255:0] bits);
    tb_copy_t item;
    item.at = cycle;
    item.copy = bits;
    lane_copies[core][lane].push_back(item);
    if (copy_trace)
      $display("TRACE cycle=%0d core %0d lane %0d copy %0d %h", cycle, core, lane,
               lane_copies[core][lane].size() - 1, bits);
  endfunction

  initial copy_trace = $test$plusargs("copy_trace");

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < int'(NumCores); c++) begin
        for (int l = 0; l < int'(NumLanes); l++) lane_copies[c][l].delete();
        copy_rst_prev[c] = 0;
        copy_release[c] = 0;
      end
      pair_charges.delete();
      tmr_first_taken = 0;
    end else if (running) begin
      // First charges in TMR mode, before any core is reset again
      if (!tmr_first_taken && mode == OPK_MODE_TMR)
        for (int c = 0; c < int'(NumCores); c++)
          if (copy_rst_prev[c] && !core_rst_n[c]) begin
            bit lanes[NumLanes];
            tmr_first_taken = 1;
            for (int k = 0; k < int'(NumCores); k++) begin
              tmr_first_cycle[k] = tmr_charge_lanes(k, lanes);
              for (int l = 0; l < int'(NumLanes); l++) tmr_first_lanes[k][l] = lanes[l];
            end
            break;
          end

      // First mismatch of the pair, once, when the leading pair core is reset
      if (dual_on && dm != null && mode == OPK_MODE_DUAL && copy_rst_prev[dm.lead()] &&
          !core_rst_n[dm.lead()]) begin
        tb_pair_charge_t item;
        item.at = cycle;
        item.taken = pair_first_charge(dm.lead(), dm.partner(), item.named);
        if (item.taken >= 0) begin
          pair_charges.push_back(item);
          $display("INFO cycle=%0d first pair mismatch from the ports: taken %0d cores by lane %b %b %b %b %b %b",
                   cycle, item.taken, item.named[0], item.named[1], item.named[2], item.named[3],
                   item.named[4], item.named[5]);
        end
      end
      for (int c = 0; c < int'(NumCores); c++) begin
        // A release starts the slot count again
        if (core_rst_n[c] && !copy_rst_prev[c]) begin
          for (int l = 0; l < int'(NumLanes); l++) lane_copies[c][l].delete();
          copy_release[c] = cycle;
        end
        if (copy_trace && copy_rst_prev[c] != core_rst_n[c])
          $display("TRACE cycle=%0d core %0d rst_n=%b mode=%0d safe=%b", cycle, c, core_rst_n[c], mode,
                   safe_state);
        copy_rst_prev[c] = core_rst_n[c];
        if (!core_rst_n[c]) continue;
        if (core_ret_valid[c][0]) begin
          push_copy(c, int'(OPK_LANE_RET0), ret_copy(c, 0));
          if (Lanes > 1) push_copy(c, int'(OPK_LANE_RET1), ret_copy(c, Lanes - 1));
        end
        if (core_aw_valid[c] && core_aw_ready[c])
          push_copy(c, int'(OPK_LANE_AW), 256'({core_aw_id[c], 64'(core_aw_addr[c]), core_aw_len[c],
                    core_aw_size[c], core_aw_burst[c], core_aw_lock[c], core_aw_cache[c],
                    core_aw_prot[c], core_aw_qos[c]}));
        if (core_w_valid[c] && core_w_ready[c])
          push_copy(c, int'(OPK_LANE_W), 256'({128'(core_w_data[c]), 16'(core_w_strb[c]),
                    core_w_last[c]}));
        if (core_ar_valid[c] && core_ar_ready[c])
          push_copy(c, int'(OPK_LANE_AR), 256'({core_ar_id[c], 64'(core_ar_addr[c]), core_ar_len[c],
                    core_ar_size[c], core_ar_burst[c], core_ar_lock[c], core_ar_cache[c],
                    core_ar_prot[c], core_ar_qos[c]}));
        if (core_iack_valid[c]) push_copy(c, int'(OPK_LANE_IACK), 256'(core_iack_cause[c]));
      end
    end
  end

  // Cycle in which the classifier takes the first charge of one core on one
  // lane of a three-core vote, from the timing rules of the slot reports:
  // a copy that differs from two agreeing copies is charged two cycles after
  // its slot closes, and a copy missing at the window end (the ninth cycle
  // after the second voting copy) two cycles after the window end. Late
  // retire copies are charged on RET0. Returns -1 where the lane shows no
  // charge of the core.
  function automatic int tmr_charge_taken(int core, int lane);
    int others[2];
    others[0] = (core == 0) ? 1 : 0;
    others[1] = (core == 2) ? 1 : 2;
    for (int n = 0; n < lane_copies[others[0]][lane].size(); n++) begin
      tb_copy_t first;
      tb_copy_t second;
      int present;
      int second_at;
      int agreed_at;
      int last_at;
      if (n >= lane_copies[others[0]][lane].size() || n >= lane_copies[others[1]][lane].size())
        return -1;
      first = lane_copies[others[0]][lane][n];
      second = lane_copies[others[1]][lane][n];
      if (first.copy != second.copy) return -1;
      agreed_at = (first.at > second.at) ? int'(first.at) : int'(second.at);
      present = (n < lane_copies[core][lane].size());

      // Second voting copy in time, the faulty copy included when it comes early
      second_at = agreed_at;
      if (present) begin
        int own_at;
        own_at = int'(lane_copies[core][lane][n].at);
        if (own_at < agreed_at) begin
          int earlier;
          earlier = int'((first.at < second.at) ? first.at : second.at);
          second_at = (own_at > earlier) ? own_at : earlier;
        end
      end
      if (!present || int'(lane_copies[core][lane][n].at) > second_at + CopyWindow) begin
        if (lane == int'(OPK_LANE_RET1)) return -1;
        return second_at + CopyLate + TakenAfterClose;
      end
      if (lane_copies[core][lane][n].copy != first.copy) begin
        last_at = agreed_at;
        if (int'(lane_copies[core][lane][n].at) > last_at) last_at = int'(lane_copies[core][lane][n].at);
        return ((last_at + 1 > agreed_at + 2) ? last_at + 1 : agreed_at + 2) + TakenAfterClose;
      end
    end
    return -1;
  endfunction

  // Lanes charged in the first cycle of a core's charges, and that cycle,
  // from the copies before the first core reset where there was one
  function automatic int tmr_first_charge(int core, output bit lanes[NumLanes]);
    if (!tmr_first_taken) return tmr_charge_lanes(core, lanes);
    for (int l = 0; l < int'(NumLanes); l++) lanes[l] = tmr_first_lanes[core][l];
    return tmr_first_cycle[core];
  endfunction

  function automatic int tmr_charge_lanes(int core, output bit lanes[NumLanes]);
    int taken[NumLanes];
    int first;
    first = -1;
    for (int l = 0; l < int'(NumLanes); l++) begin
      lanes[l] = 0;
      taken[l] = opk_lane_present(Cfg, l) ? tmr_charge_taken(core, l) : -1;
      if (taken[l] >= 0 && (first < 0 || taken[l] < first)) first = taken[l];
    end
    if (first >= 0) for (int l = 0; l < int'(NumLanes); l++) lanes[l] = (taken[l] == first);
    return first;
  endfunction

  // Cycle in which the classifier takes the first mismatch of a voting pair
  // on one lane. Two differing copies close as a decided slot two cycles
  // after the later copy and are taken two cycles after that. A copy left
  // alone outlasts the hang time in the (H + 1)-th cycle after its transfer
  // and is taken two cycles later on a retire lane and three on a bus lane.
  // A core ahead by the slot depth is taken three cycles after its retire
  // copy, or after the cycle that follows its bus transfer. Only events
  // taken by the current cycle count, because the partner's last copies are
  // still on their way when the leading core is reset.
  function automatic int pair_charge_taken(int lead, int partner, int lane, output logic [2:0] named);
    int best;
    int hang;
    int pair[2];
    bit retire;
    best = -1;
    named = '0;
    hang = int'(regs.read(RegHangTime));
    pair[0] = lead;
    pair[1] = partner;
    retire = lane inside {OPK_LANE_RET0, OPK_LANE_RET1};
    for (int n = 0; n < lane_copies[lead][lane].size() || n < lane_copies[partner][lane].size(); n++) begin
      bit has[2];
      int event_at;
      logic [2:0] event_named;
      event_at = -1;
      event_named = '0;
      for (int k = 0; k < 2; k++) has[k] = (n < lane_copies[pair[k]][lane].size());
      if (has[0] && has[1]) begin
        tb_copy_t a;
        tb_copy_t b;
        a = lane_copies[pair[0]][lane][n];
        b = lane_copies[pair[1]][lane][n];
        // A retire group differing in RET0 is charged on RET0 alone
        if (a.copy != b.copy && !(lane == int'(OPK_LANE_RET1) &&
            lane_copies[pair[0]][OPK_LANE_RET0][n].copy != lane_copies[pair[1]][OPK_LANE_RET0][n].copy))
        begin
          event_at = ((a.at > b.at) ? int'(a.at) : int'(b.at)) + 2 + TakenAfterClose;
          event_named = (3'b001 << lead) | (3'b001 << partner);
        end
        // A copy that came after the other one outlasted the hang time
        if ((a.at > b.at ? int'(a.at) - int'(b.at) : int'(b.at) - int'(a.at)) > hang) begin
          int lone_at;
          lone_at = ((a.at < b.at) ? int'(a.at) : int'(b.at)) + hang + 1 + (retire ? 2 : 3);
          if (lane != int'(OPK_LANE_RET1) && (event_at < 0 || lone_at < event_at)) begin
            event_at = lone_at;
            event_named = 3'b001 << ((a.at < b.at) ? lead : partner);
          end
        end
      end else if (lane != int'(OPK_LANE_RET1)) begin
        tb_copy_t alone;
        alone = lane_copies[pair[has[0] ? 0 : 1]][lane][n];
        event_at = int'(alone.at) + hang + 1 + (retire ? 2 : 3);
        event_named = 3'b001 << pair[has[0] ? 0 : 1];
      end
      if (event_at >= 0 && event_at <= int'(cycle) && (best < 0 || event_at < best)) begin
        best = event_at;
        named = event_named;
      end
    end

    // Slot depth, against the other core's count at the transfer
    if (lane != int'(OPK_LANE_RET1))
      for (int k = 0; k < 2; k++) begin
        int other;
        int behind;
        other = pair[1 - k];
        behind = 0;
        for (int n = 0; n < lane_copies[pair[k]][lane].size(); n++) begin
          int at;
          at = int'(lane_copies[pair[k]][lane][n].at);
          while (behind < lane_copies[other][lane].size() &&
                 int'(lane_copies[other][lane][behind].at) < at)
            behind++;
          if (n - behind + (retire ? 0 : 1) >= SlotDepth) begin
            int ahead_at;
            ahead_at = at + (retire ? 3 : 4);
            if (ahead_at <= int'(cycle) && (best < 0 || ahead_at < best)) begin
              best = ahead_at;
              named = 3'b001 << pair[k];
            end
            break;
          end
        end
      end
    return best;
  endfunction

  // Lanes of the first mismatch of a pair and the cores each one names
  function automatic int pair_first_charge(int lead, int partner, output logic [2:0] named[NumLanes]);
    int taken[NumLanes];
    logic [2:0] lane_named[NumLanes];
    int first;
    first = -1;
    for (int l = 0; l < int'(NumLanes); l++) begin
      named[l] = '0;
      lane_named[l] = '0;
      taken[l] = -1;
      if (opk_lane_present(Cfg, l)) taken[l] = pair_charge_taken(lead, partner, l, lane_named[l]);
      if (taken[l] >= 0 && (first < 0 || taken[l] < first)) first = taken[l];
    end
    if (first >= 0)
      for (int l = 0; l < int'(NumLanes); l++) if (taken[l] == first) named[l] = lane_named[l];
    return first;
  endfunction
