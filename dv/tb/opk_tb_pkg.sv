// ============================================================================
// opk_tb_pkg.sv  Top testbench programs, core engine and model
// ============================================================================

package opk_tb_pkg;

  import opk_pkg::*;

  // ==========================================================================
  // Records at the widest build
  // ==========================================================================

  // Field order follows the retire lane record of the block, so a packed
  // bit index here is the same as in the block for the large build.
  typedef struct packed {
    logic                  valid;
    logic [63:0]           pc;
    logic                  rd_valid;
    logic                  rd_fp;
    logic [RegIdxW-1:0]    rd_idx;
    logic [63:0]           rd_value;
    logic                  csr_valid;
    logic [CsrAddrW-1:0]   csr_addr;
    logic [63:0]           csr_value;
    logic                  trap_valid;
    logic [TrapCauseW-1:0] trap_cause;
  } tb_ret_t;

  typedef struct packed {
    logic [3:0]           id;
    logic [39:0]          addr;
    logic [AxiLenW-1:0]   len;
    logic [AxiSizeW-1:0]  size;
    logic [1:0]           burst;
    logic                 lock;
    logic [AxiCacheW-1:0] cache;
    logic [AxiProtW-1:0]  prot;
    logic [AxiQosW-1:0]   qos;
  } tb_ax_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } tb_w_t;

  // ==========================================================================
  // Plant map
  // ==========================================================================

  localparam logic [63:0] RamBase = 64'h8000_0000;
  localparam logic [63:0] RamEnd = 64'h8004_0000;
  localparam logic [63:0] LoadBase = 64'h8001_0000;
  localparam logic [63:0] StoreBase = 64'h8002_0000;
  localparam logic [63:0] DeviceBase = 64'h1000_0000;
  localparam logic [63:0] DeviceEnd = 64'h1000_1000;
  localparam logic [63:0] TorqueAddr = 64'h1000_0000;
  localparam logic [63:0] GateAddr = 64'h1000_0008;
  localparam logic [63:0] TestEndAddr = 64'h1000_0010;
  localparam logic [63:0] TimerAddr = 64'h1000_0018;
  localparam int unsigned LineBytes = 64;

  // Full-rate stream: cycles per block and fills between a fill and its use
  localparam int unsigned FullRateBlock = 8;
  localparam int unsigned FullRateLag = 4;
  localparam int unsigned FullRateBlocks = 320;
  localparam int unsigned TimerCause = 7;

  // Slot depth of every voter lane, and the leading bus ready limit: the
  // depth less twice the largest stagger
  localparam int SlotDepth = 16;
  localparam int BusReadyLimit = SlotDepth - 2 * 3;
  localparam int unsigned EcallCause = 11;

  localparam logic [AxiCacheW-1:0] CacheNormal = 4'b0011;
  localparam logic [AxiCacheW-1:0] CacheDevice = 4'b0000;

  // Initial RAM contents, a fixed hash of the byte address
  function automatic logic [7:0] mem_init_byte(logic [63:0] addr);
    logic [31:0] hash;
    hash = addr[31:0] * 32'h9E37_79B1;
    hash = hash ^ (hash >> 15);
    hash = hash * 32'h85EB_CA6B;
    return hash[23:16];
  endfunction

  // Same sequence as the trace generator of the test programs
  function automatic logic [63:0] torque_sample(int unsigned index);
    logic [31:0] value;
    value = index * 32'd1103515245 + 32'd12345;
    return 64'(value[31:16]);
  endfunction

  function automatic bit is_device(logic [63:0] addr);
    return addr >= DeviceBase && addr < DeviceEnd;
  endfunction

  function automatic logic [63:0] mix(logic [63:0] a, logic [63:0] b, logic [63:0] c);
    logic [63:0] x;
    x = a * 64'h9E37_79B9_7F4A_7C15 + {b[31:0], b[63:32]} + c;
    x = x ^ (x >> 29);
    return x;
  endfunction

  function automatic string hex_ret(tb_ret_t r);
    return $sformatf(
        "{v%0d pc=%h rd%0d/%0d/%0d=%h csr%0d %h=%h trap%0d %h}",
        r.valid,
        r.pc,
        r.rd_valid,
        r.rd_fp,
        r.rd_idx,
        r.rd_value,
        r.csr_valid,
        r.csr_addr,
        r.csr_value,
        r.trap_valid,
        r.trap_cause
    );
  endfunction

  function automatic string hex_ax(tb_ax_t a);
    return $sformatf(
        "{id=%h addr=%h len=%0d size=%0d burst=%0d cache=%h prot=%h}",
        a.id,
        a.addr,
        a.len,
        a.size,
        a.burst,
        a.cache,
        a.prot
    );
  endfunction

  function automatic string hex_w(tb_w_t w);
    return $sformatf("{data=%h strb=%h last=%0d}", w.data, w.strb, w.last);
  endfunction

  // ==========================================================================
  // Run configuration
  // ==========================================================================

  class tb_cfg;
    opk_build_e  build;
    string       build_name;
    int unsigned lanes;
    int unsigned xlen;
    bit          has_fp;
    int unsigned addr_w;
    int unsigned data_w;
    int unsigned bus_bytes;
    int unsigned outstanding;
    int unsigned stagger;
    int unsigned window;
    int unsigned hang_time;
    int unsigned slot_depth;
    int unsigned latency;
    int unsigned seed;
    string       test;
    string       trace;
    int unsigned max_cycles;

    // Plant and core backpressure, percent of cycles held off
    int unsigned mem_ready_off;
    int unsigned mem_resp_gap;
    int unsigned core_ready_off;
    int unsigned fcu_ready_off;
    int unsigned rready_hold;

    // Voted AW held off by the plant over a window of plant cycles
    int unsigned aw_hold_from;
    int unsigned aw_hold_until;

    // Line fills issued in the cycle of a retire, as a core with a
    // prefetcher does, instead of taking a retire slot of their own
    bit          fill_beside_retire;

    // Interrupts taken at every interrupt point while the level is high, as
    // after an MRET with the request still pending, instead of once per rise
    bit          irq_level;

    // A normal load issued while an older device load waits for its data,
    // as a core with a non-blocking load unit does
    bit          load_behind_device;

    function new(opk_build_e build_sel);
      opk_cfg_t cfg;
      cfg = opk_cfg_of(build_sel);
      build = build_sel;
      build_name = (build_sel == OPK_BUILD_SMALL) ? "small" : "large";
      lanes = cfg.ret_lanes;
      xlen = cfg.xlen;
      has_fp = cfg.has_fp;
      addr_w = cfg.axi_addr_w;
      data_w = cfg.axi_data_w;
      bus_bytes = cfg.axi_data_w / 8;
      outstanding = cfg.outstanding;
      window = cfg.window;
      slot_depth = cfg.slot_depth;
      stagger = int'(OpkCtrlReset.stagger);
      hang_time = int'(OpkCtrlReset.hang_time);
      latency = 40;
      seed = 1;
      max_cycles = 200000;
    endfunction

    function logic [63:0] xmask();
      return (xlen == 64) ? '1 : 64'h0000_0000_FFFF_FFFF;
    endfunction
  endclass

  // ==========================================================================
  // Program operations
  // ==========================================================================

  typedef enum int {
    OP_REC,
    OP_IRQ,
    OP_STALL,
    OP_FILL,
    OP_USE,
    OP_END
  } tb_op_kind_e;

  typedef enum int {
    MEM_NONE,
    MEM_LOAD,
    MEM_STORE
  } tb_mem_e;

  typedef struct {
    tb_op_kind_e kind;
    tb_ret_t     rec;
    bit          pair;
    tb_mem_e     mem;
    logic [63:0] addr;
    int          size;
    bit          sign;
    bit          nanbox;
    logic [63:0] data;
    int          id;
    int          fill;
    int          cycles;
    int          rs1;
    int          rs2;
    int          skip_to;
    bit          user;
    logic [11:0] counter;
  } tb_op_t;

  function automatic tb_op_t op_blank();
    tb_op_t op;
    op.kind = OP_REC;
    op.rec = '0;
    op.pair = 0;
    op.mem = MEM_NONE;
    op.addr = '0;
    op.size = 0;
    op.sign = 0;
    op.nanbox = 0;
    op.data = '0;
    op.id = 0;
    op.fill = -1;
    op.cycles = 0;
    op.rs1 = -1;
    op.rs2 = -1;
    op.skip_to = -1;
    op.user = 0;
    op.counter = '0;
    return op;
  endfunction

  // ==========================================================================
  // Bus requests of a core, shared by the core engine and the model
  // ==========================================================================

  function automatic int unsigned log2_bytes(int unsigned bytes);
    int unsigned result;
    result = 0;
    while ((1 << result) < bytes) result++;
    return result;
  endfunction

  function automatic tb_ax_t make_ax(tb_cfg cfg, tb_op_t op);
    tb_ax_t ax;
    ax = '0;
    ax.id = 4'(op.id);
    ax.burst = AxiBurstIncr;
    ax.prot = 3'b001;
    if (op.kind == OP_FILL) begin
      ax.addr  = 40'(op.addr);
      ax.size  = 3'(log2_bytes(cfg.bus_bytes));
      ax.len   = 8'(LineBytes / cfg.bus_bytes - 1);
      ax.cache = CacheNormal;
    end else begin
      ax.addr  = 40'(op.addr);
      ax.size  = 3'(log2_bytes(op.size));
      ax.len   = 0;
      ax.cache = is_device(op.addr) ? CacheDevice : CacheNormal;
    end
    if (cfg.addr_w < 40) ax.addr = ax.addr & ((40'd1 << cfg.addr_w) - 1);
    return ax;
  endfunction

  function automatic tb_w_t make_w(tb_cfg cfg, tb_op_t op);
    tb_w_t w;
    int unsigned lane;
    logic [63:0] bytes_mask;
    lane = int'(op.addr % cfg.bus_bytes);
    bytes_mask = (op.size >= 8) ? '1 : ((64'd1 << (8 * op.size)) - 1);
    w = '0;
    w.data = 128'(op.data & bytes_mask) << (8 * lane);
    w.strb = 16'(((1 << op.size) - 1) << lane);
    w.last = 1'b1;
    return w;
  endfunction

  // Load value from the beat that holds the address
  function automatic logic [63:0] load_value(tb_cfg cfg, tb_op_t op, logic [127:0] beat);
    int unsigned lane;
    logic [63:0] value;
    lane  = int'(op.addr % cfg.bus_bytes);
    value = 64'(beat >> (8 * lane));
    if (op.size < 8) begin
      value = value & ((64'd1 << (8 * op.size)) - 1);
      if (op.sign && value[8*op.size-1]) value = value | ~((64'd1 << (8 * op.size)) - 1);
    end
    if (op.nanbox) value = value | 64'hFFFF_FFFF_0000_0000;
    else value = value & cfg.xmask();
    return value;
  endfunction

  function automatic logic [63:0] fold_line(tb_cfg cfg, logic [127:0] beats[$]);
    logic [63:0] value;
    value = '0;
    foreach (beats[i]) value = mix(value, beats[i][63:0] ^ beats[i][127:64], 64'(i));
    return value & cfg.xmask();
  endfunction

  function automatic logic [127:0] ram_beat(tb_cfg cfg, logic [63:0] addr);
    logic [127:0] beat;
    logic [ 63:0] base;
    base = addr & ~64'(cfg.bus_bytes - 1);
    beat = '0;
    for (int i = 0; i < int'(cfg.bus_bytes); i++) beat[8*i+:8] = mem_init_byte(base + 64'(i));
    return beat;
  endfunction

  // ==========================================================================
  // Program
  // ==========================================================================

  class tb_program;
    string        name;
    tb_op_t       ops          [$];
    logic   [7:0] preload[logic     [63:0]];
    int           irq_ops      [$];
    int           stall_ops    [$];

    function void add(tb_op_t op);
      if (op.kind == OP_IRQ) irq_ops.push_back(ops.size());
      if (op.kind == OP_STALL) stall_ops.push_back(ops.size());
      ops.push_back(op);
    endfunction
  endclass

  // ==========================================================================
  // Random instruction stream
  // ==========================================================================

  class tb_gen;
    tb_cfg              cfg;
    tb_program          prog;
    logic        [63:0] xreg         [32];
    logic        [63:0] freg         [32];
    logic        [63:0] pc;
    logic        [63:0] mstatus;
    logic        [63:0] mscratch;
    int unsigned        torque_reads;
    int unsigned        fill_count;
    int                 open_fills   [ $];
    int unsigned        store_count;

    function new(tb_cfg cfg_in);
      cfg = cfg_in;
      prog = new();
      pc = RamBase;
      mstatus = 64'h1800;
      mscratch = '0;
    endfunction

    function int rand_range(int low, int high);
      return low + int'($urandom % (high - low + 1));
    endfunction

    function tb_op_t base_op();
      tb_op_t op;
      op = op_blank();
      op.rec.valid = 1'b1;
      op.rec.pc = pc & cfg.xmask();
      pc = pc + 4;
      return op;
    endfunction

    function void write_x(ref tb_op_t op, int rd, logic [63:0] value);
      value = value & cfg.xmask();
      op.rec.rd_valid = 1'b1;
      op.rec.rd_idx = 5'(rd);
      op.rec.rd_value = value;
      xreg[rd] = value;
    endfunction

    // Every register is written before use
    function void prologue();
      for (int r = 1; r < 32; r++) begin
        tb_op_t op;
        op = base_op();
        write_x(op, r, mix(64'(r), cfg.seed, 0));
        op.pair = (cfg.lanes > 1) && (r % 2 == 1) && (r < 31);
        prog.add(op);
      end
      if (cfg.has_fp) begin
        for (int r = 0; r < 32; r++) begin
          tb_op_t op;
          op = base_op();
          freg[r] = mix(64'(r + 64), cfg.seed, 1);
          op.rec.rd_valid = 1'b1;
          op.rec.rd_fp = 1'b1;
          op.rec.rd_idx = 5'(r);
          op.rec.rd_value = freg[r];
          prog.add(op);
        end
      end
    endfunction

    function tb_op_t alu_op();
      tb_op_t op;
      int rd;
      op = base_op();
      rd = rand_range(1, 31);
      op.rs1 = rand_range(1, 31);
      op.rs2 = rand_range(1, 31);
      write_x(op, rd, mix(xreg[op.rs1], xreg[op.rs2], 64'(rd)));
      return op;
    endfunction

    function void alu_burst(int count);
      for (int i = 0; i < count; i++) begin
        tb_op_t op;
        if (cfg.has_fp && $urandom % 8 == 0) begin
          int rd;
          op = base_op();
          rd = rand_range(0, 31);
          freg[rd] = mix(freg[rd], 64'(rd), 3);
          op.rec.rd_valid = 1'b1;
          op.rec.rd_fp = 1'b1;
          op.rec.rd_idx = 5'(rd);
          op.rec.rd_value = freg[rd];
        end else if ($urandom % 16 == 0) begin
          op = base_op();
          op.rec.pc = op.rec.pc;
        end else begin
          op = alu_op();
        end
        op.pair = (cfg.lanes > 1) && (i + 1 < count) && ($urandom % 8 != 0);
        prog.add(op);
      end
    endfunction

    function void csr_op();
      tb_op_t op;
      int rd;
      op = base_op();
      rd = rand_range(1, 31);
      op.rs1 = rand_range(1, 31);
      op.rec.csr_valid = 1'b1;
      op.rec.csr_addr = CsrMscratch;
      op.rec.csr_value = xreg[op.rs1];
      write_x(op, rd, mscratch);
      mscratch = op.rec.csr_value;
      prog.add(op);
    endfunction

    function void load_op();
      tb_op_t op;
      int size;
      logic [127:0] beat;
      size = 1 << rand_range(0, log2_bytes(cfg.xlen / 8));
      op = base_op();
      op.mem = MEM_LOAD;
      op.size = size;
      op.addr = LoadBase + 64'(($urandom % 16384) * 4) & ~64'(size - 1);
      op.rs1 = rand_range(1, 31);
      op.id = 0;
      beat = ram_beat(cfg, op.addr);
      write_x(op, rand_range(1, 31), load_value(cfg, op, beat));
      prog.add(op);
    endfunction

    function void store_op(logic [63:0] addr, int size, int rs2);
      tb_op_t op;
      op = base_op();
      op.mem = MEM_STORE;
      op.size = size;
      op.addr = addr;
      op.rs1 = rand_range(1, 31);
      op.rs2 = rs2;
      op.data = xreg[rs2] & ((size >= 8) ? '1 : ((64'd1 << (8 * size)) - 1));
      op.id = int'(store_count % 4);
      store_count++;
      prog.add(op);
    endfunction

    function void random_store();
      int size;
      size = 1 << rand_range(0, log2_bytes(cfg.xlen / 8));
      store_op(StoreBase + 64'(($urandom % 16384) * 4) & ~64'(size - 1), size, rand_range(1, 31));
    endfunction

    function void device_write(logic [63:0] addr, logic [63:0] value);
      tb_op_t op;
      op = base_op();
      op.mem = MEM_STORE;
      op.size = cfg.xlen / 8;
      op.addr = addr;
      op.data = value & cfg.xmask();
      op.id = 0;
      prog.add(op);
    endfunction

    function void torque_read();
      tb_op_t op;
      op = base_op();
      op.mem = MEM_LOAD;
      op.size = cfg.xlen / 8;
      op.addr = TorqueAddr;
      op.id = 0;
      write_x(op, rand_range(1, 31), torque_sample(torque_reads));
      torque_reads++;
      prog.add(op);
    endfunction

    function void fill_op();
      tb_op_t op;
      op = op_blank();
      op.kind = OP_FILL;
      op.addr = (LoadBase + 64'(($urandom % 1024) * LineBytes));
      op.id = 1 + int'(fill_count % ((cfg.outstanding < 15) ? cfg.outstanding : 15));
      fill_count++;
      open_fills.push_back(prog.ops.size());
      prog.add(op);
    endfunction

    function void use_op();
      tb_op_t op;
      tb_op_t fill;
      logic [127:0] beats[$];
      if (open_fills.size() == 0) return;
      fill = prog.ops[open_fills[0]];
      op = base_op();
      op.kind = OP_USE;
      op.fill = open_fills.pop_front();
      for (int i = 0; i < int'(LineBytes / cfg.bus_bytes); i++)
      beats.push_back(ram_beat(cfg, fill.addr + 64'(i * cfg.bus_bytes)));
      write_x(op, rand_range(1, 31), fold_line(cfg, beats));
      prog.add(op);
    endfunction

    function void stall_op(int cycles);
      tb_op_t op;
      op = op_blank();
      op.kind = OP_STALL;
      op.cycles = cycles;
      prog.add(op);
    endfunction

    function void mret_op(logic [63:0] epc);
      tb_op_t op;
      op = base_op();
      mstatus = (mstatus | 64'h8) & ~64'h80;
      op.rec.csr_valid = 1'b1;
      op.rec.csr_addr = CsrMstatus;
      op.rec.csr_value = mstatus & cfg.xmask();
      prog.add(op);
      pc = epc;
    endfunction

    function tb_op_t trap_op(bit is_interrupt, int cause, logic [63:0] epc);
      tb_op_t op;
      op = op_blank();
      op.kind = is_interrupt ? OP_IRQ : OP_REC;
      mstatus = (mstatus & ~64'h8) | 64'h80 | 64'h1800;
      op.rec.valid = 1'b1;
      op.rec.pc = epc & cfg.xmask();
      op.rec.rd_value = '0;
      op.rec.csr_valid = 1'b1;
      op.rec.csr_addr = CsrMstatus;
      op.rec.csr_value = mstatus & cfg.xmask();
      op.rec.trap_valid = 1'b1;
      op.rec.trap_cause = {is_interrupt, 5'(cause)};
      return op;
    endfunction

    // Timer tick: arm, run, take the interrupt at a fixed point, handler
    function void timer_tick(int delay);
      logic [63:0] epc;
      tb_op_t trap;
      int trap_index;
      device_write(TimerAddr, 64'(delay));
      alu_burst(rand_range(4, 12));
      epc = pc;
      trap = trap_op(1, TimerCause, epc);
      trap_index = prog.ops.size();
      pc = RamBase + 64'h100;
      prog.add(trap);
      alu_burst(rand_range(3, 6));
      device_write(GateAddr, xreg[rand_range(1, 31)]);
      mret_op(epc);
      prog.ops[trap_index].skip_to = prog.ops.size();
      alu_burst(8);
    endfunction

    function void ecall();
      logic [63:0] epc;
      epc = pc;
      pc  = RamBase + 64'h100;
      prog.add(trap_op(0, EcallCause, epc));
      alu_burst(rand_range(2, 5));
      mret_op(epc + 4);
    endfunction

    function void end_op();
      tb_op_t op;
      device_write(TestEndAddr, 0);
      op = op_blank();
      op.kind = OP_END;
      prog.add(op);
    endfunction

    // Mixed stream up to the given number of operations
    function void random_body(int length, bit with_irq);
      while (prog.ops.size() < length) begin
        int pick;
        pick = int'($urandom % 100);
        if (pick < 40) alu_burst(rand_range(2, 24));
        else if (pick < 48) load_op();
        else if (pick < 58) random_store();
        else if (pick < 64) csr_op();
        else if (pick < 72) begin
          int count;
          count = rand_range(1, int'(cfg.outstanding));
          for (int i = 0; i < count; i++) fill_op();
          alu_burst(rand_range(2, 8));
          while (open_fills.size() > 0) use_op();
        end else if (pick < 76) torque_read();
        else if (pick < 79) device_write(GateAddr, xreg[rand_range(1, 31)]);
        else if (pick < 82) ecall();
        else if (pick < 86 && with_irq) timer_tick(rand_range(30, 120));
        else if (pick < 89) stall_op(rand_range(10, 40));
        else alu_burst(rand_range(8, 40));
      end
    endfunction

    // One retire slot of the full-rate stream: the given lane 0 op, and an
    // ALU op beside it when the build has a second lane
    function void full_rate_pair();
      if (cfg.lanes < 2) return;
      prog.ops[prog.ops.size()-1].pair = 1'b1;
      prog.add(alu_op());
    endfunction

    // Stream that fills every retire lane in every cycle. Each block of
    // FullRateBlock cycles holds one store, one CSR write and, every
    // fill_every blocks, one line fill. A line is used FullRateLag fills after
    // its own fill, by when its beats have arrived. The spacing keeps the
    // stores and fills in flight below the outstanding limit at the plant
    // latency of the full-rate test, so no retire waits on the bus.
    function void full_rate_body(int blocks);
      int fill_every;
      fill_every = (cfg.outstanding >= 8) ? 1 : 2;
      for (int block = 0; block < blocks; block++) begin
        for (int slot = 0; slot < FullRateBlock; slot++) begin
          if (slot == FullRateBlock / 2 && block % fill_every == 0) fill_op();
          if (slot == 0) random_store();
          else if (slot == 2) csr_op();
          else if (slot == 4 && open_fills.size() > FullRateLag) use_op();
          else prog.add(alu_op());
          full_rate_pair();
        end
      end
      while (open_fills.size() > 0) begin
        alu_burst(FullRateBlock);
        use_op();
      end
    endfunction
  endclass

  // ==========================================================================
  // Commit-log trace loader
  // ==========================================================================

  class tb_trace_loader;
    tb_cfg     cfg;
    tb_program prog;
    string     error;
    int        fill_count;

    function new(tb_cfg cfg_in);
      cfg  = cfg_in;
      prog = new();
    endfunction

    // Split a line into blank-separated tokens
    function void tokens(string line, ref string words[$]);
      string word;
      word = "";
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == "\r") begin
          if (word.len() > 0) words.push_back(word);
          word = "";
        end else begin
          word = {word, string'(line[i])};
        end
      end
      if (word.len() > 0) words.push_back(word);
    endfunction

    function bit parse_hex(string text, output logic [63:0] value);
      value = '0;
      if (text.len() < 3 || text.substr(0, 1) != "0x") return 0;
      for (int i = 2; i < text.len(); i++) begin
        byte c;
        c = text[i];
        value = value << 4;
        if (c >= "0" && c <= "9") value = value | 64'(c - "0");
        else if (c >= "a" && c <= "f") value = value | 64'(c - "a" + 10);
        else return 0;
      end
      return 1;
    endfunction

    function int exception_cause(string name);
      case (name)
        "trap_instruction_address_misaligned": return 0;
        "trap_instruction_access_fault": return 1;
        "trap_illegal_instruction": return 2;
        "trap_breakpoint": return 3;
        "trap_load_address_misaligned": return 4;
        "trap_load_access_fault": return 5;
        "trap_store_address_misaligned": return 6;
        "trap_store_access_fault": return 7;
        "trap_user_ecall": return 8;
        "trap_supervisor_ecall": return 9;
        "trap_machine_ecall": return 11;
        default: return -1;
      endcase
    endfunction

    // Size and sign of a load from its encoding
    function bit load_shape(logic [31:0] insn, ref tb_op_t op);
      logic [6:0] opcode;
      logic [2:0] funct3;
      opcode = insn[6:0];
      funct3 = insn[14:12];
      if (opcode == 7'h03) begin
        op.size = 1 << funct3[1:0];
        op.sign = !funct3[2] && (op.size < cfg.xlen / 8);
        op.rs1  = int'(insn[19:15]);
        return funct3 != 3'b111 && !(funct3 == 3'b011 && cfg.xlen == 32);
      end
      if (opcode == 7'h07 && (funct3 == 3'b010 || funct3 == 3'b011)) begin
        op.size = (funct3 == 3'b010) ? 4 : 8;
        op.nanbox = (funct3 == 3'b010);
        op.rs1 = int'(insn[19:15]);
        return 1;
      end
      return 0;
    endfunction

    function bit add_line(string line, int number, ref int pending_trap, ref string words[$]);
      logic [63:0] value;
      tb_op_t op;
      int field;
      if (words.size() < 3 || words[0] != "core" || words[1] != "0:") begin
        error = $sformatf("line %0d not a commit record: %s", number, line);
        return 0;
      end

      // Trap record, three lines
      if (words[2] == "interrupt" || words[2] == "exception") begin
        bit is_interrupt;
        int cause;
        string title;
        is_interrupt = (words[2] == "interrupt");
        if (words.size() != 6 || words[4] != "epc" || !parse_hex(words[5], value)) begin
          error = $sformatf("line %0d bad trap header: %s", number, line);
          return 0;
        end
        title = words[3].substr(0, words[3].len() - 2);
        if (is_interrupt) cause = (title == "#7") ? int'(TimerCause) : -1;
        else cause = exception_cause(title);
        if (cause < 0) begin
          error = $sformatf("line %0d unknown trap: %s", number, line);
          return 0;
        end
        op = op_blank();
        op.kind = is_interrupt ? OP_IRQ : OP_REC;
        op.rec.valid = 1'b1;
        op.rec.pc = value;
        op.rec.trap_valid = 1'b1;
        op.rec.trap_cause = {is_interrupt, 5'(cause)};
        prog.add(op);
        pending_trap = 2;
        return 1;
      end
      if (pending_trap == 2) begin
        if (words.size() != 4 || words[2] != "tval" || !parse_hex(words[3], value)) begin
          error = $sformatf("line %0d expected tval: %s", number, line);
          return 0;
        end
        prog.ops[prog.ops.size()-1].rec.rd_value = value;
        pending_trap = 1;
        return 1;
      end
      if (pending_trap == 1) begin
        if (words.size() != 4 || words[2] != "c768_mstatus" || !parse_hex(words[3], value)) begin
          error = $sformatf("line %0d expected mstatus: %s", number, line);
          return 0;
        end
        prog.ops[prog.ops.size()-1].rec.csr_valid = 1'b1;
        prog.ops[prog.ops.size()-1].rec.csr_addr = CsrMstatus;
        prog.ops[prog.ops.size()-1].rec.csr_value = value;
        pending_trap = 0;
        return 1;
      end

      // Instruction record
      begin
        logic [63:0] insn;
        if (words.size() < 5 || !parse_hex(
                words[3], value
            ) || words[4].len() != 12 || !parse_hex(
                words[4].substr(1, 10), insn
            )) begin
          error = $sformatf("line %0d bad instruction record: %s", number, line);
          return 0;
        end
        op = op_blank();
        op.rec.valid = 1'b1;
        op.rec.pc = value;
        op.user = (words[2] == "0");
        field = 5;
        while (field < words.size()) begin
          string key;
          key = words[field];
          if (key == "mem") begin
            logic [63:0] addr;
            if (field + 1 >= words.size() || !parse_hex(words[field+1], addr)) begin
              error = $sformatf("line %0d bad mem field: %s", number, line);
              return 0;
            end
            op.addr = addr;
            if (field + 2 < words.size()) begin
              logic [63:0] data;
              if (!parse_hex(words[field+2], data)) begin
                error = $sformatf("line %0d bad store data: %s", number, line);
                return 0;
              end
              op.mem  = MEM_STORE;
              op.size = (words[field+2].len() - 2) / 2;
              op.data = data;
              op.rs1  = int'(insn[19:15]);
              op.rs2  = int'(insn[24:20]);
              field += 3;
            end else begin
              op.mem = MEM_LOAD;
              if (!load_shape(insn[31:0], op)) begin
                error = $sformatf("line %0d load encoding not decoded: %s", number, line);
                return 0;
              end
              field += 2;
            end
          end else if ((key[0] == "x" || key[0] == "f") && key.len() <= 3 && key != "x0") begin
            int index;
            index = key.substr(1, key.len() - 1).atoi();
            if (field + 1 >= words.size() || !parse_hex(words[field+1], value)) begin
              error = $sformatf("line %0d bad register field: %s", number, line);
              return 0;
            end
            op.rec.rd_valid = 1'b1;
            op.rec.rd_fp = (key[0] == "f");
            op.rec.rd_idx = 5'(index);
            op.rec.rd_value = value;
            field += 2;
          end else if (key[0] == "c" && key.len() > 2) begin
            int sep;
            sep = -1;
            for (int i = 1; i < key.len(); i++) if (key[i] == "_" && sep < 0) sep = i;
            if (sep < 0 || field + 1 >= words.size() || !parse_hex(words[field+1], value)) begin
              error = $sformatf("line %0d bad CSR field: %s", number, line);
              return 0;
            end
            op.rec.csr_valid = 1'b1;
            op.rec.csr_addr  = 12'(key.substr(1, sep - 1).atoi());
            op.rec.csr_value = value;
            field += 2;
          end else begin
            error = $sformatf("line %0d unknown field %s: %s", number, line, key);
            return 0;
          end
        end
        if (op.mem != MEM_NONE) begin
          if (op.size == 0 || (op.addr & 64'(op.size - 1)) != 0) begin
            error = $sformatf("line %0d misaligned access: %s", number, line);
            return 0;
          end
          if (!is_device(op.addr) && (op.addr < RamBase || op.addr >= RamEnd)) begin
            error = $sformatf("line %0d access outside the plant map: %s", number, line);
            return 0;
          end
        end
        if (op.mem == MEM_STORE) op.id = 0;
        if (op.mem == MEM_LOAD) op.id = 0;
        prog.add(op);
      end
      return 1;
    endfunction

    // Preload every RAM byte that a load reads before the trace writes it
    function void preload();
      bit written[logic [63:0]];
      foreach (prog.ops[i]) begin
        tb_op_t op;
        op = prog.ops[i];
        if (op.mem == MEM_STORE) for (int b = 0; b < op.size; b++) written[op.addr+64'(b)] = 1;
        if (op.mem == MEM_LOAD && !is_device(op.addr)) begin
          for (int b = 0; b < op.size; b++) begin
            logic [63:0] addr;
            addr = op.addr + 64'(b);
            if (!written.exists(addr) && !prog.preload.exists(addr))
              prog.preload[addr] = op.rec.rd_value[8*b+:8];
          end
        end
      end
    endfunction

    // Pair neighbouring plain records into dual retire groups
    function void pair_groups();
      if (cfg.lanes < 2) return;
      for (int i = 0; i + 1 < prog.ops.size(); i++) begin
        if (prog.ops[i].kind == OP_REC && prog.ops[i+1].kind == OP_REC &&
            prog.ops[i].mem == MEM_NONE && prog.ops[i+1].mem == MEM_NONE &&
            !prog.ops[i].rec.trap_valid && !prog.ops[i+1].rec.trap_valid) begin
          prog.ops[i].pair = 1'b1;
          i++;
        end
      end
    endfunction

    // Handler end of each is_interrupt, for the missed-is_interrupt fault
    function void mark_handlers();
      foreach (prog.irq_ops[k]) begin
        int index;
        index = prog.irq_ops[k];
        for (int i = index + 1; i < prog.ops.size(); i++) begin
          if (prog.ops[i].rec.csr_valid && prog.ops[i].rec.csr_addr == CsrMstatus &&
              !prog.ops[i].rec.trap_valid && prog.ops[i].rec.pc != prog.ops[index].rec.pc) begin
            prog.ops[index].skip_to = i + 1;
            break;
          end
        end
      end
    endfunction

    // With +records=N only the first N records are replayed, followed by the
    // test-end write of the trace
    function tb_program load(string path);
      int fd;
      int number;
      int pending_trap;
      int limit;
      int last_number;
      string line;
      string last_line;
      string last_words[$];
      tb_op_t op;
      prog.name = path;
      error = "";
      if (!$value$plusargs("records=%d", limit)) limit = 0;
      last_line = "";
      last_number = 0;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        error = $sformatf("cannot open trace %s", path);
        return null;
      end
      number = 0;
      pending_trap = 0;
      while ($fgets(
          line, fd
      )) begin
        string words[$];
        number++;
        if (line.len() == 0 || line[0] == "#") continue;
        tokens(line, words);
        if (words.size() == 0) continue;
        if (limit > 0 && prog.ops.size() >= limit && pending_trap == 0) begin
          last_line = line;
          last_number = number;
          last_words = words;
          continue;
        end
        if (!add_line(line, number, pending_trap, words)) begin
          $fclose(fd);
          return null;
        end
      end
      $fclose(fd);
      if (last_line != "" && !add_line(last_line, last_number, pending_trap, last_words)) return null;
      if (pending_trap != 0 || prog.ops.size() == 0) begin
        error = "trace ends inside a trap record or is empty";
        return null;
      end
      op = prog.ops[prog.ops.size()-1];
      if (op.mem != MEM_STORE || op.addr != TestEndAddr) begin
        error = "trace does not end with a test-end write";
        return null;
      end
      preload();
      pair_groups();
      mark_handlers();
      op = op_blank();
      op.kind = OP_END;
      prog.add(op);
      return prog;
    endfunction
  endclass

  // ==========================================================================
  // Fault commands
  // ==========================================================================

  typedef enum int {
    FLT_NONE,
    FLT_FLIP_WB,
    FLT_CORRUPT_REG,
    FLT_WRONG_ADDR,
    FLT_FLIP_W,
    FLT_HANG,
    FLT_LATE,
    FLT_RUN_AHEAD,
    FLT_SKIP_IRQ,
    FLT_SPURIOUS_AR,
    FLT_SPURIOUS_RET,
    FLT_FLIP_PC,
    FLT_SLOW_RREADY,
    FLT_SLOW_BREADY,
    FLT_LATE_W,
    FLT_SPURIOUS_AW,
    FLT_SPURIOUS_W,
    FLT_SPURIOUS_IACK,
    FLT_FLIP_IACK
  } tb_fault_kind_e;

  typedef struct {
    int             core;
    tb_fault_kind_e kind;
    int             at_op;
    int             bit_index;
    int             reg_index;
    int             delay;
  } tb_fault_t;

  function automatic string fault_name(tb_fault_kind_e kind);
    case (kind)
      FLT_FLIP_WB:      return "flip_wb";
      FLT_CORRUPT_REG:  return "corrupt_reg";
      FLT_WRONG_ADDR:   return "wrong_addr";
      FLT_FLIP_W:       return "flip_w";
      FLT_HANG:         return "hang";
      FLT_LATE:         return "late";
      FLT_RUN_AHEAD:    return "run_ahead";
      FLT_SKIP_IRQ:     return "skip_irq";
      FLT_SPURIOUS_AR:  return "spurious_ar";
      FLT_SPURIOUS_RET: return "spurious_ret";
      FLT_FLIP_PC:      return "flip_pc";
      FLT_SLOW_RREADY:  return "slow_rready";
      FLT_SLOW_BREADY:  return "slow_bready";
      FLT_LATE_W:       return "late_w";
      FLT_SPURIOUS_AW:  return "spurious_aw";
      FLT_SPURIOUS_W:   return "spurious_w";
      FLT_SPURIOUS_IACK: return "spurious_iack";
      FLT_FLIP_IACK:    return "flip_iack";
      default:          return "none";
    endcase
  endfunction

  `include "opk_tb_state.svh"

  // ==========================================================================
  // Core engine
  // ==========================================================================

  typedef struct {
    bit           aw_ready;
    bit           w_ready;
    bit           ar_ready;
    bit           r_valid;
    logic [3:0]   r_id;
    logic [127:0] r_data;
    logic [1:0]   r_resp;
    bit           r_last;
    bit           b_valid;
    logic [3:0]   b_id;
    bit           irq;
    bit           halt;
    bit           resume;
    bit           sw_valid;
    logic [1:0]   sw_target;
    logic [11:0]  sw_index;
    logic [63:0]  sw_value;
    bit           sw_priv;
    bit           inv;
  } tb_core_in_t;

  // Read tag of a load issued behind a device load
  localparam int AheadLoad = -2;

  typedef struct {
    int           fill_op;
    bit           refill;
    int           beats_left;
    logic [127:0] beats[$];
  } tb_read_t;

  class tb_core;
    tb_cfg               cfg;
    int                  index;
    tb_program           prog;
    tb_fault_t           faults          [ $];

    // Outputs toward the block
    tb_ret_t             ret             [ 2];
    bit                  aw_valid;
    tb_ax_t              aw;
    bit                  w_valid;
    tb_w_t               w;
    bit                  ar_valid;
    tb_ax_t              ar;
    bit                  r_ready;
    bit                  b_ready;
    bit                  iack_valid;
    logic        [  4:0] iack_cause;

    // Program state
    int                  op_index;
    int                  stall;
    bit                  hung;
    bit                  done;
    bit                  irq_armed;
    bit                  load_issued;
    bit                  load_done;
    bit                  ahead_issued;
    bit                  ahead_done;
    int unsigned         ahead_loads;
    bit                  fault_done[int];
    logic        [ 63:0] taint           [64];
    tb_ax_t              aw_queue        [ $];
    tb_w_t               w_queue         [ $];
    tb_ax_t              ar_queue        [ $];
    logic        [ 63:0] write_words     [ $];
    int                  reads_open;
    tb_read_t            reads[int]           [$];
    logic        [127:0] fill_data[int]       [$];
    bit                  fill_ready[int];
    int unsigned         own_cycle;
    int unsigned         ready_state;
    int unsigned         stray_beats;
    bit                  cur_irq;

    // W beat held back, and a burst of acknowledges without a trap
    int                  w_late_index;
    int                  w_late_left;
    int                  iack_burst;

    // Response hold faults
    bit                  r_hold_wait;
    int                  r_hold_cycles;
    int                  r_hold_left;
    bit                  b_hold_wait;
    int                  b_hold_cycles;
    int                  b_hold_left;

    // State port
    tb_core_state_e      state;
    tb_trace_map         map;
    tb_arch              written;
    bit                  halted;
    logic        [ 63:0] resume_pc;
    bit                  resume_priv;
    bit                  inv_done;
    int                  inv_left;
    logic        [ 63:0] mcycle;
    logic        [ 63:0] minstret;
    bit                  ran;
    int                  halt_k;
    logic        [ 63:0] halt_mcycle;
    int                  ack_wait;
    bit                  hang_pending;
    int                  reset_k;
    bit                  left_behind;

    // Boundaries the core stood at with a known mcycle: its halt boundaries
    // and restore points. A rollback restores one of them.
    int                  point_k         [ $];
    logic        [ 63:0] point_mcycle    [ $];
    string               port_errors     [ $];
    string               mcycle_errors   [ $];

    // Acknowledge behaviour set by a test: delay after the core is drained,
    // no acknowledge at all, or a flipped bit in the resume PC
    int                  ack_delay;
    bit                  never_ack;
    int                  resume_pc_flip;

    // Seen by the harness
    int unsigned         halts;
    int unsigned         restores;
    int                  restore_k;
    bit                  store_waiting_at_halt;
    int unsigned         invalidates;
    int unsigned         refills;

    // Line fills queued but not handed over at a halt, with the op the
    // core stood at
    int                  abandoned_fill  [ $];
    int                  abandoned_at    [ $];

    function new(tb_cfg cfg_in, int index_in, tb_program prog_in);
      cfg   = cfg_in;
      index = index_in;
      prog  = prog_in;
      map   = new(cfg, prog);
      written = new();
      ack_delay = 0;
      never_ack = 0;
      resume_pc_flip = -1;
      halts = 0;
      hang_pending = 0;
      restores = 0;
      restore_k = -1;
      store_waiting_at_halt = 0;
      invalidates = 0;
      refills = 0;
      ahead_loads = 0;
      ran = 0;
      reset();
    endfunction

    // Microarchitectural state: queues, reads, L1 lines, stalls
    function void drop_micro();
      ret[0] = '0;
      ret[1] = '0;
      aw_valid = 0;
      aw = '0;
      w_valid = 0;
      w = '0;
      ar_valid = 0;
      ar = '0;
      r_ready = 0;
      b_ready = 0;
      iack_valid = 0;
      iack_cause = '0;
      stall = 0;
      hung = 0;
      load_issued = 0;
      load_done = 0;
      ahead_issued = 0;
      ahead_done = 0;
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      write_words.delete();
      reads_open = 0;
      reads.delete();
      fill_data.delete();
      fill_ready.delete();
      r_hold_wait = 0;
      r_hold_left = 0;
      b_hold_wait = 0;
      b_hold_left = 0;
      w_late_index = -1;
      w_late_left = 0;
      iack_burst = 0;
    endfunction

    function void reset();
      drop_micro();
      op_index = 0;
      done = 0;
      irq_armed = 1;
      fault_done.delete();
      foreach (taint[i]) taint[i] = '0;
      own_cycle   = 0;
      ready_state = cfg.seed * 32'h2545_F491 + 1;
      stray_beats = 0;
      r_hold_cycles = 0;
      b_hold_cycles = 0;
      state = CORE_HELD;
      written.clear();
      halted = 0;
      resume_pc = '0;
      resume_priv = 0;
      inv_done = 0;
      inv_left = 0;
      mcycle = '0;
      minstret = '0;
      halt_k = -1;
      halt_mcycle = '0;
      ack_wait = 0;
      reset_k = -1;
      left_behind = 0;
      point_k = '{0};
      point_mcycle = '{64'h0};
    endfunction

    function void add_point(int k, logic [63:0] count);
      foreach (point_k[i])
        if (point_k[i] == k) begin
          point_mcycle[i] = count;
          return;
        end
      point_k.push_back(k);
      point_mcycle.push_back(count);
    endfunction

    function int point_index(int k);
      foreach (point_k[i]) if (point_k[i] == k) return i;
      return -1;
    endfunction

    function void port_error(string text);
      port_errors.push_back($sformatf("core %0d %s: %s", index, core_state_name(state), text));
    endfunction

    function bit fault_at(tb_fault_kind_e kind, int at, output tb_fault_t fault);
      foreach (faults[i]) begin
        if (faults[i].kind == kind && faults[i].at_op == at && !fault_done.exists(i)) begin
          fault = faults[i];
          fault_done[i] = 1;
          return 1;
        end
      end
      return 0;
    endfunction

    function int unsigned next_random();
      ready_state = ready_state ^ (ready_state << 13);
      ready_state = ready_state ^ (ready_state >> 17);
      ready_state = ready_state ^ (ready_state << 5);
      return ready_state;
    endfunction

    // Register taint follows data flow so a corrupted register surfaces later
    function logic [63:0] source_taint(tb_op_t op);
      logic [63:0] mask;
      mask = '0;
      if (op.rs1 >= 0) mask |= taint[op.rs1];
      if (op.rs2 >= 0) mask |= taint[op.rs2];
      return mask;
    endfunction

    function tb_ret_t finish_record(tb_op_t op, logic [63:0] value, bit has_value);
      tb_ret_t rec;
      tb_fault_t fault;
      int slot;
      rec = op.rec;
      if (has_value) rec.rd_value = value;

      // Counter reads return the core's own counters
      if (op.counter == CsrMinstret) rec.rd_value = minstret & cfg.xmask();
      if (op.counter == CsrMcycle) begin
        rec.rd_value = mcycle & cfg.xmask();
        if (fault_done.size() == 0 && !map.counter_value.exists(op_index))
          map.counter_value[op_index] = rec.rd_value;
      end
      if (rec.rd_valid) begin
        slot = rec.rd_fp ? 32 + int'(rec.rd_idx) : int'(rec.rd_idx);
        if (op.mem == MEM_LOAD || op.kind == OP_USE) taint[slot] = '0;
        else taint[slot] = source_taint(op) & cfg.xmask();
        rec.rd_value = rec.rd_value ^ taint[slot];
      end
      if (rec.csr_valid && !rec.trap_valid && op.rs1 >= 0) rec.csr_value ^= taint[op.rs1];
      if (fault_at(FLT_FLIP_WB, op_index, fault)) rec.rd_value[fault.bit_index] ^= 1'b1;
      if (fault_at(FLT_FLIP_PC, op_index, fault)) rec.pc[fault.bit_index] ^= 1'b1;
      if (!rec.trap_valid) minstret++;
      return rec;
    endfunction

    function void push_write(tb_op_t op);
      tb_ax_t request;
      tb_w_t data;
      tb_fault_t fault;
      tb_op_t shaped;
      shaped = op;
      if (op.rs2 >= 0) shaped.data = op.data ^ taint[op.rs2];
      request = make_ax(cfg, shaped);
      data = make_w(cfg, shaped);
      if (op.rs1 >= 0 && taint[op.rs1] != 0) request.addr ^= 40'(taint[op.rs1]) & 40'hFF8;
      if (fault_at(FLT_WRONG_ADDR, op_index, fault)) request.addr[fault.bit_index] ^= 1'b1;
      if (fault_at(FLT_FLIP_W, op_index, fault)) data.data[fault.bit_index] ^= 1'b1;
      if (fault_at(FLT_LATE_W, op_index, fault)) begin
        w_late_index = w_queue.size();
        w_late_left  = fault.delay;
      end
      aw_queue.push_back(request);
      w_queue.push_back(data);
      write_words.push_back(op.addr & ~64'(cfg.xlen / 8 - 1));
    endfunction

    function void push_read(tb_op_t op, int fill_op);
      tb_ax_t request;
      tb_read_t pending;
      tb_fault_t fault;
      request = make_ax(cfg, op);
      if (op.rs1 >= 0 && taint[op.rs1] != 0) request.addr ^= 40'(taint[op.rs1]) & 40'hFF8;
      if (fault_at(FLT_WRONG_ADDR, op_index, fault)) request.addr[fault.bit_index] ^= 1'b1;
      ar_queue.push_back(request);
      pending.fill_op = fill_op;
      pending.refill = fill_op >= 0 && fill_op != op_index;
      pending.beats_left = int'(request.len) + 1;
      reads[int'(request.id)].push_back(pending);
      reads_open++;
    endfunction

    function bit fill_in_flight(int fill_op);
      foreach (reads[id]) foreach (reads[id][k]) if (reads[id][k].fill_op == fill_op) return 1;
      return 0;
    endfunction

    // A read is issued only once the address and data of every older write
    // have been accepted
    function bit writes_unaccepted();
      return aw_queue.size() != 0 || w_queue.size() != 0;
    endfunction

    function bit word_pending(logic [63:0] addr);
      logic [63:0] word;
      word = addr & ~64'(cfg.xlen / 8 - 1);
      foreach (write_words[i]) if (write_words[i] == word) return 1;
      return 0;
    endfunction

    function void take_beat(tb_core_in_t in);
      int id;
      id = int'(in.r_id);
      if (!reads.exists(id) || reads[id].size() == 0) begin
        stray_beats++;
        return;
      end
      reads[id][0].beats.push_back(in.r_data);
      reads[id][0].beats_left--;
      if (reads[id][0].beats_left == 0 || in.r_last) begin
        tb_read_t done_read;
        done_read = reads[id].pop_front();
        reads_open--;
        if (done_read.fill_op >= 0) begin
          fill_data[done_read.fill_op]  = done_read.beats;
          fill_ready[done_read.fill_op] = 1;
        end else if (done_read.fill_op == AheadLoad) begin
          ahead_done = 1;
          fill_data[AheadLoad] = done_read.beats;
        end else begin
          load_done = 1;
          fill_data[-1] = done_read.beats;
        end
      end
    endfunction

    // The next operation's load, when it is a normal load whose address
    // does not come from the device load's result
    function void issue_ahead(tb_op_t device);
      tb_op_t next;
      tb_ax_t request;
      tb_read_t pending;
      if (ahead_issued || state != CORE_RUN || op_index + 1 >= prog.ops.size()) return;
      next = prog.ops[op_index+1];
      if (next.kind != OP_REC || next.mem != MEM_LOAD || is_device(next.addr)) return;
      if (device.rec.rd_valid && !device.rec.rd_fp && next.rs1 == int'(device.rec.rd_idx)) return;
      if (reads_open >= int'(cfg.outstanding) || writes_unaccepted() || word_pending(next.addr)) return;
      request = make_ax(cfg, next);
      if (next.rs1 >= 0 && taint[next.rs1] != 0) request.addr ^= 40'(taint[next.rs1]) & 40'hFF8;
      ar_queue.push_back(request);
      pending.fill_op = AheadLoad;
      pending.refill = 0;
      pending.beats_left = int'(request.len) + 1;
      reads[int'(request.id)].push_back(pending);
      reads_open++;
      ahead_issued = 1;
      ahead_done = 0;
      ahead_loads++;
    endfunction

    // The device load has retired, so the load behind it becomes the
    // current one
    function void take_ahead();
      ahead_issued = 0;
      load_issued = 1;
      load_done = ahead_done;
      if (ahead_done) begin
        fill_data[-1] = fill_data[AheadLoad];
        fill_data.delete(AheadLoad);
      end else begin
        foreach (reads[id]) foreach (reads[id][k]) if (reads[id][k].fill_op == AheadLoad) reads[id][k].fill_op = -1;
      end
      ahead_done = 0;
    endfunction

    // One retire of the current operation, or nothing; returns retired count
    function int step_op(int lane);
      tb_op_t op;
      tb_fault_t fault;
      if (op_index >= prog.ops.size()) return 0;
      op = prog.ops[op_index];

      if (fault_at(FLT_HANG, op_index, fault)) begin
        hung = 1;
        hang_pending = aw_queue.size() > 0 || w_queue.size() > 0 || ar_queue.size() > 0;
        return 0;
      end
      if (fault_at(FLT_CORRUPT_REG, op_index, fault))
        taint[fault.reg_index][fault.bit_index] ^= 1'b1;
      if (fault_at(FLT_LATE, op_index, fault)) begin
        stall = fault.delay;
        return 0;
      end

      case (op.kind)
        OP_STALL: begin
          if (fault_at(FLT_SLOW_RREADY, op_index, fault)) begin
            r_hold_wait   = 1;
            r_hold_cycles = fault.delay;
          end
          if (fault_at(FLT_SLOW_BREADY, op_index, fault)) begin
            b_hold_wait   = 1;
            b_hold_cycles = fault.delay;
          end
          if (fault_at(FLT_RUN_AHEAD, op_index, fault)) begin
            op_index++;
            return 0;
          end
          if (fault_at(FLT_SPURIOUS_AR, op_index, fault)) begin
            tb_op_t extra;
            extra = op_blank();
            extra.addr = LoadBase;
            extra.size = cfg.xlen / 8;
            extra.id = 0;
            ar_queue.push_back(make_ax(cfg, extra));
          end
          if (fault_at(FLT_SPURIOUS_AW, op_index, fault)) begin
            tb_op_t extra;
            extra = op_blank();
            extra.mem = MEM_STORE;
            extra.addr = StoreBase;
            extra.size = cfg.xlen / 8;
            extra.id = 0;
            aw_queue.push_back(make_ax(cfg, extra));
          end
          if (fault_at(FLT_SPURIOUS_W, op_index, fault)) begin
            tb_op_t extra;
            extra = op_blank();
            extra.mem = MEM_STORE;
            extra.addr = StoreBase;
            extra.size = cfg.xlen / 8;
            w_queue.push_back(make_w(cfg, extra));
          end
          if (fault_at(FLT_SPURIOUS_IACK, op_index, fault)) iack_burst = fault.delay;
          if (fault_at(FLT_SPURIOUS_RET, op_index, fault)) begin
            ret[lane] = '0;
            ret[lane].valid = 1'b1;
            ret[lane].pc = 64'hDEAD_0000 & cfg.xmask();
            stall = op.cycles;
            op_index++;
            return 1;
          end
          stall = op.cycles;
          op_index++;
          return 0;
        end

        OP_END: begin
          if (aw_queue.size() == 0 && w_queue.size() == 0) done = 1;
          return 0;
        end

        OP_FILL: begin
          if (lane != 0 || reads_open >= int'(cfg.outstanding) || writes_unaccepted()) return 0;
          push_read(op, op_index);
          op_index++;
          return 0;
        end

        // The L1 keeps a line until an invalidate or reset; a use of a line
        // that is gone fetches it again
        OP_USE: begin
          if (!fill_ready.exists(op.fill)) begin
            if (lane == 0 && state == CORE_RUN && !fill_in_flight(op.fill) &&
                reads_open < int'(cfg.outstanding) && !writes_unaccepted()) begin
              push_read(prog.ops[op.fill], op.fill);
              refills++;
            end
            return 0;
          end
          ret[lane] = finish_record(op, fold_line(cfg, fill_data[op.fill]), 1);
          op_index++;
          return 1;
        end

        OP_IRQ: begin
          if (lane != 0 || !(irq_armed || cfg.irq_level) || !cur_irq) return 0;
          if (fault_at(FLT_SKIP_IRQ, op_index, fault)) begin
            irq_armed = 0;
            op_index  = (op.skip_to > 0) ? op.skip_to : op_index + 1;
            return 0;
          end
          ret[lane]  = finish_record(op, 0, 0);
          iack_valid = 1;
          iack_cause = 5'(op.rec.trap_cause[4:0]);
          if (fault_at(FLT_FLIP_IACK, op_index, fault)) iack_cause[fault.bit_index] ^= 1'b1;
          irq_armed  = 0;
          op_index++;
          return 1;
        end

        default: begin
          if (op.mem == MEM_STORE) begin
            if (lane != 0) return 0;
            if (write_words.size() >= int'(cfg.outstanding) || aw_queue.size() >= 2) return 0;
            push_write(op);
            ret[lane] = finish_record(op, 0, 0);
            op_index++;
            return 1;
          end
          if (op.mem == MEM_LOAD) begin
            if (lane != 0) return 0;
            if (!load_issued) begin
              if (state != CORE_RUN) return 0;
              if (reads_open >= int'(cfg.outstanding)) return 0;
              if (writes_unaccepted()) return 0;
              if (word_pending(op.addr)) return 0;
              push_read(op, -1);
              load_issued = 1;
              load_done   = 0;
              return 0;
            end
            if (!load_done) begin
              if (cfg.load_behind_device && is_device(op.addr)) issue_ahead(op);
              return 0;
            end
            ret[lane] = finish_record(op, load_value(cfg, op, fill_data[-1][0]), 1);
            fill_data.delete(-1);
            load_issued = 0;
            load_done   = 0;
            op_index++;
            if (ahead_issued) take_ahead();
            return 1;
          end
          ret[lane] = finish_record(op, 0, 0);
          op_index++;
          return 1;
        end
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // State port
    // ------------------------------------------------------------------------

    // Halt: reads not yet accepted are abandoned, retired stores keep their
    // writes presented until accepted
    function void begin_halt();
      state = CORE_HALTING;
      halts++;
      ack_wait = 0;
      if (aw_queue.size() > 0) store_waiting_at_halt = 1;
      while (ar_queue.size() > 0) begin
        tb_ax_t request;
        int id;
        request = ar_queue.pop_back();
        id = int'(request.id);
        if (reads.exists(id) && reads[id].size() > 0) begin
          tb_read_t dropped;
          dropped = reads[id].pop_back();
          reads_open--;
          if (dropped.fill_op == AheadLoad) ahead_issued = 0;
          if (dropped.fill_op >= 0 && !dropped.refill) begin
            abandoned_fill.push_front(dropped.fill_op);
            abandoned_at.push_front(op_index);
          end
        end
      end
      if (load_issued && !load_done) begin
        bit pending;
        pending = 0;
        foreach (reads[id]) foreach (reads[id][k]) if (reads[id][k].fill_op == -1) pending = 1;
        if (!pending) load_issued = 0;
      end
    endfunction

    // An accepted request completes and its instruction retires
    function bit halting_may_retire();
      tb_op_t op;
      if (hung || stall > 0 || op_index >= prog.ops.size()) return 0;
      op = prog.ops[op_index];
      if (op.kind == OP_REC && op.mem == MEM_LOAD) return load_issued;
      if (op.kind == OP_USE) return !fill_ready.exists(op.fill) && fill_in_flight(op.fill);
      return 0;
    endfunction

    function void check_acknowledge();
      if (hung || never_ack || halting_may_retire()) return;
      if (aw_queue.size() != 0 || w_queue.size() != 0 || write_words.size() != 0) return;
      if (reads_open != 0) return;
      if (ack_wait < ack_delay) begin
        ack_wait++;
        return;
      end
      state = CORE_HALTED;
      halted = 1;
      halt_k = map.next_record(op_index);
      halt_mcycle = mcycle;
      resume_pc = map.pc_at(halt_k);
      if (resume_pc_flip >= 0) resume_pc[resume_pc_flip] ^= 1'b1;
      resume_priv = map.priv_at(halt_k);
      add_point(halt_k, halt_mcycle & cfg.xmask());
      written.clear();
    endfunction

    function void take_write(tb_core_in_t in);
      string error;
      error = written.write(cfg, in.sw_target, in.sw_index, in.sw_value, in.sw_priv);
      if (error != "") port_error(error);
    endfunction

    function void start_invalidate();
      if (inv_left > 0) port_error("invalidate while the previous one runs");
      invalidates++;
      fill_data.delete();
      fill_ready.delete();
      inv_left = 1 + int'(next_inv_delay());
    endfunction

    // Completion delay of an invalidate, 1 to 128 cycles, alike in every core
    function int unsigned next_inv_delay();
      logic [31:0] hash;
      hash = (cfg.seed + invalidates) * 32'h9E37_79B1;
      hash = hash ^ (hash >> 13);
      return hash % 128;
    endfunction

    function void step_invalidate();
      inv_done = 0;
      if (inv_left > 0) begin
        inv_left--;
        if (inv_left == 0) inv_done = 1;
      end
    endfunction

    // Written state against the trace at the boundary it names. A core
    // that halted without a fault must also have halted at that boundary.
    function bit check_written(bit complete, output int k);
      tb_arch expected;
      logic [11:0] csrs[$];
      logic [63:0] minstret_seen;
      bit ok;
      ok = 1;
      minstret_seen = written.minstret_set ? written.minstret : minstret;
      k = map.find(written.pc_set ? written.pc : resume_pc, minstret_seen);
      if (complete) begin
        string missing;
        missing = "";
        for (int r = 1; r < 32; r++) if (!written.x_set[r]) missing = {missing, $sformatf(" x%0d", r)};
        if (cfg.has_fp) for (int r = 0; r < 32; r++) if (!written.f_set[r]) missing = {missing, $sformatf(" f%0d", r)};
        restored_csrs(cfg, csrs);
        foreach (csrs[i]) if (!written.csr.exists(csrs[i])) missing = {missing, $sformatf(" csr %h", csrs[i])};
        if (!written.mcycle_set) missing = {missing, " mcycle"};
        if (!written.minstret_set) missing = {missing, " minstret"};
        if (!written.pc_set) missing = {missing, " PC"};
        if (missing != "") begin
          port_error({"released without", missing});
          ok = 0;
        end
      end
      if (k < 0) begin
        port_error($sformatf("written PC %h with minstret %0d is no retire boundary of the trace",
                             written.pc, minstret_seen));
        return 0;
      end
      for (int j = 0; j < k; j++)
        if (!map.value_known(map.rec_op[j])) begin
          port_error($sformatf("mcycle read at op %0d before the boundary has no value", map.rec_op[j]));
          return 0;
        end
      expected = map.state_at(k);
      if (written.x_set[0] && written.x[0] != 0)
        port_error($sformatf("x0 written with %h", written.x[0]));
      for (int r = 1; r < 32; r++)
        if (written.x_set[r] && written.x[r] != expected.x[r]) begin
          port_error($sformatf("x%0d written %h, trace has %h at record %0d", r, written.x[r],
                               expected.x[r], k));
          ok = 0;
        end
      for (int r = 0; r < 32; r++)
        if (written.f_set[r] && written.f[r] != expected.f[r]) begin
          port_error($sformatf("f%0d written %h, trace has %h at record %0d", r, written.f[r],
                               expected.f[r], k));
          ok = 0;
        end
      restored_csrs(cfg, csrs);
      foreach (csrs[i])
        if (written.csr.exists(csrs[i]) && written.csr[csrs[i]] != expected.csr_value(csrs[i])) begin
          port_error($sformatf("CSR %h written %h, trace has %h at record %0d", csrs[i],
                               written.csr[csrs[i]], expected.csr_value(csrs[i]), k));
          ok = 0;
        end
      if (written.pc_set && written.priv != expected.priv) begin
        port_error($sformatf("privilege written %0d, trace has %0d at record %0d", written.priv,
                             expected.priv, k));
        ok = 0;
      end
      // A core without a fault is restored at its halt boundary (resynchronization,
      // close, rejoin) or, by a rollback, at an earlier boundary it stood at.
      // Only a core left out of the vote, such as the dropped core at a
      // rejoin, may be restored ahead of where it stood.
      if (reset_k >= 0 && fault_done.size() == 0 && !left_behind) begin
        int point;
        point = point_index(k);
        if (k > reset_k) begin
          port_error($sformatf("restored at record %0d, ahead of record %0d where the core stood",
                               k, reset_k));
          ok = 0;
        end else if (point < 0) begin
          port_error($sformatf("restored at record %0d, no halt boundary or restore point of the core up to record %0d",
                               k, reset_k));
          ok = 0;
        end else if (written.mcycle_set && written.mcycle != point_mcycle[point]) begin
          mcycle_errors.push_back($sformatf("core %0d mcycle written %0d at record %0d, the core held %0d there",
                                            index, written.mcycle, k, point_mcycle[point]));
        end
      end
      return ok;
    endfunction

    // Continue the replay from boundary k with the written state
    function void restart_at(int k);
      drop_micro();
      op_index = map.resume_op(k);
      foreach (taint[i]) taint[i] = '0;
      if (written.mcycle_set) mcycle = written.mcycle;
      if (written.minstret_set) minstret = written.minstret;
      add_point(k, mcycle & cfg.xmask());
      done = 0;
      irq_armed = 1;
      ready_state = (cfg.seed + 32'(minstret)) * 32'h2545_F491 + 1;
      restores++;
      restore_k = k;
    endfunction

    function void release_from_reset();
      int k;
      if (state == CORE_HELD) begin
        if (ran) port_error("released from reset with no state written");
        state = CORE_RUN;
        ran = 1;
        return;
      end
      void'(check_written(1, k));
      if (k < 0) k = 0;
      restart_at(k);
      state = CORE_RUN;
      halt_k = -1;
      reset_k = -1;
      left_behind = 0;
      ran = 1;
    endfunction

    // A resume restarts at the PC last written, or where the core halted
    function void resume_from_halt();
      int k;
      halted = 0;
      reset_k = halt_k;
      if (written.writes > 0) void'(check_written(0, k));
      if (written.pc_set && k >= 0) restart_at(k);
      state = CORE_RUN;
      halt_k = -1;
      reset_k = -1;
    endfunction

    // ------------------------------------------------------------------------
    // Clocking
    // ------------------------------------------------------------------------

    // Held in reset: microarchitectural state is dropped and only the state
    // port is served
    function void held(tb_core_in_t in);
      if (ran && state != CORE_HELD && state != CORE_HELD_STATE) begin
        drop_micro();
        written.clear();
        state = CORE_HELD;
        reset_k = halted ? halt_k : map.next_record(op_index);
        halt_k = (halted && fault_done.size() == 0) ? halt_k : -1;
      end
      halted = 0;
      ret[0] = '0;
      ret[1] = '0;
      iack_valid = 0;
      aw_valid = 0;
      w_valid = 0;
      ar_valid = 0;
      r_ready = 0;
      b_ready = 0;
      if (in.halt) port_error("halt while held in reset");
      if (in.resume) port_error("resume while held in reset");
      step_invalidate();
      if (in.inv) start_invalidate();
      if (in.sw_valid) begin
        take_write(in);
        state = CORE_HELD_STATE;
      end
    endfunction

    function void tick(tb_core_in_t in);
      if (state == CORE_HELD || state == CORE_HELD_STATE) release_from_reset();

      // Counters stop while halted
      if (!halted) mcycle++;

      // Handshakes of the previous cycle
      if (aw_valid && in.aw_ready) void'(aw_queue.pop_front());
      if (w_valid && in.w_ready) begin
        void'(w_queue.pop_front());
        if (w_late_index >= 0) w_late_index--;
      end
      if (ar_valid && in.ar_ready) void'(ar_queue.pop_front());
      if (in.r_valid && r_ready) take_beat(in);
      if (in.b_valid && b_ready && write_words.size() > 0) void'(write_words.pop_front());
      cur_irq = in.irq;
      if (!in.irq) irq_armed = 1;

      // State-port commands
      step_invalidate();
      if (in.halt) begin
        if (state == CORE_RUN) begin_halt();
        else port_error("halt not accepted");
      end
      if (in.resume) begin
        if (state == CORE_HALTED) resume_from_halt();
        else port_error("resume not accepted");
      end
      if (in.sw_valid) begin
        if (state == CORE_HALTED) take_write(in);
        else port_error("state write not accepted");
      end
      if (in.inv) begin
        if (state == CORE_HALTED) start_invalidate();
        else port_error("invalidate not accepted");
      end

      ret[0] = '0;
      ret[1] = '0;
      iack_valid = 0;

      // Program
      if (state == CORE_RUN && !hung && !done) begin
        if (stall > 0) begin
          stall--;
        end else begin
          int count;
          int issued_from;
          tb_op_t first;
          first = (op_index < prog.ops.size()) ? prog.ops[op_index] : op_blank();
          issued_from = op_index;
          count = step_op(0);
          if (cfg.fill_beside_retire && first.kind == OP_FILL && op_index != issued_from &&
              op_index < prog.ops.size()) begin
            first = prog.ops[op_index];
            count = step_op(0);
          end
          if (count == 1 && first.pair && cfg.lanes > 1 && stall == 0) void'(step_op(1));
        end
      end else if (state == CORE_HALTING && halting_may_retire()) begin
        void'(step_op(0));
      end

      // Acknowledges of a burst, one per cycle with no trap record
      if (iack_burst > 0 && state == CORE_RUN && !iack_valid) begin
        iack_valid = 1;
        iack_cause = 5'(TimerCause);
        iack_burst--;
      end

      // The acknowledge rises in the cycle after the last retire at the
      // earliest. A retire in the cycle of its rise would advance minstret
      // while the core reports itself halted.
      if (state == CORE_HALTING && !ret[0].valid) check_acknowledge();

      // Outputs
      aw_valid = !hung && aw_queue.size() > 0;
      if (aw_valid) aw = aw_queue[0];
      w_valid = !hung && w_queue.size() > 0;
      if (w_late_index == 0 && w_late_left > 0) begin
        w_valid = 0;
        w_late_left--;
      end
      if (w_valid) w = w_queue[0];
      ar_valid = !hung && ar_queue.size() > 0;
      if (ar_valid) ar = ar_queue[0];

      // Response readies follow a sequence seeded alike in every core
      begin
        int unsigned draw;
        draw = next_random();
        r_ready = (draw % 100) >= cfg.core_ready_off;
        b_ready = ((draw >> 8) % 100) >= cfg.core_ready_off;
        if (cfg.rready_hold > 0 && (own_cycle % 97) < cfg.rready_hold) r_ready = 0;
      end

      // Response hold faults. The ready falls at the command so the first
      // beat shown afterwards is refused, and the hold is counted from it.
      if (r_hold_wait && in.r_valid) begin
        r_hold_wait = 0;
        r_hold_left = r_hold_cycles;
      end
      if (r_hold_wait || r_hold_left > 0) r_ready = 0;
      if (r_hold_left > 0) r_hold_left--;
      if (b_hold_wait && in.b_valid) begin
        b_hold_wait = 0;
        b_hold_left = b_hold_cycles;
      end
      if (b_hold_wait || b_hold_left > 0) b_ready = 0;
      if (b_hold_left > 0) b_hold_left--;
      own_cycle++;
    endfunction
  endclass

  // ==========================================================================
  // Reference model
  // ==========================================================================

  class tb_model;
    tb_cfg            cfg;
    tb_program        prog;
    tb_fault_t        faults             [$];

    // Fault-free voted streams
    tb_ret_t          exp_ret            [$];
    int               exp_lane           [$];
    int               exp_ret_op         [$];
    tb_ax_t           exp_aw             [$];
    int               exp_aw_op          [$];
    tb_w_t            exp_w              [$];
    tb_ax_t           exp_ar             [$];
    int               exp_ar_op          [$];
    int               exp_ar_fill        [$];
    logic       [4:0] exp_iack           [$];

    // Classifier prediction
    bit               safe_expected;
    int               faulty             [$];
    int               excluded           [$];
    int               min_records;
    int               drop_record;
    int               drop_count;
    int               drop_aw;
    bit               w_check_limit;
    int               w_limit;
    opk_fault_e       code_kinds         [$];
    opk_lane_e        code_lanes         [$];
    int               code_core;
    int               code_bit;
    bit               transient_expected;

    // Two faults decided in one slot cycle, and the lanes a common cause may name
    bit               same_slot;
    opk_lane_e        common_lanes       [$];
    int               decision_lane;
    int               common_lane;
    int               no_majority_bit;

    // Counter and bucket prediction
    bit               counters_known;
    bit               counter_exact;
    int               exp_counter        [NumCores][NumLanes];
    bit               counter_lane_ok    [NumLanes];
    bit               counter_from_codes [NumCores];
    logic      [31:0] status_must;
    logic      [31:0] status_may;
    int unsigned      exp_lost;

    // Deciding slot of the first fault: every lane that disagrees there and
    // the lowest differing bit of each (-1 where the kind carries none)
    bit               charge_known;
    opk_fault_e       charge_kind;
    opk_lane_e        charge_lanes       [$];
    int               charge_bits        [$];

    function new(tb_cfg cfg_in, tb_program prog_in);
      cfg  = cfg_in;
      prog = prog_in;
    endfunction

    // Voted streams of fault-free cores in program order
    function void build_streams();
      int lane;
      lane = 0;
      exp_ret.delete();
      exp_lane.delete();
      exp_ret_op.delete();
      exp_aw.delete();
      exp_aw_op.delete();
      exp_w.delete();
      exp_ar.delete();
      exp_ar_op.delete();
      exp_ar_fill.delete();
      exp_iack.delete();
      foreach (prog.ops[i]) begin
        tb_op_t op;
        op = prog.ops[i];
        if (op.kind == OP_FILL) begin
          push_ar(i, i);
          continue;
        end
        if (op.kind == OP_STALL || op.kind == OP_END) continue;
        if (op.mem == MEM_STORE) begin
          exp_aw.push_back(make_ax(cfg, op));
          exp_aw_op.push_back(i);
          exp_w.push_back(make_w(cfg, op));
        end
        if (op.mem == MEM_LOAD) push_ar(i, -1);
        if (op.kind == OP_IRQ) exp_iack.push_back(5'(op.rec.trap_cause[4:0]));
        exp_ret.push_back(op.rec);
        exp_lane.push_back(lane);
        exp_ret_op.push_back(i);
        lane = (op.pair && cfg.lanes > 1 && lane == 0) ? 1 : 0;
      end
    endfunction

    // Read issued at op at_op, for the line of fill op fill (-1 for a load)
    function void push_ar(int at_op, int fill);
      exp_ar.push_back(make_ax(cfg, prog.ops[(fill >= 0) ? fill : at_op]));
      exp_ar_op.push_back(at_op);
      exp_ar_fill.push_back(fill);
    endfunction

    function int record_of_op(int op_index);
      foreach (exp_ret_op[i]) if (exp_ret_op[i] >= op_index) return i;
      return exp_ret_op.size();
    endfunction

    function opk_lane_e record_lane(int record);
      return (exp_lane[record] == 1) ? OPK_LANE_RET1 : OPK_LANE_RET0;
    endfunction

    // Lane record bit of a register value bit, field order from trap_cause up
    function int wb_bit(int value_bit);
      return int'(TrapCauseW) + 1 + int'(cfg.xlen) + int'(CsrAddrW) + 1 + value_bit;
    endfunction

    function int pc_bit(int address_bit);
      return wb_bit(int'(cfg.xlen)) + int'(RegIdxW) + 2 + address_bit;
    endfunction

    // Address bit above the attribute fields of the AW and AR record
    function int ax_bit(int addr_bit);
      return int'(AxiQosW + AxiProtW + AxiCacheW + 1 + 2 + AxiSizeW + AxiLenW) + addr_bit;
    endfunction

    // Lane record bit of a value fault
    function int value_bit(tb_fault_t fault);
      case (fault.kind)
        FLT_FLIP_W: return int'(cfg.bus_bytes) + 1 + fault.bit_index;
        FLT_FLIP_IACK: return fault.bit_index;
        FLT_WRONG_ADDR: return ax_bit(fault.bit_index);
        FLT_FLIP_PC: return pc_bit(fault.bit_index);
        default: return wb_bit(fault.bit_index);
      endcase
    endfunction

    // Lane charged by a value fault
    function opk_lane_e value_lane(tb_fault_t fault);
      case (fault.kind)
        FLT_FLIP_W: return OPK_LANE_W;
        FLT_FLIP_IACK: return OPK_LANE_IACK;
        FLT_WRONG_ADDR:
        return (prog.ops[fault.at_op].mem == MEM_STORE) ? OPK_LANE_AW : OPK_LANE_AR;
        default: return record_lane(record_of_op(fault.at_op));
      endcase
    endfunction

    // Lane record in the field order of the vote, trap_cause at bit 0
    function logic [219:0] pack_ret(tb_ret_t rec);
      logic [219:0] bits;
      int at;
      bits = '0;
      at = 0;
      bits |= 220'(rec.trap_cause) << at;
      at += int'(TrapCauseW);
      bits |= 220'(rec.trap_valid) << at;
      at += 1;
      bits |= 220'(rec.csr_value & cfg.xmask()) << at;
      at += int'(cfg.xlen);
      bits |= 220'(rec.csr_addr) << at;
      at += int'(CsrAddrW);
      bits |= 220'(rec.csr_valid) << at;
      at += 1;
      bits |= 220'(rec.rd_value & cfg.xmask()) << at;
      at += int'(cfg.xlen);
      bits |= 220'(rec.rd_idx) << at;
      at += int'(RegIdxW);
      bits |= 220'(rec.rd_fp) << at;
      at += 1;
      bits |= 220'(rec.rd_valid) << at;
      at += 1;
      bits |= 220'(rec.pc & cfg.xmask()) << at;
      at += int'(cfg.xlen);
      bits |= 220'(rec.valid) << at;
      return bits;
    endfunction

    function int lowest_difference(tb_ret_t a, tb_ret_t b);
      logic [219:0] diff;
      diff = pack_ret(a) ^ pack_ret(b);
      for (int i = 0; i < 220; i++) if (diff[i]) return i;
      return -1;
    endfunction

    function void add_charge(opk_lane_e lane, int first_bit);
      charge_lanes.push_back(lane);
      charge_bits.push_back(first_bit);
    endfunction

    // Skipped interrupt: the skipping core retires the first record after
    // the handler one cycle late in its own time, well inside the window,
    // where the others retire the trap record alone in lane 0. Its
    // acknowledge copy is missing too, but that window ends after the
    // retire slot has removed it from the vote.
    function void skip_charges(tb_fault_t fault);
      int next;
      tb_ret_t trap;
      next = (prog.ops[fault.at_op].skip_to > 0) ? prog.ops[fault.at_op].skip_to : fault.at_op + 1;
      trap = prog.ops[fault.at_op].rec;
      charge_known = 1;
      charge_kind = OPK_FAULT_VALUE;
      add_charge(OPK_LANE_RET0, lowest_difference(trap, prog.ops[next].rec));
      if (cfg.lanes > 1 && prog.ops[next].pair)
        add_charge(OPK_LANE_RET1, lowest_difference('0, prog.ops[next + 1].rec));
    endfunction

    // Retire record of an operation under register taint, as the core
    // engine forms it; updates the taint of the destination
    function tb_ret_t taint_record(tb_op_t op, ref logic [63:0] taint[64]);
      tb_ret_t rec;
      logic [63:0] source;
      int slot;
      rec = op.rec;
      source = '0;
      if (op.rs1 >= 0) source |= taint[op.rs1];
      if (op.rs2 >= 0) source |= taint[op.rs2];
      if (rec.rd_valid) begin
        slot = rec.rd_fp ? 32 + int'(rec.rd_idx) : int'(rec.rd_idx);
        if (op.mem == MEM_LOAD || op.kind == OP_USE) taint[slot] = '0;
        else taint[slot] = source & cfg.xmask();
        rec.rd_value = rec.rd_value ^ taint[slot];
      end
      if (rec.csr_valid && !rec.trap_valid && op.rs1 >= 0) rec.csr_value ^= taint[op.rs1];
      return rec;
    endfunction

    // Corrupted register. When the first difference in program order is a
    // retire record, its slot decides, because every bus copy of a later
    // operation leaves the core after that record. A load or store that
    // differs first is left open: its bus copy and the next differing record
    // race on different lanes.
    function void corrupt_charges(tb_fault_t fault);
      logic [63:0] taint[64];
      foreach (taint[i]) taint[i] = '0;
      taint[fault.reg_index][fault.bit_index] ^= 1'b1;
      for (int i = fault.at_op; i < prog.ops.size(); i++) begin
        tb_op_t op;
        tb_ret_t rec;
        op = prog.ops[i];
        if (!(op.kind inside {OP_REC, OP_USE, OP_IRQ})) continue;
        if (op.mem != MEM_NONE) begin
          tb_op_t shaped;
          shaped = op;
          if (op.rs2 >= 0) shaped.data = op.data ^ taint[op.rs2];
          if (op.rs1 >= 0 && (taint[op.rs1] & 64'hFF8) != 0) return;
          if (op.mem == MEM_STORE && make_w(cfg, shaped) != make_w(cfg, op)) return;
        end
        rec = taint_record(op, taint);
        if (lowest_difference(rec, op.rec) < 0) continue;

        // First differing record, and its partner in lane 1
        charge_known = 1;
        add_charge(record_lane(record_of_op(i)), lowest_difference(rec, op.rec));
        if (record_lane(record_of_op(i)) == OPK_LANE_RET0 && op.pair && cfg.lanes > 1 &&
            i + 1 < prog.ops.size()) begin
          rec = taint_record(prog.ops[i + 1], taint);
          if (lowest_difference(rec, prog.ops[i + 1].rec) >= 0)
            add_charge(OPK_LANE_RET1, lowest_difference(rec, prog.ops[i + 1].rec));
        end
        return;
      end
    endfunction

    // Run ahead over a stall. A bus lane charges a core whose count leads the
    // others by the slot depth, and the core gets at most the ready limit
    // plus its offset of transfers ahead. The retire stream charges the group
    // that would fall the slot depth past the oldest open slot. A run of
    // stores or line fills, one per cycle, that reaches the slot depth on its
    // bus lanes first charges them in one cycle, the stores on AW and W. A
    // run that the ready stops short of the slot depth is not predicted
    // here, and no test commands one.
    function void ahead_charges(tb_fault_t fault);
      int groups;
      int stores;
      int fills;
      int reach;
      reach = BusReadyLimit + fault.core * int'(cfg.stagger);
      if (reach > int'(cfg.outstanding)) reach = int'(cfg.outstanding);
      groups = 0;
      stores = 0;
      fills = 0;
      for (int i = fault.at_op + 1; i < prog.ops.size(); i++) begin
        tb_op_t op;
        op = prog.ops[i];
        if (op.kind == OP_FILL && stores == 0 && groups == 0) fills++;
        else if (op.kind == OP_REC && op.mem == MEM_STORE && fills == 0 && groups == stores) begin
          stores++;
          groups++;
        end else break;
        if (stores >= SlotDepth || fills >= SlotDepth) break;
      end
      if (stores >= SlotDepth && reach >= SlotDepth) begin
        add_charge(OPK_LANE_AW, -1);
        add_charge(OPK_LANE_W, -1);
      end else if (fills >= SlotDepth && reach >= SlotDepth) begin
        add_charge(OPK_LANE_AR, -1);
      end else begin
        add_charge(OPK_LANE_RET0, -1);
      end
    endfunction

    // Lanes of the deciding slot of one fault. A hang is settled at the end
    // of the run (hang_settle), because it depends on what the hung core
    // still had to transfer.
    function void predict_charges(tb_fault_t fault);
      charge_known = 0;
      charge_kind = OPK_FAULT_VALUE;
      charge_lanes.delete();
      charge_bits.delete();
      case (fault.kind)
        FLT_FLIP_WB, FLT_WRONG_ADDR, FLT_FLIP_W, FLT_FLIP_PC, FLT_FLIP_IACK: begin
          charge_known = 1;
          add_charge(value_lane(fault), value_bit(fault));
        end
        FLT_RUN_AHEAD, FLT_SPURIOUS_RET, FLT_LATE: begin
          charge_known = 1;
          charge_kind = (fault.kind == FLT_RUN_AHEAD) ? OPK_FAULT_AHEAD :
                        (fault.kind == FLT_LATE) ? OPK_FAULT_LATE : OPK_FAULT_LONE;
          if (fault.kind == FLT_RUN_AHEAD) ahead_charges(fault);
          else add_charge(OPK_LANE_RET0, -1);
          // The trap record and its acknowledge leave together, so both
          // windows end in one cycle
          if (fault.kind == FLT_LATE && prog.ops[fault.at_op].kind == OP_IRQ)
            add_charge(OPK_LANE_IACK, -1);
        end
        FLT_LATE_W: begin
          charge_known = 1;
          charge_kind = OPK_FAULT_LATE;
          add_charge(OPK_LANE_W, -1);
        end
        FLT_SPURIOUS_AW, FLT_SPURIOUS_W, FLT_SPURIOUS_IACK: begin
          charge_known = 1;
          charge_kind = OPK_FAULT_LONE;
          if (fault.kind == FLT_SPURIOUS_IACK && fault.delay >= SlotDepth)
            charge_kind = OPK_FAULT_AHEAD;
          add_charge((fault.kind == FLT_SPURIOUS_AW) ? OPK_LANE_AW :
                     (fault.kind == FLT_SPURIOUS_W) ? OPK_LANE_W : OPK_LANE_IACK, -1);
        end
        FLT_SPURIOUS_AR, FLT_SLOW_RREADY, FLT_SLOW_BREADY: begin
          charge_known = 1;
          charge_kind = (fault.kind == FLT_SPURIOUS_AR) ? OPK_FAULT_LONE : OPK_FAULT_LATE;
          add_charge((fault.kind == FLT_SLOW_BREADY) ? OPK_LANE_AW : OPK_LANE_AR, -1);
        end
        FLT_SKIP_IRQ: skip_charges(fault);
        FLT_CORRUPT_REG: corrupt_charges(fault);
        default: ;
      endcase
    endfunction

    // A hang that leaves nothing untransferred is charged LATE on RET0 only:
    // the bus copies of later operations leave the other cores after the
    // record it never retires. Otherwise the first expiry among RET0 and
    // the lanes it left a request on depends on the plant's readies.
    function void hang_settle(bit pending);
      if (faults.size() == 0 || faults[0].kind != FLT_HANG || faulty.size() != 1) return;
      if (pending) return;
      charge_known = 1;
      charge_kind = OPK_FAULT_LATE;
      charge_lanes.delete();
      charge_bits.delete();
      add_charge(OPK_LANE_RET0, -1);
      code_kinds = '{OPK_FAULT_LATE};
      code_lanes = '{OPK_LANE_RET0};
      code_bit = 0;
      counter_exact = 1;
      counter_from_codes[code_core] = 0;
      exp_counter[code_core][OPK_LANE_RET0] = 1;
      status_must[OPK_FAULT_LATE] = 1'b1;
    endfunction

    function void expect_codes(tb_fault_t fault);
      code_core = fault.core;
      code_bit  = -1;
      code_kinds.delete();
      code_lanes.delete();
      case (fault.kind)
        FLT_FLIP_WB: begin
          code_kinds.push_back(OPK_FAULT_VALUE);
          code_lanes.push_back(record_lane(record_of_op(fault.at_op)));
          code_bit = wb_bit(fault.bit_index);
        end
        FLT_CORRUPT_REG, FLT_SKIP_IRQ: begin
          code_kinds.push_back(OPK_FAULT_VALUE);
          code_kinds.push_back(OPK_FAULT_LATE);
          code_kinds.push_back(OPK_FAULT_AHEAD);
          for (int l = 0; l < int'(NumLanes); l++)
          if (opk_lane_present(opk_cfg_of(cfg.build), l)) code_lanes.push_back(opk_lane_e'(l));
        end
        FLT_WRONG_ADDR: begin
          code_kinds.push_back(OPK_FAULT_VALUE);
          code_lanes.push_back(
              (prog.ops[fault.at_op].mem == MEM_STORE) ? OPK_LANE_AW : OPK_LANE_AR);
          code_bit = ax_bit(fault.bit_index);
        end
        FLT_FLIP_W: begin
          code_kinds.push_back(OPK_FAULT_VALUE);
          code_lanes.push_back(OPK_LANE_W);
          code_bit = int'(cfg.bus_bytes) + 1 + fault.bit_index;
        end
        FLT_HANG, FLT_LATE: begin
          code_kinds.push_back(OPK_FAULT_LATE);
          code_bit = 0;
          for (int l = 0; l < int'(NumLanes); l++)
          if (opk_lane_present(opk_cfg_of(cfg.build), l)) code_lanes.push_back(opk_lane_e'(l));
        end
        FLT_RUN_AHEAD: begin
          code_kinds.push_back(OPK_FAULT_AHEAD);
          code_lanes.push_back(OPK_LANE_RET0);
          code_bit = 0;
        end
        FLT_SPURIOUS_AR: begin
          code_kinds.push_back(OPK_FAULT_LONE);
          code_lanes.push_back(OPK_LANE_AR);
          code_bit = 0;
        end
        FLT_SPURIOUS_RET: begin
          code_kinds.push_back(OPK_FAULT_LONE);
          code_lanes.push_back(OPK_LANE_RET0);
          code_bit = 0;
        end
        FLT_FLIP_PC: begin
          code_kinds.push_back(OPK_FAULT_VALUE);
          code_lanes.push_back(record_lane(record_of_op(fault.at_op)));
          code_bit = pc_bit(fault.bit_index);
        end
        FLT_FLIP_IACK: begin
          code_kinds.push_back(OPK_FAULT_VALUE);
          code_lanes.push_back(OPK_LANE_IACK);
          code_bit = fault.bit_index;
        end
        FLT_SLOW_RREADY: begin
          code_kinds.push_back(OPK_FAULT_LATE);
          code_lanes.push_back(OPK_LANE_AR);
          code_bit = 0;
        end
        FLT_SLOW_BREADY: begin
          code_kinds.push_back(OPK_FAULT_LATE);
          code_lanes.push_back(OPK_LANE_AW);
          code_bit = 0;
        end
        default: ;
      endcase
    endfunction

    // Fields of decision and common-cause codes. A decision names the lane of
    // its charge where the fault charges one lane. With two faults the
    // common cause names the lane of the slot that charged two cores or had
    // no majority, whose code carries the lowest bit in which the two voting
    // copies differ. Faults on one op are charged in one cycle, and their
    // lane follows common_cause_lane.
    function void predict_code_fields();
      decision_lane = -1;
      common_lane = -1;
      no_majority_bit = -1;
      if (faults.size() == 0) return;
      if (code_lanes.size() == 1) decision_lane = int'(code_lanes[0]);
      if (faulty.size() < 2 || common_lanes.size() == 0) return;
      if (common_lanes.size() == 1) common_lane = int'(common_lanes[0]);
      if (!same_slot && faults[1].kind inside {FLT_FLIP_WB, FLT_WRONG_ADDR, FLT_FLIP_W, FLT_FLIP_PC})
        no_majority_bit = value_bit(faults[1]);
    endfunction

    // Charges of one faulty core. A core leaves the vote at its first charge
    // and is not charged again, so the lanes of the deciding slot are its
    // whole count. Where that slot is left open the lane set is all that is
    // known, and the counters are held against the codes.
    function void predict_counters();
      counters_known = (faulty.size() <= 1);
      counter_exact = 1;
      status_must = '0;
      status_may = '0;
      foreach (exp_counter[c, l]) exp_counter[c][l] = 0;
      foreach (counter_lane_ok[l]) counter_lane_ok[l] = 0;
      foreach (counter_from_codes[c]) counter_from_codes[c] = 0;
      if (faults.size() == 0) return;
      status_must[OPK_FAULT_TRANSIENT] = 1'b1;
      status_may[OPK_FAULT_TRANSIENT] = 1'b1;
      foreach (code_kinds[i]) status_may[code_kinds[i]] = 1'b1;
      if (charge_known) begin
        foreach (charge_lanes[i]) exp_counter[code_core][charge_lanes[i]] = 1;
        status_must[charge_kind] = 1'b1;
        status_may[charge_kind] = 1'b1;
      end else begin
        counter_exact = 0;
        counter_from_codes[code_core] = 1;
        foreach (code_lanes[i]) counter_lane_ok[code_lanes[i]] = 1;
      end
    endfunction

    function void clear_counters();
      foreach (exp_counter[c, l]) exp_counter[c][l] = 0;
    endfunction

    // Every fault is a value fault on one op, each on its own core
    function bit same_op_values();
      foreach (faults[i]) begin
        if (faults[i].at_op != faults[0].at_op) return 0;
        if (!(faults[i].kind inside {FLT_FLIP_WB, FLT_FLIP_W, FLT_FLIP_PC, FLT_FLIP_IACK,
                                     FLT_WRONG_ADDR}))
          return 0;
        if (faults[i].kind == FLT_WRONG_ADDR && prog.ops[faults[i].at_op].mem != MEM_LOAD) return 0;
        for (int j = 0; j < i; j++) if (faults[j].core == faults[i].core) return 0;
      end
      return 1;
    endfunction

    // Lane of a classifier COMMON_CAUSE code from the reports of one cycle:
    // the lowest lane that charged two cores or had no majority, or else
    // the lowest lane charged
    function int common_cause_lane(int charged[NumLanes], bit no_majority[NumLanes]);
      for (int l = 0; l < int'(NumLanes); l++) if (charged[l] >= 2 || no_majority[l]) return l;
      for (int l = 0; l < int'(NumLanes); l++) if (charged[l] >= 1) return l;
      return -1;
    endfunction

    // Decisions of the classifier for the injected faults
    function void predict();
      int first_op;
      int second_op;
      build_streams();
      faulty.delete();
      excluded.delete();
      safe_expected = 0;
      min_records = exp_ret.size();
      drop_record = -1;
      drop_count = 0;
      drop_aw = -1;
      w_check_limit = 0;
      w_limit = exp_w.size();
      code_core = -1;
      exp_lost = 0;
      charge_known = 0;
      charge_lanes.delete();
      charge_bits.delete();
      transient_expected = 0;
      same_slot = 0;
      common_lanes.delete();
      counters_known = 1;
      counter_exact = 1;
      status_must = '0;
      status_may = '0;
      foreach (exp_counter[c, l]) exp_counter[c][l] = 0;
      foreach (counter_lane_ok[l]) counter_lane_ok[l] = 0;
      foreach (counter_from_codes[c]) counter_from_codes[c] = 0;
      foreach (faults[i]) begin
        bit seen;
        seen = 0;
        foreach (faulty[j]) if (faulty[j] == faults[i].core) seen = 1;
        if (!seen) faulty.push_back(faults[i].core);
      end
      if (faults.size() == 0) return;

      // One faulty core is masked and leaves the vote
      expect_codes(faults[0]);
      predict_charges(faults[0]);
      if (charge_known && faults[0].kind inside {FLT_SKIP_IRQ, FLT_CORRUPT_REG, FLT_LATE,
                                                 FLT_RUN_AHEAD, FLT_LATE_W, FLT_SPURIOUS_AW,
                                                 FLT_SPURIOUS_W, FLT_SPURIOUS_IACK}) begin
        code_kinds = '{charge_kind};
        code_lanes.delete();
        foreach (charge_lanes[i]) code_lanes.push_back(charge_lanes[i]);
        code_bit = (charge_lanes.size() == 1) ? charge_bits[0] : -1;
      end
      if (charge_known && charge_kind != OPK_FAULT_VALUE) code_bit = 0;
      excluded.push_back(faults[0].core);
      transient_expected = 1;
      predict_counters();
      if (faulty.size() == 1) return;

      // Two faulty cores: common cause
      safe_expected = 1;
      first_op = faults[0].at_op;
      second_op = faults[1].at_op;
      if (same_op_values()) begin
        // Each slot keeps a majority and closes when the last core's copy
        // arrives, so every charge falls in one cycle
        int charged [NumLanes];
        bit no_majority [NumLanes];
        same_slot = 1;
        min_records = record_of_op(first_op) + 1;
        if (prog.ops[first_op].mem == MEM_LOAD) min_records = record_of_op(first_op);
        foreach (charged[l]) begin
          charged[l] = 0;
          no_majority[l] = 0;
        end
        foreach (faults[i]) charged[value_lane(faults[i])]++;
        common_lanes.push_back(opk_lane_e'(common_cause_lane(charged, no_majority)));
        counters_known = 1;
        counter_exact = 1;
        foreach (exp_counter[c, l]) exp_counter[c][l] = 0;
        foreach (faults[i]) exp_counter[faults[i].core][value_lane(faults[i])] = 1;
        status_must = '0;
        status_must[OPK_FAULT_VALUE] = 1'b1;
        status_must[OPK_FAULT_COMMON_CAUSE] = 1'b1;
        status_may = status_must;
        status_may[OPK_FAULT_TRANSIENT] = 1'b1;
      end else begin
        int record;
        record = record_of_op(second_op);
        if (faults[1].kind == FLT_WRONG_ADDR && prog.ops[second_op].mem == MEM_STORE) begin
          foreach (exp_aw_op[k]) if (exp_aw_op[k] == second_op) drop_aw = k;
          w_check_limit = 1;
          w_limit = drop_aw;
          min_records = record;
          common_lanes.push_back(OPK_LANE_AW);
        end else begin
          // A retire slot without majority is reported on the lowest retire
          // lane whose voting copies differ, the lane of the second fault
          common_lanes.push_back(exp_lane[record] == 1 ? OPK_LANE_RET1 : OPK_LANE_RET0);
          // The whole retire group of a slot without majority is dropped
          if (exp_lane[record] == 1) record--;
          drop_record = record;
          drop_count  = (record + 1 < exp_ret.size() && exp_lane[record+1] == 1) ? 2 : 1;
          min_records = record;
        end

        // The slot without majority charges both voting cores on its lane,
        // the first faulty core keeps its own charge
        counters_known = 1;
        for (int c = 0; c < int'(NumCores); c++)
          if (c != faults[0].core) exp_counter[c][common_lanes[0]] = 1;
        status_must[OPK_FAULT_NO_MAJORITY] = 1'b1;
        status_must[OPK_FAULT_COMMON_CAUSE] = 1'b1;
        status_may |= status_must;
      end
    endfunction

    // Reads after a restore. The invalidate leaves the L1 cold, so the first
    // use of a line filled before the resume point fetches it again, and
    // fills after the last retired record are issued again.
    function void resume_reads(tb_trace_map map, int k, int issued);
      int start;
      bit refilled[int];
      tb_ax_t kept[$];
      start = map.resume_op(k);
      while (exp_ar.size() > issued) begin
        void'(exp_ar.pop_back());
        void'(exp_ar_op.pop_back());
        void'(exp_ar_fill.pop_back());
      end
      for (int i = start; i < prog.ops.size(); i++) begin
        tb_op_t op;
        op = prog.ops[i];
        if (op.kind == OP_FILL) push_ar(i, i);
        if (op.kind == OP_USE && op.fill < start && !refilled.exists(op.fill)) begin
          push_ar(i, op.fill);
          refilled[op.fill] = 1;
        end
        if (op.kind == OP_REC && op.mem == MEM_LOAD) push_ar(i, -1);
      end
    endfunction

    // A line fill that the cores queued but had not handed over when a halt
    // took effect at op at_op. The core drops it and, its L1 keeping every
    // other line, fetches the line again at the first use after the halt,
    // which is its place in the read stream. Returns 0 when no unissued read
    // of that fill is left in the stream.
    function bit abandon_fill(int fill, int at_op, int issued);
      int from;
      int use_op;
      int to;
      from = -1;
      for (int i = issued; i < exp_ar.size(); i++)
        if (exp_ar_fill[i] == fill && exp_ar_op[i] == fill) begin
          from = i;
          break;
        end
      if (from < 0) return 0;
      exp_ar.delete(from);
      exp_ar_op.delete(from);
      exp_ar_fill.delete(from);
      use_op = -1;
      for (int i = at_op; i < prog.ops.size(); i++)
        if (prog.ops[i].kind == OP_USE && prog.ops[i].fill == fill) begin
          use_op = i;
          break;
        end
      if (use_op < 0) return 1;
      to = from;
      while (to < exp_ar.size() && exp_ar_op[to] <= use_op) to++;
      exp_ar.insert(to, make_ax(cfg, prog.ops[fill]));
      exp_ar_op.insert(to, use_op);
      exp_ar_fill.insert(to, fill);
      return 1;
    endfunction
  endclass

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegMode = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegStagger = 12'h00C;
  localparam logic [11:0] RegBucketInc = 12'h010;
  localparam logic [11:0] RegLeakPeriod = 12'h014;
  localparam logic [11:0] RegBucketThreshold = 12'h018;
  localparam logic [11:0] RegPairThreshold = 12'h01C;
  localparam logic [11:0] RegHangTime = 12'h020;
  localparam logic [11:0] RegEpochLen = 12'h024;
  localparam logic [11:0] RegSelfTestRate = 12'h028;
  localparam logic [11:0] RegSignalMask = 12'h02C;
  localparam logic [11:0] RegControl = 12'h030;
  localparam logic [11:0] RegLock = 12'h034;
  localparam logic [11:0] RegCounterClear = 12'h038;
  localparam logic [11:0] RegFaultStatus = 12'h03C;
  localparam logic [11:0] RegFaultLost = 12'h040;
  localparam logic [11:0] RegBucket0 = 12'h044;
  localparam logic [11:0] RegPairBucket = 12'h050;
  localparam logic [11:0] RegSelfTest = 12'h080;
  localparam logic [11:0] RegCounter = 12'h100;

  localparam logic [31:0] IdValue = 32'h4F4B_0001;
  localparam logic [31:0] IdSmallBuild = 32'h0001_0000;
  localparam logic [31:0] StatusSafe = 32'h0000_4000;
  localparam logic [31:0] StatusLock = 32'h0020_0000;
  localparam logic [31:0] FaultKindMask = 32'h0007_FFFF;

  // Completed recoveries are not signaled after reset
  localparam logic [31:0] SignalMaskReset = FaultKindMask
      & ~((32'd1 << OPK_FAULT_RESYNC_DONE) | (32'd1 << OPK_FAULT_REJOIN_DONE));

  function automatic logic [11:0] counter_addr(int core, int lane);
    return RegCounter + 12'(32 * core + 4 * lane);
  endfunction

  function automatic logic [11:0] self_test_addr(int lane);
    return RegSelfTest + 12'(4 * lane);
  endfunction

  typedef enum int {
    REG_RO,
    REG_RW,
    REG_WO,
    REG_W1C,
    REG_NONE
  } tb_reg_kind_e;

  typedef struct {
    string        name;
    tb_reg_kind_e kind;
    bit           lockable;
    logic [31:0]  reset;
    logic [31:0]  mask;
  } tb_reg_t;

  // Register file as software sees it. Status, fault and counter registers
  // change on their own, so reads of them are predicted by the caller.
  class tb_regs;
    opk_build_e  build;
    logic [31:0] value[logic [11:0]];
    bit          locked;

    function new(opk_build_e build_in);
      build = build_in;
      reset();
    endfunction

    function tb_reg_t info(logic [11:0] addr);
      tb_reg_t entry;
      entry.name = "unmapped";
      entry.kind = REG_NONE;
      entry.lockable = 0;
      entry.reset = '0;
      entry.mask = '0;
      if (addr[1:0] != 2'b00) return entry;
      case (addr)
        RegId:              entry = '{"ID", REG_RO, 0, IdValue | ((build == OPK_BUILD_SMALL) ? IdSmallBuild : 0), '1};
        RegMode:            entry = '{"MODE", REG_RW, 0, 32'h0, 32'h3};
        RegStatus:          entry = '{"STATUS", REG_RO, 0, 32'h0, 32'h003F_FFFF};
        RegStagger:         entry = '{"STAGGER", REG_RW, 1, 32'h2, 32'h3};
        RegBucketInc:       entry = '{"BUCKET_INC", REG_RW, 1, 32'h10, 32'hFFFF};
        RegLeakPeriod:      entry = '{"LEAK_PERIOD", REG_RW, 1, 32'h400, 32'hFFFF};
        RegBucketThreshold: entry = '{"BUCKET_THRESHOLD", REG_RW, 1, 32'h40, 32'hFFFF};
        RegPairThreshold:   entry = '{"PAIR_THRESHOLD", REG_RW, 1, 32'h40, 32'hFFFF};
        RegHangTime:        entry = '{"HANG_TIME", REG_RW, 1, 32'h100, 32'hFFF};
        RegEpochLen:        entry = '{"EPOCH_LEN", REG_RW, 1, 32'h100, 32'h1FF};
        RegSelfTestRate:    entry = '{"SELF_TEST_RATE", REG_RW, 1, 32'h0, 32'hFF};
        RegSignalMask:      entry = '{"SIGNAL_MASK", REG_RW, 1, SignalMaskReset, FaultKindMask};
        RegControl:         entry = '{"CONTROL", REG_RW, 1, 32'h0, 32'h1};
        RegLock:            entry = '{"LOCK", REG_RW, 0, 32'h0, 32'h1};
        RegCounterClear:    entry = '{"COUNTER_CLEAR", REG_WO, 0, 32'h0, 32'h1};
        RegFaultStatus:     entry = '{"FAULT_STATUS", REG_W1C, 0, 32'h0, FaultKindMask};
        RegFaultLost:       entry = '{"FAULT_LOST", REG_RO, 0, 32'h0, 32'hFFFF};
        RegBucket0:         entry = '{"BUCKET0", REG_RO, 0, 32'h0, 32'hFFFF};
        RegBucket0 + 4:     entry = '{"BUCKET1", REG_RO, 0, 32'h0, 32'hFFFF};
        RegBucket0 + 8:     entry = '{"BUCKET2", REG_RO, 0, 32'h0, 32'hFFFF};
        RegPairBucket:      entry = '{"PAIR_BUCKET", REG_RO, 0, 32'h0, 32'hFFFF};
        default: begin
          if (addr >= RegSelfTest && addr < RegSelfTest + 12'(4 * NumLanes)) begin
            entry.name = $sformatf("SELF_TEST[%0d]", (addr - RegSelfTest) / 4);
            entry.kind = REG_RO;
            entry.mask = 32'hFFFF_03FF;
          end
          if (addr >= RegCounter && addr < RegCounter + 12'd96 && (addr[4:0] >> 2) < NumLanes) begin
            entry.name = $sformatf("COUNTER[%0d][%0d]", (addr - RegCounter) / 32, addr[4:2]);
            entry.kind = REG_RO;
            entry.mask = 32'hFFFF;
          end
        end
      endcase
      return entry;
    endfunction

    function void reset();
      value.delete();
      locked = 0;
      for (int addr = 0; addr < 12'h060; addr += 4) begin
        tb_reg_t entry;
        entry = info(12'(addr));
        if (entry.kind != REG_NONE) value[12'(addr)] = entry.reset;
      end
    endfunction

    // Expected PSLVERR of a write, and its effect on the model
    function bit write(logic [11:0] addr, logic [31:0] data);
      tb_reg_t entry;
      entry = info(addr);
      if (entry.kind == REG_NONE || entry.kind == REG_RO) return 1;
      if (entry.lockable && locked) return 1;
      if (addr == RegMode && data > 32'd1) return 1;
      if (addr == RegEpochLen && (data == 0 || data > 32'd256)) return 1;
      if (addr == RegLock) begin
        if (data[0]) locked = 1;
        value[addr] = 32'(locked);
        return 0;
      end
      if (entry.kind == REG_RW) value[addr] = data & entry.mask;
      return 0;
    endfunction

    // Expected PSLVERR of a read
    function bit read_error(logic [11:0] addr);
      return info(addr).kind == REG_NONE;
    endfunction

    // Predicted read data of a register that holds what was written
    function bit predictable(logic [11:0] addr);
      tb_reg_kind_e kind;
      kind = info(addr).kind;
      return kind == REG_RW || kind == REG_WO || addr == RegId;
    endfunction

    function logic [31:0] read(logic [11:0] addr);
      tb_reg_t entry;
      entry = info(addr);
      if (entry.kind == REG_NONE || entry.kind == REG_WO) return '0;
      if (addr == RegId) return entry.reset;
      return value.exists(addr) ? value[addr] : '0;
    endfunction
  endclass

  // ==========================================================================
  // Plant on the voted master
  // ==========================================================================

  typedef struct {
    int unsigned  due;
    logic [3:0]   id;
    logic [127:0] data;
    bit           last;
  } tb_beat_t;

  class tb_plant;
    tb_cfg              cfg;
    tb_program          prog;
    logic        [ 7:0] ram[logic             [63:0]];
    tb_ax_t             aw_queue         [$];
    tb_w_t              w_queue          [$];
    tb_beat_t           r_queue[int]                  [$];
    tb_beat_t           b_queue[int]                  [$];
    int                 r_burst;

    // Outputs toward the voted master
    bit                 aw_ready;
    bit                 w_ready;
    bit                 ar_ready;
    bit                 r_valid;
    tb_beat_t           r_beat;
    bit                 b_valid;
    tb_beat_t           b_beat;
    bit                 irq;

    int unsigned        now;
    int unsigned        torque_count;
    int unsigned        timer_count;
    bit                 test_end_seen;
    logic        [63:0] test_end_value;
    logic        [63:0] device_regs[logic     [63:0]];
    int unsigned        random_state;
    bit                 stale;

    function new(tb_cfg cfg_in, tb_program prog_in);
      cfg = cfg_in;
      prog = prog_in;
      random_state = cfg.seed * 32'h6C07_8965 + 7;
      reset();
    endfunction

    function void reset();
      ram.delete();
      aw_queue.delete();
      w_queue.delete();
      r_queue.delete();
      b_queue.delete();
      r_burst = -1;
      aw_ready = 0;
      w_ready = 0;
      ar_ready = 0;
      r_valid = 0;
      r_beat = '{default: '0};
      b_valid = 0;
      b_beat = '{default: '0};
      irq = 0;
      torque_count = 0;
      timer_count = 0;
      test_end_seen = 0;
      test_end_value = '0;
      device_regs.delete();
      stale = 0;
    endfunction

    // A response of a transaction abandoned by a block reset, shown in the
    // first cycle after reset while the cores are still held in reset
    function void present_stale_beat();
      stale = 1;
      r_valid = 1;
      r_beat.due = 0;
      r_beat.id = 4'd9;
      r_beat.data = {4{32'hBAD0_BEA7}};
      r_beat.last = 1;
    endfunction

    function int unsigned draw();
      random_state = random_state ^ (random_state << 13);
      random_state = random_state ^ (random_state >> 17);
      random_state = random_state ^ (random_state << 5);
      return random_state % 100;
    endfunction

    function logic [7:0] read_byte(logic [63:0] addr);
      if (ram.exists(addr)) return ram[addr];
      if (prog != null && prog.preload.exists(addr)) return prog.preload[addr];
      return mem_init_byte(addr);
    endfunction

    virtual function void accept_read(tb_ax_t ar);
      logic [63:0] base;
      int unsigned step;
      step = 1 << ar.size;
      base = 64'(ar.addr);
      for (int beat = 0; beat <= int'(ar.len); beat++) begin
        tb_beat_t item;
        logic [63:0] addr;
        logic [63:0] line;
        addr = (beat == 0) ? base : ((base & ~64'(step - 1)) + 64'(beat * step));
        line = addr & ~64'(cfg.bus_bytes - 1);
        item.due = now + cfg.latency + 64'(beat);
        item.id = ar.id;
        item.last = (beat == int'(ar.len));
        item.data = '0;
        if (is_device(addr)) begin
          if ((addr & ~64'h7) == TorqueAddr) begin
            item.data = 128'(torque_sample(torque_count)) << (8 * (addr % cfg.bus_bytes));
            torque_count++;
          end else if (device_regs.exists(addr & ~64'h7)) begin
            item.data = 128'(device_regs[addr&~64'h7]) << (8 * ((addr & ~64'h7) % cfg.bus_bytes));
          end
        end else begin
          for (int i = 0; i < int'(cfg.bus_bytes); i++)
          item.data[8*i+:8] = read_byte(line + 64'(i));
        end
        r_queue[int'(ar.id)].push_back(item);
      end
    endfunction

    virtual function void apply_write(tb_ax_t aw, tb_w_t w);
      logic [63:0] line;
      logic [63:0] value;
      tb_beat_t item;
      line  = 64'(aw.addr) & ~64'(cfg.bus_bytes - 1);
      value = '0;
      for (int i = 0; i < int'(cfg.bus_bytes); i++) begin
        if (w.strb[i]) begin
          if (!is_device(line)) ram[line+64'(i)] = w.data[8*i+:8];
          value = value | (64'(w.data[8*i+:8]) << (8 * ((line + 64'(i)) % 8)));
        end
      end
      if (is_device(64'(aw.addr))) begin
        logic [63:0] word;
        logic [63:0] merged;
        word   = 64'(aw.addr) & ~64'h7;
        merged = device_regs.exists(word) ? device_regs[word] : '0;
        for (int i = 0; i < 8; i++)
        if (w.strb[int'((word+64'(i))%cfg.bus_bytes)]) merged[8*i+:8] = value[8*i+:8];
        device_regs[word] = merged;
        value = merged;
        case (word)
          TimerAddr: begin
            timer_count = int'(value);
            irq = 0;
          end
          TestEndAddr: begin
            test_end_seen  = 1;
            test_end_value = value;
          end
          default: ;
        endcase
      end
      item.due  = now + cfg.latency;
      item.id   = aw.id;
      item.data = '0;
      item.last = 1;
      b_queue[int'(aw.id)].push_back(item);
    endfunction

    // Pick a due head among the IDs, so responses of different IDs reorder
    function int pick(ref tb_beat_t queues[int][$]);
      int ready_ids[$];
      foreach (queues[id])
      if (queues[id].size() > 0 && queues[id][0].due <= now) ready_ids.push_back(id);
      if (ready_ids.size() == 0) return -1;
      return ready_ids[draw()%ready_ids.size()];
    endfunction

    virtual function void tick(bit aw_valid, tb_ax_t aw, bit w_valid, tb_w_t w, bit ar_valid, tb_ax_t ar,
                       bit r_ready, bit b_ready, bit iack_valid, logic [4:0] iack_cause);
      if (aw_valid && aw_ready) aw_queue.push_back(aw);
      if (w_valid && w_ready) w_queue.push_back(w);
      if (ar_valid && ar_ready) accept_read(ar);
      if (r_valid && r_ready && stale) begin
        stale   = 0;
        r_valid = 0;
      end else if (r_valid && r_ready) begin
        void'(r_queue[int'(r_beat.id)].pop_front());
        r_burst = r_beat.last ? -1 : int'(r_beat.id);
        r_valid = 0;
      end
      if (b_valid && b_ready) begin
        void'(b_queue[int'(b_beat.id)].pop_front());
        b_valid = 0;
      end
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        tb_w_t data;
        data = w_queue.pop_front();
        apply_write(aw_queue.pop_front(), data);
      end
      if (iack_valid && iack_cause == 5'(TimerCause)) irq = 0;
      if (timer_count > 0) begin
        timer_count--;
        if (timer_count == 0) irq = 1;
      end
      now++;

      // Next outputs
      aw_ready = draw() >= cfg.mem_ready_off;
      if (now >= cfg.aw_hold_from && now < cfg.aw_hold_until) aw_ready = 0;
      w_ready  = draw() >= cfg.mem_ready_off;
      ar_ready = draw() >= cfg.mem_ready_off;
      if (!r_valid && draw() >= cfg.mem_resp_gap) begin
        int id;
        id = (r_burst >= 0) ? r_burst : pick(r_queue);
        if (id >= 0 && r_queue[id].size() > 0 && r_queue[id][0].due <= now) begin
          r_valid = 1;
          r_beat  = r_queue[id][0];
        end
      end
      if (!b_valid && draw() >= cfg.mem_resp_gap) begin
        int id;
        id = pick(b_queue);
        if (id >= 0) begin
          b_valid = 1;
          b_beat  = b_queue[id][0];
        end
      end
    endfunction
  endclass

endpackage
