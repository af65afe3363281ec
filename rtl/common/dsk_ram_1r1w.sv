// =============================================================================
// dsk_ram_1r1w.sv : one-read one-write RAM wrapper, one-cycle read
// =============================================================================

module dsk_ram_1r1w #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata
);

  // Behavioral model. A read of the address written in the same cycle
  // returns the old contents; callers forward where they need the new value.
  logic [WIDTH-1:0] mem_r [DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      o_rdata <= mem_r[i_raddr];
    end
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

`ifndef SYNTHESIS
  a_raddr_range : assert property (@(posedge i_clk)
    i_re |-> (32'(i_raddr) < DEPTH));
  a_waddr_range : assert property (@(posedge i_clk)
    i_we |-> (32'(i_waddr) < DEPTH));
`endif

endmodule
