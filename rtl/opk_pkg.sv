// ============================================================================
// opk_pkg.sv  Shared types, build configurations and codes
// ============================================================================

package opk_pkg;

  // --------------------------------------------------------------------------
  // Fixed dimensions
  // --------------------------------------------------------------------------

  localparam int unsigned NumCores = 3;
  localparam int unsigned CoreIdxW = 2;
  localparam int unsigned NumLanes = 6;
  localparam int unsigned LaneIdxW = 3;
  localparam int unsigned NumBusLanes = 4;
  localparam int unsigned RegIdxW = 5;
  localparam int unsigned CsrAddrW = 12;
  localparam int unsigned TrapCauseW = 6;
  localparam int unsigned IrqCauseW = 5;
  localparam int unsigned NumIrq = 2;
  localparam int unsigned MaxStagger = 3;
  localparam int unsigned StaggerW = 2;
  localparam int unsigned OffsetW = 3;
  localparam int unsigned CounterW = 16;
  localparam int unsigned BucketW = 16;
  localparam int unsigned HangTimeW = 12;
  localparam int unsigned LeakPeriodW = 16;
  localparam int unsigned EpochLenW = 9;
  localparam int unsigned SelfTestRateW = 8;
  localparam int unsigned FirstBitW = 8;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // --------------------------------------------------------------------------
  // Build configuration
  // --------------------------------------------------------------------------

  typedef struct packed {
    int unsigned ret_lanes;
    int unsigned xlen;
    bit          has_fp;
    int unsigned axi_addr_w;
    int unsigned axi_data_w;
    int unsigned axi_id_w;
    int unsigned outstanding;
    int unsigned slot_depth;
    int unsigned bus_slot_depth;
    int unsigned resp_entries;
    int unsigned hold_entries;
    int unsigned hold_high_water;
    int unsigned epoch_len;
    int unsigned window;
    int unsigned ram_max_flop_bits;
  } opk_cfg_t;

  localparam opk_cfg_t OpkCfgLarge = '{
      ret_lanes: 2,
      xlen: 64,
      has_fp: 1'b1,
      axi_addr_w: 40,
      axi_data_w: 128,
      axi_id_w: 4,
      outstanding: 16,
      slot_depth: 16,
      bus_slot_depth: 16,
      resp_entries: 12,
      hold_entries: 32,
      hold_high_water: 4,
      epoch_len: 256,
      window: 8,
      ram_max_flop_bits: 4096
  };

  localparam opk_cfg_t OpkCfgSmall = '{
      ret_lanes: 1,
      xlen: 32,
      has_fp: 1'b0,
      axi_addr_w: 32,
      axi_data_w: 64,
      axi_id_w: 4,
      outstanding: 4,
      slot_depth: 16,
      bus_slot_depth: 16,
      resp_entries: 12,
      hold_entries: 32,
      hold_high_water: 4,
      epoch_len: 256,
      window: 8,
      ram_max_flop_bits: 4096
  };

  typedef enum logic {
    OPK_BUILD_LARGE = 1'b0,
    OPK_BUILD_SMALL = 1'b1
  } opk_build_e;

  function automatic opk_cfg_t opk_cfg_of(opk_build_e build);
    return (build == OPK_BUILD_SMALL) ? OpkCfgSmall : OpkCfgLarge;
  endfunction

  // Shadow register count of one file, integer and FP
  function automatic int unsigned opk_num_regs(opk_cfg_t cfg);
    return cfg.has_fp ? 64 : 32;
  endfunction

  // --------------------------------------------------------------------------
  // Modes
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    OPK_MODE_TMR  = 2'd0,
    OPK_MODE_DUAL = 2'd1,
    OPK_MODE_SAFE = 2'd2
  } opk_mode_e;

  // --------------------------------------------------------------------------
  // Voter lanes
  // --------------------------------------------------------------------------

  typedef enum logic [LaneIdxW-1:0] {
    OPK_LANE_RET0 = 3'd0,
    OPK_LANE_RET1 = 3'd1,
    OPK_LANE_AW   = 3'd2,
    OPK_LANE_W    = 3'd3,
    OPK_LANE_AR   = 3'd4,
    OPK_LANE_IACK = 3'd5
  } opk_lane_e;

  // Bus lane order inside the bus voter
  localparam int unsigned BusLaneAw = 0;
  localparam int unsigned BusLaneW = 1;
  localparam int unsigned BusLaneAr = 2;
  localparam int unsigned BusLaneIack = 3;

  function automatic logic opk_lane_present(opk_cfg_t cfg, int unsigned lane);
    return (lane != int'(OPK_LANE_RET1)) || (cfg.ret_lanes > 1);
  endfunction

  // --------------------------------------------------------------------------
  // Fault codes
  // --------------------------------------------------------------------------

  typedef enum logic [4:0] {
    OPK_FAULT_VALUE        = 5'd0,
    OPK_FAULT_LATE         = 5'd1,
    OPK_FAULT_AHEAD        = 5'd2,
    OPK_FAULT_LONE         = 5'd3,
    OPK_FAULT_NO_MAJORITY  = 5'd4,
    OPK_FAULT_COMMON_CAUSE = 5'd5,
    OPK_FAULT_TRANSIENT    = 5'd6,
    OPK_FAULT_PERMANENT    = 5'd7,
    OPK_FAULT_RESYNC_DONE  = 5'd8,
    OPK_FAULT_ROLLBACK     = 5'd9,
    OPK_FAULT_WATCHDOG     = 5'd10,
    OPK_FAULT_ECC_CORR     = 5'd11,
    OPK_FAULT_ECC_UNCORR   = 5'd12,
    OPK_FAULT_CFG_PARITY   = 5'd13,
    OPK_FAULT_SELF_TEST    = 5'd14,
    OPK_FAULT_QCH_DENY     = 5'd15,
    OPK_FAULT_BUS_ERROR    = 5'd16,
    OPK_FAULT_OVERFLOW     = 5'd17,
    OPK_FAULT_REJOIN_DONE  = 5'd18
  } opk_fault_e;

  localparam int unsigned NumFaultKinds = 19;
  localparam logic [CoreIdxW-1:0] OpkCoreNone = 2'd3;

  typedef struct packed {
    opk_fault_e           kind;
    logic [CoreIdxW-1:0]  core;
    logic [LaneIdxW-1:0]  lane;
    logic [FirstBitW-1:0] first_bit;
  } opk_fault_code_t;

  localparam int unsigned FaultCodeW = $bits(opk_fault_code_t);

  // --------------------------------------------------------------------------
  // Slot report of one voter lane
  // --------------------------------------------------------------------------

  // One report per closed slot. dis names the voting cores charged in the
  // slot and kind gives the reason of the first of them.
  typedef struct packed {
    logic                 valid;
    logic                 forward;
    logic [NumCores-1:0]  dis;
    opk_fault_e           kind;
    logic                 multi_bit;
    logic [FirstBitW-1:0] first_bit;
    logic                 self_test;
    logic                 self_test_ok;
  } opk_vote_rpt_t;

  // --------------------------------------------------------------------------
  // Self-test request toward one voter lane
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic                 valid;
    logic [CoreIdxW-1:0]  core;
    logic [FirstBitW-1:0] bit_index;
  } opk_st_req_t;

  // --------------------------------------------------------------------------
  // Runtime control from the configuration registers
  // --------------------------------------------------------------------------

  typedef struct packed {
    opk_mode_e                mode_req;
    logic [StaggerW-1:0]      stagger;
    logic [BucketW-1:0]       bucket_inc;
    logic [LeakPeriodW-1:0]   leak_period;
    logic [BucketW-1:0]       bucket_threshold;
    logic [BucketW-1:0]       pair_threshold;
    logic [HangTimeW-1:0]     hang_time;
    logic [EpochLenW-1:0]     epoch_len;
    logic [SelfTestRateW-1:0] self_test_rate;
    logic [NumFaultKinds-1:0] signal_mask;
    logic                     rejoin_on_qactive;
    logic                     lock;
  } opk_ctrl_t;

  // A completed resynchronization or rejoin is reported but does not drive the
  // error pair, because it ends a recovery rather than starting one.
  localparam logic [NumFaultKinds-1:0] OpkSignalMaskReset =
      ~((NumFaultKinds'(1) << OPK_FAULT_RESYNC_DONE) | (NumFaultKinds'(1) << OPK_FAULT_REJOIN_DONE));

  localparam opk_ctrl_t OpkCtrlReset = '{
      mode_req: OPK_MODE_TMR,
      stagger: 2'd2,
      bucket_inc: 16'd16,
      leak_period: 16'd1024,
      bucket_threshold: 16'd64,
      pair_threshold: 16'd64,
      hang_time: 12'd256,
      epoch_len: 9'd256,
      self_test_rate: 8'd0,
      signal_mask: OpkSignalMaskReset,
      rejoin_on_qactive: 1'b0,
      lock: 1'b0
  };

  // --------------------------------------------------------------------------
  // State port
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    OPK_SW_INT = 2'd0,
    OPK_SW_FP  = 2'd1,
    OPK_SW_CSR = 2'd2,
    OPK_SW_PC  = 2'd3
  } opk_sw_target_e;

  typedef enum logic {
    OPK_PRIV_U = 1'b0,
    OPK_PRIV_M = 1'b1
  } opk_priv_e;

  // --------------------------------------------------------------------------
  // Tracked CSRs
  // --------------------------------------------------------------------------

  localparam logic [CsrAddrW-1:0] CsrFcsr = 12'h003;
  localparam logic [CsrAddrW-1:0] CsrMstatus = 12'h300;
  localparam logic [CsrAddrW-1:0] CsrMie = 12'h304;
  localparam logic [CsrAddrW-1:0] CsrMtvec = 12'h305;
  localparam logic [CsrAddrW-1:0] CsrMscratch = 12'h340;
  localparam logic [CsrAddrW-1:0] CsrMepc = 12'h341;
  localparam logic [CsrAddrW-1:0] CsrMcause = 12'h342;
  localparam logic [CsrAddrW-1:0] CsrMtval = 12'h343;
  localparam logic [CsrAddrW-1:0] CsrMcycle = 12'hB00;
  localparam logic [CsrAddrW-1:0] CsrMinstret = 12'hB02;

  localparam int unsigned NumTrackedCsrs = 10;
  localparam int unsigned CsrSlotW = 4;

  typedef enum logic [CsrSlotW-1:0] {
    OPK_CSR_MSTATUS  = 4'd0,
    OPK_CSR_MIE      = 4'd1,
    OPK_CSR_MTVEC    = 4'd2,
    OPK_CSR_MSCRATCH = 4'd3,
    OPK_CSR_MEPC     = 4'd4,
    OPK_CSR_MCAUSE   = 4'd5,
    OPK_CSR_MTVAL    = 4'd6,
    OPK_CSR_FCSR     = 4'd7,
    OPK_CSR_MCYCLE   = 4'd8,
    OPK_CSR_MINSTRET = 4'd9
  } opk_csr_slot_e;

  function automatic logic [CsrAddrW-1:0] opk_csr_addr(opk_csr_slot_e slot);
    case (slot)
      OPK_CSR_MSTATUS:  return CsrMstatus;
      OPK_CSR_MIE:      return CsrMie;
      OPK_CSR_MTVEC:    return CsrMtvec;
      OPK_CSR_MSCRATCH: return CsrMscratch;
      OPK_CSR_MEPC:     return CsrMepc;
      OPK_CSR_MCAUSE:   return CsrMcause;
      OPK_CSR_MTVAL:    return CsrMtval;
      OPK_CSR_FCSR:     return CsrFcsr;
      OPK_CSR_MCYCLE:   return CsrMcycle;
      default:          return CsrMinstret;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Restore read port of the shadow state
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    OPK_RESTORE_INT = 2'd0,
    OPK_RESTORE_FP  = 2'd1,
    OPK_RESTORE_CSR = 2'd2,
    OPK_RESTORE_PC  = 2'd3
  } opk_restore_kind_e;

  typedef enum logic {
    OPK_COPY_LIVE     = 1'b0,
    OPK_COPY_VERIFIED = 1'b1
  } opk_copy_e;

  // --------------------------------------------------------------------------
  // Sequences: command of the mode and power manager to the sequence engine
  // --------------------------------------------------------------------------

  typedef enum logic [2:0] {
    OPK_SEQ_START    = 3'd0,  // release cores held in reset with no state
    OPK_SEQ_RESYNC   = 3'd1,  // TMR resynchronization of one core
    OPK_SEQ_ENTRY    = 3'd2,  // dual-mode entry
    OPK_SEQ_CLOSE    = 3'd3,  // epoch close in dual mode
    OPK_SEQ_ROLLBACK = 3'd4,  // rollback of the pair
    OPK_SEQ_REJOIN   = 3'd5   // halt-and-copy phase of a rejoin
  } opk_seq_op_e;

  typedef struct packed {
    opk_seq_op_e                      op;
    logic [NumCores-1:0]              halt_set;     // cores sent halt
    logic [NumCores-1:0]              wait_set;     // acknowledges awaited and compared
    logic [NumCores-1:0]              restore_set;  // cores reset, invalidated and written
    opk_copy_e                        copy;         // shadow copy written to them
    logic                             stop;         // lower AW and AR leading readies, drain
    logic                             drop_resp;    // responses of the drain are dropped
    logic                             checkpoint;   // epoch close at the halt boundary
    logic                             drain_hold;   // store-hold buffer empty before restore
    logic [NumCores-1:0]              reset_set;    // cores reset and held, not released
    logic [NumCores-1:0]              release_set;  // cores released at the end
    logic [NumCores-1:0]              mask;         // vote mask from the release
    logic [NumCores-1:0][OffsetW-1:0] offset;       // offsets from the release
  } opk_seq_cmd_t;

  typedef enum logic [1:0] {
    OPK_SEQ_OK      = 2'd0,  // completed and released
    OPK_SEQ_PC_DIFF = 2'd1,  // resume PCs or privileges of the awaited cores differ
    OPK_SEQ_TIMEOUT = 2'd2,  // watchdog expired
    OPK_SEQ_ABORTED = 2'd3   // preempted by a rollback or stopped by the safe state
  } opk_seq_result_e;

  // --------------------------------------------------------------------------
  // Sequence watchdogs
  // --------------------------------------------------------------------------

  // Bounds from the fault at the core ports to the end of the sequence there
  localparam int unsigned ResyncWatchdog = 3000;
  localparam int unsigned RollbackWatchdog = 400;

  // Worst-case cycles from the fault to the take of the command. In TMR mode
  // this is a response that one core does not take. In dual mode it is a
  // resume PC difference at a close whose last record comes with the halt
  // acknowledge.
  localparam int unsigned ResyncLead = MaxStagger + 14;
  localparam int unsigned RollbackLead = 7;

  // Cycles from the result of an expired command to the end at the ports.
  // The safe state follows the result by 2 cycles, and a release in the last
  // cycle before the expiry frees the reset of its lagging core 2S + 1 (TMR)
  // or S + 1 (pair) cycles after the result would have come.
  localparam int unsigned SafeTail = 2;
  localparam int unsigned ResyncTail = 2 * MaxStagger + 1;
  localparam int unsigned RollbackTail = MaxStagger + 1;

  // Engine counts from the take. Entry and rejoin count the resynchronization
  // bound from the take.
  localparam int unsigned ResyncCount = ResyncWatchdog - ResyncLead - ResyncTail;
  localparam int unsigned RollbackCount = RollbackWatchdog - RollbackLead - RollbackTail;
  localparam int unsigned EntryCount = ResyncWatchdog;

  // A lone copy is charged HANG_TIME after its transfer, so a
  // resynchronization count is shortened by the hang time, but never below
  // this floor, which stays well above the longest resynchronization
  localparam int unsigned ResyncFloor = 1024;
  localparam int unsigned SeqWatchdogW = 12;

  // Q-Channel controller states (AMBA Low Power Interface)
  typedef enum logic [2:0] {
    OPK_Q_RUN      = 3'd0,
    OPK_Q_REQUEST  = 3'd1,
    OPK_Q_STOPPED  = 3'd2,
    OPK_Q_EXIT     = 3'd3,
    OPK_Q_DENIED   = 3'd4,
    OPK_Q_CONTINUE = 3'd5
  } opk_qch_state_e;

  // --------------------------------------------------------------------------
  // AXI encodings
  // --------------------------------------------------------------------------

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxiSizeW = 3;
  localparam int unsigned AxiCacheW = 4;
  localparam int unsigned AxiProtW = 3;
  localparam int unsigned AxiQosW = 4;

endpackage
