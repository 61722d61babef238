// ============================================================================
// opk_tb_state.svh  Architectural state and state-port side of the cores
// ============================================================================

  // ==========================================================================
  // Architectural state at a retire boundary
  // ==========================================================================

  typedef enum int {
    CORE_RUN,
    CORE_HALTING,
    CORE_HALTED,
    CORE_HELD,
    CORE_HELD_STATE
  } tb_core_state_e;

  function automatic string core_state_name(tb_core_state_e state);
    case (state)
      CORE_RUN:        return "running";
      CORE_HALTING:    return "halting";
      CORE_HALTED:     return "halted";
      CORE_HELD:       return "held without state";
      default:         return "held with state";
    endcase
  endfunction

  // CSRs written by a restore, tracked ones first
  function automatic void restored_csrs(tb_cfg cfg, ref logic [11:0] list[$]);
    list = '{CsrMstatus, CsrMie, CsrMtvec, CsrMscratch, CsrMepc, CsrMcause, CsrMtval};
    if (cfg.has_fp) list.push_back(CsrFcsr);
  endfunction

  function automatic bit is_tracked_csr(tb_cfg cfg, logic [11:0] addr);
    logic [11:0] list[$];
    restored_csrs(cfg, list);
    foreach (list[i]) if (list[i] == addr) return 1;
    return 0;
  endfunction

  // Register files, CSRs, counters, PC and privilege. The set flags record
  // which parts a state port has written since the last reset or halt.
  class tb_arch;
    logic [63:0] x[32];
    logic [63:0] f[32];
    logic [63:0] csr[logic [11:0]];
    logic [63:0] mcycle;
    logic [63:0] minstret;
    logic [63:0] pc;
    bit          priv;
    bit          x_set[32];
    bit          f_set[32];
    bit          mcycle_set;
    bit          minstret_set;
    bit          pc_set;
    int unsigned writes;

    function new();
      clear();
    endfunction

    function void clear();
      foreach (x[i]) begin
        x[i] = '0;
        f[i] = '0;
        x_set[i] = 0;
        f_set[i] = 0;
      end
      csr.delete();
      mcycle = '0;
      minstret = '0;
      pc = '0;
      priv = 1'b1;
      mcycle_set = 0;
      minstret_set = 0;
      pc_set = 0;
      writes = 0;
    endfunction

    // One state-port write; returns an error text or an empty string
    function string write(tb_cfg cfg, logic [1:0] target, logic [11:0] index, logic [63:0] value,
                          bit new_priv);
      writes++;
      value = value & cfg.xmask();
      case (target)
        OPK_SW_INT: begin
          if (index > 31) return $sformatf("integer register index %0d", index);
          x[index] = value;
          x_set[index] = 1;
        end
        OPK_SW_FP: begin
          if (!cfg.has_fp) return $sformatf("FP register write f%0d in a build without FP", index);
          if (index > 31) return $sformatf("FP register index %0d", index);
          f[index] = value;
          f_set[index] = 1;
        end
        OPK_SW_CSR: begin
          if (index == CsrMcycle) begin
            mcycle = value;
            mcycle_set = 1;
          end else if (index == CsrMinstret) begin
            minstret = value;
            minstret_set = 1;
          end else if (is_tracked_csr(cfg, index)) begin
            csr[index] = value;
          end else begin
            return $sformatf("write of untracked CSR %h", index);
          end
        end
        default: begin
          pc = value;
          priv = new_priv;
          pc_set = 1;
        end
      endcase
      return "";
    endfunction

    function logic [63:0] csr_value(logic [11:0] addr);
      return csr.exists(addr) ? csr[addr] : '0;
    endfunction
  endclass

  // ==========================================================================
  // Retire boundaries of a program
  // ==========================================================================

  // Boundary k lies after the k-th retired record. Counter reads of mcycle
  // depend on time, so their values are filled in by the first core without
  // a fault that retires them.
  class tb_trace_map;
    tb_cfg              cfg;
    tb_program          prog;
    int                 rec_op           [$];
    logic        [63:0] minstret_before  [$];
    logic        [63:0] counter_value[int];

    function new(tb_cfg cfg_in, tb_program prog_in);
      logic [63:0] count;
      cfg   = cfg_in;
      prog  = prog_in;
      count = '0;
      foreach (prog.ops[i]) begin
        if (!retires(prog.ops[i])) continue;
        rec_op.push_back(i);
        minstret_before.push_back(count);
        if (!prog.ops[i].rec.trap_valid) count++;
      end
      minstret_before.push_back(count);
    endfunction

    static function bit retires(tb_op_t op);
      return op.kind == OP_REC || op.kind == OP_USE || op.kind == OP_IRQ;
    endfunction

    function int records();
      return rec_op.size();
    endfunction

    // First boundary at or after an operation
    function int next_record(int op_index);
      int low;
      int high;
      low  = 0;
      high = rec_op.size();
      while (low < high) begin
        int mid;
        mid = (low + high) / 2;
        if (rec_op[mid] < op_index) low = mid + 1;
        else high = mid;
      end
      return low;
    endfunction

    // Operation at which a core restarts from a boundary; fills and stalls
    // after the last retired record run again
    function int resume_op(int k);
      return (k == 0) ? 0 : rec_op[k-1] + 1;
    endfunction

    function logic [63:0] pc_at(int k);
      if (k < rec_op.size()) return prog.ops[rec_op[k]].rec.pc & cfg.xmask();
      if (k == 0) return RamBase;
      return (prog.ops[rec_op[k-1]].rec.pc + 4) & cfg.xmask();
    endfunction

    function bit priv_after(int j);
      tb_op_t op;
      op = prog.ops[rec_op[j]];
      return op.rec.trap_valid ? 1'b1 : !op.user;
    endfunction

    // Mode in which the next record executes; a trap is taken in the mode
    // of the instruction before it
    function bit priv_at(int k);
      if (k < rec_op.size() && !prog.ops[rec_op[k]].rec.trap_valid) return !prog.ops[rec_op[k]].user;
      if (k == 0) return 1'b1;
      return priv_after(k - 1);
    endfunction

    function int find(logic [63:0] pc, logic [63:0] minstret);
      for (int k = 0; k <= rec_op.size(); k++)
        if (minstret_before[k] == minstret && pc_at(k) == (pc & cfg.xmask())) return k;
      return -1;
    endfunction

    function bit value_known(int op_index);
      return prog.ops[op_index].counter != CsrMcycle || counter_value.exists(op_index);
    endfunction

    function logic [63:0] record_value(int op_index);
      if (prog.ops[op_index].counter == CsrMcycle)
        return counter_value.exists(op_index) ? counter_value[op_index] : '0;
      return prog.ops[op_index].rec.rd_value;
    endfunction

    // State of a fault-free core at boundary k
    function tb_arch state_at(int k);
      tb_arch state;
      state = new();
      for (int j = 0; j < k; j++) begin
        tb_ret_t rec;
        rec = prog.ops[rec_op[j]].rec;
        if (rec.trap_valid) begin
          state.csr[CsrMepc]   = rec.pc & cfg.xmask();
          state.csr[CsrMcause] = ((64'(rec.trap_cause[5]) << (cfg.xlen - 1)) |
                                  64'(rec.trap_cause[4:0])) & cfg.xmask();
          state.csr[CsrMtval]  = rec.rd_value & cfg.xmask();
        end else if (rec.rd_valid) begin
          if (rec.rd_fp) state.f[rec.rd_idx] = record_value(rec_op[j]);
          else if (rec.rd_idx != 0) state.x[rec.rd_idx] = record_value(rec_op[j]) & cfg.xmask();
        end
        if (rec.csr_valid && is_tracked_csr(cfg, rec.csr_addr))
          state.csr[rec.csr_addr] = rec.csr_value & cfg.xmask();
      end
      state.minstret = minstret_before[k];
      state.pc = pc_at(k);
      state.priv = priv_at(k);
      return state;
    endfunction
  endclass

  // ==========================================================================
  // Programs for the resynchronization tests
  // ==========================================================================

  // Lines filled once and used again and again, so the L1 is warm before a
  // fault and cold after the invalidate of a resynchronization
  class tb_seq_gen extends tb_gen;
    int warm_fills[$];

    function new(tb_cfg cfg_in);
      super.new(cfg_in);
    endfunction

    function logic [63:0] retired_count();
      logic [63:0] count;
      count = '0;
      foreach (prog.ops[i])
        if (tb_trace_map::retires(prog.ops[i]) && !prog.ops[i].rec.trap_valid) count++;
      return count;
    endfunction

    function void warm_up(int lines);
      int first;
      first = prog.ops.size();
      for (int i = 0; i < lines; i++) begin
        tb_op_t op;
        op = op_blank();
        op.kind = OP_FILL;
        op.addr = LoadBase + 64'h8000 + 64'(i * 3 * LineBytes);
        op.id = 1 + int'(fill_count % ((cfg.outstanding < 15) ? cfg.outstanding : 15));
        fill_count++;
        warm_fills.push_back(prog.ops.size());
        prog.add(op);
      end
      alu_burst(4);
      for (int i = 0; i < lines; i++) use_line(i);
    endfunction

    function void use_line(int line);
      tb_op_t op;
      tb_op_t fill;
      logic [127:0] beats[$];
      fill = prog.ops[warm_fills[line]];
      op = base_op();
      op.kind = OP_USE;
      op.fill = warm_fills[line];
      for (int i = 0; i < int'(LineBytes / cfg.bus_bytes); i++)
        beats.push_back(ram_beat(cfg, fill.addr + 64'(i * cfg.bus_bytes)));
      write_x(op, rand_range(1, 31), fold_line(cfg, beats));
      prog.add(op);
    endfunction

    // CSR read of minstret, or of mcycle followed by an overwrite of its
    // target so that no later value depends on the cycle count
    function void counter_read(bit cycles);
      tb_op_t op;
      int rd;
      rd = rand_range(1, 31);
      op = base_op();
      op.counter = cycles ? CsrMcycle : CsrMinstret;
      write_x(op, rd, cycles ? '0 : retired_count());
      prog.add(op);
      if (cycles) begin
        op = base_op();
        write_x(op, rd, mix(64'(rd), 64'(prog.ops.size()), 5));
        prog.add(op);
      end
    endfunction

    // Random stream with warm-line hits and counter reads mixed in
    function void seq_body(int length, bit counters);
      while (prog.ops.size() < length) begin
        int pick;
        pick = int'($urandom % 100);
        if (pick < 12 && warm_fills.size() > 0) use_line(int'($urandom % warm_fills.size()));
        else if (pick < 16 && counters) counter_read($urandom % 2);
        else random_body(prog.ops.size() + 20, 1);
      end
    endfunction
  endclass
