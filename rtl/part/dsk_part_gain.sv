// =============================================================================
// dsk_part_gain.sv : row move gains and best target
// =============================================================================

module dsk_part_gain
  import dsk_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    localparam int unsigned CL_IDX_W   = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1,
    localparam int unsigned ROOM_W     = SLOT_W + 1,
    localparam int unsigned CAP_W      = 20,
    localparam int unsigned EFF_W      = 45
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // row under evaluation, held until o_valid
    input logic                             i_valid,
    input logic [N_CLUSTERS-1:0][CNT_W-1:0] i_hist,
    input logic [  CL_IDX_W-1:0]            i_source,
    input logic [     CNT_W-1:0]            i_degree,
    input logic                             i_aff_valid,
    input logic [  CL_IDX_W-1:0]            i_aff,
    input logic                             i_carried,

    // cluster state, stable during an evaluation
    input logic [N_CLUSTERS-1:0][ CNT_W-1:0] i_load,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_used,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_room,
    input logic [     CAP_W-1:0]             i_capload,

    // weights, unsigned 8.8
    input logic [16:0] i_edge_weight,
    input logic [15:0] i_lambda_bal,
    input logic [15:0] i_move_cost,

    output logic                o_valid,
    output logic                o_move,
    output logic [CL_IDX_W-1:0] o_target
);

  localparam int unsigned GROUP = (N_CLUSTERS < 4) ? N_CLUSTERS : 4;
  localparam int unsigned N_GROUPS = N_CLUSTERS / GROUP;

  typedef logic signed [EFF_W-1:0] eff_t;

  // ---------------------------------------------------------------------------
  // Stage 1: differences, feasibility, cost sign
  // ---------------------------------------------------------------------------
  logic                               s1_valid_r;
  logic        [N_CLUSTERS-1:0]       s1_feasible_r;
  logic signed [N_CLUSTERS-1:0][13:0] s1_hist_diff_r;
  logic signed [N_CLUSTERS-1:0][14:0] s1_load_diff_r;
  logic signed [N_CLUSTERS-1:0][ 1:0] s1_cost_sign_r;
  logic        [          28:0]       s1_bal_scale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < int'(N_CLUSTERS); j++) begin
      logic use_room;
      logic away_new;
      logic away_old;
      use_room = !(i_carried && i_aff_valid && (i_aff == CL_IDX_W'(j)));
      s1_feasible_r[j] <= (CL_IDX_W'(j) != i_source)
                          && ((32'(i_used[j]) + 32'(use_room)) <= 32'(i_room[j]))
                          && ((32'(i_load[j]) + 32'(i_degree)) <= 32'(i_capload));
      s1_hist_diff_r[j] <= $signed({2'b0, i_hist[j]}) - $signed({2'b0, i_hist[i_source]});
      s1_load_diff_r[j] <= $signed(
          {3'b0, i_load[j]}
      ) - $signed(
          {3'b0, i_load[i_source]}
      ) + $signed(
          {3'b0, i_degree}
      );
      away_new = (i_aff != CL_IDX_W'(j));
      away_old = (i_aff != i_source);
      s1_cost_sign_r[j] <= i_aff_valid ? ($signed(
          {1'b0, away_new}
      ) - $signed(
          {1'b0, away_old}
      )) : 2'sd0;
    end
    s1_bal_scale_r <= 29'(i_lambda_bal) * 29'(i_degree);
  end

  // ---------------------------------------------------------------------------
  // Stage 2: products
  // ---------------------------------------------------------------------------
  logic                              s2_valid_r;
  logic        [N_CLUSTERS-1:0]      s2_feasible_r;
  eff_t        [N_CLUSTERS-1:0]      s2_edge_r;
  eff_t        [N_CLUSTERS-1:0]      s2_bal_r;
  logic signed [N_CLUSTERS-1:0][1:0] s2_cost_sign_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_feasible_r  <= s1_feasible_r;
    s2_cost_sign_r <= s1_cost_sign_r;
    // Products at their own operand widths, so neither multiplier is built
    // at the full gain width.
    for (int j = 0; j < int'(N_CLUSTERS); j++) begin
      logic signed [17:0] edge_weight;
      logic signed [29:0] bal_scale;
      logic signed [31:0] edge_product;
      logic signed [44:0] bal_product;
      edge_weight  = $signed({1'b0, i_edge_weight});
      bal_scale    = $signed({1'b0, s1_bal_scale_r});
      edge_product = edge_weight * $signed(s1_hist_diff_r[j]);
      bal_product  = bal_scale * $signed(s1_load_diff_r[j]);
      s2_edge_r[j] <= eff_t'(edge_product);
      s2_bal_r[j]  <= eff_t'(bal_product);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: effective gain
  // ---------------------------------------------------------------------------
  logic                  s3_valid_r;
  logic [N_CLUSTERS-1:0] s3_feasible_r;
  eff_t [N_CLUSTERS-1:0] s3_eff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_feasible_r <= s2_feasible_r;
    for (int j = 0; j < int'(N_CLUSTERS); j++) begin
      eff_t cost;
      unique case (s2_cost_sign_r[j])
        2'sd1:   cost = eff_t'({1'b0, i_move_cost});
        -2'sd1:  cost = -eff_t'({1'b0, i_move_cost});
        default: cost = '0;
      endcase
      s3_eff_r[j] <= s2_edge_r[j] - (s2_bal_r[j] <<< 1) - cost;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: best of each group of four
  // ---------------------------------------------------------------------------
  logic                              s4_valid_r;
  logic [N_GROUPS-1:0]               s4_found_r;
  eff_t [N_GROUPS-1:0]               s4_eff_r;
  logic [N_GROUPS-1:0][CL_IDX_W-1:0] s4_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < int'(N_GROUPS); g++) begin
      logic                found;
      eff_t                best;
      logic [CL_IDX_W-1:0] index;
      found = 1'b0;
      best  = '0;
      index = '0;
      for (int m = 0; m < int'(GROUP); m++) begin
        int j;
        j = g * int'(GROUP) + m;
        if (s3_feasible_r[j] && (!found || (s3_eff_r[j] > best))) begin
          found = 1'b1;
          best  = s3_eff_r[j];
          index = CL_IDX_W'(j);
        end
      end
      s4_found_r[g] <= found;
      s4_eff_r[g]   <= best;
      s4_index_r[g] <= index;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: best over groups, move when above zero
  // ---------------------------------------------------------------------------
  logic                out_valid_r;
  logic                out_move_r;
  logic [CL_IDX_W-1:0] out_target_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic                found;
    eff_t                best;
    logic [CL_IDX_W-1:0] index;
    found = 1'b0;
    best  = '0;
    index = '0;
    for (int g = 0; g < int'(N_GROUPS); g++) begin
      if (s4_found_r[g] && (!found || (s4_eff_r[g] > best))) begin
        found = 1'b1;
        best  = s4_eff_r[g];
        index = s4_index_r[g];
      end
    end
    out_move_r   <= found && (best > 0);
    out_target_r <= index;
  end

  assign o_valid  = out_valid_r;
  assign o_move   = out_move_r;
  assign o_target = out_target_r;

`ifndef SYNTHESIS
  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(
      {s1_valid_r, s2_valid_r, s3_valid_r, s4_valid_r, out_valid_r}
  ));
  a_move_feasible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_valid && o_move) |-> (o_target != i_source));
`endif

endmodule
