# ============================================================================
# M21_large.eqy  Equivalence of mutant M21, large build
# ============================================================================

# Every lane is present in the large build, so the changed condition only
# adds unmapped addresses, whose read data is forced to zero with PSLVERR.
# read_word is a don't-care there, so it is not a match point, and neither
# are the decode terms that mask it, so that the proof sees them together.

[gold]
read_slang -D SYNTHESIS -D FORMAL -f @GOLD@ --top opk_cfg_regs -G Cfg=opk_pkg::OpkCfgLarge
prep -top opk_cfg_regs

[gate]
read_slang -D SYNTHESIS -D FORMAL -f @GATE@ --top opk_cfg_regs -G Cfg=opk_pkg::OpkCfgLarge
prep -top opk_cfg_regs

[match opk_cfg_regs]
gold-nomatch read_word,slave_error,mapped

[strategy sat]
use sat
depth 10

# Partitions that induction leaves open go to PDR, which needs no depth bound
[strategy pdr]
use sby
engine abc pdr
depth 10
