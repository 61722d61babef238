// ============================================================================
// opk_tb_top.sv  Top-level testbench of the lockstep subsystem
// ============================================================================

`include "opk_typedef.svh"

module opk_tb_top;

  import opk_pkg::*;
  import opk_tb_pkg::*;

`ifdef OPK_TB_SMALL
  localparam opk_build_e Build = OPK_BUILD_SMALL;
`else
  localparam opk_build_e Build = OPK_BUILD_LARGE;
`endif

  localparam opk_cfg_t Cfg = opk_cfg_of(Build);
  localparam int unsigned Lanes = Cfg.ret_lanes;
  localparam int unsigned Xlen = Cfg.xlen;
  localparam int unsigned AddrW = Cfg.axi_addr_w;
  localparam int unsigned DataW = Cfg.axi_data_w;
  localparam int unsigned StrbW = Cfg.axi_data_w / 8;
  localparam int unsigned IdW = Cfg.axi_id_w;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // DUT signals
  // ==========================================================================

  logic      [  NumCores-1:0][     Lanes-1:0]                 core_ret_valid;
  logic      [  NumCores-1:0][     Lanes-1:0][      Xlen-1:0] core_ret_pc;
  logic      [  NumCores-1:0][     Lanes-1:0]                 core_ret_rd_valid;
  logic      [  NumCores-1:0][     Lanes-1:0]                 core_ret_rd_fp;
  logic      [  NumCores-1:0][     Lanes-1:0][   RegIdxW-1:0] core_ret_rd_idx;
  logic      [  NumCores-1:0][     Lanes-1:0][      Xlen-1:0] core_ret_rd_value;
  logic      [  NumCores-1:0][     Lanes-1:0]                 core_ret_csr_valid;
  logic      [  NumCores-1:0][     Lanes-1:0][  CsrAddrW-1:0] core_ret_csr_addr;
  logic      [  NumCores-1:0][     Lanes-1:0][      Xlen-1:0] core_ret_csr_value;
  logic      [  NumCores-1:0][     Lanes-1:0]                 core_ret_trap_valid;
  logic      [  NumCores-1:0][     Lanes-1:0][TrapCauseW-1:0] core_ret_trap_cause;

  logic      [  NumCores-1:0]                                 core_aw_valid;
  logic      [  NumCores-1:0]                                 core_aw_ready;
  logic      [  NumCores-1:0][       IdW-1:0]                 core_aw_id;
  logic      [  NumCores-1:0][     AddrW-1:0]                 core_aw_addr;
  logic      [  NumCores-1:0][   AxiLenW-1:0]                 core_aw_len;
  logic      [  NumCores-1:0][  AxiSizeW-1:0]                 core_aw_size;
  logic      [  NumCores-1:0][           1:0]                 core_aw_burst;
  logic      [  NumCores-1:0]                                 core_aw_lock;
  logic      [  NumCores-1:0][ AxiCacheW-1:0]                 core_aw_cache;
  logic      [  NumCores-1:0][  AxiProtW-1:0]                 core_aw_prot;
  logic      [  NumCores-1:0][   AxiQosW-1:0]                 core_aw_qos;
  logic      [  NumCores-1:0]                                 core_w_valid;
  logic      [  NumCores-1:0]                                 core_w_ready;
  logic      [  NumCores-1:0][     DataW-1:0]                 core_w_data;
  logic      [  NumCores-1:0][     StrbW-1:0]                 core_w_strb;
  logic      [  NumCores-1:0]                                 core_w_last;
  logic      [  NumCores-1:0]                                 core_b_valid;
  logic      [  NumCores-1:0]                                 core_b_ready;
  logic      [  NumCores-1:0][       IdW-1:0]                 core_b_id;
  logic      [  NumCores-1:0][           1:0]                 core_b_resp;
  logic      [  NumCores-1:0]                                 core_ar_valid;
  logic      [  NumCores-1:0]                                 core_ar_ready;
  logic      [  NumCores-1:0][       IdW-1:0]                 core_ar_id;
  logic      [  NumCores-1:0][     AddrW-1:0]                 core_ar_addr;
  logic      [  NumCores-1:0][   AxiLenW-1:0]                 core_ar_len;
  logic      [  NumCores-1:0][  AxiSizeW-1:0]                 core_ar_size;
  logic      [  NumCores-1:0][           1:0]                 core_ar_burst;
  logic      [  NumCores-1:0]                                 core_ar_lock;
  logic      [  NumCores-1:0][ AxiCacheW-1:0]                 core_ar_cache;
  logic      [  NumCores-1:0][  AxiProtW-1:0]                 core_ar_prot;
  logic      [  NumCores-1:0][   AxiQosW-1:0]                 core_ar_qos;
  logic      [  NumCores-1:0]                                 core_r_valid;
  logic      [  NumCores-1:0]                                 core_r_ready;
  logic      [  NumCores-1:0][       IdW-1:0]                 core_r_id;
  logic      [  NumCores-1:0][     DataW-1:0]                 core_r_data;
  logic      [  NumCores-1:0][           1:0]                 core_r_resp;
  logic      [  NumCores-1:0]                                 core_r_last;

  logic      [  NumCores-1:0][    NumIrq-1:0]                 core_irq;
  logic      [  NumCores-1:0]                                 core_iack_valid;
  logic      [  NumCores-1:0][ IrqCauseW-1:0]                 core_iack_cause;

  logic      [  NumCores-1:0]                                 core_rst_n;
  logic      [  NumCores-1:0]                                 core_clk_en;
  logic      [  NumCores-1:0]                                 core_halt;
  logic      [  NumCores-1:0]                                 core_resume;
  logic      [  NumCores-1:0]                                 core_halted;
  logic      [  NumCores-1:0][      Xlen-1:0]                 core_resume_pc;
  logic      [  NumCores-1:0]                                 core_resume_priv;
  logic      [  NumCores-1:0]                                 core_sw_valid;
  logic      [  NumCores-1:0][           1:0]                 core_sw_target;
  logic      [  NumCores-1:0][  CsrAddrW-1:0]                 core_sw_index;
  logic      [  NumCores-1:0][      Xlen-1:0]                 core_sw_value;
  logic      [  NumCores-1:0]                                 core_sw_priv;
  logic      [  NumCores-1:0]                                 core_inv;
  logic      [  NumCores-1:0]                                 core_inv_done;

  logic      [  NumCores-1:0]                                 core_qreqn;
  logic      [  NumCores-1:0]                                 core_qacceptn;
  logic      [  NumCores-1:0]                                 core_qdeny;
  logic      [  NumCores-1:0]                                 core_qactive;

  logic                                                       m_aw_valid;
  logic                                                       m_aw_ready;
  logic      [       IdW-1:0]                                 m_aw_id;
  logic      [     AddrW-1:0]                                 m_aw_addr;
  logic      [   AxiLenW-1:0]                                 m_aw_len;
  logic      [  AxiSizeW-1:0]                                 m_aw_size;
  logic      [           1:0]                                 m_aw_burst;
  logic                                                       m_aw_lock;
  logic      [ AxiCacheW-1:0]                                 m_aw_cache;
  logic      [  AxiProtW-1:0]                                 m_aw_prot;
  logic      [   AxiQosW-1:0]                                 m_aw_qos;
  logic                                                       m_w_valid;
  logic                                                       m_w_ready;
  logic      [     DataW-1:0]                                 m_w_data;
  logic      [     StrbW-1:0]                                 m_w_strb;
  logic                                                       m_w_last;
  logic                                                       m_b_valid;
  logic                                                       m_b_ready;
  logic      [       IdW-1:0]                                 m_b_id;
  logic      [           1:0]                                 m_b_resp;
  logic                                                       m_ar_valid;
  logic                                                       m_ar_ready;
  logic      [       IdW-1:0]                                 m_ar_id;
  logic      [     AddrW-1:0]                                 m_ar_addr;
  logic      [   AxiLenW-1:0]                                 m_ar_len;
  logic      [  AxiSizeW-1:0]                                 m_ar_size;
  logic      [           1:0]                                 m_ar_burst;
  logic                                                       m_ar_lock;
  logic      [ AxiCacheW-1:0]                                 m_ar_cache;
  logic      [  AxiProtW-1:0]                                 m_ar_prot;
  logic      [   AxiQosW-1:0]                                 m_ar_qos;
  logic                                                       m_r_valid;
  logic                                                       m_r_ready;
  logic      [       IdW-1:0]                                 m_r_id;
  logic      [     DataW-1:0]                                 m_r_data;
  logic      [           1:0]                                 m_r_resp;
  logic                                                       m_r_last;

  logic      [    NumIrq-1:0]                                 irq;
  logic                                                       irq_ack_valid;
  logic      [ IrqCauseW-1:0]                                 irq_ack_cause;

  logic                                                       apb_psel;
  logic                                                       apb_penable;
  logic                                                       apb_pwrite;
  logic      [  ApbAddrW-1:0]                                 apb_paddr;
  logic      [  ApbDataW-1:0]                                 apb_pwdata;
  logic      [ApbDataW/8-1:0]                                 apb_pstrb;
  logic      [           2:0]                                 apb_pprot;
  logic      [  ApbDataW-1:0]                                 apb_prdata;
  logic                                                       apb_pready;
  logic                                                       apb_pslverr;

  logic                                                       err_p;
  logic                                                       err_n;
  logic                                                       fcu_valid;
  logic                                                       fcu_ready;
  logic      [FaultCodeW-1:0]                                 fcu_code;
  logic                                                       safe_state;
  opk_mode_e                                                  mode;

  logic      [     Lanes-1:0]                                 mon_valid;
  logic      [     Lanes-1:0][      Xlen-1:0]                 mon_pc;
  logic      [     Lanes-1:0]                                 mon_rd_valid;
  logic      [     Lanes-1:0]                                 mon_rd_fp;
  logic      [     Lanes-1:0][   RegIdxW-1:0]                 mon_rd_idx;
  logic      [     Lanes-1:0][      Xlen-1:0]                 mon_rd_value;
  logic      [     Lanes-1:0]                                 mon_csr_valid;
  logic      [     Lanes-1:0][  CsrAddrW-1:0]                 mon_csr_addr;
  logic      [     Lanes-1:0][      Xlen-1:0]                 mon_csr_value;
  logic      [     Lanes-1:0]                                 mon_trap_valid;
  logic      [     Lanes-1:0][TrapCauseW-1:0]                 mon_trap_cause;

  // ==========================================================================
  // DUT
  // ==========================================================================

  opk_tmr_top #(
      .Build(Build)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .core_ret_valid_i     (core_ret_valid),
      .core_ret_pc_i        (core_ret_pc),
      .core_ret_rd_valid_i  (core_ret_rd_valid),
      .core_ret_rd_fp_i     (core_ret_rd_fp),
      .core_ret_rd_idx_i    (core_ret_rd_idx),
      .core_ret_rd_value_i  (core_ret_rd_value),
      .core_ret_csr_valid_i (core_ret_csr_valid),
      .core_ret_csr_addr_i  (core_ret_csr_addr),
      .core_ret_csr_value_i (core_ret_csr_value),
      .core_ret_trap_valid_i(core_ret_trap_valid),
      .core_ret_trap_cause_i(core_ret_trap_cause),
      .core_aw_valid_i      (core_aw_valid),
      .core_aw_ready_o      (core_aw_ready),
      .core_aw_id_i         (core_aw_id),
      .core_aw_addr_i       (core_aw_addr),
      .core_aw_len_i        (core_aw_len),
      .core_aw_size_i       (core_aw_size),
      .core_aw_burst_i      (core_aw_burst),
      .core_aw_lock_i       (core_aw_lock),
      .core_aw_cache_i      (core_aw_cache),
      .core_aw_prot_i       (core_aw_prot),
      .core_aw_qos_i        (core_aw_qos),
      .core_w_valid_i       (core_w_valid),
      .core_w_ready_o       (core_w_ready),
      .core_w_data_i        (core_w_data),
      .core_w_strb_i        (core_w_strb),
      .core_w_last_i        (core_w_last),
      .core_b_valid_o       (core_b_valid),
      .core_b_ready_i       (core_b_ready),
      .core_b_id_o          (core_b_id),
      .core_b_resp_o        (core_b_resp),
      .core_ar_valid_i      (core_ar_valid),
      .core_ar_ready_o      (core_ar_ready),
      .core_ar_id_i         (core_ar_id),
      .core_ar_addr_i       (core_ar_addr),
      .core_ar_len_i        (core_ar_len),
      .core_ar_size_i       (core_ar_size),
      .core_ar_burst_i      (core_ar_burst),
      .core_ar_lock_i       (core_ar_lock),
      .core_ar_cache_i      (core_ar_cache),
      .core_ar_prot_i       (core_ar_prot),
      .core_ar_qos_i        (core_ar_qos),
      .core_r_valid_o       (core_r_valid),
      .core_r_ready_i       (core_r_ready),
      .core_r_id_o          (core_r_id),
      .core_r_data_o        (core_r_data),
      .core_r_resp_o        (core_r_resp),
      .core_r_last_o        (core_r_last),
      .core_irq_o           (core_irq),
      .core_iack_valid_i    (core_iack_valid),
      .core_iack_cause_i    (core_iack_cause),
      .core_rst_no          (core_rst_n),
      .core_clk_en_o        (core_clk_en),
      .core_halt_o          (core_halt),
      .core_resume_o        (core_resume),
      .core_halted_i        (core_halted),
      .core_resume_pc_i     (core_resume_pc),
      .core_resume_priv_i   (core_resume_priv),
      .core_sw_valid_o      (core_sw_valid),
      .core_sw_target_o     (core_sw_target),
      .core_sw_index_o      (core_sw_index),
      .core_sw_value_o      (core_sw_value),
      .core_sw_priv_o       (core_sw_priv),
      .core_inv_o           (core_inv),
      .core_inv_done_i      (core_inv_done),
      .core_qreqn_o         (core_qreqn),
      .core_qacceptn_i      (core_qacceptn),
      .core_qdeny_i         (core_qdeny),
      .core_qactive_i       (core_qactive),
      .m_aw_valid_o         (m_aw_valid),
      .m_aw_ready_i         (m_aw_ready),
      .m_aw_id_o            (m_aw_id),
      .m_aw_addr_o          (m_aw_addr),
      .m_aw_len_o           (m_aw_len),
      .m_aw_size_o          (m_aw_size),
      .m_aw_burst_o         (m_aw_burst),
      .m_aw_lock_o          (m_aw_lock),
      .m_aw_cache_o         (m_aw_cache),
      .m_aw_prot_o          (m_aw_prot),
      .m_aw_qos_o           (m_aw_qos),
      .m_w_valid_o          (m_w_valid),
      .m_w_ready_i          (m_w_ready),
      .m_w_data_o           (m_w_data),
      .m_w_strb_o           (m_w_strb),
      .m_w_last_o           (m_w_last),
      .m_b_valid_i          (m_b_valid),
      .m_b_ready_o          (m_b_ready),
      .m_b_id_i             (m_b_id),
      .m_b_resp_i           (m_b_resp),
      .m_ar_valid_o         (m_ar_valid),
      .m_ar_ready_i         (m_ar_ready),
      .m_ar_id_o            (m_ar_id),
      .m_ar_addr_o          (m_ar_addr),
      .m_ar_len_o           (m_ar_len),
      .m_ar_size_o          (m_ar_size),
      .m_ar_burst_o         (m_ar_burst),
      .m_ar_lock_o          (m_ar_lock),
      .m_ar_cache_o         (m_ar_cache),
      .m_ar_prot_o          (m_ar_prot),
      .m_ar_qos_o           (m_ar_qos),
      .m_r_valid_i          (m_r_valid),
      .m_r_ready_o          (m_r_ready),
      .m_r_id_i             (m_r_id),
      .m_r_data_i           (m_r_data),
      .m_r_resp_i           (m_r_resp),
      .m_r_last_i           (m_r_last),
      .irq_i                (irq),
      .irq_ack_valid_o      (irq_ack_valid),
      .irq_ack_cause_o      (irq_ack_cause),
      .apb_psel_i           (apb_psel),
      .apb_penable_i        (apb_penable),
      .apb_pwrite_i         (apb_pwrite),
      .apb_paddr_i          (apb_paddr),
      .apb_pwdata_i         (apb_pwdata),
      .apb_pstrb_i          (apb_pstrb),
      .apb_pprot_i          (apb_pprot),
      .apb_prdata_o         (apb_prdata),
      .apb_pready_o         (apb_pready),
      .apb_pslverr_o        (apb_pslverr),
      .err_p_o              (err_p),
      .err_n_o              (err_n),
      .fcu_valid_o          (fcu_valid),
      .fcu_ready_i          (fcu_ready),
      .fcu_code_o           (fcu_code),
      .safe_state_o         (safe_state),
      .mode_o               (mode),
      .mon_valid_o          (mon_valid),
      .mon_pc_o             (mon_pc),
      .mon_rd_valid_o       (mon_rd_valid),
      .mon_rd_fp_o          (mon_rd_fp),
      .mon_rd_idx_o         (mon_rd_idx),
      .mon_rd_value_o       (mon_rd_value),
      .mon_csr_valid_o      (mon_csr_valid),
      .mon_csr_addr_o       (mon_csr_addr),
      .mon_csr_value_o      (mon_csr_value),
      .mon_trap_valid_o     (mon_trap_valid),
      .mon_trap_cause_o     (mon_trap_cause)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================

  tb_cfg           cfg;
  tb_program       prog;
  tb_model         model;
  tb_core          cores               [NumCores];
  tb_plant         plant;
  tb_fault_t       faults              [       $];

  int unsigned     cycle;
  int              special_op;
  int unsigned     fail_count;
  string           fail_text;
  int unsigned     fail_cycle;
  int unsigned     code_fail_count;
  string           code_fail_text;
  bit              running;
  bit              measure_assert;
  int              reset_at;
  bit              safe_seen;
  int unsigned     safe_cycle;
  int unsigned     end_cycle;

  // Scoreboard positions
  int unsigned     mon_count;
  int unsigned     aw_count;
  int unsigned     w_count;
  int unsigned     ar_count;
  int unsigned     iack_count;

  // Fault codes seen at the collection unit
  opk_fault_code_t codes               [       $];

  // Measurements, in testbench cycles
  int unsigned     ret_time            [NumCores] [$];
  int unsigned     aw_time             [NumCores] [$];
  int unsigned     w_time              [NumCores] [$];
  int unsigned     mon_time            [int];
  int unsigned     w_shown_time        [int];
  int unsigned     ar_time             [NumCores] [$];
  int unsigned     iack_time           [NumCores] [$];
  int unsigned     r_seen_time         [NumCores] [$];
  int unsigned     b_seen_time         [NumCores] [$];
  bit              r_shown             [NumCores];
  bit              b_shown             [NumCores];
  int unsigned     m_r_time            [       $];
  int unsigned     m_b_time            [       $];
  bit              m_aw_shown;
  bit              m_w_shown;
  bit              m_ar_shown;
  int              max_ret_latency;
  int              max_aw_latency;
  int              max_w_latency;
  int              max_ar_latency;
  int              max_iack_latency;
  int              max_r_latency       [NumCores];
  int              max_b_latency       [NumCores];
  int              max_irq_latency;
  int unsigned     irq_rise_time       [       $];
  int unsigned     core0_irq_rise      [       $];
  int unsigned     r_beats;
  int unsigned     r_run;
  int unsigned     r_longest_run;
  int unsigned     r_stall_cycles;
  int unsigned     r_timeline_errors;
  logic            irq_previous;
  logic            core0_irq_previous;
  logic [NumCores-1:0] halt_previous;

  int unsigned     cycles_out_of_reset;
  bit              check_first_cycle;
  bit              bursty;
  bit              present_stale;

  // Register access, sub-results and added checks
  tb_regs          regs;
  string           extra_names         [       $];
  int unsigned     extra_count         [string];
  string           extra_text          [string];
  int unsigned     extra_cycle         [string];
  string           apb_result;
  logic [    11:0] prologue_addr       [       $];
  logic [    31:0] prologue_data       [       $];
  bit              prologue_busy;
  int              prologue_done_cycle;
  bit              register_busy;
  bit              register_test;
  bit              check_counters;
  bit              shift_check;
  bit              fcu_hold;
  int              all_run_cycle;
  int              release_cycle       [NumCores];
  int unsigned     inbound_errors;
  int              fault_inject_cycle;
  int unsigned     apb_accesses;
  bit              apb_trace;
  int              same_cycle_op;

  // RREADY window edge: faults the model does not see, and R takes per core
  tb_fault_t       core_faults         [       $];
  int              window_core;
  int              window_lag;
  int unsigned     r_take_own          [NumCores] [$];

  // Previous-cycle voted master, for stability checks
  logic            prev_aw_stall;
  logic            prev_w_stall;
  logic            prev_ar_stall;
  tb_ax_t          prev_aw;
  tb_w_t           prev_w;
  tb_ax_t          prev_ar;

  // ==========================================================================
  // Coverage
  // ==========================================================================

  int unsigned     cover_hits          [string];

  covergroup cg_fault with function sample (int core, int kind);
    cp_core: coverpoint core {bins core[] = {[0 : 2]};}
    cp_kind: coverpoint kind {bins kind[] = {[1 : 13]};}
    cx_core_kind: cross cp_core, cp_kind;
  endgroup

  covergroup cg_code with function sample (int kind, int lane, int core);
    cp_kind: coverpoint kind {bins kind[] = {[0 : 18]};}
    cp_lane: coverpoint lane {bins lane[] = {[0 : 5]};}
    cp_core: coverpoint core {bins core[] = {[0 : 3]};}
    cx_kind_lane: cross cp_kind, cp_lane;
  endgroup

  covergroup cg_run with function sample (int stagger, int build);
    cp_stagger: coverpoint stagger {bins stagger[] = {[0 : 3]};}
    cp_build: coverpoint build {bins build[] = {[0 : 1]};}
    cx_stagger_build: cross cp_stagger, cp_build;
  endgroup

  covergroup cg_retire with function sample (int lanes_valid);
    cp_group: coverpoint lanes_valid {bins one = {1}; bins two = {3};}
  endgroup

  cg_fault  cover_fault;
  cg_code   cover_code;
  cg_run    cover_run;
  cg_retire cover_retire;

  function automatic void hit(string name);
    if (cover_hits.exists(name)) cover_hits[name]++;
    else cover_hits[name] = 1;
  endfunction

  // ==========================================================================
  // Failure reporting
  // ==========================================================================

  function automatic void fail(string what, string expected, string seen);
    if (fail_count == 0) begin
      fail_text  = $sformatf("expected %s %s seen %s", what, expected, seen);
      fail_cycle = cycle;
    end
    fail_count++;
    if (fail_count <= 5)
      $display("ERROR cycle=%0d %s expected %s seen %s", cycle, what, expected, seen);
  endfunction

  function automatic void add_result(string result);
    extra_names.push_back(result);
    extra_count[result] = 0;
  endfunction

  function automatic void sub_fail(string result, string what, string expected, string seen);
    if (!extra_count.exists(result)) add_result(result);
    if (extra_count[result] == 0) begin
      extra_text[result]  = $sformatf("expected %s %s seen %s", what, expected, seen);
      extra_cycle[result] = cycle;
    end
    extra_count[result]++;
    if (extra_count[result] <= 5)
      $display("ERROR cycle=%0d %s: %s expected %s seen %s", cycle, result, what, expected, seen);
  endfunction

  // Register checks report to the main result or to a sub-result
  function automatic void check_fail(string what, string expected, string seen);
    if (apb_result == "") fail(what, expected, seen);
    else sub_fail(apb_result, what, expected, seen);
  endfunction

  function automatic void code_fail(string expected, string seen);
    if (code_fail_count == 0) code_fail_text = $sformatf("expected %s seen %s", expected, seen);
    code_fail_count++;
  endfunction

