// ============================================================================
// opk_tb_dual.sv  Dual-mode reference model, plant and programs
// ============================================================================

package opk_tb_dual_pkg;

  import opk_pkg::*;
  import opk_tb_pkg::*;

  // ==========================================================================
  // Mode, vote mask and fault code prediction
  // ==========================================================================

  typedef struct {
    opk_fault_e kind;
    int         core;
    int         count;
  } tb_code_need_t;

  // One injected disagreement: the fault (none for a resume PC difference),
  // or a fixed lane and bit, and the vote mask it met
  typedef struct {
    tb_fault_t  fault;
    bit         has_fault;
    int         lane;
    int         first_bit;
    logic [2:0] mask;
  } tb_charge_t;

  class tb_mode_model;
    opk_mode_e   mode;
    logic [2:0]  mask;
    logic [2:0]  dual_mask;
    logic [2:0]  qrun;
    logic [2:0]  deny;
    logic [2:0]  permanent;
    int          dropped;
    int          next_drop;
    int          stagger;
    logic [3:0]  allowed_modes;
    bit          entry_open;
    bit          rejoin_open;
    bit          deny_unknown;
    int          rollbacks;
    int          bucket_inc;
    int          pair_threshold;
    int          pair_bucket;
    bit          safe;

    // Disagreements, charges of single faults in TMR mode, and TMR-mode
    // slots without a majority
    tb_charge_t  mismatches[$];
    tb_charge_t  tmr_charges[$];
    tb_charge_t  tmr_shared[$];
    int          pair_safe_at;

    // Fault codes: every need must be met, and every code must be of an allowed kind
    tb_code_need_t needs[$];
    bit            allow_kind[NumFaultKinds];

    function new(int stagger_in);
      stagger = stagger_in;
      reset();
    endfunction

    function void reset();
      mode = OPK_MODE_TMR;
      mask = 3'b111;
      dual_mask = 3'b011;
      qrun = 3'b111;
      deny = 3'b000;
      permanent = 3'b000;
      dropped = -1;
      next_drop = -1;
      allowed_modes = 4'b0001;
      entry_open = 0;
      rejoin_open = 0;
      deny_unknown = 0;
      rollbacks = 0;
      pair_bucket = 0;
      safe = 0;
      mismatches.delete();
      tmr_shared.delete();
      pair_safe_at = -1;
    endfunction

    function void need(opk_fault_e kind, int core, int count = 1);
      tb_code_need_t item;
      item.kind = kind;
      item.core = core;
      item.count = count;
      needs.push_back(item);
      allow_kind[kind] = 1;
    endfunction

    function void allow(opk_fault_e kind);
      allow_kind[kind] = 1;
    endfunction

    // Lowest core of the mask leads, and offsets follow the rank
    function int lead();
      for (int c = 0; c < 3; c++) if (mask[c]) return c;
      return 0;
    endfunction

    function int rank(int core);
      int r;
      r = 0;
      for (int c = 0; c < core; c++) if (mask[c]) r++;
      return r;
    endfunction

    function int offset(int core);
      return rank(core) * stagger;
    endfunction

    function int partner();
      for (int c = 2; c >= 0; c--) if (mask[c]) return c;
      return 0;
    endfunction

    // Dual-mode entry dropping one core. Mask, run and drop take effect at
    // the release, seen as the change of mode_o.
    function void enter_dual(int drop);
      next_drop = drop;
      dual_mask = 3'b111 & ~(3'b001 << drop);
      entry_open = 1;
      allowed_modes[OPK_MODE_DUAL] = 1'b1;
    endfunction

    function void permanent_fault(int core);
      permanent[core] = 1'b1;
      need(OPK_FAULT_PERMANENT, core);
    endfunction

    function logic [3:0] open_modes();
      return (entry_open ? 4'b0010 : 4'b0000) | (rejoin_open ? 4'b0001 : 4'b0000) |
          (safe ? 4'b0100 : 4'b0000);
    endfunction

    function void entered();
      mode = OPK_MODE_DUAL;
      mask = dual_mask;
      dropped = next_drop;
      qrun[dropped] = 1'b0;
      entry_open = 0;
      allowed_modes = 4'b0010 | open_modes();
    endfunction

    function void rejoin();
      rejoin_open = 1;
      allowed_modes[OPK_MODE_TMR] = 1'b1;
      need(OPK_FAULT_REJOIN_DONE, (dropped >= 0) ? dropped : next_drop);
    endfunction

    function void rejoined();
      mode = OPK_MODE_TMR;
      mask = 3'b111;
      qrun = 3'b111;
      rejoin_open = 0;
      deny_unknown = deny_unknown || (deny != 0);
      dropped = -1;
      allowed_modes = 4'b0001 | open_modes();
    endfunction

    function tb_charge_t charge_of(tb_fault_t fault, bit has_fault, int lane, int first_bit);
      tb_charge_t item;
      item.fault = fault;
      item.has_fault = has_fault;
      item.lane = lane;
      item.first_bit = first_bit;
      item.mask = mask;
      return item;
    endfunction

    // A mismatch in dual mode: one rollback and one pair bucket increment.
    // Two differing copies with no third are a no-majority slot that
    // charges both pair cores. A resume PC difference is no slot and
    // charges no lane. The classifier's TRANSIENT decision on a pair core
    // is neither required nor excluded in dual mode, so it is allowed.
    function void mismatch(tb_fault_t fault, bit has_fault, int lane = -1, int first_bit = -1);
      rollbacks++;
      pair_bucket += bucket_inc;
      if (pair_bucket >= pair_threshold) begin
        if (pair_safe_at < 0) pair_safe_at = mismatches.size();
        request_safe();
        need(OPK_FAULT_COMMON_CAUSE, 3);
        allow(OPK_FAULT_ROLLBACK);
      end else begin
        need(OPK_FAULT_ROLLBACK, 3);
      end
      if (has_fault || lane >= 0) need(OPK_FAULT_NO_MAJORITY, 3);
      allow(OPK_FAULT_TRANSIENT);
      mismatches.push_back(charge_of(fault, has_fault, lane, first_bit));
    endfunction

    // A single fault charged in TMR mode, before the entry
    function void tmr_charge(tb_fault_t fault);
      tmr_charges.push_back(charge_of(fault, 1, -1, -1));
    endfunction

    function void request_safe();
      safe = 1;
      allowed_modes[OPK_MODE_SAFE] = 1'b1;
    endfunction

    // Run state lost without a request. The core leaves the vote mask at
    // once. In TMR mode it is a transient fault with no code of its own,
    // repaired once the domain runs again, unless another core is already
    // out, which makes it a second fault. In dual mode one good core is left.
    function void run_lost(int core);
      bit all_voting;
      all_voting = mask == 3'b111;
      mask[core] = 1'b0;
      qrun[core] = 1'b0;
      if (safe) return;
      if (mode == OPK_MODE_TMR && all_voting) need(OPK_FAULT_RESYNC_DONE, core);
      else second_fault();
    endfunction

    function void run_back(int core);
      qrun[core] = 1'b1;
    endfunction

    // All three cores reset by a resynchronization, released together
    function void resync_reset();
      mask = 3'b111;
    endfunction

    // Copy of one core that differs in TMR mode. With three voting cores it
    // is charged to that core, which is resynchronized. With one core out
    // the two voting copies have no majority, which charges both and
    // requests the safe state.
    function void tmr_disagreement(tb_fault_t fault);
      if (mask == 3'b111) begin
        tmr_charge(fault);
        need(OPK_FAULT_VALUE, fault.core);
        need(OPK_FAULT_TRANSIENT, fault.core);
        need(OPK_FAULT_RESYNC_DONE, fault.core);
        mask[fault.core] = 1'b0;
      end else begin
        mismatches.push_back(charge_of(fault, 1, -1, -1));
        tmr_shared.push_back(charge_of(fault, 1, -1, -1));
        need(OPK_FAULT_NO_MAJORITY, 3);
        second_fault();
      end
    endfunction

    // Safe state for common cause. No resynchronization ends after it.
    function void second_fault();
      tb_code_need_t kept[$];
      request_safe();
      need(OPK_FAULT_COMMON_CAUSE, 3);
      foreach (needs[i]) if (needs[i].kind != OPK_FAULT_RESYNC_DONE) kept.push_back(needs[i]);
      needs = kept;
      allow_kind[OPK_FAULT_RESYNC_DONE] = 0;
    endfunction

    function void safe_reached();
      mode = OPK_MODE_SAFE;
      allowed_modes = 4'b0100;
    endfunction

    // STATUS fields checked at a settled point: mode, vote mask, Q-Channel
    // run, permanent, safe, the three sequence bits and deny
    function logic [31:0] status_value();
      logic [31:0] value;
      value = '0;
      value[1:0] = mode;
      value[4:2] = (mode == OPK_MODE_SAFE) ? 3'b000 : mask;
      value[7:5] = qrun;
      value[13:11] = permanent;
      value[14] = safe;
      value[20:18] = deny;
      return value;
    endfunction

    function logic [31:0] status_care();
      logic [31:0] care;
      care = 32'h003F_F8FF;
      if (mode == OPK_MODE_SAFE) care = 32'h0000_4003;
      if (deny_unknown) care &= ~(32'h7 << 18);
      return care;
    endfunction
  endclass

  // ==========================================================================
  // Plant with deferred writes, separate latencies and error injection
  // ==========================================================================

  typedef struct {
    tb_ax_t      aw;
    tb_w_t       w;
    int unsigned due;
  } tb_pending_write_t;

  class tb_dual_plant extends tb_plant;
    // Writes reach RAM when their response is due, so a read can be served
    // from memory ahead of an older write
    bit                defer_writes;
    int unsigned       r_latency;
    int unsigned       b_latency;
    tb_pending_write_t pending[$];

    // Extra response delay of the first write to one word
    logic [63:0]       slow_word;
    int unsigned       slow_delay;
    int unsigned       slow_left;

    // Error response of the first write to one word
    logic [63:0]       error_word;
    int unsigned       error_left;

    // AW ready only in the first open cycles of every period
    int unsigned       aw_period;
    int unsigned       aw_open;

    // Responses held back for a number of cycles on command
    int unsigned       stall_left;

    function new(tb_cfg cfg_in, tb_program prog_in);
      super.new(cfg_in, prog_in);
      defer_writes = 0;
      r_latency = cfg_in.latency;
      b_latency = cfg_in.latency;
      slow_word = '1;
      slow_delay = 0;
      slow_left = 0;
      error_word = '1;
      error_left = 0;
      aw_period = 0;
      aw_open = 0;
      stall_left = 0;
    endfunction

    function logic [63:0] word_of(logic [63:0] addr);
      return addr & ~64'(cfg.xlen / 8 - 1);
    endfunction

    virtual function void accept_read(tb_ax_t ar);
      int first;
      first = r_queue.exists(int'(ar.id)) ? r_queue[int'(ar.id)].size() : 0;
      super.accept_read(ar);
      for (int i = first; i < r_queue[int'(ar.id)].size(); i++)
        r_queue[int'(ar.id)][i].due = r_queue[int'(ar.id)][i].due - cfg.latency + r_latency;
    endfunction

    virtual function void apply_write(tb_ax_t aw, tb_w_t w);
      int unsigned due;
      int id;
      logic [63:0] word;
      id = int'(aw.id);
      word = word_of(64'(aw.addr));
      due = now + b_latency;
      if (slow_left > 0 && word == slow_word) begin
        due += slow_delay;
        slow_left--;
      end
      if (defer_writes && !is_device(64'(aw.addr))) begin
        tb_pending_write_t item;
        tb_beat_t beat;
        item.aw = aw;
        item.w = w;
        item.due = due;
        pending.push_back(item);
        beat.due = due;
        beat.id = aw.id;
        beat.data = '0;
        beat.last = 1;
        b_queue[id].push_back(beat);
      end else begin
        super.apply_write(aw, w);
        b_queue[id][b_queue[id].size()-1].due = due;
      end
      if (error_left > 0 && word == error_word) begin
        b_queue[id][b_queue[id].size()-1].data[1:0] = AxiRespSlvErr;
        error_left--;
      end
    endfunction

    function void write_ram(tb_ax_t aw, tb_w_t w);
      logic [63:0] line;
      line = 64'(aw.addr) & ~64'(cfg.bus_bytes - 1);
      for (int i = 0; i < int'(cfg.bus_bytes); i++)
        if (w.strb[i]) ram[line+64'(i)] = w.data[8*i+:8];
    endfunction

    virtual function void tick(bit aw_valid, tb_ax_t aw, bit w_valid, tb_w_t w, bit ar_valid,
                               tb_ax_t ar, bit r_ready, bit b_ready, bit iack_valid,
                               logic [4:0] iack_cause);
      bit r_held;
      bit b_held;
      r_held = r_valid && !r_ready;
      b_held = b_valid && !b_ready;
      super.tick(aw_valid, aw, w_valid, w, ar_valid, ar, r_ready, b_ready, iack_valid, iack_cause);

      // Deferred writes land in issue order once due
      while (pending.size() > 0 && pending[0].due <= now) begin
        write_ram(pending[0].aw, pending[0].w);
        void'(pending.pop_front());
      end

      if (aw_period > 0) aw_ready = aw_ready && (now % aw_period) < aw_open;

      // A held beat stays valid; only new beats are withheld
      if (stall_left > 0) begin
        stall_left--;
        if (!r_held) r_valid = 0;
        if (!b_held) b_valid = 0;
        if (r_valid == 0 && !r_held) r_burst = r_burst;
      end
    endfunction

    // Reads accepted by the plant whose last beat is still to come
    function int unsigned reads_open();
      int unsigned total;
      total = 0;
      foreach (r_queue[id]) foreach (r_queue[id][i]) if (r_queue[id][i].last) total++;
      return total;
    endfunction

    // Beats of every outstanding read at the plant
    function int unsigned read_beats_open();
      int unsigned total;
      total = 0;
      foreach (r_queue[id]) total += r_queue[id].size();
      return total;
    endfunction
  endclass

  // ==========================================================================
  // Sequential reference memory of a program
  // ==========================================================================

  // Byte of RAM after every store before op index upto, in program order
  function automatic logic [7:0] ref_byte(tb_program prog, logic [63:0] addr, int upto);
    logic [7:0] value;
    value = prog.preload.exists(addr) ? prog.preload[addr] : mem_init_byte(addr);
    for (int i = 0; i < upto && i < prog.ops.size(); i++) begin
      tb_op_t op;
      op = prog.ops[i];
      if (op.mem == MEM_STORE && !is_device(op.addr) && addr >= op.addr &&
          addr < op.addr + 64'(op.size))
        value = op.data[8*(addr-op.addr)+:8];
    end
    return value;
  endfunction

  // Device register after every device write before op index upto
  function automatic logic [63:0] ref_device(tb_cfg cfg, tb_program prog, logic [63:0] word,
                                             int upto);
    logic [63:0] value;
    value = '0;
    for (int i = 0; i < upto && i < prog.ops.size(); i++) begin
      tb_op_t op;
      op = prog.ops[i];
      if (op.mem == MEM_STORE && (op.addr & ~64'h7) == word)
        for (int b = 0; b < op.size; b++)
          value[8*((op.addr+64'(b))%8)+:8] = op.data[8*b+:8];
    end
    return value;
  endfunction

  // Final RAM of the fault-free program, compared with the plant
  function automatic string final_memory_error(tb_cfg cfg, tb_program prog, tb_plant plant);
    logic [7:0] expected[logic [63:0]];
    string      text;
    int         errors;
    foreach (prog.ops[i]) begin
      tb_op_t op;
      op = prog.ops[i];
      if (op.mem == MEM_STORE && !is_device(op.addr))
        for (int b = 0; b < op.size; b++) expected[op.addr+64'(b)] = op.data[8*b+:8];
    end
    text = "";
    errors = 0;
    foreach (expected[addr]) begin
      if (plant.read_byte(addr) != expected[addr]) begin
        if (errors == 0)
          text = $sformatf("byte %h = %h seen %h", addr, expected[addr], plant.read_byte(addr));
        errors++;
      end
    end
    if (errors > 0) text = $sformatf("%s (%0d bytes differ)", text, errors);
    return text;
  endfunction

  // ==========================================================================
  // Directed program pieces on top of the random generator
  // ==========================================================================

  // Load whose value is that of sequential execution, from RAM or the gate
  function automatic void ref_load(tb_gen gen, logic [63:0] addr, int size);
    tb_op_t op;
    logic [127:0] beat;
    logic [63:0] base;
    op = gen.base_op();
    op.mem = MEM_LOAD;
    op.size = size;
    op.addr = addr;
    op.rs1 = gen.rand_range(1, 31);
    op.id = 0;
    base = addr & ~64'(gen.cfg.bus_bytes - 1);
    beat = '0;
    if (is_device(addr)) begin
      logic [63:0] word;
      word = addr & ~64'h7;
      beat = 128'(ref_device(gen.cfg, gen.prog, word, gen.prog.ops.size())) <<
          (8 * (word % gen.cfg.bus_bytes));
    end else begin
      for (int i = 0; i < int'(gen.cfg.bus_bytes); i++)
        beat[8*i+:8] = ref_byte(gen.prog, base + 64'(i), gen.prog.ops.size());
    end
    gen.write_x(op, gen.rand_range(1, 31), load_value(gen.cfg, op, beat));
    gen.prog.add(op);
  endfunction

  // Store of an explicit value, with the generator's ID rotation
  function automatic void value_store(tb_gen gen, logic [63:0] addr, int size,
                                      logic [63:0] value);
    int rs2;
    rs2 = gen.rand_range(1, 31);
    gen.xreg[rs2] = value & gen.cfg.xmask();
    gen.store_op(addr, size, rs2);
  endfunction

  // Two held writes to one word, the younger one partial, then a read
  function automatic void two_writes_one_word(tb_gen gen, logic [63:0] word);
    int full;
    full = int'(gen.cfg.xlen / 8);
    value_store(gen, word, full, mix(word, 64'h11, gen.prog.ops.size()));
    value_store(gen, word + 64'(full / 2), full / 4, mix(word, 64'h22, gen.prog.ops.size()));
    ref_load(gen, word, full);
  endfunction

  // Device writes of two values to the gate register, then a device load of it
  function automatic void gate_write_read(tb_gen gen);
    gen.device_write(GateAddr, mix(64'(gen.prog.ops.size()), 64'h5A, 1));
    gen.alu_burst(2);
    gen.device_write(GateAddr, mix(64'(gen.prog.ops.size()), 64'hA5, 2));
    ref_load(gen, GateAddr, int'(gen.cfg.xlen / 8));
  endfunction

  // Normal stores to two words, then a torque sensor read
  function automatic void stores_then_device_load(tb_gen gen, logic [63:0] word);
    int full;
    full = int'(gen.cfg.xlen / 8);
    value_store(gen, word, full, mix(word, 64'h33, 3));
    value_store(gen, word + 64'(8 * full), full, mix(word, 64'h44, 4));
    gen.torque_read();
  endfunction

  // Store-only run at full rate, distinct words
  function automatic void store_run(tb_gen gen, logic [63:0] base, int count);
    int full;
    full = int'(gen.cfg.xlen / 8);
    for (int i = 0; i < count; i++)
      value_store(gen, base + 64'(i * full), full, mix(base, 64'(i), 5));
  endfunction

endpackage
