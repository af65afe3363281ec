// =============================================================================
// dsk_part_seed.sv : seed rows onto the clusters shortest of room
// =============================================================================

module dsk_part_seed
  import dsk_pkg::*;
  import dsk_part_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned WINDOW_NNZ = 2048,
    localparam int unsigned NB         = $clog2(N_CLUSTERS),
    localparam int unsigned CLI_W      = NB,
    localparam int unsigned WORDS      = WINDOW_NNZ / N_CLUSTERS,
    localparam int unsigned WADDR_W    = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // phase
    input  logic i_seed_phase,
    input  logic i_enter,
    output logic o_done,

    // window constants and weights
    input dsk_part_top_t [N_CLUSTERS-1:0]             i_top,
    input logic          [     CNT_W-1:0]             i_share,
    input logic          [          15:0]             i_lambda,
    input logic          [          15:0]             i_move_cost,
    input logic          [N_CLUSTERS-1:0][ROOM_W-1:0] i_room,

    // cluster state and its changes
    input  logic [N_CLUSTERS-1:0][LOAD_W-1:0] i_load,
    input  logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_used,
    output logic [N_CLUSTERS-1:0][LOAD_W-1:0] o_load_add,
    output logic [N_CLUSTERS-1:0][ROOM_W-1:0] o_rows_add,
    output logic [N_CLUSTERS-1:0][LOAD_W-1:0] o_load_sub,
    output logic [N_CLUSTERS-1:0][ROOM_W-1:0] o_rows_sub,
    output logic [N_CLUSTERS-1:0][ROOM_W-1:0] o_used_sub,

    // placement word of the seed row
    output logic                             o_place_re,
    output logic            [   WADDR_W-1:0] o_place_raddr,
    input  dsk_part_place_t [N_CLUSTERS-1:0] i_place_rdata,
    output logic                             o_place_we,
    output logic            [   WADDR_W-1:0] o_place_waddr,
    output dsk_part_place_t [N_CLUSTERS-1:0] o_place_wdata
);

  localparam int unsigned N = N_CLUSTERS;

  typedef enum logic [2:0] {
    SEED_LOOK   = 3'd0,
    SEED_SQUARE = 3'd1,
    SEED_DECIDE = 3'd2,
    SEED_READ   = 3'd3,
    SEED_WRITE  = 3'd4
  } seed_step_e;

  localparam int unsigned SEED_BAL_W = 2 * CNT_W + 17;

  logic          [       CLI_W:0] seed_k_r;
  seed_step_e                     seed_step_r;
  logic          [         N-1:0] seeded_r;
  logic          [     CLI_W-1:0] seed_cluster_r;
  logic                           seed_move_r;
  logic          [     CLI_W-1:0] seed_source_r;
  logic                           seed_found;
  logic          [     CLI_W-1:0] seed_choice;
  logic                           seed_leave;
  logic                           seed_found_r;
  logic          [     CLI_W-1:0] seed_choice_r;
  logic                           seed_fewer_r;
  logic                           seed_fewer;
  logic          [         N-1:0] seed_best;
  logic          [      LOAD_W:0] seed_target_load;
  dsk_part_top_t                  seed_row;
  logic          [   2*CNT_W-1:0] seed_square_r;
  logic          [SEED_BAL_W-1:0] seed_bal_r;

  assign seed_row = i_top[seed_k_r[CLI_W-1:0]];

  // 2 x LB x D x D, two cycles behind the row on the seed pointer
  always_ff @(posedge i_clk) begin
    seed_square_r <= (2 * CNT_W)'(seed_row.degree) * (2 * CNT_W)'(seed_row.degree);
    seed_bal_r    <= SEED_BAL_W'({seed_square_r, 1'b0}) * SEED_BAL_W'(i_lambda);
  end

  // A row placed by the load counts as fitting on its own cluster. The
  // cluster with the least room left wins, the lowest index on a tie. Every
  // pair is compared at once, because a chain of eight compares through the
  // running best missed the period.
  always_comb begin
    logic [   N-1:0][ROOM_W:0] left;
    logic [   N-1:0]           open;
    logic [   N-1:0]           fewer;
    logic [ROOM_W:0]           own_left;

    // room left per cluster
    own_left = (ROOM_W + 1)'(i_room[CLI_W'(seed_row.aff)])
               - (ROOM_W + 1)'(i_used[CLI_W'(seed_row.aff)]);
    for (int c = 0; c < int'(N); c++) begin
      logic own;
      left[c]  = (ROOM_W + 1)'(i_room[c]) - (ROOM_W + 1)'(i_used[c]);
      own      = seed_row.carried && (CLI_W'(seed_row.aff) == CLI_W'(c));
      open[c]  = !seeded_r[c] && (own || ((32'(i_used[c]) + 1) <= 32'(i_room[c])));
      fewer[c] = left[c] < own_left;
    end

    // pairwise minimum
    for (int c = 0; c < int'(N); c++) begin
      seed_best[c] = open[c];
      for (int d = 0; d < int'(N); d++) begin
        if ((d < c) && open[d] && (left[d] <= left[c])) begin
          seed_best[c] = 1'b0;
        end
        if ((d > c) && open[d] && (left[d] < left[c])) begin
          seed_best[c] = 1'b0;
        end
      end
    end

    // choice and its room against the own cluster
    seed_found  = |open;
    seed_choice = '0;
    seed_fewer  = !seed_found && (own_left != '0);
    for (int c = 0; c < int'(N); c++) begin
      if (seed_best[c]) begin
        seed_choice = seed_choice | CLI_W'(c);
        seed_fewer  = seed_fewer | fewer[c];
      end
    end
  end

  // The target is taken one cycle before the decision, from the same state.
  assign seed_target_load = (LOAD_W + 1)'(i_load[seed_choice_r]) + (LOAD_W + 1)'(seed_row.degree);
  assign seed_leave = seed_found_r && (seed_choice_r != CLI_W'(seed_row.aff)) && seed_fewer_r
                      && (32'(seed_target_load) <= 32'(i_share))
                      && (seed_bal_r > SEED_BAL_W'(i_move_cost));

  assign o_done = (32'(seed_k_r) >= N);
  assign o_place_re = i_seed_phase && (seed_step_r == SEED_READ);
  assign o_place_raddr = WADDR_W'(seed_row.row >> NB);

  always_ff @(posedge i_clk) begin
    o_load_add <= '0;
    o_rows_add <= '0;
    o_load_sub <= '0;
    o_rows_sub <= '0;
    o_used_sub <= '0;
    o_place_we <= 1'b0;
    if (!i_seed_phase || i_enter) begin
      seed_k_r    <= '0;
      seed_step_r <= SEED_LOOK;
      seeded_r    <= '0;
    end else if (!o_done) begin
      unique case (seed_step_r)
        SEED_LOOK: begin
          if (!seed_row.valid) begin
            seed_k_r <= seed_k_r + 1'b1;
          end else begin
            seed_step_r <= SEED_SQUARE;
          end
        end
        SEED_SQUARE: begin
          seed_found_r  <= seed_found;
          seed_choice_r <= seed_choice;
          seed_fewer_r  <= seed_fewer;
          seed_step_r   <= SEED_DECIDE;
        end
        SEED_DECIDE: begin
          if (seed_row.carried && !seed_leave) begin
            seeded_r[CLI_W'(seed_row.aff)] <= 1'b1;
            seed_k_r                       <= seed_k_r + 1'b1;
            seed_step_r                    <= SEED_LOOK;
          end else if (seed_found_r) begin
            seed_cluster_r <= seed_choice_r;
            seed_move_r    <= seed_row.carried;
            seed_source_r  <= CLI_W'(seed_row.aff);
            seed_step_r    <= SEED_READ;
          end else begin
            seed_k_r    <= seed_k_r + 1'b1;
            seed_step_r <= SEED_LOOK;
          end
        end
        SEED_READ: seed_step_r <= SEED_WRITE;
        default: begin
          o_place_we                               <= 1'b1;
          o_place_waddr                            <= WADDR_W'(seed_row.row >> NB);
          o_place_wdata                            <= i_place_rdata;
          o_place_wdata[NB'(seed_row.row)].placed  <= 1'b1;
          o_place_wdata[NB'(seed_row.row)].cluster <= CL_W'(seed_cluster_r);
          o_load_add[seed_cluster_r]               <= seed_row.degree;
          o_rows_add[seed_cluster_r]               <= ROOM_W'(1);
          if (seed_move_r) begin
            o_load_sub[seed_source_r] <= seed_row.degree;
            o_rows_sub[seed_source_r] <= ROOM_W'(1);
            o_used_sub[seed_source_r] <= i_place_rdata[NB'(seed_row.row)].carried ? '0 : ROOM_W'(1);
          end
          seeded_r[seed_cluster_r] <= 1'b1;
          seed_k_r                 <= seed_k_r + 1'b1;
          seed_step_r              <= SEED_LOOK;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_seed_row_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_seed_phase && !i_enter && (seed_step_r != SEED_LOOK)) |-> seed_row.valid);
  // The choice is one cluster, and there is one whenever any is open.
  a_seed_best_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(seed_best));
  a_seed_best_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (seed_best != '0) == seed_found);
  // Every cluster takes at most one seed row.
  a_seed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_seed_phase && !i_enter && (seed_step_r == SEED_WRITE)) |-> !seeded_r[seed_cluster_r]);
`endif

endmodule
