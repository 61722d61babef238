# ============================================================================
# synth.tcl  Yosys synthesis of one build to ASAP7
# ============================================================================

yosys -import

set file_list [lindex $argv 0]
set out_dir   [lindex $argv 1]
set period    [lindex $argv 2]
set macro_lib [lindex $argv 3]
set cell_libs [lrange $argv 4 end]

set top      opk_tmr_top
set platform $::env(FLOW_HOME)/platforms/asap7
set seq_lib  [lsearch -inline $cell_libs *SEQ*]
set units {
  u_vote_path {u_input_dist u_retire_align u_wb_voter u_bus_voter u_rollback}
  u_control   {u_shadow_state u_resync u_mode_pwr u_fault_class u_cfg_regs u_err_sig}
}
set parts {
  opk_ram_1r1w opk_store_hold opk_read_merge opk_epoch opk_resync_copy
  opk_resync_pc_cmp opk_resync_cores opk_resync_cycle
  opk_mode_cmd opk_mode_qch opk_qch_ctrl opk_vote_run
}

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------

foreach lib [concat $cell_libs [list $macro_lib]] {
  read_liberty -lib $lib
}

read_slang -D OPK_ASAP7 -D SYNTHESIS -f $file_list --top $top \
  --keep-hierarchy --ignore-assertions

# ASAP7 flops have no power-up value
setattr -unset init
hierarchy -check -top $top

# ----------------------------------------------------------------------------
# Unit boundaries
# ----------------------------------------------------------------------------

# The vote path and the control part, their units, the RAM wrappers and the
# named parts of the sequence units keep their own module so that flops can
# be counted per unit. Everything else below a unit is flattened into it.
# The vote-mask gate of the mode and power manager is kept as well, because
# abc maps against the full period and would otherwise place the late run
# and safe states several cells deep in the mask.
foreach {half names} $units {
  set module [lindex [tee -q -s result.string select -list-mod $top/$half %M] 0]
  if { $module eq "" } {
    error "no instance $half in $top"
  }
  setattr -mod -set keep_hierarchy 1 $module
  foreach unit $names {
    setattr -mod -set keep_hierarchy 1 $module/$unit %M
  }
}
foreach part $parts {
  setattr -mod -set keep_hierarchy 1 t:${part}* %M
}

# ----------------------------------------------------------------------------
# Coarse synthesis
# ----------------------------------------------------------------------------

synth -top $top -flatten -run :fine
write_json $out_dir/coarse.json

# ----------------------------------------------------------------------------
# Fine synthesis and clock gates
# ----------------------------------------------------------------------------

synth -top $top -noabc -run fine:check \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v

# Groups of fewer than four enabled flops keep their hold mux, because an
# ICGx1 has nearly the area of a flop.
clockgate -pos ICGx1_ASAP7_75t_R ENA:CLK:GCLK -tie_lo SE -min_net_size 4

chformal -remove
delete t:\$print
renames -wire
opt -purge

# ----------------------------------------------------------------------------
# Mapping
# ----------------------------------------------------------------------------

techmap -map $platform/yoSys/cells_latch_R.v

# The x4 flops are only picked for their true output. The x1 flop with an
# inverter is smaller, and abc absorbs the inverter.
dfflibmap -liberty $seq_lib -dont_use SDF* -dont_use ICG* \
  -dont_use DFFHQx4* -dont_use DFFLQx4*
opt
setundef -zero

set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

set abc_libs {}
foreach lib $cell_libs {
  lappend abc_libs -liberty $lib
}
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$abc_libs \
  -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG* \
  -constr $out_dir/abc.constr -D $period

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# ----------------------------------------------------------------------------
# Reports and netlist
# ----------------------------------------------------------------------------

hierarchy -check -top $top
check -assert -mapped
tee -o $out_dir/stat.txt stat -top $top {*}$abc_libs -liberty $macro_lib
write_json $out_dir/netlist.json
write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v
