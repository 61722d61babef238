# ============================================================================
# rollback_paths.tcl  Worst setup path of each rollback unit path group
# ============================================================================

set out_dir $::env(SYNTH_OUT)

suppress_msg 1212
foreach lib $::env(SYNTH_CELL_LIBS) {
  read_liberty $lib
}
read_liberty $::env(SYNTH_MACRO_LIB)

read_verilog $out_dir/netlist.v
link_design opk_tmr_top
read_sdc $::env(SYNTH_SDC)
set sta_recovery_removal_checks_enabled 0

# ----------------------------------------------------------------------------
# Selections
# ----------------------------------------------------------------------------

proc registers {pattern} {
  set cells {}
  foreach cell [all_registers -cells] {
    if {[string match $pattern [get_full_name $cell]]} {
      lappend cells $cell
    }
  }
  if {[llength $cells] == 0} {
    error "no register matches $pattern"
  }
  return $cells
}

proc data_pins {cells} {
  set pins {}
  foreach cell $cells {
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      if {[get_property $pin lib_pin_name] eq "D"} {
        lappend pins $pin
      }
    }
  }
  return $pins
}

proc worst {name args} {
  set path_ends [find_timing_paths -path_delay max -group_path_count 1 \
    -endpoint_path_count 1 {*}$args]
  if {[llength $path_ends] == 0} {
    error "no path in group $name"
  }
  set path_end [lindex $path_ends 0]
  puts [format "path %s %.1f %s %s" $name [get_property $path_end slack] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

set ar_lane    [registers "u_vote_path/u_bus_voter/u_ar_lane.*"]
set ar_lane_in [data_pins $ar_lane]
set r_buffer   [data_pins [registers "u_vote_path/u_input_dist/u_r_buf.entry_q*"]]
set head       [registers "u_vote_path/u_rollback/u_store_hold/head_q*"]
set owed       [data_pins [registers "u_vote_path/u_rollback/u_store_hold/owed_q*"]]
set epoch      [registers "u_vote_path/u_rollback/u_epoch/*"]
set rollback   [registers "u_vote_path/u_rollback/*"]
set ar_ready   [get_pins u_vote_path/u_rollback/s_ar_ready_o]

# ----------------------------------------------------------------------------
# Groups
# ----------------------------------------------------------------------------

worst ar_valid    -from $ar_lane -to [get_ports m_ar_valid_o]
worst ar_loop     -from $ar_lane -through $ar_ready -to $ar_lane_in
worst ar_ready    -from [get_ports m_ar_ready_i] -through $ar_ready -to $ar_lane_in
worst r_id        -from [get_ports m_r_id_i*] -to $r_buffer
worst aw_addr     -from $head -to [get_ports m_aw_addr_o*]
worst b_valid     -from [get_ports m_b_valid_i] -to $owed
worst epoch_out   -from $epoch
worst epoch_in    -to [data_pins $epoch]
worst rollback_out -from $rollback
worst rollback_in -to [data_pins $rollback]
