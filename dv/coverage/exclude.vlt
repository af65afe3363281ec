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
coverage_off -file "rtl/cmd/dsk_cmd.sv" -lines 599-601
// state_r has one bit and an arm for each of T_IDLE and T_BUSY, so no code takes the default, "default: state_r <= T_IDLE;"
coverage_off -file "rtl/sched/dsk_sched.sv" -lines 155
// phase_r has an arm per state of phase_e and reset sets P_IDLE, so only an illegal code takes the default, "default: phase_r <= P_IDLE;"
coverage_off -file "rtl/sched/dsk_sched_cluster.sv" -lines 797
// phase_r has an arm per state of dsk_part_phase_e and reset sets PH_IDLE, so only an illegal code takes the default, "default: phase_r <= PH_IDLE;"
coverage_off -file "rtl/part/dsk_part_stop.sv" -lines 462
// engine_r has an arm per state of engine_state_e and reset sets ENGINE_IDLE, so only an illegal code takes the default, "default: engine_nxt = ENGINE_IDLE;"
coverage_off -file "rtl/part/dsk_part_intake.sv" -lines 105
// state_r has two bits and an arm for each of its four codes, so no code takes the default, "default: state_r <= W_IDLE;"
coverage_off -file "rtl/part/dsk_part_out.sv" -lines 320
