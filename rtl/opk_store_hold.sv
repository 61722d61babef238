// ============================================================================
// opk_store_hold.sv  Store-hold buffer of the dual-mode epochs
// ============================================================================

module opk_store_hold
  import opk_pkg::*;
#(
    parameter opk_cfg_t Cfg = OpkCfgLarge,
    parameter type ax_t = logic,
    parameter type w_t = logic,
    localparam int unsigned Entries = Cfg.hold_entries,
    localparam int unsigned IdxW = $clog2(Entries),
    localparam int unsigned CountW = IdxW + 1,
    localparam int unsigned WordW = Cfg.xlen,
    localparam int unsigned WordBytes = Cfg.xlen / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Voted write entering the buffer. Single-beat writes need neither the
    // burst type nor the last flag, and the lock bit is always low.
    input  logic alloc_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ax_t  alloc_aw_i,
    input  w_t   alloc_w_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic full_o,
    output logic alloc_device_o,

    // Epoch control
    input logic release_i,
    input logic discard_i,

    // Drain gates: below the outstanding limit, and the safe state
    input logic issue_allow_i,
    input logic safe_i,

    // Entries under a read snapshot
    input logic [Entries-1:0] pin_i,

    // Early write responses toward the cores
    output logic                    okay_valid_o,
    output logic [Cfg.axi_id_w-1:0] okay_id_o,
    input  logic                    okay_ready_i,
    output logic                    okay_owed_o,
    input  logic                    okay_owed_take_i,

    // Drain toward the voted master
    output logic m_aw_valid_o,
    output ax_t  m_aw_o,
    input  logic m_aw_ready_i,

    output logic m_w_valid_o,
    output w_t   m_w_o,
    input  logic m_w_ready_i,

    input logic                    m_b_valid_i,
    input logic [Cfg.axi_id_w-1:0] m_b_id_i,
    input logic                    m_b_err_i,

    // Entry contents for the read merge
    output logic [Entries-1:0]                     entry_valid_o,
    output logic [Entries-1:0][Cfg.axi_addr_w-1:0] entry_addr_o,
    output logic [Entries-1:0][         WordW-1:0] entry_data_o,
    output logic [Entries-1:0][     WordBytes-1:0] entry_strb_o,
    output logic [   IdxW-1:0]                     tail_idx_o,

    // Status
    output logic [CountW-1:0] held_count_o,
    output logic              empty_o,
    output logic              drain_idle_o,
    output logic              released_done_o,
    output logic              drain_outstanding_o,

    output logic            bus_err_valid_o,
    output opk_fault_code_t bus_err_code_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned AddrW = Cfg.axi_addr_w;
  localparam int unsigned BusBytes = Cfg.axi_data_w / 8;
  localparam int unsigned Lanes = Cfg.axi_data_w / Cfg.xlen;
  localparam int unsigned WordOffW = $clog2(WordBytes);
  localparam int unsigned BusOffW = $clog2(BusBytes);
  localparam int unsigned LaneW = (Lanes > 1) ? $clog2(Lanes) : 1;
  localparam int unsigned WordAddrW = AddrW - WordOffW;

  localparam logic [CountW-1:0] EntriesCount = CountW'(Entries);

  typedef logic [CountW-1:0] ptr_t;

  // Address and attributes of one entry
  typedef struct packed {
    logic [IdW-1:0]       id;
    logic [AddrW-1:0]     addr;
    logic [AxiSizeW-1:0]  size;
    logic [AxiCacheW-1:0] cache;
    logic [AxiProtW-1:0]  prot;
    logic [AxiQosW-1:0]   qos;
  } meta_t;

  // One word of write data
  typedef struct packed {
    logic [WordW-1:0]     data;
    logic [WordBytes-1:0] strb;
  } word_t;

  // Helpers take whole fields and use a part of them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WordAddrW-1:0] word_of(logic [AddrW-1:0] addr);
    return addr[AddrW-1:WordOffW];
  endfunction

  function automatic logic [LaneW-1:0] lane_of(logic [AddrW-1:0] addr);
    if (Lanes > 1) begin
      return LaneW'(addr[BusOffW-1:WordOffW]);
    end
    return '0;
  endfunction

  // Device region: ARCACHE/AWCACHE bit 1 (modifiable) low
  function automatic logic is_device(logic [AxiCacheW-1:0] cache);
    return !cache[1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Pointers
  // ==========================================================================

  // Five pointers with a lap bit each, in buffer order:
  // head <= issue <= release <= tail and head <= answer <= tail
  ptr_t head_q;
  ptr_t issue_q;
  ptr_t rel_q;
  ptr_t tail_q;
  ptr_t ans_q;

  ptr_t tail_dist;
  ptr_t issue_dist;
  ptr_t rel_dist;
  ptr_t ans_dist;

  assign tail_dist  = tail_q - head_q;
  assign issue_dist = issue_q - head_q;
  assign rel_dist   = rel_q - head_q;
  assign ans_dist   = ans_q - head_q;

  // Per-entry position masks
  logic [Entries-1:0] in_buffer;
  logic [Entries-1:0] issued;
  logic [Entries-1:0] answered;

  for (genvar e = 0; e < Entries; e++) begin : g_position
    ptr_t offset;

    assign offset       = {1'b0, IdxW'(e) - head_q[IdxW-1:0]};
    assign in_buffer[e] = offset < tail_dist;
    assign issued[e]    = offset < issue_dist;
    assign answered[e]  = offset < ans_dist;
  end

  // ==========================================================================
  // Entry storage
  // ==========================================================================

  // Payload flops have no reset. Each entry loads only on its own allocation,
  // which synthesis maps to one clock gate per entry and array.
  meta_t [Entries-1:0] meta_q;
  word_t [Entries-1:0] word_q;
  meta_t               alloc_meta;
  word_t               alloc_word;
  logic  [  LaneW-1:0] alloc_lane;

  always_comb begin
    alloc_meta.id    = alloc_aw_i.id;
    alloc_meta.addr  = alloc_aw_i.addr;
    alloc_meta.size  = alloc_aw_i.size;
    alloc_meta.cache = alloc_aw_i.cache;
    alloc_meta.prot  = alloc_aw_i.prot;
    alloc_meta.qos   = alloc_aw_i.qos;
  end

  assign alloc_lane      = lane_of(alloc_aw_i.addr);
  assign alloc_word.data = alloc_w_i.data[alloc_lane*WordW+:WordW];
  assign alloc_word.strb = alloc_w_i.strb[alloc_lane*WordBytes+:WordBytes];

  // The per-entry gates sit behind one gate that opens on an allocation, so
  // that their clock pins stop between stores
  logic entry_clk;

  opk_clock_gate u_entry_clock_gate (
      .clk_i    (clk_i),
      .en_i     (alloc_i),
      .test_en_i(1'b0),
      .clk_o    (entry_clk)
  );

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    logic load;

    assign load = alloc_i && (tail_q[IdxW-1:0] == IdxW'(e));

    always_ff @(posedge entry_clk) begin
      if (load) begin
        meta_q[e] <= alloc_meta;
      end
    end

    always_ff @(posedge entry_clk) begin
      if (load) begin
        word_q[e] <= alloc_word;
      end
    end

    assign entry_addr_o[e] = meta_q[e].addr;
    assign entry_data_o[e] = word_q[e].data;
    assign entry_strb_o[e] = word_q[e].strb;
  end

  assign entry_valid_o  = in_buffer;
  assign tail_idx_o     = tail_q[IdxW-1:0];
  assign full_o         = tail_dist == EntriesCount;
  assign alloc_device_o = alloc_i && is_device(alloc_aw_i.cache);
  assign held_count_o   = tail_q - rel_q;

  // ==========================================================================
  // Write responses of the drain
  // ==========================================================================

  // The response is registered first, so the search below starts at a flop
  logic               flag_load;
  logic               b_valid_q;
  logic [    IdW-1:0] b_id_q;
  logic               b_err_q;
  logic [Entries-1:0] done_q;
  logic [Entries-1:0] b_match;
  logic [Entries-1:0] b_hit;
  logic               b_hit_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (flag_load) begin
      b_valid_q <= m_b_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_b_valid_i) begin
      b_id_q  <= m_b_id_i;
      b_err_q <= m_b_err_i;
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_b_match
    assign b_match[e] = issued[e] && !done_q[e] && (meta_q[e].id == b_id_q);
  end

  // Responses of one ID come back in issue order, so the oldest match wins
  assign b_hit     = oldest_first(b_match, head_q[IdxW-1:0]);
  assign b_hit_any = b_valid_q && (b_match != '0);

  // Lowest set bit at or after the start index, wrapping around
  function automatic logic [Entries-1:0] oldest_first(logic [Entries-1:0] request,
                                                      logic [IdxW-1:0] start);
    logic [Entries-1:0] upper;
    logic [Entries-1:0] pick;
    logic [Entries-1:0] from_start;
    from_start = '1 << start;
    upper      = request & from_start;
    pick       = (upper != '0) ? upper : request;
    return pick & (~pick + 1'b1);
  endfunction

  // ==========================================================================
  // Drain in program order
  // ==========================================================================

  logic [   IdxW-1:0] next_idx;
  logic [  AddrW-1:0] next_addr;
  logic               next_valid;
  logic               next_device;
  logic [Entries-1:0] open_writes;
  logic [Entries-1:0] same_word_open;
  logic               next_eligible;

  logic               out_valid_q;
  logic               out_aw_q;
  logic               out_w_q;
  logic               out_shown_q;
  logic               out_show;
  logic               safe_q;
  logic [   IdxW-1:0] out_idx_q;
  logic               out_aw_fire;
  logic               out_w_fire;
  logic               out_free;
  logic               out_load;

  assign next_idx    = issue_q[IdxW-1:0];
  assign next_addr   = meta_q[next_idx].addr;
  assign next_valid  = issue_q != rel_q;
  assign next_device = is_device(meta_q[next_idx].cache);
  assign open_writes = issued & ~done_q;

  for (genvar e = 0; e < Entries; e++) begin : g_same_word
    assign same_word_open[e] = open_writes[e] && (word_of(meta_q[e].addr) == word_of(next_addr));
  end

  // A write waits for the response of an older write to its word, and a
  // device write waits for every older write
  assign next_eligible = next_valid && (next_device ? (open_writes == '0) : (same_word_open == '0));

  assign out_aw_fire = m_aw_valid_o && m_aw_ready_i;
  assign out_w_fire = m_w_valid_o && m_w_ready_i;
  assign out_free = !out_valid_q || ((!out_aw_q || out_aw_fire) && (!out_w_q || out_w_fire));
  assign out_load = next_eligible && out_free && issue_allow_i && !safe_q;

  // The safe state shows no write that the master has not seen yet. A write
  // already shown keeps its AW and W until they are taken. The load stops a
  // cycle later on the registered safe state, and a write loaded in that
  // cycle stays hidden.
  assign out_show = out_valid_q && (out_shown_q || !safe_i);

  logic out_valid_d;
  logic out_aw_d;
  logic out_w_d;

  logic out_shown_d;

  assign out_valid_d = out_load || (out_valid_q && !out_free);
  assign out_aw_d    = out_load || (out_aw_q && !out_aw_fire);
  assign out_w_d     = out_load || (out_w_q && !out_w_fire);
  assign out_shown_d = !out_load && out_valid_d && (out_shown_q || out_show);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_aw_q    <= 1'b0;
      out_w_q     <= 1'b0;
      out_shown_q <= 1'b0;
      safe_q      <= 1'b0;
    end else if (flag_load) begin
      out_valid_q <= out_valid_d;
      out_aw_q    <= out_aw_d;
      out_w_q     <= out_w_d;
      out_shown_q <= out_shown_d;
      safe_q      <= safe_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_idx_q <= next_idx;
    end
  end

  // Single-beat write, the word placed on its own byte lanes
  meta_t             out_meta;
  word_t             out_word;
  logic  [LaneW-1:0] out_lane;

  assign out_meta = meta_q[out_idx_q];
  assign out_word = word_q[out_idx_q];
  assign out_lane = lane_of(out_meta.addr);

  always_comb begin
    m_aw_o       = '0;
    m_aw_o.id    = out_meta.id;
    m_aw_o.addr  = out_meta.addr;
    m_aw_o.len   = '0;
    m_aw_o.size  = out_meta.size;
    m_aw_o.burst = AxiBurstIncr;
    m_aw_o.lock  = 1'b0;
    m_aw_o.cache = out_meta.cache;
    m_aw_o.prot  = out_meta.prot;
    m_aw_o.qos   = out_meta.qos;
  end

  always_comb begin
    m_w_o      = '0;
    m_w_o.data = {Lanes{out_word.data}};
    m_w_o.strb = (Cfg.axi_data_w / 8)'(out_word.strb) << (out_lane * WordBytes);
    m_w_o.last = 1'b1;
  end

  assign m_aw_valid_o = out_show && out_aw_q;
  assign m_w_valid_o  = out_show && out_w_q;

  // ==========================================================================
  // Early responses toward the cores
  // ==========================================================================

  logic okay_fire;
  ptr_t ans_next;

  assign okay_valid_o = ans_q != tail_q;
  assign okay_id_o    = meta_q[ans_q[IdxW-1:0]].id;
  assign okay_fire    = okay_valid_o && okay_ready_i;
  assign ans_next     = ans_q + CountW'(okay_fire);

  // ==========================================================================
  // Free from the head
  // ==========================================================================

  logic [IdxW-1:0] head_idx;
  logic            head_free;

  assign head_idx = head_q[IdxW-1:0];
  assign head_free = (issue_dist != '0) && done_q[head_idx] && (ans_dist != '0) && !pin_i[head_idx];

  // ==========================================================================
  // Pointer and state updates
  // ==========================================================================

  // Responses owed to the bus voter's count for discarded entries that were
  // never answered
  logic [CountW-1:0] owed_q;
  ptr_t              ans_next_dist;
  ptr_t              keep_dist;
  ptr_t              discard_unanswered;

  assign ans_next_dist      = ans_next - head_q;
  assign keep_dist          = (ans_next_dist > rel_dist) ? ans_next_dist : rel_dist;
  assign discard_unanswered = tail_dist - keep_dist;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      issue_q <= '0;
      rel_q   <= '0;
      tail_q  <= '0;
      ans_q   <= '0;
    end else begin
      if (head_free) begin
        head_q <= head_q + 1'b1;
      end
      if (out_load) begin
        issue_q <= issue_q + 1'b1;
      end
      if (discard_i) begin
        tail_q <= rel_q;
        ans_q  <= (ans_next_dist > rel_dist) ? rel_q : ans_next;
      end else begin
        if (alloc_i) begin
          tail_q <= tail_q + 1'b1;
        end
        if (okay_fire) begin
          ans_q <= ans_next;
        end
        if (release_i) begin
          rel_q <= tail_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (discard_i) begin
      owed_q <= owed_q + discard_unanswered - CountW'(okay_owed_take_i);
    end else if (okay_owed_take_i) begin
      owed_q <= owed_q - 1'b1;
    end
  end

  assign okay_owed_o = owed_q != '0;

  // One enable for every entry, so that the flags share a clock gate. The
  // next value is written without a hold mux, which synthesis would otherwise
  // split into one enable per flag.
  logic [Entries-1:0] done_d;
  logic [Entries-1:0] done_set;
  logic [Entries-1:0] done_clear;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      done_set[e]   = b_hit_any && b_hit[e];
      done_clear[e] = alloc_i && (tail_q[IdxW-1:0] == IdxW'(e));
    end
  end

  assign done_d = done_set | (done_q & ~done_clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else if (b_hit_any || alloc_i) begin
      done_q <= done_d;
    end
  end

  // ==========================================================================
  // Bus error code
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_err_valid_o <= 1'b0;
    end else if (flag_load) begin
      bus_err_valid_o <= b_hit_any && b_err_q;
    end
  end

  // The single-bit flags of the response and output stages share one
  // enable, high only when one of them changes
  assign flag_load = (m_b_valid_i != b_valid_q) || (out_valid_d != out_valid_q)
                  || (out_aw_d != out_aw_q) || (out_w_d != out_w_q)
                  || (out_shown_d != out_shown_q) || (safe_i != safe_q)
                  || ((b_hit_any && b_err_q) != bus_err_valid_o);

  always_comb begin
    bus_err_code_o           = '0;
    bus_err_code_o.kind      = OPK_FAULT_BUS_ERROR;
    bus_err_code_o.core      = OpkCoreNone;
    bus_err_code_o.lane      = OPK_LANE_AW;
    bus_err_code_o.first_bit = '0;
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  assign empty_o             = (tail_q == head_q) && !out_valid_q && (owed_q == '0);
  assign drain_idle_o        = (rel_q == head_q) && !out_valid_q;
  assign drain_outstanding_o = out_valid_q || (open_writes != '0);
  assign released_done_o     = (issue_q == rel_q) && !out_valid_q && (open_writes == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset synchronously, which is intended here
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Entries == 2 ** IdxW)
    else $fatal(1, "opk_store_hold: entry count must be a power of two");
    assert (Lanes * WordW == Cfg.axi_data_w)
    else $fatal(1, "opk_store_hold: bus width must be a multiple of XLEN");
  end

  // Pointer order
  a_pointer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_dist <= rel_dist && rel_dist <= tail_dist && ans_dist <= tail_dist
      && tail_dist <= EntriesCount);

  // Nothing from an unreleased entry reaches the voted master
  a_drain_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_load |-> next_valid && (issue_dist < rel_dist));

  a_out_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q |-> issued[out_idx_q] && !done_q[out_idx_q]);

  // Writes to one word are issued only after the older one's response
  a_word_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_load && !next_device |-> same_word_open == '0);

  a_device_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_load && next_device |-> open_writes == '0);

  // Entries free in order, only with their response, answer and no snapshot
  a_free_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_free |-> issued[head_idx] && done_q[head_idx] && answered[head_idx]);

  a_free_not_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_free |-> !pin_i[head_idx]);

  // Allocation never overwrites a live entry
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !full_o);

  a_alloc_single_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i |-> alloc_aw_i.len == '0 && alloc_aw_i.lock == 1'b0
      && (alloc_w_i.strb & ~((Cfg.axi_data_w / 8)'(alloc_word.strb) << (alloc_lane * WordBytes)))
      == '0);

  // A write allocated in the cycle of a release stays held for the next
  // epoch, but a discard never meets a release or an allocation
  a_release_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> !discard_i);

  a_discard_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) discard_i |-> !alloc_i);

  // Every drain response belongs to an issued write
  a_b_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> b_match != '0);

  // Drain handshakes hold still until taken
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_aw_valid_o && !m_aw_ready_i |=> m_aw_valid_o && $stable(
      m_aw_o
  ));

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_w_valid_o && !m_w_ready_i |=> m_w_valid_o && $stable(
      m_w_o
  ));

  // Early responses stay put until taken, unless a discard removes them
  a_okay_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      okay_valid_o && !okay_ready_i && !discard_i |=> okay_valid_o && $stable(
      okay_id_o
  ));

  a_owed_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q <= EntriesCount);

  // Early responses leave in allocation order, one per entry
  a_okay_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !discard_i |=> ans_q == $past(ans_next));

  // A drained write leaves once, and one with no older write open leaves at once
  a_aw_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_aw_fire |=> !m_aw_valid_o || out_idx_q != $past(
      out_idx_q
  ));

  a_w_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_w_fire |=> !m_w_valid_o || out_idx_q != $past(
      out_idx_q
  ));

  a_drain_unblocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_valid && open_writes == '0 && out_free && issue_allow_i && !safe_q |-> out_load);

  // Nothing new is shown from the first cycle of the safe state
  a_safe_no_new_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_i && m_aw_valid_o |-> $past(
      m_aw_valid_o && !m_aw_ready_i
  ));

  a_safe_no_new_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_i && m_w_valid_o |-> $past(
      out_show
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
