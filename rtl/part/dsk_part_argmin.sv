// =============================================================================
// dsk_part_argmin.sv : least-load comparator tree over clusters
// =============================================================================

module dsk_part_argmin #(
    parameter  int unsigned N      = 8,
    parameter  int unsigned LOAD_W = 12,
    localparam int unsigned IDX_W  = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned LEAVES = 1 << IDX_W,
    localparam int unsigned LEVELS = IDX_W
) (
    input  logic [    N-1:0][LOAD_W-1:0] i_load,
    input  logic [    N-1:0]             i_mask,
    output logic                         o_valid,
    output logic [IDX_W-1:0]             o_index
);

  // Node n of level l covers leaves n x 2^l to (n + 1) x 2^l - 1. A tie
  // keeps the left node, so equal loads go to the lowest index.
  logic [LEVELS:0][LEAVES-1:0]             node_valid;
  logic [LEVELS:0][LEAVES-1:0][ IDX_W-1:0] node_index;
  // The root load and the unused upper nodes of each level are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEVELS:0][LEAVES-1:0][LOAD_W-1:0] node_load;
  /* verilator lint_on UNUSEDSIGNAL */

  // leaves, then one comparator level at a time
  always_comb begin
    node_valid = '0;
    node_index = '0;
    node_load  = '0;
    for (int c = 0; c < int'(N); c++) begin
      node_valid[0][c] = i_mask[c];
      node_index[0][c] = IDX_W'(c);
      node_load[0][c]  = i_load[c];
    end
    for (int l = 0; l < int'(LEVELS); l++) begin
      for (int n = 0; n < int'(LEAVES >> (l + 1)); n++) begin
        if (node_valid[l][2*n] && (!node_valid[l][2*n+1]
                                   || node_load[l][2*n] <= node_load[l][2*n+1])) begin
          node_valid[l+1][n] = 1'b1;
          node_index[l+1][n] = node_index[l][2*n];
          node_load[l+1][n]  = node_load[l][2*n];
        end else begin
          node_valid[l+1][n] = node_valid[l][2*n+1];
          node_index[l+1][n] = node_index[l][2*n+1];
          node_load[l+1][n]  = node_load[l][2*n+1];
        end
      end
    end
  end

  assign o_valid = node_valid[LEVELS][0];
  assign o_index = node_index[LEVELS][0];

`ifndef SYNTHESIS
  always_comb begin
    a_valid_mask : assert final (o_valid == (|i_mask));
  end
`endif

endmodule
