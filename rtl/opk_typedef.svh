// ============================================================================
// opk_typedef.svh  Request and response struct declarations
// ============================================================================

`ifndef OPK_TYPEDEF_SVH
`define OPK_TYPEDEF_SVH

// Build selected by the file list, 0 large and 1 small
`ifndef OPK_BUILD
`define OPK_BUILD 0
`endif

// Declares the record types of one build inside a module or class scope.
// The structs are handed to the units as type parameters.
`define OPK_TYPEDEF_ALL(CFG)                                               \
  typedef struct packed {                                                 \
    logic                                 valid;                          \
    logic [(CFG).xlen-1:0]                pc;                             \
    logic                                 rd_valid;                       \
    logic                                 rd_fp;                          \
    logic [opk_pkg::RegIdxW-1:0]          rd_idx;                         \
    logic [(CFG).xlen-1:0]                rd_value;                       \
    logic                                 csr_valid;                      \
    logic [opk_pkg::CsrAddrW-1:0]         csr_addr;                       \
    logic [(CFG).xlen-1:0]                csr_value;                      \
    logic                                 trap_valid;                     \
    logic [opk_pkg::TrapCauseW-1:0]       trap_cause;                     \
  } opk_ret_lane_t;                                                       \
  typedef struct packed {                                                 \
    logic [(CFG).axi_id_w-1:0]            id;                             \
    logic [(CFG).axi_addr_w-1:0]          addr;                           \
    logic [opk_pkg::AxiLenW-1:0]          len;                            \
    logic [opk_pkg::AxiSizeW-1:0]         size;                           \
    logic [1:0]                           burst;                          \
    logic                                 lock;                           \
    logic [opk_pkg::AxiCacheW-1:0]        cache;                          \
    logic [opk_pkg::AxiProtW-1:0]         prot;                           \
    logic [opk_pkg::AxiQosW-1:0]          qos;                            \
  } opk_ax_t;                                                             \
  typedef struct packed {                                                 \
    logic [(CFG).axi_data_w-1:0]          data;                           \
    logic [(CFG).axi_data_w/8-1:0]        strb;                           \
    logic                                 last;                           \
  } opk_w_t;                                                              \
  typedef struct packed {                                                 \
    logic [(CFG).axi_id_w-1:0]            id;                             \
    logic [(CFG).axi_data_w-1:0]          data;                           \
    logic [1:0]                           resp;                           \
    logic                                 last;                           \
  } opk_r_t;                                                              \
  typedef struct packed {                                                 \
    logic [(CFG).axi_id_w-1:0]            id;                             \
    logic [1:0]                           resp;                           \
  } opk_b_t;                                                              \
  typedef struct packed {                                                 \
    logic [opk_pkg::IrqCauseW-1:0]        cause;                          \
  } opk_iack_t;

`endif
