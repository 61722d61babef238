# ============================================================================
# gate_count.tcl  Clock gates and their clock sources per module
# ============================================================================

yosys -import

set file_list [lindex $argv 0]
set out_json  [lindex $argv 1]
set seq_lib   [lindex $argv 2]
set macro_lib [lindex $argv 3]
set top       opk_tmr_top

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------

read_liberty -lib $seq_lib
read_liberty -lib $macro_lib

read_slang -D OPK_ASAP7 -D SYNTHESIS -f $file_list --top $top \
  --keep-hierarchy --ignore-assertions

setattr -unset init
hierarchy -check -top $top

# ----------------------------------------------------------------------------
# Synthesis up to the clock gates
# ----------------------------------------------------------------------------

# The same steps and clockgate options as synth.tcl, without flattening, so
# that a gate of opk_clock_gate stays apart from the gates it feeds
synth -top $top -run :fine
synth -top $top -noabc -run fine:check
clockgate -pos ICGx1_ASAP7_75t_R ENA:CLK:GCLK -tie_lo SE -min_net_size 4
opt_clean

write_json $out_json
