# ============================================================================
# unit.tcl  Synthesis hook that keeps one unit of the top
# ============================================================================

set top    $::env(DESIGN_NAME)
set module $top

# Instance path below the top, such as u_bus_voter.u_w_lane
foreach instance [split $::env(PNR_UNIT) .] {
  set module [lindex [tee -q -s result.string select -list-mod $module/c:$instance %M] 0]
  if { $module eq "" } {
    error "no instance $::env(PNR_UNIT) in $top"
  }
}

# Drop the rest of the top and give the unit the flow's design name. Both
# commands go through yosys, because Tcl has a rename of its own.
yosys hierarchy -top $module
yosys rename $module $top

# ----------------------------------------------------------------------------
# Sub-instances laid out on their own
# ----------------------------------------------------------------------------

# Each one is removed and its ports become ports of the unit. A new output
# that only passes on a unit input or a constant is dropped again, so that no
# clock or reset leaves the unit as data.
foreach instance $::env(PNR_CUT) {
  yosys expose -evert $top/$instance
  yosys delete -output $top/o:$instance.* $top/c:* %co1 %a %d
}

hierarchy -check -top $top
