// =============================================================================
// dsk_part_bank2.sv : two-bank RAM, two writes and one read
// =============================================================================

module dsk_part_bank2 #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 2048,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // write port b takes addresses with low bit b
    input  logic [       1:0]             i_we,
    input  logic [       1:0][ADDR_W-1:0] i_waddr,
    input  logic [       1:0][ WIDTH-1:0] i_wdata,
    input  logic                          i_re,
    input  logic [ADDR_W-1:0]             i_raddr,
    output logic [ WIDTH-1:0]             o_rdata
);

  logic [1:0][WIDTH-1:0] bank_rdata;
  logic                  rd_bank_r;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    dsk_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH / 2)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (i_re && (i_raddr[0] == 1'(b))),
        .i_raddr(i_raddr[ADDR_W-1:1]),
        .o_rdata(bank_rdata[b]),
        .i_we   (i_we[b]),
        .i_waddr(i_waddr[b][ADDR_W-1:1]),
        .i_wdata(i_wdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rd_bank_r <= i_raddr[0];
    end
  end

  assign o_rdata = bank_rdata[rd_bank_r];

`ifndef SYNTHESIS
  for (genvar b = 0; b < 2; b++) begin : g_chk
    a_write_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we[b] |-> (i_waddr[b][0] == 1'(b)));
  end
`endif

endmodule
