# ============================================================================
# M39.eqy  Equivalence of mutant M39 in opk_mode_pwr
# ============================================================================

# The manager has no build parameter, so both builds read the same module

[gold]
read_slang -D SYNTHESIS -f @GOLD@ --top opk_mode_pwr
prep -top opk_mode_pwr

[gate]
read_slang -D SYNTHESIS -f @GATE@ --top opk_mode_pwr
prep -top opk_mode_pwr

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
