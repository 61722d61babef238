// ============================================================================
// opk_bv_formal.sv  Single-fault masking proof of the bus voter
// ============================================================================

module opk_bv_formal
  import opk_pkg::*;
#(
    // Slot depth and window are reduced with the stagger so that two
    // correct cores keep the margins of the shipped builds:
    // 2 * stagger + window + 2 <= slot depth, and window >= 2 * stagger.
    // The leading ready keeps 2 * MaxStagger slots free, so the slot depth
    // must stay above that.
    parameter int unsigned ProofDepth   = 8,
    parameter int unsigned ProofWindow  = 2,
    parameter int unsigned ProofStagger = 1,

    // Lanes that carry traffic, AW and W together
    parameter bit [NumBusLanes-1:0] Lanes = '1,

    // Vote mask driven by the environment instead of held at all cores. A
    // core leaves at any cycle and returns only after the mask has been
    // empty for ReturnGap cycles, the slot depth plus one.
    parameter bit MaskMoves = 1'b0,
    parameter int unsigned ReturnGap = ProofDepth + 1,

    localparam int unsigned RecW   = 4,
    localparam int unsigned CountW = 5,
    localparam int unsigned TimeW  = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Fault-free stream on the leading timeline and the faulty core, one
    // record per bus lane in the order AW, W, AR, IACK
    input logic [NumBusLanes-1:0]           ref_valid_i,
    input logic [NumBusLanes-1:0][RecW-1:0] ref_rec_i,
    input logic [NumBusLanes-1:0]           bad_valid_i,
    input logic [NumBusLanes-1:0][RecW-1:0] bad_rec_i,

    // Chip side
    input logic m_aw_ready_i,
    input logic m_w_ready_i,
    input logic m_ar_ready_i,
    input logic m_b_done_i,
    input logic m_r_done_i,
    input logic safe_i,
    input logic stop_aw_i,
    input logic stop_ar_i,

    // Scenario constants, held after the first cycle
    input logic [ CoreIdxW-1:0] bad_core,
    input logic [HangTimeW-1:0] hang_time,
    input logic [   CountW-1:0] watch,
    input logic [          3:0] burst_len,

    // Vote mask of the MaskMoves tasks
    input logic [NumCores-1:0] mask_i
);

  localparam int unsigned MaxDelay = 2 * ProofStagger;
  localparam int unsigned OutstandingW = 2;

  typedef struct packed {
    logic [0:0] id;
    logic [1:0] addr;
    logic [0:0] len;
  } ax_t;

  typedef struct packed {
    logic [1:0] data;
    logic [0:0] strb;
    logic       last;
  } w_t;

  typedef struct packed {logic [1:0] cause;} iack_t;

  typedef logic [RecW-1:0] rec_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [TimeW-1:0] time_t;

  localparam int unsigned AxW = $bits(ax_t);
  localparam int unsigned WW = $bits(w_t);
  localparam int unsigned IackW = $bits(iack_t);

  localparam opk_cfg_t FormalCfg = '{
      ret_lanes: 1,
      xlen: 8,
      has_fp: 1'b0,
      axi_addr_w: 2,
      axi_data_w: 8,
      axi_id_w: 1,
      outstanding: 2,
      slot_depth: ProofDepth,
      bus_slot_depth: ProofDepth,
      resp_entries: 4,
      hold_entries: 4,
      hold_high_water: 2,
      epoch_len: 16,
      window: ProofWindow,
      ram_max_flop_bits: 4096
  };

  function automatic rec_t lane_mask(input int unsigned lane);
    case (lane)
      BusLaneAw, BusLaneAr: return rec_t'((1 << AxW) - 1);
      BusLaneW:             return rec_t'((1 << WW) - 1);
      default:              return rec_t'((1 << IackW) - 1);
    endcase
  endfunction

  // ==========================================================================
  // Scenario constants
  // ==========================================================================

  logic init_q = 1'b1;
  logic [CoreIdxW+HangTimeW+CountW+4-1:0] constants_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    constants_q <= {bad_core, hang_time, watch, burst_len};
  end

  always_comb begin
    if (!init_q) begin
      assume ({bad_core, hang_time, watch, burst_len} == constants_q);
    end
  end

  // Reset in the first cycle only, hang time at least the largest skew of
  // two correct cores plus the window
  always_comb begin
    assume (init_q == !rst_ni);
    assume (bad_core < NumCores);
    assume (hang_time >= HangTimeW'(MaxDelay + ProofWindow));
  end

  logic [NumCores-1:0] bad_mask;
  logic [NumCores-1:0][OffsetW-1:0] offset;
  logic [OffsetW-1:0] good_first;
  logic [OffsetW-1:0] good_last;

  // Full vote mask, so core c runs at offset c * stagger
  always_comb begin
    bad_mask   = NumCores'(1) << bad_core;
    good_first = '1;
    good_last  = '0;
    for (int c = 0; c < NumCores; c++) begin
      offset[c] = OffsetW'(c * ProofStagger);
      if (!bad_mask[c]) begin
        if (offset[c] < good_first) good_first = offset[c];
        if (offset[c] > good_last) good_last = offset[c];
      end
    end
  end

  // ==========================================================================
  // Reference core
  // ==========================================================================

  logic   [NumBusLanes-1:0] lead_ready;
  logic   [NumBusLanes-1:0] ref_valid;
  logic   [NumBusLanes-1:0] ref_take;
  rec_t   [NumBusLanes-1:0] ref_rec;
  logic   [NumBusLanes-1:0] ref_wait_q;
  rec_t   [NumBusLanes-1:0] ref_rec_q;
  ax_t                      ref_aw;
  w_t                       ref_w;
  count_t                   ref_bursts_q;
  logic   [            7:0] ref_beat_q;
  logic                     ref_len;
  logic                     w_len;

  logic                     lead_aw_ready;
  logic                     lead_w_ready;
  logic                     lead_ar_ready;

  assign lead_ready = {1'b1, lead_ar_ready, lead_w_ready, lead_aw_ready};

  always_comb begin
    for (int l = 0; l < NumBusLanes; l++) begin
      ref_valid[l] = ref_valid_i[l] && Lanes[l];
      ref_rec[l]   = ref_rec_i[l] & lane_mask(l);
      ref_take[l]  = ref_valid[l] && lead_ready[l];
    end
  end

  assign ref_aw = ax_t'(ref_rec[BusLaneAw][AxW-1:0]);
  assign ref_w  = w_t'(ref_rec[BusLaneW][WW-1:0]);

  // The fault-free core keeps a request until it is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_wait_q <= '0;
      ref_rec_q  <= '0;
    end else begin
      ref_wait_q <= ref_valid & ~lead_ready;
      ref_rec_q  <= ref_rec;
    end
  end

  always_comb begin
    for (int l = 0; l < NumBusLanes; l++) begin
      if (rst_ni && ref_wait_q[l] && l != BusLaneIack) begin
        assume (ref_valid[l] && ref_rec[l] == ref_rec_q[l]);
      end
    end
  end

  // Burst lengths of 1 or 2 beats from the pattern, one per AW in order, and
  // WLAST on the last beat of each burst
  logic [CountW-1:0] ref_aw_count_q;

  always_comb begin
    ref_len = burst_len[ref_aw_count_q[1:0]];
    w_len   = burst_len[ref_bursts_q[1:0]];
    if (rst_ni && ref_valid[BusLaneAw]) begin
      assume (ref_aw.len == ref_len);
    end
    if (rst_ni && ref_valid[BusLaneW]) begin
      assume (ref_w.last == (ref_beat_q == 8'(w_len)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_aw_count_q <= '0;
      ref_bursts_q   <= '0;
      ref_beat_q     <= '0;
    end else begin
      if (ref_take[BusLaneAw]) ref_aw_count_q <= ref_aw_count_q + 1'b1;
      if (ref_take[BusLaneW]) begin
        if (ref_w.last) begin
          ref_bursts_q <= ref_bursts_q + 1'b1;
          ref_beat_q   <= '0;
        end else begin
          ref_beat_q <= ref_beat_q + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Cores
  // ==========================================================================

  // Leading timeline delayed per core: valid, ready and record
  typedef struct packed {
    logic valid;
    logic ready;
    rec_t rec;
  } lead_t;

  lead_t [MaxDelay:0][NumBusLanes-1:0] history;

  always_comb begin
    for (int l = 0; l < NumBusLanes; l++) begin
      history[0][l] = '{valid: ref_valid[l], ready: lead_ready[l], rec: ref_rec[l]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history[MaxDelay:1] <= '0;
    end else begin
      history[MaxDelay:1] <= history[MaxDelay-1:0];
    end
  end

  logic [   NumCores-1:0][NumBusLanes-1:0] core_valid;
  logic [   NumCores-1:0][NumBusLanes-1:0] core_ready;
  rec_t [   NumCores-1:0][NumBusLanes-1:0] core_rec;
  logic [NumBusLanes-1:0]                  bad_take;
  rec_t [NumBusLanes-1:0]                  bad_rec;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      for (int l = 0; l < NumBusLanes; l++) begin
        lead_t delayed;
        delayed = history[offset[c]][l];
        core_ready[c][l] = delayed.ready || l == BusLaneIack;
        if (bad_mask[c]) begin
          core_valid[c][l] = bad_valid_i[l] && Lanes[l];
          core_rec[c][l]   = bad_rec_i[l] & lane_mask(l);
        end else begin
          core_valid[c][l] = delayed.valid;
          core_rec[c][l]   = delayed.rec;
        end
      end
    end
    for (int l = 0; l < NumBusLanes; l++) begin
      bad_rec[l]  = bad_rec_i[l] & lane_mask(l);
      bad_take[l] = bad_valid_i[l] && Lanes[l] && core_ready[bad_core][l];
    end
  end

  // ==========================================================================
  // Vote mask
  // ==========================================================================

  localparam int unsigned GapW = $clog2(ReturnGap + 1);

  logic [NumCores-1:0] vote_mask;
  logic [NumCores-1:0] vote_mask_q;
  logic [    GapW-1:0] empty_count_q;
  logic                mask_enter;

  // The block reset empties every lane, so the count starts saturated
  assign vote_mask  = MaskMoves ? mask_i : '1;
  assign mask_enter = (vote_mask & ~vote_mask_q) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vote_mask_q   <= '0;
      empty_count_q <= GapW'(ReturnGap);
    end else begin
      vote_mask_q <= vote_mask;
      if (vote_mask != '0) begin
        empty_count_q <= '0;
      end else if (empty_count_q != GapW'(ReturnGap)) begin
        empty_count_q <= empty_count_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni && mask_enter) begin
      assume (vote_mask_q == '0 && empty_count_q == GapW'(ReturnGap));
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  logic  [NumCores-1:0] core_aw_valid;
  ax_t   [NumCores-1:0] core_aw;
  logic  [NumCores-1:0] core_aw_ready;
  logic  [NumCores-1:0] core_w_valid;
  w_t    [NumCores-1:0] core_w;
  logic  [NumCores-1:0] core_w_ready;
  logic  [NumCores-1:0] core_ar_valid;
  ax_t   [NumCores-1:0] core_ar;
  logic  [NumCores-1:0] core_ar_ready;
  logic  [NumCores-1:0] core_iack_valid;
  iack_t [NumCores-1:0] core_iack;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      core_aw_valid[c]   = core_valid[c][BusLaneAw];
      core_aw[c]         = ax_t'(core_rec[c][BusLaneAw][AxW-1:0]);
      core_aw_ready[c]   = core_ready[c][BusLaneAw];
      core_w_valid[c]    = core_valid[c][BusLaneW];
      core_w[c]          = w_t'(core_rec[c][BusLaneW][WW-1:0]);
      core_w_ready[c]    = core_ready[c][BusLaneW];
      core_ar_valid[c]   = core_valid[c][BusLaneAr];
      core_ar[c]         = ax_t'(core_rec[c][BusLaneAr][AxW-1:0]);
      core_ar_ready[c]   = core_ready[c][BusLaneAr];
      core_iack_valid[c] = core_valid[c][BusLaneIack];
      core_iack[c]       = iack_t'(core_rec[c][BusLaneIack][IackW-1:0]);
    end
  end

  logic                             m_aw_valid;
  ax_t                              m_aw;
  logic                             m_w_valid;
  w_t                               m_w;
  logic                             m_ar_valid;
  ax_t                              m_ar;
  logic                             iack_valid;
  iack_t                            iack;
  logic          [OutstandingW-1:0] wr_outstanding;
  logic          [OutstandingW-1:0] rd_outstanding;
  logic                             idle;
  logic                             idle_except_ar;
  opk_vote_rpt_t [ NumBusLanes-1:0] rpt;

  opk_bus_voter #(
      .Cfg   (FormalCfg),
      .ax_t  (ax_t),
      .w_t   (w_t),
      .iack_t(iack_t)
  ) u_voter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .vote_mask_i      (vote_mask),
      .hang_time_i      (hang_time),
      .dual_mode_i      (1'b0),
      .safe_i           (safe_i),
      .stop_aw_i        (stop_aw_i),
      .stop_ar_i        (stop_ar_i),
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
      .m_aw_ready_i     (m_aw_ready_i),
      .m_w_valid_o      (m_w_valid),
      .m_w_o            (m_w),
      .m_w_ready_i      (m_w_ready_i),
      .m_ar_valid_o     (m_ar_valid),
      .m_ar_o           (m_ar),
      .m_ar_ready_i     (m_ar_ready_i),
      .iack_valid_o     (iack_valid),
      .iack_o           (iack),
      .m_b_done_i       (m_b_done_i),
      .m_r_done_i       (m_r_done_i),
      .wr_outstanding_o (wr_outstanding),
      .rd_outstanding_o (rd_outstanding),
      .idle_o           (idle),
      .idle_except_ar_o (idle_except_ar),
      .st_req_i         ('0),
      .rpt_o            (rpt)
  );

  // ==========================================================================
  // Chip
  // ==========================================================================

  logic [NumBusLanes-1:0] out_valid;
  logic [NumBusLanes-1:0] out_take;
  rec_t [NumBusLanes-1:0] out_rec;

  assign out_valid = {iack_valid, m_ar_valid, m_w_valid, m_aw_valid};
  assign out_take  = out_valid & {1'b1, m_ar_ready_i, m_w_ready_i, m_aw_ready_i};

  always_comb begin
    out_rec[BusLaneAw]   = rec_t'(m_aw);
    out_rec[BusLaneW]    = rec_t'(m_w);
    out_rec[BusLaneAr]   = rec_t'(m_ar);
    out_rec[BusLaneIack] = rec_t'(iack);
  end

  // Transactions on the voted master: a write completes after its AW and
  // WLAST, a read after its AR
  count_t aw_taken_q;
  count_t w_last_taken_q;
  count_t b_done_q;
  count_t ar_taken_q;
  count_t r_done_q;
  logic   safe_q;

  always_comb begin
    if (rst_ni) begin
      if (m_b_done_i) assume (aw_taken_q != b_done_q && w_last_taken_q != b_done_q);
      if (m_r_done_i) assume (ar_taken_q != r_done_q);
      if (safe_q) assume (safe_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_taken_q     <= '0;
      w_last_taken_q <= '0;
      b_done_q       <= '0;
      ar_taken_q     <= '0;
      r_done_q       <= '0;
      safe_q         <= 1'b0;
    end else begin
      if (out_take[BusLaneAw]) aw_taken_q <= aw_taken_q + 1'b1;
      if (out_take[BusLaneW] && m_w.last) w_last_taken_q <= w_last_taken_q + 1'b1;
      if (m_b_done_i) b_done_q <= b_done_q + 1'b1;
      if (out_take[BusLaneAr]) ar_taken_q <= ar_taken_q + 1'b1;
      if (m_r_done_i) r_done_q <= r_done_q + 1'b1;
      safe_q <= safe_i;
    end
  end

  // ==========================================================================
  // Reference bookkeeping
  // ==========================================================================

  // Per lane: the watched beat of the fault-free stream and of the faulty
  // core with their transfer cycles, the voted beats and the slot reports
  time_t                    now_q;
  count_t [NumBusLanes-1:0] ref_count_q;
  count_t [NumBusLanes-1:0] bad_count_q;
  count_t [NumBusLanes-1:0] out_count_q;
  count_t [NumBusLanes-1:0] rpt_count_q;
  logic   [NumBusLanes-1:0] ref_seen_q;
  rec_t   [NumBusLanes-1:0] ref_watch_q;
  time_t  [NumBusLanes-1:0] ref_time_q;
  logic   [NumBusLanes-1:0] bad_seen_q;
  rec_t   [NumBusLanes-1:0] bad_watch_q;
  time_t  [NumBusLanes-1:0] bad_time_q;
  logic   [NumBusLanes-1:0] in_step_q;
  logic   [NumBusLanes-1:0] out_held_q;
  rec_t   [NumBusLanes-1:0] out_rec_q;

  logic   [NumBusLanes-1:0] rpt_valid;
  logic   [NumBusLanes-1:0] rpt_event;
  count_t [NumBusLanes-1:0] ref_count;
  count_t [NumBusLanes-1:0] bad_count;

  always_comb begin
    for (int l = 0; l < NumBusLanes; l++) begin
      rpt_valid[l] = rpt[l].valid;
      rpt_event[l] = rpt[l].dis != '0 && rpt[l].kind inside {OPK_FAULT_AHEAD, OPK_FAULT_LONE};
      ref_count[l] = ref_count_q[l] + count_t'(ref_take[l] && ref_count_q[l] != '1);
      bad_count[l] = bad_count_q[l] + count_t'(bad_take[l] && bad_count_q[l] != '1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q       <= '0;
      ref_count_q <= '0;
      bad_count_q <= '0;
      out_count_q <= '0;
      rpt_count_q <= '0;
      ref_seen_q  <= '0;
      ref_watch_q <= '0;
      ref_time_q  <= '0;
      bad_seen_q  <= '0;
      bad_watch_q <= '0;
      bad_time_q  <= '0;
      in_step_q   <= '1;
      out_held_q  <= '0;
      out_rec_q   <= '0;
    end else begin
      if (now_q != '1) now_q <= now_q + 1'b1;
      ref_count_q <= ref_count;
      bad_count_q <= bad_count;
      for (int l = 0; l < NumBusLanes; l++) begin
        if (ref_take[l] && ref_count_q[l] == watch) begin
          ref_seen_q[l]  <= 1'b1;
          ref_watch_q[l] <= ref_rec[l];
          ref_time_q[l]  <= now_q;
        end
        if (bad_take[l] && bad_count_q[l] == watch) begin
          bad_seen_q[l]  <= 1'b1;
          bad_watch_q[l] <= bad_rec[l];
          bad_time_q[l]  <= now_q;
        end
        if (out_take[l] && out_count_q[l] != '1) out_count_q[l] <= out_count_q[l] + 1'b1;
        if (rpt_valid[l] && !rpt_event[l] && rpt_count_q[l] != '1) begin
          rpt_count_q[l] <= rpt_count_q[l] + 1'b1;
        end

        // The faulty core has never sent more beats than the fault-free
        // stream, so its n-th beat belongs to slot n
        if (bad_count[l] > ref_count[l]) in_step_q[l] <= 1'b0;
      end
      out_held_q <= out_valid & ~out_take;
      out_rec_q  <= out_rec;
    end
  end

  // Expected report of the watched slot
  logic [NumBusLanes-1:0] exp_late;
  rec_t [NumBusLanes-1:0] exp_diff;
  logic [NumBusLanes-1:0][FirstBitW-1:0] exp_bit;
  logic [NumBusLanes-1:0] exp_multi;
  time_t [NumBusLanes-1:0] second_time;

  always_comb begin
    for (int l = 0; l < NumBusLanes; l++) begin
      time_t first_good;
      time_t last_good;
      first_good = ref_time_q[l] + TimeW'(good_first);
      last_good  = ref_time_q[l] + TimeW'(good_last);
      if (bad_seen_q[l] && bad_time_q[l] < last_good) begin
        second_time[l] = (bad_time_q[l] > first_good) ? bad_time_q[l] : first_good;
      end else begin
        second_time[l] = last_good;
      end
      exp_late[l]  = !(bad_seen_q[l] && bad_time_q[l] <= second_time[l] + TimeW'(ProofWindow));
      exp_diff[l]  = bad_watch_q[l] ^ ref_watch_q[l];
      exp_multi[l] = (exp_diff[l] & (exp_diff[l] - 1'b1)) != '0;
      exp_bit[l]   = '0;
      for (int b = RecW - 1; b >= 0; b--) begin
        if (exp_diff[l][b]) exp_bit[l] = FirstBitW'(b);
      end
    end
  end

  logic [NumBusLanes-1:0] charge_known;
  logic [NumBusLanes-1:0] value_match;

  always_comb begin
    for (int l = 0; l < NumBusLanes; l++) begin
      charge_known[l] = rpt[l].kind inside {OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD,
                                            OPK_FAULT_LONE};
      value_match[l] = rpt[l].dis == bad_mask && rpt[l].kind == OPK_FAULT_VALUE
          && rpt[l].first_bit == exp_bit[l] && rpt[l].multi_bit == exp_multi[l];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Voted streams: the beat at the watched position is the fault-free beat,
  // and no beat is voted ahead of the fault-free stream
  for (genvar l = 0; l < NumBusLanes; l++) begin : g_stream
    always_comb begin
      if (!MaskMoves && rst_ni && out_take[l] && out_count_q[l] == watch) begin
        a_out_value : assert (ref_seen_q[l] && out_rec[l] == ref_watch_q[l]);
      end
      if (!MaskMoves && rst_ni && out_take[l] && out_count_q[l] != '1) begin
        a_out_behind : assert (out_count_q[l] < ref_count_q[l]);
      end
    end
  end

  // Reports: only the faulty core is ever charged, every closed slot is
  // forwarded, no self-test report without a request
  for (genvar l = 0; l < NumBusLanes; l++) begin : g_report
    always_comb begin
      if (!MaskMoves && rst_ni && rpt_valid[l]) begin
        a_rpt_core : assert ((rpt[l].dis & ~bad_mask) == '0 && !rpt[l].self_test);
        if (rpt[l].dis != '0) begin
          a_rpt_kind : assert (charge_known[l]);
        end
        if (!rpt_event[l]) begin
          a_rpt_forward : assert (rpt[l].forward);
        end
      end
    end

    // While the faulty core keeps in step, the report of the watched slot
    // charges it exactly when its copy differs or is late, and no ahead or
    // lone charge is made
    always_comb begin
      if (!MaskMoves && rst_ni && rpt_valid[l] && in_step_q[l]) begin
        a_rpt_no_event : assert (!rpt_event[l]);
        if (rpt_count_q[l] == watch) begin
          a_rpt_after : assert (ref_seen_q[l] && now_q > ref_time_q[l] + TimeW'(good_last));
          if (exp_late[l]) begin
            a_rpt_late : assert (rpt[l].dis == bad_mask && rpt[l].kind == OPK_FAULT_LATE);
          end else if (exp_diff[l] != '0) begin
            a_rpt_value : assert (value_match[l]);
          end else begin
            a_rpt_clean : assert (rpt[l].dis == '0);
          end
        end
      end
    end
  end

  // Voted master: a beat held by the chip stays stable, no AW or AR is
  // decided in the safe state, a W beat follows its AW, and the outstanding
  // limit holds
  for (genvar l = 0; l < BusLaneIack; l++) begin : g_master
    always_comb begin
      if (rst_ni && out_held_q[l]) begin
        a_out_stable : assert (out_valid[l] && out_rec[l] == out_rec_q[l]);
      end
    end
  end

  always_comb begin
    if (rst_ni && safe_q) begin
      a_safe_aw : assert (!m_aw_valid || out_held_q[BusLaneAw]);
      a_safe_ar : assert (!m_ar_valid || out_held_q[BusLaneAr]);
    end
    if (rst_ni && m_w_valid) begin
      a_w_after_aw : assert (w_last_taken_q < aw_taken_q + count_t'(m_aw_valid));
    end
    if (rst_ni) begin
      a_wr_limit : assert (count_t'(aw_taken_q - b_done_q) <= count_t'(FormalCfg.outstanding));
      a_rd_limit : assert (count_t'(ar_taken_q - r_done_q) <= count_t'(FormalCfg.outstanding));
    end
    if (rst_ni && stop_aw_i) begin
      a_stop_aw : assert (!lead_aw_ready);
    end
    if (rst_ni && stop_ar_i) begin
      a_stop_ar : assert (!lead_ar_ready);
    end
  end

  // Vote mask changes. A core enters only with no slot of any lane open and
  // no copy held. While the mask stays empty every lane holds no copy,
  // decides nothing and closes one slot per cycle, so the return gap covers
  // a ring full of decided slots.
  logic [NumBusLanes-1:0] lane_open;
  logic [NumBusLanes-1:0] lane_held;
  logic [NumBusLanes-1:0] lane_close;
  logic [NumBusLanes-1:0] lane_decide;

  always_comb begin
    lane_open[BusLaneAw]     = u_voter.u_aw_lane.head_q != u_voter.u_aw_lane.decide_q;
    lane_open[BusLaneW]      = u_voter.u_w_lane.head_q != u_voter.u_w_lane.decide_q;
    lane_open[BusLaneAr]     = u_voter.u_ar_lane.head_q != u_voter.u_ar_lane.decide_q;
    lane_open[BusLaneIack]   = u_voter.u_iack_lane.head_q != u_voter.u_iack_lane.decide_q;
    lane_held[BusLaneAw]     = u_voter.u_aw_lane.have_q != '0;
    lane_held[BusLaneW]      = u_voter.u_w_lane.have_q != '0;
    lane_held[BusLaneAr]     = u_voter.u_ar_lane.have_q != '0;
    lane_held[BusLaneIack]   = u_voter.u_iack_lane.have_q != '0;
    lane_close[BusLaneAw]    = u_voter.u_aw_lane.close_go;
    lane_close[BusLaneW]     = u_voter.u_w_lane.close_go;
    lane_close[BusLaneAr]    = u_voter.u_ar_lane.close_go;
    lane_close[BusLaneIack]  = u_voter.u_iack_lane.close_go;
    lane_decide[BusLaneAw]   = u_voter.u_aw_lane.decide_go;
    lane_decide[BusLaneW]    = u_voter.u_w_lane.decide_go;
    lane_decide[BusLaneAr]   = u_voter.u_ar_lane.decide_go;
    lane_decide[BusLaneIack] = u_voter.u_iack_lane.decide_go;
  end

  always_comb begin
    if (MaskMoves && rst_ni && mask_enter) begin
      a_enter_empty : assert (lane_open == '0 && lane_held == '0);
    end
    if (MaskMoves && rst_ni && vote_mask_q == '0) begin
      a_empty_held : assert (lane_held == '0 && lane_decide == '0);
      if (vote_mask == '0) begin
        a_empty_close : assert (lane_close == lane_open);
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // Each charge kind of the faulty core and a third voted beat on every lane
  // that carries traffic, and a two-beat burst on the voted master. A core
  // transfers only under its ready, so only the acknowledge lane, which has
  // none, can see an AHEAD charge.
  for (genvar l = 0; l < NumBusLanes; l++) begin : g_cover
    if (Lanes[l]) begin : g_on
      always_comb begin
        if (rst_ni && rpt_valid[l] && rpt[l].dis != '0) begin
          c_value : cover (rpt[l].kind == OPK_FAULT_VALUE);
          c_late : cover (rpt[l].kind == OPK_FAULT_LATE);
          c_lone : cover (rpt[l].kind == OPK_FAULT_LONE);
          if (l == BusLaneIack) begin
            c_ahead : cover (rpt[l].kind == OPK_FAULT_AHEAD);
          end
        end
        if (rst_ni) begin
          c_third : cover (out_take[l] && out_count_q[l] == 5'd2);
        end
      end
    end
  end

  // A return after the mask emptied with a decided slot still open
  logic drained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= 1'b0;
    end else if (mask_enter) begin
      drained_q <= 1'b0;
    end else if (vote_mask == '0 && lane_close != '0) begin
      drained_q <= 1'b1;
    end
  end

  always_comb begin
    if (MaskMoves && rst_ni) begin
      c_return_drained : cover (mask_enter && drained_q);
    end
  end

  logic first_burst_end;

  assign first_burst_end = out_take[BusLaneW] && m_w.last && w_last_taken_q == '0;

  always_comb begin
    if (rst_ni && Lanes[BusLaneW]) begin
      c_burst : cover (first_burst_end && out_count_q[BusLaneW] == 5'd1);
    end
  end

endmodule
