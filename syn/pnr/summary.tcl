# ============================================================================
# summary.tcl  Routed unit figures at the WC and BC corners
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------

# Fill, tap and decap cells are left out of the cell count and area
set physical_only [find_physical_only_masters]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getName] in $physical_only } {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] \
                         * [ord::dbu_to_microns [$master getHeight]]}]
}
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]

puts [format "cells %d" $cells]
puts [format "area %.1f" $area]
puts [format "core_area %.1f" $core_area]
puts [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts [format "unrouted %d" $unrouted]

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------

# Worst of every check, recovery and removal on rst_ni included
proc worst_path {name corner delay} {
  set paths [find_timing_paths -path_delay $delay -corner $corner \
    -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } {
    error "no $delay path at corner $corner"
  }
  set path [lindex $paths 0]
  puts [format "%s_%s %.1f %s %s" $name $corner [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

foreach corner $::env(CORNERS) {
  worst_path setup $corner max
  worst_path hold  $corner min
}
