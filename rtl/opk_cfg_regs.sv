// ============================================================================
// opk_cfg_regs.sv  APB4 configuration and status registers
// ============================================================================

module opk_cfg_regs
  import opk_pkg::*;
#(
    parameter opk_cfg_t Cfg = OpkCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [  ApbAddrW-1:0] apb_paddr_i,
    input  logic [  ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbDataW/8-1:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic [  ApbDataW-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    // Configuration
    output opk_ctrl_t ctrl_o,
    output logic      mode_wr_o,
    output logic      counter_clear_o,
    output logic      parity_error_o,

    // Status
    input opk_mode_e                mode_i,
    input logic      [NumCores-1:0] vote_mask_i,
    input logic      [NumCores-1:0] run_mask_i,
    input logic      [NumCores-1:0] excluded_i,
    input logic      [NumCores-1:0] permanent_i,
    input logic      [NumCores-1:0] deny_i,
    input logic                     safe_i,
    input logic                     resync_active_i,
    input logic                     rollback_active_i,
    input logic                     rejoin_active_i,

    // Counters, buckets and fault status
    input logic [     NumCores-1:0][NumLanes-1:0][CounterW-1:0] counter_i,
    input logic [     NumCores-1:0][ BucketW-1:0]               bucket_i,
    input logic [      BucketW-1:0]                             pair_bucket_i,
    input logic [NumFaultKinds-1:0]                             fault_set_i,
    input logic [     CounterW-1:0]                             fault_lost_i,

    // Self-test walk per lane
    input logic [NumLanes-1:0][ CoreIdxW-1:0] st_core_i,
    input logic [NumLanes-1:0][FirstBitW-1:0] st_bit_i,
    input logic [NumLanes-1:0][ CounterW-1:0] st_passed_i
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  typedef logic [ApbAddrW-1:0] addr_t;
  typedef logic [ApbDataW-1:0] data_t;

  localparam addr_t AddrId = 12'h000;
  localparam addr_t AddrMode = 12'h004;
  localparam addr_t AddrStatus = 12'h008;
  localparam addr_t AddrStagger = 12'h00C;
  localparam addr_t AddrBucketInc = 12'h010;
  localparam addr_t AddrLeakPeriod = 12'h014;
  localparam addr_t AddrBucketThreshold = 12'h018;
  localparam addr_t AddrPairThreshold = 12'h01C;
  localparam addr_t AddrHangTime = 12'h020;
  localparam addr_t AddrEpochLen = 12'h024;
  localparam addr_t AddrSelfTestRate = 12'h028;
  localparam addr_t AddrSignalMask = 12'h02C;
  localparam addr_t AddrControl = 12'h030;
  localparam addr_t AddrLock = 12'h034;
  localparam addr_t AddrCounterClear = 12'h038;
  localparam addr_t AddrFaultStatus = 12'h03C;
  localparam addr_t AddrFaultLost = 12'h040;
  localparam addr_t AddrBucket0 = 12'h044;
  localparam addr_t AddrBucket1 = 12'h048;
  localparam addr_t AddrBucket2 = 12'h04C;
  localparam addr_t AddrPairBucket = 12'h050;

  // Self-test walk window, 0x080 + 4 l
  localparam int unsigned SelfTestBase = 'h080;
  localparam int unsigned SelfTestRegionW = 5;
  localparam int unsigned SelfTestCoreLsb = 8;
  localparam int unsigned SelfTestPassedLsb = 16;

  // Counter window, 0x100 + 32 c + 4 l
  localparam int unsigned CounterBase = 'h100;
  localparam int unsigned CounterRegionW = 7;
  localparam int unsigned CounterCoreLsb = 5;
  localparam int unsigned CounterLaneLsb = 2;

  localparam data_t IdValue = 32'h4F4B_0001;
  localparam data_t IdSmallBuild = 32'h0001_0000;
  localparam data_t IdReadout = (Cfg.ret_lanes == 1) ? (IdValue | IdSmallBuild) : IdValue;

  localparam int unsigned EpochLenMax = 256;

  // Writable registers, the parity-protected ones first
  typedef enum logic [3:0] {
    RegMode            = 4'd0,
    RegStagger         = 4'd1,
    RegBucketInc       = 4'd2,
    RegLeakPeriod      = 4'd3,
    RegBucketThreshold = 4'd4,
    RegPairThreshold   = 4'd5,
    RegHangTime        = 4'd6,
    RegEpochLen        = 4'd7,
    RegSelfTestRate    = 4'd8,
    RegSignalMask      = 4'd9,
    RegControl         = 4'd10,
    RegLock            = 4'd11,
    RegCounterClear    = 4'd12,
    RegFaultStatus     = 4'd13
  } reg_e;

  localparam int unsigned NumParity = 12;
  localparam int unsigned NumWritable = 14;

  typedef logic [NumWritable-1:0] reg_mask_t;

  // ==========================================================================
  // Parity
  // ==========================================================================

  // Odd parity, so a register and its parity bit cleared together are caught
  function automatic logic [NumParity-1:0] parity_of(input opk_ctrl_t ctrl);
    logic [NumParity-1:0] parity;
    parity[RegMode]            = ~^ctrl.mode_req;
    parity[RegStagger]         = ~^ctrl.stagger;
    parity[RegBucketInc]       = ~^ctrl.bucket_inc;
    parity[RegLeakPeriod]      = ~^ctrl.leak_period;
    parity[RegBucketThreshold] = ~^ctrl.bucket_threshold;
    parity[RegPairThreshold]   = ~^ctrl.pair_threshold;
    parity[RegHangTime]        = ~^ctrl.hang_time;
    parity[RegEpochLen]        = ~^ctrl.epoch_len;
    parity[RegSelfTestRate]    = ~^ctrl.self_test_rate;
    parity[RegSignalMask]      = ~^ctrl.signal_mask;
    parity[RegControl]         = ~^ctrl.rejoin_on_qactive;
    parity[RegLock]            = ~^ctrl.lock;
    return parity;
  endfunction

  localparam logic [NumParity-1:0] ParityReset = parity_of(OpkCtrlReset);

  // ==========================================================================
  // Setup phase decode
  // ==========================================================================

  logic      decode;
  logic      access;
  logic      pending_q;
  opk_ctrl_t ctrl_q;

  // A transfer whose setup phase fell in reset is decoded in its first access
  // cycle and completes one cycle later, so it is never dropped silently.
  assign decode = apb_psel_i && !pending_q;
  assign access = apb_psel_i && apb_penable_i && pending_q;

  data_t     status_word;
  data_t     read_word;
  logic      mapped;
  reg_mask_t write_target;
  logic      read_only;
  logic      lock_protected;
  logic      value_legal;
  logic      slave_error;

  always_comb begin
    status_word        = '0;
    status_word[1:0]   = mode_i;
    status_word[4:2]   = vote_mask_i;
    status_word[7:5]   = run_mask_i;
    status_word[10:8]  = excluded_i;
    status_word[13:11] = permanent_i;
    status_word[14]    = safe_i;
    status_word[15]    = resync_active_i;
    status_word[16]    = rollback_active_i;
    status_word[17]    = rejoin_active_i;
    status_word[20:18] = deny_i;
    status_word[21]    = ctrl_q.lock;
  end

  logic [NumFaultKinds-1:0] fault_status_q;

  always_comb begin
    logic [CoreIdxW-1:0] core;
    logic [LaneIdxW-1:0] lane;

    core           = apb_paddr_i[CounterCoreLsb+:CoreIdxW];
    lane           = apb_paddr_i[CounterLaneLsb+:LaneIdxW];
    read_word      = '0;
    mapped         = 1'b1;
    write_target   = '0;
    read_only      = 1'b0;
    lock_protected = 1'b0;
    value_legal    = 1'b1;

    case (apb_paddr_i)
      AddrId: begin
        read_word = IdReadout;
        read_only = 1'b1;
      end
      AddrMode: begin
        read_word[1:0]        = ctrl_q.mode_req;
        write_target[RegMode] = 1'b1;
        value_legal           = apb_pwdata_i <= data_t'(OPK_MODE_DUAL);
      end
      AddrStatus: begin
        read_word = status_word;
        read_only = 1'b1;
      end
      AddrStagger: begin
        read_word[StaggerW-1:0]  = ctrl_q.stagger;
        write_target[RegStagger] = 1'b1;
        lock_protected           = 1'b1;
      end
      AddrBucketInc: begin
        read_word[BucketW-1:0]     = ctrl_q.bucket_inc;
        write_target[RegBucketInc] = 1'b1;
        lock_protected             = 1'b1;
      end
      AddrLeakPeriod: begin
        read_word[LeakPeriodW-1:0]  = ctrl_q.leak_period;
        write_target[RegLeakPeriod] = 1'b1;
        lock_protected              = 1'b1;
      end
      AddrBucketThreshold: begin
        read_word[BucketW-1:0]           = ctrl_q.bucket_threshold;
        write_target[RegBucketThreshold] = 1'b1;
        lock_protected                   = 1'b1;
      end
      AddrPairThreshold: begin
        read_word[BucketW-1:0]         = ctrl_q.pair_threshold;
        write_target[RegPairThreshold] = 1'b1;
        lock_protected                 = 1'b1;
      end
      AddrHangTime: begin
        read_word[HangTimeW-1:0]  = ctrl_q.hang_time;
        write_target[RegHangTime] = 1'b1;
        lock_protected            = 1'b1;
      end
      AddrEpochLen: begin
        read_word[EpochLenW-1:0]  = ctrl_q.epoch_len;
        write_target[RegEpochLen] = 1'b1;
        lock_protected            = 1'b1;
        value_legal               = apb_pwdata_i != '0 && apb_pwdata_i <= data_t'(EpochLenMax);
      end
      AddrSelfTestRate: begin
        read_word[SelfTestRateW-1:0]  = ctrl_q.self_test_rate;
        write_target[RegSelfTestRate] = 1'b1;
        lock_protected                = 1'b1;
      end
      AddrSignalMask: begin
        read_word[NumFaultKinds-1:0] = ctrl_q.signal_mask;
        write_target[RegSignalMask]  = 1'b1;
        lock_protected               = 1'b1;
      end
      AddrControl: begin
        read_word[0]             = ctrl_q.rejoin_on_qactive;
        write_target[RegControl] = 1'b1;
        lock_protected           = 1'b1;
      end
      AddrLock: begin
        read_word[0]          = ctrl_q.lock;
        write_target[RegLock] = 1'b1;
      end
      AddrCounterClear: begin
        write_target[RegCounterClear] = 1'b1;
      end
      AddrFaultStatus: begin
        read_word[NumFaultKinds-1:0] = fault_status_q;
        write_target[RegFaultStatus] = 1'b1;
      end
      AddrFaultLost: begin
        read_word[CounterW-1:0] = fault_lost_i;
        read_only               = 1'b1;
      end
      AddrBucket0, AddrBucket1, AddrBucket2: begin
        read_word[BucketW-1:0] = bucket_i[apb_paddr_i[3:2]-2'd1];
        read_only              = 1'b1;
      end
      AddrPairBucket: begin
        read_word[BucketW-1:0] = pair_bucket_i;
        read_only              = 1'b1;
      end
      default: begin
        read_only = 1'b1;
        if (apb_paddr_i[ApbAddrW-1:SelfTestRegionW] == (ApbAddrW - SelfTestRegionW)'(SelfTestBase >> SelfTestRegionW)) begin
          // Self-test walk window, lanes 6 and 7 are holes
          mapped = apb_paddr_i[1:0] == 2'b00 && 32'(lane) < NumLanes;
          if (mapped) begin
            read_word[FirstBitW-1:0] = st_bit_i[lane];
            read_word[SelfTestCoreLsb+:CoreIdxW] = st_core_i[lane];
            read_word[SelfTestPassedLsb+:CounterW] = st_passed_i[lane];
          end
        end else begin
          // Counter window, lanes 6 and 7 and core 3 are holes
          mapped    = apb_paddr_i[ApbAddrW-1:CounterRegionW] == (ApbAddrW - CounterRegionW)'(CounterBase >> CounterRegionW)
                   && apb_paddr_i[1:0] == 2'b00
                   && 32'(core) < NumCores
                   && 32'(lane) < NumLanes;
          if (mapped && opk_lane_present(Cfg, 32'(lane))) begin
            read_word[CounterW-1:0] = counter_i[core][lane];
          end
        end
      end
    endcase

    slave_error = !mapped
               || (apb_pwrite_i && read_only)
               || (apb_pwrite_i && lock_protected && ctrl_q.lock)
               || (apb_pwrite_i && !value_legal);
  end

  // ==========================================================================
  // Access phase
  // ==========================================================================

  logic      cfg_clk;
  logic      slave_error_q;
  data_t     read_data_q;
  reg_mask_t write_select_q;
  reg_mask_t write_enable;

  always_ff @(posedge cfg_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= 1'b0;
      slave_error_q  <= 1'b0;
      write_select_q <= '0;
    end else if (decode || pending_q) begin
      pending_q      <= decode;
      slave_error_q  <= decode && slave_error;
      write_select_q <= (decode && apb_pwrite_i && !slave_error) ? write_target : '0;
    end
  end

  always_ff @(posedge cfg_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
    end else if (decode) begin
      read_data_q <= (apb_pwrite_i || slave_error) ? '0 : read_word;
    end
  end

  assign write_enable  = access ? write_select_q : '0;

  assign apb_pready_o  = pending_q;
  assign apb_pslverr_o = slave_error_q;
  assign apb_prdata_o  = read_data_q;

  // ==========================================================================
  // Configuration flops
  // ==========================================================================

  logic      [NumParity-1:0] parity_q;
  opk_ctrl_t                 ctrl_write;
  logic      [NumParity-1:0] parity_write;

  always_comb begin
    ctrl_write                   = ctrl_q;
    ctrl_write.mode_req          = opk_mode_e'(apb_pwdata_i[1:0]);
    ctrl_write.stagger           = apb_pwdata_i[StaggerW-1:0];
    ctrl_write.bucket_inc        = apb_pwdata_i[BucketW-1:0];
    ctrl_write.leak_period       = apb_pwdata_i[LeakPeriodW-1:0];
    ctrl_write.bucket_threshold  = apb_pwdata_i[BucketW-1:0];
    ctrl_write.pair_threshold    = apb_pwdata_i[BucketW-1:0];
    ctrl_write.hang_time         = apb_pwdata_i[HangTimeW-1:0];
    ctrl_write.epoch_len         = apb_pwdata_i[EpochLenW-1:0];
    ctrl_write.self_test_rate    = apb_pwdata_i[SelfTestRateW-1:0];
    ctrl_write.signal_mask       = apb_pwdata_i[NumFaultKinds-1:0];
    ctrl_write.rejoin_on_qactive = apb_pwdata_i[0];
    ctrl_write.lock              = ctrl_q.lock | apb_pwdata_i[0];
    parity_write                 = parity_of(ctrl_write);
  end

  // Registers of fewer than four flops share one enable with the flags
  // below. Their next values are written without a hold mux, because a mux
  // would give each register an enable of its own again.
  localparam reg_mask_t SmallRegs = (reg_mask_t'(1) << RegMode) | (reg_mask_t'(1) << RegStagger)
                                  | (reg_mask_t'(1) << RegControl) | (reg_mask_t'(1) << RegLock);

  localparam int unsigned ModeW = $bits(opk_mode_e);

  logic                     small_load;
  reg_mask_t                small_select;
  logic      [   ModeW-1:0] mode_next;
  logic      [StaggerW-1:0] stagger_next;
  logic                     rejoin_next;
  logic                     lock_next;

  assign small_select = write_enable & SmallRegs;
  assign mode_next    = (ctrl_q.mode_req & ~{ModeW{small_select[RegMode]}})
                      | (ctrl_write.mode_req & {ModeW{small_select[RegMode]}});
  assign stagger_next = (ctrl_q.stagger & ~{StaggerW{small_select[RegStagger]}})
                      | (ctrl_write.stagger & {StaggerW{small_select[RegStagger]}});
  assign rejoin_next  = (ctrl_q.rejoin_on_qactive & !small_select[RegControl])
                      | (ctrl_write.rejoin_on_qactive & small_select[RegControl]);
  assign lock_next    = (ctrl_q.lock & !small_select[RegLock])
                      | (ctrl_write.lock & small_select[RegLock]);

  always_ff @(posedge cfg_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q   <= OpkCtrlReset;
      parity_q <= ParityReset;
    end else begin
      if (small_load) begin
        ctrl_q.mode_req <= opk_mode_e'(mode_next);
        ctrl_q.stagger <= stagger_next;
        ctrl_q.rejoin_on_qactive <= rejoin_next;
        ctrl_q.lock <= lock_next;
        parity_q[RegMode]        <= (parity_q[RegMode] & !small_select[RegMode])
                                  | (parity_write[RegMode] & small_select[RegMode]);
        parity_q[RegStagger]     <= (parity_q[RegStagger] & !small_select[RegStagger])
                                  | (parity_write[RegStagger] & small_select[RegStagger]);
        parity_q[RegControl]     <= (parity_q[RegControl] & !small_select[RegControl])
                                  | (parity_write[RegControl] & small_select[RegControl]);
        parity_q[RegLock]        <= (parity_q[RegLock] & !small_select[RegLock])
                                  | (parity_write[RegLock] & small_select[RegLock]);
      end
      if (write_enable[RegBucketInc]) begin
        ctrl_q.bucket_inc      <= ctrl_write.bucket_inc;
        parity_q[RegBucketInc] <= parity_write[RegBucketInc];
      end
      if (write_enable[RegLeakPeriod]) begin
        ctrl_q.leak_period      <= ctrl_write.leak_period;
        parity_q[RegLeakPeriod] <= parity_write[RegLeakPeriod];
      end
      if (write_enable[RegBucketThreshold]) begin
        ctrl_q.bucket_threshold      <= ctrl_write.bucket_threshold;
        parity_q[RegBucketThreshold] <= parity_write[RegBucketThreshold];
      end
      if (write_enable[RegPairThreshold]) begin
        ctrl_q.pair_threshold      <= ctrl_write.pair_threshold;
        parity_q[RegPairThreshold] <= parity_write[RegPairThreshold];
      end
      if (write_enable[RegHangTime]) begin
        ctrl_q.hang_time      <= ctrl_write.hang_time;
        parity_q[RegHangTime] <= parity_write[RegHangTime];
      end
      if (write_enable[RegEpochLen]) begin
        ctrl_q.epoch_len      <= ctrl_write.epoch_len;
        parity_q[RegEpochLen] <= parity_write[RegEpochLen];
      end
      if (write_enable[RegSelfTestRate]) begin
        ctrl_q.self_test_rate     <= ctrl_write.self_test_rate;
        parity_q[RegSelfTestRate] <= parity_write[RegSelfTestRate];
      end
      if (write_enable[RegSignalMask]) begin
        ctrl_q.signal_mask      <= ctrl_write.signal_mask;
        parity_q[RegSignalMask] <= parity_write[RegSignalMask];
      end
    end
  end

  assign ctrl_o = ctrl_q;

  // MODE write, in the first cycle that shows the new value
  logic mode_wr_q;

  always_ff @(posedge cfg_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_wr_q <= 1'b0;
    end else if (small_load) begin
      mode_wr_q <= write_enable[RegMode];
    end
  end

  assign mode_wr_o = mode_wr_q;

  // Parity check, sticky until reset
  logic [NumParity-1:0] parity_mismatch;
  logic                 parity_error_q;
  logic                 parity_error_d;

  assign parity_mismatch = parity_of(ctrl_q) ^ parity_q;
  assign parity_error_d  = parity_error_q || (parity_mismatch != '0);

  always_ff @(posedge cfg_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_error_q <= 1'b0;
    end else if (small_load) begin
      parity_error_q <= parity_error_d;
    end
  end

  assign parity_error_o = parity_error_q;

  // ==========================================================================
  // Counter clear and fault status
  // ==========================================================================

  // The clear is decoded in the setup phase and held through the access
  // cycle, so the counters read zero from the next access on like any write,
  // without a path from the APB inputs to every counter.
  logic                     counter_clear_q;
  logic                     counter_clear_d;
  logic [NumFaultKinds-1:0] fault_clear;

  assign counter_clear_d = decode && apb_pwrite_i && !slave_error
                        && write_target[RegCounterClear] && apb_pwdata_i[0];

  always_ff @(posedge cfg_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_clear_q <= 1'b0;
    end else if (small_load) begin
      counter_clear_q <= counter_clear_d;
    end
  end

  // The small registers and the flags load together whenever one of them
  // is written or changes
  assign small_load = (small_select != '0) || (write_enable[RegMode] != mode_wr_q)
                   || (parity_error_d != parity_error_q) || (counter_clear_d != counter_clear_q);

  assign counter_clear_o = counter_clear_q;

  // A kind set in the cycle of its clear stays set
  assign fault_clear = write_enable[RegFaultStatus] ? apb_pwdata_i[NumFaultKinds-1:0] : '0;

  always_ff @(posedge cfg_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_status_q <= '0;
    end else if ((fault_set_i != '0) || (fault_clear != '0)) begin
      fault_status_q <= (fault_status_q & ~fault_clear) | fault_set_i;
    end
  end

  // ==========================================================================
  // Group clock gate
  // ==========================================================================

  // Every register of the unit sits behind this gate. It opens for an APB
  // transfer, the cycle after a MODE write or a clear, a parity mismatch not
  // yet flagged and a fault kind being set.
  logic cfg_clk_en;

  assign cfg_clk_en = apb_psel_i || pending_q || mode_wr_q || counter_clear_q
                   || ((parity_mismatch != '0) && !parity_error_q) || (fault_set_i != '0);

  opk_clock_gate u_cfg_clock_gate (
      .clk_i    (clk_i),
      .en_i     (cfg_clk_en),
      .test_en_i(1'b0),
      .clk_o    (cfg_clk)
  );

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  // Strobes and protection are ignored by definition of the register file
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{apb_pstrb_i, apb_pprot_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the asynchronous reset as their disable condition

  // APB4 protocol as seen by the slave
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_penable_i |-> apb_psel_i)
  else $error("opk_cfg_regs: PENABLE without PSEL");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i
      && $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ) && $stable(
      apb_pwdata_i
  ))
  else $error("opk_cfg_regs: setup phase not followed by a stable access phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_psel_i && apb_penable_i && !apb_pready_o |=> apb_psel_i && apb_penable_i
      && $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ) && $stable(
      apb_pwdata_i
  ))
  else $error("opk_cfg_regs: access phase left before PREADY");

  // No wait state after a setup phase
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_psel_i && !apb_penable_i |=> apb_pready_o)
  else $error("opk_cfg_regs: wait state inserted");

  // Ready only in an access phase, and error reads return zero
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_pready_o |-> access)
  else $error("opk_cfg_regs: PREADY outside an access phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access && apb_pslverr_o |-> apb_prdata_o == '0 && write_enable == '0)
  else $error("opk_cfg_regs: error response with data or effect");

  // Written through enables only, so a flop upset injected in a test does not
  // trip these checks before the parity check sees it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_q.lock |-> write_enable[RegControl:RegStagger] == '0)
  else $error("opk_cfg_regs: locked register written");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_enable[RegMode] |-> ctrl_write.mode_req inside {OPK_MODE_TMR, OPK_MODE_DUAL})
  else $error("opk_cfg_regs: illegal mode stored");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_enable[RegEpochLen] |-> ctrl_write.epoch_len != '0
      && ctrl_write.epoch_len <= EpochLenW'(EpochLenMax))
  else $error("opk_cfg_regs: illegal epoch length stored");

  // Parity is checked every cycle and the error holds
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (parity_mismatch != '0) |=> parity_error_o)
  else $error("opk_cfg_regs: parity mismatch not flagged");

  assert property (@(posedge clk_i) disable iff (!rst_ni) parity_error_o |=> parity_error_o)
  else $error("opk_cfg_regs: parity error dropped");

  assert property (@(posedge clk_i) disable iff (!rst_ni) counter_clear_o |=> !counter_clear_o)
  else $error("opk_cfg_regs: counter clear longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      counter_clear_o |-> access && write_select_q[RegCounterClear])
  else $error("opk_cfg_regs: counter clear outside its access cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) write_enable[RegMode] |=> mode_wr_o)
  else $error("opk_cfg_regs: MODE write not signalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_wr_o |=> !mode_wr_o)
  else $error("opk_cfg_regs: MODE write pulse longer than one cycle");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
