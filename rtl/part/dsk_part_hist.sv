// =============================================================================
// dsk_part_hist.sv : segmented label histogram of one run group
// =============================================================================

module dsk_part_hist
  import dsk_pkg::*;
  import dsk_part_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    localparam int unsigned CLI_W      = $clog2(N_CLUSTERS)
) (
    input logic i_clk,
    input logic i_clear,
    input logic i_advance,

    input logic [N_CLUSTERS-1:0]            i_valid,
    input logic [N_CLUSTERS-1:0][ ID_W-1:0] i_vertex,
    input logic [N_CLUSTERS-1:0]            i_label_valid,
    input logic [N_CLUSTERS-1:0][CLI_W-1:0] i_label,

    // per lane: counts of its vertex's entries up to and including the lane
    output logic [N_CLUSTERS-1:0][N_CLUSTERS-1:0][CNT_W-1:0] o_hist,
    output logic [N_CLUSTERS-1:0][     CNT_W-1:0]            o_degree
);

  localparam int unsigned N = N_CLUSTERS;

  // The vertex open at the end of the previous group
  logic                        carry_valid_r;
  logic [ ID_W-1:0]            carry_vertex_r;
  logic [    N-1:0][CNT_W-1:0] carry_hist_r;
  logic [CNT_W-1:0]            carry_degree_r;

  // Lane l counts the lanes up to it that hold its vertex, per label, with
  // one-hot vectors summed by trees instead of a chain of increments.
  logic [    N-1:0][    N-1:0] same;

  always_comb begin
    for (int l = 0; l < int'(N); l++) begin
      for (int q = 0; q < int'(N); q++) begin
        same[l][q] = (q <= l) && i_valid[q] && (i_vertex[q] == i_vertex[l]);
      end
    end
  end

  always_comb begin
    for (int l = 0; l < int'(N); l++) begin
      logic from_carry;
      from_carry  = carry_valid_r && (carry_vertex_r == i_vertex[l]);
      o_degree[l] = (from_carry ? carry_degree_r : '0) + CNT_W'(count_ones(TREE_N'(same[l])));
      for (int j = 0; j < int'(N); j++) begin
        logic [N-1:0] with_label;
        for (int q = 0; q < int'(N); q++) begin
          with_label[q] = same[l][q] && i_label_valid[q] && (32'(i_label[q]) == j);
        end
        o_hist[l][j] = (from_carry ? carry_hist_r[j] : '0) +
            CNT_W'(count_ones(TREE_N'(with_label)));
      end
    end
  end

  // the last valid lane of the group carries on
  logic [CLI_W-1:0] tail;

  always_comb begin
    tail = '0;
    for (int l = 0; l < int'(N); l++) begin
      if (i_valid[l]) begin
        tail = CLI_W'(l);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      carry_valid_r <= 1'b0;
    end else if (i_advance && (i_valid != '0)) begin
      carry_valid_r  <= 1'b1;
      carry_vertex_r <= i_vertex[tail];
      carry_hist_r   <= o_hist[tail];
      carry_degree_r <= o_degree[tail];
    end
  end

endmodule
