// ============================================================================
// opk_resync_copy.sv  State-copy walk from shadow to core state ports
// ============================================================================

module opk_resync_copy
  import opk_pkg::*;
#(
    parameter  opk_cfg_t    Cfg    = OpkCfgLarge,
    localparam int unsigned Xlen   = Cfg.xlen,
    localparam int unsigned IndexW = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // ------------------------------------------------------------------------
    // Control from the sequence engine
    // ------------------------------------------------------------------------
    input  logic                     start_i,
    input  logic                     abort_i,
    input  opk_copy_e                copy_i,
    input  logic      [NumCores-1:0] target_i,
    input  logic      [NumCores-1:0] lost_i,
    output logic                     busy_o,
    output logic                     done_o,

    // ------------------------------------------------------------------------
    // Shadow restore read port
    // ------------------------------------------------------------------------
    output logic                           rs_req_o,
    output opk_copy_e                      rs_copy_o,
    output opk_restore_kind_e              rs_kind_o,
    output logic              [IndexW-1:0] rs_index_o,
    input  logic                           rs_valid_i,
    input  logic              [  Xlen-1:0] rs_data_i,
    input  logic                           rs_priv_i,

    // ------------------------------------------------------------------------
    // Core state writes
    // ------------------------------------------------------------------------
    output logic [NumCores-1:0]               core_sw_valid_o,
    output logic [NumCores-1:0][         1:0] core_sw_target_o,
    output logic [NumCores-1:0][CsrAddrW-1:0] core_sw_index_o,
    output logic [NumCores-1:0][    Xlen-1:0] core_sw_value_o,
    output logic [NumCores-1:0]               core_sw_priv_o
);

  localparam logic [IndexW-1:0] LastReg = IndexW'(31);
  localparam logic [IndexW-1:0] LastCsr = IndexW'(OPK_CSR_MINSTRET);
  localparam logic [IndexW-1:0] FcsrSlot = IndexW'(OPK_CSR_FCSR);

  typedef struct packed {
    opk_restore_kind_e kind;
    logic [IndexW-1:0] index;
    logic              last;
  } item_t;

  typedef struct packed {
    opk_sw_target_e      target;
    logic [CsrAddrW-1:0] index;
    logic                last;
  } write_t;

  localparam int unsigned NumSlots = 2 ** CsrSlotW;

  typedef logic [CsrAddrW-1:0][NumSlots-1:0] csr_bits_t;

  function automatic csr_bits_t csr_bits();
    csr_bits_t                bits;
    logic      [CsrAddrW-1:0] addr;
    for (int slot = 0; slot < NumSlots; slot++) begin
      addr = opk_csr_addr(opk_csr_slot_e'(slot));
      for (int b = 0; b < CsrAddrW; b++) begin
        bits[b][slot] = addr[b];
      end
    end
    return bits;
  endfunction

  // CSR address bits by slot. The address is taken as an AND-OR of the
  // decoded slot, because synthesis reads a lookup on the slot as a ROM and
  // builds its output register without an enable.
  localparam csr_bits_t CsrBits = csr_bits();

  function automatic logic [CsrAddrW-1:0] csr_index(logic [CsrSlotW-1:0] slot);
    logic [CsrAddrW-1:0] index;
    for (int b = 0; b < CsrAddrW; b++) begin
      index[b] = |(CsrBits[b] & (NumSlots'(1) << slot));
    end
    return index;
  endfunction

  // ==========================================================================
  // Walk
  // ==========================================================================

  // Integer registers, FP registers, tracked CSRs with fcsr, mcycle and
  // minstret in slot order, then the PC with the privilege
  logic                     walk_q;
  item_t                    item_q;
  item_t                    item_next;
  opk_copy_e                copy_q;
  logic      [NumCores-1:0] target_q;

  always_comb begin
    item_next       = item_q;
    item_next.index = item_q.index + 1'b1;
    case (item_q.kind)
      OPK_RESTORE_INT: begin
        if (item_q.index == LastReg) begin
          item_next.kind  = Cfg.has_fp ? OPK_RESTORE_FP : OPK_RESTORE_CSR;
          item_next.index = '0;
        end
      end
      OPK_RESTORE_FP: begin
        if (item_q.index == LastReg) begin
          item_next.kind  = OPK_RESTORE_CSR;
          item_next.index = '0;
        end
      end
      OPK_RESTORE_CSR: begin
        if (item_q.index == LastCsr) begin
          item_next.kind  = OPK_RESTORE_PC;
          item_next.index = '0;
          item_next.last  = 1'b1;
        end else if (!Cfg.has_fp && (item_next.index == FcsrSlot)) begin
          item_next.index = FcsrSlot + 1'b1;
        end
      end
      default: ;
    endcase
  end

  logic  walk_d;
  item_t item_d;

  assign walk_d = !abort_i && (start_i || (walk_q && !item_q.last));
  assign item_d = abort_i ? item_q : start_i ?
      '{kind: OPK_RESTORE_INT, index: '0, last: 1'b0}
      : walk_q ? item_next : item_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q   <= OPK_COPY_LIVE;
      target_q <= '0;
    end else if (!abort_i && start_i) begin
      copy_q   <= copy_i;
      target_q <= target_i;
    end
  end

  assign rs_req_o   = walk_q;
  assign rs_copy_o  = copy_q;
  assign rs_kind_o  = item_q.kind;
  assign rs_index_o = item_q.index;

  // ==========================================================================
  // Read pipeline
  // ==========================================================================

  // Two stages follow the restore read latency, and the first of them turns
  // the item into the state-port target and index
  logic   read_valid_q;
  item_t  read_item_q;
  logic   data_valid_q;
  write_t data_write_q;
  write_t write_d;

  always_comb begin
    write_d.target = opk_sw_target_e'(read_item_q.kind);
    write_d.last   = read_item_q.last;
    case (read_item_q.kind)
      OPK_RESTORE_CSR: write_d.index = csr_index(read_item_q.index[CsrSlotW-1:0]);
      OPK_RESTORE_PC:  write_d.index = '0;
      default:         write_d.index = CsrAddrW'(read_item_q.index[RegIdxW-1:0]);
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (walk_q) begin
      read_item_q <= item_q;
    end
    if (read_valid_q) begin
      data_write_q <= write_d;
    end
  end

  // ==========================================================================
  // State-port output
  // ==========================================================================

  logic                          sw_valid_q;
  logic                          done_q;
  opk_sw_target_e                sw_target_q;
  logic           [CsrAddrW-1:0] sw_index_q;
  logic           [    Xlen-1:0] sw_value_q;
  logic                          sw_priv_q;

  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      sw_target_q <= data_write_q.target;
      sw_index_q  <= data_write_q.index;
      sw_value_q  <= rs_data_i;
      sw_priv_q   <= rs_priv_i && (data_write_q.target == OPK_SW_PC);
    end
  end

  // ==========================================================================
  // Valid group
  // ==========================================================================

  // The walk, the item and the stage valids share one enable, high when one
  // of them changes
  logic read_valid_d;
  logic data_valid_d;
  logic sw_valid_d;
  logic done_d;
  logic valid_load;

  assign read_valid_d = walk_q && !abort_i;
  assign data_valid_d = read_valid_q && !abort_i;
  assign sw_valid_d = data_valid_q && !abort_i;
  assign done_d = data_valid_q && data_write_q.last && !abort_i;

  assign valid_load = (walk_d != walk_q) || (item_d != item_q) || (read_valid_d != read_valid_q)
                   || (data_valid_d != data_valid_q) || (sw_valid_d != sw_valid_q)
                   || (done_d != done_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q       <= 1'b0;
      item_q       <= '{kind: OPK_RESTORE_INT, index: '0, last: 1'b0};
      read_valid_q <= 1'b0;
      data_valid_q <= 1'b0;
      sw_valid_q   <= 1'b0;
      done_q       <= 1'b0;
    end else if (valid_load) begin
      walk_q       <= walk_d;
      item_q       <= item_d;
      read_valid_q <= read_valid_d;
      data_valid_q <= data_valid_d;
      sw_valid_q   <= sw_valid_d;
      done_q       <= done_d;
    end
  end

  // A core lost after the take gets no further write. The mask is not
  // registered, because the write must stop within the synchronizer delay
  // of the Q-Channel inputs.
  for (genvar c = 0; c < NumCores; c++) begin : g_core
    assign core_sw_valid_o[c]  = sw_valid_q && target_q[c] && !lost_i[c];
    assign core_sw_target_o[c] = sw_target_q;
    assign core_sw_index_o[c]  = sw_index_q;
    assign core_sw_value_o[c]  = sw_value_q;
    assign core_sw_priv_o[c]   = sw_priv_q;
  end

  assign busy_o = walk_q || read_valid_q || data_valid_q || sw_valid_q;
  assign done_o = done_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset synchronously, which is intended here
  /* verilator lint_off SYNCASYNCNET */
  a_data_with_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid_q |-> rs_valid_i);

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);

  // One write per cycle from the first to the last item
  a_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sw_valid_q && !done_q && !abort_i |=> sw_valid_q || $past(
      abort_i
  ));

  a_pc_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_q |-> sw_valid_q && sw_target_q == OPK_SW_PC);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
