# ============================================================================
# unit.tcl  Synthesis hook that keeps one unit of the top
# ============================================================================

set top      $::env(DESIGN_NAME)
set instance $::env(PNR_UNIT)
set module   [lindex [tee -q -s result.string select -list-mod $top/$instance %M] 0]
if { $module eq "" } {
  error "no instance $instance in $top"
}

# Drop the rest of the top and give the unit the flow's design name. Both
# commands go through yosys, because Tcl has a rename of its own.
yosys hierarchy -top $module
yosys rename $module $top
hierarchy -check -top $top
