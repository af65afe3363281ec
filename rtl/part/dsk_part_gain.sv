// =============================================================================
// dsk_part_gain.sv : one lane's move decision, five stages
// =============================================================================

module dsk_part_gain
  import dsk_pkg::*;
  import dsk_part_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    localparam int unsigned CLI_W      = $clog2(N_CLUSTERS)
) (
    input logic i_clk,

    // settings of the pass
    input dsk_part_pass_e                              i_kind,
    input logic           [      EW_W-1:0]             i_ew,
    input logic           [          15:0]             i_lambda,
    input logic           [          15:0]             i_move_cost,
    input logic           [     CAP_W-1:0]             i_limit,
    input logic           [     CNT_W-1:0]             i_hub,
    input logic           [N_CLUSTERS-1:0][ROOM_W-1:0] i_room,

    // lagged cluster state
    input logic [N_CLUSTERS-1:0][LOAD_W-1:0] i_load,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_used,

    // vertex whose entries ended in this group
    input logic                                        i_end,
    input logic            [N_CLUSTERS-1:0][CNT_W-1:0] i_hist,
    input logic            [     CNT_W-1:0]            i_degree,
    input dsk_part_place_t                             i_place,
    input dsk_part_home_t                              i_home,

    // decision, five cycles later, with the lagged L_t - L_i + D of its target,
    // its lagged eff (count gain in a key pass) and the rise of the lead that
    // eff pays for
    output logic                      o_cand,
    output logic        [  CLI_W-1:0] o_target,
    output logic signed [DELTA_W-1:0] o_delta,
    output logic signed [  EFF_W-1:0] o_eff,
    output logic        [SLACK_W-1:0] o_slack
);

  localparam int unsigned N = N_CLUSTERS;
  localparam int unsigned SHIFT_W = $clog2(LBD_W + 2);

  logic row_kind;
  logic refine;

  assign row_kind = (i_kind == PASS_SEED_ROW) || (i_kind == PASS_REF_ROW);
  assign refine   = (i_kind == PASS_REF_ROW) || (i_kind == PASS_REF_KEY);

  // ---------------------------------------------------------------------------
  // Stage A: differences, fit and move-cost sign against the lagged state
  // ---------------------------------------------------------------------------
  logic        [     N-1:0]              fit;
  logic        [     N-1:0]              cost_plus;
  logic        [     N-1:0]              cost_minus;
  logic signed [     N-1:0][HDIFF_W-1:0] hdiff;
  logic signed [     N-1:0][DELTA_W-1:0] delta;
  logic        [ CNT_W-1:0]              hist_own;
  logic        [LOAD_W-1:0]              load_own;

  logic                                  a_end_r;
  logic                                  a_row_r;
  logic                                  a_refine_r;
  logic                                  a_key_ok_r;
  logic        [     N-1:0]              a_fit_r;
  logic        [     N-1:0]              a_plus_r;
  logic        [     N-1:0]              a_minus_r;
  logic signed [     N-1:0][HDIFF_W-1:0] a_hdiff_r;
  logic signed [     N-1:0][DELTA_W-1:0] a_delta_r;
  logic        [     N-1:0][  CNT_W-1:0] a_hist_r;
  logic        [ LBD_W-1:0]              a_lbd_r;
  logic        [ CNT_W-1:0]              a_own_r;

  // A cluster is open while its load is below the limit and it has room.
  // A seed key pass homes keys on open clusters only, and takes a key
  // again when its home has closed. It weights the key's rows on each
  // cluster by the load left to the limit, so that keys spread to the
  // clusters that can still take their rows.
  logic        [     N-1:0]              open;
  logic                                  home_open;

  always_comb begin
    for (int j = 0; j < int'(N); j++) begin
      open[j] = (32'(i_load[j]) < 32'(i_limit)) && (32'(i_used[j]) < 32'(i_room[j]));
    end
    home_open = i_home.valid && open[CLI_W'(i_home.cluster)];
  end

  always_comb begin
    hist_own = '0;
    load_own = '0;
    if (row_kind && i_place.placed) begin
      hist_own = i_hist[CLI_W'(i_place.cluster)];
      load_own = i_load[CLI_W'(i_place.cluster)];
    end else if (!row_kind && i_home.valid) begin
      hist_own = i_hist[CLI_W'(i_home.cluster)];
    end
    for (int j = 0; j < int'(N); j++) begin
      logic use_room;
      logic fits;
      use_room = !(i_place.carried && (CLI_W'(i_place.aff) == CLI_W'(j)));
      fits = ((32'(i_used[j]) + 32'(use_room)) <= 32'(i_room[j]))
             && ((32'(i_load[j]) + 32'(i_degree)) <= 32'(i_limit));
      if (refine) begin
        fit[j] = fits && i_place.placed && (CLI_W'(i_place.cluster) != CLI_W'(j));
      end else begin
        fit[j] = fits && !i_place.placed && (i_hist[j] != '0);
      end
      if (!row_kind) begin
        fit[j] = refine || open[j];
      end
      cost_plus[j]  = 1'b0;
      cost_minus[j] = 1'b0;
      if (i_place.aff_valid) begin
        cost_plus[j]  = (CLI_W'(i_place.aff) != CLI_W'(j))
                        && (CLI_W'(i_place.aff) == CLI_W'(i_place.cluster));
        cost_minus[j] = (CLI_W'(i_place.aff) == CLI_W'(j))
                        && (CLI_W'(i_place.aff) != CLI_W'(i_place.cluster));
      end
      hdiff[j] = $signed({1'b0, i_hist[j]}) - $signed({1'b0, hist_own});
      if (!row_kind && !refine) begin
        delta[j] = $signed({2'b0, LOAD_W'(i_limit)}) - $signed({2'b0, i_load[j]});
      end else begin
        delta[j] = $signed({2'b0, i_load[j]}) - $signed({2'b0, load_own}) +
            $signed({2'b0, i_degree});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    a_end_r    <= i_end;
    a_row_r    <= row_kind;
    a_refine_r <= refine;
    a_fit_r    <= fit;
    a_plus_r   <= cost_plus;
    a_minus_r  <= cost_minus;
    a_hdiff_r  <= hdiff;
    a_delta_r  <= delta;
    a_hist_r   <= i_hist;
    a_lbd_r    <= LBD_W'(i_lambda * i_degree);
    a_own_r    <= hist_own;
    a_key_ok_r <= refine ? (i_ew != '0) : (!home_open && (i_degree <= i_hub));
  end

  // ---------------------------------------------------------------------------
  // Stage B: edge term and balance product
  // ---------------------------------------------------------------------------
  logic                                   b_end_r;
  logic                                   b_row_r;
  logic                                   b_refine_r;
  logic                                   b_key_ok_r;
  logic        [      N-1:0]              b_fit_r;
  logic        [      N-1:0]              b_plus_r;
  logic        [      N-1:0]              b_minus_r;
  logic signed [      N-1:0][  EWH_W-1:0] b_edge_r;
  logic signed [      N-1:0][  BAL_W-2:0] b_bal_r;
  logic signed [      N-1:0][DELTA_W-1:0] b_delta_r;
  logic        [      N-1:0][  CNT_W-1:0] b_hist_r;
  logic        [  CNT_W-1:0]              b_own_r;
  logic        [SHIFT_W-1:0]              b_shift_r;

  // least s with 2^s at or above 2 x LAMBDA_B x D
  logic        [SHIFT_W-1:0]              lead_shift;

  always_comb begin
    logic [LBD_W:0] twice_less_one;
    twice_less_one = {a_lbd_r, 1'b0} - 1'b1;
    lead_shift     = '0;
    if (a_lbd_r != '0) begin
      for (int b = 0; b <= int'(LBD_W); b++) begin
        if (twice_less_one[b]) begin
          lead_shift = SHIFT_W'(b + 1);
        end
      end
    end
  end

  // LAMBDA_B x D is formed once per vertex in stage A, so each target
  // takes one product for its balance term. A seed key pass uses the same
  // product for G_j x (limit - L_j).
  logic [N-1:0][LBD_W-1:0] factor;

  always_comb begin
    for (int j = 0; j < int'(N); j++) begin
      factor[j] = (!a_row_r && !a_refine_r) ? LBD_W'(a_hist_r[j]) : a_lbd_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_shift_r  <= lead_shift;
    b_end_r    <= a_end_r;
    b_row_r    <= a_row_r;
    b_refine_r <= a_refine_r;
    b_key_ok_r <= a_key_ok_r;
    b_fit_r    <= a_fit_r;
    b_plus_r   <= a_plus_r;
    b_minus_r  <= a_minus_r;
    b_hist_r   <= a_hist_r;
    b_own_r    <= a_own_r;
    b_delta_r  <= a_delta_r;
    for (int j = 0; j < int'(N); j++) begin
      b_edge_r[j] <= EWH_W'($signed({1'b0, i_ew}) * $signed(a_hdiff_r[j]));
      b_bal_r[j]  <= (BAL_W - 1)'($signed({1'b0, factor[j]}) * $signed(a_delta_r[j]));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: edge term less twice the balance term
  // ---------------------------------------------------------------------------
  logic                                   c_end_r;
  logic                                   c_row_r;
  logic                                   c_refine_r;
  logic                                   c_key_ok_r;
  logic        [      N-1:0]              c_fit_r;
  logic        [      N-1:0]              c_plus_r;
  logic        [      N-1:0]              c_minus_r;
  logic signed [      N-1:0][  EFF_W-1:0] c_part_r;
  logic signed [      N-1:0][DELTA_W-1:0] c_delta_r;
  logic        [      N-1:0][  CNT_W-1:0] c_hist_r;
  logic        [  CNT_W-1:0]              c_own_r;
  logic        [SHIFT_W-1:0]              c_shift_r;

  always_ff @(posedge i_clk) begin
    c_shift_r  <= b_shift_r;
    c_end_r    <= b_end_r;
    c_row_r    <= b_row_r;
    c_refine_r <= b_refine_r;
    c_key_ok_r <= b_key_ok_r;
    c_fit_r    <= b_fit_r;
    c_plus_r   <= b_plus_r;
    c_minus_r  <= b_minus_r;
    c_hist_r   <= b_hist_r;
    c_own_r    <= b_own_r;
    c_delta_r  <= b_delta_r;
    for (int j = 0; j < int'(N); j++) begin
      if (!b_row_r && !b_refine_r) begin
        c_part_r[j] <= EFF_W'($signed(b_bal_r[j]));
      end else begin
        c_part_r[j] <= EFF_W'($signed(b_edge_r[j])) - (EFF_W'($signed(b_bal_r[j])) <<< 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage E: effective gain, or the value that a seed level and a key pass
  // maximize
  // ---------------------------------------------------------------------------
  logic                                   e_end_r;
  logic                                   e_row_r;
  logic                                   e_refine_r;
  logic                                   e_key_ok_r;
  logic        [      N-1:0]              e_fit_r;
  logic signed [      N-1:0][  EFF_W-1:0] e_eff_r;
  logic        [  CNT_W-1:0]              e_own_r;
  logic signed [      N-1:0][DELTA_W-1:0] e_delta_r;
  logic        [SHIFT_W-1:0]              e_shift_r;

  always_ff @(posedge i_clk) begin
    e_shift_r  <= c_shift_r;
    e_end_r    <= c_end_r;
    e_row_r    <= c_row_r;
    e_refine_r <= c_refine_r;
    e_key_ok_r <= c_key_ok_r;
    e_fit_r    <= c_fit_r;
    e_own_r    <= c_own_r;
    e_delta_r  <= c_delta_r;
    for (int j = 0; j < int'(N); j++) begin
      if (c_row_r && c_refine_r) begin
        e_eff_r[j] <= c_part_r[j] - (c_plus_r[j] ? EFF_W'($signed({1'b0, i_move_cost})) : '0) +
            (c_minus_r[j] ? EFF_W'($signed({1'b0, i_move_cost})) : '0);
      end else if (!c_row_r && !c_refine_r) begin
        e_eff_r[j] <= c_part_r[j];
      end else begin
        e_eff_r[j] <= EFF_W'($signed({1'b0, c_hist_r[j]}));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage F: best target, lowest index on equal values
  // ---------------------------------------------------------------------------
  localparam int unsigned LEAVES = 1 << CLI_W;

  logic        [  CLI_W:0][LEAVES-1:0]            node_valid;
  logic        [  CLI_W:0][LEAVES-1:0][CLI_W-1:0] node_index;
  logic signed [  CLI_W:0][LEAVES-1:0][EFF_W-1:0] node_eff;
  logic                                           best_valid;
  logic        [CLI_W-1:0]                        best_index;
  logic signed [EFF_W-1:0]                        best_eff;
  logic                                           cand;

  always_comb begin
    node_valid = '0;
    node_index = '0;
    node_eff   = '0;
    for (int j = 0; j < int'(N); j++) begin
      node_valid[0][j] = e_fit_r[j];
      node_index[0][j] = CLI_W'(j);
      node_eff[0][j]   = e_eff_r[j];
    end
    for (int l = 0; l < int'(CLI_W); l++) begin
      for (int n = 0; n < int'(LEAVES >> (l + 1)); n++) begin
        if (node_valid[l][2*n] && (!node_valid[l][2*n+1] || ($signed(
                node_eff[l][2*n]
            ) >= $signed(
                node_eff[l][2*n+1]
            )))) begin
          node_valid[l+1][n] = 1'b1;
          node_index[l+1][n] = node_index[l][2*n];
          node_eff[l+1][n]   = node_eff[l][2*n];
        end else begin
          node_valid[l+1][n] = node_valid[l][2*n+1];
          node_index[l+1][n] = node_index[l][2*n+1];
          node_eff[l+1][n]   = node_eff[l][2*n+1];
        end
      end
    end
    best_valid = node_valid[CLI_W][0];
    best_index = node_index[CLI_W][0];
    best_eff   = node_eff[CLI_W][0];
    if (e_row_r) begin
      cand = e_end_r && best_valid && (best_eff > 0);
    end else if (e_refine_r) begin
      cand = e_end_r && e_key_ok_r && (best_eff > EFF_W'($signed({1'b0, e_own_r})));
    end else begin
      cand = e_end_r && e_key_ok_r && best_valid && (best_eff > 0);
    end
  end

  // The lead of a row move may rise above its lagged value by (eff - 1) >> s,
  // because the gain then stays above 0 (dsk_part_pass). The value saturates
  // above any lead that a window can reach.
  logic [SLACK_W-1:0] slack;

  always_comb begin
    logic signed [EFF_W-1:0] paid;
    paid  = (best_eff - EFF_W'(1)) >>> e_shift_r;
    slack = '0;
    if (e_row_r && e_refine_r && (best_eff > 0)) begin
      slack = (paid > EFF_W'(SLACK_MAX)) ? SLACK_W'(SLACK_MAX) : SLACK_W'(paid);
    end
  end

  always_ff @(posedge i_clk) begin
    o_cand   <= cand;
    o_target <= best_index;
    o_delta  <= e_delta_r[best_index];
    o_eff    <= e_row_r ? best_eff : (best_eff - EFF_W'($signed({1'b0, e_own_r})));
    o_slack  <= slack;
  end

endmodule
