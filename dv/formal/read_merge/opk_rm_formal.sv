// ============================================================================
// opk_rm_formal.sv  Read snapshots and merged data per ID
// ============================================================================

module opk_rm_formal
  import opk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic dual_mode_i,

    input logic        ar_take_i,
    input logic [ 0:0] ar_id_i,
    input logic [13:0] ar_addr_i,
    input logic [ 2:0] ar_len_i,
    input logic [ 1:0] ar_burst_i,
    input logic [ 3:0] ar_cache_i,

    input logic [3:0]       entry_valid_i,
    input logic [3:0][13:0] entry_addr_i,
    input logic [3:0][ 1:0] entry_strb_i,
    input logic [1:0]       tail_idx_i,

    input logic       r_valid_i,
    input logic [0:0] r_id_i
);

  // BEAT_ENGINES selects a bus of 4 beats per line and 4 slots, so the merge
  // takes its branch with one fill engine per beat position. The default bus
  // of 8 beats with 2 slots takes the branch with one engine per slot.
`ifdef BEAT_ENGINES
  localparam bit          BeatEngines = 1'b1;
  localparam int unsigned BusBytes    = 16;
  localparam int unsigned Outstanding = 4;
`else
  localparam bit          BeatEngines = 1'b0;
  localparam int unsigned BusBytes    = 8;
  localparam int unsigned Outstanding = 2;
