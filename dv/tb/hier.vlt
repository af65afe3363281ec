// =============================================================================
// hier.vlt : Verilator hierarchical blocks of the simulation builds
// =============================================================================
`verilator_config

// Without this every lane instance gets its own copy of the lane's code
// (over 100 MB of C++ in the product build). As a hierarchical block the
// lane is compiled once and shared by every instance.
hier_block -module "dsk_pe_lane"
