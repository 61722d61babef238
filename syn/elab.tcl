# ============================================================================
# elab.tcl  Yosys elaboration check of one build
# ============================================================================
# Usage: yosys -c syn/elab.tcl -- <file list> <top>

yosys -import

set file_list [lindex $argv 0]
set top       [lindex $argv 1]

read_slang -D SYNTHESIS -f $file_list --top $top
hierarchy -check -top $top
yosys proc
flatten
opt_clean

# No latch, no logic loop, no undriven or multiply driven net. The enable
# latch of the clock gate model in opk_clock_gate is the one latch allowed.
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr %u %u %u \
  w:*clock_gate.enable_latched %ci1:+\$dlatch\[Q\] t:\$dlatch %i %d
scc -select
select -assert-none %
select -clear
check -assert
