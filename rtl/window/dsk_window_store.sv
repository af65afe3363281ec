// =============================================================================
// dsk_window_store.sv : window key info table, scheduler read port
// =============================================================================

module dsk_window_store
  import dsk_pkg::*;
#(
    parameter  int unsigned WINDOW_NNZ = 2048,
    localparam int unsigned LANE_W     = $clog2(KEY_LANES),
    localparam int unsigned BANK_DEPTH = WINDOW_NNZ / KEY_LANES,
    localparam int unsigned BAW        = $clog2(BANK_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // fill writes
    input logic                     i_wr_valid,
    input logic                     i_wr_buf,
    // Ids index the window's own depth, which can be below 2^ID_W.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          [ID_W-1:0] i_wr_key_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input dsk_key_info_t            i_wr_key,

    // schedule read port, KEY_LANES consecutive keys from an even id
    input  logic                          i_sched_key_rd_en,
    // Ids index the window's own depth, which can be below 2^ID_W.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dsk_win_rd_t                   i_sched_key_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    output dsk_key_info_t [KEY_LANES-1:0] o_sched_key_rd_data
);

  localparam int unsigned KEY_BITS = $bits(dsk_key_info_t);

  // ---------------------------------------------------------------------------
  // Key info, one table per buffer, banked by key-id parity
  // ---------------------------------------------------------------------------
  // Bank l holds the ids equal to l modulo KEY_LANES, so one read of every
  // bank at one address returns KEY_LANES consecutive keys.
  logic [1:0][KEY_LANES-1:0][KEY_BITS-1:0] key_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_buf
    logic fill_we;
    logic read_en;

    assign fill_we = i_wr_valid && (i_wr_buf == 1'(b));
    assign read_en = i_sched_key_rd_en && (i_sched_key_rd.buf_sel == 1'(b));

    for (genvar l = 0; l < KEY_LANES; l++) begin : g_lane
      dsk_ram_1r1w #(
          .WIDTH(KEY_BITS),
          .DEPTH(BANK_DEPTH)
      ) u_key (
          .i_clk  (i_clk),
          .i_re   (read_en),
          .i_raddr(BAW'(i_sched_key_rd.addr >> LANE_W)),
          .o_rdata(key_rdata[b][l]),
          .i_we   (fill_we && (i_wr_key_id[LANE_W-1:0] == LANE_W'(l))),
          .i_waddr(BAW'(i_wr_key_id >> LANE_W)),
          .i_wdata(i_wr_key)
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Output register, second cycle of the read
  // ---------------------------------------------------------------------------
  logic sched_key_buf_r;

  always_ff @(posedge i_clk) begin
    sched_key_buf_r <= i_sched_key_rd.buf_sel;
    for (int l = 0; l < int'(KEY_LANES); l++) begin
      o_sched_key_rd_data[l] <= key_rdata[sched_key_buf_r][l];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_sched_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sched_key_rd_en |-> (i_sched_key_rd.addr[LANE_W-1:0] == '0));
  a_sched_not_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr_valid && i_sched_key_rd_en) |-> (i_sched_key_rd.buf_sel != i_wr_buf));
`endif

endmodule
