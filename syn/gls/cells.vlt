// =============================================================================
// cells.vlt : Verilator waivers for the cell models and the netlist
// =============================================================================
`verilator_config

// The platform's cell models and the netlist are not project source, so
// their style warnings are waived. Verilator ignores the specify blocks,
// which hold only zero delays and timing checks.
lint_off -file "*/platforms/asap7/verilog/stdcell/*"
lint_off -rule SPECIFYIGN -file "*/platforms/asap7/verilog/stdcell/*"
lint_off -file "*_netlist.v"
