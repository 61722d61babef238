# ============================================================================
# opk_tmr.sdc  Timing constraints for opk_tmr_top
# ============================================================================

# Times are in picoseconds, the unit of the ASAP7 standard cell libraries

set clock_period 2500
set io_max       [expr {0.30 * $clock_period}]
set io_min       0

create_clock -name clk_i -period $clock_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]

# Boundary budget
# The cores, the interconnect and the APB master are taken to launch and
# capture on clk_i and to spend up to 30% of the period in their own logic
# and wiring, which leaves 70% for the path inside the block. The minimum
# delay is zero, the worst case for hold, because a neighbouring flop may sit
# directly at the port.
set_input_delay  -clock clk_i -max $io_max $data_inputs
set_input_delay  -clock clk_i -min $io_min $data_inputs
set_output_delay -clock clk_i -max $io_max [all_outputs]
set_output_delay -clock clk_i -min $io_min [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

