# ============================================================================
# elab.tcl  Yosys elaboration check of one build
# ============================================================================
# Usage: yosys -c syn/elab.tcl -- <file list> <top>

yosys -import

set file_list [lindex $argv 0]
set top       [lindex $argv 1]

read_slang -D SYNTHESIS -f $file_list --top $top
hierarchy -check -top $top
proc
opt_clean

# The clock-gate wrapper's latch is the only intended one
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr %% opk_clock_gate %D
check -assert -allow-tbuf
flatten
check -assert
