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

  // A read of the address written in the same cycle returns the old
  // contents, so callers forward where they need the new value. Arrays above
  // 4,096 bits are tiled from the platform fakeregfile, which the flow's
  // synthesis needs. Smaller arrays stay as flops.
  localparam int unsigned FLOP_MAX_BITS = 4096;

  if (WIDTH * DEPTH > FLOP_MAX_BITS) begin : g_macro
    dsk_ram_1r1w_macro #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_macro (
      .i_clk  (i_clk),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(o_rdata),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata(i_wdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r [DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        o_rdata <= mem_r[i_raddr];
      end
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end
  end

`ifndef SYNTHESIS
  a_raddr_range : assert property (@(posedge i_clk)
    i_re |-> (32'(i_raddr) < DEPTH));
  a_waddr_range : assert property (@(posedge i_clk)
    i_we |-> (32'(i_waddr) < DEPTH));
`endif

endmodule
