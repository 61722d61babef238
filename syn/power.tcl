# ============================================================================
# power.tcl  OpenSTA power of a netlist for one activity window
# ============================================================================

set top     opk_tmr_top
set out_dir $::env(POWER_OUT)
set window  $::env(POWER_WINDOW)
set units {
  u_vote_path/u_input_dist u_vote_path/u_retire_align u_vote_path/u_wb_voter
  u_vote_path/u_bus_voter u_vote_path/u_rollback
  u_control/u_shadow_state u_control/u_resync u_control/u_mode_pwr
  u_control/u_fault_class u_control/u_cfg_regs u_control/u_err_sig
}

suppress_msg 1212
foreach lib $::env(SYNTH_CELL_LIBS) {
  read_liberty $lib
}

# Memory macros (the register file of the large build) drive their outputs
# through clock-to-output arcs only, and their Liberty view has no flop model.
# OpenSTA propagates activities forward from the graph roots, never across a
# clock-to-output arc, and starts again only from the outputs of cells with a
# flop model, so the dump activity of a macro output would never be applied,
# nor that of a cell fed by macro outputs alone (an inverter of the read data).
# The macro view read here gains a flop on the read clock whose state every
# output follows (function IQ). Power takes no part of it: the timing arcs and
# the internal and leakage power tables are those of the platform view, and the
# outputs keep the activity of their own dump bits, as checked below.
set macro_in [open $::env(SYNTH_MACRO_LIB)]
set macro_text [read $macro_in]
close $macro_in
if {![regexp {related_pin\s*:\s*"(\w+)"\s*;\s*timing_type\s*:\s*rising_edge\s*;} $macro_text -> read_clock]} {
  error "no clock-to-output arc in $::env(SYNTH_MACRO_LIB)"
}
set cells [regsub -all {(\n\s*cell\s*\(\s*[^)]+\)\s*\{)} $macro_text \
  "\\1\n    ff (IQ, IQN) { clocked_on : \"$read_clock\"; next_state : \"IQ\"; }" macro_text]
set outputs [regsub -all {(\n\s*direction\s*:\s*output\s*;)} $macro_text \
  "\\1\n        function : \"IQ\";" macro_text]
if {$cells != 1 || $outputs < 1} {
  error "macro view with $cells cells and $outputs outputs"
}
set macro_lib $out_dir/${window}_macro.lib
set macro_out [open $macro_lib w]
puts -nonewline $macro_out $macro_text
close $macro_out
read_liberty $macro_lib

read_verilog $::env(POWER_NETLIST)
link_design $top
read_sdc $::env(SYNTH_SDC)

# ----------------------------------------------------------------------------
# Activity
# ----------------------------------------------------------------------------

# The replay dumps the pins of every cell instance, so each leaf pin takes the
# activity of its own dump bit. Clock pins fed straight from clk_i keep the
# activity of the SDC clock.
read_vcd -scope $::env(POWER_SCOPE) $::env(POWER_VCD)
set cycle_time [sta::clock_min_period [sta::cmd_mode_name]]

set leaves {}
set gates  {}
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  lappend leaves $inst
  if {[string match ICG* [get_property $inst ref_name]]} {
    lappend gates $inst
  }
}


# ----------------------------------------------------------------------------
# Power
# ----------------------------------------------------------------------------

report_power -digits 4 > $out_dir/${window}_power.rpt
report_power -instances [get_cells $units] -digits 4 > $out_dir/${window}_units.rpt

# Groups in the order of sta::design_power, with internal, switching, leakage
# and total power of each
set groups {total sequential combinational clock macro pad}
set values [sta::design_power [sta::cmd_scene]]
if {[llength $values] != 4 * [llength $groups]} {
  error "design_power gave [llength $values] values"
}
foreach group $groups {
  lassign [lrange $values 0 3] internal switching leakage total
  set values [lrange $values 4 end]
  puts [format "group %-13s %.4e %.4e %.4e %.4e" $group $internal $switching $leakage $total]
  if {$group eq "total"} {
    set dynamic [expr {$internal + $switching}]
    set static  $leakage
  }
}

foreach unit $units {
  lassign [sta::instance_power [get_cells $unit] [sta::cmd_scene]] \
    internal switching leakage total
  puts [format "unit %-14s %.4e %.4e %.4e %.4e" [file tail $unit] $internal $switching $leakage \
    $total]
}

# ----------------------------------------------------------------------------
# Activity origins
# ----------------------------------------------------------------------------

# Output pins of the cells by the origin of their activity. Every output pin
# must come from the dump, except clock pins of the SDC clock.
set origins [dict create]
set missing {}
foreach inst $leaves {
  foreach pin [get_pins -of_objects $inst -filter "direction == output"] {
    set origin [lindex [get_property $pin activity] 2]
    dict incr origins $origin
    if {$origin ne "vcd" && $origin ne "clock"} {
      lappend missing [get_full_name $pin]
    }
  }
}
set pins      0
set annotated 0
foreach origin [lsort [dict keys $origins]] {
  set count [dict get $origins $origin]
  incr pins $count
  if {$origin eq "vcd"} {
    set annotated $count
  }
  puts [format "origin %-7s %-10s %7d output pins" $window $origin $count]
}
if {[llength $missing] > 0} {
  error "[llength $missing] output pins without dump activity, for example [lindex $missing 0]"
}

