// =============================================================================
// dsk_window_store.sv : window key info table, scheduler read port
// =============================================================================

module dsk_window_store
  import dsk_pkg::*;
#(
    parameter  int unsigned WINDOW_NNZ = 2048,
    localparam int unsigned AW         = $clog2(WINDOW_NNZ)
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

    // schedule read port
    input  logic          i_sched_key_rd_en,
    // Ids index the window's own depth, which can be below 2^ID_W.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dsk_win_rd_t   i_sched_key_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    output dsk_key_info_t o_sched_key_rd_data
);

  localparam int unsigned KEY_BITS = $bits(dsk_key_info_t);

  // ---------------------------------------------------------------------------
  // Key info, one table per buffer
  // ---------------------------------------------------------------------------
  logic [1:0][KEY_BITS-1:0] key_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_buf
    logic fill_we;
    logic read_en;

    assign fill_we = i_wr_valid && (i_wr_buf == 1'(b));
    assign read_en = i_sched_key_rd_en && (i_sched_key_rd.buf_sel == 1'(b));

    dsk_ram_1r1w #(
        .WIDTH(KEY_BITS),
        .DEPTH(WINDOW_NNZ)
    ) u_key (
        .i_clk  (i_clk),
        .i_re   (read_en),
        .i_raddr(AW'(i_sched_key_rd.addr)),
        .o_rdata(key_rdata[b]),
        .i_we   (fill_we),
        .i_waddr(AW'(i_wr_key_id)),
        .i_wdata(i_wr_key)
    );
  end

  // ---------------------------------------------------------------------------
  // Output register, second cycle of the read
  // ---------------------------------------------------------------------------
  logic sched_key_buf_r;

  always_ff @(posedge i_clk) begin
    sched_key_buf_r     <= i_sched_key_rd.buf_sel;
    o_sched_key_rd_data <= key_rdata[sched_key_buf_r];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_sched_not_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr_valid && i_sched_key_rd_en) |-> (i_sched_key_rd.buf_sel != i_wr_buf));
`endif

endmodule
