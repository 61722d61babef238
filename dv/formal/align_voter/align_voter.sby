# ============================================================================
# align_voter.sby  Single-fault masking proof of the aligner and voter
# ============================================================================

[tasks]
bmc

[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL opk_pkg.sv opk_majority.sv opk_first_bit.sv opk_clock_gate.sv opk_retire_align.sv opk_wb_voter.sv opk_av_formal.sv --top opk_av_formal
prep -top opk_av_formal

[files]
rtl/opk_pkg.sv
rtl/opk_majority.sv
rtl/opk_first_bit.sv
rtl/opk_clock_gate.sv
rtl/opk_retire_align.sv
rtl/opk_wb_voter.sv
dv/formal/align_voter/opk_av_formal.sv
