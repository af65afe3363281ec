// =============================================================================
// dsk_part_refine.sv : single-vertex move refinement
// =============================================================================

module dsk_part_refine
  import dsk_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned WINDOW_NNZ = 2048,
    localparam int unsigned CL_IDX_W   = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1,
    localparam int unsigned WIN_IDX_W  = $clog2(WINDOW_NNZ),
    localparam int unsigned ROOM_W     = SLOT_W + 1,
    localparam int unsigned CAP_W      = 20
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // phase
    input  logic        i_clear,
    input  logic        i_enter,
    input  logic        i_active,
    output logic        o_done,
    output logic [15:0] o_moves,

    // window constants, registers and cluster state
    input logic [     CNT_W-1:0]             i_nrows,
    input logic [     CNT_W-1:0]             i_nkeys,
    input logic [     CAP_W-1:0]             i_capload,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_room,
    input logic [          16:0]             i_edge_weight,
    input logic [          15:0]             i_lambda_bal,
    input logic [          15:0]             i_move_cost,
    input logic [          15:0]             i_budget,
    input logic                              i_yield_en,
    input logic                              i_compute_waiting,
    input logic                              i_deadline,
    input logic [N_CLUSTERS-1:0][ CNT_W-1:0] i_load,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_used,

    // walker and lookups
    input logic                 i_e2_valid,
    input logic                 i_e2_row,
    input logic                 i_e2_end,
    input logic [WIN_IDX_W-1:0] i_row_head,
    input logic [    CNT_W-1:0] i_row_degree,
    input logic                 i_row_carried,
    input logic                 i_row_aff_valid,
    input logic [ CL_IDX_W-1:0] i_row_aff,
    input logic [WIN_IDX_W-1:0] i_key_head,
    input logic                 i_home_valid,
    input logic [ CL_IDX_W-1:0] i_home_cluster,
    input logic                 i_plc_valid,
    input logic [ CL_IDX_W-1:0] i_plc_cluster,

    // requests
    output logic                 o_row_rd_en,
    output logic                 o_key_rd_en,
    output logic [WIN_IDX_W-1:0] o_rd_index,
    output logic                 o_walk_start,
    output logic                 o_walk_start_row,
    output logic [WIN_IDX_W-1:0] o_walk_start_ptr,
    output logic                 o_walk_kill,

    // row and key moves
    output logic                o_place_we,
    output logic [CL_IDX_W-1:0] o_place_to,
    output logic [CL_IDX_W-1:0] o_place_from,
    output logic [   CNT_W-1:0] o_place_degree,
    output logic                o_place_carried,
    output logic                o_place_aff_valid,
    output logic [CL_IDX_W-1:0] o_place_aff,
    output logic                o_home_set,
    output logic [CL_IDX_W-1:0] o_home_cluster
);

  typedef enum logic [2:0] {
    RF_ISSUE,
    RF_INFO,
    RF_WALK,
    RF_GAIN,
    RF_DECIDE,
    RF_COMMIT
  } refine_e;

  refine_e                             refine_r;
  logic                                rf_keys_r;
  logic    [     CNT_W-1:0]            rf_index_r;
  logic                                rf_moved_r;
  logic    [          15:0]            rf_cycles_r;
  logic                                rf_stop;
  logic                                rf_stop_timed;
  logic    [N_CLUSTERS-1:0][CNT_W-1:0] hist_r;
  logic    [  CL_IDX_W-1:0]            rf_source_r;
  logic                                rf_source_valid_r;
  logic    [     CNT_W-1:0]            rf_degree_r;
  logic                                rf_carried_r;
  logic                                rf_aff_valid_r;
  logic    [  CL_IDX_W-1:0]            rf_aff_r;
  logic                                gain_start;
  logic                                gain_valid;
  logic                                gain_move;
  logic    [  CL_IDX_W-1:0]            gain_target;
  logic    [  CL_IDX_W-1:0]            key_best_r;
  logic    [     CNT_W-1:0]            key_best_count_r;
  logic                                rf_last_vertex;
  logic                                rf_commit_move;
  logic                                rf_hist_add;
  logic    [  CL_IDX_W-1:0]            rf_hist_index;

  // A YIELD stop ends the pass but does not hold back a move decided in the
  // same cycle, which keeps the late compute_waiting input out of the
  // placement writes.
  assign rf_stop_timed = i_active && (i_deadline || (rf_cycles_r >= i_budget));
  assign rf_stop = rf_stop_timed || (i_active && i_yield_en && i_compute_waiting);
  assign rf_last_vertex = rf_keys_r ? ((rf_index_r + 1'b1) == i_nkeys)
                                    : ((rf_index_r + 1'b1) == i_nrows);

  // ---------------------------------------------------------------------------
  // Histogram and gains
  // ---------------------------------------------------------------------------
  always_comb begin
    rf_hist_add   = 1'b0;
    rf_hist_index = '0;
    if (i_active && (refine_r == RF_WALK) && i_e2_valid) begin
      if (i_e2_row) begin
        rf_hist_add   = i_home_valid;
        rf_hist_index = i_home_cluster;
      end else begin
        rf_hist_add   = i_plc_valid;
        rf_hist_index = i_plc_cluster;
      end
    end
  end

  // The histogram takes the last entry in RF_WALK, so the gains start after it.
  assign gain_start = i_active && (refine_r == RF_GAIN) && !rf_keys_r && !rf_stop;

  dsk_part_gain #(
      .N_CLUSTERS(N_CLUSTERS)
  ) u_gain (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_valid      (gain_start),
      .i_hist       (hist_r),
      .i_source     (rf_source_r),
      .i_degree     (rf_degree_r),
      .i_aff_valid  (rf_aff_valid_r),
      .i_aff        (rf_aff_r),
      .i_carried    (rf_carried_r),
      .i_load       (i_load),
      .i_used       (i_used),
      .i_room       (i_room),
      .i_capload    (i_capload),
      .i_edge_weight(i_edge_weight),
      .i_lambda_bal (i_lambda_bal),
      .i_move_cost  (i_move_cost),
      .o_valid      (gain_valid),
      .o_move       (gain_move),
      .o_target     (gain_target)
  );

  // key target: largest count, lowest index on a tie
  logic [N_CLUSTERS-1:0][CNT_W-1:0] hist_inverted;
  logic [  CL_IDX_W-1:0]            key_pick;
  logic [     CNT_W-1:0]            key_pick_count;
  // Every cluster is a candidate, so the tree always finds one.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             key_pick_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // The least inverted count is the largest count, and the tree keeps the
  // lower index on a tie.
  always_comb begin
    for (int j = 0; j < int'(N_CLUSTERS); j++) begin
      hist_inverted[j] = ~hist_r[j];
    end
  end

  dsk_part_argmin #(
      .N     (N_CLUSTERS),
      .LOAD_W(CNT_W)
  ) u_key_argmax (
      .i_load (hist_inverted),
      .i_mask ('1),
      .o_valid(key_pick_valid),
      .o_index(key_pick)
  );

  assign key_pick_count = hist_r[key_pick];

  assign rf_commit_move = i_active && (refine_r == RF_COMMIT) && !rf_stop_timed
                          && (rf_keys_r ? ((i_edge_weight != '0)
                                           && (!rf_source_valid_r
                                               || (key_best_count_r > hist_r[rf_source_r])))
                                        : gain_move);

  // ---------------------------------------------------------------------------
  // Reads and walker
  // ---------------------------------------------------------------------------
  assign o_row_rd_en = i_active && (refine_r == RF_ISSUE) && !rf_stop && !rf_keys_r;
  assign o_key_rd_en = i_active && (refine_r == RF_ISSUE) && !rf_stop && rf_keys_r;
  assign o_rd_index = WIN_IDX_W'(rf_index_r);

  always_comb begin
    o_walk_start     = 1'b0;
    o_walk_start_row = 1'b1;
    o_walk_start_ptr = '0;
    o_walk_kill      = 1'b0;
    if (rf_stop) begin
      o_walk_kill = 1'b1;
    end else if (i_active && (refine_r == RF_INFO)) begin
      o_walk_start     = 1'b1;
      o_walk_start_row = !rf_keys_r;
      o_walk_start_ptr = rf_keys_r ? i_key_head : i_row_head;
    end
  end

  // ---------------------------------------------------------------------------
  // Moves
  // ---------------------------------------------------------------------------
  assign o_place_we = rf_commit_move && !rf_keys_r;
  assign o_place_to = gain_target;
  assign o_place_from = rf_source_r;
  assign o_place_degree = rf_degree_r;
  assign o_place_carried = rf_carried_r;
  assign o_place_aff_valid = rf_aff_valid_r;
  assign o_place_aff = rf_aff_r;
  assign o_home_set = rf_commit_move && rf_keys_r;
  assign o_home_cluster = key_best_r;

  assign o_done = rf_stop || (i_active && (refine_r == RF_COMMIT) && rf_last_vertex && rf_keys_r
                              && !rf_moved_r && !rf_commit_move);

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      refine_r          <= RF_ISSUE;
      rf_keys_r         <= 1'b0;
      rf_index_r        <= '0;
      rf_moved_r        <= 1'b0;
      rf_cycles_r       <= '0;
      rf_source_valid_r <= 1'b0;
      hist_r            <= '0;
      o_moves           <= '0;
    end else if (i_clear) begin
      o_moves <= '0;
    end else if (i_enter) begin
      refine_r    <= RF_ISSUE;
      rf_keys_r   <= 1'b0;
      rf_index_r  <= '0;
      rf_moved_r  <= 1'b0;
      rf_cycles_r <= '0;
    end else if (i_active) begin
      if (rf_cycles_r != '1) begin
        rf_cycles_r <= rf_cycles_r + 1'b1;
      end
      if (rf_commit_move) begin
        rf_moved_r <= 1'b1;
        o_moves    <= o_moves + 1'b1;
      end
      if (!rf_stop) begin
        unique case (refine_r)
          RF_ISSUE: refine_r <= RF_INFO;
          RF_INFO: begin
            refine_r <= RF_WALK;
            hist_r   <= '0;
            if (rf_keys_r) begin
              rf_source_valid_r <= i_home_valid;
              rf_source_r       <= i_home_cluster;
            end else begin
              rf_source_valid_r <= 1'b1;
              rf_source_r       <= i_plc_cluster;
              rf_degree_r       <= i_row_degree;
              rf_carried_r      <= i_row_carried;
              rf_aff_valid_r    <= i_row_aff_valid;
              rf_aff_r          <= i_row_aff;
            end
          end
          RF_WALK: begin
            if (rf_hist_add) begin
              hist_r[rf_hist_index] <= hist_r[rf_hist_index] + 1'b1;
            end
            if (i_e2_valid && i_e2_end) begin
              refine_r <= RF_GAIN;
            end
          end
          RF_GAIN:  refine_r <= RF_DECIDE;
          RF_DECIDE: begin
            if (rf_keys_r) begin
              refine_r         <= RF_COMMIT;
              key_best_r       <= key_pick;
              key_best_count_r <= key_pick_count;
            end else if (gain_valid) begin
              refine_r <= RF_COMMIT;
            end
          end
          RF_COMMIT: begin
            refine_r <= RF_ISSUE;
            if (rf_last_vertex) begin
              rf_index_r <= '0;
              if (rf_keys_r) begin
                rf_keys_r  <= 1'b0;
                rf_moved_r <= 1'b0;
              end else begin
                rf_keys_r <= 1'b1;
              end
            end else begin
              rf_index_r <= rf_index_r + 1'b1;
            end
          end
          default:  refine_r <= RF_ISSUE;
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  a_move_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_place_we |-> (gain_target != rf_source_r));
`endif

endmodule
