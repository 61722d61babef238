# ============================================================================
# M21_small.eqy  Equivalence of mutant M21, small build
# ============================================================================

# The changed condition also selects the counters of the absent lane RET1,
# which opk_fault_class holds at zero, so the proof runs on the top level with
# both units. opt_dff -sat turns those counters into constants. The other
# units are black boxes: their outputs are free inputs and their inputs are
# compared, which covers every behaviour of the real units. read_word and the
# decode terms that mask it are not match points.

[gold]
read_slang -D SYNTHESIS -f @GOLD@ --top opk_tmr_top --keep-hierarchy
blackbox opk_input_dist* opk_retire_align* opk_wb_voter* opk_bus_voter* opk_shadow_state* opk_err_sig* opk_sync*
prep -top opk_tmr_top -flatten
opt_dff -sat

[gate]
read_slang -D SYNTHESIS -f @GATE@ --top opk_tmr_top --keep-hierarchy
blackbox opk_input_dist* opk_retire_align* opk_wb_voter* opk_bus_voter* opk_shadow_state* opk_err_sig* opk_sync*
prep -top opk_tmr_top -flatten
opt_dff -sat

[match opk_tmr_top]
gold-nomatch u_cfg_regs.read_word,u_cfg_regs.slave_error,u_cfg_regs.mapped

[strategy sat]
use sat
depth 10

# Partitions that induction leaves open go to PDR, which needs no depth bound
[strategy pdr]
use sby
engine abc pdr
depth 10
