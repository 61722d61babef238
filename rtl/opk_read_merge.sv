// ============================================================================
// opk_read_merge.sv  Read snapshots of held writes and data merge
// ============================================================================

module opk_read_merge
  import opk_pkg::*;
#(
    parameter opk_cfg_t Cfg = OpkCfgLarge,
    parameter type ax_t = logic,
    parameter type r_t = logic,
    localparam int unsigned Entries = Cfg.hold_entries,
    localparam int unsigned IdxW = $clog2(Entries),
    localparam int unsigned WordW = Cfg.xlen,
    localparam int unsigned WordBytes = Cfg.xlen / 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic dual_mode_i,

    // Read request on the voted master. Lock, protection and QoS play no
    // part in the merge.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ax_t  ar_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ar_hit_o,
    output logic ar_merge_ready_o,
    input  logic ar_take_i,

    // Store-hold entries
    input logic [Entries-1:0]                     entry_valid_i,
    input logic [Entries-1:0][Cfg.axi_addr_w-1:0] entry_addr_i,
    input logic [Entries-1:0][         WordW-1:0] entry_data_i,
    input logic [Entries-1:0][     WordBytes-1:0] entry_strb_i,
    input logic [   IdxW-1:0]                     tail_idx_i,

    output logic [Entries-1:0] pin_o,

    // Read data from the voted master, merged toward the cores
    input  r_t   m_r_i,
    output r_t   c_r_o,
    input  logic r_fire_i,

    // Device read completion
    output logic dev_done_o,
    output logic idle_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  // A merged read may cover one 64-byte line, the longest read of the cores
  localparam int unsigned MergeBytes = 64;

  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned NumIds = 2 ** IdW;
  localparam int unsigned AddrW = Cfg.axi_addr_w;
  localparam int unsigned BusBytes = Cfg.axi_data_w / 8;
  localparam int unsigned Lanes = Cfg.axi_data_w / Cfg.xlen;
  localparam int unsigned MergeBeats = MergeBytes / BusBytes;
  localparam int unsigned BeatW = $clog2(MergeBeats);
  localparam int unsigned WordOffW = $clog2(WordBytes);
  localparam int unsigned PageW = 12;
  localparam int unsigned OffW = PageW - WordOffW;
  localparam int unsigned SpanW = OffW + 1;
  localparam int unsigned ReadCountW = $clog2(Cfg.outstanding + 1);
  localparam int unsigned LineWords = MergeBytes / WordBytes;
  localparam int unsigned LineOffW = $clog2(LineWords);

  // One slot per read the outstanding limit admits, so a read with a snapshot
  // never waits for a slot
  localparam int unsigned Slots = Cfg.outstanding;
  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;

  // Engines for the beats after the first: one per slot while slots are
  // fewer than those beats, else one per beat position
  localparam bit EnginePerBeat = Slots > (MergeBeats - 1);
  localparam int unsigned Engines = EnginePerBeat ? (MergeBeats - 1) : Slots;

  typedef logic [OffW-1:0] off_t;
  typedef logic [LineOffW-1:0] line_off_t;
  typedef logic [SpanW-1:0] span_t;
  typedef logic [ReadCountW-1:0] count_t;
  typedef logic [Entries-1:0] mask_t;

  // Bytes to overlay on one beat
  typedef struct packed {
    logic [BusBytes-1:0]       valid;
    logic [Cfg.axi_data_w-1:0] data;
  } overlay_t;

  localparam logic [1:0] AxiBurstFixed = 2'b00;
  localparam logic [1:0] AxiBurstWrap = 2'b10;

  // Takes a whole address and keeps the word offset inside the page
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic off_t page_word(logic [AddrW-1:0] addr);
    return addr[PageW-1:WordOffW];
  endfunction

  function automatic line_off_t line_word(logic [AddrW-1:0] addr);
    return addr[WordOffW+:LineOffW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Highest set bit below the start index, else the highest set bit: the
  // newest of a set of entries older than the start (the snapshot tail)
  function automatic mask_t newest_before(mask_t request, logic [IdxW-1:0] start);
    mask_t lower;
    mask_t pick;
    mask_t result;
    lower  = request & ~('1 << start);
    pick   = (lower != '0) ? lower : request;
    result = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (pick[e] && (result == '0)) begin
        result[e] = 1'b1;
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Group gate
  // ==========================================================================

  // Every register of the merge loads on a read taken, a read beat or a
  // beat of a fill engine, so one gate ahead of their gates stops them
  // while no read is in flight
  logic [Engines-1:0] fill_busy_q;
  logic               merge_clk_en;
  logic               merge_clk;

  assign merge_clk_en = ar_take_i || r_fire_i || (fill_busy_q != '0);

  opk_clock_gate u_merge_clock_gate (
      .clk_i    (clk_i),
      .en_i     (merge_clk_en),
      .test_en_i(1'b0),
      .clk_o    (merge_clk)
  );

  // ==========================================================================
  // Snapshot at the read request
  // ==========================================================================

  // Bursts never cross a 4 KB page, so the page number is compared for
  // equality and only the word offset inside the page is ranged
  logic  ar_device;
  logic  ar_wide;
  off_t  ar_wrap_keep;
  off_t  ar_first;
  span_t ar_words;
  off_t  ar_start;
  mask_t ar_snap;

  assign ar_device = !ar_i.cache[1];
  assign ar_wide   = ar_i.len != '0;

  always_comb begin
    ar_words     = span_t'(Lanes);
    ar_wrap_keep = '1;
    if (ar_wide && (ar_i.burst != AxiBurstFixed)) begin
      ar_words = span_t'((int'(ar_i.len) + 1) * Lanes);
    end
    if (ar_wide && (ar_i.burst == AxiBurstWrap)) begin
      ar_wrap_keep = ~off_t'(ar_words - 1'b1);
    end
    ar_first = page_word(ar_i.addr) & ~off_t'(Lanes - 1);
    ar_start = ar_first & ar_wrap_keep;
  end

  for (genvar e = 0; e < Entries; e++) begin : g_snap
    logic  same_page;
    span_t offset;

    assign same_page = entry_addr_i[e][AddrW-1:PageW] == ar_i.addr[AddrW-1:PageW];
    assign offset = {1'b0, page_word(entry_addr_i[e])} - {1'b0, ar_start};
    assign ar_snap[e] = dual_mode_i && !ar_device && entry_valid_i[e] && same_page
                     && (offset < ar_words);
  end

  assign ar_hit_o = ar_snap != '0;

  // ==========================================================================
  // Merge slots
  // ==========================================================================

  logic     [Slots-1:0]                 slot_active_q;
  logic     [Slots-1:0][       IdW-1:0] slot_id_q;
  count_t   [Slots-1:0]                 slot_skip_q;
  mask_t    [Slots-1:0]                 slot_snap_q;
  logic     [Slots-1:0][     BeatW-1:0] slot_beat_q;
  overlay_t [Slots-1:0][MergeBeats-1:0] slot_overlay_q;

  logic     [Slots-1:0]                 slot_free_first;
  logic     [SlotW-1:0]                 alloc_slot;
  logic                                 alloc;

  always_comb begin
    slot_free_first = '0;
    alloc_slot      = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!slot_active_q[s]) begin
        alloc_slot = SlotW'(s);
      end
    end
    slot_free_first[alloc_slot] = !slot_active_q[alloc_slot];
  end

  // ==========================================================================
  // Fill engines
  // ==========================================================================

  // Beat 0 of a read is computed in the cycle the read is taken, and beat j
  // in the j-th cycle after, before the beat can return. With an engine per
  // slot, each engine walks the beats of its own slot. With an engine per
  // beat position, engine j-1 computes beat j of the read taken j cycles
  // earlier and hands the read on to engine j. Reads that hit held entries
  // are therefore taken every cycle.
  //
  // A snapshot holds only entries inside the read's words, at most one line
  // of consecutive words, so the engines compare only the word offset
  // within a line to save area.
  localparam int unsigned Sources = Engines + 1;
  localparam int unsigned TakeSource = Engines;

  line_off_t [Engines-1:0]            fill_off_q;
  line_off_t [Engines-1:0]            fill_keep_q;
  logic      [Engines-1:0]            fill_fixed_q;
  logic      [Engines-1:0]            fill_busy_d;

  // With an engine per beat position the last engine hands no read on, so
  // its last beat and next offset have no reader
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [Engines-1:0][BeatW-1:0] fill_last_q;
  line_off_t [Engines-1:0]            fill_next_off;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [  Slots-1:0]            slot_take;

  assign ar_merge_ready_o = slot_active_q != '1;
  assign alloc            = ar_take_i && ar_hit_o;
  assign slot_take        = alloc ? slot_free_first : '0;

  mask_t     [Sources-1:0]           src_snap;
  logic      [Sources-1:0][IdxW-1:0] src_tail;
  line_off_t [Sources-1:0]           src_off;
  overlay_t  [Sources-1:0]           src_overlay;

  assign src_snap[TakeSource] = ar_snap;
  assign src_tail[TakeSource] = tail_idx_i;
  assign src_off[TakeSource]  = line_off_t'(ar_first);

  // Newest snapshot entry per byte of the beat
  for (genvar k = 0; k < Sources; k++) begin : g_source
    for (genvar l = 0; l < Lanes; l++) begin : g_fill_lane
      mask_t word_match;

      for (genvar e = 0; e < Entries; e++) begin : g_match
        assign word_match[e] = src_snap[k][e] && (line_word(
            entry_addr_i[e]
        ) == (src_off[k] | line_off_t'(l)));
      end

      for (genvar b = 0; b < WordBytes; b++) begin : g_byte
        mask_t       byte_match;
        mask_t       byte_pick;
        logic  [7:0] byte_data;

        for (genvar e = 0; e < Entries; e++) begin : g_col
          assign byte_match[e] = word_match[e] && entry_strb_i[e][b];
        end

        assign byte_pick = newest_before(byte_match, src_tail[k]);

        always_comb begin
          byte_data = '0;
          for (int e = 0; e < Entries; e++) begin
            byte_data |= {8{byte_pick[e]}} & entry_data_i[e][b*8+:8];
          end
        end

        assign src_overlay[k].valid[l*WordBytes+b]       = byte_match != '0;
        assign src_overlay[k].data[(l*WordBytes+b)*8+:8] = byte_data;
      end
    end
  end

  // Offset of beat 1 of the read being taken
  line_off_t take_first;
  line_off_t take_keep;
  line_off_t take_next_off;

  assign take_first = line_off_t'(ar_first);
  assign take_keep  = (ar_i.burst == AxiBurstWrap) ? line_off_t'(ar_wrap_keep) : '0;

  always_comb begin
    if (ar_i.burst == AxiBurstFixed) begin
      take_next_off = take_first;
    end else begin
      take_next_off = (take_first & take_keep) | ((take_first + line_off_t'(Lanes)) & ~take_keep);
    end
  end

  for (genvar f = 0; f < Engines; f++) begin : g_next_off
    always_comb begin
      if (fill_fixed_q[f]) begin
        fill_next_off[f] = fill_off_q[f];
      end else begin
        fill_next_off[f] = (fill_off_q[f] & fill_keep_q[f])
                         | ((fill_off_q[f] + line_off_t'(Lanes)) & ~fill_keep_q[f]);
      end
    end
  end

  // Beat 0 comes from the read being taken, later beats from the engines
  for (genvar s = 0; s < Slots; s++) begin : g_take_beat
    always_ff @(posedge merge_clk) begin
      if (slot_take[s]) begin
        slot_overlay_q[s][0] <= src_overlay[TakeSource];
      end
    end
  end

  if (EnginePerBeat) begin : g_beat_engines
    logic [Engines-1:0][SlotW-1:0] fill_slot_q;
    mask_t [Engines-1:0] fill_snap_q;
    logic [Engines-1:0][IdxW-1:0] fill_tail_q;

    for (genvar f = 0; f < Engines; f++) begin : g_engine
      assign src_snap[f] = fill_snap_q[f];
      assign src_tail[f] = fill_tail_q[f];
      assign src_off[f]  = fill_off_q[f];
    end

    // Engine 0 takes the read being taken, every later engine the read of
    // the engine before it
    assign fill_busy_d[0] = alloc && ar_wide;

    always_ff @(posedge merge_clk) begin
      if (alloc) begin
        fill_slot_q[0]  <= alloc_slot;
        fill_snap_q[0]  <= ar_snap;
        fill_tail_q[0]  <= tail_idx_i;
        fill_last_q[0]  <= BeatW'(ar_i.len);
        fill_off_q[0]   <= take_next_off;
        fill_keep_q[0]  <= take_keep;
        fill_fixed_q[0] <= ar_i.burst == AxiBurstFixed;
      end
    end

    for (genvar f = 1; f < Engines; f++) begin : g_stage
      assign fill_busy_d[f] = fill_busy_q[f-1] && (fill_last_q[f-1] != BeatW'(f));

      always_ff @(posedge merge_clk) begin
        if (fill_busy_q[f-1]) begin
          fill_slot_q[f]  <= fill_slot_q[f-1];
          fill_snap_q[f]  <= fill_snap_q[f-1];
          fill_tail_q[f]  <= fill_tail_q[f-1];
          fill_last_q[f]  <= fill_last_q[f-1];
          fill_off_q[f]   <= fill_next_off[f-1];
          fill_keep_q[f]  <= fill_keep_q[f-1];
          fill_fixed_q[f] <= fill_fixed_q[f-1];
        end
      end
    end

    for (genvar s = 0; s < Slots; s++) begin : g_slot_beat
      for (genvar j = 1; j < MergeBeats; j++) begin : g_beat
        always_ff @(posedge merge_clk) begin
          if (fill_busy_q[j-1] && (fill_slot_q[j-1] == SlotW'(s))) begin
            slot_overlay_q[s][j] <= src_overlay[j-1];
          end
        end
      end
    end

  end else begin : g_slot_engines
    logic [Engines-1:0][BeatW-1:0] fill_beat_q;
    logic [Engines-1:0][ IdxW-1:0] slot_tail_q;

    for (genvar f = 0; f < Engines; f++) begin : g_engine
      assign src_snap[f] = slot_snap_q[f];
      assign src_tail[f] = slot_tail_q[f];
      assign src_off[f] = fill_off_q[f];

      assign fill_busy_d[f] = slot_take[f] ? ar_wide
                            : fill_busy_q[f] && (fill_beat_q[f] != fill_last_q[f]);

      always_ff @(posedge merge_clk) begin
        if (slot_take[f]) begin
          slot_tail_q[f]  <= tail_idx_i;
          fill_beat_q[f]  <= BeatW'(1);
          fill_last_q[f]  <= BeatW'(ar_i.len);
          fill_off_q[f]   <= take_next_off;
          fill_keep_q[f]  <= take_keep;
          fill_fixed_q[f] <= ar_i.burst == AxiBurstFixed;
        end else if (fill_busy_q[f]) begin
          fill_beat_q[f] <= fill_beat_q[f] + 1'b1;
          fill_off_q[f]  <= fill_next_off[f];
        end
      end

      for (genvar j = 1; j < MergeBeats; j++) begin : g_beat
        always_ff @(posedge merge_clk) begin
          if (fill_busy_q[f] && (fill_beat_q[f] == BeatW'(j))) begin
            slot_overlay_q[f][j] <= src_overlay[f];
          end
        end
      end
    end

  end

  always_ff @(posedge merge_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_busy_q <= '0;
    end else begin
      fill_busy_q <= fill_busy_d;
    end
  end

  // ==========================================================================
  // Outstanding reads per ID
  // ==========================================================================

  // Reads of one ID return in order, so a slot waits for skip older reads of
  // its ID to finish before its own beats arrive
  count_t [NumIds-1:0] id_count_q;
  logic                r_last_fire;
  logic                r_stale;
  logic                r_last_counted;
  logic   [   IdW-1:0] r_id;

  assign r_id           = m_r_i.id;
  assign r_last_fire    = r_fire_i && m_r_i.last;

  // A read abandoned by a block reset can still return while the cores are
  // held in reset. Its ID has no read in flight, so the beat passes unmerged
  // and leaves the counts at zero.
  assign r_stale        = id_count_q[r_id] == '0;
  assign r_last_counted = r_last_fire && !r_stale;

  // The counts load together on any read taken or finished, so that they
  // share one clock gate
  count_t [NumIds-1:0] id_count_d;

  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      logic up;
      logic down;
      up = ar_take_i && (ar_i.id == IdW'(i));
      down = r_last_counted && (r_id == IdW'(i));
      id_count_d[i] = id_count_q[i] + count_t'(up && !down) - count_t'(down && !up);
    end
  end

  always_ff @(posedge merge_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      id_count_q <= '0;
    end else if (ar_take_i || r_last_counted) begin
      id_count_q <= id_count_d;
    end
  end

  count_t ar_skip;

  assign ar_skip = id_count_q[ar_i.id] - count_t'(r_last_counted && (r_id == ar_i.id));

  // ==========================================================================
  // Merge on return
  // ==========================================================================

  logic     [Slots-1:0] slot_select;
  overlay_t [Slots-1:0] slot_current;
  overlay_t             overlay;

  logic     [Slots-1:0] slot_beat_last;

  for (genvar s = 0; s < Slots; s++) begin : g_select
    assign slot_beat_last[s] = slot_beat_q[s] == BeatW'(MergeBeats - 1);
    assign slot_select[s] = slot_active_q[s] && (slot_id_q[s] == r_id) && (slot_skip_q[s] == '0);
    assign slot_current[s] = slot_overlay_q[s][slot_beat_q[s]];
  end

  always_comb begin
    overlay = '0;
    for (int s = 0; s < Slots; s++) begin
      if (slot_select[s]) begin
        overlay = slot_current[s];
      end
    end
  end

  always_comb begin
    c_r_o = m_r_i;
    for (int b = 0; b < BusBytes; b++) begin
      if (overlay.valid[b]) begin
        c_r_o.data[b*8+:8] = overlay.data[b*8+:8];
      end
    end
  end

  // ==========================================================================
  // Slot state
  // ==========================================================================

  // Slot flags and counters change only on a read taken or a read beat, and
  // load together under that enable. Their next values are written without a
  // hold mux, which synthesis would otherwise split into one enable per slot.
  logic   [Slots-1:0]            slot_active_d;
  count_t [Slots-1:0]            slot_skip_d;
  logic   [Slots-1:0][BeatW-1:0] slot_beat_d;

  always_ff @(posedge merge_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_active_q <= '0;
      slot_beat_q   <= '0;
      slot_skip_q   <= '0;
    end else if (alloc || r_fire_i) begin
      slot_active_q <= slot_active_d;
      slot_beat_q   <= slot_beat_d;
      slot_skip_q   <= slot_skip_d;
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic take;
    logic ends;
    logic older_ends;

    assign take = slot_take[s];
    assign ends = r_last_fire && slot_select[s];
    assign older_ends = r_last_fire && slot_active_q[s] && (slot_id_q[s] == r_id)
                     && (slot_skip_q[s] != '0);

    assign slot_active_d[s] = take | (slot_active_q[s] & !ends);
    assign slot_beat_d[s] = take ? '0 : slot_beat_q[s] + BeatW'(r_fire_i && slot_select[s]);
    assign slot_skip_d[s] = take ? ar_skip : slot_skip_q[s] - count_t'(older_ends);

    always_ff @(posedge merge_clk) begin
      if (take) begin
        slot_id_q[s]   <= ar_i.id;
        slot_snap_q[s] <= ar_snap;
      end
    end
  end

  always_comb begin
    pin_o = '0;
    for (int s = 0; s < Slots; s++) begin
      if (slot_active_q[s]) begin
        pin_o |= slot_snap_q[s];
      end
    end
  end

  // ==========================================================================
  // Device read
  // ==========================================================================

  logic             dev_active_q;
  logic   [IdW-1:0] dev_id_q;
  count_t           dev_skip_q;
  logic             dev_match;

  assign dev_match  = dev_active_q && (dev_id_q == r_id) && r_last_fire;
  assign dev_done_o = dev_match && (dev_skip_q == '0);

  // Flag and skip count load under one enable, the count written as a
  // decrement by a flag, so that both sit behind one clock gate
  logic   dev_take;
  logic   dev_active_d;
  count_t dev_skip_d;

  assign dev_take     = ar_take_i && ar_device && dual_mode_i;
  assign dev_active_d = dev_take || (dev_active_q && !dev_done_o);
  assign dev_skip_d   = dev_take ? ar_skip : dev_skip_q - count_t'(dev_match && !dev_done_o);

  always_ff @(posedge merge_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dev_active_q <= 1'b0;
      dev_skip_q   <= '0;
    end else if (dev_take || dev_match) begin
      dev_active_q <= dev_active_d;
      dev_skip_q   <= dev_skip_d;
    end
  end

  always_ff @(posedge merge_clk) begin
    if (ar_take_i && ar_device && dual_mode_i) begin
      dev_id_q <= ar_i.id;
    end
  end

  assign idle_o = (slot_active_q == '0) && (fill_busy_q == '0) && !dev_active_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset synchronously, which is intended here
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (MergeBeats >= 2 && (MergeBeats & (MergeBeats - 1)) == 0)
    else $fatal(1, "opk_read_merge: merge beats must be a power of two of at least 2");
  end

  // A merged read fits one slot, is full width when it has several beats and
  // finds a free slot
  a_merge_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc |-> int'(ar_i.len) < MergeBeats
      && (!ar_wide || int'(ar_i.size) == $clog2(
      BusBytes
  )) && ar_merge_ready_o);

  // A slot for every read the outstanding limit admits, so a read with a
  // snapshot below the limit never waits for one
  logic [ReadCountW+IdW-1:0] reads_in_flight;

  always_comb begin
    reads_in_flight = '0;
    for (int i = 0; i < NumIds; i++) begin
      reads_in_flight += (ReadCountW + IdW)'(id_count_q[i]);
    end
  end

  a_slot_per_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reads_in_flight < (ReadCountW + IdW)'(Cfg.outstanding) |-> ar_merge_ready_o);

  // A slot is taken only once no engine still writes to it, and a beat is
  // never merged before its engine wrote its overlay
  if (EnginePerBeat) begin : g_beat_engine_checks
    for (genvar f = 0; f < Engines; f++) begin : g_engine
      logic [SlotW-1:0] slot;

      assign slot = g_beat_engines.fill_slot_q[f];

      a_engine_free :
      assert property (@(posedge clk_i) disable iff (!rst_ni) fill_busy_q[f] |-> !slot_take[slot]);

      a_overlay_ready :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          r_fire_i && fill_busy_q[f] && slot_select[slot] |-> slot_beat_q[slot] <= BeatW'(f));
    end
  end else begin : g_slot_engine_checks
    a_engine_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_take & fill_busy_q) == '0);

    for (genvar f = 0; f < Engines; f++) begin : g_engine
      a_overlay_ready :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          r_fire_i && fill_busy_q[f] && slot_select[f]
          |-> slot_beat_q[f] < g_slot_engines.fill_beat_q[f]);
    end
  end

  // At most one slot answers a beat
  a_one_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(slot_select));

  // Slots of one ID wait for different numbers of older reads
  for (genvar a = 0; a < Slots; a++) begin : g_skip_order
    for (genvar b = a + 1; b < Slots; b++) begin : g_pair
      a_skip_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          slot_active_q[a] && slot_active_q[b] && slot_id_q[a] == slot_id_q[b]
          |-> slot_skip_q[a] != slot_skip_q[b]);
    end
  end

  // Reads in flight never exceed the outstanding limit
  for (genvar i = 0; i < NumIds; i++) begin : g_count_range
    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) id_count_q[i] <= count_t'(Cfg.outstanding));
  end

  // Only a stale beat after a block reset finds its ID with nothing in
  // flight, and it never meets a slot or the device read
  a_stale_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire_i && r_stale |-> slot_select == '0 && !dev_match);

  // The group gate is open for every register write
  a_merge_gate_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fill_busy_q != '0) || alloc || ar_take_i || r_fire_i || r_last_counted || dev_take
      || dev_match |-> merge_clk_en);

  c_stale_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_last_fire && r_stale);

  // The last beat of a merged read is its own last overlay or earlier
  a_last_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire_i && (slot_select != '0) && !m_r_i.last |-> (slot_select & slot_beat_last) == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
