# ============================================================================
# store_hold.sby  Safety and progress proofs of the store-hold buffer
# ============================================================================

[tasks]
safety
progress
cover

# The safety task runs on 4 entries, the smallest power of two with room for
# a write behind two older open writes. Fewer entries cannot show a write that
# waits for every older write to its word rather than the head alone, a
# response of one ID passing an open write of the other ID to reach the older
# of two writes of its own, or the head, issue, release and tail pointers all
# apart. Wrap-around, a full buffer and a discard of held entries are reached
# on 2 entries already. abc pdr proves it at every depth, and it took 296 s of
# CPU time. The progress task runs on 2 entries.
[options]
timeout 1800
safety: mode prove
progress: mode prove
cover: mode cover
cover: depth 12

[engines]
safety: abc pdr
progress: abc pdr
cover: smtbmc bitwuzla

[script]
safety: read_slang -D SYNTHESIS -D FORMAL -G Entries=4 opk_pkg.sv opk_clock_gate.sv opk_store_hold.sv opk_sh_formal.sv --top opk_sh_formal
cover: read_slang -D SYNTHESIS -D FORMAL opk_pkg.sv opk_clock_gate.sv opk_store_hold.sv opk_sh_formal.sv --top opk_sh_formal
progress: read_slang -D SYNTHESIS -D FORMAL -D PROGRESS -G Entries=2 opk_pkg.sv opk_clock_gate.sv opk_store_hold.sv opk_sh_formal.sv --top opk_sh_formal
prep -top opk_sh_formal

[files]
rtl/opk_pkg.sv
rtl/opk_clock_gate.sv
rtl/opk_store_hold.sv
dv/formal/store_hold/opk_sh_formal.sv
