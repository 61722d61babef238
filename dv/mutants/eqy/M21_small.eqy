# ============================================================================
# M21_small.eqy  Equivalence of mutant M21, small build
# ============================================================================

# The changed condition also selects the counters of the absent lane RET1.
# eqy does not assume reset, so the proof runs on a wrapper that ties those
# counter inputs to zero. opk_fault_class drives them that way from reset on,
# which the formal_fault_class proof of make formal shows by induction and
# the assertion a_absent_lane_quiet checks in simulation. read_word and the
# decode terms that mask it are not match points.

[gold]
read_slang -D SYNTHESIS -D FORMAL -f @GOLD@ dv/mutants/eqy/opk_cfg_regs_tied.sv --top opk_cfg_regs_tied
prep -top opk_cfg_regs_tied -flatten

[gate]
read_slang -D SYNTHESIS -D FORMAL -f @GATE@ dv/mutants/eqy/opk_cfg_regs_tied.sv --top opk_cfg_regs_tied
prep -top opk_cfg_regs_tied -flatten

[match opk_cfg_regs_tied]
gold-nomatch u_regs.read_word,u_regs.slave_error,u_regs.mapped

[strategy sat]
use sat
depth 10

# Partitions that induction leaves open go to PDR, which needs no depth bound
[strategy pdr]
use sby
engine abc pdr
depth 10
