// =============================================================================
// dsk_ram_1r1w_macro.sv : one-read one-write RAM tiled from ASAP7 fakeregfile
// =============================================================================

// The one-port fakeram cannot read and write in one cycle, so the two ports
// are built from the 1R1W fakeregfile tiles, with the write mask held high.
module dsk_ram_1r1w_macro #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 512,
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

  // ---------------------------------------------------------------------------
  // Tile choice
  // ---------------------------------------------------------------------------

  // Tile kinds with their LEF outlines in nm. The kind with the smallest
  // footprint, counting a 2 um placement halo on every side, is used.
  localparam int unsigned KINDS = 3;
  localparam int unsigned TILE_128X64 = 0;
  localparam int unsigned TILE_64X64 = 1;
  localparam int unsigned TILE_32X46 = 2;
  localparam int unsigned HALO_NM = 2000;

  localparam int unsigned TILE_WIDTH[KINDS] = '{64, 64, 46};
  localparam int unsigned TILE_DEPTH[KINDS] = '{128, 64, 32};
  localparam int unsigned TILE_X_NM[KINDS] = '{8360, 8360, 6080};
  localparam int unsigned TILE_Y_NM[KINDS] = '{33600, 28000, 16800};

  function automatic int unsigned tile_kind();
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     cols;
    int unsigned     rows;
    int unsigned     outline_x;
    int unsigned     outline_y;
    int unsigned     best;
    best      = 0;
    best_area = '1;
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      cols      = (WIDTH + TILE_WIDTH[kind] - 1) / TILE_WIDTH[kind];
      rows      = (DEPTH + TILE_DEPTH[kind] - 1) / TILE_DEPTH[kind];
      outline_x = TILE_X_NM[kind] + 2 * HALO_NM;
      outline_y = TILE_Y_NM[kind] + 2 * HALO_NM;
      area      = 64'(cols) * 64'(rows) * 64'(outline_x) * 64'(outline_y);
      if (area < best_area) begin
        best      = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = tile_kind();
  localparam int unsigned TW = TILE_WIDTH[KIND];
  localparam int unsigned TD = TILE_DEPTH[KIND];
  localparam int unsigned TA = $clog2(TD);
  localparam int unsigned COLS = (WIDTH + TW - 1) / TW;
  localparam int unsigned ROWS = (DEPTH + TD - 1) / TD;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // ---------------------------------------------------------------------------
  // Address split
  // ---------------------------------------------------------------------------

  logic [TA-1:0]      tile_raddr;
  logic [TA-1:0]      tile_waddr;
  logic [ROW_W-1:0]   read_row;
  logic [ROW_W-1:0]   write_row;
  logic [COLS*TW-1:0] wdata_pad;
  logic [COLS*TW-1:0] rdata_row [ROWS];

  assign tile_raddr = TA'(i_raddr);
  assign tile_waddr = TA'(i_waddr);
  assign wdata_pad  = (COLS * TW)'(i_wdata);

  if (ROWS > 1) begin : g_row_addr
    assign read_row  = i_raddr[TA+:ROW_W];
    assign write_row = i_waddr[TA+:ROW_W];
  end else begin : g_one_row
    assign read_row  = '0;
    assign write_row = '0;
  end

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_re;
    logic row_we;

    assign row_re = i_re && (read_row == ROW_W'(r));
    assign row_we = i_we && (write_row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (KIND == TILE_128X64) begin : g_128x64
        fakeregfile_128x64 u_tile (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (row_re),
          .raddr_in (tile_raddr),
          .rdata_out(rdata_row[r][c*TW+:TW]),
          .wen_in   (row_we),
          .waddr_in (tile_waddr),
          .wdata_in (wdata_pad[c*TW+:TW]),
          .wmask_in ('1)
        );
      end else if (KIND == TILE_64X64) begin : g_64x64
        fakeregfile_64x64 u_tile (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (row_re),
          .raddr_in (tile_raddr),
          .rdata_out(rdata_row[r][c*TW+:TW]),
          .wen_in   (row_we),
          .waddr_in (tile_waddr),
          .wdata_in (wdata_pad[c*TW+:TW]),
          .wmask_in ('1)
        );
      end else if (KIND == TILE_32X46) begin : g_32x46
        fakeregfile_32x46 u_tile (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (row_re),
          .raddr_in (tile_raddr),
          .rdata_out(rdata_row[r][c*TW+:TW]),
          .wen_in   (row_we),
          .waddr_in (tile_waddr),
          .wdata_in (wdata_pad[c*TW+:TW]),
          .wmask_in ('1)
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read select
  // ---------------------------------------------------------------------------

  // Pad columns of the last tile are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COLS*TW-1:0] rdata_sel;
  /* verilator lint_on UNUSEDSIGNAL */

  if (ROWS > 1) begin : g_select
    logic [ROW_W-1:0] read_row_r;

    // Follows the row of the last read, since idle tiles hold their data.
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_row_r <= read_row;
      end
    end

    assign rdata_sel = rdata_row[read_row_r];
  end else begin : g_single
    assign rdata_sel = rdata_row[0];
  end

  assign o_rdata = rdata_sel[WIDTH-1:0];

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH * DEPTH > 4096)
    else $error("dsk_ram_1r1w_macro holds arrays above 4,096 bits only");
  end
`endif

endmodule
