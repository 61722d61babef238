// ============================================================================
// opk_fault_class.sv  Disagreement counters and fault decisions
// ============================================================================

module opk_fault_class
  import opk_pkg::*;
#(
    parameter opk_cfg_t Cfg = OpkCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    input opk_mode_e                    mode_i,
    input logic          [NumCores-1:0] vote_mask_i,
    input opk_vote_rpt_t [NumLanes-1:0] rpt_i,
    input logic          [NumCores-1:0] late_r_i,
    input logic          [NumCores-1:0] late_b_i,
    input logic                         ecc_corr_i,
    input logic                         ecc_uncorr_i,

    // ------------------------------------------------------------------------
    // Codes of the sequences and of released held writes
    // ------------------------------------------------------------------------
    input logic            seq_fault_valid_i,
    input opk_fault_code_t seq_fault_code_i,
    input logic            bus_fault_valid_i,
    input opk_fault_code_t bus_fault_code_i,
    input logic            pc_mismatch_i,

    // ------------------------------------------------------------------------
    // Configuration and control
    // ------------------------------------------------------------------------
    input logic [    BucketW-1:0] bucket_inc_i,
    input logic [LeakPeriodW-1:0] leak_period_i,
    input logic [    BucketW-1:0] bucket_threshold_i,
    input logic [    BucketW-1:0] pair_threshold_i,
    input logic                   cnt_clear_i,
    input logic [   NumCores-1:0] readmit_i,

    // ------------------------------------------------------------------------
    // Decisions
    // ------------------------------------------------------------------------
    output logic [NumCores-1:0] excluded_o,
    output logic [NumCores-1:0] permanent_o,
    output logic                resync_req_o,
    output logic [CoreIdxW-1:0] resync_core_o,
    output logic                perm_req_o,
    output logic [CoreIdxW-1:0] perm_core_o,
    output logic                rollback_req_o,
    output logic                safe_req_o,
    output logic                idle_o,

    // ------------------------------------------------------------------------
    // Fault codes and readout
    // ------------------------------------------------------------------------
    output logic                                                       fault_valid_o,
    output opk_fault_code_t                                            fault_code_o,
    output logic            [CounterW-1:0]                             drop_count_o,
    output logic            [NumCores-1:0][NumLanes-1:0][CounterW-1:0] counter_o,
    output logic            [NumCores-1:0][ BucketW-1:0]               bucket_o,
    output logic            [ BucketW-1:0]                             pair_bucket_o
);

  localparam int unsigned SlotCountW = 4;
  localparam int unsigned ChargeW = 2;
  localparam int unsigned SrcSafe = 0;
  localparam int unsigned SrcDecision = 1;
  localparam int unsigned SrcSequence = 2;
  localparam int unsigned SrcEcc = 3;
  localparam int unsigned SrcBus = 4;
  localparam int unsigned SrcLane = 5;
  localparam int unsigned NumSources = SrcLane + NumLanes;
  localparam int unsigned DropCountW = $clog2(NumSources + 1);
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueIdxW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned PlaceW = $clog2(QueueDepth + NumSources + 1);
  localparam logic [CounterW-1:0] CounterMax = '1;
  localparam logic [BucketW-1:0] BucketMax = '1;

  typedef logic [SlotCountW-1:0] slot_count_t;

  // Condensed view of one cycle of reports
  typedef struct packed {
    logic                                           any;
    logic                                           after_safe;
    logic [NumCores-1:0][NumLanes-1:0][ChargeW-1:0] charge;
    logic [NumCores-1:0]                            charged;
    slot_count_t [NumCores-1:0]                     slots;
    logic                                           common;
    logic [LaneIdxW-1:0]                            common_lane;
    logic                                           mismatch;
    logic [LaneIdxW-1:0]                            mismatch_lane;
    logic [NumLanes-1:0]                            event_valid;
    opk_fault_code_t [NumLanes-1:0]                 event_code;
    logic                                           ecc_corr;
    logic                                           ecc_uncorr;
  } stage_t;

  function automatic logic [CoreIdxW-1:0] lowest_core(logic [NumCores-1:0] mask);
    logic [CoreIdxW-1:0] core;
    core = OpkCoreNone;
    for (int c = NumCores - 1; c >= 0; c--) begin
      if (mask[c]) begin
        core = CoreIdxW'(c);
      end
    end
    return core;
  endfunction

  function automatic logic [1:0] ones(logic [NumCores-1:0] mask);
    logic [1:0] count;
    count = '0;
    for (int c = 0; c < NumCores; c++) begin
      count = count + 2'(mask[c]);
    end
    return count;
  endfunction

  function automatic logic [DropCountW-1:0] count_sources(logic [NumSources-1:0] mask);
    logic [DropCountW-1:0] count;
    count = '0;
    for (int s = 0; s < NumSources; s++) begin
      count = count + DropCountW'(mask[s]);
    end
    return count;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  stage_t                             stage_q;
  logic   [NumCores-1:0]              excluded_q;
  logic   [NumCores-1:0]              permanent_q;
  logic                               safe_q;
  logic                               rollback_pending_q;
  logic   [ BucketW-1:0]              pair_bucket_q;
  logic   [NumCores-1:0][BucketW-1:0] bucket_q;

  logic                               safe_set;
  logic                               pair_rules_q;
  logic                               class_clk;

  // ==========================================================================
  // Mode rules
  // ==========================================================================

  // Reports keep being charged after the safe request, under the rules of
  // the mode that was left, so the safe mode of the manager keeps the last
  // TMR or dual choice. Nothing taken after the request is decided.
  logic                               safe_mode;
  logic                               after_safe;
  logic                               tmr;
  logic                               dual;

  assign safe_mode  = (mode_i == OPK_MODE_SAFE);
  assign after_safe = safe_q || safe_set || safe_mode;
  assign tmr        = (mode_i == OPK_MODE_TMR) || (safe_mode && !pair_rules_q);
  assign dual       = (mode_i == OPK_MODE_DUAL) || (safe_mode && pair_rules_q);

  logic pair_rules_change;
  logic pair_rules_next;

  assign pair_rules_change = !safe_mode && (pair_rules_q != (mode_i == OPK_MODE_DUAL));
  assign pair_rules_next = (pair_rules_q && safe_mode) || (!safe_mode && (mode_i == OPK_MODE_DUAL));

  // ==========================================================================
  // Report alignment
  // ==========================================================================

  // The writeback voter reports a slot one cycle after its close and the bus
  // lanes two cycles after, so the retire reports wait one cycle here. Reports
  // of slots that close in one cycle then meet in one classifier cycle.
  localparam int unsigned RetLanes = int'(OPK_LANE_RET1) + 1;

  opk_vote_rpt_t [NumLanes-1:0] lane_rpt;
  opk_vote_rpt_t [RetLanes-1:0] ret_rpt_q;

  always_ff @(posedge class_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_rpt_q <= '0;
    end else begin
      for (int l = 0; l < RetLanes; l++) begin
        if (rpt_i[l].valid || ret_rpt_q[l].valid) begin
          ret_rpt_q[l] <= rpt_i[l];
        end
      end
    end
  end

  always_comb begin
    lane_rpt = rpt_i;
    for (int l = 0; l < RetLanes; l++) begin
      lane_rpt[l] = ret_rpt_q[l];
    end
  end

  // ==========================================================================
  // Stage 1: condense the reports
  // ==========================================================================

  stage_t                stage_d;
  logic                  named;
  logic                  lone_vote;
  logic                  pair_open;
  logic   [NumCores-1:0] eligible;
  logic   [NumCores-1:0] out_of_vote;

  // Cores charged last cycle are not yet in excluded_q and must not be
  // charged twice. In dual mode one mismatch is taken per rollback. Both
  // limits serve the decisions, so they end with the safe request, and from
  // then on every core in the vote mask is charged.
  assign out_of_vote = excluded_q | (stage_q.any ? stage_q.charged : '0);
  assign pair_open   = dual && !after_safe && !rollback_pending_q && !(stage_q.any && stage_q.mismatch);
  // A single voting copy has no majority to agree with, so in the safe state
  // its slots close without one and are no disagreement
  assign lone_vote = after_safe && (ones(vote_mask_i) < 2'd2);
  assign eligible    = after_safe ? vote_mask_i
                     : tmr ? (vote_mask_i & ~out_of_vote) : pair_open ? vote_mask_i : '0;

  always_comb begin
    stage_d            = '0;
    stage_d.after_safe = after_safe;
    named              = ((late_r_i | late_b_i) & vote_mask_i) != '0;

    for (int l = 0; l < NumLanes; l++) begin
      // multi_bit and self_test_ok are read by the self test, not here
      /* verilator lint_off UNUSEDSIGNAL */
      opk_vote_rpt_t                rpt;
      /* verilator lint_on UNUSEDSIGNAL */
      logic                         counted;
      logic                         no_majority;
      logic          [NumCores-1:0] dis;
      logic          [NumCores-1:0] late;
      logic                         value_bit;

      rpt = lane_rpt[l];
      counted = opk_lane_present(Cfg, l) && rpt.valid && !rpt.self_test &&
          !(lone_vote && !rpt.forward && (rpt.kind == OPK_FAULT_NO_MAJORITY));
      dis = counted ? (rpt.dis & eligible) : '0;

      // After the safe request a slot without a majority counts only where it
      // names a core in the vote mask, as every other report
      no_majority = counted && !rpt.forward && (rpt.kind == OPK_FAULT_NO_MAJORITY)
                  && (after_safe ? (dis != '0) : (tmr || eligible != '0));
      named = named || (counted && ((rpt.dis & vote_mask_i) != '0));
      value_bit = no_majority || (rpt.kind == OPK_FAULT_VALUE);
      late = '0;
      if (l == int'(OPK_LANE_AR)) begin
        late = late_r_i & eligible;
      end else if (l == int'(OPK_LANE_AW)) begin
        late = late_b_i & eligible;
      end

      for (int c = 0; c < NumCores; c++) begin
        stage_d.charge[c][l] = ChargeW'(dis[c]) + ChargeW'(late[c]);
        stage_d.slots[c]     = stage_d.slots[c] + SlotCountW'(dis[c]) + SlotCountW'(late[c]);
      end
      stage_d.charged = stage_d.charged | dis | late;

      // Two cores outvoted in one slot, or no majority, in TMR mode
      if (tmr && (no_majority || (ones(dis | late) >= 2'd2)) && !stage_d.common) begin
        stage_d.common      = 1'b1;
        stage_d.common_lane = LaneIdxW'(l);
      end

      if (dual && ((dis != '0) || no_majority) && !stage_d.mismatch) begin
        stage_d.mismatch      = 1'b1;
        stage_d.mismatch_lane = LaneIdxW'(l);
      end

      // One code per lane and cycle, so a late pulse that meets a report on
      // the same lane is merged into it. Only codes of a value difference
      // carry a differing bit.
      if ((dis != '0) || no_majority) begin
        stage_d.event_valid[l]          = 1'b1;
        stage_d.event_code[l].kind      = no_majority ? OPK_FAULT_NO_MAJORITY : rpt.kind;
        stage_d.event_code[l].core      = no_majority ? OpkCoreNone : lowest_core(dis);
        stage_d.event_code[l].lane      = LaneIdxW'(l);
        stage_d.event_code[l].first_bit = value_bit ? rpt.first_bit : '0;
      end else if (late != '0) begin
        stage_d.event_valid[l]          = 1'b1;
        stage_d.event_code[l].kind      = OPK_FAULT_LATE;
        stage_d.event_code[l].core      = lowest_core(late);
        stage_d.event_code[l].lane      = LaneIdxW'(l);
        stage_d.event_code[l].first_bit = '0;
      end
    end

    // A second core charged, in the same cycle or while one is out
    if (tmr && !stage_d.common && (stage_d.charged != '0)) begin
      if ((ones(stage_d.charged) >= 2'd2) || ((out_of_vote | ~vote_mask_i) != '0)) begin
        stage_d.common = 1'b1;
        stage_d.common_lane = stage_d.event_code[0].lane;
        for (int l = NumLanes - 1; l >= 0; l--) begin
          if (stage_d.event_valid[l]) begin
            stage_d.common_lane = LaneIdxW'(l);
          end
        end
      end
    end

    // Resume PCs that differ at a close are a mismatch with no lane
    if (pc_mismatch_i && (pair_open || (after_safe && dual)) && !stage_d.mismatch) begin
      stage_d.mismatch      = 1'b1;
      stage_d.mismatch_lane = '0;
    end

    stage_d.ecc_corr = ecc_corr_i;
    stage_d.ecc_uncorr = ecc_uncorr_i;
    // A report held back from charging still passes stage 2, so idle_o
    // treats it like a charge
    stage_d.any = (stage_d.charged != '0) || stage_d.common || stage_d.mismatch
                || (stage_d.event_valid != '0) || ecc_corr_i || ecc_uncorr_i
                || named || pc_mismatch_i;
  end

  always_ff @(posedge class_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else if (stage_d.any || stage_q.any) begin
      stage_q <= stage_d;
    end
  end

  // ==========================================================================
  // Stage 2: counters
  // ==========================================================================

  for (genvar c = 0; c < NumCores; c++) begin : g_counter_core
    for (genvar l = 0; l < NumLanes; l++) begin : g_counter_lane
      logic [ChargeW-1:0] charge;

      assign charge = stage_q.any ? stage_q.charge[c][l] : '0;

      always_ff @(posedge class_clk or negedge rst_ni) begin
        if (!rst_ni) begin
          counter_o[c][l] <= '0;
        end else if (cnt_clear_i) begin
          if (counter_o[c][l] != '0) begin
            counter_o[c][l] <= '0;
          end
        end else if (charge != '0) begin
          if (counter_o[c][l] > (CounterMax - CounterW'(charge))) begin
            counter_o[c][l] <= CounterMax;
          end else begin
            counter_o[c][l] <= counter_o[c][l] + CounterW'(charge);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stage 2: leak timer
  // ==========================================================================

  // One timer serves every bucket and runs only while one of them is full
  logic                   bucket_busy;
  logic                   leak;
  logic [LeakPeriodW-1:0] leak_timer_q;

  always_comb begin
    bucket_busy = (pair_bucket_q != '0);
    for (int c = 0; c < NumCores; c++) begin
      bucket_busy = bucket_busy | (bucket_q[c] != '0);
    end
  end

  assign leak = bucket_busy && (leak_period_i != '0) && (leak_timer_q >= (leak_period_i - 1'b1));

  always_ff @(posedge class_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_timer_q <= '0;
    end else if (!bucket_busy || leak_period_i == '0 || leak) begin
      if (leak_timer_q != '0) begin
        leak_timer_q <= '0;
      end
    end else begin
      leak_timer_q <= leak_timer_q + 1'b1;
    end
  end

  // ==========================================================================
  // Stage 2: buckets and decisions
  // ==========================================================================

  logic [NumCores-1:0]              reaches_threshold;
  logic [NumCores-1:0][BucketW-1:0] bucket_d;

  for (genvar c = 0; c < NumCores; c++) begin : g_bucket
    logic        [           BucketW-1:0] drained;
    logic        [BucketW+SlotCountW-1:0] added;
    logic        [BucketW+SlotCountW-1:0] sum;
    slot_count_t                          slots;

    assign slots = (stage_q.any && stage_q.charged[c] && !stage_q.mismatch) ? stage_q.slots[c] : '0;
    assign drained = (leak && bucket_q[c] != '0) ? bucket_q[c] - 1'b1 : bucket_q[c];
    assign added = (BucketW + SlotCountW)'(bucket_inc_i) * (BucketW + SlotCountW)'(slots);
    assign sum = (BucketW + SlotCountW)'(drained) + added;

    assign bucket_d[c] = (sum > (BucketW + SlotCountW)'(BucketMax)) ? BucketMax : sum[BucketW-1:0];
    assign reaches_threshold[c] = bucket_d[c] >= bucket_threshold_i;

    always_ff @(posedge class_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        bucket_q[c] <= '0;
      end else if (bucket_d[c] != bucket_q[c]) begin
        bucket_q[c] <= bucket_d[c];
      end
    end
  end

  assign bucket_o = bucket_q;

  // Single-core decision in TMR mode
  logic                decide;
  logic [CoreIdxW-1:0] decide_core;
  logic                decide_permanent;

  assign decide      = stage_q.any && (stage_q.charged != '0) && !stage_q.common
                     && !stage_q.mismatch && !stage_q.after_safe && !safe_q;
  assign decide_core = lowest_core(stage_q.charged);
  always_comb begin
    decide_permanent = 1'b0;
    for (int c = 0; c < NumCores; c++) begin
      if (decide_core == CoreIdxW'(c)) begin
        decide_permanent = reaches_threshold[c];
      end
    end
  end

  logic [NumCores-1:0] excluded_next;
  logic [NumCores-1:0] permanent_next;

  // A charge excludes the core, a readmission of a core that is not
  // permanent takes it back
  for (genvar c = 0; c < NumCores; c++) begin : g_exclude
    assign excluded_next[c] = (stage_q.any && stage_q.charged[c] && !stage_q.mismatch)
                           || (excluded_q[c] && !(readmit_i[c] && !permanent_q[c]));
    assign permanent_next[c] = permanent_q[c]
                            || (decide && decide_permanent && (decide_core == CoreIdxW'(c)));
  end

  assign excluded_o  = excluded_q;
  assign permanent_o = permanent_q;

  always_ff @(posedge class_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_req_o  <= 1'b0;
      resync_core_o <= OpkCoreNone;
      perm_req_o    <= 1'b0;
      perm_core_o   <= OpkCoreNone;
    end else if (decide || resync_req_o || perm_req_o) begin
      resync_req_o  <= decide && !decide_permanent;
      resync_core_o <= decide ? decide_core : OpkCoreNone;
      perm_req_o    <= decide && decide_permanent;
      perm_core_o   <= decide ? decide_core : OpkCoreNone;
    end
  end

  // ==========================================================================
  // Stage 2: dual-mode rollback and pair bucket
  // ==========================================================================

  logic               pair_charge;
  logic               rollback;
  logic               pair_over;
  logic [BucketW-1:0] pair_drained;
  logic [  BucketW:0] pair_sum;
  logic [BucketW-1:0] pair_bucket_d;

  assign pair_charge   = stage_q.any && stage_q.mismatch;
  assign rollback      = pair_charge && !stage_q.after_safe && !safe_q;
  assign pair_drained  = (leak && pair_bucket_q != '0) ? pair_bucket_q - 1'b1 : pair_bucket_q;
  assign pair_sum      = {1'b0, pair_drained} + (pair_charge ? {1'b0, bucket_inc_i} : '0);
  assign pair_bucket_d = pair_sum[BucketW] ? BucketMax : pair_sum[BucketW-1:0];
  assign pair_over     = pair_charge && (pair_bucket_d >= pair_threshold_i);
  assign pair_bucket_o = pair_bucket_q;

  always_ff @(posedge class_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_bucket_q <= '0;
    end else if (pair_bucket_d != pair_bucket_q) begin
      pair_bucket_q <= pair_bucket_d;
    end
  end

  // The window of a rollback ends when its release readmits the pair, because
  // the discarded epoch can report nothing after it. The first records of the
  // resumed pair can mismatch before the engine reports the rollback done.
  logic rollback_pending_next;

  assign rollback_pending_next = rollback
                              || (rollback_pending_q && !((readmit_i != '0) || mode_i != OPK_MODE_DUAL));

  // ==========================================================================
  // Stage 2: safe state
  // ==========================================================================

  assign safe_set = (stage_q.any && (stage_q.common || stage_q.ecc_uncorr)) || pair_over;

  assign safe_req_o = safe_q;

  // ==========================================================================
  // Fault codes
  // ==========================================================================

  logic            [NumSources-1:0] source_valid;
  opk_fault_code_t [NumSources-1:0] source_code;

  always_comb begin
    source_valid = '0;
    source_code  = '0;

    if (stage_q.any && stage_q.common) begin
      source_valid[SrcSafe]     = 1'b1;
      source_code[SrcSafe].kind = OPK_FAULT_COMMON_CAUSE;
      source_code[SrcSafe].core = OpkCoreNone;
      source_code[SrcSafe].lane = stage_q.common_lane;
    end else if (pair_over) begin
      source_valid[SrcSafe]     = 1'b1;
      source_code[SrcSafe].kind = OPK_FAULT_COMMON_CAUSE;
      source_code[SrcSafe].core = OpkCoreNone;
      source_code[SrcSafe].lane = stage_q.mismatch_lane;
    end

    // Decisions name the lowest lane charged and no bit
    if (decide) begin
      source_valid[SrcDecision]     = 1'b1;
      source_code[SrcDecision].kind = decide_permanent ? OPK_FAULT_PERMANENT : OPK_FAULT_TRANSIENT;
      source_code[SrcDecision].core = decide_core;
      for (int l = NumLanes - 1; l >= 0; l--) begin
        if (stage_q.event_valid[l] && stage_q.event_code[l].core == decide_core) begin
          source_code[SrcDecision].lane = LaneIdxW'(l);
        end
      end
    end else if (rollback) begin
      source_valid[SrcDecision]     = 1'b1;
      source_code[SrcDecision].kind = OPK_FAULT_ROLLBACK;
      source_code[SrcDecision].core = OpkCoreNone;
      source_code[SrcDecision].lane = stage_q.mismatch_lane;
    end

    if (stage_q.any && (stage_q.ecc_uncorr || stage_q.ecc_corr)) begin
      source_valid[SrcEcc]     = 1'b1;
      source_code[SrcEcc].kind = stage_q.ecc_uncorr ? OPK_FAULT_ECC_UNCORR : OPK_FAULT_ECC_CORR;
      source_code[SrcEcc].core = OpkCoreNone;
    end

    source_valid[SrcSequence] = seq_fault_valid_i;
    source_code[SrcSequence]  = seq_fault_code_i;
    source_valid[SrcBus]      = bus_fault_valid_i;
    source_code[SrcBus]       = bus_fault_code_i;

    for (int l = 0; l < NumLanes; l++) begin
      source_valid[SrcLane+l] = stage_q.any && stage_q.event_valid[l];
      source_code[SrcLane+l]  = stage_q.event_code[l];
    end
  end

  // ==========================================================================
  // Code queue
  // ==========================================================================

  // Raised codes are registered before the queue places them, to keep the
  // place arithmetic off the bucket and threshold paths. Sequence and bus
  // codes take the same register, so their timing against the lanes holds.
  logic            [NumSources-1:0] raised_q;
  opk_fault_code_t [NumSources-1:0] raised_code_q;

  always_ff @(posedge class_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      raised_q <= '0;
    end else if ((source_valid != '0) || (raised_q != '0)) begin
      raised_q <= source_valid;
    end
  end

  for (genvar s = 0; s < NumSources; s++) begin : g_raised
    always_ff @(posedge class_clk) begin
      if (source_valid[s]) begin
        raised_code_q[s] <= source_code[s];
      end
    end
  end

  // Waiting codes, oldest first, then the raised codes in source order. The
  // code at place 0 leaves, the next QueueDepth places are kept and the rest
  // are lost. Place p is held in slot head + p, so the slot of the leaving
  // code is reused by place QueueDepth.
  opk_fault_code_t [ QueueDepth-1:0]             queue_q;
  logic            [  QueueIdxW-1:0]             head_q;
  logic            [QueueCountW-1:0]             count_q;
  logic            [ NumSources-1:0][PlaceW-1:0] place;
  logic            [ NumSources-1:0]             kept;
  logic            [ NumSources-1:0]             lost;
  logic            [ NumSources-1:0]             leaving;
  logic            [     PlaceW-1:0]             total;
  logic            [ QueueDepth-1:0]             slot_write;
  opk_fault_code_t [ QueueDepth-1:0]             slot_code;
  opk_fault_code_t                               leaving_code;
  logic            [ DropCountW-1:0]             drop_count;

  always_comb begin
    total = PlaceW'(count_q) + PlaceW'(count_sources(raised_q));
    for (int s = 0; s < NumSources; s++) begin
      place[s]   = PlaceW'(count_q) + PlaceW'(count_sources(raised_q & NumSources'((1 << s) - 1)));
      leaving[s] = raised_q[s] && (place[s] == '0);
      kept[s]    = raised_q[s] && (place[s] != '0) && (place[s] <= PlaceW'(QueueDepth));
      lost[s]    = raised_q[s] && (place[s] > PlaceW'(QueueDepth));
    end
  end

  // Places are distinct, so at most one source selects each slot
  always_comb begin
    slot_write = '0;
    slot_code  = '0;
    for (int e = 0; e < QueueDepth; e++) begin
      for (int s = 0; s < NumSources; s++) begin
        if (kept[s] && (QueueIdxW'(PlaceW'(head_q) + place[s]) == QueueIdxW'(e))) begin
          slot_write[e] = 1'b1;
          slot_code[e]  = slot_code[e] | raised_code_q[s];
        end
      end
    end
  end

  always_comb begin
    leaving_code = queue_q[head_q];
    if (count_q == '0) begin
      leaving_code = '0;
      for (int s = 0; s < NumSources; s++) begin
        if (leaving[s]) begin
          leaving_code = leaving_code | raised_code_q[s];
        end
      end
    end
  end

  for (genvar e = 0; e < QueueDepth; e++) begin : g_slot
    always_ff @(posedge class_clk) begin
      if (slot_write[e]) begin
        queue_q[e] <= slot_code[e];
      end
    end
  end

  always_ff @(posedge class_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else if (total != '0) begin
      head_q <= head_q + 1'b1;
      count_q <= (total > PlaceW'(QueueDepth)) ? QueueCountW'(QueueDepth) : QueueCountW'(total - 1'b1);
    end
  end

  always_comb begin
    drop_count = '0;
    for (int s = 0; s < NumSources; s++) begin
      drop_count = drop_count + DropCountW'(lost[s]);
    end
  end

  always_ff @(posedge class_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_count_o <= '0;
    end else if ((drop_count != '0) || (drop_count_o != '0)) begin
      drop_count_o <= CounterW'(drop_count);
    end
  end

  always_ff @(posedge class_clk) begin
    if (total != '0) begin
      fault_code_o <= leaving_code;
    end
  end

  // ==========================================================================
  // Decision flags
  // ==========================================================================

  // The single-bit flags share one enable, so that they sit behind one clock
  // gate. The enable is taken from the stage register and the flags rather
  // than from the decisions, to keep it off the bucket and threshold paths.
  logic flag_load;

  assign flag_load = stage_q.any || (readmit_i != '0) || rollback_req_o || rollback_pending_q
                  || fault_valid_o || (raised_q != '0) || (count_q != '0) || pair_rules_change;

  always_ff @(posedge class_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      excluded_q         <= '0;
      permanent_q        <= '0;
      safe_q             <= 1'b0;
      rollback_pending_q <= 1'b0;
      rollback_req_o     <= 1'b0;
      fault_valid_o      <= 1'b0;
      pair_rules_q       <= 1'b0;
    end else if (flag_load) begin
      excluded_q         <= excluded_next;
      permanent_q        <= permanent_next;
      safe_q             <= safe_q || safe_set;
      rollback_pending_q <= rollback_pending_next;
      rollback_req_o     <= rollback;
      fault_valid_o      <= (total != '0);
      pair_rules_q       <= pair_rules_next;
    end
  end

  // ==========================================================================
  // Group clock gate
  // ==========================================================================

  // Every register of the unit sits behind this gate. It opens for a report,
  // a late pulse, a code or a control input on its way in, and while any
  // stage, bucket, timer, request or queue still holds state.
  logic class_clk_en;

  always_comb begin
    class_clk_en = (late_r_i != '0) || (late_b_i != '0) || ecc_corr_i || ecc_uncorr_i
                || pc_mismatch_i || seq_fault_valid_i || bus_fault_valid_i || cnt_clear_i
                || (readmit_i != '0) || pair_rules_change;
    for (int l = 0; l < NumLanes; l++) begin
      class_clk_en = class_clk_en || (opk_lane_present(Cfg, l) && rpt_i[l].valid);
    end
    for (int l = 0; l < RetLanes; l++) begin
      class_clk_en = class_clk_en || (opk_lane_present(Cfg, l) && ret_rpt_q[l].valid);
    end
    class_clk_en = class_clk_en || stage_q.any || bucket_busy || (leak_timer_q != '0)
                || resync_req_o || perm_req_o || rollback_req_o || rollback_pending_q
                || (raised_q != '0) || (count_q != '0) || (drop_count_o != '0) || fault_valid_o;
  end

  opk_clock_gate u_class_clock_gate (
      .clk_i    (clk_i),
      .en_i     (class_clk_en),
      .test_en_i(1'b0),
      .clk_o    (class_clk)
  );

  // ==========================================================================
  // Idle
  // ==========================================================================

  // Reports and late pulses of this cycle count, so that a charge entering
  // stage 1 is never missed by a sequence that waits for idle
  logic incoming;

  always_comb begin
    incoming = (late_r_i != '0) || (late_b_i != '0) || pc_mismatch_i;
    for (int l = 0; l < NumLanes; l++) begin
      incoming = incoming || (opk_lane_present(Cfg, l) && rpt_i[l].valid && !rpt_i[l].self_test);
      incoming = incoming ||
          (opk_lane_present(Cfg, l) && lane_rpt[l].valid && !lane_rpt[l].self_test);
    end
  end

  assign idle_o = !incoming && !stage_q.any && !resync_req_o && !perm_req_o && !rollback_req_o;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset synchronously, which is intended here
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (NumCores == 3)
    else $fatal(1, "opk_fault_class: decisions assume three cores");
  end

  a_safe_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_q |=> safe_q);

  a_permanent_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      permanent_q != '0 |=> (permanent_q & $past(
      permanent_q
  )) == $past(
      permanent_q
  ));

  a_permanent_excluded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (permanent_q & ~excluded_q) == '0);

  a_excluded_not_charged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !after_safe |-> (stage_d.charged & (excluded_q | ~vote_mask_i)) == '0);

  a_outside_mask_not_charged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (stage_d.charged & ~vote_mask_i) == '0);

  a_self_test_not_charged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_rpt[0].self_test |-> stage_d.charge[0][0] == '0 && stage_d.charge[1][0] == '0
      && stage_d.charge[2][0] == '0);

  a_one_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {resync_req_o, perm_req_o, rollback_req_o}
  ));

  a_no_decision_in_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      safe_q
  ) |-> !resync_req_o && !perm_req_o && !rollback_req_o);

  for (genvar c = 0; c < NumCores; c++) begin : g_assert_core
    for (genvar l = 0; l < NumLanes; l++) begin : g_assert_lane
      a_counter_saturates :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          counter_o[c][l] == CounterMax && !cnt_clear_i |=> counter_o[c][l] == CounterMax);

      a_counter_monotonic :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !cnt_clear_i |=> counter_o[c][l] >= $past(
          counter_o[c][l]
      ));
    end
  end

  // Nothing of the unit changes while its group gate is closed
  a_gate_closed_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !class_clk_en |-> !stage_d.any && (bucket_d == bucket_q) && (pair_bucket_d == pair_bucket_q)
      && (source_valid == '0) && (excluded_next == excluded_q) && (permanent_next == permanent_q)
      && (pair_rules_next == pair_rules_q) && (rollback_pending_next == rollback_pending_q)
      && (rollback == rollback_req_o) && (safe_q || !safe_set));

  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= QueueCountW'(QueueDepth));

  a_loss_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lost != '0 |=> count_q == QueueCountW'(QueueDepth));

  a_waiting_code_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q != '0 |=> fault_valid_o);

  a_one_code_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      leaving
  ) && (count_q == '0 || leaving == '0));

  for (genvar l = 0; l < NumLanes; l++) begin : g_assert_absent
    if (!opk_lane_present(Cfg, l)) begin : g_absent
      a_absent_lane_quiet :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          counter_o[0][l] == '0 && counter_o[1][l] == '0 && counter_o[2][l] == '0);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
