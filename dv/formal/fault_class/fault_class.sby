# ============================================================================
# fault_class.sby  Absent-lane counter proof of the classifier
# ============================================================================

[tasks]
prove

[options]
timeout 1800
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL opk_pkg.sv opk_clock_gate.sv opk_fault_class.sv opk_fc_formal.sv --top opk_fc_formal
prep -top opk_fc_formal

[files]
rtl/opk_pkg.sv
rtl/opk_clock_gate.sv
rtl/opk_fault_class.sv
dv/formal/fault_class/opk_fc_formal.sv
