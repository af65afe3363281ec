// =============================================================================
// dsk_axi_wbuf.sv : RAM-backed write data buffer, one beat per cycle
// =============================================================================

module dsk_axi_wbuf #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned OUT_LIMIT = 3
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_push_valid,
    output logic             o_push_ready,
    input  logic [WIDTH-1:0] i_push_data,
    output logic             o_pop_valid,
    input  logic             i_pop_ready,
    output logic [WIDTH-1:0] o_pop_data,
    output logic             o_empty
);

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] ram_count_r;
  logic             read_pending_r;
  logic [      2:0] out_count;
  logic [WIDTH-1:0] ram_rdata;
  logic             push;
  logic             read_issue;
  logic             out_push_ready;

  assign o_push_ready = i_rst_n && (ram_count_r != CNT_W'(DEPTH));
  assign push         = i_push_valid && o_push_ready;

  // The output stage holds up to three lines so a read can be issued in every cycle of
  // a steady pop stream despite the one-cycle RAM latency.
  assign read_issue   = (ram_count_r != '0) && ((32'(out_count) + 32'(read_pending_r)) < OUT_LIMIT);
  assign o_empty      = (ram_count_r == '0) && !read_pending_r && (out_count == '0);

  // storage
  dsk_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (read_issue),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata),
      .i_we   (push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_push_data)
  );

  // pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      ram_count_r    <= '0;
      read_pending_r <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (read_issue) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      ram_count_r    <= ram_count_r + CNT_W'(push) - CNT_W'(read_issue);
      read_pending_r <= read_issue;
    end
  end

  // output stage
  dsk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(4)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(read_pending_r),
      .o_push_ready(out_push_ready),
      .i_push_data (ram_rdata),
      .o_pop_valid (o_pop_valid),
      .i_pop_ready (i_pop_ready),
      .o_pop_data  (o_pop_data),
      .o_count     (out_count)
  );

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $error("dsk_axi_wbuf depth must be a power of two");
  end
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    read_pending_r |-> out_push_ready);
  // A client is flushed with the buffer and may drop valid after the flush.
  logic flush_q;
  always_ff @(posedge i_clk) flush_q <= i_flush;
  a_push_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || flush_q)
    (i_push_valid && !o_push_ready) |=> (i_push_valid || i_flush));
`endif

endmodule
