# ============================================================================
# read_merge.sby  Snapshot pin and merge proofs of the read merge
# ============================================================================

[tasks]
pin
merge
cover
beat_pin
beat_merge
beat_cover

[options]
timeout 1800
pin: mode prove
merge: mode bmc
merge: depth 6
cover: mode cover
cover: depth 6
beat_pin: mode prove
beat_merge: mode bmc
beat_merge: depth 6
beat_cover: mode cover
beat_cover: depth 6

[engines]
pin: abc pdr
merge: abc bmc3
cover: smtbmc bitwuzla
beat_pin: abc pdr
beat_merge: abc bmc3
beat_cover: smtbmc bitwuzla

[script]
pin: read_slang -D SYNTHESIS -D FORMAL opk_pkg.sv opk_clock_gate.sv opk_read_merge.sv opk_rm_formal.sv --top opk_rm_formal
merge: read_slang -D SYNTHESIS -D FORMAL -D MERGE_DATA opk_pkg.sv opk_clock_gate.sv opk_read_merge.sv opk_rm_formal.sv --top opk_rm_formal
cover: read_slang -D SYNTHESIS -D FORMAL -D MERGE_DATA opk_pkg.sv opk_clock_gate.sv opk_read_merge.sv opk_rm_formal.sv --top opk_rm_formal
beat_pin: read_slang -D SYNTHESIS -D FORMAL -D BEAT_ENGINES opk_pkg.sv opk_clock_gate.sv opk_read_merge.sv opk_rm_formal.sv --top opk_rm_formal
beat_merge: read_slang -D SYNTHESIS -D FORMAL -D MERGE_DATA -D BEAT_ENGINES opk_pkg.sv opk_clock_gate.sv opk_read_merge.sv opk_rm_formal.sv --top opk_rm_formal
beat_cover: read_slang -D SYNTHESIS -D FORMAL -D MERGE_DATA -D BEAT_ENGINES opk_pkg.sv opk_clock_gate.sv opk_read_merge.sv opk_rm_formal.sv --top opk_rm_formal
prep -top opk_rm_formal

[files]
rtl/opk_pkg.sv
rtl/opk_clock_gate.sv
rtl/opk_read_merge.sv
dv/formal/read_merge/opk_rm_formal.sv
