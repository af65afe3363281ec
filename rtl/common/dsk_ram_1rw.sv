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

  // Arrays above 4,096 bits are tiled from the platform fakeram, which the
  // flow's synthesis needs. Smaller arrays stay as flops.
  localparam int unsigned FLOP_MAX_BITS = 4096;

  if (WIDTH * DEPTH > FLOP_MAX_BITS) begin : g_macro
    dsk_ram_1rw_macro #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_macro (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata),
      .o_rdata(o_rdata)
    );
  end else begin : g_flops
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
  end

`ifndef SYNTHESIS
  a_addr_range : assert property (@(posedge i_clk)
    i_en |-> (32'(i_addr) < DEPTH));
`endif

endmodule
