// =============================================================================
// dsk_arb_rr.sv : round-robin arbiter with one-hot grant
// =============================================================================

module dsk_arb_rr #(
  parameter int unsigned N = 4,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [N-1:0]     i_req,
  input  logic             i_advance,
  output logic [N-1:0]     o_grant,
  output logic [IDX_W-1:0] o_index,
  output logic             o_valid
);

  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick;

  assign masked_req = i_req & mask_r;
  assign o_valid    = |i_req;

  // lowest masked request, else lowest request
  always_comb begin
    pick    = '0;
    o_index = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (i_req[i]) begin
        pick    = N'(1) << i;
        o_index = IDX_W'(i);
      end
    end
    for (int i = N - 1; i >= 0; i--) begin
      if (masked_req[i]) begin
        pick    = N'(1) << i;
        o_index = IDX_W'(i);
      end
    end
  end

  assign o_grant = pick;

  // priority moves past the last grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && o_valid) begin
      mask_r <= ~((pick << 1) - N'(1)) & ~pick;
    end
  end

`ifndef SYNTHESIS
  a_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_grant));
  a_grant_req : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_grant & ~i_req) == '0);
`endif

endmodule
