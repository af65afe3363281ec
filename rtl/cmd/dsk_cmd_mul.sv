// =============================================================================
// dsk_cmd_mul.sv : sequential 64 x 64 multiplier for job decode
// =============================================================================

module dsk_cmd_mul #(
    localparam int unsigned OP_W    = 64,
    localparam int unsigned COUNT_W = 7
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_start,
    input  logic [  OP_W-1:0] i_a,
    input  logic [  OP_W-1:0] i_b,
    output logic              o_busy,
    output logic              o_done,
    output logic [2*OP_W-1:0] o_product
);

  logic               busy_r;
  logic               done_r;
  logic [COUNT_W-1:0] count_r;
  logic [   OP_W-1:0] a_r;
  logic [   OP_W-1:0] high_r;
  logic [   OP_W-1:0] low_r;
  logic [     OP_W:0] sum;

  // one multiplier bit per cycle, low bits shift out of the product
  assign sum = {1'b0, high_r} + (low_r[0] ? {1'b0, a_r} : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      count_r <= '0;
    end else begin
      done_r <= busy_r && (count_r == COUNT_W'(1));
      if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= COUNT_W'(OP_W);
      end else if (busy_r) begin
        count_r <= count_r - 1'b1;
        if (count_r == COUNT_W'(1)) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      a_r    <= i_a;
      high_r <= '0;
      low_r  <= i_b;
    end else if (busy_r) begin
      high_r <= sum[OP_W:1];
      low_r  <= {sum[0], low_r[OP_W-1:1]};
    end
  end

  assign o_busy    = busy_r;
  assign o_done    = done_r;
  assign o_product = {high_r, low_r};

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_done_after_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> !busy_r);
`endif

endmodule
