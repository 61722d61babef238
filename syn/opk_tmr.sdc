# ============================================================================
# opk_tmr.sdc  Timing constraints for opk_tmr_top
# ============================================================================

# Times are in picoseconds, the unit of the ASAP7 standard cell libraries

set clock_period   2500
set io_max         [expr {0.30 * $clock_period}]

# Launching flop outside the block: DFFHQNx1_ASAP7_75t_R clock to QN, the
# smallest entry of the slow-corner table (68.9 ps at 5 ps clock slew and
# 0.72 fF), rounded down. No wire delay is added before layout.
set launch_clk_q   68
set wire_min       0
set io_min_in      [expr {$launch_clk_q + $wire_min}]

# Capturing flop outside the block: DFFHQNx1_ASAP7_75t_R hold on D, 16.6 ps
# at 5 ps slews in the slow-corner table, rounded up and given as a negative
# minimum output delay.
set capture_hold   17
set io_min_out     [expr {-$capture_hold}]

create_clock -name clk_i -period $clock_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]
set async_inputs [get_ports {core_qacceptn_i[*] core_qdeny_i[*] core_qactive_i[*]}]

# ----------------------------------------------------------------------------
# Boundary budget
# ----------------------------------------------------------------------------

# The cores, the interconnect and the APB master are taken to launch and
# capture on clk_i and to spend up to 30% of the period in their own logic
# and wiring, which leaves 70% for the path inside the block.
set_input_delay  -clock clk_i -max $io_max     $data_inputs
set_input_delay  -clock clk_i -min $io_min_in  $data_inputs
set_output_delay -clock clk_i -max $io_max     [all_outputs]
set_output_delay -clock clk_i -min $io_min_out [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# The Q-Channel inputs of the cores are asynchronous to clk_i and enter
# through the two-flop synchronizer opk_sync, so no clock relation exists for
# their first flop.
set_false_path -from $async_inputs
