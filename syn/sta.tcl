# ============================================================================
# sta.tcl  OpenSTA setup and hold check of a synthesized netlist
# ============================================================================

set top       opk_tmr_top
set out_dir   $::env(SYNTH_OUT)
set path_rows 10

# Standard cells go first, because the first library sets the units (ps, fF)
suppress_msg 1212
foreach lib $::env(SYNTH_CELL_LIBS) {
  read_liberty $lib
}
read_liberty $::env(SYNTH_MACRO_LIB)

read_verilog $out_dir/netlist.v
link_design $top
read_sdc $::env(SYNTH_SDC)

# Data pins only before placement. rst_ni reaches every asynchronous reset pin
# as one unbuffered net until layout builds its tree, so recovery and removal
# are left to the timing after layout.
set sta_recovery_removal_checks_enabled 0

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

# Register and port paths form group clk_i
proc group_summary {name group delay} {
  set failing [find_timing_paths -path_delay $delay -path_group $group \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  set total 0.0
  foreach path_end $failing {
    set total [expr {$total + [get_property $path_end slack]}]
  }
  set worst [find_timing_paths -path_delay $delay -path_group $group \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $worst] == 0} {
    error "no $delay path in group $group"
  }
  puts [format "%s_wns %.1f" $name [get_property [lindex $worst 0] slack]]
  puts [format "%s_tns %.1f" $name $total]
  puts [format "%s_violations %d" $name [llength $failing]]
}

group_summary setup clk_i max
group_summary hold  clk_i min
puts [format "recovery_checked %d" $sta_recovery_removal_checks_enabled]

# ----------------------------------------------------------------------------
# Worst setup paths, one per endpoint
# ----------------------------------------------------------------------------

# Cells after the launching flop, and the units that the path crosses
proc path_shape {path_end} {
  set depth 0
  set units {}
  set first 1
  foreach point [get_property $path_end points] {
    set pin  [get_property $point pin]
    set name [get_full_name $pin]
    set parts [split $name /]
    if {[llength $parts] > 1} {
      set unit top
      if {[llength $parts] > 2} {
        set unit [lindex $parts 0]
        if {$unit in {u_vote_path u_control} && [llength $parts] > 3} {
          set unit [lindex $parts 1]
        }
      }
      if {[lindex $units end] ne $unit} {
        lappend units $unit
      }
      if {!$first && [get_property $pin direction] eq "output"} {
        incr depth
      }
    }
    set first 0
  }
  return [list $depth [join $units ,]]
}

set path_ends [find_timing_paths -path_delay max -path_group clk_i \
  -group_path_count $path_rows -endpoint_path_count 1 -sort_by_slack]
foreach path_end $path_ends {
  lassign [path_shape $path_end] depth units
  puts [format "path %.1f %d %s %s %s" \
    [get_property $path_end slack] $depth $units \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

report_checks -path_delay max -path_group clk_i -group_path_count $path_rows \
  -endpoint_path_count 1 -fields {fanout} -digits 1 > $out_dir/setup_paths.rpt
report_checks -path_delay min -path_group clk_i -group_path_count $path_rows \
  -endpoint_path_count 1 -digits 1 > $out_dir/hold_paths.rpt
