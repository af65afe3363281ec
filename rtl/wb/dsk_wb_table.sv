// =============================================================================
// dsk_wb_table.sv : C row address of every merge entry
// =============================================================================

module dsk_wb_table
  import dsk_pkg::*;
#(
    parameter  int unsigned ENTRIES = 64,
    localparam int unsigned ENT_W   = $clog2(ENTRIES)
) (
    input logic i_clk,

    // address from the row address pipeline
    input logic              i_set_valid,
    input logic [ ENT_W-1:0] i_set_entry,
    input logic [ADDR_W-1:0] i_set_addr,

    // C read and C write requests
    input  logic [ ENT_W-1:0] i_rd_entry,
    output logic [ADDR_W-1:0] o_rd_addr,
    input  logic [ ENT_W-1:0] i_wr_entry,
    output logic [ADDR_W-1:0] o_wr_addr
);

  // Kept in flops because it is read at two entries in every cycle.
  logic [ENTRIES-1:0][ADDR_W-1:0] addr_r;

  always_ff @(posedge i_clk) begin
    if (i_set_valid) begin
      addr_r[i_set_entry] <= i_set_addr;
    end
  end

  assign o_rd_addr = addr_r[i_rd_entry];
  assign o_wr_addr = addr_r[i_wr_entry];

`ifndef SYNTHESIS
  initial begin
    assert (ENTRIES == (1 << ENT_W))
    else $error("dsk_wb_table entries must be a power of two");
  end
`endif

endmodule
