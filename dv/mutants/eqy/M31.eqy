# ============================================================================
# M31.eqy  Equivalence of mutant M31 in the control part
# ============================================================================

# The changed default reaches only the classifier and the self test, which
# read the lane reports. Every other unit is a black box: its outputs are free
# inputs and its inputs are compared, so a pass covers every behaviour of the
# real units. The changed net and its copies inside the two readers are not
# match points.

[gold]
read_slang -D SYNTHESIS -D FORMAL -f @GOLD@ --top opk_tmr_top --keep-hierarchy
blackbox opk_vote_path* opk_cfg_regs* opk_sync* opk_mode_pwr* opk_shadow_state* opk_resync*
prep -top opk_tmr_top -flatten

[gate]
read_slang -D SYNTHESIS -D FORMAL -f @GATE@ --top opk_tmr_top --keep-hierarchy
blackbox opk_vote_path* opk_cfg_regs* opk_sync* opk_mode_pwr* opk_shadow_state* opk_resync*
prep -top opk_tmr_top -flatten

[match opk_tmr_top]
gold-nomatch u_control.lane_rpt,u_control.u_fault_class.rpt_i,u_control.u_fault_class.rpt,u_control.u_err_sig.st_rpt_i

[strategy sat]
use sat
depth 10

# Partitions that induction leaves open go to PDR, which needs no depth bound
[strategy pdr]
use sby
engine abc pdr
depth 10

# k-induction for partitions that PDR leaves open. eqy stops the chain of a
# partition at an engine error, so the runner then starts it itself.
[strategy kind]
use sby
engine smtbmc
depth 20
