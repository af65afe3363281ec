// =============================================================================
// dsk_part_raddr.sv : chain walker read address for one array
// =============================================================================

// Each record array takes its own copy, so no net drives the address pins
// of more than one array's tiles. The hierarchy is kept to stop synthesis
// from merging the copies.
(* keep_hierarchy *)
module dsk_part_raddr #(
    parameter int unsigned ADDR_W = 11
) (
    input  logic              i_start,
    input  logic [ADDR_W-1:0] i_start_addr,
    input  logic              i_continue,
    input  logic [ADDR_W-1:0] i_next_addr,
    output logic              o_re,
    output logic [ADDR_W-1:0] o_raddr
);

  assign o_re    = i_start || i_continue;
  assign o_raddr = i_start ? i_start_addr : i_next_addr;

endmodule
