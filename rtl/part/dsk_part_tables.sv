// =============================================================================
// dsk_part_tables.sv : replicated placement and home tables
// =============================================================================

module dsk_part_tables
  import dsk_pkg::*;
  import dsk_part_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned WINDOW_NNZ = 2048,
    localparam int unsigned WORDS      = WINDOW_NNZ / N_CLUSTERS,
    localparam int unsigned WADDR_W    = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic i_clk,

    // placement, one word of N rows per replica read and per write
    input  logic                                             i_place_we,
    input  logic            [   WADDR_W-1:0]                 i_place_waddr,
    input  dsk_part_place_t [N_CLUSTERS-1:0]                 i_place_wdata,
    input  logic            [N_CLUSTERS-1:0]                 i_place_re,
    input  logic            [N_CLUSTERS-1:0][   WADDR_W-1:0] i_place_raddr,
    output dsk_part_place_t [N_CLUSTERS-1:0][N_CLUSTERS-1:0] o_place_rdata,

    // homes
    input  logic                                            i_home_we,
    input  logic           [   WADDR_W-1:0]                 i_home_waddr,
    input  dsk_part_home_t [N_CLUSTERS-1:0]                 i_home_wdata,
    input  logic           [N_CLUSTERS-1:0]                 i_home_re,
    input  logic           [N_CLUSTERS-1:0][   WADDR_W-1:0] i_home_raddr,
    output dsk_part_home_t [N_CLUSTERS-1:0][N_CLUSTERS-1:0] o_home_rdata
);

  // Every replica takes the same write, so lane l reads replica l.
  for (genvar r = 0; r < int'(N_CLUSTERS); r++) begin : g_replica
    dsk_ram_1r1w #(
        .WIDTH(N_CLUSTERS * $bits(dsk_part_place_t)),
        .DEPTH(WORDS)
    ) u_place (
        .i_clk  (i_clk),
        .i_re   (i_place_re[r]),
        .i_raddr(i_place_raddr[r]),
        .o_rdata(o_place_rdata[r]),
        .i_we   (i_place_we),
        .i_waddr(i_place_waddr),
        .i_wdata(i_place_wdata)
    );

    dsk_ram_1r1w #(
        .WIDTH(N_CLUSTERS * $bits(dsk_part_home_t)),
        .DEPTH(WORDS)
    ) u_home (
        .i_clk  (i_clk),
        .i_re   (i_home_re[r]),
        .i_raddr(i_home_raddr[r]),
        .o_rdata(o_home_rdata[r]),
        .i_we   (i_home_we),
        .i_waddr(i_home_waddr),
        .i_wdata(i_home_wdata)
    );
  end

endmodule
