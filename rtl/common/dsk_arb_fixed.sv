// =============================================================================
// dsk_arb_fixed.sv : fixed-priority arbiter, index 0 highest
// =============================================================================

module dsk_arb_fixed #(
  parameter int unsigned N = 4,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic [N-1:0]     i_req,
  output logic [N-1:0]     o_grant,
  output logic [IDX_W-1:0] o_index,
  output logic             o_valid
);

  always_comb begin
    o_grant = '0;
    o_index = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (i_req[i]) begin
        o_grant = N'(1) << i;
        o_index = IDX_W'(i);
      end
    end
  end

  assign o_valid = |i_req;

endmodule
