# ============================================================================
# opk_unit.sdc  Layout constraints of one unit of opk_tmr_top
# ============================================================================

# Times are in picoseconds, the unit of the ASAP7 standard cell libraries

set clock_period 2500

# Maximum delays. Every unit port faces either another unit or a port of the
# block, whose neighbour is given 30% of the period in the block constraints.
# The same share is given to the neighbouring unit here, which leaves 40% of
# the period for a path that enters and leaves the unit without a flop.
set input_max    [expr {0.30 * $clock_period}]
set output_max   [expr {0.30 * $clock_period}]

# Minimum input delay. DFFHQNx1_ASAP7_75t_R clock to QN at the fast corner,
# the smallest entry of its table (32.2 ps at 5 ps clock slew and 0.72 fF),
# rounded down. One value serves both corners, and the fast one is the
# smaller, so no wire delay is added.
set input_min    32

# Minimum output delay. DFFHQNx1_ASAP7_75t_R hold on D, 16.6 ps at 5 ps slews
# at the slow corner (10.0 ps at the fast corner), rounded up and given as a
# negative delay.
set output_min   -17

create_clock -name clk_i -period $clock_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

set_input_delay  -clock clk_i -max $input_max  $data_inputs
set_input_delay  -clock clk_i -min $input_min  $data_inputs
set_output_delay -clock clk_i -max $output_max [all_outputs]
set_output_delay -clock clk_i -min $output_min [all_outputs]

# Same drive and load as the block constraints and the platform's abc setting
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]
