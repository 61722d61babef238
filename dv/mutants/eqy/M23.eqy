# ============================================================================
# M23.eqy  Equivalence of mutant M23 in opk_cfg_regs
# ============================================================================

# The mutant stores and checks the inverted parity bit of SELF_TEST_RATE, so
# parity_q differs by design. It and the sticky error flop are left out of the
# match points and proved by induction together with the check.

[gold]
read_slang -D SYNTHESIS -D FORMAL -f @GOLD@ --top opk_cfg_regs -G Cfg=opk_pkg::@CFG@
prep -top opk_cfg_regs

[gate]
read_slang -D SYNTHESIS -D FORMAL -f @GATE@ --top opk_cfg_regs -G Cfg=opk_pkg::@CFG@
prep -top opk_cfg_regs

[match opk_cfg_regs]
gold-nomatch parity_q,parity_error_q,parity_mismatch,parity_write

[strategy sat]
use sat
depth 10

# Partitions that induction leaves open go to PDR, which needs no depth bound
[strategy pdr]
use sby
engine abc pdr
depth 10
