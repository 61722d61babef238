# ============================================================================
# M31_small.eqy  Equivalence of mutant M31, small build
# ============================================================================

# The changed default reaches only rpt_i of opk_fault_class, so the other
# units are black boxes: their outputs are free inputs and their inputs are
# compared, which covers every behaviour of the real units. The changed net
# and its copy inside the classifier are not match points.

[gold]
read_slang -D SYNTHESIS -D FORMAL -f @GOLD@ --top opk_tmr_top --keep-hierarchy
blackbox opk_input_dist* opk_retire_align* opk_wb_voter* opk_bus_voter* opk_shadow_state* opk_cfg_regs* opk_err_sig* opk_sync*
prep -top opk_tmr_top -flatten

[gate]
read_slang -D SYNTHESIS -D FORMAL -f @GATE@ --top opk_tmr_top --keep-hierarchy
blackbox opk_input_dist* opk_retire_align* opk_wb_voter* opk_bus_voter* opk_shadow_state* opk_cfg_regs* opk_err_sig* opk_sync*
prep -top opk_tmr_top -flatten

[match opk_tmr_top]
gold-nomatch u_control.lane_rpt,u_control.u_fault_class.rpt_i,u_control.u_fault_class.rpt

[strategy sat]
use sat
depth 10

# Partitions that induction leaves open go to PDR, which needs no depth bound
[strategy pdr]
use sby
engine abc pdr
depth 10
