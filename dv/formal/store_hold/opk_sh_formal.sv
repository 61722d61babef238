// ============================================================================
// opk_sh_formal.sv  Drain, free and response order of the store-hold buffer
// ============================================================================

module opk_sh_formal
  import opk_pkg::*;
#(
    parameter int unsigned Entries = 4,
    localparam int unsigned IdxW = $clog2(Entries),

    // Cycles the voted master may stall a handshake or owe a response
    parameter int unsigned ReadyWait = 2,
    parameter int unsigned RespWait  = 3,

    // Cycles the drain may go without a handshake while a write is open
    parameter int unsigned StepBound = 5,

    // Writes the rollback unit lets the drain keep in flight on the master
    parameter int unsigned DrainLimit = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               alloc_i,
    input logic               alloc_id_i,
    input logic [        3:0] alloc_addr_i,
    input logic [        3:0] alloc_cache_i,
    input logic [        7:0] alloc_data_i,
    input logic [        1:0] alloc_strb_i,
    input logic               release_i,
    input logic               discard_i,
    input logic               issue_allow_i,
    input logic               safe_i,
    input logic [Entries-1:0] pin_i,
    input logic               okay_ready_i,
    input logic               owed_take_i,
    input logic               aw_ready_i,
    input logic               w_ready_i,
    input logic               b_valid_i,
    input logic [   IdxW-1:0] b_pick_i,
    input logic               b_err_i
);

  localparam int unsigned SeqW = IdxW + 2;

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [IdxW-1:0] idx_t;

  typedef struct packed {
    logic [0:0] id;
    logic [3:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } ax_t;

  typedef struct packed {
    logic [15:0] data;
    logic [1:0]  strb;
    logic        last;
  } w_t;

  localparam opk_cfg_t FormalCfg = '{
      ret_lanes: 1,
      xlen: 8,
      has_fp: 1'b0,
      axi_addr_w: 4,
      axi_data_w: 16,
      axi_id_w: 1,
      outstanding: 4,
      slot_depth: 16,
      bus_slot_depth: 16,
      resp_entries: 12,
      hold_entries: Entries,
      hold_high_water: 2,
      epoch_len: 256,
      window: 8,
      ram_max_flop_bits: 4096
  };

  // ==========================================================================
  // Design
  // ==========================================================================

  ax_t                                alloc_aw;
  w_t                                 alloc_w;
  logic                               full;
  logic                               alloc_device;
  logic                               okay_valid;
  logic            [        0:0]      okay_id;
  logic                               okay_owed;
  logic                               m_aw_valid;
  ax_t                                m_aw;
  logic                               m_w_valid;
  w_t                                 m_w;
  logic                               m_b_valid;
  logic            [        0:0]      m_b_id;
  logic            [Entries-1:0]      entry_valid;
  logic            [Entries-1:0][3:0] entry_addr;
  logic            [Entries-1:0][7:0] entry_data;
  logic            [Entries-1:0][0:0] entry_strb;
  idx_t                               tail_idx;
  logic            [     IdxW:0]      held_count;
  logic                               empty;
  logic                               drain_idle;
  logic                               released_done;
  logic                               drain_outstanding;
  logic                               bus_err_valid;
  opk_fault_code_t                    bus_err_code;

  always_comb begin
    alloc_aw       = '0;
    alloc_aw.id    = alloc_id_i;
    alloc_aw.addr  = alloc_addr_i;
    alloc_aw.size  = 3'd0;
    alloc_aw.burst = AxiBurstIncr;
    alloc_aw.cache = alloc_cache_i;
    alloc_w        = '0;
    alloc_w.data   = {2{alloc_data_i}};
    alloc_w.strb   = alloc_strb_i;
    alloc_w.last   = 1'b1;
  end

  opk_store_hold #(
      .Cfg (FormalCfg),
      .ax_t(ax_t),
      .w_t (w_t)
  ) u_store_hold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_i            (alloc_i),
      .alloc_aw_i         (alloc_aw),
      .alloc_w_i          (alloc_w),
      .full_o             (full),
      .alloc_device_o     (alloc_device),
      .release_i          (release_i),
      .discard_i          (discard_i),
      .issue_allow_i      (issue_allow_i),
      .safe_i             (safe_i),
      .pin_i              (pin_i),
      .okay_valid_o       (okay_valid),
      .okay_id_o          (okay_id),
      .okay_ready_i       (okay_ready_i),
      .okay_owed_o        (okay_owed),
      .okay_owed_take_i   (owed_take_i),
      .m_aw_valid_o       (m_aw_valid),
      .m_aw_o             (m_aw),
      .m_aw_ready_i       (aw_ready_i),
      .m_w_valid_o        (m_w_valid),
      .m_w_o              (m_w),
      .m_w_ready_i        (w_ready_i),
      .m_b_valid_i        (m_b_valid),
      .m_b_id_i           (m_b_id),
      .m_b_err_i          (b_err_i),
      .entry_valid_o      (entry_valid),
      .entry_addr_o       (entry_addr),
      .entry_data_o       (entry_data),
      .entry_strb_o       (entry_strb),
      .tail_idx_o         (tail_idx),
      .held_count_o       (held_count),
      .empty_o            (empty),
      .drain_idle_o       (drain_idle),
      .released_done_o    (released_done),
      .drain_outstanding_o(drain_outstanding),
      .bus_err_valid_o    (bus_err_valid),
      .bus_err_code_o     (bus_err_code)
  );

  // ==========================================================================
  // Reference buffer
  // ==========================================================================

  // Sequence numbers in program order, with one lap bit more than the
  // design's pointers so that a full buffer and an empty one differ
  logic                    init_q = 1'b1;

  seq_t                    head_q;
  seq_t                    answer_q;
  seq_t                    issue_aw_q;
  seq_t                    issue_w_q;
  seq_t                    release_q;
  seq_t                    tail_q;

  logic [Entries-1:0]      ref_id_q;
  logic [Entries-1:0][3:0] ref_addr_q;
  logic [Entries-1:0]      ref_device_q;
  logic [Entries-1:0]      aw_done_q;
  logic [Entries-1:0]      w_done_q;
  logic [Entries-1:0]      b_done_q;
  logic                    ok_to_free_q;
  logic [Entries-1:0]      pin_q;

  function automatic seq_t span(seq_t from, seq_t to);
    return to - from;
  endfunction

  function automatic idx_t idx(seq_t seq);
    return seq[IdxW-1:0];
  endfunction

  // Age of a buffer index counted from the head
  function automatic seq_t age(idx_t index, seq_t head);
    return seq_t'(idx_t'(index - idx(head)));
  endfunction

  // The head is freed when its released entry leaves the buffer
  logic head_released;
  logic freed;
  seq_t head;

  assign head_released = span(head_q, release_q) != '0;
  assign freed         = !init_q && head_released && !entry_valid[idx(head_q)];
  assign head          = head_q + seq_t'(freed);

  logic aw_fire;
  logic w_fire;
  logic okay_fire;

  assign aw_fire   = m_aw_valid && aw_ready_i;
  assign w_fire    = m_w_valid && w_ready_i;
  assign okay_fire = okay_valid && okay_ready_i;

  // Entries whose write response the master may return: both handshakes
  // done, no response yet and no older open write of the same ID
  logic [Entries-1:0] b_ready;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      b_ready[e] = aw_done_q[e] && w_done_q[e] && !b_done_q[e] &&
          age(idx_t'(e), head) < span(head, tail_q);
      for (int o = 0; o < Entries; o++) begin
        if (age(
                idx_t'(o), head
            ) < age(
                idx_t'(e), head
            ) && aw_done_q[o] && !b_done_q[o] && ref_id_q[o] == ref_id_q[e]) begin
          b_ready[e] = 1'b0;
        end
      end
    end
  end

  assign m_b_valid = b_valid_i;
  assign m_b_id    = ref_id_q[b_pick_i];

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    pin_q <= pin_i;
    ok_to_free_q <= b_done_q[idx(head)] && span(head, answer_q) != '0 && !pin_i[idx(head)];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      answer_q   <= '0;
      issue_aw_q <= '0;
      issue_w_q  <= '0;
      release_q  <= '0;
      tail_q     <= '0;
      aw_done_q  <= '0;
      w_done_q   <= '0;
      b_done_q   <= '0;
    end else begin
      head_q <= head;
      if (aw_fire) begin
        issue_aw_q                 <= issue_aw_q + 1'b1;
        aw_done_q[idx(issue_aw_q)] <= 1'b1;
      end
      if (w_fire) begin
        issue_w_q                <= issue_w_q + 1'b1;
        w_done_q[idx(issue_w_q)] <= 1'b1;
      end
      if (m_b_valid) begin
        b_done_q[b_pick_i] <= 1'b1;
      end
      if (discard_i) begin
        tail_q <= release_q;
        answer_q <= (span(
            head, answer_q + seq_t'(okay_fire)
        ) > span(
            head, release_q
        )) ? release_q : answer_q + seq_t'(okay_fire);
      end else begin
        if (alloc_i) begin
          tail_q                 <= tail_q + 1'b1;
          aw_done_q[idx(tail_q)] <= 1'b0;
          w_done_q[idx(tail_q)]  <= 1'b0;
          b_done_q[idx(tail_q)]  <= 1'b0;
        end
        if (okay_fire) begin
          answer_q <= answer_q + 1'b1;
        end
        if (release_i) begin
          release_q <= tail_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      ref_id_q[idx(tail_q)] <= alloc_id_i;
      ref_addr_q[idx(tail_q)] <= alloc_addr_i;
      ref_device_q[idx(tail_q)] <= !alloc_cache_i[1];
    end
  end

  // Writes in flight on the master, from the AW handshake to the response
  logic [IdxW:0] in_flight;

  always_comb begin
    in_flight = '0;
    for (int e = 0; e < Entries; e++) begin
      if (age(idx_t'(e), head) < span(head, tail_q) && aw_done_q[e] && !b_done_q[e]) begin
        in_flight += (IdxW + 1)'(1);
      end
    end
  end

  // Handshakes waiting in the previous cycle and the sticky safe state
  logic aw_wait_prev_q;
  logic w_wait_prev_q;
  logic safe_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait_prev_q <= 1'b0;
      w_wait_prev_q  <= 1'b0;
      safe_prev_q    <= 1'b0;
    end else begin
      aw_wait_prev_q <= m_aw_valid && !aw_ready_i;
      w_wait_prev_q  <= m_w_valid && !w_ready_i;
      safe_prev_q    <= safe_i;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    assume (init_q == !rst_ni);

    // The rollback unit allocates only with room, single-beat, with the
    // sequence number of the write in its data, and never in a discard
    if (alloc_i) begin
      assume (!full);
      assume (alloc_data_i[SeqW-1:0] == tail_q);
      assume (alloc_addr_i[0] ? alloc_strb_i == 2'b10 : alloc_strb_i == 2'b01);
    end
    assume (!(discard_i && (alloc_i || release_i)));

    // The rollback unit allows a drain load only below its limit, counting
    // a write that waits for its AW handshake, and the safe state is sticky
    if (issue_allow_i) begin
      assume ((in_flight + (IdxW + 1)'(m_aw_valid)) < (IdxW + 1)'(DrainLimit));
    end
    if (safe_prev_q) begin
      assume (safe_i);
    end
    if (owed_take_i) begin
      assume (okay_owed);
    end

    // The master answers only a write it has seen, in order per ID
    if (b_valid_i) begin
      assume (b_ready[b_pick_i]);
    end
  end

`ifdef PROGRESS
  // The master takes a handshake and returns a response within a bound
  logic [3:0] aw_wait_q;
  logic [3:0] w_wait_q;
  logic [3:0] b_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait_q <= '0;
      w_wait_q  <= '0;
      b_wait_q  <= '0;
    end else begin
      aw_wait_q <= (m_aw_valid && !aw_ready_i) ? aw_wait_q + 1'b1 : '0;
      w_wait_q  <= (m_w_valid && !w_ready_i) ? w_wait_q + 1'b1 : '0;
      b_wait_q  <= (b_ready != '0 && !b_valid_i) ? b_wait_q + 1'b1 : '0;
    end
  end

  // The limit is the only hold on the drain, and the safe state never comes
  always_comb begin
    assume (issue_allow_i == ((in_flight + (IdxW + 1)'(m_aw_valid)) < (IdxW + 1)'(DrainLimit)));
    assume (!safe_i);
    if (aw_wait_q >= 4'(ReadyWait)) begin
      assume (aw_ready_i);
    end
    if (w_wait_q >= 4'(ReadyWait)) begin
      assume (w_ready_i);
    end
    if (b_wait_q >= 4'(RespWait)) begin
      assume (b_valid_i);
    end
  end
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [Entries-1:0] window;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      window[e] = age(idx_t'(e), head) < span(head, tail_q);
    end
  end

  always_comb begin
    if (!init_q) begin
      // Entries free in order from the head and a discard cuts at the tail
      assert (entry_valid == window);
      assert (span(head, release_q) <= span(head, tail_q));

      // A freed entry had its response and answer and was under no snapshot
      if (freed) begin
        assert (ok_to_free_q);
        assert (!pin_q[idx(head_q)]);
      end

      // Nothing unreleased reaches the master, and every released write
      // leaves once, in program order, with its own address, ID and data
      if (m_aw_valid) begin
        assert (span(head, issue_aw_q) < span(head, release_q));
        assert (m_aw.id == ref_id_q[idx(issue_aw_q)]);
        assert (m_aw.addr == ref_addr_q[idx(issue_aw_q)]);
      end
      // A write goes out only once every older write to its word has its
      // response, and a device write once every older write has
      if (m_aw_valid) begin
        for (int e = 0; e < Entries; e++) begin
          if (age(idx_t'(e), head) < span(head, issue_aw_q) && !b_done_q[e]) begin
            assert (!ref_device_q[idx(issue_aw_q)]);
            assert (ref_addr_q[e] != ref_addr_q[idx(issue_aw_q)]);
          end
        end
      end
      if (m_w_valid) begin
        assert (span(head, issue_w_q) < span(head, release_q));
        assert (m_w.data[SeqW-1:0] == issue_w_q);
      end

      // The drain keeps to the limit of writes in flight on the master
      assert (in_flight <= (IdxW + 1)'(DrainLimit));

      // From the first cycle of the safe state no address is shown that was
      // not shown and waiting before, and only the W of such a write or of
      // a write whose AW was taken is still sent
      if (safe_i && m_aw_valid) begin
        assert (aw_wait_prev_q);
      end
      if (safe_i && m_w_valid) begin
        assert (aw_wait_prev_q || w_wait_prev_q || span(head, issue_w_q) < span(head, issue_aw_q));
      end

      // A free, a head held by a snapshot, a full buffer, a discard of
      // held entries and two open writes of one ID
      cover (freed);
      cover (head_released && b_done_q[idx(
          head
      )] && span(
          head, answer_q
      ) != '0 && pin_i[idx(
          head
      )]);
      cover (full);
      cover (discard_i && release_q != tail_q);
      cover (b_valid_i && b_ready != (Entries)'(1) << b_pick_i);
      cover (safe_i && m_w_valid && !m_aw_valid);
      cover (in_flight == (IdxW + 1)'(DrainLimit) && span(head, issue_aw_q) < span(head, release_q));

      // Early responses leave in allocation order with the entry's ID
      assert (okay_valid == (answer_q != tail_q));
      if (okay_valid) begin
        assert (okay_id == ref_id_q[idx(answer_q)]);
      end
    end
  end

`ifdef PROGRESS
  // While a released write has no response, the drain takes a step (an AW,
  // W or B handshake) within StepBound cycles. A write needs three steps,
  // so every released write has its response within 3 * Entries * StepBound
  // cycles of its release.
  logic       pending;
  logic       step;
  logic [3:0] still_q;

  always_comb begin
    pending = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (age(idx_t'(e), head) < span(head, release_q) && !b_done_q[e]) begin
        pending = 1'b1;
      end
    end
  end

  assign step = aw_fire || w_fire || b_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      still_q <= '0;
    end else begin
      still_q <= (pending && !step) ? still_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (!init_q) begin
      assert (still_q < 4'(StepBound));
    end
  end
`endif

endmodule
