// =============================================================================
// dsk_wb_buf.sv : merge buffer banks, read-add pipeline, write beats
// =============================================================================

module dsk_wb_buf
  import dsk_pkg::*;
#(
    parameter int unsigned MERGE_LINES = 512,
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned BANKS = 8,
    localparam int unsigned ENT_W = $clog2(ENTRIES),
    localparam int unsigned MLINE_W = $clog2(MERGE_LINES),
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned WORD_IDX_W = $clog2(LANES)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_flush,
    input logic [     LPR_W-1:0] i_c_lines,
    input logic [WORD_IDX_W-1:0] i_k_words,

    // drained lines
    input  logic               i_fill_valid,
    input  logic [MLINE_W-1:0] i_fill_line,
    input  logic [ LINE_W-1:0] i_fill_data,
    output logic               o_sum_valid,
    output logic [ BANK_W-1:0] o_sum_bank,

    // C read data
    input logic              i_rsp_valid,
    input logic [ ENT_W-1:0] i_rsp_entry,
    input logic [ LEN_W-1:0] i_rsp_beat,
    input logic              i_rsp_last,
    input logic [LINE_W-1:0] i_rsp_data,

    // adder lanes, operands at stage 1 and sums at stage ADD_LAT
    output logic [LINE_W-1:0] o_add_c,
    output logic [LINE_W-1:0] o_add_partial,
    input  logic [LINE_W-1:0] i_add_sum,

    // completed rows
    output logic             o_done_valid,
    input  logic             i_done_ready,
    output logic [ENT_W-1:0] o_done_entry,

    // write beats
    input  logic                  i_stream_valid,
    output logic                  o_stream_ready,
    input  logic      [ENT_W-1:0] i_stream_entry,
    output logic                  o_free_valid,
    output logic      [ENT_W-1:0] o_free_entry,
    output logic                  o_wr_dat_valid,
    input  logic                  i_wr_dat_ready,
    output dsk_wdat_t             o_wr_dat
);

  localparam int unsigned BANK_DEPTH = MERGE_LINES / BANKS;
  localparam int unsigned BIDX_W = MLINE_W - BANK_W;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STREAM_DEPTH = 8;
  localparam int unsigned STREAM_CNT_W = $clog2(STREAM_DEPTH + 1);
  localparam int unsigned WDAT_W = $bits(dsk_wdat_t);
  localparam int unsigned ADD_LAT = 4;

  function automatic logic [MLINE_W-1:0] base_of(input logic [ENT_W-1:0] entry,
                                                 input logic [LPR_W-1:0] lines);
    return MLINE_W'(entry * lines);
  endfunction

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic      [     MLINE_W-1:0]              rsp_line;
  logic      [       ADD_LAT:1]              p_valid_r;
  logic      [       ADD_LAT:1][MLINE_W-1:0] p_line_r;
  logic      [       ADD_LAT:1][  ENT_W-1:0] p_entry_r;
  logic      [       ADD_LAT:1]              p_last_r;
  logic      [      LINE_W-1:0]              p1_cdata_r;

  logic                                      done_push_ready;
  logic      [         ENT_W:0]              done_count;

  logic                                      stream_valid;
  logic      [       ENT_W-1:0]              stream_head;
  logic      [STREAM_CNT_W-1:0]              stream_count;
  logic      [       LPR_W-1:0]              beat_r;
  logic      [     MLINE_W-1:0]              stream_line;
  logic                                      stream_last;
  logic                                      stream_room;
  logic                                      stream_read;
  logic                                      q1_valid_r;
  logic      [      BANK_W-1:0]              q1_bank_r;
  logic                                      q1_last_r;
  logic      [      STRB_W-1:0]              q1_strb_r;
  logic      [      STRB_W-1:0]              last_strb;
  dsk_wdat_t                                 out_push;
  logic                                      out_push_ready;
  logic      [   OUT_CNT_W-1:0]              out_count;
  logic      [      WDAT_W-1:0]              out_data;

  logic      [       BANKS-1:0]              ram_re;
  logic      [       BANKS-1:0][ BIDX_W-1:0] ram_raddr;
  logic      [       BANKS-1:0][ LINE_W-1:0] ram_rdata;
  logic      [       BANKS-1:0]              ram_we;
  logic      [       BANKS-1:0][ BIDX_W-1:0] ram_waddr;
  logic      [       BANKS-1:0][ LINE_W-1:0] ram_wdata;

  // ---------------------------------------------------------------------------
  // Add pipeline
  // ---------------------------------------------------------------------------
  assign rsp_line = base_of(i_rsp_entry, i_c_lines) + MLINE_W'(i_rsp_beat);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p_valid_r <= '0;
    end else begin
      p_valid_r <= {p_valid_r[ADD_LAT-1:1], i_rsp_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    p_line_r  <= {p_line_r[ADD_LAT-1:1], rsp_line};
    p_entry_r <= {p_entry_r[ADD_LAT-1:1], i_rsp_entry};
    p_last_r  <= {p_last_r[ADD_LAT-1:1], i_rsp_last};
    if (i_rsp_valid) begin
      p1_cdata_r <= i_rsp_data;
    end
  end

  assign o_add_c       = p1_cdata_r;
  assign o_add_partial = ram_rdata[p_line_r[1][BANK_W-1:0]];
  assign o_sum_valid   = p_valid_r[ADD_LAT];
  assign o_sum_bank    = p_line_r[ADD_LAT][BANK_W-1:0];

  // ---------------------------------------------------------------------------
  // Merge buffer, banked by line
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      ram_re[b]    = 1'b0;
      ram_raddr[b] = '0;
      ram_we[b]    = 1'b0;
      ram_waddr[b] = '0;
      ram_wdata[b] = '0;
      if (i_rsp_valid && (rsp_line[BANK_W-1:0] == BANK_W'(b))) begin
        ram_re[b]    = 1'b1;
        ram_raddr[b] = rsp_line[MLINE_W-1:BANK_W];
      end else if (stream_read && (stream_line[BANK_W-1:0] == BANK_W'(b))) begin
        ram_re[b]    = 1'b1;
        ram_raddr[b] = stream_line[MLINE_W-1:BANK_W];
      end
      if (p_valid_r[ADD_LAT] && (p_line_r[ADD_LAT][BANK_W-1:0] == BANK_W'(b))) begin
        ram_we[b]    = 1'b1;
        ram_waddr[b] = p_line_r[ADD_LAT][MLINE_W-1:BANK_W];
        ram_wdata[b] = i_add_sum;
      end else if (i_fill_valid && (i_fill_line[BANK_W-1:0] == BANK_W'(b))) begin
        ram_we[b]    = 1'b1;
        ram_waddr[b] = i_fill_line[MLINE_W-1:BANK_W];
        ram_wdata[b] = i_fill_data;
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    dsk_ram_1r1w #(
        .WIDTH(LINE_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (ram_re[b]),
        .i_raddr(ram_raddr[b]),
        .o_rdata(ram_rdata[b]),
        .i_we   (ram_we[b]),
        .i_waddr(ram_waddr[b]),
        .i_wdata(ram_wdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Completed rows
  // ---------------------------------------------------------------------------
  dsk_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(ENTRIES)
  ) u_done (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(p_valid_r[ADD_LAT] && p_last_r[ADD_LAT]),
      .o_push_ready(done_push_ready),
      .i_push_data (p_entry_r[ADD_LAT]),
      .o_pop_valid (o_done_valid),
      .i_pop_ready (i_done_ready),
      .o_pop_data  (o_done_entry),
      .o_count     (done_count)
  );

  // ---------------------------------------------------------------------------
  // Write beats
  // ---------------------------------------------------------------------------
  dsk_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(STREAM_DEPTH)
  ) u_stream (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_stream_valid),
      .o_push_ready(o_stream_ready),
      .i_push_data (i_stream_entry),
      .o_pop_valid (stream_valid),
      .i_pop_ready (o_free_valid),
      .o_pop_data  (stream_head),
      .o_count     (stream_count)
  );

  // write data, response reads take the bank first
  assign stream_line = base_of(stream_head, i_c_lines) + MLINE_W'(beat_r);
  assign stream_last = (beat_r == i_c_lines - LPR_W'(1));
  assign stream_room = (OUT_CNT_W'(out_count) + OUT_CNT_W'(q1_valid_r)) < OUT_CNT_W'(OUT_DEPTH);
  assign stream_read  = stream_valid && stream_room
                        && !(i_rsp_valid && (rsp_line[BANK_W-1:0] == stream_line[BANK_W-1:0]));
  assign o_free_valid = stream_read && stream_last;
  assign o_free_entry = stream_head;

  always_comb begin
    last_strb = '0;
    for (int w = 0; w < LANES; w++) begin
      if ((i_k_words == '0) || (w < int'(i_k_words))) begin
        last_strb[w*4+:4] = 4'hF;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      beat_r     <= '0;
      q1_valid_r <= 1'b0;
    end else begin
      q1_valid_r <= stream_read;
      if (stream_read) begin
        beat_r <= stream_last ? '0 : beat_r + LPR_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stream_read) begin
      q1_bank_r <= stream_line[BANK_W-1:0];
      q1_last_r <= stream_last;
      q1_strb_r <= stream_last ? last_strb : '1;
    end
  end

  always_comb begin
    out_push      = '0;
    out_push.data = ram_rdata[q1_bank_r];
    out_push.strb = q1_strb_r;
    out_push.last = q1_last_r;
  end

  dsk_fifo #(
      .WIDTH(WDAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(q1_valid_r),
      .o_push_ready(out_push_ready),
      .i_push_data (out_push),
      .o_pop_valid (o_wr_dat_valid),
      .i_pop_ready (i_wr_dat_ready),
      .o_pop_data  (out_data),
      .o_count     (out_count)
  );

  assign o_wr_dat = dsk_wdat_t'(out_data);

`ifndef SYNTHESIS
  initial begin
    assert ((MERGE_LINES == (1 << MLINE_W)) && (ENTRIES == (1 << ENT_W))
            && (BANKS == (1 << BANK_W)) && (BANKS <= MERGE_LINES))
    else $error("dsk_wb_buf sizes must be powers of two");
  end
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (p_valid_r[ADD_LAT] && p_last_r[ADD_LAT]) |-> done_push_ready);
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    q1_valid_r |-> out_push_ready);
  a_entry_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) 32'(done_count) <= ENTRIES);
  a_stream_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    32'(stream_count) <= STREAM_DEPTH);
`endif

endmodule
