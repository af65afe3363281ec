// =============================================================================
// dsk_ram_1rw.sv : single-port RAM wrapper, one-cycle read
// =============================================================================

module dsk_ram_1rw #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  // Behavioral model. Layout builds replace this body with fakeram tiles.
  logic [WIDTH-1:0] mem_r [DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem_r[i_addr];
      end
    end
  end

`ifndef SYNTHESIS
  a_addr_range : assert property (@(posedge i_clk)
    i_en |-> (32'(i_addr) < DEPTH));
`endif

endmodule