`endif

  localparam int unsigned Entries   = 4;
  localparam int unsigned NumIds    = 2;
  localparam int unsigned Depth     = 2;
  localparam int unsigned WordBytes = 2;
  localparam int unsigned Lanes     = BusBytes / WordBytes;
  localparam int unsigned Beats     = 64 / BusBytes;
  localparam int unsigned OffW      = 11;

  // The merge picks its branch from slots against beats after the first
  if ((Outstanding > Beats - 1) != BeatEngines) begin : g_branch_check
    $error("opk_rm_formal: configuration misses its fill engine branch");
  end

  typedef logic [OffW-1:0] off_t;

  typedef struct packed {
    logic [0:0]  id;
    logic [13:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        lock;
    logic [3:0]  cache;
    logic [2:0]  prot;
    logic [3:0]  qos;
  } ax_t;

  typedef struct packed {
    logic [0:0]            id;
    logic [8*BusBytes-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } r_t;

  localparam opk_cfg_t FormalCfg = '{
      ret_lanes: 1,
      xlen: 16,
      has_fp: 1'b0,
      axi_addr_w: 14,
      axi_data_w: 8 * BusBytes,
      axi_id_w: 1,
      outstanding: Outstanding,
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
  // Data and addresses
  // ==========================================================================

  // The merge moves data without looking at it, so each entry byte carries
  // its entry and byte number and memory bytes carry a value no entry has.
  // A byte taken from the wrong entry, lane or read then shows.
  logic [Entries-1:0][15:0] entry_data;
  logic [8*BusBytes-1:0]    r_data;

  for (genvar e = 0; e < Entries; e++) begin : g_entry_data
    assign entry_data[e] = {8'(2 * e + 1), 8'(2 * e)};
  end

  assign r_data = '1;

  logic [       13:0]       ar_addr;
  logic [Entries-1:0][13:0] entry_addr;

`ifdef MERGE_DATA
  // Addresses keep a page bit and the word within one line. Full-width
  // ranges make the bounded check too slow, and the pin proof keeps them.
  assign ar_addr = {ar_addr_i[13], 7'd0, ar_addr_i[5:0]};
  for (genvar e = 0; e < Entries; e++) begin : g_entry_addr
    assign entry_addr[e] = {entry_addr_i[e][13], 7'd0, entry_addr_i[e][5:0]};
  end
`else
  assign ar_addr    = ar_addr_i;
  assign entry_addr = entry_addr_i;
`endif

  // ==========================================================================
  // Design
  // ==========================================================================

  ax_t                ar;
  logic               ar_hit;
  logic               ar_merge_ready;
  logic [Entries-1:0] pin;
  r_t                 m_r;
  r_t                 c_r;
  logic               dev_done;
  logic               idle;
  logic               r_last;

  always_comb begin
    ar       = '0;
    ar.id    = ar_id_i;
    ar.addr  = ar_addr;
    ar.len   = 8'(ar_len_i);
    ar.size  = (ar_len_i != '0) ? 3'($clog2(BusBytes)) : 3'd1;
    ar.burst = ar_burst_i;
    ar.cache = ar_cache_i;
  end

  always_comb begin
    m_r      = '0;
    m_r.id   = r_id_i;
    m_r.data = r_data;
    m_r.last = r_last;
  end

  opk_read_merge #(
      .Cfg (FormalCfg),
      .ax_t(ax_t),
      .r_t (r_t)
  ) u_read_merge (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dual_mode_i     (dual_mode_i),
      .ar_i            (ar),
      .ar_hit_o        (ar_hit),
      .ar_merge_ready_o(ar_merge_ready),
      .ar_take_i       (ar_take_i),
      .entry_valid_i   (entry_valid_i),
      .entry_addr_i    (entry_addr),
      .entry_data_i    (entry_data),
      .entry_strb_i    (entry_strb_i),
      .tail_idx_i      (tail_idx_i),
      .pin_o           (pin),
      .m_r_i           (m_r),
      .c_r_o           (c_r),
      .r_fire_i        (r_valid_i),
      .dev_done_o      (dev_done),
      .idle_o          (idle)
  );

  // ==========================================================================
  // Reference reads
  // ==========================================================================

  // One queue per ID in acceptance order, as the master returns them
  typedef struct packed {
    logic [Entries-1:0] snap;
    logic [1:0]         tail;
    off_t               start;
    off_t               offset;
    logic [2:0]         left;
    logic [1:0]         burst;
    logic [3:0]         words;
    logic               behind;
  } read_t;

  logic                          init_q = 1'b1;

  read_t [NumIds-1:0][Depth-1:0] read_q;
  logic  [NumIds-1:0][      1:0] count_q;
  logic  [NumIds-1:0]            open_q;

  function automatic off_t word_off(logic [13:0] addr);
    return addr[11:1];
  endfunction

  // Words the read's beats cover and its first and lowest word
  logic               ar_device;
  logic [        3:0] ar_words;
  off_t               ar_first;
  off_t               ar_start;
  logic [Entries-1:0] ar_snap;

  always_comb begin
    ar_device = !ar_cache_i[1];
    ar_words  = (ar_len_i != '0 && ar_burst_i != 2'b00) ? 4'(ar_len_i + 1) : 4'd1;
    ar_first  = word_off(ar_addr) & ~off_t'(Lanes - 1);
    ar_start  = ar_first;
    if (ar_burst_i == 2'b10) begin
      ar_start = ar_first & ~off_t'(32'(ar_words) * Lanes - 1);
    end
    for (int e = 0; e < Entries; e++) begin
      ar_snap[e] = dual_mode_i && !ar_device && entry_valid_i[e]
                && entry_addr[e][13:12] == ar_addr[13:12]
                && word_off(entry_addr[e]) >= ar_start &&
          32'(word_off(entry_addr[e])) < 32'(ar_start) + 32'(ar_words) * Lanes;
    end
  end

  // Entries under the snapshot of a read in flight
  logic [Entries-1:0] ref_pin;

  always_comb begin
    ref_pin = '0;
    for (int i = 0; i < NumIds; i++) begin
      for (int d = 0; d < Depth; d++) begin
        if (d < int'(count_q[i])) begin
          ref_pin |= read_q[i][d].snap;
        end
      end
    end
  end

  // The beat belongs to the oldest read of its ID. A byte of it may carry
  // memory data or the byte of an entry in that read's snapshot that covers
  // the byte's word and lane.
  read_t beat_read;
  logic [BusBytes-1:0] byte_own;

  assign beat_read = read_q[r_id_i][0];
  assign r_last    = beat_read.left == '0;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      for (int b = 0; b < WordBytes; b++) begin
        logic [7:0] value;
        value = c_r.data[(l*WordBytes+b)*8+:8];
        byte_own[l*WordBytes+b] = value == r_data[(l*WordBytes+b)*8+:8];
        for (int e = 0; e < Entries; e++) begin
          if (beat_read.snap[e] && entry_strb_i[e][b] && word_off(
                  entry_addr[e]
              ) == (beat_read.offset | off_t'(l)) && value == entry_data[e][b*8+:8]) begin
            byte_own[l*WordBytes+b] = 1'b1;
          end
        end
      end
    end
  end

  function automatic off_t next_offset(read_t read);
    off_t span;
    span = off_t'(32'(read.words) * Lanes);
    case (read.burst)
      2'b00:   return read.offset;
      2'b10:   return read.start | ((read.offset - read.start + off_t'(Lanes)) & (span - 1'b1));
      default: return read.offset + off_t'(Lanes);
    endcase
  endfunction

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  logic [NumIds-1:0] push;
  logic [NumIds-1:0] pop;
  logic [NumIds-1:0] beat;

  for (genvar i = 0; i < NumIds; i++) begin : g_id
    assign push[i] = ar_take_i && ar_id_i == 1'(i);
    assign beat[i] = r_valid_i && r_id_i == 1'(i);
    assign pop[i]  = beat[i] && r_last;
  end

  // A read is open from its first beat until its last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      open_q  <= '0;
    end else begin
      for (int i = 0; i < NumIds; i++) begin
        count_q[i] <= count_q[i] + 2'(push[i]) - 2'(pop[i]);
        open_q[i]  <= (open_q[i] || beat[i]) && !pop[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumIds; i++) begin
      logic [1:0] fill;
      fill = count_q[i];
      if (beat[i] && !pop[i]) begin
        read_q[i][0].offset <= next_offset(read_q[i][0]);
        read_q[i][0].left   <= read_q[i][0].left - 1'b1;
      end
      if (pop[i]) begin
        read_q[i][0] <= read_q[i][1];
        fill = fill - 1'b1;
      end
      if (push[i]) begin
        read_q[i][fill[0]] <= '{
            snap: ar_snap,
            tail: tail_idx_i,
            start: ar_start,
            offset: ar_first,
            left: ar_len_i,
            burst: ar_burst_i,
            words: ar_words,
            behind: count_q[i] != '0
        };
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic                     dual_q;
  logic                     burst_hit_q;
  logic [Entries-1:0]       pin_ref_q;
  logic [Entries-1:0][13:0] addr_q;
  logic [Entries-1:0][ 1:0] strb_q;

  always_comb begin
    assume (init_q == !rst_ni);

    // The rollback unit takes a merged read only when a slot is free. The
    // reference queues hold two reads per ID. Reads are at most one line,
    // INCR bursts stay in their page and WRAP bursts are 2, 4 or 8 beats.
    if (ar_take_i) begin
      assume (count_q[ar_id_i] < 2'(Depth));
      assume (!ar_hit || ar_merge_ready);
      assume (32'(ar_len_i) < Beats);
      assume (ar_burst_i != 2'b11);
      if (ar_burst_i == 2'b01) begin
        assume (32'(ar_first) + 32'(ar_words) * Lanes <= 2 ** OffW);
      end
      if (ar_burst_i == 2'b10) begin
        assume (ar_len_i == 3'd1 || ar_len_i == 3'd3 || ar_len_i == 3'd7);
      end
    end

    // Dual mode changes only with no read in flight
    if (!init_q && count_q != '0) begin
      assume (dual_mode_i == dual_q);
    end

    // The master returns beats of reads in flight only, in order per ID
    if (r_valid_i) begin
      assume (count_q[r_id_i] != '0);
    end

`ifdef MERGE_DATA
    // Store-hold entries under a snapshot stay in place. The pin proof
    // needs no such rule, so there the entries may change at will.
    if (!init_q) begin
      for (int e = 0; e < Entries; e++) begin
        if (pin_ref_q[e]) begin
          assume (entry_valid_i[e]);
          assume (entry_addr[e] == addr_q[e]);
          assume (entry_strb_i[e] == strb_q[e]);
        end
      end
    end
`endif
  end

  always_ff @(posedge clk_i) begin
    dual_q      <= dual_mode_i;
    burst_hit_q <= !init_q && ar_take_i && ar_hit && ar_len_i != '0;
    pin_ref_q   <= ref_pin | (ar_take_i ? ar_snap : '0);
    addr_q      <= entry_addr;
    strb_q      <= entry_strb_i;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (!init_q) begin
      // Every entry under a snapshot of a read in flight is pinned
      assert (pin == ref_pin);

      // Slots, fill engines and the device read are idle once no read is
      // in flight
      if (count_q == '0) begin
        assert (idle);
      end

`ifdef MERGE_DATA
      // Merged beats of a read behind another of its ID, of a burst, and a
      // merged wrap burst
      cover (r_valid_i && beat_read.behind && c_r.data != r_data);
      cover (r_valid_i && !r_last && c_r.data != r_data);
      cover (ar_take_i && ar_hit && ar_burst_i == 2'b10);

      // A merged read taken in the cycle after a merged burst, while that
      // burst's engine still writes its overlay
      cover (ar_take_i && ar_hit && burst_hit_q);

      // A merged beat of one ID inside a merged read of the other ID, and
      // the merged last beat of a read of 4 beats or more
      cover (r_valid_i && c_r.data != r_data && open_q[~r_id_i] && read_q[~r_id_i][0].snap != '0);
      cover (r_valid_i && r_last && beat_read.words >= 4'd4 && c_r.data != r_data);

      // Each beat is merged from the snapshot of its own read only
      if (r_valid_i) begin
        assert (byte_own == '1);
        if (beat_read.snap == '0) begin
          assert (c_r.data == r_data);
        end
        assert (c_r.id == r_id_i && c_r.last == r_last);
      end
`endif
    end
  end

endmodule
