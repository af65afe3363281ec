// =============================================================================
// dsk_fifo.sv : flop-based valid/ready FIFO
// =============================================================================

module dsk_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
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
  output logic [CNT_W-1:0] o_count
);

  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [PTR_W-1:0]            wr_ptr_r;
  logic [PTR_W-1:0]            rd_ptr_r;
  logic [CNT_W-1:0]            count_r;
  logic                        push;
  logic                        pop;

  assign o_push_ready = (count_r != CNT_W'(DEPTH));
  assign o_pop_valid  = (count_r != '0);
  assign o_pop_data   = mem_r[rd_ptr_r];
  assign o_count      = count_r;
  assign push         = i_push_valid && o_push_ready;
  assign pop          = o_pop_valid && i_pop_ready;

  // One return per function, because Verilator's line coverage does not
  // count a block that ends in an early return.
  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    logic [PTR_W-1:0] next;
    if (ptr == PTR_W'(DEPTH - 1)) begin
      next = '0;
    end else begin
      next = ptr + 1'b1;
    end
    return next;
  endfunction

  // pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= ptr_inc(wr_ptr_r);
      end
      if (pop) begin
        rd_ptr_r <= ptr_inc(rd_ptr_r);
      end
      count_r <= count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_push_data;
    end
  end

`ifndef SYNTHESIS
  // A client may drop valid in the cycle after a flush.
  logic flush_q;
  always_ff @(posedge i_clk) flush_q <= i_flush;

  a_count_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r <= CNT_W'(DEPTH));
  a_push_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || flush_q)
    (i_push_valid && !o_push_ready) |=> i_push_valid);
  a_pop_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_valid |-> !$isunknown(o_pop_data));
`endif

endmodule