`include "opk_tb_seq.svh"
`include "opk_tb_master_hold.svh"
`include "opk_tb_full_rate.svh"
`include "opk_tb_bucket_leak.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================

  function automatic int find_op(int from, int kind);
    for (int i = from; i < prog.ops.size(); i++) begin
      tb_op_t op;
      op = prog.ops[i];
      case (kind)
        0:
        if (op.kind == OP_REC && op.mem == MEM_NONE && op.rec.rd_valid && !op.rec.trap_valid)
          return i;
        1: if (op.kind == OP_REC && op.mem == MEM_STORE && !is_device(op.addr)) return i;
        2: if (op.kind == OP_REC && op.mem == MEM_LOAD && !is_device(op.addr)) return i;
        3: if (op.kind == OP_IRQ) return i;
        4: if (op.kind == OP_STALL) return i;
        6:
        if (op.kind == OP_REC && op.mem == MEM_NONE && !op.rec.trap_valid &&
               (i == 0 || !prog.ops[i-1].pair))
          return i;
        5:
        if (op.kind == OP_REC && op.mem == MEM_NONE && op.rec.rd_valid && !op.rec.rd_fp &&
               op.rs1 > 0 && !op.rec.trap_valid)
          return i;
        default: return i;
      endcase
    end
    return -1;
  endfunction

  function automatic void add_fault(int core, tb_fault_kind_e kind, int at_op, int bit_index);
    tb_fault_t fault;
    fault.core = core;
    fault.kind = kind;
    fault.at_op = at_op;
    fault.bit_index = bit_index;
    fault.reg_index = 0;
    fault.delay = (kind inside {FLT_SLOW_RREADY, FLT_SLOW_BREADY}) ? 30 : 20;
    if (kind == FLT_CORRUPT_REG) begin
      int reader;
      int writer;
      reader = at_op;
      fault.reg_index = prog.ops[reader].rs1;
      writer = 0;
      for (int i = 0; i < reader; i++)
      if (prog.ops[i].rec.rd_valid && !prog.ops[i].rec.rd_fp &&
            int'(prog.ops[i].rec.rd_idx) == fault.reg_index)
        writer = i;
      fault.at_op = (reader - 4 > writer) ? reader - 4 : writer + 1;
    end
    if (at_op < 0) begin
      fail("setup", "fault position", "none in program");
      return;
    end
    faults.push_back(fault);
    cover_fault.sample(core, int'(kind));
    hit($sformatf("fault.c%0d.%s", core, fault_name(kind)));
  endfunction

  // Single-fault command from its test-name word
  function automatic void single_fault(string kind, int core, int from);
    int at;
    int bit_index;
    bit_index = int'($urandom % Xlen);
    case (kind)
      "flip_wb": add_fault(core, FLT_FLIP_WB, find_op(from, 0), bit_index);
      "corrupt_reg": add_fault(core, FLT_CORRUPT_REG, find_op(from, 5), bit_index);
      "wrong_aw": add_fault(core, FLT_WRONG_ADDR, find_op(from, 1), 6);
      "wrong_ar": add_fault(core, FLT_WRONG_ADDR, find_op(from, 2), 6);
      "flip_w": begin
        at = find_op(from, 1);
        if (at >= 0)
          bit_index = 8 * int'(prog.ops[at].addr % cfg.bus_bytes) +
              int'($urandom % (8 * prog.ops[at].size));
        add_fault(core, FLT_FLIP_W, at, bit_index);
      end
      "hang": add_fault(core, FLT_HANG, find_op(from, 6), 0);
      "late": add_fault(core, FLT_LATE, find_op(from, 6), 0);
      "run_ahead": add_fault(core, FLT_RUN_AHEAD, special_op, 0);
      "skip_irq": add_fault(core, FLT_SKIP_IRQ, find_op(from, 3), 0);
      "lone_ar": add_fault(core, FLT_SPURIOUS_AR, special_op, 0);
      "lone_ret": add_fault(core, FLT_SPURIOUS_RET, special_op, 0);
      "slow_rready": add_fault(core, FLT_SLOW_RREADY, special_op, 0);
      "slow_bready": add_fault(core, FLT_SLOW_BREADY, special_op, 0);
      default: fail("setup", "known fault kind", kind);
    endcase
  endfunction

  function automatic tb_program make_random(int length, string special, int torque_base);
    tb_gen gen;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    gen.torque_reads = torque_base;
    special_op = -1;
    if (special == "first_access") begin
      tb_op_t op;
      gen.load_op();
      op = gen.base_op();
      op.mem = MEM_STORE;
      op.size = int'(Xlen / 8);
      op.addr = StoreBase;
      op.data = '0;
      gen.prog.add(op);
    end
    gen.prologue();
    gen.random_body(length / 3, 1);
    if (special == "run_ahead") begin
      special_op = gen.prog.ops.size();
      gen.stall_op(60);
      gen.alu_burst(48);
    end else if (special == "lone") begin
      special_op = gen.prog.ops.size();
      gen.stall_op(int'(cfg.hang_time) + 150);
      gen.alu_burst(8);
    end else if (special == "slow_r") begin
      // Fill beats arrive while every core stalls, so no retire waits on them
      for (int i = 0; i < int'(cfg.outstanding); i++) gen.fill_op();
      special_op = gen.prog.ops.size();
      gen.stall_op(150);
      while (gen.open_fills.size() > 0) gen.use_op();
    end else if (special == "slow_b") begin
      for (int i = 0; i < 3; i++) gen.random_store();
      special_op = gen.prog.ops.size();
      gen.stall_op(150);
    end else if (special == "fills") begin
      special_op = gen.prog.ops.size();
      for (int i = 0; i < int'(cfg.outstanding); i++) gen.fill_op();
      gen.alu_burst(4);
      while (gen.open_fills.size() > 0) gen.use_op();
    end
    gen.random_body(length, 1);
    gen.end_op();
    gen.prog.name = "random";
    return gen.prog;
  endfunction

  function automatic tb_program make_full_rate(int blocks);
    tb_gen gen;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    special_op = -1;
    gen.prologue();
    gen.full_rate_body(blocks);
    gen.end_op();
    gen.prog.name = "full_rate";
    return gen.prog;
  endfunction

  function automatic void setup_test();
    string test;
    string words[$];
    string part;
    int length;
    test   = cfg.test;
    length = 1500;

    // Split the test name at underscores
    part   = "";
    for (int i = 0; i < test.len(); i++) begin
      if (test[i] == "_") begin
        words.push_back(part);
        part = "";
      end else begin
        part = {part, string'(test[i])};
      end
    end
    words.push_back(part);

    measure_assert = 0;
    shift_check = 0;
    register_test = 0;
    fcu_hold = 0;
    same_cycle_op = -1;
    window_core = -1;
    window_lag = 0;
    seq_clear();
    master_hold_clear();
    full_rate_clear();
    leak_clear();
    check_first_cycle = (test == "reset_ready");
    present_stale = (test == "reset_stale");
    reset_at = -1;
    if (test == "trace") begin
      tb_trace_loader loader;
      loader = new(cfg);
      prog   = loader.load(cfg.trace);
      if (prog == null) begin
        fail("trace", "parsed trace", loader.error);
        prog = new();
      end
    end else if (test == "latency") begin
      prog = make_random(length, "fills", 0);
      measure_assert = 1;
    end else if (words[0] == "single" && words.size() >= 3) begin
      string kind;
      int core;
      kind = words[1];
      for (int i = 2; i < words.size() - 1; i++) kind = {kind, "_", words[i]};
      core = words[words.size()-1].substr(1, 1).atoi();
      if (kind == "run_ahead") prog = make_random(length, "run_ahead", 0);
      else if (kind == "lone_ar" || kind == "lone_ret") prog = make_random(length, "lone", 0);
      else if (kind == "slow_rready") prog = make_random(length, "slow_r", 0);
      else if (kind == "slow_bready") prog = make_random(length, "slow_b", 0);
      else prog = make_random(length, "", 0);
      single_fault(kind, core, prog.ops.size() / 3);
    end else if (test == "random_fault") begin
      string kinds[$];
      string kind;
      int core;
      int from;
      kinds = '{
          "flip_wb",
          "corrupt_reg",
          "wrong_aw",
          "wrong_ar",
          "flip_w",
          "hang",
          "late",
          "skip_irq"
      };
      prog = make_random(length, "", 0);
      kind = kinds[$urandom%kinds.size()];

      // The position is drawn before the core, as the seeds of the run list
      // expect. A program may have no interrupt point past that op, and the
      // kind is then drawn again.
      from = int'(prog.ops.size() / 4 + $urandom % (prog.ops.size() / 2));
      core = int'($urandom % 3);
      while (kind == "skip_irq" && find_op(from, 3) < 0) kind = kinds[$urandom%kinds.size()];
      single_fault(kind, core, from);
      $display("INFO random_fault kind=%s core=%0d op=%0d", kind, faults[0].core, faults[0].at_op);
    end else if (test == "double_word") begin
      int at;
      int first_bit;
      prog = make_random(length, "", 0);
      at = find_op(prog.ops.size() / 3, 0);
      first_bit = int'($urandom % Xlen);
      add_fault(0, FLT_FLIP_WB, at, first_bit);
      add_fault(1, FLT_FLIP_WB, at, (first_bit + 1 + int'($urandom % (Xlen - 1))) % Xlen);
    end else if (test == "split_ret") begin
      // The second fault falls inside the resynchronization of the first
      // core, while the drain waits for line fills
      int first;
      int from;
      prog  = make_seq_program(2000, "fills_long", 0, from);
      first = find_op(special_op, 6);
      add_fault(0, FLT_HANG, first, 0);
      add_fault(1, FLT_FLIP_WB, find_op(first + 40, 6), int'($urandom % Xlen));
    end else if (test == "split_aw") begin
      // Stores behind the first fault wait for AW until the halt
      int first;
      int from;
      prog  = make_seq_program(2000, "stores", 0, from);
      first = find_op(special_op, 0);
      add_fault(2, FLT_FLIP_WB, first, int'($urandom % Xlen));
      add_fault(0, FLT_WRONG_ADDR, find_op(first + 10, 1), 6);
    end else if (test == "same_cycle") begin
      // One store: core 0 flips its W data, core 1 its retire record
      int at;
      prog = make_random(length, "", 0);
      at = find_op(prog.ops.size() / 3, 1);
      add_fault(0, FLT_FLIP_W, at, 8 * int'(prog.ops[at].addr % cfg.bus_bytes) +
                int'($urandom % (8 * prog.ops[at].size)));
      add_fault(1, FLT_FLIP_PC, at, 2 + int'($urandom % 20));
      same_cycle_op = at;
    end else if (test == "common_lane" || test == "common_lane_low") begin
      // One store: core 0 flips a bit of one of its copies, cores 1 and 2
      // different bits of the other, so one lane charges one core and the
      // other two in the cycle that core 2's copies arrive. Two cores are
      // charged on W in common_lane and on RET0 in common_lane_low.
      int at;
      int low;
      int width;
      int first;
      int pc_first;
      prog = make_random(length, "", 0);
      at = find_op(prog.ops.size() / 3, 1);
      low = 8 * int'(prog.ops[at].addr % cfg.bus_bytes);
      width = 8 * int'(prog.ops[at].size);
      first = int'($urandom % width);
      pc_first = int'($urandom % 20);
      if (test == "common_lane") begin
        add_fault(0, FLT_FLIP_PC, at, 2 + pc_first);
        add_fault(1, FLT_FLIP_W, at, low + first);
        add_fault(2, FLT_FLIP_W, at, low + (first + 1 + int'($urandom % (width - 1))) % width);
      end else begin
        add_fault(0, FLT_FLIP_W, at, low + first);
        add_fault(1, FLT_FLIP_PC, at, 2 + pc_first);
        add_fault(2, FLT_FLIP_PC, at, 2 + (pc_first + 1 + int'($urandom % 19)) % 20);
      end
      same_cycle_op = at;
    end else if (test == "rready_window_in" || test == "rready_window_out") begin
      // Core 1 takes a read beat 8 (in) or 9 (out) cycles after the others
      prog = make_random(length, "slow_r", 0);
      window_core = 1;
      window_lag = (test == "rready_window_in") ? 8 : 9;
      add_fault(window_core, FLT_SLOW_RREADY, special_op, 0);
      faults[0].delay = window_lag - 1;
      if (window_lag == 8) begin
        core_faults.push_back(faults[0]);
        faults.delete();
      end
    end else if (test == "fault_free") begin
      prog = make_random(length, "", 0);
    end else if (test == "full_rate" || test == "latency_full_rate") begin
      // Every retire lane busy, stores and fills spaced for this plant latency
      cfg.latency = 16;
      cfg.fill_beside_retire = 1;
      prog = make_full_rate(FullRateBlocks);
      full_rate_check = (test == "latency_full_rate");
    end else if (test == "backpressure") begin
      prog   = make_random(length, "", 0);
      bursty = 1;
    end else if (test == "rready_hold") begin
      prog = make_random(length, "", 0);
      cfg.rready_hold = 10;
    end else if (test == "reset_mid") begin
      prog = make_random(length, "first_access", 0);
      reset_at = 1500 + int'($urandom % 500);
    end else if (test == "reset_ready" || test == "reset_stale") begin
      prog = make_random(length, "first_access", 0);
      reset_at = 1200 + int'($urandom % 500);
    end else if (test == "first_access") begin
      prog = make_random(length, "first_access", 0);
    end else if (words[0] == "stagger" && words.size() == 2) begin
      // Domains held off at boot while STAGGER is written
      prog = make_random(length, "fills", 0);
      measure_assert = 1;
      shift_check = 1;
      cfg.stagger = words[1].substr(1, 1).atoi();
      prologue(RegStagger, cfg.stagger);
      hold_domains(40, 55, 47);
    end else if (test == "regs") begin
      prog = make_random(length, "", 0);
      register_test = 1;
      hold_domains(32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    end else if (test == "counter_clear") begin
      prog = make_random(length, "", 0);
      single_fault("flip_wb", 1, prog.ops.size() / 3);
    end else if (signal_resync_setup(test, length)) begin
      // SIGNAL_MASK with RESYNC_DONE alone
    end else if (test == "signal_mask") begin
      prog = make_random(length, "", 0);
      single_fault("flip_wb", 0, prog.ops.size() / 3);
      prologue(RegSignalMask, FaultKindMask & ~((32'd1 << OPK_FAULT_VALUE) |
                                                (32'd1 << OPK_FAULT_TRANSIENT) |
                                                (32'd1 << OPK_FAULT_RESYNC_DONE)));
    end else if (stuck_setup(test, words)) begin
      // Self-test compare stuck on one lane
    end else if (throughput_setup(test, words)) begin
      // Trace throughput in TMR and dual mode
    end else if (words[0] == "self" && words.size() >= 3 && words[1] == "test") begin
      // self_test_rN, or self_test_rN_KIND_cC with one fault
      prog = make_random(length, "", 0);
      prologue(RegSelfTestRate, words[2].substr(1, words[2].len() - 1).atoi());
      hold_domains(30, 30, 30);
      if (words.size() >= 5) begin
        string kind;
        kind = words[3];
        for (int i = 4; i < words.size() - 1; i++) kind = {kind, "_", words[i]};
        single_fault(kind, words[words.size()-1].substr(1, 1).atoi(), prog.ops.size() / 3);
      end
    end else if (test == "safe_state" || test == "safe_reset") begin
      // Both flips land while the line fills are outstanding
      int at;
      int first_bit;
      prog = make_random(length, "fills", 0);
      at = find_op(special_op, 0);
      first_bit = int'($urandom % Xlen);
      add_fault(0, FLT_FLIP_WB, at, first_bit);
      add_fault(1, FLT_FLIP_WB, at, (first_bit + 1 + int'($urandom % (Xlen - 1))) % Xlen);
    end else if (master_hold_setup(test, words)) begin
      // Resynchronization with the voted master held off
    end else if (seq_setup(test, words)) begin
      // Resynchronization tests
    end else if (leak_setup(test, words)) begin
      // Bucket drain between two transient faults
    end else if (ack_cases_setup(test, words)) begin
      // Acknowledges in a rejoin storm and in the safe state
    end else if (safe_dual_setup(test, words)) begin
      // Dual-mode safe state with held requests, and the write limit
    end else if (dual_defect_setup(test, words)) begin
      // Dual-mode acknowledges, fill latency and stagger changes
    end else if (dual_setup(test, words)) begin
      // Dual-mode, rollback and rejoin tests
    end else if (regs_setup(test, words)) begin
      // Register, parity, code and walk tests
    end else if (sweep_setup(test, words)) begin
      // Register map sweep
    end else if (cover_setup(test, words)) begin
      // Bus-lane charges, decisions and self test in sequences
    end else if (lone_wait_setup(test, words)) begin
      // Lone bus copies behind slots that wait on the master or the limit
    end else if (recovery_defects_setup(test, words)) begin
      // Second faults and domain losses at the end of a recovery
    end else begin
      fail("setup", "known test", test);
      prog = new();
    end

    // Counters and buckets are read at the end of every run but the dual-mode
    // ones. A run with a fault raises the leak period so that no drain falls
    // inside the run and the buckets can be predicted exactly.
    check_counters = !dual_active() && !leak_test;
    if (check_counters && faults.size() > 0) prologue(RegLeakPeriod, 32'hFFFF);

    // Backpressure on every channel, for this test or any test on request
    if (bursty) begin
      cfg.mem_ready_off  = 30;
      cfg.mem_resp_gap   = 30;
      cfg.core_ready_off = 25;
      cfg.fcu_ready_off  = 50;
    end
  endfunction

  function automatic void prologue(logic [11:0] addr, logic [31:0] data);
    prologue_addr.push_back(addr);
    prologue_data.push_back(data);
  endfunction

  // Power domains come out of reset stopped and run after their own delays
  function automatic void hold_domains(int unsigned hold0, int unsigned hold1,
                                       int unsigned hold2);
    qch[0].boot_hold = 1;
    qch[0].hold_cycles = hold0;
    qch[1].boot_hold = 1;
    qch[1].hold_cycles = hold1;
    qch[2].boot_hold = 1;
    qch[2].hold_cycles = hold2;
  endfunction

  function automatic void release_domains();
    qch[0].hold_cycles = 0;
    qch[1].hold_cycles = 0;
    qch[2].hold_cycles = 0;
  endfunction

  // Fresh cores, plant and model for the current program
  function automatic void start_run();
    plant = new(cfg, prog);
    for (int c = 0; c < int'(NumCores); c++) begin
      cores[c] = new(cfg, c, prog);
      foreach (faults[i]) if (faults[i].core == c) cores[c].faults.push_back(faults[i]);
      foreach (core_faults[i]) if (core_faults[i].core == c) cores[c].faults.push_back(core_faults[i]);
      r_take_own[c].delete();
      ret_time[c].delete();
      aw_time[c].delete();
      w_time[c].delete();
      ar_time[c].delete();
      iack_time[c].delete();
      r_seen_time[c].delete();
      b_seen_time[c].delete();
      r_shown[c] = 0;
      b_shown[c] = 0;
    end
    mon_time.delete();
    w_shown_time.delete();
    trace_map = new(cfg, prog);
    seq_cores();
    model = new(cfg, prog);
    model.faults = faults;
    model.predict();
    seq_predict();
    mon_count = 0;
    aw_count = 0;
    w_count = 0;
    ar_count = 0;
    iack_count = 0;
    m_r_time.delete();
    m_b_time.delete();
    m_aw_shown = 0;
    m_w_shown  = 0;
    m_ar_shown = 0;
    irq_rise_time.delete();
    core0_irq_rise.delete();
    dual_start_run();
    regs_start_run();
    stuck_start_run();
    signal_resync_start_run();
  endfunction

  // ==========================================================================
  // Stimulus toward the DUT
  // ==========================================================================

  task automatic drive_idle();
    core_ret_valid <= '0;
    core_ret_pc <= '0;
    core_ret_rd_valid <= '0;
    core_ret_rd_fp <= '0;
    core_ret_rd_idx <= '0;
    core_ret_rd_value <= '0;
    core_ret_csr_valid <= '0;
    core_ret_csr_addr <= '0;
    core_ret_csr_value <= '0;
    core_ret_trap_valid <= '0;
    core_ret_trap_cause <= '0;
    core_aw_valid <= '0;
    core_w_valid <= '0;
    core_ar_valid <= '0;
    core_r_ready <= '0;
    core_b_ready <= '0;
    core_iack_valid <= '0;
    core_iack_cause <= '0;
    m_aw_ready <= 1'b0;
    m_w_ready <= 1'b0;
    m_ar_ready <= 1'b0;
    m_r_valid <= 1'b0;
    m_b_valid <= 1'b0;
    irq <= '0;
    core_halted <= '0;
    core_resume_pc <= '0;
    core_resume_priv <= '0;
    core_inv_done <= '0;
  endtask

  opk_tb_qch qch[NumCores-1:0] (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .qreqn_i   (core_qreqn),
      .qacceptn_o(core_qacceptn),
      .qdeny_o   (core_qdeny),
      .qactive_o (core_qactive)
  );

  opk_tb_apb #(
      .AddrW(ApbAddrW),
      .DataW(ApbDataW)
  ) apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (apb_psel),
      .penable_o(apb_penable),
      .pwrite_o (apb_pwrite),
      .paddr_o  (apb_paddr),
      .pwdata_o (apb_pwdata),
      .pstrb_o  (apb_pstrb),
      .pprot_o  (apb_pprot),
      .prdata_i (apb_prdata),
      .pready_i (apb_pready),
      .pslverr_i(apb_pslverr)
  );

  function automatic tb_core_in_t core_inputs(int c);
    tb_core_in_t in;
    in.aw_ready = core_aw_ready[c];
    in.w_ready = core_w_ready[c];
    in.ar_ready = core_ar_ready[c];
    in.r_valid = core_r_valid[c];
    in.r_id = 4'(core_r_id[c]);
    in.r_data = 128'(core_r_data[c]);
    in.r_resp = core_r_resp[c];
    in.r_last = core_r_last[c];
    in.b_valid = core_b_valid[c];
    in.b_id = 4'(core_b_id[c]);
    in.irq = core_irq[c][0];
    in.halt = core_halt[c];
    in.resume = core_resume[c];
    in.sw_valid = core_sw_valid[c];
    in.sw_target = core_sw_target[c];
    in.sw_index = core_sw_index[c];
    in.sw_value = 64'(core_sw_value[c]);
    in.sw_priv = core_sw_priv[c];
    in.inv = core_inv[c];
    return in;
  endfunction

  // Core engines and plant, clocked on the DUT clock
  always @(posedge clk) begin
    if (running && rst_n) begin
      for (int c = 0; c < int'(NumCores); c++) begin
        tb_core core;
        core = cores[c];
        if (!core_rst_n[c]) core.held(core_inputs(c));
        else core.tick(core_inputs(c));
        core_halted[c] <= core.halted;
        core_resume_pc[c] <= Xlen'(core.resume_pc ^ dual_resume_pc_flip(c));
        core_resume_priv[c] <= core.resume_priv;
        core_inv_done[c] <= core.inv_done && !recovery_inv_muted(c);
        for (int l = 0; l < int'(Lanes); l++) begin
          core_ret_valid[c][l] <= core.ret[l].valid;
          core_ret_pc[c][l] <= Xlen'(core.ret[l].pc);
          core_ret_rd_valid[c][l] <= core.ret[l].rd_valid;
          core_ret_rd_fp[c][l] <= core.ret[l].rd_fp;
          core_ret_rd_idx[c][l] <= core.ret[l].rd_idx;
          core_ret_rd_value[c][l] <= Xlen'(core.ret[l].rd_value);
          core_ret_csr_valid[c][l] <= core.ret[l].csr_valid;
          core_ret_csr_addr[c][l] <= core.ret[l].csr_addr;
          core_ret_csr_value[c][l] <= Xlen'(core.ret[l].csr_value);
          core_ret_trap_valid[c][l] <= core.ret[l].trap_valid;
          core_ret_trap_cause[c][l] <= core.ret[l].trap_cause;
        end
        core_aw_valid[c] <= core.aw_valid;
        core_aw_id[c] <= IdW'(core.aw.id);
        core_aw_addr[c] <= AddrW'(core.aw.addr);
        core_aw_len[c] <= core.aw.len;
        core_aw_size[c] <= core.aw.size;
        core_aw_burst[c] <= core.aw.burst;
        core_aw_lock[c] <= core.aw.lock;
        core_aw_cache[c] <= core.aw.cache;
        core_aw_prot[c] <= core.aw.prot;
        core_aw_qos[c] <= core.aw.qos;
        core_w_valid[c] <= core.w_valid;
        core_w_data[c] <= DataW'(core.w.data);
        core_w_strb[c] <= StrbW'(core.w.strb);
        core_w_last[c] <= core.w.last;
        core_ar_valid[c] <= core.ar_valid;
        core_ar_id[c] <= IdW'(core.ar.id);
        core_ar_addr[c] <= AddrW'(core.ar.addr);
        core_ar_len[c] <= core.ar.len;
        core_ar_size[c] <= core.ar.size;
        core_ar_burst[c] <= core.ar.burst;
        core_ar_lock[c] <= core.ar.lock;
        core_ar_cache[c] <= core.ar.cache;
        core_ar_prot[c] <= core.ar.prot;
        core_ar_qos[c] <= core.ar.qos;
        core_r_ready[c] <= core.r_ready;
        core_b_ready[c] <= core.b_ready;
        core_iack_valid[c] <= core.iack_valid;
        core_iack_cause[c] <= core.iack_cause ^ dual_iack_flip(c, core.iack_valid);
      end
      seq_after_cores();
      master_hold_after_cores();
      abandoned_reads();

      // Plant
      begin
        tb_ax_t aw;
        tb_ax_t ar;
        tb_w_t  w;
        aw = voted_aw();
        ar = voted_ar();
        w  = voted_w();
        plant.tick(m_aw_valid, aw, m_w_valid, w, m_ar_valid, ar, m_r_ready && m_r_valid,
                   m_b_ready && m_b_valid, irq_ack_valid, irq_ack_cause);
        m_aw_ready <= plant.aw_ready;
        m_w_ready <= plant.w_ready;
        m_ar_ready <= plant.ar_ready;
        m_r_valid <= plant.r_valid;
        m_r_id <= IdW'(plant.r_beat.id);
        m_r_data <= DataW'(plant.r_beat.data);
        m_r_resp <= AxiRespOkay;
        m_r_last <= plant.r_beat.last;
        m_b_valid <= plant.b_valid;
        m_b_id <= IdW'(plant.b_beat.id);
        m_b_resp <= plant.b_beat.data[1:0];
        irq <= {1'b0, plant.irq};
        master_hold_after_plant();
        lone_wait_after_plant();
        safe_dual_after_plant();
        dual_defect_after_plant();
        ack_cases_after_plant();
      end
      fcu_ready <= !fcu_hold && ($urandom % 100) >= cfg.fcu_ready_off;
      if (fault_inject_cycle < 0)
        for (int c = 0; c < int'(NumCores); c++)
          if (cores[c].fault_done.size() > 0) fault_inject_cycle = cycle;
    end else begin
      drive_idle();
      fcu_ready <= 1'b0;
    end
  end

  function automatic tb_ax_t voted_aw();
    tb_ax_t ax;
    ax = '0;
    ax.id = 4'(m_aw_id);
    ax.addr = 40'(m_aw_addr);
    ax.len = m_aw_len;
    ax.size = m_aw_size;
    ax.burst = m_aw_burst;
    ax.lock = m_aw_lock;
    ax.cache = m_aw_cache;
    ax.prot = m_aw_prot;
    ax.qos = m_aw_qos;
    return ax;
  endfunction

  function automatic tb_ax_t voted_ar();
    tb_ax_t ax;
    ax = '0;
    ax.id = 4'(m_ar_id);
    ax.addr = 40'(m_ar_addr);
    ax.len = m_ar_len;
    ax.size = m_ar_size;
    ax.burst = m_ar_burst;
    ax.lock = m_ar_lock;
    ax.cache = m_ar_cache;
    ax.prot = m_ar_prot;
    ax.qos = m_ar_qos;
    return ax;
  endfunction

  function automatic tb_w_t voted_w();
    tb_w_t w;
    w = '0;
    w.data = 128'(m_w_data);
    w.strb = 16'(m_w_strb);
    w.last = m_w_last;
    return w;
  endfunction

  function automatic tb_ret_t mon_record(int l);
    tb_ret_t rec;
    rec.valid = mon_valid[l];
    rec.pc = 64'(mon_pc[l]);
    rec.rd_valid = mon_rd_valid[l];
    rec.rd_fp = mon_rd_fp[l];
    rec.rd_idx = mon_rd_idx[l];
    rec.rd_value = 64'(mon_rd_value[l]);
    rec.csr_valid = mon_csr_valid[l];
    rec.csr_addr = mon_csr_addr[l];
    rec.csr_value = 64'(mon_csr_value[l]);
    rec.trap_valid = mon_trap_valid[l];
    rec.trap_cause = mon_trap_cause[l];
    return rec;
  endfunction

  // ==========================================================================
  // Scoreboards and monitors
  // ==========================================================================

  // Next expected record index, skipping a slot that must not be forwarded
  function automatic int expected_record(int position);
    if (model.drop_record >= 0 && position >= model.drop_record) return position + model.drop_count;
    return position;
  endfunction

  function automatic int expected_aw(int position);
    if (model.drop_aw >= 0 && position >= model.drop_aw) return position + 1;
    return position;
  endfunction

  always @(posedge clk) begin
    if (running && rst_n) begin
      // Retire monitor
      if (Lanes > 1 && mon_valid[Lanes-1] && !mon_valid[0])
        fail("monitor", "lane 1 only with lane 0", "lane 1 alone");
      if (mon_valid != 0) cover_retire.sample(int'(mon_valid));
      for (int l = 0; l < int'(Lanes); l++) begin
        if (mon_valid[l]) begin
          tb_ret_t seen;
          int index;
          seen  = mon_record(l);
          dual_ret_seen(seen);
          index = expected_record(int'(mon_count));
          hit($sformatf("retire.lane%0d", l));
          if (index >= model.exp_ret.size()) begin
            fail("monitor", "no further record", hex_ret(seen));
          end else begin
            tb_ret_t expected;
            expected = model.exp_ret[index];
            begin
              logic [63:0] counted;
              if (seq_record_value(index, counted)) expected.rd_value = counted;
            end
            expected.pc = expected.pc & cfg.xmask();
            expected.rd_value = expected.rd_value & cfg.xmask();
            expected.csr_value = expected.csr_value & cfg.xmask();
            if (seen != expected)
              fail($sformatf("monitor record %0d", index), hex_ret(expected), hex_ret(seen));
            else if (model.exp_lane[index] != l)
              fail($sformatf("monitor record %0d lane", index), $sformatf(
                   "%0d", model.exp_lane[index]), $sformatf("%0d", l));
            if (!mon_time.exists(index)) mon_time[index] = cycle;
            if (index < ret_time[lead_core()].size()) begin
              int latency;
              latency = int'(cycle) - int'(ret_time[lead_core()][index]);
              if (latency > max_ret_latency) max_ret_latency = latency;
            end
          end
          mon_count++;
        end
      end

      // Voted write address
      if (m_aw_valid && !m_aw_shown) begin
        m_aw_shown = 1;
        if (aw_count < aw_time[lead_core()].size()) begin
          int latency;
          latency = int'(cycle) - int'(aw_time[lead_core()][aw_count]);
          if (latency > max_aw_latency) max_aw_latency = latency;
        end
      end
      if (m_aw_valid && m_aw_ready) begin
        int index;
        index = expected_aw(int'(aw_count));
        if (index >= model.exp_aw.size()) fail("voted AW", "no further write", hex_ax(voted_aw()));
        else if (voted_aw() != model.exp_aw[index])
          fail($sformatf("voted AW %0d", index), hex_ax(model.exp_aw[index]), hex_ax(voted_aw()));
        aw_count++;
        m_aw_shown = 0;
      end

      // Voted write data
      if (m_w_valid && !m_w_shown) begin
        m_w_shown = 1;
        if (!w_shown_time.exists(int'(w_count))) w_shown_time[int'(w_count)] = cycle;
        if (w_count < w_time[lead_core()].size()) begin
          int latency;
          latency = int'(cycle) - int'(w_time[lead_core()][w_count]);
          if (latency > max_w_latency) max_w_latency = latency;
        end
      end
      if (m_w_valid && m_w_ready) begin
        // Beats after a dropped write address are not compared
        if (!model.w_check_limit || w_count < model.w_limit) begin
          if (w_count >= model.exp_w.size()) fail("voted W", "no further beat", hex_w(voted_w()));
          else if (!dual_w_equal(voted_w(), model.exp_w[w_count]))
            fail($sformatf("voted W %0d", w_count), hex_w(model.exp_w[w_count]), hex_w(voted_w()));
        end
        w_count++;
        m_w_shown = 0;
      end

      // Voted read address
      if (m_ar_valid && !m_ar_shown) begin
        m_ar_shown = 1;
        if (ar_count < ar_time[lead_core()].size()) begin
          int latency;
          latency = int'(cycle) - int'(ar_time[lead_core()][ar_count]);
          if (latency > max_ar_latency) max_ar_latency = latency;
        end
      end
      if (m_ar_valid && m_ar_ready) begin
        dual_ar_seen(voted_ar());
        if (ar_count >= model.exp_ar.size())
          fail("voted AR", "no further read", hex_ax(voted_ar()));
        else if (voted_ar() != model.exp_ar[ar_count])
          fail($sformatf("voted AR %0d", ar_count), hex_ax(model.exp_ar[ar_count]), hex_ax(
               voted_ar()));
        ar_count++;
        m_ar_shown = 0;
      end

      // Voted interrupt acknowledge
      if (irq_ack_valid) begin
        if (iack_count >= model.exp_iack.size())
          fail("voted acknowledge", "no further acknowledge", $sformatf("cause %0d", irq_ack_cause
               ));
        else if (irq_ack_cause != model.exp_iack[iack_count])
          fail($sformatf("voted acknowledge %0d", iack_count), $sformatf(
               "cause %0d", model.exp_iack[iack_count]), $sformatf("cause %0d", irq_ack_cause));
        if (iack_count < iack_time[lead_core()].size()) begin
          int latency;
          latency = int'(cycle) - int'(iack_time[lead_core()][iack_count]);
          if (latency > max_iack_latency) max_iack_latency = latency;
        end
        iack_count++;
      end

      // Voted master holds valid and payload while stalled
      if (prev_aw_stall && (!m_aw_valid || voted_aw() != prev_aw))
        fail("voted AW stability", hex_ax(prev_aw), m_aw_valid ? hex_ax(voted_aw()) : "valid low");
      if (prev_w_stall && (!m_w_valid || voted_w() != prev_w))
        fail("voted W stability", hex_w(prev_w), m_w_valid ? hex_w(voted_w()) : "valid low");
      if (prev_ar_stall && (!m_ar_valid || voted_ar() != prev_ar))
        fail("voted AR stability", hex_ax(prev_ar), m_ar_valid ? hex_ax(voted_ar()) : "valid low");
      prev_aw_stall <= m_aw_valid && !m_aw_ready;
      prev_w_stall <= m_w_valid && !m_w_ready;
      prev_ar_stall <= m_ar_valid && !m_ar_ready;
      prev_aw <= voted_aw();
      prev_w <= voted_w();
      prev_ar <= voted_ar();

      // Response delivery and R throughput
      if (!(m_r_valid && m_r_ready)) r_run = 0;
      if (m_r_valid) begin
        if (m_r_ready) begin
          r_beats++;
          r_run++;
          if (r_run > r_longest_run) r_longest_run = r_run;
          m_r_time.push_back(cycle);
        end else begin
          r_stall_cycles++;
        end
      end
      if (m_b_valid && m_b_ready) m_b_time.push_back(cycle);

      // Core-side handshakes and deliveries
      for (int c = 0; c < int'(NumCores); c++) begin
        if (core_rst_n[c]) begin
          if (core_ret_valid[c][0]) ret_time[c].push_back(cycle);
          if (Lanes > 1 && core_ret_valid[c][Lanes-1]) ret_time[c].push_back(cycle);
          if (core_aw_valid[c] && core_aw_ready[c]) aw_time[c].push_back(cycle);
          if (core_w_valid[c] && core_w_ready[c]) w_time[c].push_back(cycle);
          if (core_ar_valid[c] && core_ar_ready[c]) ar_time[c].push_back(cycle);
          if (core_iack_valid[c]) iack_time[c].push_back(cycle);
          if (core_r_valid[c] && !r_shown[c]) begin
            int k;
            k = r_seen_time[c].size();
            r_seen_time[c].push_back(cycle);
            r_shown[c] = 1;
            if (k < m_r_time.size()) begin
              int latency;
              latency = int'(cycle) - int'(m_r_time[k]) - int'(c * cfg.stagger);
              if (latency > max_r_latency[c]) max_r_latency[c] = latency;
              if (c > 0 && k < r_seen_time[0].size() && measure_assert &&
                  int'(cycle) != int'(r_seen_time[0][k]) + int'(c * cfg.stagger))
                r_timeline_errors++;
            end
          end
          if (core_r_valid[c] && core_r_ready[c]) r_shown[c] = 0;
          if (core_r_valid[c] && core_r_ready[c] && release_cycle[c] >= 0)
            r_take_own[c].push_back(cycle - release_cycle[c]);
          if (core_b_valid[c] && !b_shown[c]) begin
            int k;
            k = b_seen_time[c].size();
            b_seen_time[c].push_back(cycle);
            b_shown[c] = 1;
            if (k < m_b_time.size()) begin
              int latency;
              latency = int'(cycle) - int'(m_b_time[k]) - int'(c * cfg.stagger);
              if (latency > max_b_latency[c]) max_b_latency[c] = latency;
            end
          end
          if (core_b_valid[c] && core_b_ready[c]) b_shown[c] = 0;
        end
      end

      // Interrupt request to the leading core
      if (irq[0] && !irq_previous) irq_rise_time.push_back(cycle);
      if (core_irq[0][0] && !core0_irq_previous) begin
        int k;
        k = core0_irq_rise.size();
        core0_irq_rise.push_back(cycle);
        if (k < irq_rise_time.size()) begin
          int latency;
          latency = int'(cycle) - int'(irq_rise_time[k]);
          if (latency > max_irq_latency) max_irq_latency = latency;
        end
      end
      irq_previous <= irq[0];
      core0_irq_previous <= core_irq[0][0];

      // Fault codes
      if (fcu_valid && fcu_ready) begin
        opk_fault_code_t code;
        code = opk_fault_code_t'(fcu_code);
        codes.push_back(code);
        cover_code.sample(int'(code.kind), int'(code.lane), int'(code.core));
        hit($sformatf("code.%s.lane%0d", code.kind.name(), code.lane));
        hit($sformatf("code_kind.%s", code.kind.name()));
        $display("INFO cycle=%0d fault code kind=%s core=%0d lane=%0d bit=%0d", cycle,
                 code.kind.name(), code.core, code.lane, code.first_bit);
      end

      // Safe state
      if (safe_state && !safe_seen) begin
        safe_seen  = 1;
        safe_cycle = cycle;
        $display("INFO cycle=%0d safe state requested", cycle);
      end
      if (safe_seen && !safe_state) fail("safe state", "sticky until reset", "dropped");
      if (safe_state && !model.safe_expected) fail("safe state", "no request", "request");
    end
  end

  // Leading voting core for latency, the lowest index outside the faulty set
  function automatic int lead_core();
    foreach (model.excluded[i]) if (model.excluded[i] == 0) return 1;
    return 0;
  endfunction

  // Fills abandoned at a halt move to their first use in the read stream.
  // The voting cores see the same readies at their offsets, so the leading
  // one stands for all of them.
  function automatic void abandoned_reads();
    int lead;
    lead = dual_active() ? dm.lead() : lead_core();
    for (int c = 0; c < int'(NumCores); c++) begin
      while (cores[c].abandoned_fill.size() > 0) begin
        int fill;
        int at_op;
        fill = cores[c].abandoned_fill.pop_front();
        at_op = cores[c].abandoned_at.pop_front();
        if (c != lead) continue;
        if (model.abandon_fill(fill, at_op, int'(ar_count)))
          $display("INFO cycle=%0d core %0d abandoned the fill of op %0d at op %0d", cycle, c, fill,
                   at_op);
        else
          $display("INFO cycle=%0d core %0d abandoned the fill of op %0d at op %0d, no unissued read of it",
                   cycle, c, fill, at_op);
      end
    end
  endfunction

  // Nothing is accepted or issued while in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      prev_aw_stall <= 1'b0;
      prev_w_stall <= 1'b0;
      prev_ar_stall <= 1'b0;
      irq_previous <= 1'b0;
      core0_irq_previous <= 1'b0;
      cycles_out_of_reset <= 0;
      halt_previous <= '0;
    end else begin
      cycles_out_of_reset <= cycles_out_of_reset + 1;
      halt_previous <= core_halt;
    end

    // Halt is a one-cycle command on every core
    if (rst_n && running && ((core_halt & halt_previous) != '0))
      fail("halt command", "one-cycle pulse", $sformatf("%b after %b", core_halt, halt_previous));

    // Voted response readies are registered: low in the first cycle after
    // reset and high from the second
    if (rst_n && running && check_first_cycle && cycles_out_of_reset == 0 && (m_r_ready || m_b_ready))
      fail("first cycle after reset", "RREADY and BREADY low", $sformatf(
           "%b %b", m_r_ready, m_b_ready));
    if (rst_n && running && check_first_cycle && cycles_out_of_reset == 1 && (!m_r_ready || !m_b_ready))
      fail("second cycle after reset", "RREADY and BREADY high", $sformatf(
           "%b %b", m_r_ready, m_b_ready));

    if (!rst_n && running) begin
      if (core_aw_ready != 0 || core_w_ready != 0 || core_ar_ready != 0)
        fail("reset", "core readies low", $sformatf(
             "%b %b %b", core_aw_ready, core_w_ready, core_ar_ready));
      if (core_r_valid != 0 || core_b_valid != 0)
        fail("reset", "core response valids low", $sformatf("%b %b", core_r_valid, core_b_valid));
      if (m_aw_valid || m_w_valid || m_ar_valid || m_r_ready || m_b_ready)
        fail("reset", "voted valids and readies low", $sformatf(
             "%b%b%b %b%b", m_aw_valid, m_w_valid, m_ar_valid, m_r_ready, m_b_ready));
      if (core_rst_n != 0) fail("reset", "cores held in reset", $sformatf("%b", core_rst_n));
      if (safe_state) fail("reset", "safe state low", "high");
      if (irq_ack_valid || fcu_valid || mon_valid != 0) fail("reset", "outputs idle", "valid");
      if (core_qreqn != '1) fail("reset", "QREQn high", $sformatf("%b", core_qreqn));
    end
  end

  // ==========================================================================
  // Offsets of the core timelines
  // ==========================================================================

  typedef struct packed {
    logic                 aw_ready;
    logic                 w_ready;
    logic                 ar_ready;
    logic                 r_valid;
    logic [IdW-1:0]       r_id;
    logic [DataW-1:0]     r_data;
    logic [1:0]           r_resp;
    logic                 r_last;
    logic                 b_valid;
    logic [IdW-1:0]       b_id;
    logic [1:0]           b_resp;
    logic [NumIrq-1:0]    irq;
    logic                 halt;
    logic                 resume;
    logic                 sw_valid;
    logic                 invalidate;
  } tb_inbound_t;

  tb_inbound_t inbound[NumCores][$];

  // Payload is compared only with its valid
  function automatic tb_inbound_t inbound_of(int c);
    tb_inbound_t in;
    in = '0;
    in.aw_ready = core_aw_ready[c];
    in.w_ready = core_w_ready[c];
    in.ar_ready = core_ar_ready[c];
    in.r_valid = core_r_valid[c];
    if (core_r_valid[c]) begin
      in.r_id   = core_r_id[c];
      in.r_data = core_r_data[c];
      in.r_resp = core_r_resp[c];
      in.r_last = core_r_last[c];
    end
    in.b_valid = core_b_valid[c];
    if (core_b_valid[c]) begin
      in.b_id   = core_b_id[c];
      in.b_resp = core_b_resp[c];
    end
    in.irq = core_irq[c];
    in.halt = core_halt[c];
    in.resume = core_resume[c];
    in.sw_valid = core_sw_valid[c];
    in.invalidate = core_inv[c];
    return in;
  endfunction

  // Core c must see on its n-th cycle out of reset what core 0 saw on its own
  always @(posedge clk) begin
    if (!rst_n) begin
      all_run_cycle <= -1;
    end else if (running) begin
      if (all_run_cycle < 0 && core_qacceptn == '1 && core_qreqn == '1) all_run_cycle <= cycle;
      for (int c = 0; c < int'(NumCores); c++) begin
        if (core_rst_n[c] && (shift_check || release_cycle[c] < 0)) begin
          tb_inbound_t seen;
          int n;
          if (release_cycle[c] < 0) begin
            release_cycle[c] = cycle;
            if (all_run_cycle < 0)
              fail($sformatf("core %0d release", c), "after every Q-Channel is in run state",
                   "release while a domain is held");
            if (c == 0 && shift_check &&
                (prologue_done_cycle < 0 || prologue_done_cycle >= int'(cycle)))
              fail("setup", "STAGGER written before the release", "release first");
          end
          if (!shift_check) continue;
          seen = inbound_of(c);
          inbound[c].push_back(seen);
          n = inbound[c].size() - 1;
          if (c != 0) begin
            if (n >= inbound[0].size() || inbound[0][n] != seen) begin
              inbound_errors++;
              if (inbound_errors == 1)
                fail($sformatf("core %0d inputs on its cycle %0d", c, n), (n < inbound[0].size()) ?
                     $sformatf("%h as core 0", inbound[0][n]) : "core 0 ahead", $sformatf(
                     "%h", seen));
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Error pair, fault code handshake and safe state
  // ==========================================================================

  bit          pair_low_seen;
  int          pair_low_cycle;
  int          pair_samples;
  logic        pair_previous;
  int          signaled_code_cycle;
  logic        fcu_stall;
  logic [FaultCodeW-1:0] fcu_previous;

  // Kinds the run is expected to raise, and whether any of them drives the pair
  function automatic logic [31:0] signal_mask();
    return regs.read(RegSignalMask);
  endfunction

  function automatic bit pair_must_fall();
    if (dual_active()) return dual_pair_must_fall();
    if (model.safe_expected || regs_pair_falls()) return 1;
    if (model.faults.size() == 0) return 0;
    return (model.status_must & signal_mask()) != 0;
  endfunction

  function automatic bit pair_may_fall();
    if (dual_active()) return dual_pair_may_fall();
    if (model.safe_expected || regs_pair_falls()) return 1;
    if (model.faults.size() == 0) return 0;
    return ((model.status_may | model.status_must) & signal_mask()) != 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (running && (err_p || !err_n))
        sub_fail("signal", "error pair in reset", "p 0 n 1", $sformatf("p %b n %b", err_p, err_n));
      pair_low_seen <= 0;
      pair_low_cycle <= -1;
      pair_samples <= 0;
      fcu_stall <= 0;
    end else if (running) begin
      // Pair toggles complementary, or is low on both lines and stays low
      if (pair_low_seen) begin
        if (err_p || err_n)
          sub_fail("signal", "error pair after it fell", "both low until reset", $sformatf(
                   "p %b n %b", err_p, err_n));
      end else if (!err_p && !err_n) begin
        pair_low_seen = 1;
        pair_low_cycle = cycle;
        if (!pair_may_fall())
          sub_fail("signal", "error pair", "toggling, no signaled fault", "both low");
        else if (fault_inject_cycle < 0 || int'(cycle) < fault_inject_cycle)
          sub_fail("signal", "error pair", "toggling until the fault", "both low before it");
      end else begin
        if (err_p == err_n)
          sub_fail("signal", "error pair", "complementary", $sformatf("p %b n %b", err_p, err_n));
        else if (pair_samples > 0 && err_p == pair_previous)
          sub_fail("signal", "error pair", "toggling every cycle", $sformatf("p held at %b", err_p));
      end
      pair_previous <= err_p;
      pair_samples <= pair_samples + 1;

      // A signaled code offered to the collection unit means the pair has fallen
      if (fcu_valid && signaled_code_cycle < 0) begin
        logic [31:0] mask;
        opk_fault_code_t code;
        mask = signal_mask();
        code = opk_fault_code_t'(fcu_code);
        if (mask[code.kind]) signaled_code_cycle = cycle;
      end
      if (signaled_code_cycle >= 0 && int'(cycle) > signaled_code_cycle + 1 && !pair_low_seen)
        sub_fail("signal", "error pair after a signaled fault code", "both low", "toggling");

      // Fault code held while the collection unit is not ready
      if (fcu_stall && (!fcu_valid || fcu_code != fcu_previous))
        sub_fail("signal", "fault code while FCU ready low", $sformatf("%h held", fcu_previous),
                 fcu_valid ? $sformatf("%h", fcu_code) : "valid low");
      fcu_stall <= fcu_valid && !fcu_ready;
      fcu_previous <= fcu_code;

      // Safe state mode. The addresses after the rise are judged in every
      // run by the safe-state rules.
      if (model.safe_expected) begin
        if (safe_state && mode != OPK_MODE_SAFE)
          sub_fail("safe", "mode_o in safe state", "2", $sformatf("%0d", mode));
        if (safe_seen && safe_state && (err_p || err_n))
          sub_fail("safe", "error pair in safe state", "both low", $sformatf(
                   "p %b n %b", err_p, err_n));
      end
      if (!safe_state && mode != OPK_MODE_TMR && !dual_active())
        sub_fail("signal", "mode_o without safe state", "0", $sformatf("%0d", mode));
    end
  end

  // APB outputs idle in reset
  always @(posedge clk) begin
    if (!rst_n && running && (apb_pready || apb_pslverr))
      fail("reset", "PREADY and PSLVERR low", $sformatf("%b %b", apb_pready, apb_pslverr));
  end

  // ==========================================================================
  // Register access
  // ==========================================================================

  // A transfer started at once when first is set, else after the next edge
  task automatic apb_access(bit write, logic [11:0] addr, logic [31:0] data, bit first,
                            output logic [31:0] rdata, output bit error);
    if (first) apb.start(write, addr, data, rdata, error);
    else apb.transfer(write, addr, data, rdata, error);
    apb_accesses++;
    if (apb_trace)
      $display("INFO cycle=%0d APB %s %h data %h error %b", cycle, write ? "write" : "read", addr,
               write ? data : rdata, error);
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, bit first = 0);
    logic [31:0] rdata;
    bit error;
    bit expected;
    expected = regs.write(addr, data);
    apb_access(1, addr, data, first, rdata, error);
    if (error != expected)
      check_fail($sformatf("PSLVERR of write %h to %s at %h", data, regs.info(addr).name, addr),
                 $sformatf("%b", expected), $sformatf("%b", error));
    if (error && rdata != 0)
      check_fail($sformatf("read data of failed write to %h", addr), "0", $sformatf("%h", rdata));
  endtask

  // Read checked against the register model where it holds the value
  task automatic reg_read(logic [11:0] addr, output logic [31:0] rdata, input bit first = 0,
                          input bit check_error = 1);
    bit error;
    bit expected;
    expected = regs.read_error(addr);
    apb_access(0, addr, 0, first, rdata, error);
    if (check_error && error != expected)
      check_fail($sformatf("PSLVERR of read of %s at %h", regs.info(addr).name, addr), $sformatf(
                 "%b", expected), $sformatf("%b", error));
    if (error && rdata != 0)
      check_fail($sformatf("read data of failed read at %h", addr), "0", $sformatf("%h", rdata));
    if (regs.predictable(addr) && rdata != regs.read(addr))
      check_fail($sformatf("read of %s at %h", regs.info(addr).name, addr), $sformatf(
                 "%h", regs.read(addr)), $sformatf("%h", rdata));
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] expected, bit first = 0);
    logic [31:0] rdata;
    reg_read(addr, rdata, first);
    if (!regs.predictable(addr) && rdata != expected)
      check_fail($sformatf("read of %s at %h", regs.info(addr).name, addr), $sformatf(
                 "%h", expected), $sformatf("%h", rdata));
  endtask

  // Writes of the test setup, from the first cycle after reset
  task automatic register_prologue();
    prologue_busy = 1;
    foreach (prologue_addr[i]) begin
      reg_write(prologue_addr[i], prologue_data[i], i == 0);
      reg_expect(prologue_addr[i], prologue_data[i]);
    end
    prologue_done_cycle = cycle;
    prologue_busy = 0;
  endtask

  // STATUS with every domain running in TMR mode
  localparam logic [31:0] StatusRunning = (32'h7 << 2) | (32'h7 << 5);

  task automatic register_sequence();
    logic [31:0] patterns[$];
    logic [11:0] addr;
    logic [31:0] rdata;
    register_busy = 1;

    // First access after reset, then every reset value with the domains held
    reg_expect(RegId, regs.read(RegId), 1);
    for (int a = 0; a < 'h60; a += 4) begin
      addr = 12'(a);
      if (regs.predictable(addr) || regs.info(addr).kind == REG_NONE) reg_read(addr, rdata);
      else reg_expect(addr, regs.info(addr).reset);
    end
    for (int c = 0; c < int'(NumCores); c++)
      for (int l = 0; l < int'(NumLanes); l++)
        if (opk_lane_present(Cfg, l)) reg_expect(counter_addr(c, l), 0);

    // Every RW field, ending on the reset value
    for (int a = 'h4; a <= 'h30; a += 4) begin
      addr = 12'(a);
      if (regs.info(addr).kind != REG_RW) continue;
      patterns.delete();
      if (addr == RegMode) patterns = '{32'h0};
      else if (addr == RegEpochLen) patterns = '{32'd1, 32'd256, 32'h55, 32'hAA};
      else patterns = '{32'hFFFF_FFFF, 32'h5555_5555, 32'hAAAA_AAAA, 32'h0};
      patterns.push_back(regs.info(addr).reset);
      foreach (patterns[i]) begin
        reg_write(addr, patterns[i]);
        reg_read(addr, rdata);
      end
    end

    // Unmapped and misaligned addresses
    begin
      logic [11:0] bad[$];
      bad = '{12'h054, 12'h058, 12'h05C, 12'h0FC, 12'h118, 12'h11C, 12'h160, 12'h200, 12'h800,
              12'hFFC, 12'h001, 12'h002, 12'h003, 12'h00D, 12'h00E, 12'h025, 12'h036, 12'h101};
      foreach (bad[i]) begin
        reg_read(bad[i], rdata);
        reg_write(bad[i], 32'h1);
      end
    end

    // Read-only registers refuse writes, W1C and write-only accept them
    begin
      logic [11:0] read_only[$];
      read_only = '{RegId, RegStatus, RegFaultLost, RegBucket0, RegBucket0 + 12'd4,
                    RegBucket0 + 12'd8, RegPairBucket, counter_addr(0, 0), counter_addr(2, 4)};
      foreach (read_only[i]) begin
        reg_write(read_only[i], 32'hFFFF_FFFF);
        reg_expect(read_only[i], (read_only[i] == RegId) ? regs.read(RegId) : 0);
      end
    end
    reg_write(RegFaultStatus, FaultKindMask);
    reg_expect(RegFaultStatus, 0);
    reg_write(RegCounterClear, 32'h1);
    reg_read(RegCounterClear, rdata);

    // Illegal values
    reg_write(RegMode, 32'd2);
    reg_write(RegMode, 32'd3);
    reg_read(RegMode, rdata);
    reg_write(RegEpochLen, 32'd0);
    reg_write(RegEpochLen, 32'd257);
    reg_write(RegEpochLen, 32'h1FF);
    reg_write(RegEpochLen, 32'hFFFF_FFFF);
    reg_read(RegEpochLen, rdata);
    for (int a = 'h4; a <= 'h34; a += 4) reg_read(12'(a), rdata);

    // Lock
    reg_write(RegLock, 32'h0);
    reg_read(RegLock, rdata);
    reg_expect(RegStatus, 0);
    reg_write(RegLock, 32'h1);
    reg_read(RegLock, rdata);
    reg_expect(RegStatus, StatusLock);
    for (int a = 'hC; a <= 'h30; a += 4) begin
      reg_write(12'(a), (12'(a) == RegEpochLen) ? 32'd7 : 32'h1);
      reg_read(12'(a), rdata);
    end
    reg_write(RegMode, 32'h0);
    reg_write(RegLock, 32'h0);
    reg_read(RegLock, rdata);
    reg_write(RegLock, 32'h1);
    reg_write(RegCounterClear, 32'h1);
    reg_write(RegFaultStatus, FaultKindMask);

    // Reset in the access phase of a read, then a read in the first cycle
    apb.begin_access(0, RegStatus, 0);
    #3;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    apb.idle();
    @(posedge clk);
    #1;
    regs.reset();
    rst_n = 1'b1;
    reg_read(RegLock, rdata, 1);
    reg_expect(RegStatus, 0);
    reg_write(RegStagger, 32'h1);
    reg_read(RegStagger, rdata);
    reg_write(RegStagger, 32'h2);
    reg_read(RegStagger, rdata);

    // Locked registers during traffic
    reg_write(RegLock, 32'h1);
    release_domains();
    while (mon_count < 200) @(posedge clk);
    reg_expect(RegStatus, StatusRunning | StatusLock);
    for (int a = 'hC; a <= 'h30; a += 4) begin
      reg_write(12'(a), (12'(a) == RegEpochLen) ? 32'd9 : 32'h3);
      reg_read(12'(a), rdata);
    end
    reg_write(RegMode, 32'h0);
    reg_expect(RegFaultStatus, 0);
    reg_write(RegCounterClear, 32'h1);
    reg_expect(RegStatus, StatusRunning | StatusLock);
    register_busy = 0;
  endtask

`include "opk_tb_dual_top.svh"
`include "opk_tb_rollback.svh"
`include "opk_tb_mode_power.svh"
`include "opk_tb_dual_faults.svh"
`include "opk_tb_power_loss.svh"
`include "opk_tb_reset_cases.svh"
`include "opk_tb_recovery.svh"
`include "opk_tb_qch_changes.svh"
`include "opk_tb_drain_rollback.svh"

  // ==========================================================================
  // Run control
  // ==========================================================================

  function automatic bit stream_done();
    bit done;
    int good;
    done = plant.test_end_seen;
    if (mon_count < model.exp_ret.size()) done = 0;
    if (aw_count < model.exp_aw.size()) done = 0;
    if (w_count < model.exp_w.size()) done = 0;
    if (ar_count < model.exp_ar.size()) done = 0;
    if (iack_count < model.exp_iack.size()) done = 0;
    return done;
  endfunction

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // Code checks against the model's classifier prediction
  function automatic void check_codes();
    bit found_core;
    bit common;
    if (dual_active()) begin
      dual_check_codes();
      return;
    end
    if (stuck_own_codes()) begin
      stuck_check_codes();
      return;
    end
    check_code_fields();
    if (regs_own_codes()) begin
      regs_check_codes();
      return;
    end
    foreach (codes[i]) begin
      if (codes[i].kind inside {OPK_FAULT_COMMON_CAUSE, OPK_FAULT_OVERFLOW, OPK_FAULT_NO_MAJORITY} &&
          codes[i].core != OpkCoreNone)
        code_fail($sformatf("%s code with core 3", codes[i].kind.name()), $sformatf(
                  "core %0d", codes[i].core));
      if (codes[i].kind == OPK_FAULT_SELF_TEST) code_fail("no SELF_TEST code", "SELF_TEST");
    end
    if (model.faults.size() == 0) begin
      if (codes.size() != 0)
        code_fail("no fault code", $sformatf("%s core %0d", codes[0].kind.name(), codes[0].core));
      return;
    end
    if (codes.size() == 0) begin
      code_fail($sformatf("fault code naming core %0d", model.code_core), "none");
      return;
    end
    if (model.faulty.size() == 1) begin
      bit kind_ok;
      bit lane_ok;
      bit transient;
      int first;
      kind_ok = 0;
      lane_ok = 0;
      transient = 0;
      first = -1;

      // Decisions and disagreements may come in either order
      foreach (codes[i]) begin
        if (first < 0 && codes[i].kind inside {OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD,
                                              OPK_FAULT_LONE, OPK_FAULT_NO_MAJORITY})
          first = i;
        if (codes[i].kind == OPK_FAULT_TRANSIENT && int'(codes[i].core) == model.code_core)
          transient = 1;
      end
      if (first < 0) begin
        code_fail($sformatf("disagreement code naming core %0d", model.code_core), "none");
        return;
      end
      foreach (model.code_kinds[i]) if (codes[first].kind == model.code_kinds[i]) kind_ok = 1;
      foreach (model.code_lanes[i]) if (codes[first].lane == model.code_lanes[i]) lane_ok = 1;
      if (int'(codes[first].core) != model.code_core || !kind_ok || !lane_ok)
        code_fail($sformatf(
                  "first disagreement core %0d kind %s lane %s",
                  model.code_core,
                  model.code_kinds[0].name(),
                  model.code_lanes[0].name()
                  ), $sformatf(
                  "core %0d kind %s lane %0d",
                  codes[first].core,
                  codes[first].kind.name(),
                  codes[first].lane
                  ));
      if (model.code_bit >= 0 && int'(codes[first].first_bit) != model.code_bit)
        code_fail($sformatf("first disagreement bit %0d", model.code_bit), $sformatf(
                  "bit %0d", codes[first].first_bit));
      if (model.transient_expected && !transient)
        code_fail($sformatf("TRANSIENT decision on core %0d", model.code_core), "none");
      if (model.transient_expected && transient) check_decision(OPK_FAULT_TRANSIENT, model.code_core);
      foreach (codes[i]) begin
        if (codes[i].core != OpkCoreNone && int'(codes[i].core) != model.code_core)
          code_fail($sformatf("codes of core %0d only", model.code_core), $sformatf(
                    "%s core %0d", codes[i].kind.name(), codes[i].core));
        if (codes[i].kind == OPK_FAULT_PERMANENT) code_fail("transient decision", "PERMANENT");
        if (codes[i].kind == OPK_FAULT_COMMON_CAUSE || codes[i].kind == OPK_FAULT_NO_MAJORITY)
          code_fail("no common cause", codes[i].kind.name());
      end
      return;
    end
    common = 0;
    foreach (codes[i]) begin
      if (codes[i].kind == OPK_FAULT_COMMON_CAUSE || codes[i].kind == OPK_FAULT_NO_MAJORITY) begin
        bit lane_ok;
        string lanes;
        lane_ok = 0;
        lanes = "";
        foreach (model.common_lanes[k]) begin
          if (codes[i].lane == model.common_lanes[k]) lane_ok = 1;
          lanes = {lanes, (k > 0) ? " or " : "", model.common_lanes[k].name()};
        end
        if (!lane_ok)
          code_fail($sformatf("%s lane %s", codes[i].kind.name(), lanes), $sformatf(
                    "lane %0d", codes[i].lane));
        else if (model.common_lane >= 0 && int'(codes[i].lane) != model.common_lane)
          code_fail($sformatf("%s on lane %0d, the lowest lane charging two cores, else the lowest charged",
                              codes[i].kind.name(), model.common_lane), code_text(codes[i]));
        if (codes[i].kind == OPK_FAULT_NO_MAJORITY && model.no_majority_bit >= 0 &&
            int'(codes[i].first_bit) != model.no_majority_bit)
          code_fail($sformatf("NO_MAJORITY with the lowest bit the voting copies differ in, %0d",
                              model.no_majority_bit), code_text(codes[i]));
        if (codes[i].kind == OPK_FAULT_COMMON_CAUSE || !model.same_slot) common = 1;
      end
    end
    if (!common)
      code_fail(model.same_slot ? "COMMON_CAUSE code" : "COMMON_CAUSE or NO_MAJORITY code", "none");
    if (!model.same_slot) begin
      check_first_charge(first_charge_code());
      return;
    end

    // Both slots keep a majority, so a charge names the lowest-numbered
    // faulty core of its lane with the lowest differing bit of that lane
    foreach (codes[i]) begin
      if (codes[i].kind == OPK_FAULT_NO_MAJORITY || codes[i].kind == OPK_FAULT_PERMANENT)
        code_fail("no NO_MAJORITY or PERMANENT code", codes[i].kind.name());
      if (codes[i].kind inside {OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD, OPK_FAULT_LONE}) begin
        bit charge_ok;
        charge_ok = 0;
        foreach (model.faults[k]) begin
          int lowest;
          int lowest_core;
          lowest = model.value_bit(model.faults[k]);
          foreach (model.faults[j])
            if (model.value_lane(model.faults[j]) == model.value_lane(model.faults[k]) &&
                model.value_bit(model.faults[j]) < lowest)
              lowest = model.value_bit(model.faults[j]);
          lowest_core = model.faults[k].core;
          foreach (model.faults[j])
            if (model.value_lane(model.faults[j]) == model.value_lane(model.faults[k]) &&
                model.faults[j].core < lowest_core)
              lowest_core = model.faults[j].core;
          if (codes[i].kind == OPK_FAULT_VALUE && int'(codes[i].core) == lowest_core &&
              codes[i].lane == model.value_lane(model.faults[k]) &&
              int'(codes[i].first_bit) == lowest)
            charge_ok = 1;
        end
        if (!charge_ok)
          code_fail("VALUE code of a faulty core on its lane and lowest bit", $sformatf(
                    "%s core %0d lane %0d bit %0d", codes[i].kind.name(), codes[i].core,
                    codes[i].lane, codes[i].first_bit));
      end
    end
  endfunction

  // ==========================================================================
  // End-of-test register checks
  // ==========================================================================

  // Disagreement codes naming a core on a lane
  function automatic int charge_codes(int core, int lane);
    int count;
    count = 0;
    foreach (codes[i])
      if (codes[i].kind inside {OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD, OPK_FAULT_LONE} &&
          int'(codes[i].core) == core && int'(codes[i].lane) == lane)
        count++;
    return count;
  endfunction

  // Every counter and bucket against the model. Where the first lane of a
  // fault depends on timing, the model gives the lanes it can be, and the
  // port transfers give the lanes whose reports fall in the cycle of the
  // first charge, so the total is exact and only lanes of the model's set
  // may move.
  task automatic check_counter_registers();
    logic [31:0] rdata;
    logic [31:0] increment;
    int          seen       [NumCores][NumLanes];
    int          total;
    int          expected_total;
    bit          first_lanes[NumLanes];
    int          first_cycle;
    increment = regs.read(RegBucketInc);
    if (model.faults.size() > 0 && cycle > 60000)
      check_fail("counter readout", "within one leak period of 65535 cycles", $sformatf(
                 "cycle %0d", cycle));
    for (int c = 0; c < int'(NumCores); c++) begin
      total = 0;
      expected_total = 0;
      if (model.counter_from_codes[c]) begin
        first_cycle = tmr_first_charge(c, first_lanes);
        $display("INFO first charge of core %0d from the ports: cycle %0d lanes %b", c, first_cycle,
                 {first_lanes[5], first_lanes[4], first_lanes[3], first_lanes[2], first_lanes[1],
                  first_lanes[0]});
        if (first_cycle < 0)
          check_fail($sformatf("first charge of core %0d", c), "found in the port transfers", "none");
        foreach (first_lanes[l]) if (first_lanes[l]) expected_total++;
      end else if (model.faulty.size() == 1 && c == model.code_core && model.charge_known) begin
        // Port timing beside the model's own lanes, for the record
        first_cycle = tmr_first_charge(c, first_lanes);
        $display("INFO first charge of core %0d from the ports: cycle %0d lanes %b, model lanes %p", c,
                 first_cycle, {first_lanes[5], first_lanes[4], first_lanes[3], first_lanes[2],
                 first_lanes[1], first_lanes[0]}, model.charge_lanes);
      end
      for (int l = 0; l < int'(NumLanes); l++) begin
        seen[c][l] = 0;
        if (!opk_lane_present(Cfg, l)) continue;
        reg_read(counter_addr(c, l), rdata);
        seen[c][l] = int'(rdata);
        if (model.counter_from_codes[c]) begin
          if (seen[c][l] != 0 && !model.counter_lane_ok[l])
            check_fail($sformatf("COUNTER[%0d][%0d]", c, l), "0 (lane not charged by the fault)",
                       $sformatf("%0d", seen[c][l]));
          total += seen[c][l];
        end else begin
          if (seen[c][l] != model.exp_counter[c][l])
            check_fail($sformatf("COUNTER[%0d][%0d]", c, l), $sformatf(
                       "%0d", model.exp_counter[c][l]), $sformatf("%0d", seen[c][l]));
          total += model.exp_counter[c][l];
        end
      end
      if (model.counter_from_codes[c]) begin
        if (total != expected_total)
          check_fail($sformatf("counters of core %0d", c), $sformatf(
                     "%0d in total, one per lane reported in the first charge cycle", expected_total),
                     $sformatf("%0d", total));
        total = expected_total;
      end
      reg_read(RegBucket0 + 12'(4 * c), rdata);
      if (rdata != 32'(total) * increment)
        check_fail($sformatf("BUCKET%0d", c), $sformatf("%0d", 32'(total) * increment), $sformatf(
                   "%0d", rdata));
    end
    reg_read(RegFaultStatus, rdata);
    if ((rdata & model.status_must) != model.status_must ||
        (rdata & ~(model.status_must | model.status_may)) != 0 ||
        (!model.counter_exact && (rdata & model.status_may & ~model.status_must) == 0))
      check_fail("FAULT_STATUS", $sformatf("%h with any of %h", model.status_must, model.status_may),
                 $sformatf("%h", rdata));
    reg_expect(RegFaultLost, model.exp_lost);
    reg_expect(RegPairBucket, 0);
  endtask

  // Every COUNTER register against the model alone, and each bucket against
  // the charges of its core before any COUNTER_CLEAR
  task automatic check_counter_values(int charges[NumCores]);
    logic [31:0] rdata;
    logic [31:0] increment;
    if (!model.counters_known || !model.counter_exact)
      check_fail("counter prediction", "exact for this test", "left open by the model");
    increment = regs.read(RegBucketInc);
    for (int c = 0; c < int'(NumCores); c++) begin
      for (int l = 0; l < int'(NumLanes); l++) begin
        if (!opk_lane_present(Cfg, l)) continue;
        reg_read(counter_addr(c, l), rdata);
        if (int'(rdata) != model.exp_counter[c][l])
          check_fail($sformatf("COUNTER[%0d][%0d]", c, l), $sformatf("%0d", model.exp_counter[c][l]),
                     $sformatf("%0d", rdata));
      end
      reg_read(RegBucket0 + 12'(4 * c), rdata);
      if (rdata != 32'(charges[c]) * increment)
        check_fail($sformatf("BUCKET%0d", c), $sformatf("%0d", 32'(charges[c]) * increment),
                   $sformatf("%0d", rdata));
    end
    reg_expect(RegPairBucket, 0);
  endtask

  // COUNTER_CLEAR clears every counter and leaves the buckets, then W1C
  task automatic check_counter_clear();
    logic [31:0] rdata;
    logic [31:0] buckets[NumCores];
    logic [31:0] status;
    for (int c = 0; c < int'(NumCores); c++) reg_read(RegBucket0 + 12'(4 * c), buckets[c]);
    reg_read(RegFaultStatus, status);
    reg_write(RegCounterClear, 32'h1);
    for (int c = 0; c < int'(NumCores); c++)
      for (int l = 0; l < int'(NumLanes); l++)
        if (opk_lane_present(Cfg, l)) reg_expect(counter_addr(c, l), 0);
    for (int c = 0; c < int'(NumCores); c++) reg_expect(RegBucket0 + 12'(4 * c), buckets[c]);
    if (buckets[model.code_core] == 0)
      check_fail("bucket of the faulty core before the clear", "non-zero", "0");
    reg_expect(RegFaultStatus, status);
    reg_write(RegFaultStatus, status);
    reg_expect(RegFaultStatus, 0);
  endtask

  // FAULT_STATUS bits are sticky and clear one at a time
  task automatic check_fault_status_clear();
    logic [31:0] status;
    reg_read(RegFaultStatus, status);
    if (status != model.status_must)
      check_fail("FAULT_STATUS", $sformatf("%h", model.status_must), $sformatf("%h", status));
    reg_write(RegFaultStatus, 32'h0);
    reg_expect(RegFaultStatus, status);
    reg_write(RegFaultStatus, 32'd1 << OPK_FAULT_VALUE);
    reg_expect(RegFaultStatus, status & ~(32'd1 << OPK_FAULT_VALUE));
    reg_write(RegFaultStatus, FaultKindMask);
    reg_expect(RegFaultStatus, 0);
  endtask

  // Safe state seen through STATUS, and the voted master drained
  task automatic check_safe_registers();
    logic [31:0] rdata;
    reg_read(RegStatus, rdata);
    if (rdata[1:0] != 2'd2 || !rdata[14])
      check_fail("STATUS in safe state", "mode 2 and safe bit", $sformatf("%h", rdata));
    reg_read(RegMode, rdata);
    foreach (plant.r_queue[id])
      if (plant.r_queue[id].size() != 0)
        check_fail("outstanding read", "complete", $sformatf(
                   "%0d beats left on ID %0d", plant.r_queue[id].size(), id));
    foreach (plant.b_queue[id])
      if (plant.b_queue[id].size() != 0)
        check_fail("outstanding write response", "delivered", $sformatf(
                   "%0d left on ID %0d", plant.b_queue[id].size(), id));
    if (plant.aw_queue.size() != plant.w_queue.size())
      check_fail("accepted writes", "every AW with its W", $sformatf(
                 "%0d AW %0d W", plant.aw_queue.size(), plant.w_queue.size()));
    if (m_aw_valid || m_ar_valid || m_w_valid)
      check_fail("voted master at the end", "idle", $sformatf(
                 "AW %b W %b AR %b", m_aw_valid, m_w_valid, m_ar_valid));
  endtask

  // Reset clears the safe state and the pair toggles again
  task automatic check_safe_reset();
    logic [31:0] rdata;
    logic        previous;
    running = 0;
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (safe_state || err_p || !err_n)
        check_fail("reset after the safe state", "safe low, p 0 n 1", $sformatf(
                   "safe %b p %b n %b", safe_state, err_p, err_n));
    end
    #1;
    rst_n = 1'b1;
    regs.reset();
    previous = err_p;
    for (int k = 0; k < 60; k++) begin
      @(posedge clk);
      if (safe_state || mode != OPK_MODE_TMR)
        check_fail("after reset", "safe low and mode 0", $sformatf("safe %b mode %0d", safe_state,
                   mode));
      if (err_p == err_n || (k > 0 && err_p == previous))
        check_fail("error pair after reset", "complementary and toggling", $sformatf(
                   "p %b n %b", err_p, err_n));
      previous = err_p;
    end
    reg_expect(RegStatus, StatusRunning);
    reg_expect(RegFaultStatus, 0);
  endtask

  task automatic end_checks();
    apb_result = "";
    if (leak_test) wait (!leak_busy);
    seq_settle();
    if (seq_test) seq_end_checks();
    master_hold_end_checks();
    apb_result = "counters";
    if (check_counters) begin
      if (model.counters_known) check_counter_registers();
      else check_fail("counter prediction", "made by the model", "none");
    end
    if (cfg.test == "counter_clear") check_counter_clear();
    if (cfg.test == "signal_mask") check_fault_status_clear();
    apb_result = "safe";
    if (model.safe_expected) check_safe_registers();
    if (cfg.test == "safe_reset") check_safe_reset();
    if (cfg.test == "fcu_overflow") check_overflow();
    if (leak_test) leak_end_checks();
    if (dual_active()) dual_end_checks();
    regs_end_checks();
    apb_result = "";
  endtask

  function automatic string figure(int value);
    return (value < -100 || value == -1) ? "none" : $sformatf("%0d", value);
  endfunction

  function automatic void report_measures();
    $display("MEASURE retire_latency max=%s target=S+2 S=%0d", figure(max_ret_latency),
             cfg.stagger);
    $display("MEASURE aw_latency max=%s target=S+2 S=%0d", figure(max_aw_latency), cfg.stagger);
    $display("MEASURE w_latency max=%s target=S+2 S=%0d", figure(max_w_latency), cfg.stagger);
    $display("MEASURE ar_latency max=%s target=S+2 S=%0d", figure(max_ar_latency), cfg.stagger);
    $display("MEASURE iack_latency max=%s target=S+2 S=%0d", figure(max_iack_latency), cfg.stagger);
    $display("MEASURE irq_latency max=%s target=2", figure(max_irq_latency));
    for (int c = 0; c < int'(NumCores); c++) begin
      $display("MEASURE r_latency_core%0d max=%s target=2+d d=%0d", c, figure(
               max_r_latency[c] + c * int'(cfg.stagger)), c * cfg.stagger);
      $display("MEASURE b_latency_core%0d max=%s target=2+d d=%0d", c, figure(
               max_b_latency[c] + c * int'(cfg.stagger)), c * cfg.stagger);
    end
    $display("MEASURE r_throughput beats=%0d stall_cycles=%0d target=1 beat per cycle", r_beats,
             r_stall_cycles);
    if (shift_check) begin
      for (int c = 1; c < int'(NumCores); c++) begin
        string offset;
        string target;
        offset = (release_cycle[c] < 0 || release_cycle[0] < 0) ? "none" : $sformatf(
            "%0d", release_cycle[c] - release_cycle[0]);
        target = (c == 1) ? "S" : "2S";
        $display("MEASURE release_offset_core%0d max=%s target=%s S=%0d", c, offset, target,
                 cfg.stagger);
      end
      $display("MEASURE input_shift_errors max=%0d target=0 S=%0d", inbound_errors, cfg.stagger);
      $display("MEASURE r_back_to_back max=%0d target=>=%0d S=%0d", r_longest_run,
               2 * LineBytes / cfg.bus_bytes, cfg.stagger);
    end
    if (dual_active()) dual_report_measures();
    if (dual_active()) mode_power_report();
    throughput_report();
  endfunction

  function automatic void check_measures();
    int bound;
    bound = int'(cfg.stagger) + 2;
    if (max_ret_latency < 0 || max_aw_latency < 0 || max_w_latency < 0 || max_ar_latency < 0 ||
        max_iack_latency < 0 || max_irq_latency < 0 || max_r_latency[0] < -100 || max_b_latency[0] < -100)
      fail("latency", "every figure measured", "a figure without samples");
    if (max_ret_latency > bound)
      fail("retire latency", $sformatf("<= %0d", bound), $sformatf("%0d", max_ret_latency));
    if (max_aw_latency > bound)
      fail("AW latency", $sformatf("<= %0d", bound), $sformatf("%0d", max_aw_latency));
    if (max_w_latency > bound)
      fail("W latency", $sformatf("<= %0d", bound), $sformatf("%0d", max_w_latency));
    if (max_ar_latency > bound)
      fail("AR latency", $sformatf("<= %0d", bound), $sformatf("%0d", max_ar_latency));
    if (max_iack_latency > bound)
      fail("acknowledge latency", $sformatf("<= %0d", bound), $sformatf("%0d", max_iack_latency));
    if (max_irq_latency > 2) fail("interrupt latency", "<= 2", $sformatf("%0d", max_irq_latency));
    for (int c = 0; c < int'(NumCores); c++) begin
      if (max_r_latency[c] > 2)
        fail($sformatf("R delivery core %0d", c), "<= 2+d", $sformatf("%0d+d", max_r_latency[c]));
      if (max_b_latency[c] > 2)
        fail($sformatf("B delivery core %0d", c), "<= 2+d", $sformatf("%0d+d", max_b_latency[c]));
    end
    if (r_timeline_errors != 0)
      fail("R timeline", "lead time + offset", $sformatf("%0d beats off", r_timeline_errors));
    if (r_stall_cycles != 0)
      fail("R throughput", "no stall cycle", $sformatf("%0d stall cycles", r_stall_cycles));
    if (r_beats < 64) fail("R throughput", "at least 64 beats", $sformatf("%0d", r_beats));
    // Two whole line fills back to back show the burst boundary costs no cycle
    if (shift_check && r_longest_run < 2 * LineBytes / cfg.bus_bytes)
      fail("R beats back to back", $sformatf("at least %0d", 2 * LineBytes / cfg.bus_bytes),
           $sformatf("%0d", r_longest_run));
    if (shift_check)
      for (int c = 1; c < int'(NumCores); c++)
        if (release_cycle[c] < 0 || release_cycle[c] - release_cycle[0] != c * int'(cfg.stagger))
          fail($sformatf("core %0d release offset", c), $sformatf("%0d", c * cfg.stagger),
               $sformatf("%0d", release_cycle[c] - release_cycle[0]));
  endfunction

  initial begin
    string name;
    int unsigned seed;
    int unsigned value;

    // Reset falls at 1 ps so every flop with an asynchronous reset sees the edge
    running = 0;
    rst_n   = 1'b1;
    #1;
    rst_n = 1'b0;
    cycle = 0;
    fail_count = 0;
    code_fail_count = 0;
    safe_seen = 0;
    max_ret_latency = -1;
    max_aw_latency = -1;
    max_w_latency = -1;
    max_ar_latency = -1;
    max_iack_latency = -1;
    max_irq_latency = -1;
    for (int c = 0; c < int'(NumCores); c++) begin
      max_r_latency[c] = -1000;
      max_b_latency[c] = -1000;
    end
    r_beats = 0;
    r_run = 0;
    r_longest_run = 0;
    r_stall_cycles = 0;
    r_timeline_errors = 0;
    regs = new(Build);
    apb_result = "";
    prologue_busy = 0;
    prologue_done_cycle = -1;
    register_busy = 0;
    inbound_errors = 0;
    fault_inject_cycle = -1;
    signaled_code_cycle = -1;
    apb_accesses = 0;
    apb_trace = $test$plusargs("apb_trace");
    for (int c = 0; c < int'(NumCores); c++) release_cycle[c] = -1;
    cover_fault = new();
    cover_code = new();
    cover_run = new();
    cover_retire = new();

    cfg = new(Build);
    if (!$value$plusargs("test=%s", name)) name = "fault_free";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("latency=%d", value)) cfg.latency = value;
    if (!$value$plusargs("trace=%s", cfg.trace)) cfg.trace = "";
    cfg.test = name;
    cfg.seed = seed;
    bursty   = $test$plusargs("backpressure");
    void'($urandom(seed));
    setup_test();
    cover_run.sample(int'(cfg.stagger), int'(Build));
    hit($sformatf("stagger.%0d", cfg.stagger));
    // trace_NAME, and trace_NAME_KIND_cN for a replay with one fault
    if (name == "trace" || seq_trace) begin
      string base;
      base = "";
      for (int i = cfg.trace.len() - 1; i >= 0; i--) begin
        if (cfg.trace[i] == "/") break;
        base = {string'(cfg.trace[i]), base};
      end
      if (base.len() > 4) base = base.substr(0, base.len() - 5);
      name = {"trace_", base, name.substr(5, name.len() - 1)};
    end
    start_run();
    add_result("signal");
    add_result("recovery");
    if (check_counters || regs_kind != "") add_result("counters");
    if (model.safe_expected) add_result("safe");
    $display(
        "INFO test=%s build=%s seed=%0d ops=%0d records=%0d aw=%0d ar=%0d iack=%0d faults=%0d safe_expected=%0d",
        name, cfg.build_name, seed, prog.ops.size(), model.exp_ret.size(), model.exp_aw.size(),
        model.exp_ar.size(), model.exp_iack.size(), faults.size(), model.safe_expected);

    // Reset with the plant idle
    repeat (4) @(posedge clk);
    running = 1;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Register traffic starts in the first cycle after reset
    if (register_test) begin
      register_busy = 1;
      fork
        register_sequence();
      join_none
    end else if (prologue_addr.size() > 0) begin
      prologue_busy = 1;
      fork
        register_prologue();
      join_none
    end
    if (seq_expected > 0)
      fork
        seq_monitor();
      join_none
    if (leak_test)
      fork
        leak_poll();
      join_none
    if (safe_dual_active()) begin
      fork
        safe_dual_sequence();
      join_none
    end else if (dual_defect_active()) begin
      fork
        dual_defect_sequence();
      join_none
    end else if (ack_cases_active()) begin
      fork
        ack_cases_sequence();
      join_none
    end else if (dual_active() && !recovery_defects_active()) begin
      fork
        dual_sequence();
      join_none
    end
    if (recovery_defects_active())
      fork
        recovery_defects_sequence();
      join_none
    if (regs_forks()) begin
      register_busy = 1;
      fork
        regs_sequence();
      join_none
    end
    if (sweep_forks()) begin
      register_busy = 1;
      fork
        sweep_sequence();
      join_none
    end

    end_cycle = 0;
    while (fail_count == 0 || cycle < fail_cycle + 20 || dual_keep_going()) begin
      @(posedge clk);
      #1;
      cycle++;

      // Reset in mid-traffic, then the program starts over
      if (reset_at >= 0 && int'(cycle) == reset_at) begin
        $display("INFO cycle=%0d reset in mid-traffic, mon=%0d aw=%0d ar=%0d", cycle, mon_count,
                 aw_count, ar_count);
        rst_n = 1'b0;
        repeat (3) begin
          @(posedge clk);
          #1;
          cycle++;
        end
        hit("reset.mid_traffic");
        start_run();
        if (present_stale) plant.present_stale_beat();
        rst_n = 1'b1;
        if (seq_test) seq_after_reset();
      end

      if (regs_finished()) break;
      if (register_busy || prologue_busy || seq_apb_busy || leak_busy || dual_busy()) begin
        end_cycle = 0;
      end else if (model.safe_expected) begin
        if (safe_seen && int'(mon_count) >= model.min_records && cycle > safe_cycle + 300) break;
      end else if (stream_done()) begin
        if (end_cycle == 0) end_cycle = cycle;
        if (cycle > end_cycle + 300) break;
      end
      if (cycle >= cfg.max_cycles) begin
        fail("watchdog", $sformatf("end within %0d cycles", cfg.max_cycles), $sformatf(
             "records %0d/%0d aw %0d/%0d w %0d/%0d ar %0d/%0d iack %0d/%0d end %0d safe %0d",
             mon_count,
             model.exp_ret.size(),
             aw_count,
             model.exp_aw.size(),
             w_count,
             model.exp_w.size(),
             ar_count,
             model.exp_ar.size(),
             iack_count,
             model.exp_iack.size(),
             plant.test_end_seen,
             safe_seen
             ));
        hit("watchdog.expired");
        break;
      end
      if (fail_count != 0 && cycle >= fail_cycle + 20 && !dual_keep_going()) break;
    end

    recovery_end_of_run();

    // End-of-test checks
    if (fail_count == 0) begin
      if (model.safe_expected && !safe_seen) fail("safe state", "request", "none");
      if (!model.safe_expected && plant.test_end_value != 0)
        fail("test end", "value 0", $sformatf("%0d", plant.test_end_value));
      if (model.safe_expected && int'(mon_count) < model.min_records)
        fail("monitor", $sformatf("at least %0d records", model.min_records), $sformatf(
             "%0d", mon_count));
      for (int c = 0; c < int'(NumCores); c++) begin
        bit is_faulty;
        is_faulty = 0;
        foreach (model.faulty[i]) if (model.faulty[i] == c) is_faulty = 1;
        if (!is_faulty && cores[c].stray_beats != 0)
          fail($sformatf("core %0d read data", c), "no beat without a request", $sformatf(
               "%0d stray beats", cores[c].stray_beats));
      end
    end
    // Both closing copies of the same_cycle store arrive together from core 2
    if (same_cycle_op >= 0) begin
      int record;
      int write;
      record = model.record_of_op(same_cycle_op);
      write = -1;
      foreach (model.exp_aw_op[k]) if (model.exp_aw_op[k] == same_cycle_op) write = k;
      if (record >= ret_time[2].size() || write < 0 || write >= w_time[2].size())
        fail("core 2 store copies", "retire record and W beat transferred", "missing");
      else if (ret_time[2][record] != w_time[2][write])
        fail("core 2 store copies", "retire record and W beat in one cycle", $sformatf(
             "retire %0d W %0d", ret_time[2][record], w_time[2][write]));

      // Both output paths have the latency of the fault-free runs, so a
      // record and W beat first shown in one cycle were decided in one cycle
      else if (!mon_time.exists(record) || !w_shown_time.exists(write))
        fail("store slots", "record on the monitor port and W beat on the voted master", "missing");
      else if (mon_time[record] != w_shown_time[write])
        fail("store slots decided", "record and W beat first shown in one cycle", $sformatf(
             "record %0d W %0d", mon_time[record], w_shown_time[write]));
      else hit("common_cause.one_cycle");
    end

    // Largest lag of the held core's R takes behind the later of the other two
    if (window_core >= 0) begin
      int lag;
      int first;
      int second;
      lag = 0;
      first = (window_core == 0) ? 1 : 0;
      second = (window_core == 2) ? 1 : 2;
      foreach (r_take_own[first][k]) begin
        int later;
        if (k >= r_take_own[second].size()) break;
        later = (r_take_own[first][k] > r_take_own[second][k]) ? r_take_own[first][k] :
            r_take_own[second][k];
        if (k >= r_take_own[window_core].size()) begin
          lag = (lag > 9) ? lag : 9;
          break;
        end
        if (int'(r_take_own[window_core][k]) - later > lag)
          lag = int'(r_take_own[window_core][k]) - later;
      end
      $display("INFO R take lag of core %0d max=%0d", window_core, lag);
      if ((window_lag == 8 && lag != 8) || (window_lag == 9 && lag < 9))
        fail($sformatf("R take lag of core %0d", window_core), $sformatf(
             "%s%0d cycles", (window_lag == 9) ? "at least " : "", window_lag), $sformatf("%0d", lag));
    end

    // Register readout, bounded in case the APB slave stops answering
    if (register_busy || prologue_busy) fail("register sequence", "complete", "still running");
    else begin
      bit finished;
      finished = 0;
      fork
        begin
          end_checks();
          finished = 1;
        end
        begin
          repeat (5000) @(posedge clk);
        end
      join_any
      disable fork;
      if (!finished) fail("register readout", "complete within 5000 cycles", "stuck");
    end
    if (fcu_hold) fail("fault code hold", "released", "never released");
    if (pair_must_fall() && !pair_low_seen && cfg.test != "safe_reset")
      sub_fail("signal", "error pair after the fault", "both low", "toggling");

    $display("INFO register accesses=%0d release cycles=%0d %0d %0d", apb_accesses, release_cycle[0],
             release_cycle[1], release_cycle[2]);
    report_measures();
    if (measure_assert && fail_count == 0) check_measures();
    if (full_rate_check && fail_count == 0) check_full_rate();
    if (!seq_own_codes) check_codes();
    if (seq_test) check_seq_codes();
    check_decision_codes();
    check_code_order();
    check_safe_halts();
    signal_resync_end_checks();
    lone_wait_end_checks();
    safe_dual_end_checks();
    dual_defect_end_checks();
    ack_cases_end_checks();
    recovery_defects_end_checks();

    // Window and hang expiry seen through the fault codes
    foreach (codes[i]) begin
      if (codes[i].kind == OPK_FAULT_LATE) hit("expiry.window");
      if (codes[i].kind == OPK_FAULT_LONE) hit("expiry.hang");
    end
    if (safe_seen) hit("safe_state.requested");
    foreach (cover_hits[key]) $display("COVER %s %0d", key, cover_hits[key]);

    if (fail_count == 0) $display("RESULT %s_%s_s%0d PASS", name, cfg.build_name, seed);
    else
      $display(
          "RESULT %s_%s_s%0d FAIL seed=%0d cycle=%0d %s",
          name,
          cfg.build_name,
          seed,
          seed,
          fail_cycle,
          fail_text
      );
    foreach (extra_names[i]) begin
      string result;
      result = extra_names[i];
      if (extra_count[result] == 0)
        $display("RESULT %s_%s_%s_s%0d PASS", name, result, cfg.build_name, seed);
      else
        $display("RESULT %s_%s_%s_s%0d FAIL seed=%0d cycle=%0d %s", name, result, cfg.build_name,
                 seed, seed, extra_cycle[result], extra_text[result]);
    end
    if (code_fail_count == 0) $display("RESULT %s_codes_%s_s%0d PASS", name, cfg.build_name, seed);
    else
      $display(
          "RESULT %s_codes_%s_s%0d FAIL seed=%0d cycle=%0d %s",
          name,
          cfg.build_name,
          seed,
          seed,
          cycle,
          code_fail_text
      );
    if (power_window == "idle" || power_window == "dual") power_dump();
    $finish;
  end

  // ==========================================================================
  // Activity dump
  // ==========================================================================

  // $dumpoff has no effect under Verilator, so a run dumps one window and ends
  // with it. The traffic window opens at cycle 1000, the idle and dual windows
  // after the result lines, when the program has ended and the plant is quiet.
  // The dual window is the idle window of a dual-mode test.
  string       power_vcd;
  string       power_window;
  int unsigned power_cycles;

  // Retire lanes are counted at the core ports, AXI transfers at the master
  task automatic power_dump();
    int unsigned records;
    int unsigned writes;
    int unsigned beats_w;
    int unsigned reads;
    int unsigned beats_r;
    int unsigned lanes_valid;
    int unsigned full_cycles;
    @(negedge clk);
    records     = mon_count;
    writes      = aw_count;
    beats_w     = w_count;
    reads       = ar_count;
    beats_r     = r_beats;
    lanes_valid = 0;
    full_cycles = 0;
    $dumpfile(power_vcd);
    $dumpvars(0, dut);
    repeat (power_cycles) begin
      @(negedge clk);
      lanes_valid += $countones(core_ret_valid);
      if (&core_ret_valid) full_cycles++;
    end
    $display("POWER window=%s cycles=%0d records=%0d aw=%0d w=%0d ar=%0d r=%0d lanes=%0d lane_valid=%0d full_cycles=%0d",
             power_window, power_cycles, mon_count - records, aw_count - writes, w_count - beats_w,
             ar_count - reads, r_beats - beats_r, NumCores * Lanes, lanes_valid, full_cycles);
    $finish;
  endtask

  initial begin
    power_window = "";
    if ($value$plusargs("power_vcd=%s", power_vcd)) begin
      if (!$value$plusargs("power_window=%s", power_window)) power_window = "traffic";
      if (!$value$plusargs("power_cycles=%d", power_cycles)) power_cycles = 1000;
      if (power_window == "traffic") begin
        wait (cycle == 1000);
        power_dump();
      end else if (power_window != "idle" && power_window != "dual") begin
        $fatal(1, "unknown power window %s", power_window);
      end
    end
  end

`include "opk_tb_regtests.svh"
`include "opk_tb_reg_sweep.svh"
`include "opk_tb_lane_charges.svh"
`include "opk_tb_self_test.svh"
`include "opk_tb_throughput.svh"
`include "opk_tb_port_dump.svh"
`include "opk_tb_code_order.svh"
`include "opk_tb_safe_rules.svh"
`include "opk_tb_signal_resync.svh"
`include "opk_tb_lone_wait.svh"
`include "opk_tb_safe_dual.svh"
`include "opk_tb_dual_defects.svh"
`include "opk_tb_recovery_defects.svh"
`include "opk_tb_ack_cases.svh"

endmodule
