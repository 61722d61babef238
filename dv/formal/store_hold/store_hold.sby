[tasks]
safety
progress
cover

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
safety: read_slang -D SYNTHESIS opk_pkg.sv opk_clock_gate.sv opk_store_hold.sv opk_sh_formal.sv --top opk_sh_formal
cover: read_slang -D SYNTHESIS opk_pkg.sv opk_clock_gate.sv opk_store_hold.sv opk_sh_formal.sv --top opk_sh_formal
progress: read_slang -D SYNTHESIS -D PROGRESS -G Entries=2 opk_pkg.sv opk_clock_gate.sv opk_store_hold.sv opk_sh_formal.sv --top opk_sh_formal
prep -top opk_sh_formal

[files]
rtl/opk_pkg.sv
rtl/opk_clock_gate.sv
rtl/opk_store_hold.sv
dv/formal/store_hold/opk_sh_formal.sv
