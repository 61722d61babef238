// ============================================================================
// tb_fault_class.sv  Unit testbench of the fault classifier
// ============================================================================

module tb_fault_class
  import opk_pkg::*;
#(
    parameter bit Small = 1'b0
);

  // ==========================================================================
  // Build, latencies and limits
  // ==========================================================================

  localparam opk_cfg_t Cfg = Small ? OpkCfgSmall : OpkCfgLarge;
  localparam string BuildName = Small ? "small" : "large";

  // Output latencies in cycles from the cycle in which a report is taken.
  // A bus-lane report is taken in the cycle it is driven and a retire report
  // one cycle later, from the classifier's own register. Only the decision
  // latency is specified. The bucket and flag latencies are the unit's own
  // timing, which the checks hold constant. A charge reaches its counter two
  // cycles after it is taken and a clear one cycle after its pulse, so a clear
  // pulsed one cycle after a bus report meets that report's increment in the
  // counter and wins. The code latency is the unit's own as well, from the
  // cycle in which a code is raised to the cycle in which it leaves, with its
  // lost codes, when nothing waits ahead of it.
  localparam int LatDecision = 2;
  localparam int LatBucket = 2;
  localparam int LatFlags = 2;
  localparam int LatCode = 2;
  localparam int QueueDepth = 8;
  localparam int RingDepth = 8;
  localparam int DrainCycles = 40;
  localparam int EventGap = 20;
  localparam int NoLeak = 16'hFFFF;
  localparam int CycleLimit = 6000000;
  localparam int Never = 1 << 30;

  localparam int SrcCommon = 0;
  localparam int SrcDecision = 1;
  localparam int SrcSeq = 2;
  localparam int SrcEcc = 3;
  localparam int SrcBus = 4;
  localparam int SrcLane = 5;

  typedef logic [NumCores-1:0] cores_t;
  typedef logic [NumCores-1:0][NumLanes-1:0][CounterW-1:0] counters_t;
  typedef logic [NumCores-1:0][BucketW-1:0] buckets_t;
  typedef opk_vote_rpt_t [NumLanes-1:0] reports_t;

  // Inputs of one cycle
  typedef struct {
    opk_mode_e       mode;
    cores_t          mask;
    reports_t        rpt;
    cores_t          late_r;
    cores_t          late_b;
    bit              ecc_corr;
    bit              ecc_uncorr;
    bit              seq_valid;
    opk_fault_code_t seq_code;
    bit              bus_valid;
    opk_fault_code_t bus_code;
    bit              pc_mismatch;
    logic [15:0]     inc;
    logic [15:0]     leak;
    logic [15:0]     threshold;
    logic [15:0]     pair_threshold;
    bit              clear;
    cores_t          readmit;
  } stim_t;

  // Reference state after one cycle, with the requests that cycle raised
  typedef struct {
    counters_t          counter;
    buckets_t           bucket;
    logic [BucketW-1:0] pair;
    cores_t             excluded;
    cores_t             permanent;
    bit                 resync;
    int                 resync_core;
    bit                 perm;
    int                 perm_core;
    bit                 rollback;
    bit                 rollback_free;
    bit                 decision_free;
    bit                 busy;
    bit                 readmit;
  } snap_t;

  typedef struct {
    opk_fault_code_t code;
    int              cycle;
    int              source;
  } exp_code_t;

  // Output of the code queue in one cycle
  typedef struct {
    bit              valid;
    opk_fault_code_t code;
    int              lost;
  } exp_out_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  opk_mode_e                                 mode;
  cores_t                                    vote_mask;
  reports_t                                  rpt;
  cores_t                                    late_r;
  cores_t                                    late_b;
  logic                                      ecc_corr;
  logic                                      ecc_uncorr;
  logic                                      seq_fault_valid;
  opk_fault_code_t                           seq_fault_code;
  logic                                      bus_fault_valid;
  opk_fault_code_t                           bus_fault_code;
  logic                                      pc_mismatch;
  logic            [BucketW-1:0]             bucket_inc;
  logic            [LeakPeriodW-1:0]         leak_period;
  logic            [BucketW-1:0]             bucket_threshold;
  logic            [BucketW-1:0]             pair_threshold;
  logic                                      cnt_clear;
  cores_t                                    readmit;
  cores_t                                    excluded;
  cores_t                                    permanent;
  logic                                      resync_req;
  logic            [CoreIdxW-1:0]            resync_core;
  logic                                      perm_req;
  logic            [CoreIdxW-1:0]            perm_core;
  logic                                      rollback_req;
  logic                                      safe_req;
  logic                                      idle;
  logic                                      fault_valid;
  opk_fault_code_t                           fault_code;
  logic            [CounterW-1:0]            drop_count;
  counters_t                                 counter;
  buckets_t                                  bucket;
  logic            [BucketW-1:0]             pair_bucket;

  opk_fault_class #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .mode_i            (mode),
      .vote_mask_i       (vote_mask),
      .rpt_i             (rpt),
      .late_r_i          (late_r),
      .late_b_i          (late_b),
      .ecc_corr_i        (ecc_corr),
      .ecc_uncorr_i      (ecc_uncorr),
      .seq_fault_valid_i (seq_fault_valid),
      .seq_fault_code_i  (seq_fault_code),
      .bus_fault_valid_i (bus_fault_valid),
      .bus_fault_code_i  (bus_fault_code),
      .pc_mismatch_i     (pc_mismatch),
      .bucket_inc_i      (bucket_inc),
      .leak_period_i     (leak_period),
      .bucket_threshold_i(bucket_threshold),
      .pair_threshold_i  (pair_threshold),
      .cnt_clear_i       (cnt_clear),
      .readmit_i         (readmit),
      .excluded_o        (excluded),
      .permanent_o       (permanent),
      .resync_req_o      (resync_req),
      .resync_core_o     (resync_core),
      .perm_req_o        (perm_req),
      .perm_core_o       (perm_core),
      .rollback_req_o    (rollback_req),
      .safe_req_o        (safe_req),
      .idle_o            (idle),
      .fault_valid_o     (fault_valid),
      .fault_code_o      (fault_code),
      .drop_count_o      (drop_count),
      .counter_o         (counter),
      .bucket_o          (bucket),
      .pair_bucket_o     (pair_bucket)
  );

  always #1 clk = ~clk;

  // ==========================================================================
  // Run bookkeeping
  // ==========================================================================

  int          step_no;
  int          failures;
  int          case_errors;
  int          case_count;
  string       case_name;
  int unsigned seed;
  int unsigned run_seed;

  stim_t       st;
  reports_t    next_rpt;
  cores_t      next_late_r;
  cores_t      next_late_b;
  bit          auto_mask;
  bit          bucket_exact;
  bit          pair_exact;
  string       trace_case;

  function automatic void fail(string what, string expected, string seen);
    case_errors++;
    if (case_errors <= 5)
      $display("RESULT %s_%s_s%0d FAIL %0d %0d %s expected %s seen %s", case_name, BuildName, run_seed, seed,
               step_no, what, expected, seen);
  endfunction

  function automatic string code_text(opk_fault_code_t code);
    string kind;
    kind = (code.kind < NumFaultKinds) ? code.kind.name() : $sformatf("kind %0d", code.kind);
    return $sformatf("{%s core %0d lane %0d bit %0d}", kind, code.core, code.lane, code.first_bit);
  endfunction

  function automatic opk_fault_code_t make_code(opk_fault_e kind, int core, int lane, int first_bit);
    opk_fault_code_t code;
    code.kind = kind;
    code.core = CoreIdxW'(core);
    code.lane = LaneIdxW'(lane);
    code.first_bit = FirstBitW'(first_bit);
    return code;
  endfunction

  function automatic bit lane_ok(int lane);
    return opk_lane_present(Cfg, lane);
  endfunction

  function automatic bit is_retire(int lane);
    return lane == int'(OPK_LANE_RET0) || lane == int'(OPK_LANE_RET1);
  endfunction

  function automatic bit retire_waiting();
    foreach (retire_held[l]) if (lane_ok(l) && retire_held[l].valid) return 1;
    return 0;
  endfunction

  function automatic int lowest(cores_t set);
    for (int c = 0; c < NumCores; c++) if (set[c]) return c;
    return -1;
  endfunction

  function automatic int count(cores_t set);
    return int'(set[0]) + int'(set[1]) + int'(set[2]);
  endfunction

  function automatic logic [15:0] sat_add(logic [15:0] value, int amount);
    int sum;
    sum = int'(value) + amount;
    return (sum > 16'hFFFF) ? 16'hFFFF : 16'(sum);
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  snap_t           model;
  reports_t        retire_held;
  bit              idle_at_check;
  int              charges_prev  [NumCores][NumLanes];
  snap_t           ring          [RingDepth];
  bit              rollback_open;
  cores_t          flags_free;
  exp_code_t       raised        [$];
  opk_fault_code_t waiting       [$];
  exp_out_t        code_out      [4];
  int              lost_expected;
  int              lost_seen;
  int              safe_from;
  int              safe_by;
  bit              safe_seen;
  bit              safe_done;
  int              quiet_since;

  // Next drain step of each core bucket and of the pair bucket
  int          leak_due     [NumCores];
  int          pair_due;

  // Model outcomes over the whole run
  int          seen_transient;
  int          seen_permanent;
  int          seen_common;
  int          seen_rollback;
  int          seen_pair_safe;
  int          seen_blocked;

  // Codes of other units are raised in the cycle they are presented, the
  // classifier's own in the cycle after it takes their cause
  function automatic void push_code(opk_fault_code_t code, int source);
    exp_code_t entry;
    entry.code = code;
    entry.cycle = (source == SrcSeq || source == SrcBus) ? step_no : step_no + 1;
    entry.source = source;
    raised.push_back(entry);
  endfunction

  // The codes raised in this cycle join the queue in source order, the
  // oldest code leaves and the codes past the queue depth are lost
  function automatic void queue_step();
    exp_out_t out;
    out = '{valid: 0, code: '0, lost: 0};
    for (int source = 0; source < SrcLane + NumLanes; source++)
      foreach (raised[i]) if (raised[i].cycle == step_no && raised[i].source == source) waiting.push_back(raised[i].code);
    for (int i = raised.size() - 1; i >= 0; i--) if (raised[i].cycle == step_no) raised.delete(i);
    if (waiting.size() > 0) begin
      out.valid = 1;
      out.code = waiting.pop_front();
    end
    while (waiting.size() > QueueDepth) begin
      void'(waiting.pop_back());
      out.lost++;
    end
    lost_expected += out.lost;
    code_out[(step_no + LatCode) % 4] = out;
  endfunction

  function automatic void model_reset();
    model = '{default: '0};
    model.resync_core = 0;
    model.perm_core = 0;
    foreach (ring[i]) ring[i] = model;
    foreach (retire_held[l]) retire_held[l] = '0;
    foreach (charges_prev[c, l]) charges_prev[c][l] = 0;
    rollback_open = 0;
    flags_free = '0;
    raised.delete();
    waiting.delete();
    foreach (code_out[i]) code_out[i] = '{valid: 0, code: '0, lost: 0};
    lost_expected = 0;
    lost_seen = 0;
    safe_from = Never;
    safe_by = Never;
    safe_seen = 0;
    safe_done = 0;
    quiet_since = 0;
    foreach (leak_due[c]) leak_due[c] = Never;
    pair_due = Never;
  endfunction

  function automatic void expect_safe(bit exact);
    if (safe_done) return;
    safe_done = 1;
    safe_from = exact ? step_no + LatDecision : step_no + 1;
    safe_by = exact ? step_no + LatDecision : step_no + LatDecision + 1;
  endfunction

  // One cycle of the classifier rules on the inputs in st
  function automatic void model_step();
    reports_t taken;
    bit     retire_charge;
    int     charges      [NumCores][NumLanes];
    cores_t lane_cores   [NumLanes];
    bit     report_charge[NumLanes];
    bit     no_majority  [NumLanes];
    cores_t charged;
    bit     any_charge;
    bit     blocked;
    int     two_lane;
    int     low_lane;
    bit     common;
    bit     after_request;

    // Reports taken after the cycle that requested the safe state are
    // charged without decisions, and no rollback holds them back
    after_request = safe_done;
    model.resync = 0;
    model.perm = 0;
    model.rollback = 0;
    model.rollback_free = 0;
    model.decision_free = 0;
    model.busy = 0;
    model.readmit = (st.readmit != '0);
    charged = '0;
    any_charge = 0;
    foreach (charges[c, l]) charges[c][l] = 0;

    // Drain steps, LEAK_PERIOD apart from the charge that left the bucket empty
    for (int c = 0; c < NumCores; c++)
      if (step_no == leak_due[c]) begin
        model.bucket[c] -= 1'b1;
        leak_due[c] = (model.bucket[c] == '0) ? Never : step_no + int'(st.leak);
      end
    if (step_no == pair_due) begin
      model.pair -= 1'b1;
      pair_due = (model.pair == '0) ? Never : step_no + int'(st.leak);
    end

    // Retire reports driven last cycle, bus reports of this cycle
    for (int l = 0; l < NumLanes; l++) begin
      taken[l] = is_retire(l) ? retire_held[l] : st.rpt[l];
      if (is_retire(l)) retire_held[l] = st.rpt[l];
    end

    // Charges of reports and late pulses
    retire_charge = 0;
    for (int l = 0; l < NumLanes; l++) begin
      lane_cores[l] = '0;
      report_charge[l] = 0;
      no_majority[l] = 0;
      if (!lane_ok(l) || !taken[l].valid || taken[l].self_test) continue;
      if ((taken[l].dis & st.mask) == '0) continue;
      report_charge[l] = 1;
      if (is_retire(l)) retire_charge = 1;
      no_majority[l] = (taken[l].kind == OPK_FAULT_NO_MAJORITY);
      for (int c = 0; c < NumCores; c++)
      if (taken[l].dis[c] && st.mask[c]) begin
        charges[c][l]++;
        lane_cores[l][c] = 1'b1;
      end
    end
    for (int c = 0; c < NumCores; c++) begin
      if (st.late_r[c] && st.mask[c]) begin
        charges[c][OPK_LANE_AR]++;
        lane_cores[OPK_LANE_AR][c] = 1'b1;
      end
      if (st.late_b[c] && st.mask[c]) begin
        charges[c][OPK_LANE_AW]++;
        lane_cores[OPK_LANE_AW][c] = 1'b1;
      end
    end
    for (int l = 0; l < NumLanes; l++) begin
      charged |= lane_cores[l];
      if (lane_cores[l] != '0) any_charge = 1;
    end
    blocked = (st.mode == OPK_MODE_DUAL) && rollback_open && !after_request;
    if (blocked && any_charge) seen_blocked++;
    model.busy = any_charge || st.pc_mismatch;

    // The retire register held this charge through the last edge, so the
    // classifier was already busy in this cycle
    if (retire_charge && idle_at_check !== 1'b0) fail("idle with a retire report waiting", "low", "high");

    // Lane codes, the late pulse's only where the report charged nobody. A
    // mismatch held back by an open rollback queues nothing.
    for (int l = 0; l < NumLanes; l++) begin
      opk_vote_rpt_t r;
      r = taken[l];
      if (report_charge[l]) begin
        int core;
        int first_bit;
        core = no_majority[l] ? int'(OpkCoreNone) : lowest(r.dis & st.mask);
        first_bit = (r.kind inside {OPK_FAULT_VALUE, OPK_FAULT_NO_MAJORITY}) ? int'(r.first_bit) : 0;
        if (!blocked) push_code(make_code(r.kind, core, l, first_bit), SrcLane + l);
      end else if (lane_cores[l] != '0 && !blocked) begin
        push_code(make_code(OPK_FAULT_LATE, lowest(lane_cores[l]), l, 0), SrcLane + l);
      end
    end

    // Counters as seen in the next cycle, where the previous cycle's charges
    // land unless a clear meets them
    for (int c = 0; c < NumCores; c++)
    for (int l = 0; l < NumLanes; l++) begin
      model.counter[c][l] = st.clear ? '0 : sat_add(model.counter[c][l], charges_prev[c][l]);
      charges_prev[c][l] = blocked ? 0 : charges[c][l];
    end

    // TMR decisions and common cause
    if (st.mode == OPK_MODE_TMR && any_charge) begin
      two_lane = -1;
      low_lane = -1;
      for (int l = NumLanes - 1; l >= 0; l--) begin
        if (lane_cores[l] != '0) low_lane = l;
        if (count(lane_cores[l]) >= 2 || no_majority[l]) two_lane = l;
      end
      for (int c = 0; c < NumCores; c++) begin
        int total;
        total = 0;
        for (int l = 0; l < NumLanes; l++) total += charges[c][l];
        if (total > 0 && model.bucket[c] == '0 && st.inc != '0) leak_due[c] = step_no + int'(st.leak);
        if (total > 0) model.bucket[c] = sat_add(model.bucket[c], total * int'(st.inc));
      end
      common = (two_lane >= 0) || (count(charged) >= 2) || ((model.excluded & ~charged) != '0);
      if (common) begin
        expect_safe(1);
        // No core is decided in a common-cause cycle
        push_code(make_code(OPK_FAULT_COMMON_CAUSE, OpkCoreNone, (two_lane >= 0) ? two_lane : low_lane, 0),
                  SrcCommon);
        flags_free |= charged;
        model.decision_free = 1;
        seen_common++;
      end else if (after_request) begin
        model.excluded |= charged;
      end else begin
        int core;
        int lane;
        bit perm;
        core = lowest(charged);
        lane = -1;
        for (int l = NumLanes - 1; l >= 0; l--) if (lane_cores[l][core]) lane = l;
        perm = model.bucket[core] >= st.threshold;
        model.excluded[core] = 1'b1;
        if (perm) seen_permanent++;
        else seen_transient++;
        if (perm) begin
          model.permanent[core] = 1'b1;
          model.perm = 1;
          model.perm_core = core;
        end else begin
          model.resync = 1;
          model.resync_core = core;
        end
        push_code(make_code(perm ? OPK_FAULT_PERMANENT : OPK_FAULT_TRANSIENT, core, lane, 0), SrcDecision);
      end
    end

    // Dual-mode mismatch, one rollback and pair charge per cycle
    if (st.mode == OPK_MODE_DUAL && (any_charge || st.pc_mismatch) && !blocked) begin
      int lane;
      lane = 0;
      for (int l = NumLanes - 1; l >= 0; l--) if (lane_cores[l] != '0) lane = l;
      if (model.pair == '0 && st.inc != '0) pair_due = step_no + int'(st.leak);
      model.pair = sat_add(model.pair, int'(st.inc));
      if (model.pair >= st.pair_threshold) begin
        expect_safe(1);
        // The requesting mismatch still requests its rollback
        push_code(make_code(OPK_FAULT_COMMON_CAUSE, OpkCoreNone, lane, 0), SrcCommon);
        if (!after_request) push_code(make_code(OPK_FAULT_ROLLBACK, OpkCoreNone, lane, 0), SrcDecision);
        model.rollback_free = 1;
        seen_pair_safe++;
      end else if (!after_request) begin
        seen_rollback++;
        model.rollback = 1;
        rollback_open = 1;
        push_code(make_code(OPK_FAULT_ROLLBACK, OpkCoreNone, lane, 0), SrcDecision);
      end
    end
    if (st.pc_mismatch && !any_charge) model.rollback_free = 1;

    // Shadow-state errors and the codes of other units. An uncorrectable
    // error is reported by its ECC_UNCORR code alone.
    if (st.ecc_corr) push_code(make_code(OPK_FAULT_ECC_CORR, OpkCoreNone, 0, 0), SrcEcc);
    if (st.ecc_uncorr) begin
      push_code(make_code(OPK_FAULT_ECC_UNCORR, OpkCoreNone, 0, 0), SrcEcc);
      expect_safe(0);
    end
    if (st.seq_valid) push_code(st.seq_code, SrcSeq);
    if (st.bus_valid) push_code(st.bus_code, SrcBus);

    // Readmission, which is also the release of a rollback
    model.excluded &= ~st.readmit;
    if (st.readmit != '0) rollback_open = 0;

    ring[step_no % RingDepth] = model;
  endfunction

  // ==========================================================================
  // Output checks
  // ==========================================================================

  function automatic snap_t ring_at(int step);
    return ring[((step % RingDepth) + RingDepth) % RingDepth];
  endfunction

  function automatic void check_outputs();
    snap_t d;
    snap_t c;
    snap_t b;
    snap_t f;
    snap_t prev;

    d = ring_at(step_no - LatDecision);
    c = ring_at(step_no - 1);
    b = ring_at(step_no - LatBucket);
    f = ring_at(step_no - LatFlags);

    // A readmission clears the exclusion one cycle sooner than a decision
    // sets it
    if (ring_at(step_no - 1).readmit) f = ring_at(step_no - 1);
    prev = ring_at(step_no - 1);

    // Requests
    if (!d.decision_free) begin
      if (resync_req !== d.resync) fail("resync request", $sformatf("%0d", d.resync), $sformatf("%0d", resync_req));
      else if (d.resync && resync_core != d.resync_core)
        fail("resync core", $sformatf("%0d", d.resync_core), $sformatf("%0d", resync_core));
      if (perm_req !== d.perm) fail("permanent request", $sformatf("%0d", d.perm), $sformatf("%0d", perm_req));
      else if (d.perm && perm_core != d.perm_core)
        fail("permanent core", $sformatf("%0d", d.perm_core), $sformatf("%0d", perm_core));
    end
    if (!d.rollback_free && rollback_req !== d.rollback)
      fail("rollback request", $sformatf("%0d", d.rollback), $sformatf("%0d", rollback_req));
    if (safe_req === 1'b1) begin
      if (step_no < safe_from) fail("safe request", "low", "high");
      safe_seen = 1;
    end
    if (step_no == safe_by && !safe_seen) fail("safe request", "high", "low");
    if (step_no == safe_from && safe_from == safe_by && safe_req !== 1'b1)
      fail("safe request in its cycle", "high", "low");

    // Flags
    if ((excluded & ~flags_free) !== (f.excluded & ~flags_free))
      fail("excluded", $sformatf("%b", f.excluded), $sformatf("%b", excluded));
    if ((permanent & ~flags_free) !== (f.permanent & ~flags_free))
      fail("permanent", $sformatf("%b", f.permanent), $sformatf("%b", permanent));

    // Counters and buckets
    for (int cc = 0; cc < NumCores; cc++)
    for (int l = 0; l < NumLanes; l++)
    if (counter[cc][l] !== (lane_ok(l) ? c.counter[cc][l] : '0))
      fail($sformatf("counter core %0d lane %0d", cc, l), $sformatf("%0d", c.counter[cc][l]),
           $sformatf("%0d", counter[cc][l]));
    if (bucket_exact)
      for (int cc = 0; cc < NumCores; cc++)
      if (bucket[cc] !== b.bucket[cc])
        fail($sformatf("bucket core %0d", cc), $sformatf("%0d", b.bucket[cc]), $sformatf("%0d", bucket[cc]));
    if (pair_exact && pair_bucket !== b.pair)
      fail("pair bucket", $sformatf("%0d", b.pair), $sformatf("%0d", pair_bucket));

    // Idle
    idle_at_check = idle;
    if (prev.busy && idle !== 1'b0) fail("idle after a charge", "low", "high");
    if (quiet_since > 0 && step_no - quiet_since > 6 && !rollback_open && !safe_done && idle !== 1'b1)
      fail("idle when quiet", "high", "low");

    // Codes and losses
    begin
      exp_out_t out;
      out = code_out[step_no % 4];
      code_out[step_no % 4] = '{valid: 0, code: '0, lost: 0};
      if (fault_valid !== out.valid)
        fail("fault code", out.valid ? code_text(out.code) : "none", fault_valid ? code_text(fault_code) : "none");
      else if (out.valid && fault_code !== out.code) fail("fault code", code_text(out.code), code_text(fault_code));
      if (int'(drop_count) != out.lost)
        fail("lost codes in the cycle", $sformatf("%0d", out.lost), $sformatf("%0d", drop_count));
      lost_seen += int'(drop_count);
    end
  endfunction

  // ==========================================================================
  // Port trace
  // ==========================================================================

  // Prints the unit's inputs and outputs of every cycle of the cases whose
  // full name (with the build) equals +trace=<name>
  function automatic bit tracing();
    return trace_case != "" && trace_case == {case_name, "_", BuildName};
  endfunction

  function automatic void trace_outputs();
    string line;
    if (!tracing()) return;
    line = $sformatf("TRACE %0d out safe %0b roll %0b resync %0b perm %0b excl %b idle %0b pair %0d", step_no,
                     safe_req, rollback_req, resync_req, perm_req, excluded, idle, pair_bucket);
    if (fault_valid === 1'b1) line = {line, " code ", code_text(fault_code)};
    if (drop_count != '0) line = {line, $sformatf(" drop %0d", drop_count)};
    $display("%s", line);
  endfunction

  function automatic void trace_inputs();
    string line;
    if (!tracing()) return;
    line = $sformatf("TRACE %0d in %s mask %b", step_no, st.mode.name(), st.mask);
    for (int l = 0; l < NumLanes; l++)
    if (lane_ok(l) && st.rpt[l].valid && !st.rpt[l].self_test && st.rpt[l].dis != '0)
      line = {line, $sformatf(" rpt l%0d dis %b %s bit %0d", l, st.rpt[l].dis, st.rpt[l].kind.name(),
                              st.rpt[l].first_bit)};
    if (st.late_r != '0) line = {line, $sformatf(" late_r %b", st.late_r)};
    if (st.late_b != '0) line = {line, $sformatf(" late_b %b", st.late_b)};
    if (st.pc_mismatch) line = {line, " pc_mismatch"};
    if (st.readmit != '0) line = {line, $sformatf(" readmit %b", st.readmit)};
    if (st.ecc_corr || st.ecc_uncorr) line = {line, $sformatf(" ecc %0b%0b", st.ecc_uncorr, st.ecc_corr)};
    if (st.seq_valid) line = {line, " seq ", code_text(st.seq_code)};
    if (st.bus_valid) line = {line, " bus ", code_text(st.bus_code)};
    if (st.clear) line = {line, " clear"};
    $display("%s", line);
  endfunction

  function automatic void trace_expected(int first);
    if (!tracing()) return;
    for (int i = first; i < raised.size(); i++)
      $display("TRACE %0d model %s source %0d raised in %0d", step_no, code_text(raised[i].code),
               raised[i].source, raised[i].cycle);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic void clear_events();
    foreach (st.rpt[l]) st.rpt[l] = '0;
    st.late_r = '0;
    st.late_b = '0;
    st.ecc_corr = 0;
    st.ecc_uncorr = 0;
    st.seq_valid = 0;
    st.seq_code = '0;
    st.bus_valid = 0;
    st.bus_code = '0;
    st.pc_mismatch = 0;
    st.clear = 0;
    st.readmit = '0;
  endfunction

  function automatic void clear_next();
    foreach (next_rpt[l]) next_rpt[l] = '0;
    next_late_r = '0;
    next_late_b = '0;
  endfunction

  function automatic void drive();
    mode = st.mode;
    vote_mask = st.mask;
    rpt = st.rpt;
    if (Small) rpt[OPK_LANE_RET1] = '0;
    late_r = st.late_r;
    late_b = st.late_b;
    ecc_corr = st.ecc_corr;
    ecc_uncorr = st.ecc_uncorr;
    seq_fault_valid = st.seq_valid;
    seq_fault_code = st.seq_code;
    bus_fault_valid = st.bus_valid;
    bus_fault_code = st.bus_code;
    pc_mismatch = st.pc_mismatch;
    bucket_inc = st.inc;
    leak_period = st.leak;
    bucket_threshold = st.threshold;
    pair_threshold = st.pair_threshold;
    cnt_clear = st.clear;
    readmit = st.readmit;
  endfunction

  function automatic bit has_event();
    if (st.late_r != '0 || st.late_b != '0 || st.ecc_corr || st.ecc_uncorr || st.seq_valid) return 1;
    if (st.bus_valid || st.pc_mismatch || st.clear || st.readmit != '0) return 1;
    foreach (st.rpt[l]) if (st.rpt[l].valid) return 1;
    return 0;
  endfunction

  // One cycle: check the outputs of the last edge, then drive and model the
  // inputs of this cycle
  task automatic advance(int cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      step_no++;
      check_outputs();
      trace_outputs();
      if (auto_mask && st.mode == OPK_MODE_TMR) st.mask = ~model.excluded;
      if (has_event() || retire_waiting()) quiet_since = 0;
      else if (quiet_since == 0) quiet_since = step_no;
      drive();
      trace_inputs();
      begin
        int queued;
        queued = raised.size();
        model_step();
        trace_expected(queued);
        queue_step();
      end
      clear_events();
      for (int l = 0; l < NumLanes; l++) if (next_rpt[l].valid) st.rpt[l] = next_rpt[l];
      st.late_r = next_late_r;
      st.late_b = next_late_b;
      clear_next();
    end
  endtask

  function automatic opk_vote_rpt_t report(cores_t dis, opk_fault_e kind, int first_bit);
    opk_vote_rpt_t r;
    r = '0;
    r.valid = 1'b1;
    r.forward = (kind != OPK_FAULT_NO_MAJORITY);
    r.dis = dis;
    r.kind = kind;
    r.first_bit = FirstBitW'(first_bit);
    r.multi_bit = 1'($urandom_range(1));
    return r;
  endfunction

  function automatic void charge(int lane, cores_t dis, opk_fault_e kind = OPK_FAULT_VALUE,
                                 int first_bit = -1);
    if (first_bit < 0) first_bit = int'($urandom_range(255));
    st.rpt[lane] = report(dis, kind, first_bit);
  endfunction

  // Reports and late pulses set up this way are taken together in the next
  // cycle. A retire report is driven now, a bus report or late pulse on the
  // next advance.
  function automatic void charge_taken(int lane, cores_t dis, opk_fault_e kind = OPK_FAULT_VALUE,
                                       int first_bit = -1);
    if (first_bit < 0) first_bit = int'($urandom_range(255));
    if (is_retire(lane)) st.rpt[lane] = report(dis, kind, first_bit);
    else next_rpt[lane] = report(dis, kind, first_bit);
  endfunction

  function automatic void late_taken(bit read, int core);
    if (read) next_late_r[core] = 1'b1;
    else next_late_b[core] = 1'b1;
  endfunction

  function automatic bit taken_pending();
    if (next_late_r != '0 || next_late_b != '0) return 1;
    foreach (next_rpt[l]) if (next_rpt[l].valid) return 1;
    foreach (st.rpt[l]) if (is_retire(l) && st.rpt[l].valid) return 1;
    return 0;
  endfunction

  // Each lane of the build, lowest first
  function automatic void present_lanes(ref int lanes[$]);
    lanes.delete();
    for (int l = 0; l < NumLanes; l++) if (lane_ok(l)) lanes.push_back(l);
  endfunction

  // ==========================================================================
  // Case setup and end
  // ==========================================================================

  task automatic start_case(string name, int unsigned case_seed);
    case_name = name;
    seed = case_seed;
    void'($urandom(case_seed));
    case_errors = 0;
    case_count++;
    // Falling reset edge, also for the flops behind the closed group gate
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    st.mode = OPK_MODE_TMR;
    st.mask = '1;
    st.inc = 16'd16;
    st.leak = 16'(NoLeak);
    st.threshold = 16'd64;
    st.pair_threshold = 16'd64;
    clear_events();
    clear_next();
    auto_mask = 1;
    bucket_exact = 1;
    pair_exact = 1;
    drive();
    repeat (3) @(negedge clk);
    model_reset();
    step_no = 0;
    rst_n = 1'b1;
  endtask

  task automatic end_case();
    advance(DrainCycles);
    foreach (raised[i])
      fail("fault code", code_text(raised[i].code), $sformatf("none by the end (raised in %0d)", raised[i].cycle));
    foreach (waiting[i]) fail("fault code", code_text(waiting[i]), "none by the end");
    if (lost_seen != lost_expected)
      fail("lost codes", $sformatf("%0d", lost_expected), $sformatf("%0d", lost_seen));
    if (case_errors == 0) $display("RESULT %s_%s_s%0d PASS", case_name, BuildName, run_seed);
    else failures++;
  endtask

  // Readmission after a resynchronization
  task automatic repair(int core);
    advance(8);
    st.readmit[core] = 1'b1;
    advance(2);
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  // One core charged on one lane by every report kind and by late pulses
  task automatic case_single(int unsigned case_seed);
    int lanes[$];
    opk_fault_e kinds[4] = '{OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD, OPK_FAULT_LONE};
    start_case("single_charge", case_seed);
    st.threshold = 16'hFFFF;
    present_lanes(lanes);
    for (int c = 0; c < NumCores; c++) begin
      foreach (lanes[i])
      foreach (kinds[k]) begin
        charge(lanes[i], cores_t'(1) << c, kinds[k]);
        advance();
        repair(c);
      end
      st.late_r[c] = 1'b1;
      advance();
      repair(c);
      st.late_b[c] = 1'b1;
      advance();
      repair(c);
    end
    end_case();
  endtask

  // One core charged on several lanes in one cycle, one decision named by
  // the lowest lane
  task automatic case_single_lanes(int unsigned case_seed);
    int lanes[$];
    start_case("single_lanes", case_seed);
    st.threshold = 16'hFFFF;
    present_lanes(lanes);
    for (int n = 0; n < 40; n++) begin
      int core;
      core = $urandom_range(NumCores - 1);
      foreach (lanes[i]) if ($urandom_range(1)) charge_taken(lanes[i], cores_t'(1) << core);
      if ($urandom_range(3) == 0) late_taken(1, core);
      if ($urandom_range(3) == 0) late_taken(0, core);
      if (!taken_pending()) charge_taken(lanes[lanes.size() - 1], cores_t'(1) << core);
      advance();
      advance();
      repair(core);
    end
    end_case();
  endtask

  // Two cores charged in one cycle on different lanes by reports or late
  // pulses, a common cause named by the lowest lane charged. A retire and a
  // bus report driven in the same cycle are taken one cycle apart, and the
  // later one is a charge while the first core is excluded.
  task automatic case_two_lanes(int first_core, int second_core, int unsigned case_seed);
    int lanes[$];
    present_lanes(lanes);
    foreach (lanes[i])
    foreach (lanes[j]) begin
      if (i == j) continue;
      start_case($sformatf("two_lanes_c%0d%0d_l%0d%0d", first_core, second_core, lanes[i], lanes[j]),
                 case_seed + 100 * i + j);
      charge_taken(lanes[i], cores_t'(1) << first_core, ($urandom_range(1)) ? OPK_FAULT_VALUE : OPK_FAULT_LONE);
      charge_taken(lanes[j], cores_t'(1) << second_core);
      advance();
      end_case();

      if (is_retire(lanes[i]) == is_retire(lanes[j])) continue;
      start_case($sformatf("two_lanes_apart_c%0d%0d_l%0d%0d", first_core, second_core, lanes[i], lanes[j]),
                 case_seed + 100 * i + j + 50);
      charge(lanes[i], cores_t'(1) << first_core, ($urandom_range(1)) ? OPK_FAULT_VALUE : OPK_FAULT_LONE);
      charge(lanes[j], cores_t'(1) << second_core);
      advance();
      end_case();
    end
  endtask

  task automatic case_two_late(int unsigned case_seed);
    int lanes[$];
    present_lanes(lanes);
    for (int c = 0; c < NumCores; c++)
    foreach (lanes[i]) begin
      int other;
      other = (c + 1 + $urandom_range(1)) % NumCores;
      start_case($sformatf("two_late_c%0d_l%0d", c, lanes[i]), case_seed + 10 * c + i);
      charge_taken(lanes[i], cores_t'(1) << c);
      late_taken($urandom_range(1), other);
      advance();
      end_case();
    end
    start_case("two_late_pulses", case_seed + 99);
    st.late_r = 3'b001;
    st.late_b = 3'b100;
    advance();
    end_case();
  endtask

  // A core charged while another core is excluded, before and after the
  // first core's decision is out
  task automatic case_excluded(int unsigned case_seed);
    for (int delay = 1; delay <= 8; delay++) begin
      int first;
      int second;
      int lanes[$];
      present_lanes(lanes);
      first = $urandom_range(NumCores - 1);
      second = (first + 1 + $urandom_range(1)) % NumCores;
      start_case($sformatf("charged_while_excluded_d%0d", delay), case_seed + delay);
      charge_taken(lanes[$urandom_range(lanes.size() - 1)], cores_t'(1) << first);
      advance();
      advance(delay - 1);
      if ($urandom_range(3) == 0) late_taken(1, second);
      else charge_taken(lanes[$urandom_range(lanes.size() - 1)], cores_t'(1) << second,
                        ($urandom_range(1)) ? OPK_FAULT_VALUE : OPK_FAULT_LATE);
      advance();
      end_case();
    end

    // The second core's code on the same lane waits behind the first core's
    // codes and the common cause
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (!lane_ok(lane)) continue;
      start_case($sformatf("charged_while_excluded_lane%0d", lane), case_seed + 30 + lane);
      charge(lane, 3'b001);
      advance();
      charge(lane, 3'b010, ($urandom_range(1)) ? OPK_FAULT_VALUE : OPK_FAULT_LATE);
      advance();
      end_case();
    end

    // The permanent core still excluded while the entry is pending
    start_case("charged_while_permanent", case_seed + 20);
    st.threshold = 16'd16;
    charge(OPK_LANE_AW, 3'b010);
    advance(5);
    charge(OPK_LANE_RET0, 3'b100);
    advance();
    end_case();
  endtask

  // A single charge on a lower lane with two cores charged or no majority on
  // a higher lane in the same cycle
  task automatic case_low_single_high_common(int unsigned case_seed);
    int lanes[$];
    present_lanes(lanes);
    foreach (lanes[i])
    foreach (lanes[j]) begin
      if (j <= i) continue;
      for (int form = 0; form < 4; form++) begin
        int single;
        cores_t pair;
        single = $urandom_range(NumCores - 1);
        start_case($sformatf("low_single_high_common_f%0d_l%0d%0d", form, lanes[i], lanes[j]),
                   case_seed + 1000 * form + 10 * i + j);
        case (form)
          0: begin
            // Two cores in the higher slot
            pair = ~(cores_t'(1) << single);
            charge_taken(lanes[i], cores_t'(1) << single);
            charge_taken(lanes[j], pair);
          end
          1: begin
            // No majority on the higher lane with three voting
            pair = ~(cores_t'(1) << single);
            charge_taken(lanes[i], cores_t'(1) << single, OPK_FAULT_LONE);
            charge_taken(lanes[j], pair, OPK_FAULT_NO_MAJORITY);
          end
          2: begin
            // One core excluded, the pair has no majority on the higher lane
            int out;
            out = single;
            pair = ~(cores_t'(1) << out);
            charge(OPK_LANE_IACK, cores_t'(1) << out);
            advance();
            advance(8);
            charge_taken(lanes[i], cores_t'(1) << lowest(pair), OPK_FAULT_AHEAD);
            charge_taken(lanes[j], pair, OPK_FAULT_NO_MAJORITY);
          end
          default: begin
            // A report and a late pulse on the higher lane charge two cores
            int other;
            if (!(lanes[j] inside {OPK_LANE_AW, OPK_LANE_AR})) begin
              pair = ~(cores_t'(1) << single);
              charge_taken(lanes[i], cores_t'(1) << single);
              charge_taken(lanes[j], pair);
            end else begin
              other = (single + 1) % NumCores;
              charge_taken(lanes[i], cores_t'(1) << single);
              charge_taken(lanes[j], cores_t'(1) << other);
              late_taken(lanes[j] == OPK_LANE_AR, (single + 2) % NumCores);
            end
          end
        endcase
        advance();
        end_case();
      end
    end
  endtask

  // Two cores in one slot, and no majority with one core excluded
  task automatic case_one_slot(int unsigned case_seed);
    int lanes[$];
    present_lanes(lanes);
    foreach (lanes[i]) begin
      cores_t pair;
      pair = cores_t'(3) << $urandom_range(1);
      start_case($sformatf("two_in_slot_l%0d", lanes[i]), case_seed + i);
      charge(lanes[i], pair);
      advance();
      end_case();
      start_case($sformatf("no_majority_l%0d", lanes[i]), case_seed + 10 + i);
      charge(OPK_LANE_RET0, 3'b001);
      advance(4);
      charge(lanes[i], 3'b110, OPK_FAULT_NO_MAJORITY);
      advance();
      end_case();
    end
  endtask

  // Leaky buckets: the n-th charge of one core reaches the threshold
  task automatic case_threshold(int unsigned case_seed);
    for (int round = 0; round < 12; round++) begin
      int core;
      int charges_needed;
      core = $urandom_range(NumCores - 1);
      start_case($sformatf("bucket_threshold_%0d", round), case_seed + round);
      st.inc = 16'($urandom_range(1, 40));
      charges_needed = $urandom_range(1, 6);
      st.threshold = 16'(int'(st.inc) * charges_needed - ((round % 2) ? 0 : $urandom_range(int'(st.inc) - 1)));
      for (int n = 0; n < charges_needed; n++) begin
        charge($urandom_range(1) ? OPK_LANE_W : OPK_LANE_RET0, cores_t'(1) << core);
        advance();
        if (n + 1 < charges_needed) repair(core);
      end
      advance(4);
      end_case();
    end
  endtask

  // Bucket drain of one step every LEAK_PERIOD cycles while non-zero, and a
  // charge after a known drain step that reaches the threshold exactly
  task automatic watch_drain(bit pair_side, int core, int period, int start, int steps);
    int value;
    int last_step;
    int first_due;
    value = -1;
    last_step = -1;
    first_due = step_no + period + LatBucket;
    advance(LatBucket - 1);
    for (int t = 0; t < steps * period + 2 * period + 10; t++) begin
      int now;
      advance();
      now = pair_side ? int'(pair_bucket) : int'(bucket[core]);
      if (value < 0) begin
        value = now;
        if (value != start) fail("bucket after the charge", $sformatf("%0d", start), $sformatf("%0d", value));
        continue;
      end
      if (now == value) begin
        if (value > 0 && last_step >= 0 && step_no - last_step > period)
          fail("drain step", $sformatf("at cycle %0d", last_step + period), "none");
        if (value > 0 && last_step < 0 && step_no > first_due)
          fail("first drain step", $sformatf("by cycle %0d", first_due), "none");
        continue;
      end
      if (now != value - 1) fail("drain step", $sformatf("%0d", value - 1), $sformatf("%0d", now));
      if (last_step >= 0 && step_no - last_step != period)
        fail("drain period", $sformatf("%0d", period), $sformatf("%0d", step_no - last_step));
      last_step = step_no;
      value = now;
    end
    if (value != 0) fail("bucket after the drain", "0", $sformatf("%0d", value));
  endtask

  task automatic case_leak(int unsigned case_seed);
    for (int core = 0; core < NumCores; core++) begin
      int period;
      start_case($sformatf("bucket_leak_c%0d", core), case_seed + core);
      period = $urandom_range(7, 40);
      st.leak = 16'(period);
      st.inc = 16'($urandom_range(2, 6));
      st.threshold = 16'hFFFF;
      charge(OPK_LANE_AR, cores_t'(1) << core);
      advance();
      watch_drain(0, core, period, int'(st.inc), int'(st.inc));
      st.readmit[core] = 1'b1;
      end_case();
    end

    // The reference drains each bucket from its own first charge, so the
    // bucket is exact throughout. The last charge is taken in the cycle after
    // a drain step of the reference and reaches a threshold set from the
    // reference value.
    start_case("bucket_leak_threshold", case_seed + 10);
    st.leak = 16'd12;
    st.inc = 16'd8;
    st.threshold = 16'hFFFF;
    charge(OPK_LANE_RET0, 3'b010);
    advance();
    for (int k = 0; k < 10; k++) begin
      if (k == 8) st.readmit[1] = 1'b1;
      advance();
    end
    charge(OPK_LANE_RET0, 3'b010);
    advance();
    for (int k = 0; k < 10; k++) begin
      if (k == 8) st.readmit[1] = 1'b1;
      advance();
    end
    for (int guard = 0; guard < 40 && leak_due[1] != step_no + int'(st.leak); guard++) advance();
    if (leak_due[1] != step_no + int'(st.leak)) fail("drain step of reference bucket 1", "within 40 cycles", "none");
    else begin
      if (model.bucket[1] == '0) fail("reference bucket 1 before the last charge", "non-zero", "0");
      st.threshold = model.bucket[1] + st.inc;
      charge(OPK_LANE_W, 3'b010);
      advance();
      if (!model.permanent[1]) fail("reference decision of the last charge", "permanent", "transient");
    end
    end_case();

    start_case("pair_leak", case_seed + 20);
    auto_mask = 0;
    st.mode = OPK_MODE_DUAL;
    st.mask = 3'b011;
    st.leak = 16'd9;
    st.inc = 16'd5;
    charge(OPK_LANE_W, 3'b011, OPK_FAULT_NO_MAJORITY);
    advance();
    st.readmit = st.mask;
    watch_drain(1, 0, 9, 5, 5);
    end_case();
  endtask

  // Dual-mode mismatch, rollback, pair bucket and threshold
  task automatic case_dual(int unsigned case_seed);
    int lanes[$];
    int rollbacks;
    present_lanes(lanes);
    start_case("dual_mismatch", case_seed);
    auto_mask = 0;
    st.mode = OPK_MODE_DUAL;
    st.mask = 3'b011;
    st.pair_threshold = 16'hFFFF;
    foreach (lanes[i]) begin
      charge(lanes[i], 3'b011, ($urandom_range(1)) ? OPK_FAULT_NO_MAJORITY : OPK_FAULT_VALUE);
      advance();
      advance(2);
      charge(lanes[$urandom_range(lanes.size() - 1)], 3'b011, OPK_FAULT_NO_MAJORITY);
      advance();
      advance(3);
      st.readmit = st.mask;
      advance(6);
    end
    st.pc_mismatch = 1;
    advance();
    advance(4);
    st.readmit = st.mask;
    advance(4);
    charge(OPK_LANE_IACK, 3'b011, OPK_FAULT_NO_MAJORITY);
    charge(lanes[lanes.size() - 2], 3'b011, OPK_FAULT_NO_MAJORITY);
    advance();
    advance(4);
    st.readmit = st.mask;
    advance(4);
    end_case();

    // The release of a rollback readmits the pair and ends its window. A
    // mismatch of the first records after it, on any lane, starts the next
    // rollback, while one taken with the release is still of the discarded
    // epoch. The engine ends the rollback later, which the unit never sees.
    start_case("dual_mismatch_after_release", case_seed + 2);
    auto_mask = 0;
    st.mode = OPK_MODE_DUAL;
    st.mask = 3'b011;
    st.pair_threshold = 16'hFFFF;
    rollbacks = seen_rollback;
    for (int delay = 0; delay < 8; delay++) begin
      int lane;
      lane = lanes[$urandom_range(lanes.size() - 1)];
      charge(lane, 3'b011, OPK_FAULT_NO_MAJORITY);
      advance();
      advance(4);
      st.readmit = st.mask;
      if (delay > 0) advance(delay);
      lane = lanes[$urandom_range(lanes.size() - 1)];
      if (delay == 7) st.pc_mismatch = 1;
      else charge(lane, 3'b011, ($urandom_range(1)) ? OPK_FAULT_NO_MAJORITY : OPK_FAULT_VALUE);
      advance();
      advance(4);
      st.readmit = st.mask;
      advance();
      advance(6);
    end
    if (seen_rollback - rollbacks < 15)
      fail("rollbacks of the reference", "at least 15", $sformatf("%0d", seen_rollback - rollbacks));
    end_case();

    // Dual mode after a permanent decision: the excluded core stays out and a
    // mismatch of the pair is a rollback, not a common cause
    start_case("dual_after_permanent", case_seed + 1);
    st.threshold = 16'd10;
    charge(OPK_LANE_AR, 3'b100);
    advance(6);
    auto_mask = 0;
    st.mode = OPK_MODE_DUAL;
    st.mask = 3'b011;
    advance(3);
    charge(OPK_LANE_RET0, 3'b011, OPK_FAULT_NO_MAJORITY);
    advance(6);
    st.readmit = st.mask;
    advance(3);
    end_case();

    for (int n = 1; n <= 4; n++) begin
      start_case($sformatf("pair_threshold_%0d", n), case_seed + 10 + n);
      auto_mask = 0;
      st.mode = OPK_MODE_DUAL;
      st.mask = (n % 2) ? 3'b011 : 3'b101;
      st.inc = 16'($urandom_range(1, 30));
      st.pair_threshold = 16'(int'(st.inc) * n);
      for (int k = 0; k < n; k++) begin
        if (k == n - 1 && n == 3) st.pc_mismatch = 1;
        else charge(lanes[$urandom_range(lanes.size() - 1)], st.mask, OPK_FAULT_NO_MAJORITY);
        advance();
        advance(4);
        if (k < n - 1) begin
          st.readmit = st.mask;
          advance(3);
        end
      end
      end_case();
    end
  endtask

  // Codes of one cycle leave in priority order, one per lane
  task automatic case_order(int unsigned case_seed);
    int lanes[$];
    present_lanes(lanes);
    for (int core = 0; core < NumCores; core++) begin
      start_case($sformatf("code_order_c%0d", core), case_seed + core);
      st.threshold = 16'hFFFF;
      foreach (lanes[i]) charge_taken(lanes[i], cores_t'(1) << core);
      late_taken(1, core);
      late_taken(0, core);
      advance();
      st.seq_valid = 1;
      st.seq_code = make_code(OPK_FAULT_QCH_DENY, (core + 1) % NumCores, 0, 0);
      st.ecc_corr = 1;
      st.bus_valid = 1;
      st.bus_code = make_code(OPK_FAULT_BUS_ERROR, OpkCoreNone, OPK_LANE_AW, 0);
      advance();
      end_case();
    end
  endtask

  // A late pulse meeting a report on its lane is charged but not coded
  task automatic case_late_meets(int unsigned case_seed);
    for (int core = 0; core < NumCores; core++) begin
      start_case($sformatf("late_meets_report_c%0d", core), case_seed + core);
      st.threshold = 16'hFFFF;
      charge(OPK_LANE_AR, cores_t'(1) << core);
      st.late_r[core] = 1'b1;
      advance();
      repair(core);
      charge(OPK_LANE_AW, cores_t'(1) << core, OPK_FAULT_LONE);
      st.late_b[core] = 1'b1;
      advance();
      repair(core);
      st.late_r[core] = 1'b1;
      st.late_b[core] = 1'b1;
      advance();
      repair(core);
      end_case();

      start_case($sformatf("late_meets_other_c%0d", core), case_seed + 10 + core);
      charge(OPK_LANE_AR, cores_t'(1) << core);
      st.late_r[(core + 1) % NumCores] = 1'b1;
      advance();
      end_case();
    end
  endtask

  // Sequence, ECC and bus codes share the queue with the classifier's own
  task automatic case_sources(int unsigned case_seed);
    start_case("source_codes", case_seed);
    for (int n = 0; n < 6; n++) begin
      st.seq_valid = 1;
      st.seq_code = make_code(n % 2 ? OPK_FAULT_RESYNC_DONE : OPK_FAULT_REJOIN_DONE, n % 3, 0, 0);
      advance();
      advance(3);
      st.bus_valid = 1;
      st.bus_code = make_code(OPK_FAULT_BUS_ERROR, OpkCoreNone, OPK_LANE_AW, 0);
      advance();
      advance(3);
      st.ecc_corr = 1;
      advance();
      advance(3);
    end
    end_case();

    // Three codes raised in every cycle against one leaving fill the queue,
    // and the codes past its depth are lost until the burst ends
    start_case("source_loss", case_seed + 1);
    for (int n = 0; n < 12; n++) begin
      st.seq_valid = 1;
      st.seq_code = make_code(n % 2 ? OPK_FAULT_QCH_DENY : OPK_FAULT_RESYNC_DONE, n % 3, 0, 0);
      st.bus_valid = 1;
      st.bus_code = make_code(OPK_FAULT_BUS_ERROR, OpkCoreNone, OPK_LANE_AW, 0);
      st.ecc_corr = 1;
      advance();
    end
    if (lost_expected == 0) fail("reference losses of the burst", "some", "none");
    end_case();

    start_case("ecc_uncorr", case_seed + 2);
    st.ecc_uncorr = 1;
    advance();
    end_case();
  endtask

  // Counter clear against increments, self-test reports and saturation
  task automatic case_counters(int unsigned case_seed);
    for (int offset = -2; offset <= 3; offset++) begin
      start_case($sformatf("counter_clear_o%0d", offset + 2), case_seed + offset + 2);
      st.threshold = 16'hFFFF;
      charge(OPK_LANE_IACK, 3'b001);
      advance();
      repair(0);
      for (int t = -2; t <= 3; t++) begin
        if (t == 0) charge(OPK_LANE_W, 3'b010);
        if (t == offset) st.clear = 1;
        advance();
      end
      repair(1);
      end_case();
    end

    start_case("self_test_reports", case_seed + 10);
    for (int n = 0; n < 200; n++) begin
      for (int l = 0; l < NumLanes; l++) begin
        if (!lane_ok(l) || $urandom_range(1)) continue;
        charge(l, cores_t'($urandom_range(7)), opk_fault_e'($urandom_range(4)));
        st.rpt[l].self_test = 1'b1;
        st.rpt[l].self_test_ok = 1'($urandom_range(1));
        st.rpt[l].forward = 1'b0;
      end
      advance();
    end
    end_case();

    start_case("counter_saturation", case_seed + 11);
    st.inc = 16'd0;
    st.threshold = 16'hFFFF;
    for (int n = 0; n < 65540; n++) begin
      int lanes[$];
      present_lanes(lanes);
      foreach (lanes[i]) charge_taken(lanes[i], 3'b001, OPK_FAULT_VALUE, 0);
      advance();
      advance(int'(lanes.size()) + 5);
      st.readmit = 3'b001;
      advance(2);
    end
    end_case();
  endtask

  // A charge naming a core outside the vote mask is not a charge
  task automatic case_outside_mask(int unsigned case_seed);
    start_case("outside_mask", case_seed);
    auto_mask = 0;
    st.mask = 3'b011;
    charge(OPK_LANE_W, 3'b100);
    advance();
    advance(4);
    end_case();
  endtask

  // ==========================================================================
  // Seeded random mix
  // ==========================================================================

  task automatic case_random(int index, int unsigned case_seed);
    int lanes[$];
    int gap;
    int rollback_at;
    int events;
    present_lanes(lanes);
    start_case($sformatf("random_%0d", index), case_seed);
    st.inc = 16'($urandom_range(1, 32));
    st.threshold = 16'(int'(st.inc) * $urandom_range(1, 5) + $urandom_range(3));
    st.pair_threshold = 16'(int'(st.inc) * $urandom_range(2, 8));
    if (index % 3 == 2) begin
      auto_mask = 0;
      st.mode = OPK_MODE_DUAL;
      st.mask = 3'b011;
    end
    gap = EventGap;
    rollback_at = -1;
    events = 0;
    for (int t = 0; t < 3000 && !safe_done; t++) begin
      // Fault-free and self-test reports at any time
      for (int l = 0; l < NumLanes; l++) begin
        if (!lane_ok(l) || st.rpt[l].valid) continue;
        case ($urandom_range(9))
          0, 1: charge(l, '0);
          2: begin
            charge(l, cores_t'($urandom_range(7)), OPK_FAULT_VALUE);
            st.rpt[l].self_test = 1'b1;
            st.rpt[l].self_test_ok = 1'($urandom_range(1));
          end
          default: ;
        endcase
      end
      if (rollback_at >= 0 && step_no >= rollback_at) begin
        st.readmit = st.mask;
        rollback_at = -1;
        gap = 3;
      end else if (gap > 0) begin
        gap--;
      end else if ($urandom_range(3) == 0) begin
        int pick;
        cores_t voting;
        voting = (st.mode == OPK_MODE_TMR) ? ~model.excluded : st.mask;
        pick = $urandom_range(19);
        gap = EventGap;
        events++;
        if (st.mode == OPK_MODE_TMR) begin
          int core;
          core = lowest(voting & (cores_t'(1) << $urandom_range(2)));
          if (core < 0) core = lowest(voting);
          if ((model.excluded & ~model.permanent) != '0 && $urandom_range(9) < 7) begin
            st.readmit = model.excluded & ~model.permanent;
          end else if (model.permanent != '0 && $urandom_range(9) < 7) begin
            auto_mask = 0;
            st.mode = OPK_MODE_DUAL;
            st.mask = ~model.permanent;
          end else if (pick < 9 && core >= 0) begin
            // Either taken together or driven together
            bit together;
            together = 1'($urandom_range(1));
            foreach (lanes[i])
            if ($urandom_range(2) == 0) begin
              if (together)
                charge_taken(lanes[i], cores_t'(1) << core, opk_fault_e'($urandom_range(1) ? 0 : $urandom_range(3)));
              else
                charge(lanes[i], cores_t'(1) << core, opk_fault_e'($urandom_range(1) ? 0 : $urandom_range(3)));
            end
            if (voting == '1 && $urandom_range(4) == 0) late_taken(1, core);
            if (voting == '1 && $urandom_range(4) == 0) late_taken(0, core);
            if (next_late_r == '0 && next_late_b == '0) begin
              if (together) charge_taken(lanes[$urandom_range(lanes.size() - 1)], cores_t'(1) << core);
              else charge(lanes[$urandom_range(lanes.size() - 1)], cores_t'(1) << core);
            end
          end else if (pick < 11) begin
            if (model.excluded != '0 && (model.excluded & ~model.permanent) != '0)
              st.readmit = model.excluded & ~model.permanent;
          end else if (pick == 11) begin
            st.seq_valid = 1;
            st.seq_code = make_code(OPK_FAULT_RESYNC_DONE, $urandom_range(2), 0, 0);
          end else if (pick == 12) begin
            st.bus_valid = 1;
            st.bus_code = make_code(OPK_FAULT_BUS_ERROR, OpkCoreNone, OPK_LANE_AW, 0);
          end else if (pick == 13) begin
            st.ecc_corr = 1;
          end else if (pick == 14) begin
            st.clear = 1;
          end else if (pick == 15 && model.permanent != '0) begin
            auto_mask = 0;
            st.mode = OPK_MODE_DUAL;
            st.mask = ~model.permanent;
          end else if (pick == 16 && count(voting) >= 2) begin
            // Second core, usually a common cause
            charge_taken(lanes[$urandom_range(lanes.size() - 1)], voting & ~(cores_t'(1) << lowest(voting)));
            charge_taken(lanes[$urandom_range(lanes.size() - 1)], cores_t'(1) << lowest(voting));
          end else if (pick == 17 && events > 6) begin
            st.ecc_uncorr = 1;
          end
        end else begin
          if (pick < 10) begin
            charge(lanes[$urandom_range(lanes.size() - 1)], st.mask,
                   ($urandom_range(1)) ? OPK_FAULT_NO_MAJORITY : OPK_FAULT_VALUE);
            if ($urandom_range(3) == 0) charge(lanes[$urandom_range(lanes.size() - 1)], st.mask, OPK_FAULT_NO_MAJORITY);
            if (!rollback_open) rollback_at = step_no + 5 + $urandom_range(10);
          end else if (pick < 12) begin
            st.pc_mismatch = 1;
            if (!rollback_open) rollback_at = step_no + 5 + $urandom_range(10);
          end else if (pick == 12) begin
            st.seq_valid = 1;
            st.seq_code = make_code(OPK_FAULT_QCH_DENY, 2, 0, 0);
          end else if (pick == 13) begin
            st.ecc_corr = 1;
          end else if (pick == 14 && !rollback_open && model.permanent == '0) begin
            // Rejoin to TMR with every core
            st.mode = OPK_MODE_TMR;
            st.readmit = model.excluded;
            st.mask = '1;
            auto_mask = 1;
          end
        end
      end
      advance();
    end
    end_case();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    int unsigned base;
    if (!$value$plusargs("seed=%d", base)) base = 1;
    run_seed = base;
    if (!$value$plusargs("trace=%s", trace_case)) trace_case = "";
    base = base + (Small ? 1000 : 0);
    failures = 0;
    case_count = 0;
    step_no = 0;

    case_single(base);
    case_single_lanes(base + 1);
    case_two_lanes(0, 1, base + 2);
    case_two_lanes(2, 0, base + 3);
    case_two_late(base + 4);
    case_excluded(base + 5);
    case_low_single_high_common(base + 6);
    case_one_slot(base + 7);
    case_threshold(base + 8);
    case_leak(base + 9);
    case_dual(base + 10);
    case_order(base + 11);
    case_late_meets(base + 12);
    case_sources(base + 13);
    case_counters(base + 14);
    case_outside_mask(base + 15);
    for (int i = 0; i < 24; i++) case_random(i, base + 100 + i);

    $display("MEASURE fault_class_%s_s%0d cases %0d failing %0d", BuildName, run_seed, case_count, failures);
    $display("MEASURE fault_class_%s_s%0d model transient %0d permanent %0d common_cause %0d rollback %0d pair_safe %0d held_mismatch %0d",
             BuildName, run_seed, seen_transient, seen_permanent, seen_common, seen_rollback, seen_pair_safe, seen_blocked);
    // A failing run still ends with $finish, so that its coverage data is
    // written; the make target fails on the RESULT lines instead.
    if (failures != 0) $display("fault classifier unit test failed, %0d checks", failures);
    $finish;
  end

  initial begin
    #(2 * CycleLimit);
    $display("RESULT %s_%s_s%0d FAIL %0d %0d cycle limit", case_name, BuildName, run_seed, seed, step_no);
    $fatal(1, "cycle limit");
  end

endmodule
