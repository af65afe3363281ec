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
    input logic [    CNT_W-1:0] i_key_degree,
    input logic                 i_home_valid,
    input logic [ CL_IDX_W-1:0] i_home_cluster,
    input logic                 i_plc_valid,
    input logic [ CL_IDX_W-1:0] i_plc_cluster,

    // requests
    output logic                 o_row_rd_en,
    output logic                 o_key_rd_en,
    output logic [WIN_IDX_W-1:0] o_rd_index,
    output logic [WIN_IDX_W-1:0] o_commit_index,
    output logic                 o_walk_start,
    output logic                 o_walk_start_row,
    output logic [WIN_IDX_W-1:0] o_walk_start_ptr,
    output logic [    CNT_W-1:0] o_walk_start_count,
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

  // The walk of a vertex overlaps the gain and commit of the one before.
  // Within a pass this is exact: a row walk reads only homes, which row
  // moves leave alone, a key walk reads only placements, which key moves
  // leave alone, and a gain starts no earlier than the cycle after the
  // previous commit, so it sees the loads after that move. Across a pass
  // boundary the next walk would read what the last move changes, so the
  // walk waits there for the commit.
  typedef enum logic [2:0] {
    W_ISSUE,
    W_INFO,
    W_WALK,
    W_READY,
    W_HOLD
  } walk_e;

  typedef enum logic [1:0] {
    D_IDLE,
    D_GAIN,
    D_DECIDE,
    D_COMMIT
  } decide_e;

  walk_e                               walk_r;
  decide_e                             decide_r;
  logic                                rf_moved_r;
  logic    [          15:0]            rf_cycles_r;
  logic                                rf_stop;
  logic                                rf_stop_timed;
  logic                                handoff;
  logic                                decide_free;

  // walk side
  logic                                w_keys_r;
  logic    [     CNT_W-1:0]            w_index_r;
  logic                                w_last;
  logic    [N_CLUSTERS-1:0][CNT_W-1:0] w_hist_r;
  logic    [  CL_IDX_W-1:0]            w_source_r;
  logic                                w_source_valid_r;
  logic    [     CNT_W-1:0]            w_degree_r;
  logic                                w_carried_r;
  logic                                w_aff_valid_r;
  logic    [  CL_IDX_W-1:0]            w_aff_r;
  logic                                w_hist_add;
  logic    [  CL_IDX_W-1:0]            w_hist_index;

  // decision side
  logic                                d_keys_r;
  logic    [ WIN_IDX_W-1:0]            d_index_r;
  logic                                d_last_r;
  logic    [N_CLUSTERS-1:0][CNT_W-1:0] d_hist_r;
  logic    [  CL_IDX_W-1:0]            d_source_r;
  logic                                d_source_valid_r;
  logic    [     CNT_W-1:0]            d_degree_r;
  logic                                d_carried_r;
  logic                                d_aff_valid_r;
  logic    [  CL_IDX_W-1:0]            d_aff_r;
  logic                                gain_start;
  logic                                gain_valid;
  logic                                gain_move;
  logic    [  CL_IDX_W-1:0]            gain_target;
  logic    [  CL_IDX_W-1:0]            key_best_r;
  logic    [     CNT_W-1:0]            key_best_count_r;
  logic                                rf_commit_move;
  logic                                pass_end;

  // A YIELD stop ends the pass but does not hold back a move decided in the
  // same cycle, which keeps the late compute_waiting input out of the
  // placement writes.
  assign rf_stop_timed = i_active && (i_deadline || (rf_cycles_r >= i_budget));
  assign rf_stop = rf_stop_timed || (i_active && i_yield_en && i_compute_waiting);
  assign w_last = w_keys_r ? ((w_index_r + 1'b1) == i_nkeys) : ((w_index_r + 1'b1) == i_nrows);

  // ---------------------------------------------------------------------------
  // Walk side: reads, walker and histogram
  // ---------------------------------------------------------------------------
  always_comb begin
    w_hist_add   = 1'b0;
    w_hist_index = '0;
    if (i_active && (walk_r == W_WALK) && i_e2_valid) begin
      if (i_e2_row) begin
        w_hist_add   = i_home_valid;
        w_hist_index = i_home_cluster;
      end else begin
        w_hist_add   = i_plc_valid;
        w_hist_index = i_plc_cluster;
      end
    end
  end

  assign o_row_rd_en = i_active && (walk_r == W_ISSUE) && !rf_stop && !w_keys_r;
  assign o_key_rd_en = i_active && (walk_r == W_ISSUE) && !rf_stop && w_keys_r;
  assign o_rd_index  = WIN_IDX_W'(w_index_r);

  always_comb begin
    o_walk_start       = 1'b0;
    o_walk_start_row   = 1'b1;
    o_walk_start_ptr   = '0;
    o_walk_start_count = '0;
    o_walk_kill        = 1'b0;
    if (rf_stop) begin
      o_walk_kill = 1'b1;
    end else if (i_active && (walk_r == W_INFO)) begin
      o_walk_start       = 1'b1;
      o_walk_start_row   = !w_keys_r;
      o_walk_start_ptr   = w_keys_r ? i_key_head : i_row_head;
      o_walk_start_count = w_keys_r ? i_key_degree : i_row_degree;
    end
  end

  // The decision side takes a finished walk when it is idle or in the commit
  // cycle of the vertex before.
  assign decide_free = (decide_r == D_IDLE) || (decide_r == D_COMMIT);
  assign handoff     = i_active && !rf_stop && (walk_r == W_READY) && decide_free;

  // ---------------------------------------------------------------------------
  // Decision side: row gains and key targets
  // ---------------------------------------------------------------------------
  assign gain_start  = i_active && (decide_r == D_GAIN) && !d_keys_r && !rf_stop;

  dsk_part_gain #(
      .N_CLUSTERS(N_CLUSTERS)
  ) u_gain (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_valid      (gain_start),
      .i_hist       (d_hist_r),
      .i_source     (d_source_r),
      .i_degree     (d_degree_r),
      .i_aff_valid  (d_aff_valid_r),
      .i_aff        (d_aff_r),
      .i_carried    (d_carried_r),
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
      hist_inverted[j] = ~d_hist_r[j];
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

  assign key_pick_count = d_hist_r[key_pick];

  assign rf_commit_move = i_active && (decide_r == D_COMMIT) && !rf_stop_timed
                          && (d_keys_r ? ((i_edge_weight != '0)
                                          && (!d_source_valid_r
                                              || (key_best_count_r > d_hist_r[d_source_r])))
                                       : gain_move);

  // ---------------------------------------------------------------------------
  // Moves
  // ---------------------------------------------------------------------------
  assign o_commit_index = d_index_r;
  assign o_place_we = rf_commit_move && !d_keys_r;
  assign o_place_to = gain_target;
  assign o_place_from = d_source_r;
  assign o_place_degree = d_degree_r;
  assign o_place_carried = d_carried_r;
  assign o_place_aff_valid = d_aff_valid_r;
  assign o_place_aff = d_aff_r;
  assign o_home_set = rf_commit_move && d_keys_r;
  assign o_home_cluster = key_best_r;

  assign pass_end = i_active && (decide_r == D_COMMIT) && d_last_r && d_keys_r;
  assign o_done = rf_stop || (pass_end && !rf_moved_r && !rf_commit_move);

  // ---------------------------------------------------------------------------
  // Walk sequencing
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      walk_r           <= W_ISSUE;
      w_keys_r         <= 1'b0;
      w_index_r        <= '0;
      w_source_valid_r <= 1'b0;
      w_hist_r         <= '0;
    end else if (i_enter) begin
      walk_r    <= W_ISSUE;
      w_keys_r  <= 1'b0;
      w_index_r <= '0;
    end else if (i_active && !rf_stop) begin
      unique case (walk_r)
        W_ISSUE: walk_r <= W_INFO;
        W_INFO: begin
          walk_r   <= W_WALK;
          w_hist_r <= '0;
          if (w_keys_r) begin
            w_source_valid_r <= i_home_valid;
            w_source_r       <= i_home_cluster;
          end else begin
            w_source_valid_r <= 1'b1;
            w_source_r       <= i_plc_cluster;
            w_degree_r       <= i_row_degree;
            w_carried_r      <= i_row_carried;
            w_aff_valid_r    <= i_row_aff_valid;
            w_aff_r          <= i_row_aff;
          end
        end
        W_WALK: begin
          if (w_hist_add) begin
            w_hist_r[w_hist_index] <= w_hist_r[w_hist_index] + 1'b1;
          end
          if (i_e2_valid && i_e2_end) begin
            walk_r <= W_READY;
          end
        end
        W_READY: begin
          if (handoff) begin
            if (w_last) begin
              walk_r    <= W_HOLD;
              w_index_r <= '0;
              w_keys_r  <= !w_keys_r;
            end else begin
              walk_r    <= W_ISSUE;
              w_index_r <= w_index_r + 1'b1;
            end
          end
        end
        W_HOLD: begin
          if (decide_r == D_IDLE) begin
            walk_r <= W_ISSUE;
          end
        end
        default: walk_r <= W_ISSUE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Decision sequencing
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      decide_r   <= D_IDLE;
      rf_moved_r <= 1'b0;
      rf_cycles_r <= '0;
      o_moves    <= '0;
    end else if (i_clear) begin
      o_moves <= '0;
    end else if (i_enter) begin
      decide_r    <= D_IDLE;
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
      if (pass_end && !o_done) begin
        rf_moved_r <= 1'b0;
      end
      if (!rf_stop) begin
        unique case (decide_r)
          D_IDLE: begin
          end
          D_GAIN:   decide_r <= D_DECIDE;
          D_DECIDE: begin
            if (d_keys_r) begin
              decide_r         <= D_COMMIT;
              key_best_r       <= key_pick;
              key_best_count_r <= key_pick_count;
            end else if (gain_valid) begin
              decide_r <= D_COMMIT;
            end
          end
          D_COMMIT: decide_r <= D_IDLE;
          default:  decide_r <= D_IDLE;
        endcase
        if (handoff) begin
          decide_r <= D_GAIN;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (handoff) begin
      d_keys_r         <= w_keys_r;
      d_index_r        <= WIN_IDX_W'(w_index_r);
      d_last_r         <= w_last;
      d_hist_r         <= w_hist_r;
      d_source_r       <= w_source_r;
      d_source_valid_r <= w_source_valid_r;
      d_degree_r       <= w_degree_r;
      d_carried_r      <= w_carried_r;
      d_aff_valid_r    <= w_aff_valid_r;
      d_aff_r          <= w_aff_r;
    end
  end

`ifndef SYNTHESIS
  a_move_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_place_we |-> (gain_target != d_source_r));
  // no walk across a pass boundary while its last vertex is undecided
  a_pass_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_active && (walk_r == W_ISSUE) && (decide_r != D_IDLE)) |-> (w_keys_r == d_keys_r));
`endif

endmodule