# Clock gates by their enable origin, and how often they open
set gate_origins [dict create]
set gate_open    0.0
foreach gate $gates {
  set enable [$gate find_pin ENA]
  set output [$gate find_pin GCLK]
  dict incr gate_origins [lindex [get_property $enable activity] 2]
  set opens [expr {[lindex [get_property $output activity] 0] * $cycle_time / 2.0}]
  set gate_open [expr {$gate_open + $opens}]
}
foreach origin [lsort [dict keys $gate_origins]] {
  puts [format "gates %-7s enable %-10s %6d" $window $origin [dict get $gate_origins $origin]]
}
puts [format "gates %-7s %d gates open %.2f per cycle" $window [llength $gates] $gate_open]

puts [format "window %-7s dynamic %8.4f mW  leakage %7.4f mW  annotated %d of %d output pins (%.2f %%)" \
  $window [expr {$dynamic * 1e3}] [expr {$static * 1e3}] $annotated $pins \
  [expr {100.0 * $annotated / $pins}]]

# ----------------------------------------------------------------------------
# Clocked flops
# ----------------------------------------------------------------------------

# Flops whose clock pin toggles in the window, summed per register and per
# clock source (the clock port or a clock gate). A flop name is the register
# name with its bit index and cell type appended (slot_q[3]$_DFFE_PP_), and
# generate indices are folded to [].
set flops  0
set scene  [sta::cmd_scene]
set totals [dict create]
set rows   [dict create]

# Clock edges of a flop are counted against the clock pin of the clock gates,
# which is never gated
set period_activity 0.0
foreach pin [get_pins -hierarchical */CLK] {
  if {[string match ICG* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set activity [lindex [get_property $pin activity] 0]
    if {$activity > $period_activity} {
      set period_activity $activity
    }
  }
}
if {$period_activity <= 0.0} {
  error "no clock activity on the clock gates"
}

# Flops and clocked flop cycles per unit. The store-hold buffer, the read
# merge, the delay lines and the shadow CSR words are split from their units.
set parts {
  u_store_hold u_read_merge u_deliver_line u_align_line u_csr
}
set tally [dict create]
foreach pin [get_pins -hierarchical */CLK] {
  set inst [get_cells -of_objects $pin]
  if {[string match ICG* [get_property $inst ref_name]]} {
    continue
  }
  set name  [get_full_name $inst]
  set group top
  foreach unit $units {
    if {[string match $unit/* $name]} {
      set group [file tail $unit]
    }
  }
  foreach part $parts {
    if {[string match *${part}* $name]} {
      set group $part
    }
  }
  set cycles [expr {[lindex [get_property $pin activity] 0] / $period_activity}]
  dict update tally $group row {
    lassign [expr {[info exists row] ? $row : {0 0 0.0}}] count clocked sum
    set row [list [incr count] [expr {$clocked + ($cycles > 0.0)}] [expr {$sum + $cycles}]]
  }
}
foreach group [lsort [dict keys $tally]] {
  lassign [dict get $tally $group] count clocked sum
  puts [format "flops %-7s %-16s %6d flops %6d clocked %9.2f flops per cycle %6.2f %%" \
    $window $group $count $clocked $sum [expr {100.0 * $sum / $count}]]
}

foreach pin [get_pins -hierarchical */CLK] {
  set inst [get_cells -of_objects $pin]
  if {[string match ICG* [get_property $inst ref_name]]} {
    continue
  }
  incr flops
  if {[lindex [get_property $pin activity] 0] == 0} {
    continue
  }
  set driver [get_pins -of_objects [get_nets -of_objects $pin] -filter "direction == output"]
  set source ungated
  if {[llength $driver] > 0
      && [string match ICG* [get_property [get_cells -of_objects $driver] ref_name]]} {
    set source gated
  }
  regsub {(\[[0-9]+\])?\$_[A-Z0-9_]+_$} [get_full_name $inst] {} register
  regsub -all {\[[0-9]+\]} $register {[]} register
  lassign [sta::instance_power $inst $scene] internal switching
  set dynamic [expr {$internal + $switching}]
  dict update rows "$register $source" row {
    lassign [expr {[info exists row] ? $row : {0 0.0}}] bits sum
    set row [list [incr bits] [expr {$sum + $dynamic}]]
  }
  dict update totals $source total {
    lassign [expr {[info exists total] ? $total : {0 0.0}}] bits sum
    set total [list [incr bits] [expr {$sum + $dynamic}]]
  }
}

set report [open $out_dir/${window}_clocked.rpt w]
foreach {key row} [lsort -stride 2 -index {1 1} -real -decreasing $rows] {
  lassign $key register source
  lassign $row bits dynamic
  puts $report [format "%-64s %-8s %6d %9.4f mW" $register $source $bits [expr {$dynamic * 1e3}]]
}
close $report
foreach source {ungated gated} {
  lassign [expr {[dict exists $totals $source] ? [dict get $totals $source] : {0 0.0}}] bits sum
  puts [format "clocked %-7s %-7s %6d of %6d flops %8.4f mW" $window $source $bits $flops \
    [expr {$sum * 1e3}]]
}
