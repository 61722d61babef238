// ============================================================================
// tb_bus_voter.sv  Unit testbench of the bus voter
// ============================================================================

`include "opk_typedef.svh"

module tb_bus_voter
  import opk_pkg::*;
#(
    parameter bit Small = 1'b0
);

  // ==========================================================================
  // Build and record types
  // ==========================================================================

  localparam opk_cfg_t Cfg = Small ? OpkCfgSmall : OpkCfgLarge;
  localparam int unsigned OutstandingW = $clog2(Cfg.outstanding + 1);
  localparam string BuildName = Small ? "small" : "large";

  `OPK_TYPEDEF_ALL(Cfg)

  localparam int unsigned AxW = $bits(opk_ax_t);
  localparam int unsigned WW = $bits(opk_w_t);
  localparam int unsigned IackW = $bits(opk_iack_t);
  localparam int unsigned VecW = 256;
  localparam int unsigned MaxCycles = 40000;

  localparam int LaneAw = 0;
  localparam int LaneW = 1;
  localparam int LaneAr = 2;
  localparam int LaneIack = 3;

  typedef logic [VecW-1:0] vec_t;

  typedef struct {
    int   cycle;
    vec_t value;
  } beat_t;

  typedef struct {
    bit forward;
    vec_t value;
    int lead_cycle;
    logic [NumCores-1:0] dis;
    opk_fault_e kind;
    int first_bit;
    bit multi_bit;
  } slot_t;

  int lane_width[4] = '{AxW, WW, AxW, IackW};
  string lane_name[4] = '{"aw", "w", "ar", "iack"};

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  logic [NumCores-1:0] vote_mask;
  logic [HangTimeW-1:0] hang_time;
  logic dual_mode;
  logic safe;
  logic stop_aw;
  logic stop_ar;

  logic [NumCores-1:0] core_aw_valid;
  opk_ax_t [NumCores-1:0] core_aw;
  logic [NumCores-1:0] core_aw_ready;
  logic [NumCores-1:0] core_w_valid;
  opk_w_t [NumCores-1:0] core_w;
  logic [NumCores-1:0] core_w_ready;
  logic [NumCores-1:0] core_ar_valid;
  opk_ax_t [NumCores-1:0] core_ar;
  logic [NumCores-1:0] core_ar_ready;
  logic [NumCores-1:0] core_iack_valid;
  opk_iack_t [NumCores-1:0] core_iack;

  logic lead_aw_ready;
  logic lead_w_ready;
  logic lead_ar_ready;

  logic m_aw_valid;
  opk_ax_t m_aw;
  logic m_aw_ready;
  logic m_w_valid;
  opk_w_t m_w;
  logic m_w_ready;
  logic m_ar_valid;
  opk_ax_t m_ar;
  logic m_ar_ready;
  logic iack_valid;
  opk_iack_t iack;
  logic m_b_done;
  logic m_r_done;
  logic [OutstandingW-1:0] wr_outstanding;
  logic [OutstandingW-1:0] rd_outstanding;
  logic idle;
  logic idle_except_ar;
  opk_st_req_t [NumBusLanes-1:0] st_req;
  opk_vote_rpt_t [NumBusLanes-1:0] rpt;

  opk_bus_voter #(
      .Cfg   (Cfg),
      .ax_t  (opk_ax_t),
      .w_t   (opk_w_t),
      .iack_t(opk_iack_t)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .vote_mask_i      (vote_mask),
      .hang_time_i      (hang_time),
      .dual_mode_i      (dual_mode),
      .safe_i           (safe),
      .stop_aw_i        (stop_aw),
      .stop_ar_i        (stop_ar),
      .core_aw_valid_i  (core_aw_valid),
      .core_aw_i        (core_aw),
      .core_aw_ready_i  (core_aw_ready),
      .core_w_valid_i   (core_w_valid),
      .core_w_i         (core_w),
      .core_w_ready_i   (core_w_ready),
      .core_ar_valid_i  (core_ar_valid),
      .core_ar_i        (core_ar),
      .core_ar_ready_i  (core_ar_ready),
      .core_iack_valid_i(core_iack_valid),
      .core_iack_i      (core_iack),
      .lead_aw_ready_o  (lead_aw_ready),
      .lead_w_ready_o   (lead_w_ready),
      .lead_ar_ready_o  (lead_ar_ready),
      .m_aw_valid_o     (m_aw_valid),
      .m_aw_o           (m_aw),
      .m_aw_ready_i     (m_aw_ready),
      .m_w_valid_o      (m_w_valid),
      .m_w_o            (m_w),
      .m_w_ready_i      (m_w_ready),
      .m_ar_valid_o     (m_ar_valid),
      .m_ar_o           (m_ar),
      .m_ar_ready_i     (m_ar_ready),
      .iack_valid_o     (iack_valid),
      .iack_o           (iack),
      .m_b_done_i       (m_b_done),
      .m_r_done_i       (m_r_done),
      .wr_outstanding_o (wr_outstanding),
      .rd_outstanding_o (rd_outstanding),
      .idle_o           (idle),
      .idle_except_ar_o (idle_except_ar),
      .st_req_i         (st_req),
      .rpt_o            (rpt)
  );

  always #5 clk_i = ~clk_i;

  // ==========================================================================
  // Case setup
  // ==========================================================================

  typedef enum {
    FaultFlip,
    FaultSet,
    FaultDrop,
    FaultExtra,
    FaultHang
  } fault_kind_e;

  typedef struct {
    fault_kind_e kind;
    int          lane;
    int          core;
    int          index;
    int          bit_index;
    vec_t        value;
    int          first_cycle;
    int          last_cycle;
  } fault_t;

  int unsigned seed;
  int failures;
  string case_name;
  bit case_failed;
  int stagger;
  int offset[NumCores];
  int intent_percent[4];
  int ready_percent;
  int num_bursts;
  int num_reads;
  int num_iacks;
  int max_len;
  int drain_cycles;
  fault_t faults[$];
  int stop_first;
  int stop_last;
  int reset_at;
  bit test_during_traffic;
  bit traffic_ready;
  int response_spread;
  int response_base;

  // Golden streams of the fault-free core
  vec_t golden[4][$];

  // Per core request queues and progress
  vec_t core_queue[NumCores][4][$];
  int aw_taken[NumCores];
  int w_bursts_done[NumCores];

  // Lead timeline history
  bit intent_hist[4][MaxCycles];
  bit ready_hist[4][MaxCycles];

  // Logs
  beat_t accepted[4][NumCores][$];
  beat_t port[4][$];
  opk_vote_rpt_t reports[4][$];
  int cycle;
  int aw_handshakes;
  int w_lasts;
  int b_done_count;
  int writes_scheduled;
  int r_done_count;
  int ar_handshakes;
  int b_due[$];
  int r_due[$];
  int lead_stalls;
  int latency_max;
  int latency_lane;

  // Self-test bookkeeping
  opk_st_req_t test_sent[4][$];
  int test_reports;

  function automatic void fail(input int at, input string expected, input string seen);
    if (!case_failed) begin
      $display("RESULT %s_%s FAIL %0d %0d expected %s seen %s", case_name, BuildName, seed, at,
               expected, seen);
    end
    case_failed = 1'b1;
  endfunction

  function automatic int rand_below(input int limit);
    return (limit <= 0) ? 0 : int'($urandom % limit);
  endfunction

  function automatic bit chance(input int percent);
    return rand_below(100) < percent;
  endfunction

  function automatic void default_case(input string name);
    case_name = name;
    case_failed = 1'b0;
    stagger = 2;
    vote_mask = 3'b111;
    dual_mode = 1'b0;
    hang_time = 12'd60;
    intent_percent = '{70, 80, 70, 15};
    ready_percent = 70;
    num_bursts = 40;
    num_reads = 40;
    num_iacks = 6;
    max_len = 3;
    drain_cycles = 300;
    faults.delete();
    stop_first = -1;
    stop_last = -1;
    reset_at = -1;
    test_during_traffic = 1'b0;
    traffic_ready = 1'b0;
    response_spread = 14;
    response_base = 2;
  endfunction

  // ==========================================================================
  // Traffic generation
  // ==========================================================================

  function automatic vec_t random_vec(input int width);
    vec_t v;
    for (int i = 0; i < VecW / 32; i++) begin
      v[i*32+:32] = $urandom;
    end
    return width >= VecW ? v : v & ((vec_t'(1) << width) - 1);
  endfunction

  function automatic void generate_traffic();
    traffic_ready = 1'b1;
    for (int l = 0; l < 4; l++) golden[l].delete();
    for (int b = 0; b < num_bursts; b++) begin
      opk_ax_t ax;
      ax = opk_ax_t'(random_vec(AxW));
      ax.len = AxiLenW'(chance(60) ? 0 : rand_below(max_len + 1));
      ax.burst = AxiBurstIncr;
      golden[LaneAw].push_back(vec_t'(ax));
      for (int k = 0; k <= int'(ax.len); k++) begin
        opk_w_t w;
        w = opk_w_t'(random_vec(WW));
        w.last = (k == int'(ax.len));
        golden[LaneW].push_back(vec_t'(w));
      end
    end
    for (int r = 0; r < num_reads; r++) begin
      golden[LaneAr].push_back(random_vec(AxW));
    end
    for (int i = 0; i < num_iacks; i++) begin
      golden[LaneIack].push_back(random_vec(IackW));
    end
  endfunction

  function automatic void apply_faults();
    for (int c = 0; c < NumCores; c++) begin
      for (int l = 0; l < 4; l++) core_queue[c][l] = golden[l];
    end
    foreach (faults[f]) begin
      fault_t ft;
      ft = faults[f];
      case (ft.kind)
        FaultFlip: core_queue[ft.core][ft.lane][ft.index][ft.bit_index] ^= 1'b1;
        FaultSet: core_queue[ft.core][ft.lane][ft.index] = ft.value;
        FaultDrop: core_queue[ft.core][ft.lane].delete(ft.index);
        FaultExtra: core_queue[ft.core][ft.lane].push_back(ft.value);
        default: ;
      endcase
    end
  endfunction

  function automatic bit hung(input int c, input int lane, input int t);
    foreach (faults[f]) begin
      if (faults[f].kind == FaultHang && faults[f].core == c && faults[f].lane == lane
          && t >= faults[f].first_cycle && t <= faults[f].last_cycle) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void compute_offsets();
    int rank;
    rank = 0;
    for (int c = 0; c < NumCores; c++) begin
      offset[c] = rank * stagger;
      if (vote_mask[c]) rank++;
    end
  endfunction

  function automatic void clear_logs();
    for (int l = 0; l < 4; l++) begin
      port[l].delete();
      reports[l].delete();
      test_sent[l].delete();
      for (int c = 0; c < NumCores; c++) accepted[l][c].delete();
    end
    for (int c = 0; c < NumCores; c++) begin
      aw_taken[c] = 0;
      w_bursts_done[c] = 0;
    end
    cycle = 0;
    aw_handshakes = 0;
    w_lasts = 0;
    b_done_count = 0;
    writes_scheduled = 0;
    r_done_count = 0;
    ar_handshakes = 0;
    b_due.delete();
    r_due.delete();
    lead_stalls  = 0;
    latency_max  = 0;
    test_reports = 0;
  endfunction

  function automatic bit cores_done();
    for (int c = 0; c < NumCores; c++) begin
      if (!vote_mask[c]) continue;
      for (int l = 0; l < 4; l++) begin
        if (core_queue[c][l].size() != 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Cycle driver and monitor
  // ==========================================================================

  task automatic drive_idle();
    core_aw_valid = '0;
    core_w_valid = '0;
    core_ar_valid = '0;
    core_iack_valid = '0;
    core_aw_ready = '0;
    core_w_ready = '0;
    core_ar_ready = '0;
    core_aw = '0;
    core_w = '0;
    core_ar = '0;
    core_iack = '0;
    m_aw_ready = 1'b0;
    m_w_ready = 1'b0;
    m_ar_ready = 1'b0;
    m_b_done = 1'b0;
    m_r_done = 1'b0;
    stop_aw = 1'b0;
    stop_ar = 1'b0;
    safe = 1'b0;
    st_req = '0;
  endtask

  // Drives the inputs of one cycle after the rising edge
  task automatic drive_cycle(input bit traffic);
    int t;
    t = cycle;
    stop_aw = (t >= stop_first) && (t <= stop_last);
    stop_ar = stop_aw;
    ready_hist[LaneAw][t] = lead_aw_ready;
    ready_hist[LaneW][t] = lead_w_ready;
    ready_hist[LaneAr][t] = lead_ar_ready;
    ready_hist[LaneIack][t] = 1'b1;
    for (int l = 0; l < 4; l++) intent_hist[l][t] = traffic && chance(intent_percent[l]);


    for (int c = 0; c < NumCores; c++) begin
      int td;
      bit aw_hs;
      td = t - offset[c];
      core_aw_valid[c] = 1'b0;
      core_w_valid[c] = 1'b0;
      core_ar_valid[c] = 1'b0;
      core_iack_valid[c] = 1'b0;
      core_aw_ready[c] = (td >= 0) && ready_hist[LaneAw][td];
      core_w_ready[c] = (td >= 0) && ready_hist[LaneW][td];
      core_ar_ready[c] = (td >= 0) && ready_hist[LaneAr][td];
      core_aw[c] = opk_ax_t'(random_vec(AxW));
      core_w[c] = opk_w_t'(random_vec(WW));
      core_ar[c] = opk_ax_t'(random_vec(AxW));
      core_iack[c] = opk_iack_t'(random_vec(IackW));
      if (!vote_mask[c] || td < 0) continue;
      if (td == t && ((intent_hist[LaneAw][t] && core_queue[c][LaneAw].size() != 0 && !lead_aw_ready)
                      || (intent_hist[LaneAr][t] && core_queue[c][LaneAr].size() != 0
                          && !lead_ar_ready))) begin
        lead_stalls++;
      end

      // Write address
      aw_hs = 1'b0;
      if (intent_hist[LaneAw][td] && core_queue[c][LaneAw].size() != 0 && !hung(c, LaneAw, t)) begin
        core_aw_valid[c] = 1'b1;
        core_aw[c] = opk_ax_t'(core_queue[c][LaneAw][0][AxW-1:0]);
        if (core_aw_ready[c]) begin
          aw_hs = 1'b1;
          accepted[LaneAw][c].push_back('{t, core_queue[c][LaneAw].pop_front()});
          aw_taken[c]++;
        end
      end

      // Write data follows its own address
      if (intent_hist[LaneW][td] && core_queue[c][LaneW].size() != 0 && !hung(
              c, LaneW, t
          ) && aw_taken[c] > w_bursts_done[c]) begin
        core_w_valid[c] = 1'b1;
        core_w[c] = opk_w_t'(core_queue[c][LaneW][0][WW-1:0]);
        if (core_w_ready[c]) begin
          if (core_w[c].last) w_bursts_done[c]++;
          accepted[LaneW][c].push_back('{t, core_queue[c][LaneW].pop_front()});
        end
      end

      // Read address
      if (intent_hist[LaneAr][td] && core_queue[c][LaneAr].size() != 0 && !hung(c, LaneAr, t)) begin
        core_ar_valid[c] = 1'b1;
        core_ar[c] = opk_ax_t'(core_queue[c][LaneAr][0][AxW-1:0]);
        if (core_ar_ready[c]) begin
          accepted[LaneAr][c].push_back('{t, core_queue[c][LaneAr].pop_front()});
        end
      end

      // Interrupt acknowledge
      if (intent_hist[LaneIack][td] && core_queue[c][LaneIack].size() != 0 && !hung(
              c, LaneIack, t
          )) begin
        core_iack_valid[c] = 1'b1;
        core_iack[c] = opk_iack_t'(core_queue[c][LaneIack][0][IackW-1:0]);
        accepted[LaneIack][c].push_back('{t, core_queue[c][LaneIack].pop_front()});
      end
    end

    m_aw_ready = chance(ready_percent);
    m_w_ready  = chance(ready_percent);
    m_ar_ready = chance(ready_percent);

    m_b_done   = 1'b0;
    if (b_due.size() != 0 && b_due[0] <= t) begin
      m_b_done = 1'b1;
      void'(b_due.pop_front());
    end
    m_r_done = 1'b0;
    if (r_due.size() != 0 && r_due[0] <= t) begin
      m_r_done = 1'b1;
      void'(r_due.pop_front());
    end
  endtask

  // Samples the outputs of one cycle in the middle of the cycle
  task automatic sample_cycle();
    int t;
    t = cycle;

    if (wr_outstanding != OutstandingW'(aw_handshakes - b_done_count)) begin
      fail(t, $sformatf("wr_outstanding %0d", aw_handshakes - b_done_count), $sformatf(
           "%0d", wr_outstanding));
    end
    if (rd_outstanding != OutstandingW'(ar_handshakes - r_done_count)) begin
      fail(t, $sformatf("rd_outstanding %0d", ar_handshakes - r_done_count), $sformatf(
           "%0d", rd_outstanding));
    end
    if (stop_aw && (lead_aw_ready || lead_ar_ready)) begin
      fail(t, "address readies low under stop", "ready high");
    end

    if (m_aw_valid && m_aw_ready) begin
      port[LaneAw].push_back('{t, vec_t'(m_aw)});
      aw_handshakes++;
    end
    if (m_w_valid && m_w_ready) begin
      port[LaneW].push_back('{t, vec_t'(m_w)});
      if (m_w.last) w_lasts++;
    end
    if (m_ar_valid && m_ar_ready) begin
      port[LaneAr].push_back('{t, vec_t'(m_ar)});
      ar_handshakes++;
      r_due.push_back(t + response_base + rand_below(response_spread));
    end
    if (iack_valid) port[LaneIack].push_back('{t, vec_t'(iack)});
    while (writes_scheduled < w_lasts && writes_scheduled < aw_handshakes) begin
      b_due.push_back(t + response_base + rand_below(response_spread));
      writes_scheduled++;
    end
    if (m_b_done) b_done_count++;
    if (m_r_done) r_done_count++;

    for (int l = 0; l < 4; l++) begin
      if (rpt[l].valid) begin
        if (rpt[l].self_test) test_reports++;
        reports[l].push_back(rpt[l]);
      end
    end
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Slots of one lane from the accepted copies, following the voting rules
  function automatic void model_lane(input int lane, output slot_t slots[$],
                                     output logic [NumCores-1:0] lone_dis, output bit lone_seen);
    int n;
    slots.delete();
    lone_dis = '0;
    lone_seen = 1'b0;
    n = 0;
    forever begin
      int times[$];
      int present[$];
      int second;
      logic [NumCores-1:0] on_time;
      logic [NumCores-1:0] late;
      vec_t copy[NumCores];
      vec_t maj;
      vec_t union_mask;
      logic [NumCores-1:0] value_dis;
      slot_t s;

      for (int c = 0; c < NumCores; c++) begin
        if (vote_mask[c] && accepted[lane][c].size() > n) begin
          present.push_back(c);
          times.push_back(accepted[lane][c][n].cycle);
          copy[c] = accepted[lane][c][n].value;
        end else begin
          copy[c] = '0;
        end
      end
      if (present.size() == 0) break;
      if (present.size() == 1) begin
        lone_seen = 1'b1;
        lone_dis  = dual_mode ? vote_mask : (NumCores'(1) << present[0]);
        break;
      end
      times.sort();
      second = times[1];
      on_time = '0;
      late = '0;
      for (int c = 0; c < NumCores; c++) begin
        if (!vote_mask[c]) continue;
        if (accepted[lane][c].size() > n && accepted[lane][c][n].cycle <= second + int'(Cfg.window))
          on_time[c] = 1'b1;
        else late[c] = 1'b1;
      end
      for (int c = 0; c < NumCores; c++) if (!on_time[c]) copy[c] = '0;
      maj = (copy[0] & copy[1]) | (copy[0] & copy[2]) | (copy[1] & copy[2]);
      s.forward = 1'b1;
      if ($countones(on_time) == 2) begin
        vec_t a[$];
        for (int c = 0; c < NumCores; c++) if (on_time[c]) a.push_back(copy[c]);
        s.forward = (a[0] == a[1]);
      end
      union_mask = '0;
      value_dis  = '0;
      for (int c = 0; c < NumCores; c++) begin
        if (on_time[c] && (copy[c] ^ maj) != '0) begin
          value_dis[c] = 1'b1;
          union_mask |= copy[c] ^ maj;
        end
      end
      s.value = maj;
      s.lead_cycle = times[0];
      if (s.forward) begin
        s.dis  = value_dis | late;
        s.kind = OPK_FAULT_VALUE;
        for (int c = NumCores - 1; c >= 0; c--) begin
          if (s.dis[c]) s.kind = value_dis[c] ? OPK_FAULT_VALUE : OPK_FAULT_LATE;
        end
      end else begin
        s.dis  = on_time | late;
        s.kind = OPK_FAULT_NO_MAJORITY;
      end
      s.first_bit = 0;
      for (int b = VecW - 1; b >= 0; b--) if (union_mask[b]) s.first_bit = b;
      s.multi_bit = $countones(union_mask) > 1;
      slots.push_back(s);
      n++;
    end
  endfunction

  function automatic string rpt_text(input logic fwd, input logic [NumCores-1:0] dis,
                                     input opk_fault_e kind, input int first_bit, input bit multi);
    return $sformatf("fwd=%0d dis=%b kind=%s bit=%0d multi=%0d", fwd, dis, kind.name(), first_bit,
                     multi);
  endfunction

  task automatic check_case();
    slot_t slots[4][$];
    logic [NumCores-1:0] lone_dis[4];
    bit lone_seen[4];
    vec_t expect_port[4][$];
    int expect_lead[4][$];

    for (int l = 0; l < 4; l++) begin
      model_lane(l, slots[l], lone_dis[l], lone_seen[l]);
    end

    // Expected port streams
    for (int l = 0; l < 4; l++) begin
      if (l == LaneW) continue;
      foreach (slots[l][i]) begin
        if (slots[l][i].forward) begin
          expect_port[l].push_back(slots[l][i].value);
          expect_lead[l].push_back(slots[l][i].lead_cycle);
        end
      end
    end
    begin
      int w_index;
      w_index = 0;
      foreach (slots[LaneAw][j]) begin
        opk_ax_t ax;
        bit poisoned;
        ax = opk_ax_t'(slots[LaneAw][j].value[AxW-1:0]);
        poisoned = 1'b0;
        for (int k = 0; k <= int'(ax.len); k++) begin
          opk_w_t w;
          if (w_index >= slots[LaneW].size()) break;
          w = opk_w_t'(slots[LaneW][w_index].value[WW-1:0]);
          if (slots[LaneAw][j].forward) begin
            if (!slots[LaneW][w_index].forward || poisoned) w.strb = '0;
            w.last = (k == int'(ax.len));
            expect_port[LaneW].push_back(vec_t'(w));
            expect_lead[LaneW].push_back(slots[LaneW][w_index].lead_cycle);
          end
          poisoned = poisoned || !slots[LaneW][w_index].forward;
          w_index++;
        end
      end
    end

    // Port streams and latency
    for (int l = 0; l < 4; l++) begin
      if (port[l].size() != expect_port[l].size()) begin
        fail(cycle, $sformatf("%0d %s beats", expect_port[l].size(), lane_name[l]), $sformatf(
             "%0d", port[l].size()));
      end
      for (int i = 0; i < port[l].size() && i < expect_port[l].size(); i++) begin
        vec_t seen_value;
        vec_t expect_value;
        seen_value   = port[l][i].value;
        expect_value = expect_port[l][i];
        if (l == LaneW) begin
          opk_w_t ws;
          opk_w_t we;
          ws = opk_w_t'(seen_value[WW-1:0]);
          we = opk_w_t'(expect_value[WW-1:0]);
          if (we.strb == '0) begin
            ws.data = '0;
            we.data = '0;
          end
          seen_value   = vec_t'(ws);
          expect_value = vec_t'(we);
        end
        if (seen_value != expect_value) begin
          fail(port[l][i].cycle, $sformatf("%s beat %0d %h", lane_name[l], i, expect_value),
               $sformatf("%h", seen_value));
          break;
        end
        if (port[l][i].cycle - expect_lead[l][i] > latency_max) begin
          latency_max  = port[l][i].cycle - expect_lead[l][i];
          latency_lane = l;
        end
      end
    end

    // Slot reports in order, events apart
    for (int l = 0; l < 4; l++) begin
      opk_vote_rpt_t closes[$];
      opk_vote_rpt_t events[$];
      foreach (reports[l][i]) begin
        if (reports[l][i].self_test) continue;
        if (reports[l][i].kind inside {OPK_FAULT_LONE, OPK_FAULT_AHEAD})
          events.push_back(reports[l][i]);
        else closes.push_back(reports[l][i]);
      end
      if (closes.size() != slots[l].size()) begin
        fail(cycle, $sformatf("%0d %s slot reports", slots[l].size(), lane_name[l]), $sformatf(
             "%0d", closes.size()));
      end
      for (int i = 0; i < closes.size() && i < slots[l].size(); i++) begin
        slot_t s;
        s = slots[l][i];
        if (closes[i].forward != s.forward || closes[i].dis != s.dis || closes[i].kind != s.kind
            || (s.dis != '0 && (int'(closes[i].first_bit) != s.first_bit
                                || closes[i].multi_bit != s.multi_bit))) begin
          fail(cycle, $sformatf(
               "%s slot %0d %s",
               lane_name[l],
               i,
               rpt_text(
                   s.forward, s.dis, s.kind, s.first_bit, s.multi_bit
               )
               ), rpt_text(
               closes[i].forward,
               closes[i].dis,
               closes[i].kind,
               closes[i].first_bit,
               closes[i].multi_bit
               ));
          break;
        end
      end
      if (lone_seen[l]) begin
        if (events.size() != 1 || events[0].dis != lone_dis[l] || events[0].kind != OPK_FAULT_LONE
            || events[0].forward) begin
          fail(cycle, $sformatf("%s lone event dis=%b", lane_name[l], lone_dis[l]), $sformatf(
               "%0d events", events.size()));
        end
      end else if (events.size() != 0) begin
        fail(cycle, $sformatf("no %s events", lane_name[l]), rpt_text(
             events[0].forward, events[0].dis, events[0].kind, 0, 0));
      end
    end
  endtask

  // ==========================================================================
  // Case runner
  // ==========================================================================

  // Reset rises for 1 ps first, so that flops behind a closed clock gate see
  // the edge of their asynchronous reset
  task automatic apply_reset();
    drive_idle();
    rst_ni = 1'b1;
    #1;
    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    #1;
    if (m_aw_valid || m_w_valid || m_ar_valid || iack_valid || rpt[0].valid || rpt[1].valid
        || rpt[2].valid || rpt[3].valid || wr_outstanding != '0 || rd_outstanding != '0) begin
      fail(cycle, "quiet outputs in reset", "activity");
    end
    @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  task automatic run_case();
    int quiet;
    compute_offsets();
    if (!traffic_ready) generate_traffic();
    apply_faults();
    clear_logs();
    apply_reset();
    quiet = 0;
    while (1) begin
      bit traffic;
      @(posedge clk_i);
      #1;
      traffic = !cores_done();
      drive_cycle(1'b1);
      if (test_during_traffic && chance(10)) begin
        int l;
        l = rand_below(4);
        st_req[l].valid = 1'b1;
        st_req[l].core = CoreIdxW'(rand_below(3));
        st_req[l].bit_index = FirstBitW'(rand_below(lane_width[l]));
      end else begin
        st_req = '0;
      end
      @(negedge clk_i);
      sample_cycle();

      // Idle of every lane implies idle of every lane but AR
      if (idle && !idle_except_ar) begin
        fail(cycle, "idle_except_ar_o high while idle_o is high", "low");
      end

      // Reset in mid traffic restarts the case from a fresh sequence
      if (cycle == reset_at) begin
        reset_at = -1;
        rst_ni   = 1'b0;
        #1;
        if (m_aw_valid || m_w_valid || m_ar_valid || iack_valid || wr_outstanding != '0
            || rd_outstanding != '0 || idle != 1'b1) begin
          fail(cycle, "quiet outputs in reset", "activity");
        end
        generate_traffic();
        apply_faults();
        clear_logs();
        apply_reset();
        continue;
      end

      cycle++;
      if (!traffic && b_due.size() == 0 && r_due.size() == 0 && !m_aw_valid && !m_ar_valid) quiet++;
      else quiet = 0;
      if (quiet > drain_cycles) break;
      if (cycle >= MaxCycles - 1) begin
        fail(cycle, "drain", "watchdog");
        break;
      end
    end
    st_req = '0;
    check_case();
    finish_case();
  endtask

  task automatic finish_case();
    if (!case_failed) begin
      $display("RESULT %s_%s PASS", case_name, BuildName);
    end else begin
      failures++;
    end
  endtask

  // ==========================================================================
  // Self test in idle cycles
  // ==========================================================================

  task automatic run_self_test();
    clear_logs();
    apply_reset();
    repeat (4) @(posedge clk_i);
    for (int l = 0; l < 4; l++) begin
      for (int c = 0; c < NumCores; c++) begin
        for (int k = 0; k < 5; k++) begin
          int bit_index;
          bit in_range;
          bit_index = (k == 4) ?
              lane_width[l] : ((k == 3) ? lane_width[l] - 1 : rand_below(lane_width[l]));
          in_range = bit_index < lane_width[l];
          @(posedge clk_i);
          #1;
          st_req = '0;
          st_req[l].valid = 1'b1;
          st_req[l].core = CoreIdxW'(c);
          st_req[l].bit_index = FirstBitW'(bit_index);
          @(posedge clk_i);
          #1;
          st_req = '0;
          @(posedge clk_i);
          #1;
          if (!rpt[l].valid || !rpt[l].self_test || rpt[l].self_test_ok != in_range
              || (in_range && (rpt[l].dis != (NumCores'(1) << c)
                               || int'(rpt[l].first_bit) != bit_index))) begin
            fail(cycle, $sformatf(
                 "%s self test core %0d bit %0d ok=%0d", lane_name[l], c, bit_index, in_range),
                 $sformatf(
                 "valid=%0d st=%0d ok=%0d dis=%b bit=%0d",
                 rpt[l].valid,
                 rpt[l].self_test,
                 rpt[l].self_test_ok,
                 rpt[l].dis,
                 rpt[l].first_bit
                 ));
          end
          if (m_aw_valid || m_w_valid || m_ar_valid || iack_valid) begin
            fail(cycle, "no voted beat in self test", "voted beat");
          end
        end
      end
    end
    finish_case();
  endtask

  // ==========================================================================
  // Self test against a stuck comparison path
  // ==========================================================================

  typedef enum {
    StuckDecideBit,
    StuckDecideEqual,
    StuckReportBit
  } stuck_path_e;

  string stuck_name[3] = '{
      "decision majority bit 0",
      "decision comparator 0-1",
      "report majority bit 0"
  };

  // Bit 0 of the test pattern is one, so a stuck-at-0 there is always seen.
  // The 0-1 comparator is held equal, which a request on core 0 or 1 exposes.
  task automatic force_stuck(input int lane, input stuck_path_e path);
    case (lane)
      LaneAw: begin
        if (path == StuckDecideBit) force u_dut.u_aw_lane.decide_majority[0] = 1'b0;
        else if (path == StuckDecideEqual) force u_dut.u_aw_lane.equal01 = 1'b1;
        else force u_dut.u_aw_lane.report_majority[0] = 1'b0;
      end
      LaneW: begin
        if (path == StuckDecideBit) force u_dut.u_w_lane.decide_majority[0] = 1'b0;
        else if (path == StuckDecideEqual) force u_dut.u_w_lane.equal01 = 1'b1;
        else force u_dut.u_w_lane.report_majority[0] = 1'b0;
      end
      LaneAr: begin
        if (path == StuckDecideBit) force u_dut.u_ar_lane.decide_majority[0] = 1'b0;
        else if (path == StuckDecideEqual) force u_dut.u_ar_lane.equal01 = 1'b1;
        else force u_dut.u_ar_lane.report_majority[0] = 1'b0;
      end
      default: begin
        if (path == StuckDecideBit) force u_dut.u_iack_lane.decide_majority[0] = 1'b0;
        else if (path == StuckDecideEqual) force u_dut.u_iack_lane.equal01 = 1'b1;
        else force u_dut.u_iack_lane.report_majority[0] = 1'b0;
      end
    endcase
  endtask

  task automatic release_stuck(input int lane);
    case (lane)
      LaneAw: begin
        release u_dut.u_aw_lane.decide_majority[0];
        release u_dut.u_aw_lane.equal01;
        release u_dut.u_aw_lane.report_majority[0];
      end
      LaneW: begin
        release u_dut.u_w_lane.decide_majority[0];
        release u_dut.u_w_lane.equal01;
        release u_dut.u_w_lane.report_majority[0];
      end
      LaneAr: begin
        release u_dut.u_ar_lane.decide_majority[0];
        release u_dut.u_ar_lane.equal01;
        release u_dut.u_ar_lane.report_majority[0];
      end
      default: begin
        release u_dut.u_iack_lane.decide_majority[0];
        release u_dut.u_iack_lane.equal01;
        release u_dut.u_iack_lane.report_majority[0];
      end
    endcase
  endtask

  // One request with an in-range bit, checked in the report two cycles later
  task automatic stuck_request(input int lane, input int core, input bit expect_ok,
                               input string what);
    int bit_index;
    bit_index = rand_below(lane_width[lane]);
    @(posedge clk_i);
    #1;
    st_req = '0;
    st_req[lane].valid = 1'b1;
    st_req[lane].core = CoreIdxW'(core);
    st_req[lane].bit_index = FirstBitW'(bit_index);
    @(posedge clk_i);
    #1;
    st_req = '0;
    @(posedge clk_i);
    #1;
    if (!rpt[lane].valid || !rpt[lane].self_test || rpt[lane].self_test_ok != expect_ok) begin
      fail(cycle, $sformatf(
           "%s self test core %0d bit %0d ok=%0d %s",
           lane_name[lane],
           core,
           bit_index,
           expect_ok,
           what
           ), $sformatf(
           "valid=%0d st=%0d ok=%0d", rpt[lane].valid, rpt[lane].self_test, rpt[lane].self_test_ok
           ));
    end
    if (m_aw_valid || m_w_valid || m_ar_valid || iack_valid) begin
      fail(cycle, "no voted beat in self test", "voted beat");
    end
  endtask

  // Each path is held stuck across one request on an idle lane, then
  // released and tested again
  task automatic run_self_test_stuck();
    clear_logs();
    apply_reset();
    repeat (4) @(posedge clk_i);
    for (int l = 0; l < 4; l++) begin
      for (int p = 0; p < 3; p++) begin
        stuck_path_e path;
        int core;
        path = stuck_path_e'(p);
        core = (path == StuckDecideEqual) ? rand_below(2) : rand_below(NumCores);
        force_stuck(l, path);
        stuck_request(l, core, 1'b0, $sformatf("with a stuck %s", stuck_name[p]));
        release_stuck(l);
        stuck_request(l, core, 1'b1, $sformatf("after release of the %s", stuck_name[p]));
      end
    end
    finish_case();
  endtask

  // ==========================================================================
  // Core running ahead
  // ==========================================================================

  task automatic run_ahead(input bit dual);
    bit ahead_seen;
    logic [NumCores-1:0] charged;
    stagger = 3;
    hang_time = 12'd400;
    num_bursts = 0;
    num_reads = 0;
    num_iacks = 0;
    compute_offsets();
    generate_traffic();
    apply_faults();
    for (int i = 0; i < 2 * int'(Cfg.bus_slot_depth); i++)
      core_queue[2][LaneAr].push_back(random_vec(AxW));
    clear_logs();
    apply_reset();
    intent_percent = '{0, 0, 100, 0};
    ahead_seen = 1'b0;
    // A pair core ahead of its partner charges both pair cores
    vote_mask = dual ? 3'b110 : 3'b111;
    dual_mode = dual;
    charged   = dual ? 3'b110 : 3'b100;
    for (int i = 0; i < 200; i++) begin
      @(posedge clk_i);
      #1;
      drive_cycle(1'b1);
      m_ar_ready = 1'b1;
      @(negedge clk_i);
      sample_cycle();
      cycle++;
    end
    foreach (reports[LaneAr][i]) begin
      if (reports[LaneAr][i].kind == OPK_FAULT_AHEAD && reports[LaneAr][i].dis == charged)
        ahead_seen = 1'b1;
      else if (!reports[LaneAr][i].self_test) begin
        fail(cycle, $sformatf("only ahead charges dis=%b", charged), rpt_text(
             reports[LaneAr][i].forward,
             reports[LaneAr][i].dis,
             reports[LaneAr][i].kind,
             reports[LaneAr][i].first_bit,
             reports[LaneAr][i].multi_bit
             ));
      end
    end
    if (!ahead_seen) fail(cycle, $sformatf("ahead charge dis=%b", charged), "none");
    if (port[LaneAr].size() != 0)
      fail(cycle, "no voted read", $sformatf("%0d", port[LaneAr].size()));
    finish_case();
  endtask

  // All three cores hand over the same AW. Cores 1 and 2 leave the vote
  // mask after the slot is decided and before it closes, so core 0 is the
  // only voting copy at the close. Its copy equals the voted address and
  // must not be charged.
  task automatic run_mask_drop();
    opk_ax_t address;
    int      aw_seen;
    int      closes;
    address      = '0;
    address.addr = 'h1234_5670;
    address.len  = 8'd0;
    address.id   = '1;
    apply_reset();
    vote_mask = 3'b111;
    dual_mode = 1'b0;
    aw_seen   = 0;
    closes    = 0;

    for (int i = 0; i < 60; i++) begin
      @(posedge clk_i);
      #1;
      core_aw_valid = '0;
      core_w_valid  = '0;
      vote_mask     = (i >= 14) ? 3'b001 : 3'b111;
      core_aw_ready = {NumCores{lead_aw_ready}};
      core_w_ready  = {NumCores{lead_w_ready}};
      m_aw_ready    = 1'b1;
      m_w_ready     = 1'b1;
      if (i == 10 || i == 12 || i == 14) begin
        core_aw_valid[(i-10)/2] = 1'b1;
        core_aw[(i-10)/2]       = address;
      end
      @(negedge clk_i);
      if (m_aw_valid && m_aw_ready) aw_seen++;
      if (rpt[LaneAw].valid && !rpt[LaneAw].self_test) begin
        closes++;
        if (rpt[LaneAw].dis != '0) begin
          fail(cycle, "aw slot closed without charge", rpt_text(
               rpt[LaneAw].forward,
               rpt[LaneAw].dis,
               rpt[LaneAw].kind,
               rpt[LaneAw].first_bit,
               rpt[LaneAw].multi_bit
               ));
        end
      end
      cycle++;
    end
    if (aw_seen != 1) fail(cycle, "one voted AW", $sformatf("%0d", aw_seen));
    if (closes != 1) fail(cycle, "one aw slot report", $sformatf("%0d", closes));
    drive_idle();
    finish_case();
  endtask

  // Core 1 sends one read that the others never send. Its copy is discarded
  // as lone, core 1 leaves the vote and returns, and the next reads of all
  // three cores must vote in the same slots with no further charge.
  task automatic run_lone_return();
    int lone_charges;
    stagger = 1;
    hang_time = 12'd40;
    num_bursts = 0;
    num_reads = 0;
    num_iacks = 0;
    compute_offsets();
    generate_traffic();
    apply_faults();
    clear_logs();
    apply_reset();
    intent_percent = '{0, 0, 100, 0};
    core_queue[1][LaneAr].push_back(random_vec(AxW));
    for (int i = 0; i < 300; i++) begin
      if (i == 100) vote_mask = 3'b101;
      if (i == 120) begin
        vec_t read;
        vote_mask = 3'b111;
        for (int n = 0; n < 4; n++) begin
          read = random_vec(AxW);
          for (int c = 0; c < NumCores; c++) core_queue[c][LaneAr].push_back(read);
        end
      end
      @(posedge clk_i);
      #1;
      drive_cycle(1'b1);
      m_ar_ready = 1'b1;
      @(negedge clk_i);
      sample_cycle();
      cycle++;
    end
    lone_charges = 0;
    foreach (reports[LaneAr][i]) begin
      if (reports[LaneAr][i].self_test || reports[LaneAr][i].dis == '0) continue;
      if (reports[LaneAr][i].kind == OPK_FAULT_LONE && reports[LaneAr][i].dis == 3'b010) begin
        lone_charges++;
      end else begin
        fail(cycle, "only a lone charge of core 1", rpt_text(
             reports[LaneAr][i].forward,
             reports[LaneAr][i].dis,
             reports[LaneAr][i].kind,
             reports[LaneAr][i].first_bit,
             reports[LaneAr][i].multi_bit
             ));
      end
    end
    if (lone_charges != 1) fail(cycle, "one lone charge of core 1", $sformatf("%0d", lone_charges));
    if (port[LaneAr].size() != 4) begin
      fail(cycle, "4 voted reads after the return", $sformatf("%0d", port[LaneAr].size()));
    end
    finish_case();
  endtask

  // Core 1 sends one read that the others never send, under a hang time of
  // 1,000 cycles. HANG_TIME is lowered to 40 cycles once the copy has waited
  // 100, so the copy has outlasted the new hang time and must be charged LONE
  // within a few cycles of the change, as on the retire stream.
  task automatic run_hang_lowered();
    localparam int LowerAt = 100;
    int lone_at;
    stagger = 1;
    hang_time = 12'd1000;
    num_bursts = 0;
    num_reads = 0;
    num_iacks = 0;
    compute_offsets();
    generate_traffic();
    apply_faults();
    clear_logs();
    apply_reset();
    intent_percent = '{0, 0, 100, 0};
    core_queue[1][LaneAr].push_back(random_vec(AxW));
    lone_at = -1;
    for (int i = 0; i < 400; i++) begin
      if (i == LowerAt) hang_time = 12'd40;
      @(posedge clk_i);
      #1;
      drive_cycle(1'b1);
      m_ar_ready = 1'b1;
      @(negedge clk_i);
      sample_cycle();
      if (rpt[LaneAr].valid && !rpt[LaneAr].self_test && rpt[LaneAr].dis != '0) begin
        if (rpt[LaneAr].kind == OPK_FAULT_LONE && rpt[LaneAr].dis == 3'b010 && lone_at < 0) begin
          lone_at = cycle;
        end else begin
          fail(cycle, "only a lone charge of core 1", rpt_text(
               rpt[LaneAr].forward,
               rpt[LaneAr].dis,
               rpt[LaneAr].kind,
               rpt[LaneAr].first_bit,
               rpt[LaneAr].multi_bit
               ));
        end
      end
      cycle++;
    end
    if (accepted[LaneAr][1].size() != 1 || accepted[LaneAr][1][0].cycle >= LowerAt - 40) begin
      fail(cycle, "lone read of core 1 taken before the change", $sformatf(
           "%0d taken", accepted[LaneAr][1].size()));
    end
    if (lone_at < 0 || lone_at > LowerAt + 8) begin
      fail(cycle, $sformatf("lone charge of core 1 by cycle %0d", LowerAt + 8), $sformatf(
           "cycle %0d", lone_at));
    end
    if (port[LaneAr].size() != 0) begin
      fail(cycle, "no voted read", $sformatf("%0d", port[LaneAr].size()));
    end
    finish_case();
  endtask

  // Core 1 sends reads that the other cores never send, behind older slots
  // that wait. Each such copy must be charged LONE in the (H + 1)-th cycle
  // after its own transfer, and the report is taken 3 cycles later, since no
  // slot of the lane closes meanwhile. LoneHoldReady: the chip holds ARREADY
  // low for 200 cycles, so the first of two voted reads waits in the voted
  // output and the second behind it. LoneOutstanding: the responses come 200
  // cycles after each voted read, so the read past the outstanding limit
  // waits. LoneTwice: two lone copies in consecutive slots, the first of
  // which stays open for the other cores after its charge.
  typedef enum {
    LoneHoldReady,
    LoneOutstanding,
    LoneTwice
  } lone_variant_e;

  task automatic run_lone_behind(input lone_variant_e variant);
    localparam int HoldUntil = 200;
    localparam int HangTime = 40;
    int extra;
    int lone_at[$];
    stagger = 1;
    hang_time = 12'(HangTime);
    num_bursts = 0;
    num_reads = (variant == LoneOutstanding) ? Cfg.outstanding + 1 : 2;
    num_iacks = 0;
    response_base = (variant == LoneOutstanding) ? HoldUntil : 2;
    response_spread = 1;
    extra = (variant == LoneTwice) ? 2 : 1;
    compute_offsets();
    generate_traffic();
    apply_faults();
    clear_logs();
    apply_reset();
    intent_percent = '{0, 0, 100, 0};
    for (int n = 0; n < extra; n++) core_queue[1][LaneAr].push_back(random_vec(AxW));
    for (int i = 0; i < 2 * HoldUntil; i++) begin
      @(posedge clk_i);
      #1;
      drive_cycle(1'b1);
      m_ar_ready = (variant != LoneHoldReady) || (cycle >= HoldUntil);
      @(negedge clk_i);
      sample_cycle();
      if (rpt[LaneAr].valid && !rpt[LaneAr].self_test && rpt[LaneAr].dis != '0) begin
        if (rpt[LaneAr].kind == OPK_FAULT_LONE && rpt[LaneAr].dis == 3'b010) begin
          lone_at.push_back(cycle);
        end else begin
          fail(cycle, "only lone charges of core 1", rpt_text(
               rpt[LaneAr].forward,
               rpt[LaneAr].dis,
               rpt[LaneAr].kind,
               rpt[LaneAr].first_bit,
               rpt[LaneAr].multi_bit
               ));
        end
      end
      cycle++;
    end
    if (accepted[LaneAr][1].size() != num_reads + extra) begin
      fail(cycle, $sformatf("%0d reads of core 1", num_reads + extra), $sformatf(
           "%0d", accepted[LaneAr][1].size()));
    end else begin
      for (int n = 0; n < extra; n++) begin
        int sent;
        int due;
        sent = accepted[LaneAr][1][num_reads+n].cycle;
        due  = sent + HangTime + 1 + 3;
        if (variant != LoneTwice && due >= HoldUntil) begin
          fail(cycle, "lone read of core 1 taken well before the older slot is decided",
               $sformatf("taken at %0d", sent));
        end
        if (n >= lone_at.size() || lone_at[n] != due) begin
          fail(cycle, $sformatf("lone charge %0d of core 1 in cycle %0d", n, due), (n < lone_at.size()
               ) ? $sformatf("cycle %0d", lone_at[n]) : "none");
        end
      end
    end
    if (lone_at.size() != extra) begin
      fail(cycle, $sformatf("%0d lone charges of core 1", extra), $sformatf("%0d", lone_at.size()));
    end
    if (port[LaneAr].size() != num_reads) begin
      fail(cycle, $sformatf("%0d voted reads", num_reads), $sformatf("%0d", port[LaneAr].size()));
    end
    finish_case();
  endtask

  // ==========================================================================
  // Safe state in mid traffic
  // ==========================================================================

  // The safe state rises with copies of the lagging cores still arriving.
  // No AW or AR may newly appear on the voted master from the cycle after,
  // while every burst already forwarded completes its W beats.
  task automatic run_safe_stop();
    localparam int SafeAt = 60;
    bit aw_open;
    bit ar_open;
    int lead_addresses;
    stagger = 3;
    intent_percent = '{90, 90, 90, 0};
    ready_percent = 80;
    num_bursts = 60;
    num_reads = 60;
    num_iacks = 0;
    compute_offsets();
    generate_traffic();
    apply_faults();
    clear_logs();
    apply_reset();
    stop_first = SafeAt;
    stop_last = MaxCycles;
    aw_open = 1'b0;
    ar_open = 1'b0;
    for (int i = 0; i < 400; i++) begin
      @(posedge clk_i);
      #1;
      drive_cycle(1'b1);
      safe = cycle >= SafeAt;
      @(negedge clk_i);
      sample_cycle();
      if (cycle > SafeAt && m_aw_valid && !aw_open) begin
        fail(cycle, "no new voted AW after the safe state", $sformatf("%h", m_aw));
      end
      if (cycle > SafeAt && m_ar_valid && !ar_open) begin
        fail(cycle, "no new voted AR after the safe state", $sformatf("%h", m_ar));
      end
      aw_open = m_aw_valid && !m_aw_ready;
      ar_open = m_ar_valid && !m_ar_ready;
      cycle++;
    end
    lead_addresses = accepted[LaneAw][0].size() + accepted[LaneAr][0].size();
    if (lead_addresses <= aw_handshakes + ar_handshakes) begin
      fail(cycle, "addresses of the leading core held back by the safe state", $sformatf(
           "%0d accepted, %0d forwarded", lead_addresses, aw_handshakes + ar_handshakes));
    end
    if (w_lasts != aw_handshakes) begin
      fail(cycle, $sformatf("%0d W bursts completed", aw_handshakes), $sformatf("%0d", w_lasts));
    end
    finish_case();
  endtask

  // A dual-mode pair sends a W beat while its AW is stopped, then both cores
  // leave the vote for a rollback and return. The replayed write must reach
  // the port as one AW with its own W beat, and the voter must end idle.
  task automatic run_w_ahead_rollback();
    opk_ax_t address;
    opk_w_t  stale;
    opk_w_t  replay;
    int      aw_seen;
    int      w_seen;
    address      = '0;
    address.addr = 'h40;
    stale        = '0;
    stale.data   = 'h1111;
    stale.strb   = '1;
    stale.last   = 1'b1;
    replay       = stale;
    replay.data  = 'h2222;
    apply_reset();
    vote_mask = 3'b011;
    dual_mode = 1'b1;
    aw_seen   = 0;
    w_seen    = 0;

    for (int i = 0; i < 120; i++) begin
      @(posedge clk_i);
      #1;
      core_aw_valid = '0;
      core_w_valid  = '0;
      stop_aw       = i < 60;
      vote_mask     = ((i >= 40) && (i < 50)) ? 3'b000 : 3'b011;
      core_aw_ready = {NumCores{lead_aw_ready}};
      core_w_ready  = {NumCores{lead_w_ready}};
      m_aw_ready    = 1'b1;
      m_w_ready     = 1'b1;

      // Stale beat ahead of its address, then the replayed write
      if (i == 10 || i == 12) begin
        core_w_valid[(i-10)/2] = 1'b1;
        core_w[(i-10)/2]       = stale;
      end
      if (i == 70 || i == 72) begin
        core_aw_valid[(i-70)/2] = 1'b1;
        core_aw[(i-70)/2]       = address;
      end
      if (i == 74 || i == 76) begin
        core_w_valid[(i-74)/2] = 1'b1;
        core_w[(i-74)/2]       = replay;
      end
      @(negedge clk_i);
      if (m_aw_valid && m_aw_ready) aw_seen++;
      if (m_w_valid && m_w_ready) begin
        w_seen++;
        if (m_w.data != replay.data) begin
          fail(cycle, $sformatf("W data %h", replay.data), $sformatf("%h", m_w.data));
        end
      end
      cycle++;
    end
    if (aw_seen != 1 || w_seen != 1) begin
      fail(cycle, "one AW and one W", $sformatf("%0d AW %0d W", aw_seen, w_seen));
    end
    if (!idle) fail(cycle, "idle voter", "busy");
    drive_idle();
    finish_case();
  endtask

  // A dual-mode pair hands over two differing AW copies for one slot, so the
  // address is dropped, and both cores leave the vote before either sends the
  // W beat. The replayed write must reach the port with its own W beat.
  task automatic run_aw_dropped_rollback();
    opk_ax_t first;
    opk_ax_t other;
    opk_w_t  replay;
    int      aw_seen;
    int      w_seen;
    first        = '0;
    first.addr   = 'h40;
    other        = first;
    other.addr   = 'h80;
    replay       = '0;
    replay.data  = 'h3333;
    replay.strb  = '1;
    replay.last  = 1'b1;
    apply_reset();
    vote_mask = 3'b011;
    dual_mode = 1'b1;
    aw_seen   = 0;
    w_seen    = 0;

    for (int i = 0; i < 120; i++) begin
      @(posedge clk_i);
      #1;
      core_aw_valid = '0;
      core_w_valid  = '0;
      stop_aw       = (i >= 20) && (i < 60);
      vote_mask     = ((i >= 40) && (i < 50)) ? 3'b000 : 3'b011;
      core_aw_ready = {NumCores{lead_aw_ready}};
      core_w_ready  = {NumCores{lead_w_ready}};
      m_aw_ready    = 1'b1;
      m_w_ready     = 1'b1;

      // Differing addresses of the discarded epoch, then the replayed write
      if (i == 10) begin
        core_aw_valid[0] = 1'b1;
        core_aw[0]       = first;
      end
      if (i == 12) begin
        core_aw_valid[1] = 1'b1;
        core_aw[1]       = other;
      end
      if (i == 70 || i == 72) begin
        core_aw_valid[(i-70)/2] = 1'b1;
        core_aw[(i-70)/2]       = first;
      end
      if (i == 74 || i == 76) begin
        core_w_valid[(i-74)/2] = 1'b1;
        core_w[(i-74)/2]       = replay;
      end
      @(negedge clk_i);
      if (m_aw_valid && m_aw_ready) begin
        aw_seen++;
        if (m_aw.addr != first.addr) begin
          fail(cycle, $sformatf("AW address %h", first.addr), $sformatf("%h", m_aw.addr));
        end
      end
      if (m_w_valid && m_w_ready) begin
        w_seen++;
        if (m_w.data != replay.data) begin
          fail(cycle, $sformatf("W data %h", replay.data), $sformatf("%h", m_w.data));
        end
      end
      cycle++;
    end
    if (aw_seen != 1 || w_seen != 1) begin
      fail(cycle, "one AW and one W", $sformatf("%0d AW %0d W", aw_seen, w_seen));
    end
    if (!idle) fail(cycle, "idle voter", "busy");
    drive_idle();
    finish_case();
  endtask

  // ==========================================================================
  // Case list
  // ==========================================================================

  function automatic fault_t flip(input int lane, input int core, input int index,
                                  input int bit_index);
    fault_t f;
    f = '{FaultFlip, lane, core, index, bit_index, '0, 0, 0};
    return f;
  endfunction

  typedef enum {
    RunTraffic,
    RunSelfTest,
    RunSelfTestStuck,
    RunAhead,
    RunLoneReturn,
    RunWAheadRollback,
    RunAwDroppedRollback,
    RunSafeStop,
    RunAheadDual,
    RunMaskDrop,
    RunHangLowered,
    RunLoneBehind,
    RunLoneOutstanding,
    RunLoneTwice
  } run_kind_e;

  // Sets up case number index and returns how it runs
  function automatic run_kind_e setup_case(input int index, output bit last);
    int k;
    last = 1'b0;
    k = index;

    // Fault-free full rate and measured latency
    if (k < 4) begin
      default_case($sformatf("full_rate_s%0d", k));
      stagger = k;
      intent_percent = '{100, 100, 100, 30};
      ready_percent = 100;
      num_bursts = 120;
      num_reads = 150;
      num_iacks = 20;
      max_len = 0;
      response_base = 1;
      response_spread = 1;
      return RunTraffic;
    end
    k -= 4;

    // Random traffic with backpressure
    if (k < 4) begin
      default_case($sformatf("backpressure_s%0d", k));
      stagger = k;
      ready_percent = 40 + 10 * k;
      return RunTraffic;
    end
    k -= 4;

    // Single bit flips on every channel and core
    if (k < 12) begin
      int l;
      int c;
      l = k / 3;
      c = k % 3;
      default_case($sformatf("flip_%s_core%0d", lane_name[l], c));
      stagger = 1 + c;
      if (l == LaneIack) begin
        num_iacks = 8;
        intent_percent[LaneIack] = 40;
      end
      generate_traffic();
      for (int f = 0; f < 3; f++) begin
        faults.push_back(flip(l, c, (f * 5 + 1) % golden[l].size(), rand_below(lane_width[l])));
      end
      return RunTraffic;
    end
    k -= 12;

    case (k)
      0: begin
        default_case("two_cores_wrong");
        faults.push_back(flip(LaneAr, 0, 4, 3));
        faults.push_back(flip(LaneAr, 2, 4, 9));
      end
      1: begin
        fault_t f;
        default_case("wrong_address");
        generate_traffic();
        f = '{FaultSet, LaneAw, 1, 6, 0, golden[LaneAw][6], 0, 0};
        f.value[30:20] = ~f.value[30:20];
        faults.push_back(f);
      end
      2: begin
        default_case("late_core");
        stagger = 3;
        faults.push_back('{FaultHang, LaneAr, 1, 0, 0, '0, 30, 45});
      end
      3: begin
        default_case("missing_request");
        faults.push_back('{FaultDrop, LaneAr, 2, 20, 0, '0, 0, 0});
      end
      4, 5, 6: begin
        default_case($sformatf("spurious_core%0d", k - 4));
        stagger = 3;
        faults.push_back('{FaultExtra, LaneAr, k - 4, 0, 0, random_vec(AxW), 0, 0});
        drain_cycles = 200;
      end
      7: begin
        default_case("spurious_dual");
        vote_mask  = 3'b011;
        dual_mode  = 1'b1;
        num_bursts = 10;
        faults.push_back('{FaultExtra, LaneAw, 1, 0, 0, random_vec(AxW), 0, 0});
        drain_cycles = 200;
      end
      8: begin
        default_case("no_majority_dual_aw");
        vote_mask = 3'b011;
        dual_mode = 1'b1;
        faults.push_back(flip(LaneAw, 1, 5, 40));
        faults.push_back(flip(LaneAw, 0, 17, 30));
      end
      9: begin
        default_case("no_majority_dual_w");
        vote_mask = 3'b011;
        dual_mode = 1'b1;
        faults.push_back(flip(LaneW, 0, 7, 2));
        faults.push_back(flip(LaneW, 1, 30, 5));
      end
      10: begin
        default_case("no_majority_masked_ar");
        vote_mask = 3'b101;
        faults.push_back(flip(LaneAr, 2, 9, 1));
      end
      11: begin
        default_case("no_majority_window_ar");
        stagger = 1;
        faults.push_back(flip(LaneAr, 0, 12, 7));
        faults.push_back('{FaultHang, LaneAr, 2, 0, 0, '0, 0, 400});
      end
      12: begin
        default_case("stop_aw_ar");
        stop_first = 40;
        stop_last  = 120;
      end
      13: begin
        default_case("self_test_idle");
        return RunSelfTest;
      end
      14: begin
        default_case("self_test_traffic");
        test_during_traffic = 1'b1;
      end
      15, 16, 17: begin
        default_case($sformatf("reset_mid_traffic_%0d", k - 15));
        stagger  = k - 14;
        reset_at = 30 + 37 * (k - 15);
      end
      18: begin
        default_case("ahead");
        return RunAhead;
      end
      19: begin
        default_case("self_test_stuck");
        return RunSelfTestStuck;
      end
      20: begin
        default_case("lone_return");
        return RunLoneReturn;
      end
      21: begin
        default_case("w_ahead_rollback");
        return RunWAheadRollback;
      end
      22: begin
        default_case("safe_stop");
        return RunSafeStop;
      end
      23: begin
        default_case("aw_dropped_rollback");
        return RunAwDroppedRollback;
      end
      24: begin
        default_case("ahead_dual");
        return RunAheadDual;
      end
      25: begin
        default_case("mask_drop_after_decision");
        return RunMaskDrop;
      end
      26: begin
        default_case("hang_time_lowered");
        return RunHangLowered;
      end
      27: begin
        default_case("lone_behind_decision");
        return RunLoneBehind;
      end
      28: begin
        default_case("lone_behind_outstanding");
        return RunLoneOutstanding;
      end
      29: begin
        default_case("lone_behind_lone");
        return RunLoneTwice;
      end
      default: begin
        default_case("random_long");
        stagger = 3;
        num_bursts = 300;
        num_reads = 300;
        num_iacks = 30;
        ready_percent = 55;
        last = 1'b1;
      end
    endcase
    return RunTraffic;
  endfunction

  // Checks that need the whole case
  function automatic void post_case(input int index);
    if (index < 4) begin
      if (lead_stalls != 0) begin
        $display("RESULT full_rate_stall_s%0d_%s FAIL %0d %0d expected 0 seen %0d", index,
                 BuildName, seed, cycle, lead_stalls);
        failures++;
      end else begin
        $display("RESULT full_rate_stall_s%0d_%s PASS", index, BuildName);
      end
      if (latency_max > index + 2) begin
        $display("RESULT latency_s%0d_%s FAIL %0d %0d expected %0d seen %0d on %s", index,
                 BuildName, seed, cycle, index + 2, latency_max, lane_name[latency_lane]);
        failures++;
      end else begin
        $display("RESULT latency_s%0d_%s PASS measured %0d limit %0d", index, BuildName,
                 latency_max, index + 2);
      end
    end
    if (case_name == "self_test_traffic") begin
      int bad;
      bad = 0;
      for (int l = 0; l < 4; l++) begin
        foreach (reports[l][i]) begin
          if (reports[l][i].self_test && !reports[l][i].self_test_ok) bad++;
        end
      end
      if (bad != 0 || test_reports == 0) begin
        $display(
            "RESULT self_test_traffic_ok_%s FAIL %0d %0d expected %0d good reports seen %0d bad",
            BuildName, seed, cycle, test_reports, bad);
        failures++;
      end else begin
        $display("RESULT self_test_traffic_ok_%s PASS", BuildName);
      end
    end
  endfunction

  initial begin
    bit last;
    failures = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    drive_idle();
    vote_mask = 3'b111;
    dual_mode = 1'b0;
    hang_time = 12'd60;
    last = 1'b0;
    for (int index = 0; !last; index++) begin
      run_kind_e kind;
      kind = setup_case(index, last);
      case (kind)
        RunSelfTest: run_self_test();
        RunSelfTestStuck: run_self_test_stuck();
        RunAhead: run_ahead(1'b0);
        RunAheadDual: run_ahead(1'b1);
        RunMaskDrop: run_mask_drop();
        RunHangLowered: run_hang_lowered();
        RunLoneBehind: run_lone_behind(LoneHoldReady);
        RunLoneOutstanding: run_lone_behind(LoneOutstanding);
        RunLoneTwice: run_lone_behind(LoneTwice);
        RunLoneReturn: run_lone_return();
        RunWAheadRollback: run_w_ahead_rollback();
        RunAwDroppedRollback: run_aw_dropped_rollback();
        RunSafeStop: run_safe_stop();
        default: run_case();
      endcase
      post_case(index);
    end
    $display("SUMMARY %s failures %0d", BuildName, failures);
    // A failing run still ends with $finish, so that its coverage data is
    // written. The make target fails on the RESULT lines instead.
    if (failures != 0) $display("bus voter unit test failed");
    $finish;
  end

endmodule
