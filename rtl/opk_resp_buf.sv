// ============================================================================
// opk_resp_buf.sv  Shared response buffer with per-core read pointers
// ============================================================================

module opk_resp_buf
  import opk_pkg::*;
#(
    parameter int unsigned Entries = 12,
    parameter int unsigned Window = 8,
    parameter type beat_t = logic,
    localparam int unsigned IdxW = $clog2(Entries),
    localparam int unsigned CountW = IdxW + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumCores-1:0] vote_mask_i,
    input logic [NumCores-1:0] run_mask_i,
    input logic [NumCores-1:0] live_i,

    // Voted port side
    input  logic  m_valid_i,
    input  beat_t m_beat_i,
    output logic  m_ready_o,

    // Arrival strobe, undelayed and per core
    output logic                arrive_o,
    input  logic [NumCores-1:0] arrive_i,

    // Core side
    output logic  [NumCores-1:0] core_valid_o,
    output beat_t [NumCores-1:0] core_beat_o,
    input  logic  [NumCores-1:0] core_ready_i,

    // Takes, raw and aligned to one timeline
    output logic [NumCores-1:0] take_o,
    input  logic [NumCores-1:0] take_aligned_i,

    output logic [NumCores-1:0] late_o,
    output logic                idle_o
);

  typedef struct packed {
    logic            lap;
    logic [IdxW-1:0] idx;
  } ptr_t;

  typedef logic [CountW-1:0] count_t;

  localparam int unsigned HistDepth = Window - 1;

  // --------------------------------------------------------------------------
  // Pointer arithmetic
  // --------------------------------------------------------------------------

  function automatic ptr_t ptr_inc(ptr_t ptr);
    ptr_t next;
    if (ptr.idx == IdxW'(Entries - 1)) begin
      next.lap = ~ptr.lap;
      next.idx = '0;
    end else begin
      next.lap = ptr.lap;
      next.idx = ptr.idx + 1'b1;
    end
    return next;
  endfunction

  // Beats from tail to head, 0 to Entries
  function automatic logic [IdxW:0] ptr_dist(ptr_t head, ptr_t tail);
    logic [IdxW:0] head_ext;
    logic [IdxW:0] tail_ext;
    head_ext = {1'b0, head.idx};
    tail_ext = {1'b0, tail.idx};
    if (head.lap != tail.lap) begin
      head_ext = head_ext + (IdxW + 1)'(Entries);
    end
    return head_ext - tail_ext;
  endfunction

  // Modular counts never drift more than Entries apart while compared
  function automatic logic count_ahead(count_t a, count_t b);
    count_t diff;
    diff = a - b;
    return !diff[CountW-1] && (diff != '0);
  endfunction

  function automatic logic count_ge(count_t a, count_t b);
    count_t diff;
    diff = a - b;
    return !diff[CountW-1];
  endfunction

  function automatic count_t count_median(count_t a, count_t b, count_t c);
    if ((count_ge(a, b) && count_ge(c, a)) || (count_ge(b, a) && count_ge(a, c))) begin
      return a;
    end
    if ((count_ge(b, a) && count_ge(c, b)) || (count_ge(a, b) && count_ge(b, c))) begin
      return b;
    end
    return c;
  endfunction

  // ==========================================================================
  // Entry storage
  // ==========================================================================

  ptr_t                 write_q;
  logic                 write;
  logic                 ready_q;
  logic                 arrive_q;
  beat_t                entry_q        [Entries];
  logic  [NumCores-1:0] holder;
  logic  [NumCores-1:0] late_q;

  // Pointers, counters and flags, on the control group gate below
  logic                 control_clk_en;
  logic                 control_clk;

  assign m_ready_o = ready_q;
  assign write     = m_valid_i & ready_q & (|holder);  // discarded with no holder

  // One gate ahead of the per-entry gates, open in a cycle with a beat taken
  logic entry_clk_en;
  logic entry_clk;

  assign entry_clk_en = m_valid_i & ready_q;

  opk_clock_gate u_entry_clock_gate (
      .clk_i    (clk_i),
      .en_i     (entry_clk_en),
      .test_en_i(1'b0),
      .clk_o    (entry_clk)
  );

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    always_ff @(posedge entry_clk) begin
      if (write && (write_q.idx == IdxW'(e))) begin
        entry_q[e] <= m_beat_i;
      end
    end
  end

  always_ff @(posedge control_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else if (write) begin
      write_q <= ptr_inc(write_q);
    end
  end

  always_ff @(posedge control_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q <= 1'b0;
    end else if (arrive_q != write) begin
      arrive_q <= write;
    end
  end

  assign arrive_o = arrive_q;

  // ==========================================================================
  // Per-core pointers
  // ==========================================================================

  ptr_t [NumCores-1:0] visible_q;
  ptr_t [NumCores-1:0] read_q;
  logic [NumCores-1:0] take;
  logic [NumCores-1:0] read_change;

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    ptr_t visible_d;
    ptr_t read_d;
    logic overrun;

    assign holder[c] = vote_mask_i[c] & run_mask_i[c] & ~late_q[c];

    assign core_valid_o[c] = live_i[c] & (visible_q[c] != read_q[c]);
    assign core_beat_o[c] = entry_q[read_q[c].idx];
    assign take[c] = core_valid_o[c] & core_ready_i[c];

    assign visible_d = arrive_i[c] ? ptr_inc(visible_q[c]) : visible_q[c];

    // A core that holds no entries loses its oldest beat when the writer
    // reuses that entry, so it never reads a beat out of order
    assign overrun = ~holder[c] & write & (ptr_dist(write_q, read_q[c]) == (IdxW + 1)'(Entries));

    always_comb begin
      read_d = read_q[c];
      if (!live_i[c]) begin
        read_d = visible_d;
      end else if (take[c] || overrun) begin
        read_d = ptr_inc(read_q[c]);
      end
    end

    always_ff @(posedge control_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        visible_q[c] <= '0;
      end else if (arrive_i[c]) begin
        visible_q[c] <= visible_d;
      end
    end

    assign read_change[c] = read_d != read_q[c];

    always_ff @(posedge control_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q[c] <= '0;
      end else if (read_d != read_q[c]) begin
        read_q[c] <= read_d;
      end
    end
  end

  assign take_o = take;

  // ==========================================================================
  // Occupancy and voted-port ready
  // ==========================================================================

  logic [IdxW:0] occupancy;

  always_comb begin
    occupancy = '0;
    for (int c = 0; c < NumCores; c++) begin
      if (holder[c] && (ptr_dist(write_q, read_q[c]) > occupancy)) begin
        occupancy = ptr_dist(write_q, read_q[c]);
      end
    end
  end

  // Registered ready ignores this cycle's takes, which free space one cycle
  // later, so a full buffer can never be overwritten
  logic ready_d;

  assign ready_d = write ? (occupancy < (IdxW + 1)'(Entries - 1)) : (occupancy < (IdxW + 1)'(Entries));

  always_ff @(posedge control_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else if (ready_d != ready_q) begin
      ready_q <= ready_d;
    end
  end

  assign idle_o = (occupancy == '0);

  // ==========================================================================
  // Lateness
  // ==========================================================================

  // Takes arrive here aligned on one timeline. The window for a beat opens
  // when the median core takes it there, and due_q counts the beats whose
  // window closed Window cycles ago.
  logic                   judge;
  count_t [ NumCores-1:0] aligned_q;
  count_t                 median;
  count_t                 median_q;
  count_t                 due_q;
  logic   [HistDepth-1:0] step_q;
  logic                   step;
  logic   [ NumCores-1:0] late_now;
  logic   [ NumCores-1:0] aligned_change;

  assign judge = (&holder) & (&live_i);

  for (genvar c = 0; c < NumCores; c++) begin : g_aligned
    assign aligned_change[c] = judge ? take_aligned_i[c] : (aligned_q[c] != '0);

    always_ff @(posedge control_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        aligned_q[c] <= '0;
      end else if (!judge) begin
        if (aligned_q[c] != '0) begin
          aligned_q[c] <= '0;
        end
      end else if (take_aligned_i[c]) begin
        aligned_q[c] <= aligned_q[c] + 1'b1;
      end
    end
  end

  assign median = count_median(aligned_q[0], aligned_q[1], aligned_q[2]);
  assign step   = judge & (median != median_q);

  always_ff @(posedge control_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      median_q <= '0;
      step_q   <= '0;
      due_q    <= '0;
    end else if (!judge) begin
      if ((median_q != '0) || (step_q != '0) || (due_q != '0)) begin
        median_q <= '0;
        step_q   <= '0;
        due_q    <= '0;
      end
    end else if (step || (step_q != '0)) begin
      median_q <= median;
      step_q   <= {step_q[HistDepth-2:0], step};
      due_q    <= due_q + CountW'(step_q[HistDepth-1]);
    end
  end

  for (genvar c = 0; c < NumCores; c++) begin : g_late
    assign late_now[c] = judge & count_ahead(due_q, aligned_q[c]);

    always_ff @(posedge control_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        late_q[c] <= 1'b0;
      end else if (!live_i[c]) begin
        if (late_q[c]) begin
          late_q[c] <= 1'b0;
        end
      end else if (late_now[c]) begin
        late_q[c] <= 1'b1;
      end
    end

    always_ff @(posedge control_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        late_o[c] <= 1'b0;
      end else if (late_o[c] != late_now[c]) begin
        late_o[c] <= late_now[c];
      end
    end
  end

  // ==========================================================================
  // Control group gate
  // ==========================================================================

  // One gate ahead of the gates of every register outside the entries. It
  // opens on a beat written, an arrival, a pointer, count or flag about to
  // change, so the late flags, ready and arrival strobe, which are single
  // flops with enables of their own, stop with it while idle.
  logic [NumCores-1:0] late_change;
  logic                median_change;

  assign late_change = (~live_i & late_q) | late_now | (late_o ^ late_now);
  assign median_change = judge ? (step || (step_q != '0))
                               : ((median_q != '0) || (step_q != '0) || (due_q != '0));

  assign control_clk_en = write || (arrive_q != write) || (ready_d != ready_q) || (arrive_i != '0)
                       || (read_change != '0) || (aligned_change != '0) || median_change
                       || (late_change != '0);

  opk_clock_gate u_control_clock_gate (
      .clk_i    (clk_i),
      .en_i     (control_clk_en),
      .test_en_i(1'b0),
      .clk_o    (control_clk)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset synchronously, which is intended here
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (NumCores == 3)
    else $fatal(1, "opk_resp_buf: median assumes three cores");
    assert (Entries >= 2 && (2 ** (CountW - 1)) > Entries)
    else $fatal(1, "opk_resp_buf: entry count out of range");
    assert (Window >= 3)
    else $fatal(1, "opk_resp_buf: window too short");
  end

  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy <= (IdxW + 1)'(Entries));

  a_write_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_q.idx < IdxW'(Entries));

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !m_ready_o);

  a_full_not_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      occupancy == (IdxW + 1)'(Entries) |-> !m_ready_o);

  for (genvar c = 0; c < NumCores; c++) begin : g_assert_core
    a_read_idx :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_q[c].idx < IdxW'(Entries) && visible_q[c].idx < IdxW'(Entries));

    a_visible_behind_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ptr_dist(
        write_q, visible_q[c]
    ) <= (IdxW + 1)'(2 * MaxStagger + 1));

    // A beat accepted while no core holds entries is not written, because its
    // strobe could still be in the line when the offsets change at a release
    // and a held core would then count it twice. This check covers every core,
    // so a core that becomes a holder never starts beyond the entries.
    a_read_behind_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ptr_dist(
        write_q, read_q[c]
    ) <= (IdxW + 1)'(Entries));

    a_read_behind_visible :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ptr_dist(
        visible_q[c], read_q[c]
    ) <= (IdxW + 1)'(Entries));

    // An entry a holding core has not taken is never rewritten
    a_no_free_while_needed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write && holder[c] |-> ptr_dist(
        write_q, read_q[c]
    ) < (IdxW + 1)'(Entries));

    a_core_not_in_reset :
    assert property (@(posedge clk_i) !live_i[c] |-> !core_valid_o[c]);

    a_beat_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        core_valid_o[c] && !core_ready_i[c] && holder[c]
        |=> !live_i[c] || (core_valid_o[c] && $stable(
        core_beat_o[c]
    )));

    a_late_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni) late_o[c] |=> !late_o[c]);

    a_late_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni) late_q[c] |-> !holder[c]);
  end

  // The control gate is open for every write behind it
  a_control_gate_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write || (arrive_q != write) || (arrive_i != '0) || (read_change != '0)
      || (ready_d != ready_q) || (aligned_change != '0)
      || (judge && (step || (step_q != '0)))
      || (!judge && ((median_q != '0) || (step_q != '0) || (due_q != '0)))
      || ((~live_i & late_q) != '0) || ((live_i & late_now) != '0) || (late_o != late_now)
      |-> control_clk_en);

  a_one_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(late_now));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
