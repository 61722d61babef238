# ============================================================================
# M22.eqy  Equivalence of mutant M22 in opk_cfg_regs
# ============================================================================

[gold]
read_slang -D SYNTHESIS -D FORMAL -f @GOLD@ --top opk_cfg_regs -G Cfg=opk_pkg::@CFG@
prep -top opk_cfg_regs

[gate]
read_slang -D SYNTHESIS -D FORMAL -f @GATE@ --top opk_cfg_regs -G Cfg=opk_pkg::@CFG@
prep -top opk_cfg_regs

[strategy sat]
use sat
depth 10

# Partitions that induction leaves open go to PDR, which needs no depth bound
[strategy pdr]
use sby
engine abc pdr
depth 10
