// ============================================================================
// power.vlt  Trace settings of the gate-level testbench
// ============================================================================

`verilator_config

// Cell internals are not netlist nets, so OpenSTA reads none of them. The
// nets on their pins are traced in the netlist modules.
tracing_off -file "*/cells.v"
tracing_off -file "*/power_cells.v"
