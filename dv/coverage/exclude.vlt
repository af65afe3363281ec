// =============================================================================
// exclude.vlt : coverage exclusions of the RTL, one reason each
// =============================================================================
`verilator_config

// -----------------------------------------------------------------------------
// Elaboration-time functions
// -----------------------------------------------------------------------------
// Tile choice of the RAM wrappers, evaluated for a localparam before simulation, "function automatic int unsigned tile_kind"
coverage_off -file "rtl/common/dsk_ram_1rw_macro.sv" -lines 34-56
// Tile choice of the RAM wrappers, evaluated for a localparam before simulation, "function automatic int unsigned tile_kind"
coverage_off -file "rtl/common/dsk_ram_1r1w_macro.sv" -lines 38-60

// -----------------------------------------------------------------------------
// Defaults of full cases
// -----------------------------------------------------------------------------
// state_r has an arm per state and reset sets D_IDLE, so only an illegal code takes the default, "default: begin"
coverage_off -file "rtl/cmd/dsk_cmd_decode.sv" -lines 397-399
// state_r has an arm per state of job_state_e and reset sets J_IDLE, so only an illegal code takes the default, "default: begin"
coverage_off -file "rtl/cmd/dsk_cmd.sv" -lines 587-589
