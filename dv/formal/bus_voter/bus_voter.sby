[tasks]
aw
ar
iack
aw_w

[options]
mode bmc
aw: depth 12
ar: depth 12
iack: depth 12
aw_w: depth 10

[engines]
abc bmc3

[script]
aw: read_slang -D SYNTHESIS -G Lanes=4'b0001 opk_pkg.sv opk_bus_lane.sv opk_bus_voter.sv opk_bv_formal.sv --top opk_bv_formal
ar: read_slang -D SYNTHESIS -G Lanes=4'b0100 opk_pkg.sv opk_bus_lane.sv opk_bus_voter.sv opk_bv_formal.sv --top opk_bv_formal
iack: read_slang -D SYNTHESIS -G Lanes=4'b1000 opk_pkg.sv opk_bus_lane.sv opk_bus_voter.sv opk_bv_formal.sv --top opk_bv_formal
aw_w: read_slang -D SYNTHESIS -G Lanes=4'b0011 opk_pkg.sv opk_bus_lane.sv opk_bus_voter.sv opk_bv_formal.sv --top opk_bv_formal
prep -top opk_bv_formal

[files]
rtl/opk_pkg.sv
rtl/opk_bus_lane.sv
rtl/opk_bus_voter.sv
dv/formal/bus_voter/opk_bv_formal.sv
