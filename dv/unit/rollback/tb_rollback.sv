// ============================================================================
// tb_rollback.sv  Unit testbench of the rollback unit
// ============================================================================

`include "opk_typedef.svh"

module tb_rollback
  import opk_pkg::*;
#(
    parameter bit Small = 1'b0
);

  `include "rollback_harness.svh"

  // Reset falls at 1 ps, so that flops behind a closed clock gate see the
  // edge of their asynchronous reset
  initial #1 rst_ni = 1'b0;

  // ==========================================================================
  // Test constants
  // ==========================================================================

  localparam int unsigned Lanes = DataW / WordW;
  localparam int unsigned Entries = Cfg.hold_entries;

  // Close trigger rules, epoch margin included
  localparam int unsigned HighWater = Cfg.hold_high_water;
  localparam int unsigned EpochMargin = 16 + 8 * Cfg.ret_lanes + Cfg.ret_lanes - 1;
  localparam int unsigned IdleLimit = 64;
  localparam int unsigned CloseWatchdog = 3000;

  // Entries that stores can still need once the high-water mark is reached,
  // on the leading core's timeline at the largest stagger: the handshakes
  // from S + 2 cycles before the mark to the halt 4 cycles after it, the two
  // retired stores a core may hold and the 16 instructions a halt lets finish
  localparam int unsigned MaxStagger = 3;
  localparam int unsigned VoterCycles = 2;
  localparam int unsigned HaltCycles = 4;
  localparam int unsigned CoreHeldStores = 2;
  localparam int unsigned HaltRetires = 16;
  localparam int unsigned StoresAfterMark = MaxStagger + VoterCycles + HaltCycles + 1
                                          + CoreHeldStores + HaltRetires;

  localparam longint OtherPage = 64'h8001_0000;
  localparam int unsigned PoolLines = 6;
  localparam int unsigned DeviceRegs = 4;
  localparam int unsigned ReadIds = 4;
  localparam int unsigned MaxCycles = 400000;

  typedef logic [WordW-1:0] word_t;
  typedef logic [DataW-1:0] data_t;
  typedef logic [BusBytes-1:0] strb_t;

  // ==========================================================================
  // Records
  // ==========================================================================

  class write_rec;
    opk_ax_t aw;
    opk_w_t  w;
    longint  word;
    bit      device;
    int      serial;
  endclass

  class read_rec;
    opk_ax_t ar;
    bit      device;
    int      beats;
    int      next_beat;
    data_t   expect_data[$];
    strb_t   expect_mask[$];
    int      serial;
    bit      full_limit;
    bit      snapshot;
  endclass

  class slave_read;
    int    id;
    int    beats;
    int    sent;
    int    ready_cycle;
    data_t data[$];
  endclass

  class slave_write;
    opk_ax_t aw;
    opk_w_t  w;
    int      ready_cycle;
    bit      error;
  endclass

  // ==========================================================================
  // Check bookkeeping
  // ==========================================================================

  typedef enum int {
    ChkReadValue,
    ChkMemory,
    ChkDrainOrder,
    ChkWordOrder,
    ChkDeviceOrder,
    ChkOkayOrder,
    ChkNoStall,
    ChkClose,
    ChkPass,
    ChkAck,
    ChkBusError,
    ChkDoneCount,
    ChkDevDrop,
    ChkSafe,
    ChkEpochLength,
    ChkWatchdog,
    ChkCloseFill,
    ChkDevHalt,
    ChkBracketSafe,
    ChkCloseWatchdog,
    ChkMergeIssue,
    ChkMergeData,
    ChkFullIssue,
    ChkFullData,
    ChkFullReach,
    NumChecks
  } check_e;

  string check_name[NumChecks] = '{
      "read_value",
      "memory_after_drain",
      "drain_program_order",
      "slave_word_order",
      "device_order",
      "okay_per_id_order",
      "no_r_stall",
      "close_triggers",
      "tmr_pass_through",
      "ack_release",
      "bus_error",
      "done_counts",
      "device_read_drop",
      "safe_request",
      "epoch_length",
      "watchdog",
      "close_fill",
      "device_read_after_halt",
      "bracket_safe_code",
      "close_watchdog",
      "merge_issue_cycle",
      "merge_read_complete",
      "merge_full_limit",
      "merge_full_limit_data",
      "merge_full_limit_reach"
  };

  `include "rollback_checks.svh"

  function automatic bit chance(int percent);
    return ($urandom % 1000) < percent;
  endfunction

  // ==========================================================================
  // Memories
  // ==========================================================================

  // Sequential reference, its checkpoint and the slave's memory, all word
  // addressed. Untouched words read a fixed pattern of their address.
  word_t ref_mem[longint];
  word_t ckpt_mem[longint];
  word_t slave_mem[longint];
  int    slave_dev_reads;
  int    expect_dev_reads;

  function automatic word_t initial_word(longint word);
    return word_t'({word[31:0] * 32'h9E37_79B1, word[31:0] ^ 32'h5A5A_0F0F});
  endfunction

  function automatic word_t ref_word(longint word);
    return ref_mem.exists(word) ? ref_mem[word] : initial_word(word);
  endfunction

  function automatic word_t slave_word(longint word);
    return slave_mem.exists(word) ? slave_mem[word] : initial_word(word);
  endfunction

  function automatic longint beat_addr(opk_ax_t ax, int beat);
    longint start;
    longint total;
    start = longint'(ax.addr) & ~longint'(BusBytes - 1);
    if (ax.len == 0 || ax.burst == 2'b00) return start;
    total = longint'(ax.len + 1) * BusBytes;
    if (ax.burst == 2'b10) begin
      return (start & ~(total - 1)) | ((start + beat * BusBytes) & (total - 1));
    end
    return start + beat * BusBytes;
  endfunction

  // ==========================================================================
  // Stimulus state
  // ==========================================================================

  // Core side: one voted request presented at a time, in program order
  bit aw_present, aw_taken, w_taken;
  write_rec cur_write;
  bit       ar_present;
  read_rec  cur_read;
  bit       iack_pulse;
  int       iack_cause;

  read_rec  reads_by_id      [int][$];
  int       reads_out;
  int       serial;
  bit       dev_read_pending;
  read_rec  dev_read;
  bit       dev_wait;
  bit       epoch_dev_read;
  int       epoch_acks;

  write_rec held_writes      [$];
  write_rec drain_expect     [$];
  write_rec okay_expect      [$];
  int       held_acks        [$];
  int       released_acks    [$];

  int writes_accepted, reads_accepted, b_dones, r_dones, dropped_reads;

  // Slave side
  opk_ax_t    slave_aw_q   [$];
  opk_w_t     slave_w_q    [$];
  slave_write slave_pending[int][$];
  slave_read  slave_reads  [int][$];
  bit         b_present;
  slave_write b_cur;
  bit         r_present;
  int         r_id_cur;
  int errors_injected, errors_seen;
  int slave_burst_gap;
  int slave_read_latency = 10;

  // Engine and retire model
  typedef enum int {
    EngRun,
    EngHalt,
    EngAct,
    EngDrain,
    EngDirected
  } engine_e;

  engine_e engine;
  bit      engine_rollback;
  int      engine_wait;
  int      halt_retire_cycles;
  int      idle_stretch;
  int      settled_low;
  int      act_step;
  bit      full_rate;
  bit      tmr_phase;
  bit      stop_gen;
  bit      force_close;
  bit want_mismatch, want_hold_release, want_hold_discard, want_dual_mode;
  bit want_halt, want_resume, want_safe, resume_next;
  bit                              m_halt_open;
  opk_fault_code_t                 safe_codes        [$];
  logic            [EpochLenW-1:0] want_epoch_len;
  bit                              dev_read_started;
  bit                              chip_ready;
  int                              drain_check_timer;

  // Close trigger mirror
  int                              m_ret_count;
  int                              m_idle;
  bit                              m_close_req;
  bit                              m_lost;
  int                              held_count;
  int                              epoch_retires;
  bit settled_prev, mismatch_prev;

  // Latency measurement
  int r_fire_cycles[$];
  int r_latency_max_dual, r_latency_max_tmr;
  int r_beats_dual, r_beats_tmr;
  int full_rate_beats, full_rate_cycles;

  // Reads at the outstanding limit
  int full_snapshots_out, full_snapshots_peak;
  int full_limit_hits, full_reads_shown, full_wait_max;

  // ==========================================================================
  // Request generation
  // ==========================================================================

  function automatic longint pool_line(int index);
    if (index == PoolLines - 1) return OtherPage;
    return NormalBase + longint'(index) * LineBytes;
  endfunction

  function automatic write_rec make_write(bit device);
    write_rec wr;
    int size_log;
    int offset;
    longint addr;
    word_t value;
    int lane;
    wr = new();
    wr.device = device;
    wr.serial = serial++;
    if (device) begin
      addr = DeviceBase + longint'(rand_range(0, DeviceRegs - 1)) * WordBytes;
      size_log = $clog2(WordBytes);
    end else begin
      addr = pool_line(rand_range(0, PoolLines - 1)) +
          longint'(rand_range(0, LineBytes / WordBytes - 1)) * WordBytes;
      size_log = rand_range(0, $clog2(WordBytes));
    end
    offset = (rand_range(0, WordBytes - 1) >> size_log) << size_log;
    addr += offset;
    wr.word = addr / WordBytes;
    wr.aw = '0;
    wr.aw.id = IdW'(rand_range(0, 2 ** IdW - 1));
    wr.aw.addr = Cfg.axi_addr_w'(addr);
    wr.aw.size = AxiSizeW'(size_log);
    wr.aw.burst = AxiBurstIncr;
    wr.aw.cache = device ? CacheDevice : CacheNormal;
    wr.aw.prot = AxiProtW'($urandom);
    wr.aw.qos = AxiQosW'($urandom);
    for (int i = 0; i < DataW / 32; i++) wr.w.data[i*32+:32] = $urandom;
    lane = int'((addr % BusBytes) / WordBytes);
    wr.w.strb = '0;
    for (int b = 0; b < (1 << size_log); b++) wr.w.strb[lane*WordBytes+offset+b] = 1'b1;
    wr.w.last = 1'b1;
    // Sequential reference at program order
    value = ref_word(wr.word);
    for (int b = 0; b < WordBytes; b++) begin
      if (wr.w.strb[lane*WordBytes+b]) value[b*8+:8] = wr.w.data[(lane*WordBytes+b)*8+:8];
    end
    ref_mem[wr.word] = value;
    return wr;
  endfunction

  function automatic read_rec make_read(bit device);
    read_rec rd;
    int kind;
    longint addr;
    int size_log;
    rd = new();
    rd.device = device;
    rd.serial = serial++;
    rd.ar = '0;
    rd.ar.id = IdW'(rand_range(0, ReadIds - 1));
    rd.ar.cache = device ? CacheDevice : CacheNormal;
    rd.ar.burst = AxiBurstIncr;
    if (device) begin
      addr = DeviceBase + longint'(rand_range(0, DeviceRegs - 1)) * WordBytes;
      rd.ar.size = AxiSizeW'($clog2(WordBytes));
      rd.ar.len = 0;
    end else begin
      addr = pool_line(rand_range(0, PoolLines - 1));
      kind = rand_range(0, 3);
      case (kind)
        0: begin
          rd.ar.len  = AxiLenW'(LineBeats - 1);
          rd.ar.size = AxiSizeW'($clog2(BusBytes));
        end
        1: begin
          addr += longint'(rand_range(0, LineBeats - 1)) * BusBytes;
          rd.ar.len   = AxiLenW'(LineBeats - 1);
          rd.ar.size  = AxiSizeW'($clog2(BusBytes));
          rd.ar.burst = 2'b10;
        end
        2: begin
          addr += longint'(rand_range(0, LineBeats - 1)) * BusBytes;
          rd.ar.len  = 0;
          rd.ar.size = AxiSizeW'($clog2(BusBytes));
        end
        default: begin
          size_log = rand_range(0, $clog2(WordBytes));
          addr += longint'(rand_range(0, LineBytes / (1 << size_log) - 1)) * (1 << size_log);
          rd.ar.len  = 0;
          rd.ar.size = AxiSizeW'(size_log);
        end
      endcase
    end
    rd.ar.addr = Cfg.axi_addr_w'(addr);
    expect_beats(rd);
    return rd;
  endfunction

  // Expected beats of a read from the sequential reference
  function automatic void expect_beats(read_rec rd);
    longint addr;
    addr = longint'(rd.ar.addr);
    rd.beats = int'(rd.ar.len) + 1;
    rd.next_beat = 0;
    for (int j = 0; j < rd.beats; j++) begin
      longint base;
      data_t  data;
      strb_t  mask;
      base = beat_addr(rd.ar, j);
      for (int l = 0; l < Lanes; l++) data[l*WordW+:WordW] = ref_word(base / WordBytes + l);
      mask = '1;
      if (rd.ar.len == 0 && int'(rd.ar.size) < $clog2(BusBytes)) begin
        mask = '0;
        for (int b = 0; b < (1 << rd.ar.size); b++) mask[int'(addr%BusBytes)+b] = 1'b1;
      end
      rd.expect_data.push_back(data);
      rd.expect_mask.push_back(mask);
    end
  endfunction

  // ==========================================================================
  // Drive
  // ==========================================================================

  function automatic void drive_inputs();
    s_aw_valid_i   = aw_present && !aw_taken;
    s_w_valid_i    = aw_present && !w_taken;
    s_aw_i         = aw_present ? cur_write.aw : opk_ax_t'($urandom);
    s_w_i          = aw_present ? cur_write.w : opk_w_t'('0);
    s_ar_valid_i   = ar_present;
    s_ar_i         = ar_present ? cur_read.ar : opk_ax_t'($urandom);
    s_iack_valid_i = iack_pulse;
    s_iack_i.cause = IrqCauseW'(iack_cause);

    m_aw_ready_i   = full_rate || chance(700);
    m_w_ready_i    = full_rate || chance(700);
    m_ar_ready_i   = full_rate || chip_ready || chance(650);
    c_r_ready_i    = full_rate || chance(800);
    c_b_ready_i    = chance(750);

    // Write response
    if (!b_present) begin
      int ids[$];
      foreach (slave_pending[id]) begin
        if (slave_pending[id].size() != 0 && slave_pending[id][0].ready_cycle <= cycle)
          ids.push_back(id);
      end
      if (ids.size() != 0 && chance(800)) begin
        int pick;
        pick = ids[$urandom%ids.size()];
        b_cur = slave_pending[pick].pop_front();
        b_present = 1'b1;
      end
    end
    m_b_valid_i = b_present;
    m_b_i.id = b_present ? IdW'(b_cur.aw.id) : IdW'($urandom);
    m_b_i.resp = (b_present && b_cur.error) ? AxiRespSlvErr : AxiRespOkay;

    // Read data, interleaved across IDs
    if (!r_present) begin
      int ids[$];
      foreach (slave_reads[id]) begin
        if (slave_reads[id].size() != 0 && slave_reads[id][0].ready_cycle <= cycle)
          ids.push_back(id);
      end
      if (ids.size() != 0 && (full_rate || chance(750))) begin
        r_id_cur  = ids[$urandom%ids.size()];
        r_present = 1'b1;
      end
    end
    m_r_valid_i = r_present;
    if (r_present) begin
      slave_read sr;
      sr = slave_reads[r_id_cur][0];
      m_r_i.id = IdW'(sr.id);
      m_r_i.data = sr.data[sr.sent];
      m_r_i.resp = AxiRespOkay;
      m_r_i.last = sr.sent == sr.beats - 1;
    end else begin
      m_r_i = '0;
      m_r_i.id = IdW'($urandom);
    end

    // Retires of the leading core
    lead_ret_i = '0;
    if (engine == EngRun && !tmr_phase && idle_stretch == 0) begin
      for (int l = 0; l < Cfg.ret_lanes; l++) lead_ret_i[l] = chance(600);
      if (Cfg.ret_lanes > 1 && !lead_ret_i[0]) lead_ret_i = '0;
    end else if (engine == EngHalt && halt_retire_cycles > 0) begin
      lead_ret_i[0] = chance(700);
    end

    settled_i = settled_low == 0;
    mismatch_i = want_mismatch;
    // The pair leaves the vote from the mismatch through the discard
    voting_i = !(want_mismatch || m_lost || want_hold_discard);
    hold_release_i = want_hold_release;
    hold_discard_i = want_hold_discard;
    halt_i = want_halt;
    resume_i = want_resume;
    safe_i = want_safe;
    dual_mode_i = want_dual_mode;
    epoch_len_i = want_epoch_len;
  endfunction

  // ==========================================================================
  // Slave model
  // ==========================================================================

  function automatic bit slave_has_pending();
    foreach (slave_pending[id]) if (slave_pending[id].size() != 0) return 1'b1;
    return b_present || slave_aw_q.size() != 0 || slave_w_q.size() != 0;
  endfunction

  function automatic int master_writes();
    int open;
    open = slave_aw_q.size() + int'(b_present);
    foreach (slave_pending[id]) open += slave_pending[id].size();
    return open;
  endfunction

  function automatic bit slave_word_pending(longint word, bit any);
    foreach (slave_pending[id]) begin
      foreach (slave_pending[id][i]) begin
        if (any || (longint'(slave_pending[id][i].aw.addr) / WordBytes) == word) return 1'b1;
      end
    end
    if (b_present && (any || (longint'(b_cur.aw.addr) / WordBytes) == word)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void slave_take_write(opk_ax_t aw, opk_w_t w);
    slave_write sw;
    longint word;
    bit device;
    word   = longint'(aw.addr) / WordBytes;
    device = !aw.cache[1];
    if (!tmr_phase) begin
      write_rec wr;
      // Exactly the next released write, in program order
      expect_that(ChkDrainOrder, drain_expect.size() != 0,
                  "write reached the slave with none released");
      if (drain_expect.size() != 0) begin
        wr = drain_expect.pop_front();
        expect_that(ChkDrainOrder,
                    aw.addr == wr.aw.addr && aw.id == wr.aw.id && aw.size == wr.aw.size
                    && aw.cache == wr.aw.cache && aw.prot == wr.aw.prot && aw.qos == wr.aw.qos
                    && aw.len == 0 && w.strb == wr.w.strb && w.last
                    && ((w.data ^ wr.w.data) & strb_bits(
                    w.strb)) == '0, $sformatf(
                    "write %0d expected at %h, seen id %0d addr %h strb %h",
                    wr.serial,
                    wr.aw.addr,
                    aw.id,
                    aw.addr,
                    w.strb
                    ));
      end
      if (device) begin
        expect_that(ChkDeviceOrder, !slave_word_pending(word, 1'b1), $sformatf(
                    "device write to %h issued before older writes completed", aw.addr));
      end else begin
        expect_that(ChkWordOrder, !slave_word_pending(word, 1'b0), $sformatf(
                    "write to word %h issued before the older write's response", aw.addr));
      end
    end
    sw = new();
    sw.aw = aw;
    sw.w = w;
    sw.ready_cycle = cycle + rand_range(1, 12);
    sw.error = !tmr_phase && chance(20);
    slave_pending[int'(aw.id)].push_back(sw);
  endfunction

  function automatic data_t strb_bits(strb_t strb);
    data_t bits;
    for (int b = 0; b < BusBytes; b++) bits[b*8+:8] = {8{strb[b]}};
    return bits;
  endfunction

  function automatic void slave_apply(slave_write sw);
    longint word;
    word_t value;
    int lane;
    word  = longint'(sw.aw.addr) / WordBytes;
    lane  = int'((longint'(sw.aw.addr) % BusBytes) / WordBytes);
    value = slave_word(word);
    for (int b = 0; b < WordBytes; b++) begin
      if (sw.w.strb[lane*WordBytes+b]) value[b*8+:8] = sw.w.data[(lane*WordBytes+b)*8+:8];
    end
    slave_mem[word] = value;
  endfunction

  function automatic void slave_take_read(opk_ax_t ar);
    slave_read sr;
    sr = new();
    sr.id = int'(ar.id);
    sr.beats = int'(ar.len) + 1;
    sr.sent = 0;
    sr.ready_cycle = cycle + (full_rate ? 1 : rand_range(1, slave_read_latency));
    // Memory is sampled when the read is accepted, the earliest legal point
    for (int j = 0; j < sr.beats; j++) begin
      longint base;
      data_t  data;
      base = beat_addr(ar, j);
      for (int l = 0; l < Lanes; l++) data[l*WordW+:WordW] = slave_word(base / WordBytes + l);
      sr.data.push_back(data);
    end
    if (!ar.cache[1] && !tmr_phase) begin
      slave_dev_reads++;
      expect_that(ChkDeviceOrder, !slave_word_pending(0, 1'b1) && drain_expect.size() == 0,
                  $sformatf("device read of %h issued with older writes open", ar.addr));
    end
    slave_reads[sr.id].push_back(sr);
  endfunction

  // ==========================================================================
  // Close trigger mirror
  // ==========================================================================

  bit dev_done_now;
  bit dev_write_now;

  // From a mismatch to the discard the epoch is lost: no close request, and
  // a held device read is dropped
  function automatic bit epoch_lost();
    return (mismatch_i && dual_mode_i) || m_lost;
  endfunction

  function automatic void update_lost();
    if (hold_discard_i || !dual_mode_i) m_lost = 1'b0;
    else if (mismatch_i) m_lost = 1'b1;
  endfunction

  function automatic void mirror_close(int held_before);
    int count_after;
    bit trigger;
    bit epoch_end;
    bit lost;
    int lanes;
    lanes = $countones(lead_ret_i);
    epoch_end = hold_release_i || hold_discard_i || !dual_mode_i;
    lost = epoch_lost();
    count_after = m_ret_count + lanes;
    trigger = (count_after != 0 && count_after + EpochMargin >= int'(epoch_len_i))
           || held_before >= HighWater || dev_write_now || (dual_mode_i && s_iack_valid_i)
           || (dev_read_started && dev_read_pending) || dev_done_now || m_idle == IdleLimit;
    expect_that(ChkClose, close_req_o == m_close_req, $sformatf(
                "close request %0d, rules give %0d (retires %0d held %0d idle %0d)",
                close_req_o,
                m_close_req,
                m_ret_count,
                held_before,
                m_idle
                ));
    if (epoch_end) begin
      m_close_req = 1'b0;
      m_ret_count = 0;
    end else begin
      m_close_req = !lost && (m_close_req || trigger);
      m_ret_count = count_after;
    end
    if (!dual_mode_i || lanes != 0 || held_before == 0 || epoch_end) m_idle = 0;
    else if (m_idle != IdleLimit) m_idle++;
  endfunction

  // ==========================================================================
  // Sample and update
  // ==========================================================================

  function automatic bit quiet_for_close();
    return !aw_present && !ar_present && reads_out == 0 && !dev_read_pending && okay_expect.size() == 0;
  endfunction

  function automatic void sample_and_update();
    bit aw_fire, w_fire, ar_fire, m_aw_fire, m_w_fire, m_ar_fire, m_b_fire, c_r_fire, c_b_fire;
    int held_before;
    held_before = held_count;
    aw_fire   = s_aw_valid_i && s_aw_ready_o;
    w_fire    = s_w_valid_i && s_w_ready_o;
    ar_fire   = s_ar_valid_i && s_ar_ready_o;
    m_aw_fire = m_aw_valid_o && m_aw_ready_i;
    m_w_fire  = m_w_valid_o && m_w_ready_i;
    m_ar_fire = m_ar_valid_o && m_ar_ready_i;
    m_b_fire  = m_b_valid_i && m_b_ready_o;
    c_r_fire  = c_r_valid_o && c_r_ready_i;
    c_b_fire  = c_b_valid_o && c_b_ready_i;
    dev_done_now = 1'b0;
    dev_write_now = 1'b0;

    // ------------------------------------------------------------------------
    // Same-cycle paths
    // ------------------------------------------------------------------------
    if (tmr_phase) begin
      expect_that(ChkPass,
                  m_aw_valid_o == s_aw_valid_i && (!s_aw_valid_i || m_aw_o == s_aw_i)
                  && s_aw_ready_o == m_aw_ready_i,
                  "AW not passed in the same cycle");
      expect_that(ChkPass,
                  m_w_valid_o == s_w_valid_i && (!s_w_valid_i || m_w_o == s_w_i)
                  && s_w_ready_o == m_w_ready_i,
                  "W not passed in the same cycle");
      expect_that(ChkPass,
                  m_ar_valid_o == s_ar_valid_i && (!s_ar_valid_i || m_ar_o == s_ar_i)
                  && s_ar_ready_o == m_ar_ready_i,
                  "AR not passed in the same cycle");
      expect_that(ChkPass,
                  c_b_valid_o == m_b_valid_i && (!m_b_valid_i || c_b_o == m_b_i)
                  && m_b_ready_o == c_b_ready_i,
                  "B not passed in the same cycle");
      expect_that(ChkPass, c_r_valid_o == m_r_valid_i && (!m_r_valid_i || c_r_o == m_r_i),
                  "R not passed unchanged in the same cycle");
      expect_that(ChkPass,
                  irq_ack_valid_o == s_iack_valid_i
                  && (!s_iack_valid_i || irq_ack_cause_o == s_iack_i.cause),
                  "acknowledge not passed in the same cycle");
    end
    expect_that(ChkNoStall, m_r_ready_o == c_r_ready_i,
                "voted R ready differs from the core-side ready");
    expect_that(ChkNoStall,
                c_r_valid_o == m_r_valid_i && (!m_r_valid_i || (c_r_o.id == m_r_i.id
                && c_r_o.last == m_r_i.last && c_r_o.resp == m_r_i.resp)),
                "R beat not presented in the cycle it arrived");
    // Added R latency: voted handshakes and core-side handshakes paired in order
    if (m_r_valid_i && m_r_ready_o) r_fire_cycles.push_back(cycle);
    if (c_r_fire && r_fire_cycles.size() != 0) begin
      int latency;
      latency = cycle - r_fire_cycles.pop_front();
      if (tmr_phase) begin
        r_beats_tmr++;
        if (latency > r_latency_max_tmr) r_latency_max_tmr = latency;
      end else begin
        r_beats_dual++;
        if (latency > r_latency_max_dual) r_latency_max_dual = latency;
      end
    end
    if (full_rate) begin
      full_rate_cycles++;
      if (c_r_fire) full_rate_beats++;
    end
    if (!tmr_phase && engine != EngDirected) begin
      expect_that(ChkSafe, !safe_req_o, "safe request without a mismatch in a device-read bracket");
    end

    // ------------------------------------------------------------------------
    // Core side
    // ------------------------------------------------------------------------
    if (aw_fire) aw_taken = 1'b1;
    if (w_fire) w_taken = 1'b1;
    if (aw_present && aw_taken && w_taken) begin
      aw_present = 1'b0;
      writes_accepted++;
      if (!tmr_phase) begin
        held_writes.push_back(cur_write);
        okay_expect.push_back(cur_write);
        held_count++;
        if (cur_write.device) dev_write_now = 1'b1;
      end
    end
    if (ar_fire) begin
      ar_present = 1'b0;
      reads_accepted++;
      if (!tmr_phase && !m_ar_fire) begin
        // Only a device read held in its bracket may be dropped, at a discard
        expect_that(ChkDevDrop, cur_read.device && (hold_discard_i || epoch_lost()) && dev_wait,
                    "read taken without reaching the master");
        dev_read_pending = 1'b0;
        dropped_reads++;
      end else if (!tmr_phase) begin
        expect_that(ChkDevDrop, m_ar_o == cur_read.ar, "read reached the master changed");
        if (cur_read.device) begin
          expect_that(ChkDevHalt, m_halt_open, "device read issued before the halt of its close");
        end
      end
      if (m_ar_fire) begin
        reads_by_id[int'(cur_read.ar.id)].push_back(cur_read);
        reads_out++;
        if (cur_read.snapshot) begin
          full_snapshots_out++;
          if (full_snapshots_out > full_snapshots_peak) full_snapshots_peak = full_snapshots_out;
        end
      end
    end
    if (iack_pulse && !tmr_phase) begin
      held_acks.push_back(iack_cause);
    end
    iack_pulse = 1'b0;

    if (c_b_fire) begin
      if (!tmr_phase) begin
        int found;
        found = -1;
        foreach (okay_expect[i]) begin
          if (found < 0 && okay_expect[i].aw.id == c_b_o.id) found = i;
        end
        expect_that(ChkOkayOrder, found >= 0 && c_b_o.resp == AxiRespOkay, $sformatf(
                    "early response id %0d resp %0d matches no held write", c_b_o.id, c_b_o.resp));
        if (found >= 0) okay_expect.delete(found);
      end
    end
    if (s_b_done_o) begin
      b_dones++;
      expect_that(ChkDoneCount, c_b_fire || !tmr_phase, "write completion without a response");
    end
    if (s_r_done_o) r_dones++;

    if (c_r_fire) begin
      int id;
      id = int'(c_r_o.id);
      if (!tmr_phase) begin
        expect_that(ChkReadValue, reads_by_id.exists(id) && reads_by_id[id].size() != 0, $sformatf(
                    "read data for id %0d with no read open", id));
      end
      if (reads_by_id.exists(id) && reads_by_id[id].size() != 0) begin
        read_rec rd;
        int j;
        rd = reads_by_id[id][0];
        j  = rd.next_beat;
        if (!tmr_phase) begin
          data_t diff;
          diff = (c_r_o.data ^ rd.expect_data[j]) & strb_bits(rd.expect_mask[j]);
          expect_that(rd.full_limit ? ChkFullData : ChkReadValue,
                      diff == '0 && c_r_o.last == (j == rd.beats - 1), $sformatf(
                      "read %0d beat %0d at %h: seen %h expected %h mask %h",
                      rd.serial,
                      j,
                      beat_addr(
                          rd.ar, j
                      ),
                      c_r_o.data,
                      rd.expect_data[j],
                      rd.expect_mask[j]
                      ));
        end
        rd.next_beat++;
        if (rd.next_beat == rd.beats) begin
          void'(reads_by_id[id].pop_front());
          reads_out--;
          if (rd.snapshot) full_snapshots_out--;
          if (rd.device && !tmr_phase) begin
            dev_read_pending = 1'b0;
            dev_done_now = 1'b1;
            expect_dev_reads++;
          end
        end
      end
    end

    // ------------------------------------------------------------------------
    // Master side
    // ------------------------------------------------------------------------
    if (m_aw_fire) slave_aw_q.push_back(m_aw_o);
    if (m_w_fire) slave_w_q.push_back(m_w_o);
    while (slave_aw_q.size() != 0 && slave_w_q.size() != 0) begin
      slave_take_write(slave_aw_q.pop_front(), slave_w_q.pop_front());
    end
    if (m_ar_fire) slave_take_read(m_ar_o);
    if (m_b_fire) begin
      slave_apply(b_cur);
      if (b_cur.error) errors_injected++;
      b_present = 1'b0;
    end
    if (m_r_valid_i && m_r_ready_o) begin
      slave_read sr;
      sr = slave_reads[r_id_cur][0];
      sr.sent++;
      if (sr.sent == sr.beats) void'(slave_reads[r_id_cur].pop_front());
      r_present = 1'b0;
    end
    if (code_valid_o) begin
      if (code_o.kind == OPK_FAULT_BUS_ERROR) begin
        errors_seen++;
        expect_that(ChkBusError, code_o.core == OpkCoreNone && code_o.lane == OPK_LANE_AW,
                    "bus error code fields");
      end else begin
        safe_codes.push_back(code_o);
        expect_that(ChkBusError, engine == EngDirected, $sformatf(
                    "code kind %0d outside a directed case", code_o.kind));
      end
    end
    if (irq_ack_valid_o && !tmr_phase) begin
      expect_that(ChkAck, released_acks.size() != 0 && released_acks[0] == int'(irq_ack_cause_o),
                  $sformatf(
                  "acknowledge %0d reached the chip unreleased or out of order", irq_ack_cause_o));
      if (released_acks.size() != 0) void'(released_acks.pop_front());
    end

    // ------------------------------------------------------------------------
    // Epoch events
    // ------------------------------------------------------------------------
    if (hold_release_i) begin
      held_count = 0;
      while (held_writes.size() != 0) drain_expect.push_back(held_writes.pop_front());
      while (held_acks.size() != 0) released_acks.push_back(held_acks.pop_front());
      ckpt_mem = ref_mem;
      epoch_dev_read = 1'b0;
      epoch_acks = 0;
      epoch_retires = 0;
    end
    if (hold_discard_i) begin
      held_count = 0;
      while (held_writes.size() != 0) begin
        write_rec wr;
        wr = held_writes.pop_back();
        foreach (okay_expect[i]) begin
          if (okay_expect[i] == wr) begin
            okay_expect.delete(i);
            break;
          end
        end
      end
      held_acks.delete();
      ref_mem = ckpt_mem;
      epoch_acks = 0;
      epoch_retires = 0;
    end

    // Device-read bracket: released once settled and no mismatch for two cycles
    if (dev_wait) begin
      if (hold_discard_i || epoch_lost()) begin
        dev_wait = 1'b0;
      end else if (settled_i && settled_prev && !mismatch_i && !mismatch_prev) begin
        dev_wait   = 1'b0;
        held_count = 0;
        while (held_writes.size() != 0) drain_expect.push_back(held_writes.pop_front());
        while (held_acks.size() != 0) released_acks.push_back(held_acks.pop_front());
      end
    end
    if (ar_present && cur_read.device && !dev_wait && !tmr_phase && !dev_read_started) begin
      dev_wait = 1'b1;
      dev_read_started = 1'b1;
    end
    if (!tmr_phase) mirror_close(held_before);
    if (resume_i || hold_release_i || hold_discard_i || !dual_mode_i) m_halt_open = 1'b0;
    else if (halt_i) m_halt_open = 1'b1;
    update_lost();
    settled_prev  = settled_i;
    mismatch_prev = mismatch_i;
    epoch_retires += $countones(lead_ret_i);
  endfunction

  // ==========================================================================
  // Core program and engine
  // ==========================================================================

  function automatic void generate_request();
    int pick;
    if (stop_gen || engine != EngRun || aw_present || ar_present || dev_read_pending) return;
    // The cores are halted at a close and held at a rollback
    if (want_hold_release || want_hold_discard) return;
    // The cores halt after a device read retires, so nothing follows before the close
    if (epoch_dev_read) return;
    if (tmr_phase && slave_has_pending() && chance(300)) return;
    // In TMR mode the bus voter keeps to the outstanding limit
    if (tmr_phase && master_writes() >= int'(Cfg.outstanding)) return;
    pick = rand_range(0, 999);
    if (pick < 380) begin
      // Stores issue only after every older load returned
      if (reads_out == 0 || tmr_phase) begin
        cur_write = make_write(1'b0);
        aw_present = 1'b1;
        aw_taken = 1'b0;
        w_taken = 1'b0;
      end
    end else if (pick < 760) begin
      if (reads_out < int'(Cfg.outstanding)) begin
        cur_read   = make_read(1'b0);
        ar_present = 1'b1;
      end
    end else if (pick < 790) begin
      if (reads_out == 0) begin
        cur_write = make_write(1'b1);
        aw_present = 1'b1;
        aw_taken = 1'b0;
        w_taken = 1'b0;
      end
    end else if (pick < 815) begin
      if (reads_out == 0 && !tmr_phase) begin
        cur_read = make_read(1'b1);
        ar_present = 1'b1;
        dev_read_pending = 1'b1;
        dev_read_started = 1'b0;
        dev_read = cur_read;
        epoch_dev_read = 1'b1;
      end
    end else if (pick < 830) begin
      if (epoch_acks < 2) begin
        iack_pulse = 1'b1;
        iack_cause = rand_range(0, 31);
        if (!tmr_phase) epoch_acks++;
      end
    end
  endfunction

  function automatic void run_engine();
    if (settled_low > 0) settled_low--;
    if (idle_stretch > 0) idle_stretch--;
    if (engine == EngDirected) return;
    want_mismatch = 1'b0;
    want_hold_release = 1'b0;
    want_hold_discard = 1'b0;
    want_halt = 1'b0;
    want_resume = resume_next;
    resume_next = 1'b0;
    case (engine)
      EngRun: begin
        if (!tmr_phase) begin
          if (settled_low == 0 && chance(15)) settled_low = rand_range(1, 6);
          if (idle_stretch == 0 && chance(2)) idle_stretch = rand_range(40, 90);
          if (close_req_o || force_close || chance(2) || (chance(3) && !epoch_dev_read)) begin
            engine = EngHalt;
            engine_rollback = !force_close && !epoch_dev_read && chance(300);
            // A rollback has no halt step
            want_halt = !engine_rollback;
            force_close = 1'b0;
            engine_wait = rand_range(0, 4);
            halt_retire_cycles = rand_range(0, 8);
          end
        end
      end
      EngHalt: begin
        if (halt_retire_cycles > 0) halt_retire_cycles--;
        if (engine_wait > 0) begin
          engine_wait--;
        end else if (quiet_for_close() || (engine_rollback && !aw_present && !ar_present
                                            && !dev_read_pending)) begin
          if (!engine_rollback) settled_low = 0;
          if (settled_low == 0) begin
            engine   = EngAct;
            act_step = 0;
          end
        end
      end
      EngAct: begin
        if (!engine_rollback) begin
          expect_that(ChkEpochLength, epoch_retires <= int'(epoch_len_i), $sformatf(
                      "epoch ran %0d retires, length %0d", epoch_retires, epoch_len_i));
          want_hold_release = 1'b1;
          resume_next = 1'b1;
          engine = chance(500) ? EngDrain : EngRun;
          drain_check_timer = 0;
        end else begin
          want_mismatch = 1'b1;
          act_step++;
          if (act_step == 3) begin
            want_hold_discard = 1'b1;
            engine = EngRun;
          end
        end
      end
      EngDrain: begin
        drain_check_timer++;
        if (hold_empty_o && !slave_has_pending() && drain_expect.size() == 0) begin
          check_memory();
          engine = EngRun;
        end else if (drain_check_timer > 3000) begin
          expect_that(ChkWatchdog, 1'b0, "buffer did not drain after a close");
          engine = EngRun;
        end
      end
      default: engine = EngRun;
    endcase
  endfunction

  function automatic void check_memory();
    for (int i = 0; i < PoolLines; i++) begin
      for (int w = 0; w < LineBytes / WordBytes; w++) begin
        longint word;
        word = (pool_line(i) + w * WordBytes) / WordBytes;
        expect_that(
            ChkMemory, slave_word(word) == ref_word(word), $sformatf(
            "word %h: memory %h, sequential %h", word * WordBytes, slave_word(word), ref_word(word)
            ));
      end
    end
    for (int r = 0; r < DeviceRegs; r++) begin
      longint word;
      word = (DeviceBase + r * WordBytes) / WordBytes;
      expect_that(ChkMemory, slave_word(word) == ref_word(word), $sformatf(
                  "device register %0d: %h, sequential %h", r, slave_word(word), ref_word(word)));
    end
  endfunction

  // ==========================================================================
  // Cycle loop and phases
  // ==========================================================================

  // The cycle work runs in one process, so the tasks below only wait for it
  event cycle_done;
  bit   running;

  always begin
    @(posedge clk_i);
    #1;
    if (running) drive_inputs();
    @(negedge clk_i);
    if (running) begin
      sample_and_update();
      run_engine();
      generate_request();
      cycle++;
      if (cycle > MaxCycles) begin
        expect_that(ChkWatchdog, 1'b0, "cycle limit reached");
        report_and_finish();
      end
      ->cycle_done;
    end
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic wait_quiet(int limit);
    int waited;
    stop_gen = 1'b1;
    waited   = 0;
    while ((aw_present || ar_present || reads_out != 0 || slave_has_pending() || okay_expect.size() != 0
            || !hold_empty_o || r_present || engine != EngRun || want_hold_release || want_hold_discard
            || want_mismatch || want_resume || resume_next) && waited < limit) begin
      if (engine == EngRun && held_writes.size() + held_acks.size() != 0 && !tmr_phase)
        force_close = 1'b1;
      step();
      waited++;
    end
    expect_that(ChkWatchdog, waited < limit, "unit did not become quiet");
    if (!tmr_phase) check_memory();
    stop_gen = 1'b0;
  endtask

  function automatic void report_and_finish();
    int failed;
    failed = 0;
    for (int k = 0; k < NumChecks; k++) begin
      if (fails[k] != 0 || checks[k] == 0) begin
        failed++;
        $display("RESULT rollback_%s_%s FAIL %0d %0d failed %0d of %0d checks", check_name[k],
                 BuildName, seed, cycle, fails[k], checks[k]);
      end else begin
        $display("RESULT rollback_%s_%s PASS %0d checks", check_name[k], BuildName, checks[k]);
      end
    end
    $display("MEASURE rollback_r_added_latency_dual_%s %0d cycles over %0d beats", BuildName,
             r_latency_max_dual, r_beats_dual);
    $display("MEASURE rollback_r_added_latency_tmr_%s %0d cycles over %0d beats", BuildName,
             r_latency_max_tmr, r_beats_tmr);
    $display("MEASURE rollback_r_full_rate_%s %0d beats in %0d cycles", BuildName, full_rate_beats,
             full_rate_cycles);
    $display("MEASURE rollback_merge_full_limit_%s %0d reads, limit %0d reached %0d times",
             BuildName, full_reads_shown, Cfg.outstanding, full_limit_hits);
    $display("MEASURE rollback_merge_full_snapshots_%s %0d in flight, worst AR wait %0d cycles",
             BuildName, full_snapshots_peak, full_wait_max);
    if (failed != 0) $fatal(1, "rollback unit test failed");
    $finish;
  endfunction

  task automatic directed_device_drop();
    // A device read held for undecided slots is dropped by a rollback
    int dones_before;
    int drops_before;
    wait_quiet(5000);
    engine = EngDirected;
    settled_low = 1000;
    cur_read = make_read(1'b1);
    ar_present = 1'b1;
    dev_read_pending = 1'b1;
    dev_read_started = 1'b0;
    epoch_dev_read = 1'b1;
    for (int i = 0; i < 12; i++) begin
      step();
      expect_that(ChkDevDrop, !(m_ar_valid_o && !m_ar_o.cache[1]),
                  "device read issued with slots undecided");
    end
    dones_before  = r_dones;
    drops_before  = dropped_reads;

    // The classifier pulses the mismatch once, and the discard follows the
    // stop step some cycles later
    want_mismatch = 1'b1;
    step();
    want_mismatch = 1'b0;
    step();
    expect_that(ChkDevDrop, dropped_reads == drops_before + 1 && !ar_present,
                "held device read not dropped at the mismatch");
    for (int i = 0; i < 6; i++) begin
      step();
      expect_that(ChkDevDrop, !(m_ar_valid_o && !m_ar_o.cache[1]) && !close_req_o,
                  "device read issued or close requested in a lost epoch");
    end
    want_hold_discard = 1'b1;
    step();
    want_hold_discard = 1'b0;
    step();
    expect_that(ChkDevDrop, r_dones == dones_before + 1,
                "dropped device read not reported complete");
    epoch_dev_read = 1'b0;
    settled_low = 0;
    engine = EngRun;
  endtask

  task automatic directed_close_fill();
    // One store per cycle from an empty buffer across a close started by the
    // high-water mark. Every store must be taken in the cycle it is shown.
    int after_mark;
    int stalls;
    int mark_held;
    int waited;
    bit marked;
    wait_quiet(5000);
    engine = EngDirected;
    after_mark = 0;
    stalls = 0;
    mark_held = -1;
    marked = 1'b0;
    while (after_mark < int'(StoresAfterMark)) begin
      int accepted_before;
      if (!aw_present) begin
        cur_write = make_write(1'b0);
        aw_present = 1'b1;
        aw_taken = 1'b0;
        w_taken = 1'b0;
      end
      if (!marked && held_count >= int'(HighWater)) begin
        marked = 1'b1;
        mark_held = held_count;
      end
      accepted_before = writes_accepted;
      step();
      if (writes_accepted == accepted_before) stalls++;
      else if (marked) after_mark++;
      if (stalls > 64) break;
    end
    expect_that(ChkCloseFill, marked && mark_held == int'(HighWater) && close_req_o, $sformatf(
                "mark reached with %0d held, close request %0d", mark_held, close_req_o));
    expect_that(ChkCloseFill, stalls == 0 && after_mark == int'(StoresAfterMark), $sformatf(
                "%0d of %0d stores after the mark taken, %0d stalled cycles",
                after_mark,
                StoresAfterMark,
                stalls
                ));

    // The halt acknowledge follows the early responses, then the close
    waited = 0;
    while (okay_expect.size() != 0 && waited < 1000) begin
      step();
      waited++;
    end
    expect_that(ChkCloseFill, okay_expect.size() == 0, "early responses missing at the halt");
    engine = EngHalt;
    engine_rollback = 1'b0;
    engine_wait = 0;
    halt_retire_cycles = 0;
    want_halt = 1'b1;
    waited = 0;
    while (held_count != 0 && waited < 1000) begin
      step();
      waited++;
    end
    expect_that(ChkCloseFill, held_count == 0, "close did not release the held stores");
    wait_quiet(20000);
  endtask

  task automatic hold_writes(int count);
    for (int i = 0; i < count; i++) begin
      cur_write = make_write(1'b0);
      aw_present = 1'b1;
      aw_taken = 1'b0;
      w_taken = 1'b0;
      while (aw_present) step();
    end
  endtask

  // Three held writes, then a device read that opens its bracket
  task automatic open_bracket();
    wait_quiet(5000);
    engine = EngDirected;
    hold_writes(3);
    cur_read = make_read(1'b1);
    ar_present = 1'b1;
    dev_read_pending = 1'b1;
    dev_read_started = 1'b0;
    epoch_dev_read = 1'b1;
  endtask

  function automatic bit safe_code_is(opk_fault_e kind, int index);
    if (index >= safe_codes.size()) return 1'b0;
    return safe_codes[index].kind == kind && safe_codes[index].core == OpkCoreNone
        && safe_codes[index].lane == '0 && safe_codes[index].first_bit == '0;
  endfunction

  task automatic directed_close_watchdog();
    // A close that passes its checkpoint a little before the limit asks for
    // nothing. One that never passes asks for the safe state exactly
    // CloseWatchdog cycles after its halt and reports WATCHDOG.
    int waited;
    int halt_cycle;
    int fire_cycle;
    int seen;
    int codes_before;
    for (int round = 0; round < 2; round++) begin
      wait_quiet(5000);
      engine = EngDirected;
      hold_writes(2);
      waited = 0;
      while (!close_req_o && waited < 200) begin
        step();
        waited++;
      end
      expect_that(ChkCloseWatchdog, close_req_o, "no idle close with writes held");
      codes_before = safe_codes.size();
      want_halt = 1'b1;
      step();
      halt_cycle = cycle - 1;
      want_halt = 1'b0;
      seen = 0;
      fire_cycle = -1;
      waited = 0;
      while (waited < int'(CloseWatchdog) + 20 && !(round == 0 && waited == int'(CloseWatchdog) - 12))
      begin
        step();
        waited++;
        if (safe_req_o) begin
          seen++;
          if (fire_cycle < 0) fire_cycle = cycle - 1;
        end
      end
      if (round == 0) begin
        expect_that(
            ChkCloseWatchdog, seen == 0, $sformatf(
            "safe request %0d cycles after the halt, before the limit", fire_cycle - halt_cycle));
      end else begin
        expect_that(
            ChkCloseWatchdog, seen == 1 && fire_cycle - halt_cycle == int'(CloseWatchdog),
            $sformatf(
            "%0d safe requests, first %0d cycles after the halt", seen, fire_cycle - halt_cycle));
        expect_that(ChkCloseWatchdog, safe_codes.size() == codes_before + 1 && safe_code_is(
                    OPK_FAULT_WATCHDOG, codes_before), $sformatf(
                    "%0d codes after the expiry", safe_codes.size() - codes_before));
      end
      want_hold_release = 1'b1;
      step();
      want_hold_release = 1'b0;
      want_resume = 1'b1;
      step();
      want_resume = 1'b0;
      for (int i = 0; i < 8; i++) begin
        step();
        expect_that(ChkCloseWatchdog, !safe_req_o, "safe request after the close passed");
      end
      engine = EngRun;
    end
  endtask

  task automatic directed_bracket_close_safe();
    // A mismatch after the bracket's read returned and before its close
    // passes, such as a resume PC difference at that close, asks for the
    // safe state with a COMMON_CAUSE code
    int waited;
    int seen;
    int codes_before;
    open_bracket();
    waited = 0;
    while (!close_req_o && waited < 100) begin
      step();
      waited++;
    end
    expect_that(ChkBracketSafe, close_req_o, "no close requested for the device read");

    // The read stays held until the halt of its close is sent
    for (int i = 0; i < 30; i++) begin
      step();
      expect_that(ChkBracketSafe, !(m_ar_valid_o && !m_ar_o.cache[1]),
                  "device read issued before the halt");
    end
    want_halt = 1'b1;
    step();
    want_halt = 1'b0;
    waited = 0;
    while (dev_read_pending && waited < 5000) begin
      step();
      waited++;
    end
    expect_that(ChkBracketSafe, !dev_read_pending && held_writes.size() == 0,
                "device read did not return after the halt");
    codes_before = safe_codes.size();
    for (int i = 0; i < 6; i++) begin
      step();
      expect_that(ChkBracketSafe, !safe_req_o, "safe request without a mismatch");
    end
    want_mismatch = 1'b1;
    step();
    want_mismatch = 1'b0;
    seen = safe_req_o ? 1 : 0;
    for (int i = 0; i < 4; i++) begin
      step();
      if (safe_req_o) seen++;
    end
    expect_that(ChkBracketSafe, seen == 1, $sformatf(
                "safe request seen %0d times after the mismatch", seen));
    expect_that(ChkBracketSafe, safe_codes.size() == codes_before + 1 && safe_code_is(
                OPK_FAULT_COMMON_CAUSE, codes_before), $sformatf(
                "%0d codes after the mismatch", safe_codes.size() - codes_before));

    // The writes that the bracket released are verified, so the discard
    // that clears the unit here keeps them
    ckpt_mem = ref_mem;
    want_hold_discard = 1'b1;
    step();
    want_hold_discard = 1'b0;
    step();
    epoch_dev_read = 1'b0;
    engine = EngRun;
  endtask

  task automatic directed_safe();
    // A mismatch after the bracket released the older writes asks for the
    // safe state
    int seen;
    int codes_before;
    open_bracket();
    while (held_writes.size() != 0) step();
    step();
    seen = 0;
    codes_before = safe_codes.size();
    want_mismatch = 1'b1;
    for (int i = 0; i < 4; i++) begin
      step();
      if (safe_req_o) seen++;
    end
    expect_that(ChkSafe, seen == 1, $sformatf("safe request seen %0d times after the mismatch", seen
                ));
    expect_that(ChkSafe, safe_codes.size() == codes_before + 1 && safe_code_is(
                OPK_FAULT_COMMON_CAUSE, codes_before), $sformatf(
                "%0d codes after the mismatch", safe_codes.size() - codes_before));

    // The safe state halts the cores, and that halt must not send the read
    want_mismatch = 1'b0;
    want_safe = 1'b1;
    step();
    want_halt = 1'b1;
    step();
    want_halt = 1'b0;
    for (int i = 0; i < 20; i++) begin
      step();
      expect_that(ChkSafe, !(m_ar_valid_o && !m_ar_o.cache[1]),
                  "device read issued in the safe state");
    end
  endtask

  // ==========================================================================
  // Back-to-back merged reads
  // ==========================================================================

  // The bus voter spends the whole S + 2 cycles of the AR bound, so the unit
  // must pass a normal read to the master in the cycle it is shown, also
  // when the read's snapshot hits held entries. Each round shows one line
  // read per merge slot, one per cycle, with the chip always ready.
  localparam int unsigned MergeSlots = 4;
  localparam int unsigned MergeBlocks = 24;
  localparam int unsigned MergeRounds = 8;
  localparam logic [1:0] BurstWrap = 2'b10;

  function automatic read_rec make_line_read(longint line, bit wrap);
    read_rec rd;
    longint  addr;
    rd          = new();
    rd.device   = 1'b0;
    rd.serial   = serial++;
    rd.ar       = '0;
    rd.ar.id    = IdW'(rand_range(0, ReadIds - 1));
    rd.ar.cache = CacheNormal;
    rd.ar.burst = wrap ? BurstWrap : AxiBurstIncr;
    rd.ar.len   = AxiLenW'(LineBeats - 1);
    rd.ar.size  = AxiSizeW'($clog2(BusBytes));
    addr        = line;
    if (wrap) addr += longint'(rand_range(0, LineBeats - 1)) * BusBytes;
    rd.ar.addr   = Cfg.axi_addr_w'(addr);
    rd.beats     = LineBeats;
    rd.next_beat = 0;

    // Expected beats from the sequential reference
    for (int j = 0; j < rd.beats; j++) begin
      longint base;
      data_t  data;
      base = beat_addr(rd.ar, j);
      for (int l = 0; l < Lanes; l++) data[l*WordW+:WordW] = ref_word(base / WordBytes + l);
      rd.expect_data.push_back(data);
      rd.expect_mask.push_back('1);
    end
    return rd;
  endfunction

  task automatic directed_merge_back_to_back();
    for (int block = 0; block < MergeBlocks; block++) begin
      wait_quiet(20000);
      engine = EngDirected;
      chip_ready = 1'b1;
      hold_writes(rand_range(2, 8));

      for (int round = 0; round < MergeRounds; round++) begin
        read_rec shown  [$];
        int      waited;

        // One read per cycle, each to a line with a held write
        for (int i = 0; i < MergeSlots; i++) begin
          write_rec wr;
          int late;
          wr = held_writes[rand_range(0, held_writes.size()-1)];
          cur_read = make_line_read((wr.word * WordBytes) & ~longint'(LineBytes - 1), chance(500));
          shown.push_back(cur_read);
          ar_present = 1'b1;
          late = -1;
          while (ar_present && late < 200) begin
            step();
            late++;
          end
          expect_that(ChkMergeIssue, late == 0, $sformatf(
                      "read %0d id %0d at %h (%0d of the round) reached the master %0d cycles late",
                      cur_read.serial,
                      cur_read.ar.id,
                      cur_read.ar.addr,
                      i,
                      late
                      ));
        end

        // Every beat is checked against the reference as it returns
        waited = 0;
        while (reads_out != 0 && waited < 500) begin
          step();
          waited++;
        end
        foreach (shown[i]) begin
          expect_that(ChkMergeData, shown[i].next_beat == shown[i].beats, $sformatf(
                      "read %0d returned %0d of %0d beats",
                      shown[i].serial,
                      shown[i].next_beat,
                      shown[i].beats
                      ));
        end
      end

      chip_ready = 1'b0;
      engine = EngRun;
    end
    wait_quiet(20000);
  endtask

  // ==========================================================================
  // Merged reads at the outstanding limit
  // ==========================================================================

  // Only the outstanding limit may hold a normal read back. The master's
  // reads are kept at the limit, most of them over held words, and every read
  // shown below the limit must reach the master in the cycle it is shown.
  localparam int unsigned FullBlocks  = 12;
  localparam int unsigned FullReads   = 250;
  localparam int unsigned FullLatency = 40;
  localparam int unsigned FullMinHits = 10 * FullBlocks;
  localparam int unsigned ReadLimit   = Cfg.outstanding;

  function automatic read_rec make_full_read(longint word, int id);
    read_rec rd;
    longint  addr;
    longint  line;
    int      beat;
    int      first;
    int      last;
    int      size_log;
    rd            = new();
    rd.device     = 1'b0;
    rd.full_limit = 1'b1;
    rd.serial     = serial++;
    rd.ar         = '0;
    rd.ar.id      = IdW'(id);
    rd.ar.cache   = CacheNormal;
    rd.ar.burst   = AxiBurstIncr;
    rd.ar.size    = AxiSizeW'($clog2(BusBytes));
    addr          = word * WordBytes;
    line          = addr & ~longint'(LineBytes - 1);
    beat          = int'((addr - line) / BusBytes);

    // Shape around the chosen word, always inside its line
    case (rand_range(0, 5))
      0: begin
        addr &= ~longint'(BusBytes - 1);
        rd.ar.len = 0;
      end
      1: begin
        size_log = rand_range(0, $clog2(WordBytes));
        addr += longint'(rand_range(0, WordBytes / (1 << size_log) - 1)) * (1 << size_log);
        rd.ar.len  = 0;
        rd.ar.size = AxiSizeW'(size_log);
      end
      2: begin
        first = beat < 3 ? 0 : beat - 3;
        last  = beat < int'(LineBeats) - 4 ? beat : int'(LineBeats) - 4;
        addr  = line + longint'(rand_range(first, last)) * BusBytes;
        rd.ar.len = 3;
      end
      3: begin
        addr = (addr & ~longint'(4 * BusBytes - 1)) + longint'(rand_range(0, 3)) * BusBytes;
        rd.ar.len   = 3;
        rd.ar.burst = BurstWrap;
      end
      4: begin
        addr = line;
        rd.ar.len = AxiLenW'(LineBeats - 1);
      end
      default: begin
        addr = line + longint'(rand_range(0, LineBeats - 1)) * BusBytes;
        rd.ar.len   = AxiLenW'(LineBeats - 1);
        rd.ar.burst = BurstWrap;
      end
    endcase
    rd.ar.addr = Cfg.axi_addr_w'(addr);
    expect_beats(rd);

    // A read counts as a snapshot read only when a held word lies in the
    // bytes it returns
    for (int j = 0; j < rd.beats; j++) begin
      longint base;
      base = beat_addr(rd.ar, j);
      for (int l = 0; l < Lanes; l++) begin
        if (rd.expect_mask[j][l*WordBytes+:WordBytes] != '0
            && full_held_word.exists(base / WordBytes + l))
          rd.snapshot = 1'b1;
      end
    end
    return rd;
  endfunction

  bit full_at_limit;
  bit full_held_word[longint];

  task automatic full_step();
    step();
    if (reads_out >= int'(ReadLimit) && !full_at_limit) full_limit_hits++;
    full_at_limit = reads_out >= int'(ReadLimit);
  endtask

  task automatic directed_merge_full_limit();
    for (int block = 0; block < FullBlocks; block++) begin
      read_rec shown[$];
      longint  words[$];
      int      last_id;
      int      waited;
      wait_quiet(20000);
      engine = EngDirected;
      chip_ready = 1'b1;
      slave_read_latency = FullLatency;

      // Every second block releases a first batch, so that released entries
      // still draining are merged as well
      if (block % 2 == 1) begin
        hold_writes(rand_range(2, 6));
        want_halt = 1'b1;
        step();
        want_halt = 1'b0;
        want_hold_release = 1'b1;
        step();
        want_hold_release = 1'b0;
        want_resume = 1'b1;
        step();
        want_resume = 1'b0;
      end
      hold_writes(rand_range(3, 10));
      full_held_word.delete();
      foreach (held_writes[i]) begin
        if (!full_held_word.exists(held_writes[i].word)) words.push_back(held_writes[i].word);
        full_held_word[held_writes[i].word] = 1'b1;
      end

      // A new read in every cycle below the limit
      last_id = rand_range(0, 2 ** IdW - 1);
      full_at_limit = 1'b0;
      while (shown.size() < FullReads) begin
        longint word;
        int id;
        int late;
        int in_flight;
        int snapshots;
        string where;
        if (reads_out >= int'(ReadLimit)) begin
          full_step();
          continue;
        end
        if (chance(950)) word = words[rand_range(0, words.size() - 1)];
        else word = pool_line(rand_range(0, PoolLines - 1)) / WordBytes
                  + rand_range(0, LineBytes / WordBytes - 1);
        id = chance(400) ? last_id : rand_range(0, 2 ** IdW - 1);
        last_id = id;
        cur_read = make_full_read(word, id);
        shown.push_back(cur_read);
        full_reads_shown++;
        in_flight = reads_out;
        snapshots = full_snapshots_out;
        where = $sformatf("read %0d id %0d at %h len %0d burst %0d shown in cycle %0d",
                          cur_read.serial, cur_read.ar.id, cur_read.ar.addr, cur_read.ar.len,
                          cur_read.ar.burst, cycle);
        ar_present = 1'b1;
        late = -1;
        while (ar_present && late < 200) begin
          full_step();
          late++;
        end
        if (late > full_wait_max) full_wait_max = late;
        expect_that(ChkFullIssue, late == 0, $sformatf(
                    "%s, %0d reads in flight (%0d with snapshots), on the master %0d cycles late",
                    where,
                    in_flight,
                    snapshots,
                    late
                    ));
        if (ar_present) break;
      end

      // Every beat was checked against the reference as it returned
      waited = 0;
      while (reads_out != 0 && waited < 2000) begin
        full_step();
        waited++;
      end
      foreach (shown[i]) begin
        expect_that(ChkFullData, shown[i].next_beat == shown[i].beats, $sformatf(
                    "read %0d returned %0d of %0d beats",
                    shown[i].serial,
                    shown[i].next_beat,
                    shown[i].beats
                    ));
      end

      chip_ready = 1'b0;
      slave_read_latency = 10;
      engine = EngRun;
    end
    wait_quiet(20000);

    // The case must have run at the limit with snapshot reads filling it
    expect_that(ChkFullReach, full_limit_hits >= int'(FullMinHits), $sformatf(
                "limit of %0d reads reached %0d times, at least %0d needed",
                ReadLimit,
                full_limit_hits,
                FullMinHits
                ));
    expect_that(ChkFullReach, full_snapshots_peak >= int'(ReadLimit), $sformatf(
                "at most %0d reads with snapshots in flight, limit %0d",
                full_snapshots_peak,
                ReadLimit
                ));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    r_latency_max_dual = -1;
    r_latency_max_tmr = -1;
    engine = EngRun;
    tmr_phase = 1'b1;
    want_dual_mode = 1'b0;
    want_epoch_len = EpochLenW'(256);
    want_hold_release = 1'b0;
    want_hold_discard = 1'b0;
    want_mismatch = 1'b0;
    want_halt = 1'b0;
    want_resume = 1'b0;
    want_safe = 1'b0;
    resume_next = 1'b0;
    m_halt_open = 1'b0;
    settled_i = 1'b1;
    drive_inputs();
    repeat (3) @(posedge clk_i);
    rst_ni  = 1'b1;
    running = 1'b1;

    // TMR: every channel passes through
    repeat (3000) step();
    wait_quiet(5000);

    // Dual mode with random closes and rollbacks
    tmr_phase = 1'b0;
    want_dual_mode = 1'b1;
    // TMR writes to one word may complete out of order at the slave, which
    // is the slave's right, so the reference starts from memory
    ref_mem = slave_mem;
    ckpt_mem = ref_mem;
    for (int phase = 0; phase < 6; phase++) begin
      // Each epoch runs under one length, so the phase starts with a close
      force_close = 1'b1;
      while (force_close || engine != EngRun || want_hold_release) step();
      want_epoch_len = EpochLenW'((phase % 3 == 0) ? 256 : (phase % 3 == 1) ? 96 : 40);
      full_rate = phase == 4;
      repeat (12000) step();
      full_rate = 1'b0;
      wait_quiet(20000);
      if (phase == 2) directed_device_drop();
    end

    directed_close_fill();
    directed_close_watchdog();
    directed_bracket_close_safe();
    directed_merge_back_to_back();
    directed_merge_full_limit();

    // Every completion reported to the bus voter
    wait_quiet(20000);
    expect_that(ChkDoneCount, b_dones == writes_accepted, $sformatf(
                "%0d write completions for %0d writes", b_dones, writes_accepted));
    expect_that(ChkDoneCount, r_dones == reads_accepted, $sformatf(
                "%0d read completions for %0d reads", r_dones, reads_accepted));
    expect_that(ChkBusError, errors_seen == errors_injected && errors_injected != 0, $sformatf(
                "%0d bus errors reported for %0d injected", errors_seen, errors_injected));
    expect_that(
        ChkDeviceOrder, slave_dev_reads == expect_dev_reads && slave_dev_reads != 0, $sformatf(
        "%0d device reads at the slave, %0d in the program", slave_dev_reads, expect_dev_reads));
    directed_safe();
    report_and_finish();
  end

endmodule
