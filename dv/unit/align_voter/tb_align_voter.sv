// ============================================================================
// tb_align_voter.sv  Unit testbench of the retire aligner and voter
// ============================================================================

`include "opk_typedef.svh"

module tb_align_voter;
  import opk_pkg::*;

  parameter int BuildSel = 0;

  localparam opk_cfg_t Cfg = opk_cfg_of(opk_build_e'(BuildSel));
  localparam int Lanes = int'(Cfg.ret_lanes);
  localparam int Depth = int'(Cfg.slot_depth);
  localparam int Window = int'(Cfg.window);
  localparam string BuildName = (BuildSel == 0) ? "large" : "small";
  localparam longint Watchdog = 40000;

  `OPK_TYPEDEF_ALL(Cfg)

  localparam int LaneW = $bits(opk_ret_lane_t);
  typedef logic [LaneW-1:0] rec_t;

  `include "av_model.svh"

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                                     clk;
  logic                                     rst_ni;
  opk_ret_lane_t [ NumCores-1:0][Lanes-1:0] core_ret;
  logic          [ NumCores-1:0]            dut_vote_mask;
  logic          [HangTimeW-1:0]            dut_hang_time;
  logic                                     dut_dual_mode;
  opk_st_req_t   [    Lanes-1:0]            st_req;
  opk_ret_lane_t [    Lanes-1:0]            voted;
  opk_vote_rpt_t [    Lanes-1:0]            rpt;
  logic                                     busy;

  logic                                     dec_valid;
  logic          [ NumCores-1:0]            dec_present;
  logic                                     dec_complete;
  opk_ret_lane_t [ NumCores-1:0][Lanes-1:0] dec_copy;
  logic                                     dec_take;
  logic                                     dec_forward;
  logic                                     cls_valid;
  logic          [ NumCores-1:0]            cls_present;
  logic          [ NumCores-1:0]            cls_vote;
  logic                                     cls_forward;
  logic                                     cls_no_majority;
  logic                                     cls_lone;
  logic          [ NumCores-1:0]            cls_late;
  opk_ret_lane_t [ NumCores-1:0][Lanes-1:0] cls_copy;
  logic          [ NumCores-1:0]            charge_ahead;
  logic          [ NumCores-1:0]            charge_lone;
  logic                                     align_busy;

  opk_retire_align #(
      .Cfg   (Cfg),
      .lane_t(opk_ret_lane_t)
  ) u_align (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .core_ret_i       (core_ret),
      .vote_mask_i      (dut_vote_mask),
      .hang_time_i      (dut_hang_time),
      .dual_mode_i      (dut_dual_mode),
      .dec_valid_o      (dec_valid),
      .dec_present_o    (dec_present),
      .dec_complete_o   (dec_complete),
      .dec_copy_o       (dec_copy),
      .dec_take_i       (dec_take),
      .dec_forward_i    (dec_forward),
      .cls_valid_o      (cls_valid),
      .cls_present_o    (cls_present),
      .cls_vote_o       (cls_vote),
      .cls_forward_o    (cls_forward),
      .cls_no_majority_o(cls_no_majority),
      .cls_lone_o       (cls_lone),
      .cls_late_o       (cls_late),
      .cls_copy_o       (cls_copy),
      .charge_ahead_o   (charge_ahead),
      .charge_lone_o    (charge_lone),
      .busy_o           (align_busy)
  );

  opk_wb_voter #(
      .Cfg   (Cfg),
      .lane_t(opk_ret_lane_t)
  ) u_voter (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .st_req_i         (st_req),
      .dec_valid_i      (dec_valid),
      .dec_present_i    (dec_present),
      .dec_complete_i   (dec_complete),
      .dec_copy_i       (dec_copy),
      .dec_take_o       (dec_take),
      .dec_forward_o    (dec_forward),
      .cls_valid_i      (cls_valid),
      .cls_present_i    (cls_present),
      .cls_vote_i       (cls_vote),
      .cls_forward_i    (cls_forward),
      .cls_no_majority_i(cls_no_majority),
      .cls_lone_i       (cls_lone),
      .cls_late_i       (cls_late),
      .cls_copy_i       (cls_copy),
      .charge_ahead_i   (charge_ahead),
      .charge_lone_i    (charge_lone),
      .align_busy_i     (align_busy),
      .voted_o          (voted),
      .rpt_o            (rpt),
      .busy_o           (busy)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  typedef struct {rec_t rec[Lanes];} group_t;

  typedef struct {
    longint        cycle;
    int            lane;
    opk_vote_rpt_t rpt;
  } seen_rpt_t;


  // ==========================================================================
  // Test environment
  // ==========================================================================

  class av_env;

    av_model                   model;
    group_t                    prog            [       $];
    longint                    deliver         [NumCores]      [$];
    rec_t                      flips           [NumCores][int];
    longint                    lead_cycle      [       $];
    group_t                    seen            [       $];
    longint                    seen_cycle      [       $];
    seen_rpt_t                 reports         [       $];
    int                        self_tests;
    int                        self_tests_busy;
    longint                    cycle;
    longint                    traffic_start;
    int                        seed;
    string                     test_name;
    bit                        test_failed;
    int                        failures;
    bit        [ NumCores-1:0] garbage_cores;
    bit                        drop_on_charge;
    int                        drop_delay;
    longint                    drop_at         [NumCores];
    real                       st_rate;
    int                        st_bad_rate;

    bit                        single_fault;
    logic      [ NumCores-1:0] vote_mask;
    logic      [HangTimeW-1:0] hang_time;
    logic                      dual_mode;
    event                      cycle_done;
    int                        reset_left;
    bit                        trace;
    logic                      dut_busy;

    // ==========================================================================
    // Helpers
    // ==========================================================================

    function automatic string hex(rec_t x);
      return $sformatf("%0h", x);
    endfunction

    function automatic void fail(string expected, string seen_text);
      if (!test_failed) begin
        $display("RESULT %s FAIL %0d %0d expected %s seen %s", test_name, seed, cycle, expected,
                 seen_text);
      end
      test_failed = 1'b1;
    endfunction

    function automatic rec_t random_rec(bit valid);
      opk_ret_lane_t r;
      rec_t x;
      logic [31:0] word = '0;
      for (int i = 0; i < LaneW; i++) begin
        if (i % 32 == 0) word = $urandom();
        x[i] = word[i%32];
      end
      r = opk_ret_lane_t'(x);
      r.valid = valid;
      return rec_t'(r);
    endfunction

    function automatic int pick_lanes();
      return (Lanes > 1 && $urandom_range(0, 1)) ? 2 : 1;
    endfunction

    // Appends n groups to the program, delivered by the cores with the given
    // offsets after traffic_start plus the idle gaps of the leading timeline
    function automatic longint add_traffic(longint start, int groups, int offset[NumCores],
                                           bit [NumCores-1:0] cores, int gap_percent,
                                           bit all_lanes = 0);
      longint t = start;
      for (int k = 0; k < groups; k++) begin
        group_t g;
        int lanes = all_lanes ? Lanes : pick_lanes();
        int lead = 1000;
        for (int l = 0; l < Lanes; l++) g.rec[l] = random_rec(l < lanes);
        prog.push_back(g);
        for (int c = 0; c < NumCores; c++) begin
          deliver[c].push_back(cores[c] ? t + offset[c] : -1);
          if (cores[c] && offset[c] < lead) lead = offset[c];
        end
        lead_cycle.push_back(t + lead);
        t += 1 + ((int'($urandom_range(0, 99)) < gap_percent) ? int'($urandom_range(1, 4)) : 0);
      end
      return t;
    endfunction

    function automatic void flip(int c, int k, int lane, rec_t mask);
      int key = k * Lanes + lane;
      if (!flips[c].exists(key)) flips[c][key] = '0;
      flips[c][key] ^= mask;
    endfunction

    // Core c delivers group k and every later group d cycles late
    function automatic void stall(int c, int k, int d);
      for (int j = k; j < deliver[c].size(); j++) if (deliver[c][j] >= 0) deliver[c][j] += d;
    endfunction

    function automatic void stop(int c, int k);
      for (int j = k; j < deliver[c].size(); j++) deliver[c][j] = -1;
    endfunction

    function automatic void random_ranks(int stagger, bit [NumCores-1:0] cores,
                                         output int offset[NumCores]);
      int order[$];
      for (int c = 0; c < NumCores; c++) order.push_back(c);
      order.shuffle();
      begin
        int rank = 0;
        foreach (order[i]) begin
          offset[order[i]] = 0;
          if (cores[order[i]]) begin
            offset[order[i]] = rank * stagger;
            rank++;
          end
        end
      end
    endfunction

    function automatic bit charged(int c, opk_fault_e kind, int lane = 0);
      foreach (reports[i]) begin
        if (reports[i].lane == lane && !reports[i].rpt.self_test && reports[i].rpt.dis[c]) begin
          // kind names the reason of the lowest charged core
          int lowest = reports[i].rpt.dis[0] ? 0 : (reports[i].rpt.dis[1] ? 1 : 2);
          if (lowest != c || reports[i].rpt.kind == kind) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function automatic bit [NumCores-1:0] charged_cores();
      bit [NumCores-1:0] all = '0;
      foreach (reports[i]) if (!reports[i].rpt.self_test) all |= reports[i].rpt.dis;
      return all;
    endfunction

    task automatic tick();
      @(cycle_done);
    endtask

    task automatic run(int cycles);
      repeat (cycles) tick();
    endtask

    // Waits for the block to drain, a missing drain is a failure
    task automatic drain(int limit = 200);
      int n = 0;
      while ((dut_busy || model.exp_busy) && n < limit) begin
        tick();
        n++;
      end
      if (dut_busy) fail("busy low after drain", "busy high");
    endtask

    task automatic apply_reset(int cycles);
      reset_left = cycles;
      repeat (cycles) tick();
    endtask

    task automatic begin_test(string name);
      test_name   = $sformatf("align_voter_%s_%s", BuildName, name);
      test_failed = 1'b0;
      prog.delete();
      lead_cycle.delete();
      seen.delete();
      seen_cycle.delete();
      reports.delete();
      for (int c = 0; c < NumCores; c++) begin
        deliver[c].delete();
        flips[c].delete();
        drop_at[c] = -1;
      end
      self_tests = 0;
      self_tests_busy = 0;
      garbage_cores = '0;
      drop_on_charge = 1'b0;
      drop_delay = 2;
      st_rate = 0.0;
      st_bad_rate = 0;
      single_fault = 1'b0;
      vote_mask = '1;
      dual_mode = 1'b0;
      hang_time = HangTimeW'(256);
      cycle = 0;
      apply_reset(3);
      traffic_start = cycle + 2;
    endtask

    task automatic end_test();
      if (!test_failed) $display("RESULT %s PASS", test_name);
      else failures++;
    endtask

    // ==========================================================================
    // Scenario checks
    // ==========================================================================

    function automatic void expect_stream(int skip[$] = {});
      int n = 0;
      for (int j = 0; j < prog.size(); j++) begin
        bit skipped = 0;
        foreach (skip[i]) if (skip[i] == j) skipped = 1;
        if (skipped) continue;
        if (n >= seen.size()) begin
          fail($sformatf("group %0d forwarded", j), "missing");
          return;
        end
        for (int l = 0; l < Lanes; l++) begin
          opk_ret_lane_t want = opk_ret_lane_t'(prog[j].rec[l]);
          rec_t want_rec = want.valid ? prog[j].rec[l] : '0;
          if (seen[n].rec[l] != want_rec) begin
            fail($sformatf("group %0d lane %0d=%s", j, l, hex(want_rec)), hex(seen[n].rec[l]));
            return;
          end
        end
        n++;
      end
      if (n != seen.size())
        fail($sformatf("%0d groups forwarded", n), $sformatf("%0d", seen.size()));
    endfunction

    function automatic void expect_prefix(int groups);
      if (seen.size() != groups) begin
        fail($sformatf("%0d groups forwarded", groups), $sformatf("%0d", seen.size()));
        return;
      end
      for (int j = 0; j < groups; j++) begin
        for (int l = 0; l < Lanes; l++) begin
          opk_ret_lane_t want = opk_ret_lane_t'(prog[j].rec[l]);
          rec_t want_rec = want.valid ? prog[j].rec[l] : '0;
          if (seen[j].rec[l] != want_rec) begin
            fail($sformatf("group %0d lane %0d=%s", j, l, hex(want_rec)), hex(seen[j].rec[l]));
            return;
          end
        end
      end
    endfunction

    // Added latency on the leading timeline is at most the stagger plus two
    function automatic void expect_latency(int stagger);
      for (int j = 0; j < seen_cycle.size() && j < lead_cycle.size(); j++) begin
        if (seen_cycle[j] - lead_cycle[j] > longint'(stagger + 2)) begin
          fail($sformatf("group %0d within %0d cycles", j, stagger + 2), $sformatf(
               "%0d", seen_cycle[j] - lead_cycle[j]));
          return;
        end
      end
    endfunction

    function automatic void expect_charged(int c, opk_fault_e kind, int lane = 0);
      if (!charged(c, kind, lane))
        fail($sformatf("core %0d charged %s on lane %0d", c, kind.name(), lane), "none");
    endfunction

    function automatic void expect_only(bit [NumCores-1:0] allowed);
      bit [NumCores-1:0] all = charged_cores();
      if ((all & ~allowed) != '0)
        fail($sformatf("charges within %03b", allowed), $sformatf("%03b", all));
    endfunction

    function automatic int report_index(int c, int lane);
      foreach (reports[i]) begin
        if (reports[i].lane == lane && !reports[i].rpt.self_test && reports[i].rpt.dis[c]) return i;
      end
      return -1;
    endfunction

    // ==========================================================================
    // Tests
    // ==========================================================================

    task automatic test_fault_free(int stagger);
      int offset[NumCores];
      longint t;
      begin_test($sformatf("fault_free_s%0d", stagger));
      single_fault = 1'b1;
      random_ranks(stagger, '1, offset);
      t = add_traffic(traffic_start, 200, offset, '1, 0);
      t = add_traffic(t, 200, offset, '1, 25);
      run(int'(t - cycle) + 20);
      drain();
      expect_stream();
      expect_latency(stagger);
      expect_only('0);
      end_test();
    endtask

    task automatic test_dual_fault_free();
      int offset[NumCores];
      int stagger = $urandom_range(0, MaxStagger);
      bit [NumCores-1:0] pair;
      longint t;
      int out = $urandom_range(0, NumCores - 1);
      begin_test("dual_fault_free");
      single_fault = 1'b1;
      pair = '1;
      pair[out] = 1'b0;
      vote_mask = pair;
      dual_mode = 1'b1;
      garbage_cores[out] = 1'b1;
      random_ranks(stagger, pair, offset);
      t = add_traffic(traffic_start, 300, offset, pair, 10);
      run(int'(t - cycle) + 20);
      drain();
      expect_stream();
      expect_latency(stagger);
      expect_only('0);
      end_test();
    endtask

    task automatic test_flips(bit multi);
      int offset[NumCores];
      int stagger = $urandom_range(0, MaxStagger);
      longint t;
      int k = 10;
      int fault_core[$];
      int fault_lane[$];
      int fault_low[$];
      begin_test(multi ? "flip_multi_bit" : "flip_single_bit");
      single_fault = 1'b1;
      random_ranks(stagger, '1, offset);
      t = add_traffic(traffic_start, 40 + 12 * NumCores * Lanes, offset, '1, 10, 1);
      for (int c = 0; c < NumCores; c++) begin
        for (int l = 0; l < Lanes; l++) begin
          rec_t m = '0;
          int   low = LaneW;
          int   bits = multi ? $urandom_range(2, 5) : 1;
          while (bit_total(
              m
          ) < bits) begin
            int b = $urandom_range(0, LaneW - 2);
            m[b] = 1'b1;
          end
          for (int b = 0; b < LaneW; b++) if (m[b] && b < low) low = b;
          flip(c, k, l, m);
          fault_core.push_back(c);
          fault_lane.push_back(l);
          fault_low.push_back(low);
          k += 12;
        end
      end
      run(int'(t - cycle) + 20);
      drain();
      expect_stream();
      foreach (fault_core[i]) begin
        int r;
        expect_charged(fault_core[i], OPK_FAULT_VALUE, fault_lane[i]);
        r = report_index(fault_core[i], fault_lane[i]);
        if (r >= 0) begin
          if (int'(reports[r].rpt.first_bit) != fault_low[i] || reports[r].rpt.multi_bit != multi ||
            reports[r].rpt.dis != (NumCores'(1) << fault_core[i]) || !reports[r].rpt.forward) begin
            fail($sformatf(
                 "core %0d lane %0d first_bit %0d multi %0b",
                 fault_core[i],
                 fault_lane[i],
                 fault_low[i],
                 multi
                 ), $sformatf("%0h", reports[r].rpt));
          end
        end
      end
      expect_only('1);
      end_test();
    endtask

    function automatic int bit_total(rec_t x);
      int n = 0;
      for (int i = 0; i < LaneW; i++) n += x[i];
      return n;
    endfunction

    task automatic test_two_wrong();
      int offset[NumCores];
      int stagger = $urandom_range(0, MaxStagger);
      longint t;
      int a = $urandom_range(0, NumCores - 1);
      int b = (a + 1 + $urandom_range(0, 1)) % NumCores;
      int lane = $urandom_range(0, Lanes - 1);
      int bit_a = $urandom_range(0, LaneW - 2);
      int bit_b = (bit_a + 1 + $urandom_range(0, LaneW - 3)) % (LaneW - 1);
      int r;
      rec_t ma = '0;
      rec_t mb = '0;
      begin_test("two_wrong_bits");
      random_ranks(stagger, '1, offset);
      t = add_traffic(traffic_start, 60, offset, '1, 0, 1);
      ma[bit_a] = 1'b1;
      mb[bit_b] = 1'b1;
      flip(a, 20, lane, ma);
      flip(b, 20, lane, mb);
      run(int'(t - cycle) + 20);
      drain();
      expect_stream();
      r = report_index(a, lane);
      if (r < 0 || reports[r].rpt.dis != ((NumCores'(1) << a) | (NumCores'(1) << b)) ||
        !reports[r].rpt.multi_bit || int'(reports[r].rpt.first_bit) != ((bit_a < bit_b) ? bit_a : bit_b)) begin
        fail($sformatf("cores %0d and %0d charged in one report", a, b),
             (r < 0) ? "none" : $sformatf("%0h", reports[r].rpt));
      end
      expect_only((NumCores'(1) << a) | (NumCores'(1) << b));
      end_test();
    endtask

    // The last core stalls to the edge of the window, or one cycle past it
    task automatic test_window_edge(bit past);
      int offset[NumCores];
      int stagger = $urandom_range(0, MaxStagger);
      longint t;
      int last = 0;
      begin_test(past ? "late_past_window" : "late_within_window");
      single_fault   = 1'b1;
      drop_on_charge = 1'b1;
      random_ranks(stagger, '1, offset);
      for (int c = 0; c < NumCores; c++) if (offset[c] > offset[last]) last = c;
      if (stagger == 0) last = $urandom_range(0, NumCores - 1);
      t = add_traffic(traffic_start, 80, offset, '1, 0);
      stall(last, 30, Window - stagger + (past ? 1 : 0));
      run(int'(t - cycle) + 30);
      drain();
      expect_stream();
      if (past) begin
        expect_charged(last, OPK_FAULT_LATE);
        expect_only(NumCores'(1) << last);
      end else begin
        expect_only('0);
      end
      end_test();
    endtask

    task automatic test_missing();
      int offset[NumCores];
      int stagger = $urandom_range(0, MaxStagger);
      longint t;
      int lost = $urandom_range(0, NumCores - 1);
      begin_test("missing_copy");
      single_fault   = 1'b1;
      drop_on_charge = 1'b1;
      random_ranks(stagger, '1, offset);
      t = add_traffic(traffic_start, 100, offset, '1, 20);
      stop(lost, 40);
      run(int'(t - cycle) + 30);
      drain();
      expect_stream();
      expect_charged(lost, OPK_FAULT_LATE);
      expect_only(NumCores'(1) << lost);
      end_test();
    endtask

    // Two cores stall while the faulty one keeps retiring
    task automatic test_ahead();
      int offset[NumCores];
      int stagger = $urandom_range(0, MaxStagger);
      longint t;
      int runner = $urandom_range(0, NumCores - 1);
      begin_test("ahead_by_depth");
      single_fault   = 1'b1;
      drop_on_charge = 1'b1;
      random_ranks(stagger, '1, offset);
      t = add_traffic(traffic_start, 120, offset, '1, 0);
      for (int c = 0; c < NumCores; c++) if (c != runner) stall(c, 30, 3 * Depth);
      run(int'(t - cycle) + 3 * Depth + 30);
      drain();
      expect_stream();
      expect_charged(runner, OPK_FAULT_AHEAD);
      expect_only(NumCores'(1) << runner);
      end_test();
    endtask

    // One pair core stalls while its partner keeps retiring. Both pair cores
    // are charged and leave the vote, as for a rollback.
    task automatic test_ahead_dual();
      int offset[NumCores];
      int stagger = $urandom_range(0, MaxStagger);
      longint t;
      bit [NumCores-1:0] pair = '1;
      int out = $urandom_range(0, NumCores - 1);
      int runner;
      int found = -1;
      int k = 30;
      begin_test("ahead_dual");
      single_fault   = 1'b1;
      drop_on_charge = 1'b1;
      pair[out]      = 1'b0;
      vote_mask      = pair;
      dual_mode      = 1'b1;
      garbage_cores[out] = 1'b1;
      do runner = $urandom_range(0, NumCores - 1); while (!pair[runner]);
      random_ranks(stagger, pair, offset);
      t = add_traffic(traffic_start, 80, offset, pair, 0);
      for (int c = 0; c < NumCores; c++) if (pair[c] && c != runner) stall(c, k, 3 * Depth);
      run(int'(t - cycle) + 3 * Depth + 30);
      drain();
      expect_prefix(k);
      foreach (reports[i]) begin
        if (found < 0 && reports[i].lane == 0 && !reports[i].rpt.self_test && reports[i].rpt.dis != '0)
          found = i;
      end
      if (found < 0) fail("ahead report of the pair", "none");
      else if (reports[found].rpt.kind != OPK_FAULT_AHEAD || reports[found].rpt.dis != pair)
        fail($sformatf("first charge AHEAD dis=%03b", pair), $sformatf(
             "%s dis=%03b", reports[found].rpt.kind.name(), reports[found].rpt.dis));
      expect_only(pair);
      end_test();
    endtask

    task automatic test_lone(bit dual);
      int offset[NumCores];
      int stagger = $urandom_range(0, MaxStagger);
      longint t;
      bit [NumCores-1:0] cores = '1;
      int survivor;
      int k = 30;
      begin_test(dual ? "lone_dual" : "lone_tmr");
      hang_time = HangTimeW'(10);
      if (dual) begin
        int out = $urandom_range(0, NumCores - 1);
        cores[out] = 1'b0;
        vote_mask  = cores;
        dual_mode  = 1'b1;
      end
      random_ranks(stagger, cores, offset);
      do survivor = $urandom_range(0, NumCores - 1); while (!cores[survivor]);
      t = add_traffic(traffic_start, 60, offset, cores, 0);
      for (int c = 0; c < NumCores; c++) if (c != survivor) stop(c, k);
      run(int'(t - cycle) + 40);
      expect_prefix(k);
      if (dual) begin
        int r = -1;
        foreach (reports[i]) begin
          if (reports[i].lane == 0 && reports[i].rpt.kind == OPK_FAULT_LONE && reports[i].rpt.dis == cores &&
            !reports[i].rpt.forward)
            r = i;
        end
        if (r < 0) fail("dual lone report with both cores charged", "none");
      end else begin
        expect_charged(survivor, OPK_FAULT_LONE);
        expect_only(NumCores'(1) << survivor);
      end
      // The exclusion that follows lets the block go idle
      vote_mask = cores & ~(NumCores'(1) << survivor);
      run(4);
      drain();
      end_test();
    endtask

    task automatic test_no_majority();
      int offset[NumCores];
      int stagger = $urandom_range(0, MaxStagger);
      longint t;
      int out = $urandom_range(0, NumCores - 1);
      int wrong;
      int lane = $urandom_range(0, Lanes - 1);
      int k = 25;
      rec_t m = '0;
      bit found = 0;
      int skip[$];
      begin_test("no_majority_excluded");
      // TMR offsets stay in place while one core is out of the vote
      random_ranks(stagger, '1, offset);
      vote_mask = '1;
      vote_mask[out] = 1'b0;
      garbage_cores[out] = 1'b1;
      do wrong = $urandom_range(0, NumCores - 1); while (wrong == out);
      t = add_traffic(traffic_start, 60, offset, vote_mask, 0, 1);
      m[$urandom_range(0, LaneW-2)] = 1'b1;
      flip(wrong, k, lane, m);
      run(int'(t - cycle) + 30);
      drain();
      skip.push_back(k);
      expect_stream(skip);
      foreach (reports[i]) begin
        if (reports[i].lane == lane && reports[i].rpt.kind == OPK_FAULT_NO_MAJORITY &&
          reports[i].rpt.dis == vote_mask && !reports[i].rpt.forward)
          found = 1;
      end
      if (!found) fail("no-majority report charging both voting cores", "none");
      expect_only(vote_mask);
      end_test();
    endtask

    // A core leaves the vote in mid-traffic and rejoins at a quiet boundary
    task automatic test_mask_change();
      int offset[NumCores];
      int stagger = $urandom_range(0, MaxStagger);
      longint t;
      int out = $urandom_range(0, NumCores - 1);
      begin_test("vote_mask_change");
      single_fault = 1'b1;
      random_ranks(stagger, '1, offset);
      t = add_traffic(traffic_start, 80, offset, '1, 10);
      drop_at[out] = traffic_start + 30;
      run(int'(t - cycle) + 20);
      drain();
      vote_mask = '1;
      drop_at[out] = -1;
      run(2);
      stagger = $urandom_range(0, MaxStagger);
      random_ranks(stagger, '1, offset);
      t = add_traffic(cycle + 1, 60, offset, '1, 10);
      run(int'(t - cycle) + 20);
      drain();
      expect_stream();
      expect_only('0);
      end_test();
    endtask

    // An excluded core sends garbage, then rejoins at a quiet boundary as the
    // leading core and votes from the oldest open slot. A flip on it and a
    // flip on another core afterwards need its copies compared and counted.
    task automatic test_rejoin();
      int offset[NumCores];
      int stagger = $urandom_range(0, MaxStagger);
      longint t;
      int out = $urandom_range(0, NumCores - 1);
      int other = (out + 1 + $urandom_range(0, 1)) % NumCores;
      int first;
      int k_out;
      int k_other;
      int lane_out = $urandom_range(0, Lanes - 1);
      int lane_other = $urandom_range(0, Lanes - 1);
      rec_t m_out = '0;
      rec_t m_other = '0;
      begin_test("rejoin_oldest_slot");
      random_ranks(stagger, '1, offset);
      t = add_traffic(traffic_start, 90, offset, '1, 10);
      drop_at[out] = deliver[out][30];
      stop(out, 30);
      garbage_cores[out] = 1'b1;
      run(int'(t - cycle) + 20);
      drain();
      if (vote_mask[out]) fail($sformatf("core %0d out of the vote", out), "in the vote");

      // Rejoin with nothing open, the returning core leading
      drop_at[out] = -1;
      garbage_cores[out] = 1'b0;
      vote_mask = '1;
      run(2);
      stagger = $urandom_range(1, MaxStagger);
      random_ranks(stagger, '1, offset);
      for (int c = 0; c < NumCores; c++) begin
        if (offset[c] == 0) offset[c] = offset[out];
      end
      offset[out] = 0;
      first = prog.size();
      t = add_traffic(cycle + 1, 80, offset, '1, 10, 1);
      k_out = first + $urandom_range(0, 3);
      k_other = first + $urandom_range(10, 70);
      m_out[$urandom_range(0, LaneW-2)] = 1'b1;
      m_other[$urandom_range(0, LaneW-2)] = 1'b1;
      flip(out, k_out, lane_out, m_out);
      flip(other, k_other, lane_other, m_other);
      run(int'(t - cycle) + 20);
      drain();
      expect_stream();
      expect_charged(out, OPK_FAULT_VALUE, lane_out);
      expect_charged(other, OPK_FAULT_VALUE, lane_other);
      expect_only((NumCores'(1) << out) | (NumCores'(1) << other));
      end_test();
    endtask

    task automatic test_self_test();
      int offset[NumCores];
      // A stagger of two or more leaves open slots waiting, so lanes go idle
      // while the block is busy
      int stagger = $urandom_range(2, MaxStagger);
      longint t;
      begin_test("self_test_idle");
      single_fault = 1'b1;
      st_rate = 0.4;
      st_bad_rate = 5;
      random_ranks(stagger, '1, offset);
      t = add_traffic(traffic_start + 20, 200, offset, '1, 40);
      run(int'(t - cycle) + 40);
      drain();
      expect_stream();
      expect_only('0);
      if (self_tests == 0 || self_tests_busy == 0)
        fail("self tests in idle lanes of busy cycles", $sformatf(
             "%0d/%0d", self_tests_busy, self_tests));
      end_test();
    endtask

    task automatic test_reset_mid();
      int offset[NumCores];
      int stagger = $urandom_range(0, MaxStagger);
      longint t;
      int earlier;
      begin_test("reset_mid_traffic");
      random_ranks(stagger, '1, offset);
      t = add_traffic(traffic_start, 200, offset, '1, 10);
      run(60 + $urandom_range(0, 20));
      earlier = seen.size();
      for (int j = 0; j < earlier; j++) begin
        for (int l = 0; l < Lanes; l++) begin
          opk_ret_lane_t want = opk_ret_lane_t'(prog[j].rec[l]);
          if (seen[j].rec[l] != (want.valid ? prog[j].rec[l] : '0))
            fail($sformatf("group %0d earlier reset", j), "mismatch");
        end
      end
      apply_reset(2);
      // New program from the first cycle after reset
      prog.delete();
      lead_cycle.delete();
      seen.delete();
      seen_cycle.delete();
      for (int c = 0; c < NumCores; c++) deliver[c].delete();
      stagger = $urandom_range(0, MaxStagger);
      random_ranks(stagger, '1, offset);
      t = add_traffic(cycle, 100, offset, '1, 10);
      single_fault = 1'b1;
      run(int'(t - cycle) + 20);
      drain();
      expect_stream();
      expect_latency(stagger);
      end_test();
    endtask

    // Random single faults on one core in TMR
    task automatic test_random(int round);
      int offset[NumCores];
      int stagger = $urandom_range(0, MaxStagger);
      longint t;
      int bad = $urandom_range(0, NumCores - 1);
      begin_test($sformatf("random_%0d", round));
      single_fault = 1'b1;
      drop_on_charge = $urandom_range(0, 1);
      st_rate = $urandom_range(0, 1) ? 0.2 : 0.0;
      hang_time = HangTimeW'($urandom_range(2 * MaxStagger + 2, 300));
      random_ranks(stagger, '1, offset);
      t = add_traffic(traffic_start, 300, offset, '1, $urandom_range(0, 50));
      repeat ($urandom_range(
          1, 6
      )) begin
        int k = $urandom_range(5, 290);
        case ($urandom_range(
            0, 3
        ))
          0: flip(bad, k, $urandom_range(0, Lanes - 1), random_rec(1'($urandom_range(0, 1))));
          1: stall(bad, k, $urandom_range(1, 20));
          2: stall(bad, k, -$urandom_range(1, 3));
          default: stop(bad, k);
        endcase
      end
      // An early delivery may collide with the previous one; keep them ordered
      for (int j = 1; j < deliver[bad].size(); j++) begin
        if (deliver[bad][j] >= 0 && deliver[bad][j-1] >= deliver[bad][j])
          deliver[bad][j] = deliver[bad][j-1] + 1;
      end
      for (int j = 0; j < deliver[bad].size(); j++) begin
        if (deliver[bad][j] >= 0 && deliver[bad][j] < traffic_start)
          deliver[bad][j] = traffic_start;
      end
      for (int j = 1; j < deliver[bad].size(); j++) begin
        if (deliver[bad][j] >= 0 && deliver[bad][j-1] >= deliver[bad][j])
          deliver[bad][j] = deliver[bad][j-1] + 1;
      end
      run(int'(t - cycle) + 60);
      if (drop_on_charge) begin
        drain();
      end else begin
        vote_mask[bad] = 1'b0;
        run(2);
        drain();
      end
      expect_stream();
      expect_only(NumCores'(1) << bad);
      end_test();
    endtask


    task automatic run_all();
      for (int s = 0; s <= MaxStagger; s++) test_fault_free(s);
      test_dual_fault_free();
      test_flips(1'b0);
      test_flips(1'b1);
      test_two_wrong();
      test_window_edge(1'b0);
      test_window_edge(1'b1);
      test_missing();
      test_ahead();
      test_ahead_dual();
      test_lone(1'b0);
      test_lone(1'b1);
      test_no_majority();
      test_mask_change();
      test_rejoin();
      test_self_test();
      test_reset_mid();
      for (int r = 0; r < 6; r++) test_random(r);
    endtask

  endclass

  av_env env;

  // Single-fault order check shared with the proof
  int    forward_index;
  logic  head_match;

  function automatic bit voted_matches_head();
    if (forward_index >= env.prog.size()) return 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      opk_ret_lane_t want = opk_ret_lane_t'(env.prog[forward_index].rec[l]);
      if (voted[l].valid != want.valid) return 1'b0;
      if (want.valid && rec_t'(voted[l]) != env.prog[forward_index].rec[l]) return 1'b0;
    end
    return 1'b1;
  endfunction

  always_comb head_match = voted_matches_head();

  always @(posedge clk) begin
    if (!rst_ni) begin
      forward_index <= 0;
    end else if (voted[0].valid) begin
      forward_index <= forward_index + 1;
    end
  end

  // With at most one faulty core the n-th forwarded group is the n-th group
  // of the fault-free program
  assert property (@(posedge clk) disable iff (!rst_ni || !env.single_fault)
      voted[0].valid |-> head_match)
  else $error("single-fault stream mismatch at group %0d", forward_index);

  // Every forwarded lane 1 comes with lane 0
  if (Lanes > 1) begin : g_lane_order
    assert property (@(posedge clk) disable iff (!rst_ni) voted[1].valid |-> voted[0].valid)
    else $error("lane 1 forwarded alone");
  end

  // ==========================================================================
  // Cycle loop
  // ==========================================================================

  function automatic void check_outputs();
    for (int l = 0; l < Lanes; l++) begin
      if (voted[l].valid !== env.model.exp_voted_valid[l]) begin
        env.fail($sformatf("voted[%0d].valid=%0b", l, env.model.exp_voted_valid[l]), $sformatf(
                 "%0b", voted[l].valid));
      end else if (env.model.exp_voted_valid[l] && rec_t'(voted[l]) !== env.model.exp_voted[l]) begin
        env.fail($sformatf("voted[%0d]=%s", l, env.hex(env.model.exp_voted[l])), env.hex(
                 rec_t'(voted[l])));
      end
      if (rpt[l].valid !== env.model.exp_rpt[l].valid ||
          (env.model.exp_rpt[l].valid && rpt[l] !== env.model.exp_rpt[l])) begin
        env.fail($sformatf("rpt[%0d]=%0h", l, env.model.exp_rpt[l]), $sformatf("%0h", rpt[l]));
      end
    end
    if (busy !== env.model.exp_busy)
      env.fail($sformatf("busy=%0b", env.model.exp_busy), $sformatf("%0b", busy));
  endfunction

  function automatic void observe();
    group_t g;
    if (voted[0].valid) begin
      for (int l = 0; l < Lanes; l++) begin
        g.rec[l] = voted[l].valid ? rec_t'(voted[l]) : '0;
      end
      env.seen.push_back(g);
      env.seen_cycle.push_back(env.cycle);
    end
    for (int l = 0; l < Lanes; l++) begin
      if (rpt[l].valid) begin
        env.reports.push_back('{cycle: env.cycle, lane: l, rpt: rpt[l]});
        if (rpt[l].self_test) begin
          env.self_tests++;
          if (busy) env.self_tests_busy++;
        end
        if (env.drop_on_charge && !rpt[l].self_test) begin
          for (int c = 0; c < NumCores; c++) begin
            if (rpt[l].dis[c] && env.vote_mask[c] && env.drop_at[c] < 0)
              env.drop_at[c] = env.cycle + env.drop_delay;
          end
        end
      end
    end
  endfunction

  function automatic void drive(bit step);
    rec_t in[NumCores][Lanes];
    opk_st_req_t st[Lanes];
    for (int c = 0; c < NumCores; c++) begin
      int k = -1;
      if (env.drop_at[c] >= 0 && env.cycle >= env.drop_at[c]) env.vote_mask[c] = 1'b0;
      dut_vote_mask[c] = env.vote_mask[c];
      foreach (env.deliver[c][j]) if (env.deliver[c][j] == env.cycle) k = j;
      for (int l = 0; l < Lanes; l++) begin
        rec_t x;
        if (k >= 0) begin
          int key = k * Lanes + l;
          x = env.prog[k].rec[l];
          if (env.flips[c].exists(key)) x ^= env.flips[c][key];
          if (l == 0) begin
            opk_ret_lane_t r = opk_ret_lane_t'(x);
            r.valid = 1'b1;
            x = rec_t'(r);
          end
        end else if (env.garbage_cores[c]) begin
          x = env.random_rec(1'($urandom_range(0, 1)));
        end else begin
          x = env.random_rec(1'b0);
        end
        core_ret[c][l] = opk_ret_lane_t'(x);
        in[c][l] = x;
      end
    end
    for (int l = 0; l < Lanes; l++) begin
      st[l] = '0;
      if ($urandom_range(0, 999) < int'(env.st_rate * 1000.0)) begin
        st[l].valid = 1'b1;
        st[l].core = CoreIdxW'($urandom_range(0, NumCores - 1));
        st[l].bit_index = FirstBitW'($urandom_range(0, LaneW - 1));
        if (int'($urandom_range(0, 99)) < env.st_bad_rate) begin
          st[l].core = CoreIdxW'($urandom_range(0, 3));
          st[l].bit_index = FirstBitW'($urandom_range(0, (1 << FirstBitW) - 1));
        end
      end
      st_req[l] = st[l];
    end
    dut_hang_time = env.hang_time;
    dut_dual_mode = env.dual_mode;
    if (step) env.model.step(in, env.vote_mask, int'(env.hang_time), env.dual_mode, st);
  endfunction

  // One process checks what the last rising edge produced and drives the
  // inputs of the next one, so the tests only wait on env.cycle_done
  always @(negedge clk) begin
    if (rst_ni) begin
      check_outputs();
      observe();
    end
    if (env.reset_left > 0) begin
      rst_ni = 1'b0;
      env.model.reset();
      env.reset_left--;
      drive(1'b0);
    end else begin
      rst_ni = 1'b1;
      drive(1'b1);
    end
    if (env.trace) begin
      $display(
          "%s c=%0d rst=%0b mask=%03b in=%0b%0b%0b cls=%0b/%03b/%03b fwd=%0b dec=%0b take=%0b nc=%0d nd=%0d cnt=%0d,%0d,%0d busy=%0b rpt0=%0h",
          env.test_name, env.cycle, rst_ni, dut_vote_mask, core_ret[2][0].valid,
          core_ret[1][0].valid, core_ret[0][0].valid, cls_valid, cls_present, cls_vote,
          cls_forward, dec_valid, dec_take, env.model.next_close, env.model.next_decide,
          env.model.count[0], env.model.count[1], env.model.count[2], busy, rpt[0]);
    end
    env.cycle++;
    if (env.cycle > Watchdog) env.fail("progress within the watchdog", "time-out");
    ->env.cycle_done;
    env.dut_busy = busy;
  end


  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    env = new();
    if (!$value$plusargs("seed=%d", env.seed)) env.seed = 1;
    void'($urandom(env.seed));
    env.trace = $test$plusargs("trace");
    env.failures = 0;
    env.model = new();
    env.vote_mask = '1;
    env.hang_time = '0;
    env.dual_mode = 1'b0;
    env.reset_left = 2;
    env.cycle = 0;
    rst_ni = 1'b0;
    core_ret = '0;
    st_req = '0;
    dut_vote_mask = '1;
    dut_hang_time = '0;
    dut_dual_mode = 1'b0;
    env.tick();
    env.run_all();
    if (env.failures != 0) $fatal(1, "%0d test(s) failed", env.failures);
    $finish;
  end

endmodule
