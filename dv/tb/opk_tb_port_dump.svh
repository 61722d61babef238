// ============================================================================
// opk_tb_port_dump.svh  Cycle-by-cycle record of the DUT ports
// ============================================================================

  // One line per rising edge: the reset state, the inputs taken at the edge
  // and the outputs seen before it, in the order of the header. The
  // testbench drives the DUT within 3 ps after a rising edge, so a line is
  // written 1 ps before the next edge. A reset pulse that starts and ends
  // between two edges is recorded as p.
  int port_dump_fd = 0;
  int port_dump_cycles = 0;
  bit port_dump_reset_fell = 1'b0;

  function automatic void port_dump_fields(input bit header);
`define OPK_PORT_FIELD(dir, port, signal) \
    if (header) $fwrite(port_dump_fd, "%s %s %0d\n", dir, port, $bits(signal)); \
    else $fwrite(port_dump_fd, " %h", signal);
    `OPK_PORT_FIELD("input",  "core_ret_valid_i",      core_ret_valid)
    `OPK_PORT_FIELD("input",  "core_ret_pc_i",         core_ret_pc)
    `OPK_PORT_FIELD("input",  "core_ret_rd_valid_i",   core_ret_rd_valid)
    `OPK_PORT_FIELD("input",  "core_ret_rd_fp_i",      core_ret_rd_fp)
    `OPK_PORT_FIELD("input",  "core_ret_rd_idx_i",     core_ret_rd_idx)
    `OPK_PORT_FIELD("input",  "core_ret_rd_value_i",   core_ret_rd_value)
    `OPK_PORT_FIELD("input",  "core_ret_csr_valid_i",  core_ret_csr_valid)
    `OPK_PORT_FIELD("input",  "core_ret_csr_addr_i",   core_ret_csr_addr)
    `OPK_PORT_FIELD("input",  "core_ret_csr_value_i",  core_ret_csr_value)
    `OPK_PORT_FIELD("input",  "core_ret_trap_valid_i", core_ret_trap_valid)
    `OPK_PORT_FIELD("input",  "core_ret_trap_cause_i", core_ret_trap_cause)
    `OPK_PORT_FIELD("input",  "core_aw_valid_i",       core_aw_valid)
    `OPK_PORT_FIELD("output", "core_aw_ready_o",       core_aw_ready)
    `OPK_PORT_FIELD("input",  "core_aw_id_i",          core_aw_id)
    `OPK_PORT_FIELD("input",  "core_aw_addr_i",        core_aw_addr)
    `OPK_PORT_FIELD("input",  "core_aw_len_i",         core_aw_len)
    `OPK_PORT_FIELD("input",  "core_aw_size_i",        core_aw_size)
    `OPK_PORT_FIELD("input",  "core_aw_burst_i",       core_aw_burst)
    `OPK_PORT_FIELD("input",  "core_aw_lock_i",        core_aw_lock)
    `OPK_PORT_FIELD("input",  "core_aw_cache_i",       core_aw_cache)
    `OPK_PORT_FIELD("input",  "core_aw_prot_i",        core_aw_prot)
    `OPK_PORT_FIELD("input",  "core_aw_qos_i",         core_aw_qos)
    `OPK_PORT_FIELD("input",  "core_w_valid_i",        core_w_valid)
    `OPK_PORT_FIELD("output", "core_w_ready_o",        core_w_ready)
    `OPK_PORT_FIELD("input",  "core_w_data_i",         core_w_data)
    `OPK_PORT_FIELD("input",  "core_w_strb_i",         core_w_strb)
    `OPK_PORT_FIELD("input",  "core_w_last_i",         core_w_last)
    `OPK_PORT_FIELD("output", "core_b_valid_o",        core_b_valid)
    `OPK_PORT_FIELD("input",  "core_b_ready_i",        core_b_ready)
    `OPK_PORT_FIELD("output", "core_b_id_o",           core_b_id)
    `OPK_PORT_FIELD("output", "core_b_resp_o",         core_b_resp)
    `OPK_PORT_FIELD("input",  "core_ar_valid_i",       core_ar_valid)
    `OPK_PORT_FIELD("output", "core_ar_ready_o",       core_ar_ready)
    `OPK_PORT_FIELD("input",  "core_ar_id_i",          core_ar_id)
    `OPK_PORT_FIELD("input",  "core_ar_addr_i",        core_ar_addr)
    `OPK_PORT_FIELD("input",  "core_ar_len_i",         core_ar_len)
    `OPK_PORT_FIELD("input",  "core_ar_size_i",        core_ar_size)
    `OPK_PORT_FIELD("input",  "core_ar_burst_i",       core_ar_burst)
    `OPK_PORT_FIELD("input",  "core_ar_lock_i",        core_ar_lock)
    `OPK_PORT_FIELD("input",  "core_ar_cache_i",       core_ar_cache)
    `OPK_PORT_FIELD("input",  "core_ar_prot_i",        core_ar_prot)
    `OPK_PORT_FIELD("input",  "core_ar_qos_i",         core_ar_qos)
    `OPK_PORT_FIELD("output", "core_r_valid_o",        core_r_valid)
    `OPK_PORT_FIELD("input",  "core_r_ready_i",        core_r_ready)
    `OPK_PORT_FIELD("output", "core_r_id_o",           core_r_id)
    `OPK_PORT_FIELD("output", "core_r_data_o",         core_r_data)
    `OPK_PORT_FIELD("output", "core_r_resp_o",         core_r_resp)
    `OPK_PORT_FIELD("output", "core_r_last_o",         core_r_last)
    `OPK_PORT_FIELD("output", "core_irq_o",            core_irq)
    `OPK_PORT_FIELD("input",  "core_iack_valid_i",     core_iack_valid)
    `OPK_PORT_FIELD("input",  "core_iack_cause_i",     core_iack_cause)
    `OPK_PORT_FIELD("output", "core_rst_no",           core_rst_n)
    `OPK_PORT_FIELD("output", "core_clk_en_o",         core_clk_en)
    `OPK_PORT_FIELD("output", "core_halt_o",           core_halt)
    `OPK_PORT_FIELD("output", "core_resume_o",         core_resume)
    `OPK_PORT_FIELD("input",  "core_halted_i",         core_halted)
    `OPK_PORT_FIELD("input",  "core_resume_pc_i",      core_resume_pc)
    `OPK_PORT_FIELD("input",  "core_resume_priv_i",    core_resume_priv)
    `OPK_PORT_FIELD("output", "core_sw_valid_o",       core_sw_valid)
    `OPK_PORT_FIELD("output", "core_sw_target_o",      core_sw_target)
    `OPK_PORT_FIELD("output", "core_sw_index_o",       core_sw_index)
    `OPK_PORT_FIELD("output", "core_sw_value_o",       core_sw_value)
    `OPK_PORT_FIELD("output", "core_sw_priv_o",        core_sw_priv)
    `OPK_PORT_FIELD("output", "core_inv_o",            core_inv)
    `OPK_PORT_FIELD("input",  "core_inv_done_i",       core_inv_done)
    `OPK_PORT_FIELD("output", "core_qreqn_o",          core_qreqn)
    `OPK_PORT_FIELD("input",  "core_qacceptn_i",       core_qacceptn)
    `OPK_PORT_FIELD("input",  "core_qdeny_i",          core_qdeny)
    `OPK_PORT_FIELD("input",  "core_qactive_i",        core_qactive)
    `OPK_PORT_FIELD("output", "m_aw_valid_o",          m_aw_valid)
    `OPK_PORT_FIELD("input",  "m_aw_ready_i",          m_aw_ready)
    `OPK_PORT_FIELD("output", "m_aw_id_o",             m_aw_id)
    `OPK_PORT_FIELD("output", "m_aw_addr_o",           m_aw_addr)
    `OPK_PORT_FIELD("output", "m_aw_len_o",            m_aw_len)
    `OPK_PORT_FIELD("output", "m_aw_size_o",           m_aw_size)
    `OPK_PORT_FIELD("output", "m_aw_burst_o",          m_aw_burst)
    `OPK_PORT_FIELD("output", "m_aw_lock_o",           m_aw_lock)
    `OPK_PORT_FIELD("output", "m_aw_cache_o",          m_aw_cache)
    `OPK_PORT_FIELD("output", "m_aw_prot_o",           m_aw_prot)
    `OPK_PORT_FIELD("output", "m_aw_qos_o",            m_aw_qos)
    `OPK_PORT_FIELD("output", "m_w_valid_o",           m_w_valid)
    `OPK_PORT_FIELD("input",  "m_w_ready_i",           m_w_ready)
    `OPK_PORT_FIELD("output", "m_w_data_o",            m_w_data)
    `OPK_PORT_FIELD("output", "m_w_strb_o",            m_w_strb)
    `OPK_PORT_FIELD("output", "m_w_last_o",            m_w_last)
    `OPK_PORT_FIELD("input",  "m_b_valid_i",           m_b_valid)
    `OPK_PORT_FIELD("output", "m_b_ready_o",           m_b_ready)
    `OPK_PORT_FIELD("input",  "m_b_id_i",              m_b_id)
    `OPK_PORT_FIELD("input",  "m_b_resp_i",            m_b_resp)
    `OPK_PORT_FIELD("output", "m_ar_valid_o",          m_ar_valid)
    `OPK_PORT_FIELD("input",  "m_ar_ready_i",          m_ar_ready)
    `OPK_PORT_FIELD("output", "m_ar_id_o",             m_ar_id)
    `OPK_PORT_FIELD("output", "m_ar_addr_o",           m_ar_addr)
    `OPK_PORT_FIELD("output", "m_ar_len_o",            m_ar_len)
    `OPK_PORT_FIELD("output", "m_ar_size_o",           m_ar_size)
    `OPK_PORT_FIELD("output", "m_ar_burst_o",          m_ar_burst)
    `OPK_PORT_FIELD("output", "m_ar_lock_o",           m_ar_lock)
    `OPK_PORT_FIELD("output", "m_ar_cache_o",          m_ar_cache)
    `OPK_PORT_FIELD("output", "m_ar_prot_o",           m_ar_prot)
    `OPK_PORT_FIELD("output", "m_ar_qos_o",            m_ar_qos)
    `OPK_PORT_FIELD("input",  "m_r_valid_i",           m_r_valid)
    `OPK_PORT_FIELD("output", "m_r_ready_o",           m_r_ready)
    `OPK_PORT_FIELD("input",  "m_r_id_i",              m_r_id)
    `OPK_PORT_FIELD("input",  "m_r_data_i",            m_r_data)
    `OPK_PORT_FIELD("input",  "m_r_resp_i",            m_r_resp)
    `OPK_PORT_FIELD("input",  "m_r_last_i",            m_r_last)
    `OPK_PORT_FIELD("input",  "irq_i",                 irq)
    `OPK_PORT_FIELD("output", "irq_ack_valid_o",       irq_ack_valid)
    `OPK_PORT_FIELD("output", "irq_ack_cause_o",       irq_ack_cause)
    `OPK_PORT_FIELD("input",  "apb_psel_i",            apb_psel)
    `OPK_PORT_FIELD("input",  "apb_penable_i",         apb_penable)
    `OPK_PORT_FIELD("input",  "apb_pwrite_i",          apb_pwrite)
    `OPK_PORT_FIELD("input",  "apb_paddr_i",           apb_paddr)
    `OPK_PORT_FIELD("input",  "apb_pwdata_i",          apb_pwdata)
    `OPK_PORT_FIELD("input",  "apb_pstrb_i",           apb_pstrb)
    `OPK_PORT_FIELD("input",  "apb_pprot_i",           apb_pprot)
    `OPK_PORT_FIELD("output", "apb_prdata_o",          apb_prdata)
    `OPK_PORT_FIELD("output", "apb_pready_o",          apb_pready)
    `OPK_PORT_FIELD("output", "apb_pslverr_o",         apb_pslverr)
    `OPK_PORT_FIELD("output", "err_p_o",               err_p)
    `OPK_PORT_FIELD("output", "err_n_o",               err_n)
    `OPK_PORT_FIELD("output", "fcu_valid_o",           fcu_valid)
    `OPK_PORT_FIELD("input",  "fcu_ready_i",           fcu_ready)
    `OPK_PORT_FIELD("output", "fcu_code_o",            fcu_code)
    `OPK_PORT_FIELD("output", "safe_state_o",          safe_state)
    `OPK_PORT_FIELD("output", "mode_o",                mode)
    `OPK_PORT_FIELD("output", "mon_valid_o",           mon_valid)
    `OPK_PORT_FIELD("output", "mon_pc_o",              mon_pc)
    `OPK_PORT_FIELD("output", "mon_rd_valid_o",        mon_rd_valid)
    `OPK_PORT_FIELD("output", "mon_rd_fp_o",           mon_rd_fp)
    `OPK_PORT_FIELD("output", "mon_rd_idx_o",          mon_rd_idx)
    `OPK_PORT_FIELD("output", "mon_rd_value_o",        mon_rd_value)
    `OPK_PORT_FIELD("output", "mon_csr_valid_o",       mon_csr_valid)
    `OPK_PORT_FIELD("output", "mon_csr_addr_o",        mon_csr_addr)
    `OPK_PORT_FIELD("output", "mon_csr_value_o",       mon_csr_value)
    `OPK_PORT_FIELD("output", "mon_trap_valid_o",      mon_trap_valid)
    `OPK_PORT_FIELD("output", "mon_trap_cause_o",      mon_trap_cause)
`undef OPK_PORT_FIELD
  endfunction

  always @(negedge rst_n) port_dump_reset_fell = 1'b1;

  initial begin
    string file;
    if ($value$plusargs("port_dump=%s", file)) begin
      port_dump_fd = $fopen(file, "w");
      if (port_dump_fd == 0) $fatal(1, "cannot open port dump %s", file);
      $fwrite(port_dump_fd, "opk_port_dump 1\n");
      port_dump_fields(1'b1);
      $fwrite(port_dump_fd, "cycles\n");
      #4;
      forever begin
        $fwrite(port_dump_fd, "%0d %s", port_dump_cycles,
                !rst_n ? "0" : port_dump_reset_fell ? "p" : "1");
        port_dump_fields(1'b0);
        $fwrite(port_dump_fd, "\n");
        port_dump_reset_fell = 1'b0;
        port_dump_cycles++;
        @(negedge clk);
        #4;
      end
    end
  end

  // Marks a complete dump
  final begin
    if (port_dump_fd != 0) begin
      $fwrite(port_dump_fd, "end %0d\n", port_dump_cycles);
      $fclose(port_dump_fd);
    end
  end
