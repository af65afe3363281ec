// =============================================================================
// dsk_part_state.sv : window constants, cluster loads, rows, room and home clear
// =============================================================================

module dsk_part_state
  import dsk_pkg::*;
  import dsk_part_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned WINDOW_NNZ = 2048,
    localparam int unsigned WORDS      = WINDOW_NNZ / N_CLUSTERS,
    localparam int unsigned WADDR_W    = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_job_start,

    // configuration and registers, loaded with a window and moved at the
    // lane take
    /* verilator lint_off UNUSEDSIGNAL */
    input dsk_job_cfg_t               i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input dsk_part_regs_t             i_regs,
    input logic                       i_load,
    input logic                       i_win_take,
    input logic                       i_has_prev,
    input logic           [CNT_W-1:0] i_nnz,
    input logic                       i_out_take,

    output logic [ROOM_W-1:0] o_rows_cap,
    output logic [ LPR_W-1:0] o_c_lines,
    output logic [       1:0] o_prod_log2,
    output logic [  EW_W-1:0] o_ew,
    output logic [      15:0] o_lambda,
    output logic [      15:0] o_move_cost,
    output logic [      15:0] o_budget,
    output logic              o_yield_en,
    output logic [ CNT_W-1:0] o_share,
    output logic [ CAP_W-1:0] o_capload,

    // changes from the phases, at most one phase at a time
    input logic [N_CLUSTERS-1:0][LOAD_W-1:0] i_build_load_add,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_build_rows_add,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_build_used_add,
    input logic [N_CLUSTERS-1:0][LOAD_W-1:0] i_seed_load_add,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_seed_rows_add,
    input logic [N_CLUSTERS-1:0][LOAD_W-1:0] i_seed_load_sub,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_seed_rows_sub,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_seed_used_sub,
    input logic [N_CLUSTERS-1:0][LOAD_W-1:0] i_pass_load_add,
    input logic [N_CLUSTERS-1:0][LOAD_W-1:0] i_pass_load_sub,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_pass_rows_add,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_pass_rows_sub,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_pass_used_add,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_pass_used_sub,
    input logic [N_CLUSTERS-1:0][LOAD_W-1:0] i_left_load_add,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_left_rows_add,
    input logic                              i_pass_busy,

    output logic [N_CLUSTERS-1:0][LOAD_W-1:0] o_load,
    output logic [N_CLUSTERS-1:0][ROOM_W-1:0] o_rows,
    output logic [N_CLUSTERS-1:0][ROOM_W-1:0] o_used,
    output logic [N_CLUSTERS-1:0][ROOM_W-1:0] o_room,
    output logic [     CNT_W-1:0]             o_placed,

    // home table clear, beside the row load
    input  logic               i_clear_phase,
    input  logic [  CNT_W-1:0] i_nkeys,
    output logic               o_home_clear_we,
    output logic [WADDR_W-1:0] o_home_clear,

    // rows listed by the output sweeps, for the checks
    input logic                              i_offer,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_listed
);

  localparam int unsigned N = N_CLUSTERS;
  localparam int unsigned NB = $clog2(N_CLUSTERS);

  // ---------------------------------------------------------------------------
  // Window constants
  // ---------------------------------------------------------------------------
  // The configuration and registers of a window are those in force when
  // it is taken, so they wait with it for the lanes.
  logic [ROOM_W-1:0] next_rows_cap_r;
  logic [ LPR_W-1:0] next_c_lines_r;
  logic [       1:0] next_prod_log2_r;
  logic [  EW_W-1:0] next_ew_r;
  logic [      15:0] next_lambda_r;
  logic [      15:0] next_move_cost_r;
  logic [      15:0] next_budget_r;
  logic [      15:0] next_cap_r;
  logic              next_yield_en_r;
  logic [ROOM_W-1:0] rows_cap_r;
  logic [ LPR_W-1:0] c_lines_r;
  logic [       1:0] prod_log2_r;
  logic [  EW_W-1:0] ew_r;
  logic [      15:0] lambda_r;
  logic [      15:0] move_cost_r;
  logic [      15:0] budget_r;
  logic [      15:0] cap_r;
  logic              yield_en_r;
  logic [ CNT_W-1:0] share_r;
  logic [ CAP_W-1:0] capload_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      next_rows_cap_r  <= i_cfg.c_rows_cap;
      next_c_lines_r   <= i_cfg.c_lines;
      next_prod_log2_r <= i_cfg.prod_log2;
      next_ew_r        <= EW_W'(i_regs.alpha) + EW_W'(i_regs.lambda_cut);
      next_lambda_r    <= i_regs.lambda_bal;
      next_move_cost_r <= i_regs.move_cost;
      next_budget_r    <= i_regs.budget;
      next_cap_r       <= i_regs.cap;
      next_yield_en_r  <= i_regs.yield_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_win_take) begin
      rows_cap_r  <= next_rows_cap_r;
      c_lines_r   <= next_c_lines_r;
      prod_log2_r <= next_prod_log2_r;
      ew_r        <= next_ew_r;
      lambda_r    <= next_lambda_r;
      move_cost_r <= next_move_cost_r;
      budget_r    <= next_budget_r;
      cap_r       <= next_cap_r;
      yield_en_r  <= next_yield_en_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [CNT_W+16-1:0] cap_product;
    cap_product = (CNT_W + 16)'(cap_r) * (CNT_W + 16)'(i_nnz);
    share_r   <= CNT_W'((32'(i_nnz) + N - 1) >> NB);
    capload_r <= CAP_W'(cap_product >> (8 + NB));
  end

  assign o_rows_cap  = rows_cap_r;
  assign o_c_lines   = c_lines_r;
  assign o_prod_log2 = prod_log2_r;
  assign o_ew        = ew_r;
  assign o_lambda    = lambda_r;
  assign o_move_cost = move_cost_r;
  assign o_budget    = budget_r;
  assign o_yield_en  = yield_en_r;
  assign o_share     = share_r;
  assign o_capload   = capload_r;

  logic [N-1:0][LOAD_W-1:0] load_r;
  logic [N-1:0][ROOM_W-1:0] rows_r;
  logic [N-1:0][ROOM_W-1:0] used_r;
  logic [N-1:0][ROOM_W-1:0] room_r;
  logic [N-1:0][ROOM_W-1:0] prev_rows_r;

  // ---------------------------------------------------------------------------
  // Room of the window
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_win_take) begin
      for (int c = 0; c < int'(N); c++) begin
        room_r[c] <= next_rows_cap_r - (i_has_prev ? prev_rows_r[c] : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_job_start) begin
      prev_rows_r <= '0;
    end else if (i_out_take) begin
      prev_rows_r <= rows_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Loads, rows and room used
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_win_take) begin
      load_r <= '0;
      rows_r <= '0;
      used_r <= '0;
    end else begin
      for (int c = 0; c < int'(N); c++) begin
        load_r[c] <= ((load_r[c] + i_build_load_add[c]) + (i_seed_load_add[c] + i_left_load_add[c])
                      - i_seed_load_sub[c]) + (i_pass_load_add[c] - i_pass_load_sub[c]);
        rows_r[c] <= ((rows_r[c] + i_build_rows_add[c]) + (i_seed_rows_add[c] + i_left_rows_add[c])
                      - i_seed_rows_sub[c]) + (i_pass_rows_add[c] - i_pass_rows_sub[c]);
        used_r[c] <= ((used_r[c] + i_build_used_add[c]) + (i_seed_rows_add[c] + i_left_rows_add[c])
                      - i_seed_used_sub[c]) + (i_pass_used_add[c] - i_pass_used_sub[c]);
      end
    end
  end

  // The last batch of a pass reaches rows_r in the cycle that the pass ends,
  // so the rows placed are summed from rows_r without a register.
  always_comb begin
    logic [TREE_N-1:0][CNT_W-1:0] rows_each;
    rows_each = '0;
    for (int c = 0; c < int'(N); c++) begin
      rows_each[c] = CNT_W'(rows_r[c]);
    end
    o_placed = sum_count(rows_each);
  end

  assign o_load = load_r;
  assign o_rows = rows_r;
  assign o_used = used_r;
  assign o_room = room_r;

  // ---------------------------------------------------------------------------
  // Home table clear
  // ---------------------------------------------------------------------------
  // Homes start empty in every window. The clear runs beside the row load,
  // after the lanes are taken.
  logic [CNT_W-1:0] key_words;
  logic [CNT_W-1:0] home_clear_r;

  assign key_words = CNT_W'((32'(i_nkeys) + N - 1) >> NB);
  assign o_home_clear_we = i_clear_phase && (home_clear_r < key_words);
  assign o_home_clear = WADDR_W'(home_clear_r);

  always_ff @(posedge i_clk) begin
    if (i_win_take) begin
      home_clear_r <= '0;
    end else if (o_home_clear_we) begin
      home_clear_r <= home_clear_r + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < int'(N); c++) begin : g_cluster_assert
    a_listed_rows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_offer |-> (i_listed[c] == rows_r[c]));
    a_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_offer && (rows_cap_r <= ROOM_W'(1 << SLOT_W))) |->
      ((used_r[c] <= room_r[c]) || (rows_r[c] <= rows_cap_r)));
    a_load_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_offer |-> (32'(load_r[c]) <= 32'(i_nnz)));
  end
  // The row load, the seed rows and the leftover pass change the tally in
  // phases of their own.
  a_phase_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    ((i_build_rows_add != '0) || (i_seed_rows_add != '0) || (i_left_rows_add != '0))
    |-> ($onehot(
      {(i_build_rows_add != '0), (i_seed_rows_add != '0), (i_left_rows_add != '0)}
  )));
  // dsk_part_pass keeps its own copy of the loads and room used, which
  // follows only its own changes while it runs.
  a_pass_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_pass_busy |-> ((i_build_load_add == '0) && (i_build_used_add == '0)
                     && (i_seed_load_add == '0) && (i_seed_load_sub == '0)
                     && (i_seed_rows_add == '0) && (i_seed_used_sub == '0)
                     && (i_left_load_add == '0) && (i_left_rows_add == '0)));
`endif

endmodule
