// ============================================================================
// opk_pnr_pkg.sv  Reduced configurations for unit layout
// ============================================================================

`include "opk_typedef.svh"

package opk_pnr_pkg;
  import opk_pkg::*;

  localparam opk_cfg_t PnrBuildCfg = opk_cfg_of(opk_build_e'(`OPK_BUILD));

  // Retire aligner at 8 slots, the smallest power of two above
  // 2 x MaxStagger + 1. Lanes and record widths stay those of the build.
  localparam opk_cfg_t PnrAlignCfg = '{
      ret_lanes:         PnrBuildCfg.ret_lanes,
      xlen:              PnrBuildCfg.xlen,
      has_fp:            PnrBuildCfg.has_fp,
      axi_addr_w:        PnrBuildCfg.axi_addr_w,
      axi_data_w:        PnrBuildCfg.axi_data_w,
      axi_id_w:          PnrBuildCfg.axi_id_w,
      outstanding:       PnrBuildCfg.outstanding,
      slot_depth:        8,
      bus_slot_depth:    PnrBuildCfg.bus_slot_depth,
      resp_entries:      PnrBuildCfg.resp_entries,
      hold_entries:      PnrBuildCfg.hold_entries,
      hold_high_water:   PnrBuildCfg.hold_high_water,
      epoch_len:         PnrBuildCfg.epoch_len,
      window:            PnrBuildCfg.window,
      ram_max_flop_bits: PnrBuildCfg.ram_max_flop_bits
  };

  `OPK_TYPEDEF_ALL(PnrAlignCfg)

endpackage
