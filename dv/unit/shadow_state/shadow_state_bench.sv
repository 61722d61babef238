// ============================================================================
// shadow_state_bench.sv  Shadow state cases and reference model, one build
// ============================================================================

`include "opk_typedef.svh"

module shadow_state_bench
  import opk_pkg::*;
  import opk_secded_pkg::*;
#(
    parameter opk_build_e Build = OPK_BUILD_LARGE
) (
    input  logic start_i,
    output logic done_o,
    output int   failed_o
);

  localparam opk_cfg_t Cfg = opk_cfg_of(Build);
  localparam string BuildName = (Build == OPK_BUILD_SMALL) ? "small" : "large";

  localparam int Lanes = Cfg.ret_lanes;
  localparam int Xlen = Cfg.xlen;
  localparam bit HasFp = Cfg.has_fp;
  localparam int CodeW = Xlen + ((Xlen == 64) ? 8 : 7);
  localparam int NumCsr = NumTrackedCsrs;
  localparam int PcWord = NumTrackedCsrs;
  localparam longint unsigned Watchdog = 400000;

  `OPK_TYPEDEF_ALL(Cfg)

  typedef logic [63:0] word_t;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                          clk;
  logic                          rst_ni;
  opk_ret_lane_t     [Lanes-1:0] voted;
  logic                          halt_capture;
  logic              [ Xlen-1:0] resume_pc;
  logic                          resume_priv;
  logic                          count_cycle;
  logic                          dual_mode;
  logic                          epoch_close;
  logic                          rollback;
  logic                          rs_req;
  opk_copy_e                     rs_copy;
  opk_restore_kind_e             rs_kind;
  logic              [      5:0] rs_index;
  logic                          rs_valid;
  logic              [ Xlen-1:0] rs_data;
  logic                          rs_priv;
  logic                          ecc_corr;
  logic                          ecc_uncorr;
  logic                          idle;

  opk_shadow_state #(
      .Cfg   (Cfg),
      .lane_t(opk_ret_lane_t)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .voted_i       (voted),
      .halt_capture_i(halt_capture),
      .resume_pc_i   (resume_pc),
      .resume_priv_i (resume_priv),
      .count_cycle_i (count_cycle),
      .dual_mode_i   (dual_mode),
      .epoch_close_i (epoch_close),
      .rollback_i    (rollback),
      .rs_req_i      (rs_req),
      .rs_copy_i     (rs_copy),
      .rs_kind_i     (rs_kind),
      .rs_index_i    (rs_index),
      .rs_valid_o    (rs_valid),
      .rs_data_o     (rs_data),
      .rs_priv_o     (rs_priv),
      .ecc_corr_o    (ecc_corr),
      .ecc_uncorr_o  (ecc_uncorr),
      .idle_o        (idle)
  );

  // The clock runs only while this build is under test
  initial begin
    clk = 1'b0;
    wait (start_i);
    #1;
    while (!done_o) begin
      #5 clk = ~clk;
    end
  end

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  longint unsigned seed;
  longint unsigned rng;

  function automatic longint unsigned rnd64();
    rng = rng ^ (rng >> 12);
    rng = rng ^ (rng << 25);
    rng = rng ^ (rng >> 27);
    return rng * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int unsigned below(int unsigned n);
    return int'((rnd64() >> 16) % longint'(n));
  endfunction

  function automatic bit chance(int unsigned percent_x10);
    return below(1000) < percent_x10;
  endfunction

  function automatic word_t xmask(word_t value);
    return (Xlen == 64) ? value : (value & ((64'd1 << Xlen) - 1));
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Architectural state with a live and a verified copy. Register numbers
  // 0..31 are integer and 32..63 FP. A written flag per entry tells the
  // injection cases which entries are backed by stored words.
  typedef struct {
    word_t reg_value[64];
    bit    reg_written[64];
    word_t csr_value[NumCsr];
    bit    csr_written[NumCsr];
    word_t pc;
    bit    pc_written;
    bit    priv;
  } arch_t;

  arch_t live;
  arch_t verified;

  typedef struct {
    opk_ret_lane_t lane[2];
    bit            capture;
    word_t         resume_pc;
    bit            resume_priv;
    bit            count;
    bit            dual;
    bit            close;
    bit            rollback;
    bit            read;
  } stim_t;

  typedef struct {
    bit                req;
    bit                check_data;
    opk_restore_kind_e kind;
    int                index;
    opk_copy_e         copy;
  } read_t;

  typedef struct {
    bit    valid;
    bit    check_data;
    word_t data;
    bit    priv;
    string what;
  } expect_t;

  function automatic void model_clear();
    for (int r = 0; r < 64; r++) begin
      live.reg_value[r]   = '0;
      live.reg_written[r] = 1'b0;
    end
    for (int c = 0; c < NumCsr; c++) begin
      live.csr_value[c]   = '0;
      live.csr_written[c] = 1'b0;
    end
    live.pc = '0;
    live.pc_written = 1'b0;
    live.priv = 1'b0;
    verified = live;
  endfunction

  function automatic int csr_slot_of(int addr);
    for (int slot = 0; slot < NumCsr; slot++) begin
      if (addr == int'(opk_csr_addr(opk_csr_slot_e'(slot)))) begin
        if (slot == int'(OPK_CSR_FCSR) && !HasFp) return -1;
        return slot;
      end
    end
    return -1;
  endfunction

  // Applies one cycle of inputs in program order: lanes oldest first, then
  // the cycle count, the halt capture and last the epoch control.
  function automatic void model_apply(stim_t s);
    bit mcycle_set;
    mcycle_set = 1'b0;

    for (int l = 0; l < Lanes; l++) begin
      opk_ret_lane_t rec;
      bit            sets_minstret;
      rec = s.lane[l];
      sets_minstret = 1'b0;
      if (!rec.valid) continue;

      if (rec.trap_valid) begin
        live.csr_value[OPK_CSR_MSTATUS] = xmask(word_t'(rec.csr_value));
        live.csr_value[OPK_CSR_MEPC] = xmask(word_t'(rec.pc));
        live.csr_value[OPK_CSR_MCAUSE]  = (word_t'(rec.trap_cause[5]) << (Xlen - 1))
                                        | word_t'(rec.trap_cause[4:0]);
        live.csr_value[OPK_CSR_MTVAL] = xmask(word_t'(rec.rd_value));
        live.csr_written[OPK_CSR_MSTATUS] = 1'b1;
        live.csr_written[OPK_CSR_MEPC] = 1'b1;
        live.csr_written[OPK_CSR_MCAUSE] = 1'b1;
        live.csr_written[OPK_CSR_MTVAL] = 1'b1;
        live.priv = 1'b1;
      end else begin
        if (rec.rd_valid) begin
          int r;
          r = rec.rd_fp ? 32 + int'(rec.rd_idx) : int'(rec.rd_idx);
          if ((rec.rd_fp && HasFp) || (!rec.rd_fp && rec.rd_idx != 0)) begin
            live.reg_value[r]   = xmask(word_t'(rec.rd_value));
            live.reg_written[r] = 1'b1;
          end
        end
        if (rec.csr_valid) begin
          int slot;
          slot = csr_slot_of(int'(rec.csr_addr));
          if (slot >= 0) begin
            live.csr_value[slot]   = xmask(word_t'(rec.csr_value));
            live.csr_written[slot] = 1'b1;
            if (slot == int'(OPK_CSR_MINSTRET)) sets_minstret = 1'b1;
            if (slot == int'(OPK_CSR_MCYCLE)) mcycle_set = 1'b1;
          end
        end
      end

      // Every forwarded lane but a trap retires once, unless it wrote minstret
      if (!sets_minstret && !rec.trap_valid) begin
        live.csr_value[OPK_CSR_MINSTRET]   = xmask(live.csr_value[OPK_CSR_MINSTRET] + 1);
        live.csr_written[OPK_CSR_MINSTRET] = 1'b1;
      end
    end

    if (s.count && !mcycle_set) begin
      live.csr_value[OPK_CSR_MCYCLE]   = xmask(live.csr_value[OPK_CSR_MCYCLE] + 1);
      live.csr_written[OPK_CSR_MCYCLE] = 1'b1;
    end

    if (s.capture) begin
      live.pc = xmask(s.resume_pc);
      live.pc_written = 1'b1;
      live.priv = s.resume_priv;
    end

    if (!s.dual || s.close) begin
      verified = live;
    end else if (s.rollback) begin
      live = verified;
    end
  endfunction

  function automatic expect_t model_read(read_t rq);
    expect_t e;
    arch_t   copy;
    copy = (rq.copy == OPK_COPY_VERIFIED) ? verified : live;
    e.valid = rq.req;
    e.check_data = rq.check_data;
    e.data = '0;
    e.priv = 1'b0;
    case (rq.kind)
      OPK_RESTORE_INT: e.data = copy.reg_value[rq.index%32];
      OPK_RESTORE_FP:  e.data = HasFp ? copy.reg_value[32+rq.index%32] : '0;
      OPK_RESTORE_CSR: e.data = (rq.index < NumCsr) ? copy.csr_value[rq.index] : '0;
      default: begin
        e.data = copy.pc;
        e.priv = copy.priv;
      end
    endcase
    $sformat(e.what, "%s/%s/%0d", rq.kind.name(), rq.copy.name(), rq.index);
    return e;
  endfunction

  // ==========================================================================
  // Case bookkeeping
  // ==========================================================================

  string           case_name;
  bit              case_failed;
  string           fail_text;
  int              cases_failed;
  longint unsigned cycle_count;

  // Error pulses are legal only while an injection is outstanding
  typedef enum int {
    InjectNone   = 0,
    InjectSingle = 1,
    InjectDouble = 2
  } inject_e;

  inject_e inject_mode;
  int      corr_pulses;
  int      reads_compared;
  int      uncorr_pulses;

  function automatic void fail(string expected, string seen);
    if (!case_failed) begin
      $sformat(fail_text, "%0d %0d expected %s seen %s", seed, cycle_count, expected, seen);
    end
    case_failed = 1'b1;
  endfunction

  task automatic case_begin(string name);
    case_name = {"shadow_", BuildName, "_", name};
    case_failed = 1'b0;
    fail_text = "";
    reads_compared = 0;
  endtask

  task automatic case_end();
    if (reads_compared == 0) fail("compared reads", "none");
    if (case_failed) begin
      $display("RESULT %s FAIL %s", case_name, fail_text);
      cases_failed++;
    end else begin
      $display("RESULT %s PASS", case_name);
    end
  endtask

  // ==========================================================================
  // Cycle driver
  // ==========================================================================

  stim_t   pending     [2];
  bit      pending_ok  [2];
  expect_t expected    [2];
  bit      idle_expect;
  bit      last_dual;

  function automatic stim_t stim_idle();
    stim_t s;
    for (int l = 0; l < 2; l++) begin
      s.lane[l] = '0;
    end
    s.capture     = 1'b0;
    s.resume_pc   = '0;
    s.resume_priv = 1'b0;
    s.count       = 1'b0;
    s.dual        = dual_target;
    s.close       = 1'b0;
    s.rollback    = 1'b0;
    s.read        = 1'b0;
    return s;
  endfunction

  function automatic read_t read_none();
    read_t rq;
    rq.req = 1'b0;
    rq.check_data = 1'b1;
    rq.kind = OPK_RESTORE_INT;
    rq.index = 0;
    rq.copy = OPK_COPY_LIVE;
    return rq;
  endfunction

  task automatic pipeline_clear();
    for (int i = 0; i < 2; i++) begin
      pending_ok[i]     = 1'b0;
      expected[i].valid = 1'b0;
    end
    idle_expect = 1'b1;
  endtask

  task automatic drive_idle();
    voted        = '0;
    halt_capture = 1'b0;
    resume_pc    = '0;
    resume_priv  = 1'b0;
    count_cycle  = 1'b0;
    epoch_close  = 1'b0;
    rollback     = 1'b0;
    rs_req       = 1'b0;
    rs_copy      = OPK_COPY_LIVE;
    rs_kind      = OPK_RESTORE_INT;
    rs_index     = '0;
  endtask

  task automatic check_outputs();
    expect_t e;
    e = expected[1];
    if (e.valid) begin
      if (!rs_valid) begin
        fail({"rs_valid for ", e.what}, "none");
      end else if (e.check_data) begin
        reads_compared++;
        if (word_t'(rs_data) != e.data) begin
          fail($sformatf("%s=%h", e.what, e.data), $sformatf("%h", rs_data));
        end
        if (rs_priv != e.priv) begin
          fail($sformatf("%s priv=%0d", e.what, e.priv), $sformatf("%0d", rs_priv));
        end
      end
    end else if (rs_valid) begin
      fail("no rs_valid", "rs_valid");
    end

    if (idle != idle_expect) begin
      fail($sformatf("idle=%0d", idle_expect), $sformatf("%0d", idle));
    end

    if (ecc_corr) corr_pulses++;
    if (ecc_uncorr) uncorr_pulses++;
    if (ecc_corr && inject_mode == InjectNone) fail("no ecc_corr", "ecc_corr");
    if (ecc_uncorr && inject_mode != InjectDouble) fail("no ecc_uncorr", "ecc_uncorr");

    cycle_count++;
    if (cycle_count > Watchdog) begin
      fail("progress", "watchdog");
      case_end();
      $fatal(1, "cycle watchdog expired");
    end
  endtask

  // The cycle engine runs on every falling edge: it checks the outputs,
  // advances the model and drives the inputs that the main sequence staged
  // at the previous rising edge. The model sees a cycle's inputs two cycles
  // later, which is when a restore read first observes them.
  stim_t next_stim;
  bit    dual_target;
  read_t next_read;
  bit    engine_on;

  int traffic_left;

  typedef enum int {
    TargetNone     = 0,
    TargetRam      = 1,
    TargetRegFlags = 2,
    TargetWord     = 3,
    TargetWordFlag = 4
  } target_e;

  typedef struct {
    target_e target;
    int      index;
    int      bit_a;
    int      bit_b;
  } inject_t;

  inject_t inject_req;

  always @(negedge clk) begin
    if (engine_on) begin
      if (inject_req.target != TargetNone) begin
        inject(inject_req);
        inject_req.target = TargetNone;
      end
      if (traffic_left > 0) begin
        next_read = chance(knobs.read_x10) ? random_read() : read_none();
        next_stim = random_stim();
        traffic_left--;
      end
      engine_cycle(next_stim, next_read);
    end
    next_stim = stim_idle();
    next_read = read_none();
  end

  task automatic engine_cycle(stim_t s, read_t rq);
    check_outputs();

    if (pending_ok[1]) begin
      model_apply(pending[1]);
    end

    for (int l = 0; l < Lanes; l++) begin
      voted[l] = s.lane[l];
    end
    halt_capture  = s.capture;
    resume_pc     = Xlen'(s.resume_pc);
    resume_priv   = s.resume_priv;
    count_cycle   = s.count;
    dual_mode     = s.dual;
    epoch_close   = s.close;
    rollback      = s.rollback;
    rs_req        = rq.req;
    rs_copy       = rq.copy;
    rs_kind       = rq.kind;
    rs_index      = 6'(rq.index);

    expected[1]   = expected[0];
    expected[0]   = model_read(rq);
    pending[1]    = pending[0];
    pending_ok[1] = pending_ok[0];
    pending[0]    = s;
    pending_ok[0] = 1'b1;

    idle_expect   = 1'b1;
    for (int l = 0; l < Lanes; l++) begin
      if (s.lane[l].valid) idle_expect = 1'b0;
    end
    if (s.count || s.capture || s.close || s.rollback || rq.req || (last_dual && !s.dual)) begin
      idle_expect = 1'b0;
    end
    last_dual = s.dual;
  endtask

  // Stages one cycle of inputs for the next falling edge
  task automatic step(stim_t s, read_t rq);
    next_stim = s;
    next_read = rq;
    @(posedge clk);
  endtask

  task automatic idle_cycles(int n);
    repeat (n) step(stim_idle(), read_none());
  endtask

  // Reset rises for 1 ps first, so that every flop with an asynchronous reset
  // sees a falling edge, also behind a closed clock gate
  task automatic enter_reset();
    engine_on = 1'b0;
    rst_ni = 1'b1;
    #1;
    rst_ni = 1'b0;
    drive_idle();
    dual_mode   = 1'b0;
    dual_target = 1'b0;
    last_dual   = 1'b0;
    model_clear();
    pipeline_clear();
    inject_mode = InjectNone;
  endtask

  // Reset is released between clock edges, so the inputs staged next are
  // sampled at the first rising edge after reset
  task automatic leave_reset();
    repeat (2) @(negedge clk);
    @(posedge clk);
    #2;
    rst_ni = 1'b1;
    engine_on = 1'b1;
  endtask

  task automatic do_reset();
    @(negedge clk);
    enter_reset();
    leave_reset();
  endtask

  // Reset asserted at a random point inside a cycle while traffic runs
  task automatic reset_mid_cycle();
    #(1 + below(9));
    enter_reset();
    leave_reset();
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  typedef struct {
    int unsigned lane_x10;
    int unsigned rd_x10;
    int unsigned fp_x10;
    int unsigned csr_x10;
    int unsigned trap_x10;
    int unsigned count_x10;
    int unsigned capture_x10;
    int unsigned close_x10;
    int unsigned rollback_x10;
    int unsigned toggle_x10;
    int unsigned read_x10;
    int unsigned reg_pool;
  } knobs_t;

  knobs_t knobs;

  function automatic knobs_t knobs_default();
    knobs_t k;
    k.lane_x10     = 700;
    k.rd_x10       = 700;
    k.fp_x10       = 300;
    k.csr_x10      = 150;
    k.trap_x10     = 20;
    k.count_x10    = 800;
    k.capture_x10  = 20;
    k.close_x10    = 0;
    k.rollback_x10 = 0;
    k.toggle_x10   = 0;
    k.read_x10     = 300;
    k.reg_pool     = 32;
    return k;
  endfunction

  function automatic int pick_csr_addr();
    int unsigned choice;
    choice = below(14);
    if (choice < NumCsr) return int'(opk_csr_addr(opk_csr_slot_e'(choice)));
    case (choice)
      10:      return 32'h7C0;
      11:      return 32'h001;
      12:      return 32'h302;
      default: return 32'hB03;
    endcase
  endfunction

  function automatic opk_ret_lane_t random_lane(bit valid);
    opk_ret_lane_t rec;
    rec.valid      = valid;
    rec.pc         = Xlen'(rnd64());
    rec.rd_valid   = chance(knobs.rd_x10);
    rec.rd_fp      = chance(HasFp ? knobs.fp_x10 : 50);
    rec.rd_idx     = RegIdxW'(below(knobs.reg_pool));
    rec.rd_value   = Xlen'(rnd64());
    rec.csr_valid  = chance(knobs.csr_x10);
    rec.csr_addr   = CsrAddrW'(pick_csr_addr());
    rec.csr_value  = Xlen'(rnd64());
    rec.trap_valid = chance(knobs.trap_x10);
    rec.trap_cause = TrapCauseW'(rnd64());
    if (rec.trap_valid) begin
      rec.rd_valid  = 1'b0;
      rec.csr_valid = 1'b1;
      rec.csr_addr  = CsrMstatus;
    end
    return rec;
  endfunction

  function automatic stim_t random_stim();
    stim_t s;
    s = stim_idle();
    for (int l = 0; l < Lanes; l++) begin
      s.lane[l] = random_lane(chance(knobs.lane_x10));
    end
    s.count       = chance(knobs.count_x10);
    s.capture     = chance(knobs.capture_x10);
    s.resume_pc   = rnd64();
    s.resume_priv = chance(500);
    if (chance(knobs.toggle_x10)) dual_target = !dual_target;
    s.dual = dual_target;
    if (chance(knobs.close_x10)) begin
      s.close = 1'b1;
    end else if (chance(knobs.rollback_x10)) begin
      s.rollback = 1'b1;
    end
    return s;
  endfunction

  function automatic read_t random_read();
    read_t rq;
    rq.req = 1'b1;
    rq.check_data = 1'b1;
    rq.kind = opk_restore_kind_e'(below(4));
    rq.copy = opk_copy_e'(below(2));
    rq.index = (rq.kind == OPK_RESTORE_CSR) ? int'(below(16)) : int'(below(32));
    return rq;
  endfunction

  task automatic traffic(int n);
    traffic_left = n;
    while (traffic_left > 0) @(posedge clk);
  endtask

  function automatic read_t make_read(opk_restore_kind_e kind, int index, opk_copy_e copy);
    read_t rq;
    rq.req = 1'b1;
    rq.check_data = 1'b1;
    rq.kind = kind;
    rq.index = index;
    rq.copy = copy;
    return rq;
  endfunction

  function automatic read_t unchecked(read_t rq);
    read_t result;
    result = rq;
    result.check_data = 1'b0;
    return result;
  endfunction

  // Reads every register, CSR slot and the PC from both copies, one per cycle
  task automatic sweep();
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 32; i++) step(stim_idle(), make_read(OPK_RESTORE_INT, i, opk_copy_e'(c)));
      for (int i = 0; i < 32; i++) step(stim_idle(), make_read(OPK_RESTORE_FP, i, opk_copy_e'(c)));
      for (int i = 0; i < 16; i++) step(stim_idle(), make_read(OPK_RESTORE_CSR, i, opk_copy_e'(c)));
      step(stim_idle(), make_read(OPK_RESTORE_PC, 0, opk_copy_e'(c)));
    end
    idle_cycles(3);
  endtask

  function automatic opk_ret_lane_t reg_write(bit fp, int idx, word_t value);
    opk_ret_lane_t rec;
    rec          = '0;
    rec.valid    = 1'b1;
    rec.pc       = Xlen'(rnd64());
    rec.rd_valid = 1'b1;
    rec.rd_fp    = fp;
    rec.rd_idx   = RegIdxW'(idx);
    rec.rd_value = Xlen'(value);
    return rec;
  endfunction

  function automatic opk_ret_lane_t csr_write(int addr, word_t value);
    opk_ret_lane_t rec;
    rec           = '0;
    rec.valid     = 1'b1;
    rec.pc        = Xlen'(rnd64());
    rec.csr_valid = 1'b1;
    rec.csr_addr  = CsrAddrW'(addr);
    rec.csr_value = Xlen'(value);
    return rec;
  endfunction

  // ==========================================================================
  // Error injection
  // ==========================================================================

  // Bits are flipped in the stored words through hierarchical references.
  // This is testbench-only and leaves the design untouched. The request is
  // carried out on the next falling edge, away from any design update.
  // Code widths of the flag words and the privilege bit
  localparam int RegFlagW = (Lanes > 1) ? 6 + opk_secded_check_w(6) : 4 + opk_secded_check_w(4);
  localparam int WordFlagW = 4 + opk_secded_check_w(4);
  localparam int PrivCodeW = 1 + opk_secded_check_w(1);
  localparam int RegsPerSlot = HasFp ? 64 : 32;

  // RAM flips hit the register in both slots of every bank, word flips hit
  // both slots, and word 11 is the privilege bit
  task automatic inject(inject_t req);
    logic [CodeW-1:0] mask;
    bit               flags;
    mask = '0;
    mask[req.bit_a] = 1'b1;
    if (req.bit_b >= 0) mask[req.bit_b] = 1'b1;
    flags = (req.target == TargetWordFlag);
    case (req.target)
      TargetRam: begin
        for (int slot = 0; slot < 2; slot++) begin
          int addr;
          addr = slot * RegsPerSlot + req.index;
          dut.g_bank[0].u_ram.g_flops.mem_q[addr] = dut.g_bank[0].u_ram.g_flops.mem_q[addr] ^ mask;
          g_second_bank.flip(addr, mask);
        end
      end
      TargetRegFlags: begin
        dut.u_reg_flags.flag_q[req.index] = dut.u_reg_flags.flag_q[req.index] ^ RegFlagW'(mask);
      end
      default: begin
        case (req.index)
          0:  g_word_flip[0].g_on.flip(flags, mask);
          1:  g_word_flip[1].g_on.flip(flags, mask);
          2:  g_word_flip[2].g_on.flip(flags, mask);
          3:  g_word_flip[3].g_on.flip(flags, mask);
          4:  g_word_flip[4].g_on.flip(flags, mask);
          5:  g_word_flip[5].g_on.flip(flags, mask);
          6:  g_word_flip[6].g_on.flip(flags, mask);
          7:  g_word_flip[7].g_on.flip(flags, mask);
          8:  g_word_flip[8].g_on.flip(flags, mask);
          9:  g_word_flip[9].g_on.flip(flags, mask);
          10: g_word_flip[10].g_on.flip(flags, mask);
          default: begin
            if (flags) dut.u_csr.u_priv.flag_q = dut.u_csr.u_priv.flag_q ^ WordFlagW'(mask);
            else
              for (int s = 0; s < 2; s++)
              dut.u_csr.u_priv.slot_q[s] = dut.u_csr.u_priv.slot_q[s] ^ PrivCodeW'(mask);
          end
        endcase
      end
    endcase
  endtask

  // Hierarchy that exists in one build only
  if (Lanes > 1) begin : g_second_bank
    task automatic flip(int addr, logic [CodeW-1:0] mask);
      dut.g_bank[1].u_ram.g_flops.mem_q[addr] = dut.g_bank[1].u_ram.g_flops.mem_q[addr] ^ mask;
    endtask
  end else begin : g_second_bank
    task automatic flip(int addr, logic [CodeW-1:0] mask);
    endtask
  end

  for (genvar word = 0; word <= PcWord; word++) begin : g_word_flip
    if ((word != int'(OPK_CSR_FCSR)) || HasFp) begin : g_on
      task automatic flip(bit flags, logic [CodeW-1:0] mask);
        if (flags) begin
          dut.u_csr.g_word[word].g_on.u_word.flag_q = dut.u_csr.g_word[word].g_on.u_word.flag_q
                                                    ^ WordFlagW'(mask);
        end else begin
          for (int s = 0; s < 2; s++) begin
            dut.u_csr.g_word[word].g_on.u_word.slot_q[s] =
                dut.u_csr.g_word[word].g_on.u_word.slot_q[s] ^ mask;
          end
        end
      endtask
    end else begin : g_on
      task automatic flip(bit flags, logic [CodeW-1:0] mask);
      endtask
    end
  end

  task automatic request_flip(target_e target, int index, int bit_a, int bit_b);
    inject_req.target = target;
    inject_req.index  = index;
    inject_req.bit_a  = bit_a;
    inject_req.bit_b  = bit_b;
  endtask

  function automatic int pick_other_bit(int width, int first);
    int second;
    second = int'(below(width - 1));
    if (second >= first) second++;
    return second;
  endfunction

  function automatic int pick_written_reg();
    int r;
    repeat (200) begin
      r = int'(below(HasFp ? 64 : 32));
      if (live.reg_written[r] && verified.reg_written[r]) return r;
    end
    return -1;
  endfunction

  task automatic read_both_reg(int r);
    opk_restore_kind_e kind;
    kind = (r >= 32) ? OPK_RESTORE_FP : OPK_RESTORE_INT;
    step(stim_idle(), make_read(kind, r % 32, OPK_COPY_LIVE));
    step(stim_idle(), make_read(kind, r % 32, OPK_COPY_VERIFIED));
    idle_cycles(3);
  endtask

  // Populates the state in dual mode and leaves the pipeline empty
  task automatic populate();
    knobs = knobs_default();
    knobs.reg_pool = 32;
    knobs.close_x10 = 20;
    knobs.rollback_x10 = 10;
    knobs.capture_x10 = 30;
    dual_target = 1'b1;
    traffic(600);
    idle_cycles(4);
  endtask

  task automatic expect_pulses(string what, int corr_min, int corr_max, int uncorr_min);
    if (corr_pulses < corr_min || corr_pulses > corr_max) begin
      fail($sformatf("%s ecc_corr pulses %0d..%0d", what, corr_min, corr_max), $sformatf(
           "%0d", corr_pulses));
    end
    if (uncorr_pulses < uncorr_min) begin
      fail($sformatf("%s ecc_uncorr pulses >= %0d", what, uncorr_min), $sformatf(
           "%0d", uncorr_pulses));
    end
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  task automatic case_directed();
    stim_t s;
    case_begin("directed");
    do_reset();

    // Same register twice in one group, lane 1 newest
    s = stim_idle();
    s.lane[0] = reg_write(1'b0, 5, 64'd10);
    if (Lanes > 1) s.lane[1] = reg_write(1'b0, 5, 64'd20);
    step(s, read_none());
    s = stim_idle();
    s.lane[0] = reg_write(1'b1, 3, 64'h3FF0_0000_0000_0000);
    step(s, read_none());
    s = stim_idle();
    s.lane[0] = reg_write(1'b0, 0, 64'hDEAD);
    step(s, make_read(OPK_RESTORE_INT, 5, OPK_COPY_LIVE));
    s = stim_idle();
    s.lane[0] = csr_write(int'(CsrMscratch), 64'h1234);
    if (Lanes > 1) s.lane[1] = csr_write(int'(CsrMinstret), 64'd100);
    step(s, make_read(OPK_RESTORE_INT, 5, OPK_COPY_LIVE));
    s = stim_idle();
    s.lane[0] = csr_write(int'(CsrMinstret), 64'd200);
    if (Lanes > 1) s.lane[1] = reg_write(1'b0, 6, 64'd6);
    s.count = 1'b1;
    step(s, read_none());
    s = stim_idle();
    s.lane[0] = csr_write(int'(CsrFcsr), 64'h1F);
    s.lane[0].trap_valid = 1'b1;
    s.lane[0].trap_cause = 6'h2B;
    s.lane[0].csr_addr = CsrMstatus;
    s.lane[0].rd_value = Xlen'(64'hBAD0);
    step(s, read_none());
    s = stim_idle();
    s.lane[0] = csr_write(int'(CsrFcsr), 64'h1F);
    s.capture = 1'b1;
    s.resume_pc = 64'h8000_0100;
    s.resume_priv = 1'b0;
    step(s, read_none());
    idle_cycles(2);
    sweep();

    // Epoch close and rollback in dual mode
    dual_target = 1'b1;
    s = stim_idle();
    s.lane[0] = reg_write(1'b0, 7, 64'd70);
    step(s, read_none());
    s = stim_idle();
    s.close = 1'b1;
    step(s, read_none());
    s = stim_idle();
    s.lane[0] = reg_write(1'b0, 7, 64'd71);
    s.count = 1'b1;
    step(s, read_none());
    s = stim_idle();
    s.lane[0] = reg_write(1'b0, 7, 64'd72);
    s.capture = 1'b1;
    s.resume_pc = 64'h8000_0200;
    s.resume_priv = 1'b1;
    step(s, read_none());
    idle_cycles(2);
    sweep();
    s = stim_idle();
    s.rollback = 1'b1;
    step(s, read_none());
    idle_cycles(2);
    sweep();

    // Leaving dual mode with an open epoch
    s = stim_idle();
    s.lane[0] = reg_write(1'b0, 8, 64'd80);
    step(s, read_none());
    dual_target = 1'b0;
    step(stim_idle(), read_none());
    idle_cycles(2);
    sweep();
    case_end();
  endtask

  task automatic case_random(string name, bit dual, int unsigned toggle_x10, int cycles);
    case_begin(name);
    do_reset();
    knobs = knobs_default();
    dual_target = dual;
    for (int round = 0; round < 4; round++) begin
      knobs.reg_pool = (round % 2 == 0) ? 4 : 32;
      knobs.close_x10 = dual ? 15 : 5;
      knobs.rollback_x10 = dual ? 10 : 5;
      knobs.toggle_x10 = toggle_x10;
      traffic(cycles / 4);
    end
    idle_cycles(2);
    sweep();
    case_end();
  endtask

  task automatic case_reset();
    stim_t s;
    case_begin("reset_mid_traffic");
    do_reset();
    for (int round = 0; round < 3; round++) begin
      knobs = knobs_default();
      knobs.close_x10 = 15;
      knobs.rollback_x10 = 10;
      knobs.toggle_x10 = 10;
      dual_target = round[0];
      traffic(200 + int'(below(300)));
      reset_mid_cycle();

      // First cycle after reset: a read and a record
      s = stim_idle();
      s.lane[0] = reg_write(1'b0, 9, rnd64());
      step(s, make_read(OPK_RESTORE_INT, 9, OPK_COPY_LIVE));
      step(stim_idle(), make_read(OPK_RESTORE_CSR, int'(OPK_CSR_MINSTRET), OPK_COPY_LIVE));
      idle_cycles(2);
      sweep();
    end
    case_end();
  endtask

  task automatic case_ecc_ram(bit two_bits);
    int r;
    int first;
    int second;
    case_begin(two_bits ? "ecc_ram_double" : "ecc_ram_single");
    for (int trial = 0; trial < 8; trial++) begin
      do_reset();
      populate();
      r = pick_written_reg();
      if (r < 0) begin
        fail("written register", "none");
        break;
      end
      first  = int'(below(CodeW));
      second = two_bits ? pick_other_bit(CodeW, first) : -1;
      request_flip(TargetRam, r, first, second);
      inject_mode   = two_bits ? InjectDouble : InjectSingle;
      corr_pulses   = 0;
      uncorr_pulses = 0;
      if (two_bits) begin
        step(stim_idle(), unchecked(
             make_read((r >= 32) ? OPK_RESTORE_FP : OPK_RESTORE_INT, r % 32, OPK_COPY_LIVE)));
        idle_cycles(3);
        expect_pulses("double RAM", 0, 1, 1);
      end else begin
        read_both_reg(r);
        expect_pulses("single RAM, both copies", 2, 2, 0);

        // Stored words are corrected on every read, never written back
        read_both_reg(r);
        expect_pulses("single RAM, second read", 4, 4, 0);
      end
    end
    case_end();
  endtask

  task automatic case_ecc_flags(bit two_bits);
    stim_t s;
    int r;
    case_begin(two_bits ? "ecc_flag_double" : "ecc_flag_single");
    for (int trial = 0; trial < 4; trial++) begin
      do_reset();
      populate();

      // x5 written by both lanes of one group, so bank 0 holds a stale
      // value that passes its own code
      s = stim_idle();
      s.lane[0] = reg_write(1'b0, 5, 64'd10);
      if (Lanes > 1) s.lane[1] = reg_write(1'b0, 5, 64'd20);
      step(s, read_none());
      idle_cycles(3);
      r = (trial == 0) ? 5 : pick_written_reg();
      if (r < 0) r = 5;

      for (int position = 0; position < RegFlagW; position++) begin
        int first;
        int second;
        first  = two_bits ? int'(below(RegFlagW)) : position;
        second = two_bits ? pick_other_bit(RegFlagW, first) : -1;
        request_flip(TargetRegFlags, r, first, second);
        inject_mode   = two_bits ? InjectDouble : InjectSingle;
        corr_pulses   = 0;
        uncorr_pulses = 0;
        if (two_bits) begin
          step(stim_idle(), unchecked(
               make_read((r >= 32) ? OPK_RESTORE_FP : OPK_RESTORE_INT, r % 32, OPK_COPY_LIVE)));
          idle_cycles(3);
          expect_pulses("double flag", 0, 1, 1);
          break;
        end else begin
          // The first use corrects and writes back, the second is clean
          read_both_reg(r);
          expect_pulses($sformatf("flag bit %0d", position), 1, 1, 0);
          inject_mode = InjectNone;
        end
      end
    end
    case_end();
  endtask

  task automatic case_ecc_words(bit two_bits);
    int word;
    int width;
    int first;
    int second;
    case_begin(two_bits ? "ecc_csr_double" : "ecc_csr_single");
    for (int trial = 0; trial < 12; trial++) begin
      do_reset();
      populate();
      word = trial;
      if (word == int'(OPK_CSR_FCSR) && !HasFp) word = int'(OPK_CSR_MSCRATCH);
      width  = (word == PcWord + 1) ? PrivCodeW : CodeW;
      first  = int'(below(width));
      second = two_bits ? pick_other_bit(width, first) : -1;

      // Only words stored in both copies are read, so a flip is always seen
      if (word < NumCsr && !(live.csr_written[word] && verified.csr_written[word])) continue;
      if (word >= PcWord && !(live.pc_written && verified.pc_written)) continue;
      request_flip(TargetWord, word, first, second);
      inject_mode   = two_bits ? InjectDouble : InjectSingle;
      corr_pulses   = 0;
      uncorr_pulses = 0;
      for (int c = 0; c < 2; c++) begin
        read_t rq;
        rq = (word < NumCsr) ? make_read(OPK_RESTORE_CSR, word, opk_copy_e'(c)) :
            make_read(OPK_RESTORE_PC, 0, opk_copy_e'(c));
        step(stim_idle(), two_bits ? unchecked(rq) : rq);
      end
      idle_cycles(3);
      if (two_bits) begin
        expect_pulses($sformatf("double word %0d", word), 0, 2, 1);
      end else begin
        expect_pulses($sformatf("single word %0d", word), 1, 2, 0);
      end
    end
    case_end();
  endtask

  task automatic case_ecc_word_flags();
    int word;
    case_begin("ecc_csr_flag_single");
    for (int trial = 0; trial < 12; trial++) begin
      do_reset();
      populate();
      word = trial;
      if (word == int'(OPK_CSR_FCSR) && !HasFp) continue;
      for (int position = 0; position < WordFlagW; position++) begin
        request_flip(TargetWordFlag, word, position, -1);
        inject_mode   = InjectSingle;
        corr_pulses   = 0;
        uncorr_pulses = 0;
        for (int c = 0; c < 2; c++) begin
          step(stim_idle(), (word < NumCsr) ? make_read(OPK_RESTORE_CSR, word, opk_copy_e'(c)
               ) : make_read(OPK_RESTORE_PC, 0, opk_copy_e'(c)));
        end
        idle_cycles(3);
        expect_pulses($sformatf("word %0d flag bit %0d", word, position), 1, 1, 0);
        inject_mode = InjectNone;
      end
    end
    case_end();
  endtask

  // A flipped counter bit is corrected before the increment
  task automatic case_ecc_counter();
    stim_t s;
    case_begin("ecc_counter_single");
    for (int trial = 0; trial < 6; trial++) begin
      int word;
      do_reset();
      populate();
      word = (trial % 2 == 0) ? int'(OPK_CSR_MCYCLE) : int'(OPK_CSR_MINSTRET);
      dual_target = trial[1];
      request_flip(TargetWord, word, int'(below(CodeW)), -1);
      inject_mode   = InjectSingle;
      corr_pulses   = 0;
      uncorr_pulses = 0;
      for (int i = 0; i < 20; i++) begin
        s = stim_idle();
        s.count = 1'b1;
        s.lane[0] = reg_write(1'b0, 1 + i % 31, rnd64());
        step(s, read_none());
      end
      idle_cycles(2);
      for (int c = 0; c < 2; c++) begin
        step(stim_idle(), make_read(OPK_RESTORE_CSR, int'(OPK_CSR_MCYCLE), opk_copy_e'(c)));
        step(stim_idle(), make_read(OPK_RESTORE_CSR, int'(OPK_CSR_MINSTRET), opk_copy_e'(c)));
      end
      idle_cycles(3);
      if (corr_pulses < 1) begin
        fail($sformatf("counter %0d ecc_corr pulse", word), "none");
      end
    end
    case_end();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
    cycle_count = 0;
    cases_failed = 0;
    corr_pulses = 0;
    uncorr_pulses = 0;
    inject_mode = InjectNone;
    drive_idle();
    dual_mode = 1'b0;
    dual_target = 1'b0;
    last_dual = 1'b0;
    rst_ni = 1'b0;
    pipeline_clear();
    next_stim = stim_idle();
    next_read = read_none();
    dual_target = 1'b0;
    traffic_left = 0;
    inject_req.target = TargetNone;
    engine_on = 1'b0;
    done_o = 1'b0;
    failed_o = 0;
    wait (start_i);
    @(negedge clk);

    case_directed();
    case_random("tmr_random", 1'b0, 0, 4000);
    case_random("dual_random", 1'b1, 0, 4000);
    case_random("mode_random", 1'b1, 10, 4000);
    case_reset();
    case_ecc_ram(1'b0);
    case_ecc_ram(1'b1);
    case_ecc_flags(1'b0);
    case_ecc_flags(1'b1);
    case_ecc_words(1'b0);
    case_ecc_words(1'b1);
    case_ecc_word_flags();
    case_ecc_counter();

    engine_on = 1'b0;
    failed_o = cases_failed;
    done_o = 1'b1;
  end

endmodule
