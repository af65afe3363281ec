// =============================================================================
// dsk_freelist.sv : bitmap allocator of N identifiers
// =============================================================================

module dsk_freelist #(
  parameter int unsigned N = 64,
  localparam int unsigned ID_W = (N > 1) ? $clog2(N) : 1,
  localparam int unsigned CNT_W = $clog2(N + 1)
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  output logic             o_avail,
  output logic [ID_W-1:0]  o_id,
  input  logic             i_take,
  input  logic             i_free,
  input  logic [ID_W-1:0]  i_free_id,
  output logic [CNT_W-1:0] o_used
);

  logic [N-1:0]     busy_r;
  logic [CNT_W-1:0] used_r;
  logic             take;

  // lowest free identifier
  always_comb begin
    o_id = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (!busy_r[i]) begin
        o_id = ID_W'(i);
      end
    end
  end

  assign o_avail = !(&busy_r);
  assign take    = i_take && o_avail;
  assign o_used  = used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      used_r <= '0;
    end else begin
      if (i_free) begin
        busy_r[i_free_id] <= 1'b0;
      end
      if (take) begin
        busy_r[o_id] <= 1'b1;
      end
      used_r <= used_r + CNT_W'(take) - CNT_W'(i_free);
    end
  end

`ifndef SYNTHESIS
  a_free_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free |-> busy_r[i_free_id]);
  a_take_avail : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> o_avail);
  a_no_same : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && i_free) |-> (o_id != i_free_id));
`endif

endmodule
