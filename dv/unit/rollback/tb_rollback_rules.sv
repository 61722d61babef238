// ============================================================================
// tb_rollback_rules.sv  Safe-state, acknowledge and limit cases of the rollback
// ============================================================================

`include "opk_typedef.svh"

module tb_rollback_rules
  import opk_pkg::*;
#(
    parameter bit Small = 1'b0
);

  `include "rollback_harness.svh"

  // ==========================================================================
  // Test constants
  // ==========================================================================

  localparam int unsigned Limit = Cfg.outstanding;

  // Unreleased acknowledges that one epoch can hold before its halt lands
  localparam int unsigned AckBurst = 24;

  // ==========================================================================
  // Check bookkeeping
  // ==========================================================================

  typedef enum int {
    ChkSafeRead,
    ChkSafeWrite,
    ChkAckDiscard,
    ChkAckOverflow,
    ChkAckBurst,
    ChkWriteLimit,
    ChkReadLimit,
    ChkHandshake,
    ChkAckHold,
    ChkAckQueue,
    ChkSafeAck,
    NumChecks
  } check_e;

  string check_name[NumChecks] = '{
      "rules_safe_no_new_read",
      "rules_safe_no_new_write",
      "rules_ack_discard",
      "rules_ack_no_overflow",
      "rules_ack_burst",
      "rules_write_limit",
      "rules_read_limit",
      "rules_master_handshake",
      "rules_ack_hold",
      "rules_ack_queue",
      "rules_safe_no_ack"
  };

  `include "rollback_checks.svh"

  // ==========================================================================
  // Slave model
  // ==========================================================================

  typedef struct {
    int id;
    int due;
  } b_job_t;

  typedef struct {
    int id;
    int beats;
    int due;
  } r_job_t;

  int     b_lat_min;
  int     b_lat_max;
  int     r_lat;
  int     aw_ready_pct;
  int     w_ready_pct;
  int     ar_ready_pct;
  int     aw_no_w;
  int     w_no_aw;
  int     aw_ids    [$];
  b_job_t b_jobs    [$];
  r_job_t r_jobs    [$];
  int     r_sent;
  bit     r_hold;

  // Master counts from the handshakes, independent of the design
  int     wr_open;
  int     rd_open;
  int     b_count;
  int     aw_fires;
  int     ar_fires;
  int     acks_out  [$];

  // Handshakes waiting at the end of the previous cycle
  bit aw_wait_prev, w_wait_prev, ar_wait_prev;
  opk_ax_t aw_prev, ar_prev;
  opk_w_t  w_prev;

  // Core-side handshakes of this cycle
  bit s_aw_fire, s_ar_fire;

  function automatic void sample();
    bit aw_fire, w_fire, ar_fire, b_fire, r_fire;
    if (!rst_ni) begin
      aw_wait_prev = 1'b0;
      w_wait_prev  = 1'b0;
      ar_wait_prev = 1'b0;
      s_aw_fire    = 1'b0;
      s_ar_fire    = 1'b0;
      return;
    end
    aw_fire = m_aw_valid_o && m_aw_ready_i;
    w_fire = m_w_valid_o && m_w_ready_i;
    ar_fire = m_ar_valid_o && m_ar_ready_i;
    b_fire = m_b_valid_i && m_b_ready_o;
    r_fire = m_r_valid_i && m_r_ready_o;
    s_aw_fire = s_aw_valid_i && s_aw_ready_o;
    s_ar_fire = s_ar_valid_i && s_ar_ready_o;

    // A valid stays with its payload until taken
    if (aw_wait_prev) begin
      expect_that(ChkHandshake, m_aw_valid_o && m_aw_o == aw_prev, "AW dropped or changed");
    end
    if (w_wait_prev) begin
      expect_that(ChkHandshake, m_w_valid_o && m_w_o == w_prev, "W dropped or changed");
    end
    if (ar_wait_prev) begin
      expect_that(ChkHandshake, m_ar_valid_o && m_ar_o == ar_prev, "AR dropped or changed");
    end

    // In the safe state nothing new is shown: an address only if it waited,
    // a W beat only for an address already shown
    if (safe_i) begin
      expect_that(ChkSafeRead, !m_ar_valid_o || ar_wait_prev, $sformatf(
                  "new AR in the safe state, ID %0d address %h", m_ar_o.id, m_ar_o.addr));
      expect_that(ChkSafeWrite, !m_aw_valid_o || aw_wait_prev, $sformatf(
                  "new AW in the safe state, ID %0d address %h", m_aw_o.id, m_aw_o.addr));
      expect_that(ChkSafeWrite, !m_w_valid_o || w_wait_prev || aw_wait_prev || aw_no_w > 0,
                  "W beat without a shown AW in the safe state");
    end

    // Outstanding counts at the master
    if (aw_fire) begin
      wr_open++;
      aw_fires++;
      aw_ids.push_back(int'(m_aw_o.id));
    end
    if (ar_fire) begin
      rd_open++;
      ar_fires++;
      r_jobs.push_back('{id: int'(m_ar_o.id), beats: int'(m_ar_o.len) + 1, due: cycle + r_lat});
    end
    expect_that(ChkWriteLimit, wr_open <= int'(Limit), $sformatf(
                "%0d writes in flight on the master, limit %0d", wr_open, Limit));
    expect_that(ChkReadLimit, rd_open <= int'(Limit), $sformatf(
                "%0d reads in flight on the master, limit %0d", rd_open, Limit));

    // Single-beat writes: a response is due once both halves have arrived
    if (aw_fire) aw_no_w++;
    if (w_fire) w_no_aw++;
    while (aw_no_w > 0 && w_no_aw > 0) begin
      aw_no_w--;
      w_no_aw--;
      b_jobs.push_back('{id: aw_ids.pop_front(), due: cycle + rand_range(b_lat_min, b_lat_max)});
    end
    if (b_fire) begin
      wr_open--;
      b_count++;
      void'(b_jobs.pop_front());
    end
    if (r_fire) begin
      r_sent++;
      if (r_sent == r_jobs[0].beats) begin
        r_sent = 0;
        rd_open--;
        void'(r_jobs.pop_front());
      end
    end
    if (irq_ack_valid_o) acks_out.push_back(int'(irq_ack_cause_o));

    aw_wait_prev = m_aw_valid_o && !m_aw_ready_i;
    w_wait_prev  = m_w_valid_o && !m_w_ready_i;
    ar_wait_prev = m_ar_valid_o && !m_ar_ready_i;
    aw_prev      = m_aw_o;
    w_prev       = m_w_o;
    ar_prev      = m_ar_o;
  endfunction

  function automatic void drive_slave();
    m_aw_ready_i = rand_range(0, 99) < aw_ready_pct;
    m_w_ready_i  = rand_range(0, 99) < w_ready_pct;
    m_ar_ready_i = rand_range(0, 99) < ar_ready_pct;
    m_b_valid_i  = b_jobs.size() != 0 && b_jobs[0].due <= cycle;
    m_b_i        = '0;
    if (m_b_valid_i) m_b_i.id = IdW'(b_jobs[0].id);
    m_r_valid_i = !r_hold && r_jobs.size() != 0 && r_jobs[0].due <= cycle;
    m_r_i = '0;
    if (m_r_valid_i) begin
      m_r_i.id   = IdW'(r_jobs[0].id);
      m_r_i.data = {(DataW / 32) {32'h1234_5678}};
      m_r_i.last = r_sent == r_jobs[0].beats - 1;
    end
  endfunction

  // ==========================================================================
  // Cycle loop
  // ==========================================================================

  event cycle_done;

  // The cases change their inputs at the falling edge, and the slave and the
  // monitors follow once those have settled, before the next rising edge
  // Cycle watchdog, far beyond the few thousand cycles of a passing run, so a
  // case that waits for an event that never comes ends the run as failed
  localparam int CycleLimit = 200000;

  always begin
    @(negedge clk_i);
    ->cycle_done;
    #1;
    cycle++;
    if (cycle > CycleLimit) begin
      $display("RESULT rollback_rules_watchdog_%s FAIL %0d cycle watchdog at cycle %0d", BuildName,
               seed, cycle);
      $fatal(1, "rollback rule cases: cycle watchdog");
    end
    drive_slave();
    #1;
    sample();
  end

  task automatic step(int count = 1);
    repeat (count) @(cycle_done);
  endtask

  task automatic reset_unit();
    rst_ni         = 1'b0;
    dual_mode_i    = 1'b0;
    epoch_len_i    = EpochLenW'(256);
    lead_ret_i     = '0;
    voting_i       = 1'b1;
    s_aw_valid_i   = 1'b0;
    s_w_valid_i    = 1'b0;
    s_ar_valid_i   = 1'b0;
    s_aw_i         = '0;
    s_w_i          = '0;
    s_ar_i         = '0;
    s_iack_valid_i = 1'b0;
    s_iack_i       = '0;
    c_r_ready_i    = 1'b1;
    c_b_ready_i    = 1'b1;
    hold_release_i = 1'b0;
    hold_discard_i = 1'b0;
    settled_i      = 1'b1;
    mismatch_i     = 1'b0;
    halt_i         = 1'b0;
    resume_i       = 1'b0;
    safe_i         = 1'b0;
    b_lat_min      = 4;
    b_lat_max      = 12;
    r_lat          = 4;
    aw_ready_pct   = 100;
    w_ready_pct    = 100;
    ar_ready_pct   = 100;
    r_hold         = 1'b0;
    step(3);
    b_jobs.delete();
    r_jobs.delete();
    aw_ids.delete();
    acks_out.delete();
    aw_no_w = 0;
    w_no_aw = 0;
    r_sent = 0;
    wr_open = 0;
    rd_open = 0;
    b_count = 0;
    aw_fires = 0;
    ar_fires = 0;
    rst_ni = 1'b1;
    step(2);
    dual_mode_i = 1'b1;
    step(2);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic opk_ax_t make_write_aw(longint addr, int id);
    opk_ax_t aw;
    aw       = '0;
    aw.id    = IdW'(id);
    aw.addr  = Cfg.axi_addr_w'(addr);
    aw.size  = AxiSizeW'($clog2(WordBytes));
    aw.burst = AxiBurstIncr;
    aw.cache = CacheNormal;
    return aw;
  endfunction

  task automatic hold_write(longint addr, int id);
    int lane;
    s_aw_i = make_write_aw(addr, id);
    lane = int'((addr % BusBytes) / WordBytes);
    s_w_i = '0;
    s_w_i.data = {(DataW / 32) {$urandom}};
    s_w_i.strb = BusBytes'({WordBytes{1'b1}}) << (lane * WordBytes);
    s_w_i.last = 1'b1;
    s_aw_valid_i = 1'b1;
    s_w_valid_i = 1'b1;
    do step(); while (!s_aw_fire);
    s_aw_valid_i = 1'b0;
    s_w_valid_i  = 1'b0;
  endtask

  task automatic show_read(bit device, longint addr, int id, int len);
    s_ar_i       = '0;
    s_ar_i.id    = IdW'(id);
    s_ar_i.addr  = Cfg.axi_addr_w'(addr);
    s_ar_i.len   = AxiLenW'(len);
    s_ar_i.size  = AxiSizeW'(device ? $clog2(WordBytes) : $clog2(BusBytes));
    s_ar_i.burst = AxiBurstIncr;
    s_ar_i.cache = device ? CacheDevice : CacheNormal;
    s_ar_valid_i = 1'b1;
  endtask

  task automatic pulse_ack(int cause);
    s_iack_valid_i = 1'b1;
    s_iack_i.cause = IrqCauseW'(cause);
    step();
    s_iack_valid_i = 1'b0;
  endtask

  task automatic pulse_release();
    hold_release_i = 1'b1;
    step();
    hold_release_i = 1'b0;
  endtask

  task automatic pulse_discard();
    hold_discard_i = 1'b1;
    step();
    hold_discard_i = 1'b0;
  endtask

  task automatic pulse_mismatch();
    mismatch_i = 1'b1;
    step();
    mismatch_i = 1'b0;
  endtask

  // Steps until the given cycle, counted from a start cycle
  task automatic step_to(int start, int offset);
    while (cycle < start + offset) step();
  endtask

  task automatic expect_acks(check_e kind, int want[$]);
    string got;
    got = "";
    foreach (acks_out[i]) got = {got, $sformatf(" %0d", acks_out[i])};
    expect_that(kind, acks_out == want, $sformatf(
                "%0d acknowledges left (%s), %0d expected", acks_out.size(), got, want.size()));
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  task automatic case_safe_read();
    // A normal line fill waits behind a device read whose bracket is open.
    // The safe state rises before the device read returns, so the fill must
    // never reach the master.
    int waited;
    int fires_at_safe;
    reset_unit();
    r_hold = 1'b1;
    show_read(1'b1, DeviceBase, 1, 0);
    step(8);
    halt_i = 1'b1;
    step();
    halt_i  = 1'b0;
    waited = 0;
    while (!s_ar_fire && waited < 200) begin
      step();
      waited++;
    end
    expect_that(ChkSafeRead, s_ar_fire, "device read not issued after the halt");
    show_read(1'b0, NormalBase, 4, LineBeats - 1);
    step(4);
    safe_i = 1'b1;
    fires_at_safe = ar_fires;
    step(3);
    r_hold = 1'b0;
    step(60);
    expect_that(ChkSafeRead, ar_fires == fires_at_safe, $sformatf(
                "%0d reads issued after the safe state rose", ar_fires - fires_at_safe));

    // A read shown before the rise stays until it is taken
    reset_unit();
    ar_ready_pct = 0;
    show_read(1'b0, NormalBase + 64, 2, 0);
    step(3);
    safe_i = 1'b1;
    fires_at_safe = ar_fires;
    step(3);
    ar_ready_pct = 100;
    step(4);
    expect_that(ChkSafeRead, ar_fires == fires_at_safe + 1, "shown read not kept to its handshake");
  endtask

  task automatic case_safe_write();
    // Two released writes to one word: the second waits for the response of
    // the first, which comes after the safe state rose
    int fires_at_safe;
    reset_unit();
    b_lat_min = 30;
    b_lat_max = 30;
    hold_write(NormalBase, 1);
    hold_write(NormalBase, 2);
    hold_write(NormalBase + 8 * WordBytes, 3);
    pulse_release();
    while (aw_fires == 0) step();
    step(2);
    safe_i = 1'b1;
    fires_at_safe = aw_fires;
    step(80);
    expect_that(ChkSafeWrite, aw_fires == fires_at_safe, $sformatf(
                "%0d writes issued after the safe state rose", aw_fires - fires_at_safe));
    expect_that(ChkSafeWrite, wr_open == 0, "response of a write issued before the rise not taken");

    // An address shown before the rise stays, and its W beat is sent
    reset_unit();
    aw_ready_pct = 0;
    w_ready_pct  = 0;
    hold_write(NormalBase, 5);
    pulse_release();
    step(4);
    safe_i = 1'b1;
    fires_at_safe = aw_fires;
    step(3);
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    step(20);
    expect_that(ChkSafeWrite, aw_fires == fires_at_safe + 1 && b_count == 1,
                "shown write not kept to its handshake and response");
  endtask

  task automatic case_ack_discard();
    // The IACK lane mismatches at t. Acknowledges of the lost epoch keep
    // arriving until the pair votes again, and the replay takes the
    // interrupt once.
    int t;
    int want[$];
    reset_unit();
    pulse_ack(20);
    step(4);
    t = cycle;
    pulse_mismatch();
    step_to(t, 10);
    pulse_ack(21);
    step_to(t, 24);
    pulse_ack(22);
    step_to(t, 37);
    pulse_discard();
    pulse_ack(23);
    step_to(t, 40);
    voting_i = 1'b0;
    step_to(t, 52);
    pulse_ack(24);
    step_to(t, 198);
    pulse_ack(25);
    voting_i = 1'b1;
    step_to(t, 206);
    pulse_ack(26);
    step_to(t, 214);
    pulse_release();
    step(20);
    want = '{26};
    expect_acks(ChkAckDiscard, want);
  endtask

  task automatic case_ack_overflow();
    // Two acknowledges wait unreleased at a mismatch and three more follow
    // 4, 8 and 12 cycles after it
    int t;
    int want[$];
    reset_unit();
    pulse_ack(1);
    step(3);
    pulse_ack(2);
    step(3);
    t = cycle;
    pulse_mismatch();
    for (int k = 1; k <= 3; k++) begin
      step_to(t, 4 * k);
      pulse_ack(2 + k);
    end
    step_to(t, 20);
    pulse_discard();
    voting_i = 1'b0;
    step(30);
    voting_i = 1'b1;
    step(10);
    pulse_ack(9);
    step(5);
    pulse_release();
    step(20);
    want = '{9};
    expect_acks(ChkAckOverflow, want);
  endtask

  task automatic case_ack_burst();
    // One acknowledge a cycle in a normal epoch, before its halt lands
    int want[$];
    reset_unit();
    for (int k = 0; k < int'(AckBurst); k++) begin
      s_iack_valid_i = 1'b1;
      s_iack_i.cause = IrqCauseW'(k);
      want.push_back(k);
      step();
    end
    s_iack_valid_i = 1'b0;
    step(3);
    pulse_release();
    step(AckBurst + 10);
    expect_acks(ChkAckBurst, want);
  endtask

  task automatic case_write_limit();
    // A full release of writes to distinct words, answered 30 to 40 cycles
    // after the W beat
    int waited;
    reset_unit();
    b_lat_min = 30;
    b_lat_max = 40;
    aw_ready_pct = 80;
    w_ready_pct = 70;
    for (int k = 0; k < 30; k++) hold_write(NormalBase + longint'(k) * WordBytes, rand_range(0, 15));
    pulse_release();
    waited = 0;
    while (!(hold_empty_o && wr_open == 0) && waited < 5000) begin
      step();
      waited++;
    end
    expect_that(ChkWriteLimit, b_count == 30 && hold_empty_o, $sformatf(
                "%0d of 30 released writes answered", b_count));
  endtask

  task automatic case_read_limit();
    // Reads in dual mode reach the master at once; the bus voter keeps to
    // the limit, so the count at the master never passes it either
    int issued;
    reset_unit();
    r_lat = 40;
    issued = 0;
    while (issued < 3 * int'(Limit)) begin
      if (rd_open < int'(Limit) && !s_ar_valid_i) begin
        show_read(1'b0, NormalBase + longint'(issued) * 64, issued % 4, 0);
        issued++;
      end
      step();
      if (s_ar_fire) s_ar_valid_i = 1'b0;
    end
    step(200);
    expect_that(ChkReadLimit, rd_open == 0, "reads left unanswered");
  endtask

  // ==========================================================================
  // Interrupt hold and safe-state acknowledge cases
  // ==========================================================================

  // Queue depth and interrupt hold level, as the specification gives them
  localparam int AckQueueEntries = 32;
  localparam int AckHoldLevel = 26;

  // Pair model. The leading core takes an interrupt in every cycle in which
  // its request is high, which is the chip's level unless the unit holds it
  // (offset 0, so the same cycle). The record follows after the lag, and the
  // voted acknowledge reaches the unit S + 2 cycles later.
  bit storm_on;
  bit storm_irq;
  int storm_stagger;
  int storm_lag;
  int storm_cycle;
  int storm_next;
  int storm_due      [$];
  int storm_cause    [$];
  int storm_want     [$];

  function automatic void storm_step();
    storm_cycle++;
    if (storm_irq && !irq_hold_o) begin
      storm_due.push_back(storm_cycle + storm_lag + storm_stagger + 2);
      storm_cause.push_back(storm_next);
      storm_next = (storm_next + 1) % (2 ** IrqCauseW);
    end
    s_iack_valid_i = storm_due.size() != 0 && storm_due[0] == storm_cycle;
    if (s_iack_valid_i) begin
      void'(storm_due.pop_front());
      s_iack_i.cause = IrqCauseW'(storm_cause.pop_front());
      storm_want.push_back(int'(s_iack_i.cause));
    end
  endfunction

  always begin
    @(cycle_done);
    if (storm_on) storm_step();
  end

  // Queue occupancy from the handshakes alone: entered before this cycle
  // less those shown on the chip port up to this cycle, since the port
  // shows a popped entry one cycle later
  bit hold_watch;
  int hold_in;
  int hold_out;
  int hold_peak;

  function automatic void watch_acks();
    int held;
    if (safe_i) begin
      expect_that(ChkSafeAck, !irq_ack_valid_o, $sformatf(
                  "acknowledge %0d left in the safe state", irq_ack_cause_o));
    end
    if (!hold_watch) return;
    if (irq_ack_valid_o) hold_out++;
    held = hold_in - hold_out;
    if (held > hold_peak) hold_peak = held;
    expect_that(ChkAckHold, irq_hold_o == (held >= AckHoldLevel), $sformatf(
                "interrupt hold %0d with %0d acknowledges queued", irq_hold_o, held));
    expect_that(ChkAckQueue, held <= AckQueueEntries, $sformatf(
                "%0d acknowledges queued, %0d entries", held, AckQueueEntries));
    if (s_iack_valid_i) hold_in++;
  endfunction

  always begin
    @(cycle_done);
    #3;
    if (rst_ni) watch_acks();
  end

  task automatic storm_start(int stagger, int lag);
    reset_unit();
    storm_stagger = stagger;
    storm_lag = lag;
    storm_cycle = 0;
    storm_next = 0;
    storm_due.delete();
    storm_cause.delete();
    storm_want.delete();
    hold_in = 0;
    hold_out = 0;
    hold_watch = 1'b1;
    storm_irq = 1'b1;
    storm_on = 1'b1;
  endtask

  // The chip request falls, the acknowledges in flight arrive, the close
  // releases them, and every one must reach the chip once and in order
  task automatic storm_end(string what);
    storm_irq = 1'b0;
    step(12);
    pulse_release();
    step(AckQueueEntries + 10);
    expect_that(ChkAckQueue, acks_out == storm_want, $sformatf(
                "%s: %0d acknowledges left, %0d handed over", what, acks_out.size(),
                storm_want.size()));
    storm_on = 1'b0;
    hold_watch = 1'b0;
    s_iack_valid_i = 1'b0;
  endtask

  task automatic case_ack_hold();
    hold_peak = 0;

    // No close lands for a few hundred cycles, as in the stop step of a
    // rejoin, while the pair takes an interrupt in every cycle it can
    for (int stagger = 0; stagger <= int'(MaxStagger); stagger++) begin
      for (int lag = 0; lag <= 1; lag++) begin
        storm_start(stagger, lag);
        step(rand_range(200, 400));
        storm_end($sformatf("S = %0d, lag %0d", stagger, lag));
      end
    end

    // Closes land while the requests still come, so entries leave and enter
    // in one cycle
    for (int round = 0; round < 6; round++) begin
      storm_start(rand_range(0, int'(MaxStagger)), rand_range(0, 1));
      repeat (rand_range(4, 10)) begin
        step(rand_range(5, 80));
        pulse_release();
      end
      step(rand_range(50, 150));
      storm_end($sformatf("releases, S = %0d, lag %0d", storm_stagger, storm_lag));
    end

    // A device read waits in its bracket on an unsettled pair, then its
    // release drains the queue while the requests still come, and the read
    // goes out after the halt of its close
    storm_start(int'(MaxStagger), 1);
    settled_i = 1'b0;
    show_read(1'b1, DeviceBase, 3, 0);
    step(300);
    settled_i = 1'b1;
    step(60);
    storm_irq = 1'b0;
    step(12);
    halt_i = 1'b1;
    step();
    halt_i = 1'b0;
    while (!s_ar_fire) step();
    s_ar_valid_i = 1'b0;
    step(20);
    expect_that(ChkAckHold, ar_fires == 1, $sformatf("%0d device reads issued", ar_fires));
    storm_end("device-read bracket");
    $display("MEASURE rollback_rules_ack_peak_%s %0d of %0d entries", BuildName, hold_peak,
             AckQueueEntries);
  endtask

  task automatic case_safe_ack();
    int sent[$];
    bit prefix;

    // An acknowledge is held with a device read in its bracket. The safe
    // state rises before the pair settles, and the settle must release
    // neither the read nor the acknowledge.
    reset_unit();
    pulse_ack(3);
    step(2);
    settled_i = 1'b0;
    show_read(1'b1, DeviceBase, 1, 0);
    step(6);
    safe_i = 1'b1;
    step(4);
    settled_i = 1'b1;
    step(30);
    expect_that(ChkSafeAck, acks_out.size() == 0 && ar_fires == 0, $sformatf(
                "%0d acknowledges and %0d device reads left after the safe state rose",
                acks_out.size(), ar_fires));
    s_ar_valid_i = 1'b0;

    // The safe state rises while released acknowledges leave one a cycle
    reset_unit();
    sent.delete();
    for (int k = 0; k < 8; k++) begin
      pulse_ack(10 + k);
      sent.push_back(10 + k);
    end
    pulse_release();
    step(3);
    safe_i = 1'b1;
    step(20);
    prefix = acks_out.size() < sent.size();
    foreach (acks_out[k]) prefix &= acks_out[k] == sent[k];
    expect_that(ChkSafeAck, prefix, $sformatf(
                "%0d of %0d acknowledges left, or out of order", acks_out.size(), sent.size()));

    // TMR mode passes the acknowledge through, but not in the safe state
    reset_unit();
    dual_mode_i = 1'b0;
    step(4);
    safe_i = 1'b1;
    pulse_ack(5);
    step(4);
    expect_that(ChkSafeAck, acks_out.size() == 0, "TMR acknowledge passed in the safe state");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int    failed;
    string only;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // One case alone with +case=NAME, every case by default
    if (!$value$plusargs("case=%s", only)) only = "";
    reset_unit();
    if (only inside {"", "safe_read"}) case_safe_read();
    if (only inside {"", "safe_write"}) case_safe_write();
    if (only inside {"", "ack_discard"}) case_ack_discard();
    if (only inside {"", "ack_overflow"}) case_ack_overflow();
    if (only inside {"", "ack_burst"}) case_ack_burst();
    if (only inside {"", "write_limit"}) case_write_limit();
    if (only inside {"", "read_limit"}) case_read_limit();
    if (only inside {"", "ack_hold"}) case_ack_hold();
    if (only inside {"", "safe_ack"}) case_safe_ack();

    failed = 0;
    for (int k = 0; k < NumChecks; k++) begin
      if (only != "" && checks[k] == 0) continue;
      if (fails[k] != 0 || checks[k] == 0) begin
        failed++;
        $display("RESULT rollback_%s_%s FAIL %0d failed %0d of %0d checks", check_name[k],
                 BuildName, seed, fails[k], checks[k]);
      end else begin
        $display("RESULT rollback_%s_%s PASS %0d checks", check_name[k], BuildName, checks[k]);
      end
    end
    if (failed != 0) $fatal(1, "rollback rule cases failed");
    $finish;
  end

endmodule
