// =============================================================================
// dsk_window_store.sv : window row and key id tables
// =============================================================================

module dsk_window_store
  import dsk_pkg::*;
#(
    parameter  int unsigned WINDOW_NNZ = 2048,
    parameter  int unsigned N_PORTS    = 2,
    localparam int unsigned AW         = $clog2(WINDOW_NNZ)
) (
    input logic i_clk,
    input logic i_rst_n,

    // fill writes
    input logic                     i_wr_valid,
    input logic                     i_wr_buf,
    // Ids index the window's own depth, which can be below 2^ID_W.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          [ID_W-1:0] i_wr_row_id,
    input logic          [ID_W-1:0] i_wr_key_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input dsk_row_info_t            i_wr_row,
    input dsk_key_info_t            i_wr_key,

    // partition read ports
    input  logic          [N_PORTS-1:0] i_part_row_rd_en,
    input  dsk_win_rd_t   [N_PORTS-1:0] i_part_row_rd,
    output dsk_row_info_t [N_PORTS-1:0] o_part_row_rd_data,
    input  logic          [N_PORTS-1:0] i_part_key_rd_en,
    input  dsk_win_rd_t   [N_PORTS-1:0] i_part_key_rd,
    output dsk_key_info_t [N_PORTS-1:0] o_part_key_rd_data,

    // schedule read port, KEY_LANES consecutive keys from an even id
    input  logic                          i_sched_key_rd_en,
    input  dsk_win_rd_t                   i_sched_key_rd,
    output dsk_key_info_t [KEY_LANES-1:0] o_sched_key_rd_data
);

  localparam int unsigned ROW_BITS = $bits(dsk_row_info_t);
  localparam int unsigned KEY_BITS = $bits(dsk_key_info_t);
  localparam int unsigned LANE_W = $clog2(KEY_LANES);
  localparam int unsigned KEY_DEPTH = WINDOW_NNZ / KEY_LANES;
  localparam int unsigned KAW = $clog2(KEY_DEPTH);

  // ---------------------------------------------------------------------------
  // Read selection
  // ---------------------------------------------------------------------------
  // Part port c reads copy c and the sched key port reads key copy 0. The
  // key tables are banked by key-id parity, so the sched port reads every
  // bank of copy 0 at one address.
  logic [1:0][N_PORTS-1:0]                         row_re;
  logic [1:0][N_PORTS-1:0][       AW-1:0]          row_ra;
  logic [1:0][N_PORTS-1:0][KEY_LANES-1:0]          key_re;
  logic [1:0][N_PORTS-1:0][KEY_LANES-1:0][KAW-1:0] key_ra;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < N_PORTS; c++) begin
        row_re[b][c] = i_part_row_rd_en[c] && (i_part_row_rd[c].buf_sel == 1'(b));
        row_ra[b][c] = AW'(i_part_row_rd[c].addr);
        for (int l = 0; l < int'(KEY_LANES); l++) begin
          key_re[b][c][l] = i_part_key_rd_en[c] && (i_part_key_rd[c].buf_sel == 1'(b))
                            && (i_part_key_rd[c].addr[LANE_W-1:0] == LANE_W'(l));
          key_ra[b][c][l] = KAW'(i_part_key_rd[c].addr >> LANE_W);
        end
      end
      if (i_sched_key_rd_en && (i_sched_key_rd.buf_sel == 1'(b))) begin
        for (int l = 0; l < int'(KEY_LANES); l++) begin
          key_re[b][0][l] = 1'b1;
          key_ra[b][0][l] = KAW'(i_sched_key_rd.addr >> LANE_W);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Id tables, one copy per part port in each buffer
  // ---------------------------------------------------------------------------
  logic [1:0][N_PORTS-1:0][ ROW_BITS-1:0]               row_rdata;
  logic [1:0][N_PORTS-1:0][KEY_LANES-1:0][KEY_BITS-1:0] key_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_buf
    logic fill_we;

    assign fill_we = i_wr_valid && (i_wr_buf == 1'(b));

    for (genvar c = 0; c < N_PORTS; c++) begin : g_copy
      dsk_ram_1r1w #(
          .WIDTH(ROW_BITS),
          .DEPTH(WINDOW_NNZ)
      ) u_row (
          .i_clk  (i_clk),
          .i_re   (row_re[b][c]),
          .i_raddr(row_ra[b][c]),
          .o_rdata(row_rdata[b][c]),
          .i_we   (fill_we),
          .i_waddr(AW'(i_wr_row_id)),
          .i_wdata(i_wr_row)
      );

      // key bank l holds the ids equal to l modulo KEY_LANES
      for (genvar l = 0; l < KEY_LANES; l++) begin : g_lane
        dsk_ram_1r1w #(
            .WIDTH(KEY_BITS),
            .DEPTH(KEY_DEPTH)
        ) u_key (
            .i_clk  (i_clk),
            .i_re   (key_re[b][c][l]),
            .i_raddr(key_ra[b][c][l]),
            .o_rdata(key_rdata[b][c][l]),
            .i_we   (fill_we && (i_wr_key_id[LANE_W-1:0] == LANE_W'(l))),
            .i_waddr(KAW'(i_wr_key_id >> LANE_W)),
            .i_wdata(i_wr_key)
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output registers, second cycle of the read
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0]             part_row_buf_r;
  logic [N_PORTS-1:0]             part_key_buf_r;
  logic [N_PORTS-1:0][LANE_W-1:0] part_key_lane_r;
  logic                           sched_key_buf_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < N_PORTS; p++) begin
      part_row_buf_r[p]  <= i_part_row_rd[p].buf_sel;
      part_key_buf_r[p]  <= i_part_key_rd[p].buf_sel;
      part_key_lane_r[p] <= i_part_key_rd[p].addr[LANE_W-1:0];
    end
    sched_key_buf_r <= i_sched_key_rd.buf_sel;
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < N_PORTS; p++) begin
      o_part_row_rd_data[p] <= row_rdata[part_row_buf_r[p]][p];
      o_part_key_rd_data[p] <= key_rdata[part_key_buf_r[p]][p][part_key_lane_r[p]];
    end
    for (int l = 0; l < int'(KEY_LANES); l++) begin
      o_sched_key_rd_data[l] <= key_rdata[sched_key_buf_r][0][l];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar p = 0; p < N_PORTS; p++) begin : g_chk
    a_key_sched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_part_key_rd_en[p] && i_sched_key_rd_en)
      |-> (i_part_key_rd[p].buf_sel != i_sched_key_rd.buf_sel));
    a_part_not_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_valid && (i_part_row_rd_en[p] || i_part_key_rd_en[p]))
      |-> ((!i_part_row_rd_en[p] || (i_part_row_rd[p].buf_sel != i_wr_buf))
           && (!i_part_key_rd_en[p] || (i_part_key_rd[p].buf_sel != i_wr_buf))));
  end
  a_sched_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sched_key_rd_en |-> (i_sched_key_rd.addr[LANE_W-1:0] == '0));
  a_sched_not_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr_valid && i_sched_key_rd_en) |-> (i_sched_key_rd.buf_sel != i_wr_buf));
`endif

endmodule
