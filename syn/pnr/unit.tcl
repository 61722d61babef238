# ============================================================================
# unit.tcl  Synthesis hook that keeps one unit of the top
# ============================================================================

set top      $::env(DESIGN_NAME)
set instance $::env(PNR_UNIT)

# Units sit one level down, in the vote path or in the control part
set halves "$top/u_vote_path $top/u_control %u %M"
set found  [tee -q -s result.string select -list-mod {*}$halves */$instance %i %M]
set module [lindex $found 0]
if { [llength $found] != 1 || [string match Warning* $module] } {
  error "no instance $instance in the vote path or the control part of $top"
}

# Drop the rest of the top and give the unit the flow's design name. Both
# commands go through yosys, because Tcl has a rename of its own.
yosys hierarchy -top $module
yosys rename $module $top
hierarchy -check -top $top
