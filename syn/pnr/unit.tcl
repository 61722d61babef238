# ============================================================================
# unit.tcl  Synthesis hook that keeps one unit of the top
# ============================================================================

set top $::env(DESIGN_NAME)

# Module of one instance below a module, or "" when there is none. An empty
# selection prints a warning, which tee returns in place of the list.
proc instance_module { parent instance } {
  set found [lindex [tee -q -s result.string select -list-mod $parent/c:$instance %M] 0]
  if { [string match Warning* $found] } {
    return ""
  }
  return $found
}

# Units sit one level down, in the vote path or in the control part, and a
# path such as u_bus_voter.u_w_lane goes further down from there. A layout
# harness of syn/pnr holds its unit directly below the top.
set module ""
set starts [list]
foreach half {u_vote_path u_control} {
  lappend starts [instance_module $top $half]
}
lappend starts $top
foreach start $starts {
  set found $start
  foreach instance [split $::env(PNR_UNIT) .] {
    if { $found eq "" } {
      break
    }
    set found [instance_module $found $instance]
  }
  if { $found ne "" } {
    set module $found
    break
  }
}
if { $module eq "" } {
  error "no instance $::env(PNR_UNIT) in the vote path, the control part or the harness $top"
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
