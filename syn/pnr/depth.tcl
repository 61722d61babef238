# ============================================================================
# depth.tcl  Longest chain of cells in one synthesized unit
# ============================================================================

yosys -import

foreach lib $::env(PNR_DEPTH_LIBS) {
  read_liberty -lib $lib
}
read_verilog $::env(PNR_DEPTH_NETLIST)
hierarchy -check -top $::env(PNR_DEPTH_TOP)

# Flops and clock gates end a path
set report [tee -q -s result.string ltp -noff w:* c:* t:DFF* %d t:ICG* %d]
if { ![regexp {length=(\d+)} $report -> length] } {
  error "no longest path in $::env(PNR_DEPTH_NETLIST)"
}
puts "depth $length"
