// =============================================================================
// dsk_rowcache_fetch.sv : row fetch address pipeline
// =============================================================================

module dsk_rowcache_fetch
  import dsk_pkg::*;
  import dsk_rowcache_pkg::*;
#(
    parameter int unsigned MSHRS = 32
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_flush,
    input logic              i_stop,
    input logic [ADDR_W-1:0] i_b_base,
    input logic [ADDR_W-1:0] i_b_stride,
    input logic [ LPR_W-1:0] i_b_lines,

    input logic      i_fetch_valid,
    input rc_fetch_t i_fetch,

    output logic      o_rd_req_valid,
    input  logic      i_rd_req_ready,
    output dsk_mreq_t o_rd_req,

    output logic             o_perf_row_fetch,
    output logic [LPR_W-1:0] o_perf_line_fetch
);

  localparam int unsigned HALF_W = 16;

  // ---------------------------------------------------------------------------
  // Pending fetches
  // ---------------------------------------------------------------------------
  logic      queue_ready;
  logic      queue_valid;
  rc_fetch_t queue_head;
  logic      advance;
  logic      transfer;

  // the queue never fills, so its count is left open
  /* verilator lint_off PINCONNECTEMPTY */
  dsk_fifo #(
      .WIDTH($bits(rc_fetch_t)),
      .DEPTH(MSHRS)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_fetch_valid),
      .o_push_ready(queue_ready),
      .i_push_data (i_fetch),
      .o_pop_valid (queue_valid),
      .i_pop_ready (advance),
      .o_pop_data  (queue_head),
      .o_count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The whole pipeline moves together. Stop freezes it, and a request
  // already presented is still held until it is taken.
  assign transfer = o_rd_req_valid && i_rd_req_ready;
  assign advance  = !i_stop && (!o_rd_req_valid || i_rd_req_ready);

  // ---------------------------------------------------------------------------
  // Stage 1 : 16x16 partial products below bit 64
  // ---------------------------------------------------------------------------
  logic                 s1_valid_r;
  logic [RC_MSHR_W-1:0] s1_mshr_r;
  logic [2*HALF_W-1:0] p00_r, p01_r, p02_r, p10_r, p11_r, p20_r;
  logic [HALF_W-1:0] p03_r, p12_r, p21_r;
  logic [2:0][HALF_W-1:0] key_part;
  logic [3:0][HALF_W-1:0] stride_part;

  assign key_part    = queue_head.ckey;
  assign stride_part = i_b_stride;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r <= 1'b0;
    end else if (advance) begin
      s1_valid_r <= queue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s1_mshr_r <= queue_head.mshr;
      p00_r     <= key_part[0] * stride_part[0];
      p01_r     <= key_part[0] * stride_part[1];
      p02_r     <= key_part[0] * stride_part[2];
      p03_r     <= HALF_W'(key_part[0] * stride_part[3]);
      p10_r     <= key_part[1] * stride_part[0];
      p11_r     <= key_part[1] * stride_part[1];
      p12_r     <= HALF_W'(key_part[1] * stride_part[2]);
      p20_r     <= key_part[2] * stride_part[0];
      p21_r     <= HALF_W'(key_part[2] * stride_part[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2 : sums per 16-bit column
  // ---------------------------------------------------------------------------
  logic                 s2_valid_r;
  logic [RC_MSHR_W-1:0] s2_mshr_r;
  logic [         31:0] col0_r;
  logic [         32:0] col16_r;
  logic [         31:0] col32_r;
  logic [         15:0] col48_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s2_valid_r <= 1'b0;
    end else if (advance) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s2_mshr_r <= s1_mshr_r;
      col0_r    <= p00_r;
      col16_r   <= 33'(p01_r) + 33'(p10_r);
      col32_r   <= p02_r + p11_r + p20_r;
      col48_r   <= p03_r + p12_r + p21_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3 : low and high halves
  // ---------------------------------------------------------------------------
  logic                 s3_valid_r;
  logic [RC_MSHR_W-1:0] s3_mshr_r;
  logic [   ADDR_W-1:0] low_r;
  logic [   ADDR_W-1:0] high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s3_valid_r <= 1'b0;
    end else if (advance) begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s3_mshr_r <= s2_mshr_r;
      low_r     <= ADDR_W'(col0_r) + (ADDR_W'(col16_r) << 16);
      high_r    <= {col32_r + {col48_r, 16'd0}, 32'd0};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4 : product
  // ---------------------------------------------------------------------------
  logic                 s4_valid_r;
  logic [RC_MSHR_W-1:0] s4_mshr_r;
  logic [   ADDR_W-1:0] offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s4_valid_r <= 1'b0;
    end else if (advance) begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s4_mshr_r <= s3_mshr_r;
      offset_r  <= low_r + high_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5 : request register
  // ---------------------------------------------------------------------------
  logic      out_valid_r;
  dsk_mreq_t out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
    end else if (advance) begin
      out_valid_r <= s4_valid_r;
    end else if (transfer) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      out_r.addr <= i_b_base + offset_r;
      out_r.len  <= LEN_W'(i_b_lines - 1'b1);
      out_r.tag  <= TAG_W'(s4_mshr_r);
    end
  end

  assign o_rd_req_valid = out_valid_r;
  assign o_rd_req       = out_r;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic             perf_row_r;
  logic [LPR_W-1:0] perf_lines_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perf_row_r   <= 1'b0;
      perf_lines_r <= '0;
    end else begin
      perf_row_r   <= transfer;
      perf_lines_r <= transfer ? i_b_lines : '0;
    end
  end

  assign o_perf_row_fetch  = perf_row_r;
  assign o_perf_line_fetch = perf_lines_r;

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch_valid |-> queue_ready);
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_rd_req_valid && !i_rd_req_ready) |=> (o_rd_req_valid && $stable(
      o_rd_req
  )));
`endif

endmodule
