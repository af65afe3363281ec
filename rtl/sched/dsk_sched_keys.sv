// =============================================================================
// dsk_sched_keys.sv : window key list to the row cache
// =============================================================================

module dsk_sched_keys
  import dsk_pkg::*;
#(
    parameter int unsigned WINDOW_NNZ = 2048
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_stop,

    // window entering the compute side
    input  logic             i_start,
    input  logic             i_buf_sel,
    input  logic             i_wpar,
    input  logic [CNT_W-1:0] i_nkeys,
    output logic             o_busy,

    // key info reads
    output logic          o_key_rd_en,
    output dsk_win_rd_t   o_key_rd,
    input  dsk_key_info_t i_key_rd_data,

    // key stream
    output logic         o_key_valid,
    input  logic         i_key_ready,
    output dsk_win_key_t o_key
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  logic         [     CNT_W-1:0]           next_r;
  logic         [     CNT_W-1:0]           nkeys_r;
  logic                                    buf_r;
  logic                                    wpar_r;
  logic         [WIN_RD_LAT-1:0]           tag_valid_r;
  logic         [WIN_RD_LAT-1:0][ID_W-1:0] tag_id_r;
  logic                                    issue;
  logic         [ OUT_CNT_W-1:0]           out_count;
  logic                                    out_push_ready;
  dsk_win_key_t                            key_word;
  logic         [           2:0]           inflight;

  // Reads are issued only with room for their data in the output FIFO.
  always_comb begin
    inflight = '0;
    for (int s = 0; s < int'(WIN_RD_LAT); s++) begin
      inflight = inflight + 3'(tag_valid_r[s]);
    end
  end

  assign issue = (next_r != nkeys_r) && !i_stop && ((32'(out_count) + 32'(inflight)) < OUT_DEPTH);

  assign o_key_rd_en = issue;
  assign o_key_rd.buf_sel = buf_r;
  assign o_key_rd.addr = ID_W'(next_r);

  // read pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tag_valid_r <= '0;
      next_r      <= '0;
      nkeys_r     <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[WIN_RD_LAT-2:0], issue};
      if (i_start) begin
        next_r  <= '0;
        nkeys_r <= i_nkeys;
      end else if (issue) begin
        next_r <= next_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tag_id_r <= {tag_id_r[WIN_RD_LAT-2:0], ID_W'(next_r)};
    if (i_start) begin
      buf_r  <= i_buf_sel;
      wpar_r <= i_wpar;
    end
  end

  always_comb begin
    key_word        = '0;
    key_word.wpar   = wpar_r;
    key_word.key_id = tag_id_r[WIN_RD_LAT-1];
    key_word.ckey   = i_key_rd_data.ckey;
    key_word.degree = i_key_rd_data.degree;
    key_word.last   = (CNT_W'(tag_id_r[WIN_RD_LAT-1]) == (nkeys_r - 1'b1));
  end

  // output
  dsk_fifo #(
      .WIDTH($bits(dsk_win_key_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(tag_valid_r[WIN_RD_LAT-1]),
      .o_push_ready(out_push_ready),
      .i_push_data (key_word),
      .o_pop_valid (o_key_valid),
      .i_pop_ready (i_key_ready),
      .o_pop_data  (o_key),
      .o_count     (out_count)
  );

  assign o_busy = (next_r != nkeys_r) || (|tag_valid_r) || o_key_valid;

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    tag_valid_r[WIN_RD_LAT-1] |-> out_push_ready);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_start |-> !o_busy);
  a_key_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_start |-> (32'(i_nkeys) <= WINDOW_NNZ));
  a_key_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_key_valid && !i_key_ready) |=> (o_key_valid && $stable(
      o_key
  )));
`endif

endmodule
