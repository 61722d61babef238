# ============================================================================
# bus_voter.sby  Single-fault masking and vote-mask proofs of the bus voter
# ============================================================================

[tasks]
aw
ar
iack
aw_w
cover_iack
cover_aw_w
mask
cover_mask

[options]
aw: mode bmc
ar: mode bmc
iack: mode bmc
aw_w: mode bmc
cover_iack: mode cover
cover_aw_w: mode cover
mask: mode bmc
cover_mask: mode cover
aw: depth 12
ar: depth 12
iack: depth 13
cover_iack: depth 13
aw_w: depth 10
cover_aw_w: depth 10
mask: depth 16
cover_mask: depth 16

[engines]
aw: abc bmc3
ar: abc bmc3
iack: abc bmc3
aw_w: abc bmc3
cover_iack: smtbmc boolector
cover_aw_w: smtbmc boolector
mask: abc bmc3
cover_mask: smtbmc boolector

[script]
aw: read_slang -D SYNTHESIS -D FORMAL -G Lanes=4'b0001 opk_pkg.sv opk_clock_gate.sv opk_bus_lane.sv opk_bus_voter.sv opk_bv_formal.sv --top opk_bv_formal
ar: read_slang -D SYNTHESIS -D FORMAL -G Lanes=4'b0100 opk_pkg.sv opk_clock_gate.sv opk_bus_lane.sv opk_bus_voter.sv opk_bv_formal.sv --top opk_bv_formal
iack: read_slang -D SYNTHESIS -D FORMAL -G Lanes=4'b1000 opk_pkg.sv opk_clock_gate.sv opk_bus_lane.sv opk_bus_voter.sv opk_bv_formal.sv --top opk_bv_formal
cover_iack: read_slang -D SYNTHESIS -D FORMAL -G Lanes=4'b1000 opk_pkg.sv opk_clock_gate.sv opk_bus_lane.sv opk_bus_voter.sv opk_bv_formal.sv --top opk_bv_formal
aw_w: read_slang -D SYNTHESIS -D FORMAL -G Lanes=4'b0011 opk_pkg.sv opk_clock_gate.sv opk_bus_lane.sv opk_bus_voter.sv opk_bv_formal.sv --top opk_bv_formal
cover_aw_w: read_slang -D SYNTHESIS -D FORMAL -G Lanes=4'b0011 opk_pkg.sv opk_clock_gate.sv opk_bus_lane.sv opk_bus_voter.sv opk_bv_formal.sv --top opk_bv_formal
mask: read_slang -D SYNTHESIS -D FORMAL -G Lanes=4'b1111 -G MaskMoves=1 opk_pkg.sv opk_clock_gate.sv opk_bus_lane.sv opk_bus_voter.sv opk_bv_formal.sv --top opk_bv_formal
cover_mask: read_slang -D SYNTHESIS -D FORMAL -G Lanes=4'b0100 -G MaskMoves=1 opk_pkg.sv opk_clock_gate.sv opk_bus_lane.sv opk_bus_voter.sv opk_bv_formal.sv --top opk_bv_formal
prep -top opk_bv_formal

[files]
rtl/opk_pkg.sv
rtl/opk_clock_gate.sv
rtl/opk_bus_lane.sv
rtl/opk_bus_voter.sv
dv/formal/bus_voter/opk_bv_formal.sv
