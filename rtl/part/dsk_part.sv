// =============================================================================
// dsk_part.sv : window output rows onto clusters in parallel lanes
// =============================================================================

module dsk_part
  import dsk_pkg::*;
  import dsk_part_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 8,
    parameter int unsigned WINDOW_NNZ = 2048
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input dsk_job_cfg_t   i_cfg,
    input logic           i_job_start,
    input dsk_part_regs_t i_regs,
    input logic           i_stop,
    input logic           i_flush,

    // closed window in
    input  logic          i_win_valid,
    output logic          o_win_ready,
    input  dsk_win_info_t i_win,

    // record tap of the window fill
    input logic     i_tap_valid,
    input dsk_tap_t i_tap,

    // resident-row directory of dsk_sched
    output logic             o_res_rd_en,
    output logic [KEY_W-1:0] o_res_rd_okey,
    input  logic             i_res_rd_hit,
    input  logic [ CL_W-1:0] i_res_rd_cluster,

    // partitioned window out
    output logic            o_out_valid,
    input  logic            i_out_ready,
    output dsk_part_out_t   o_out,
    output dsk_part_stat_t  o_stat,
    output dsk_part_phase_e o_phase,

    // per-cluster row and leaving lists
    input  logic         [N_CLUSTERS-1:0]           i_list_rd_en,
    input  dsk_list_rd_t [N_CLUSTERS-1:0]           i_list_rd,
    output logic         [N_CLUSTERS-1:0][ID_W-1:0] o_list_rd_data,

    // compute backlog and YIELD
    input logic [N_CLUSTERS-1:0][ISSUE_W-1:0] i_issue_count,
    input logic                               i_compute_waiting
);

  localparam int unsigned N = N_CLUSTERS;
  localparam int unsigned NB = $clog2(N_CLUSTERS);
  localparam int unsigned CLI_W = NB;
  localparam int unsigned WORDS = WINDOW_NNZ / N_CLUSTERS;
  localparam int unsigned WADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned HUB = WINDOW_NNZ >> NB;
  // output sweeps and schedule stage left out of the deadline
  localparam int unsigned RES_FIXED = 16;

  // ---------------------------------------------------------------------------
  // Window take and per-window constants
  // ---------------------------------------------------------------------------
  dsk_part_phase_e                          phase_r;
  logic                                     enter_r;
  dsk_win_info_t                            win_r;
  logic                                     win_take;
  logic            [ROOM_W-1:0]             rows_cap_r;
  logic            [ LPR_W-1:0]             c_lines_r;
  logic            [       1:0]             prod_log2_r;
  logic            [  EW_W-1:0]             ew_r;
  logic            [      15:0]             lambda_r;
  logic            [      15:0]             move_cost_r;
  logic            [      15:0]             budget_r;
  logic            [      15:0]             cap_r;
  logic                                     yield_en_r;
  logic            [     N-1:0][ROOM_W-1:0] prev_rows_r;
  logic            [     N-1:0][ROOM_W-1:0] room_r;
  logic            [ CNT_W-1:0]             share_r;
  logic            [ CAP_W-1:0]             capload_r;

  // A window is taken once its last tap record has reached the arrays.
  logic            [       1:0]             fill_pending;

  assign o_win_ready = i_rst_n && (phase_r == PH_IDLE) && !i_stop && !i_flush
                       && !fill_pending[i_win.buf_sel];
  assign win_take = i_win_valid && o_win_ready;
  assign o_phase = phase_r;

  always_ff @(posedge i_clk) begin
    if (win_take) begin
      win_r       <= i_win;
      rows_cap_r  <= i_cfg.c_rows_cap;
      c_lines_r   <= i_cfg.c_lines;
      prod_log2_r <= i_cfg.prod_log2;
      ew_r        <= EW_W'(i_regs.alpha) + EW_W'(i_regs.lambda_cut);
      lambda_r    <= i_regs.lambda_bal;
      move_cost_r <= i_regs.move_cost;
      budget_r    <= i_regs.budget;
      cap_r       <= i_regs.cap;
      yield_en_r  <= i_regs.yield_en;
      for (int c = 0; c < int'(N); c++) begin
        room_r[c] <= i_cfg.c_rows_cap - (i_win.has_prev ? prev_rows_r[c] : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic [CNT_W+16-1:0] cap_product;
    cap_product = (CNT_W + 16)'(cap_r) * (CNT_W + 16)'(win_r.nnz);
    share_r   <= CNT_W'((32'(win_r.nnz) + N - 1) >> NB);
    capload_r <= CAP_W'(cap_product >> (8 + NB));
  end

  // ---------------------------------------------------------------------------
  // Compute backlog per cluster and the deadline
  // ---------------------------------------------------------------------------
  logic [     N-1:0][BACK_W-1:0] backlog_r;
  logic [     N-1:0][TIME_W-1:0] need_r;
  logic [TIME_W-1:0]             need_max_r;
  logic [TIME_W-1:0]             reserve_r;
  logic [TIME_W-1:0]             deadline_r;
  logic [TIME_W-1:0]             elapsed_r;
  logic [     N-1:0][LOAD_W-1:0] load_r;
  logic                          out_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_job_start) begin
      backlog_r <= '0;
    end else begin
      for (int c = 0; c < int'(N); c++) begin
        logic [BACK_W:0] level;
        level = (BACK_W + 1)'(backlog_r[c]) + (out_take ? (BACK_W + 1)'(load_r[c]) : '0);
        backlog_r[c] <= (level > (BACK_W + 1)'(i_issue_count[c]))
                        ? BACK_W'(level - (BACK_W + 1)'(i_issue_count[c])) : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic [TIME_W-1:0] longest;
    logic [ CNT_W-1:0] wider;
    for (int c = 0; c < int'(N); c++) begin
      need_r[c] <= (TIME_W'(backlog_r[c]) * TIME_W'(c_lines_r)) >> prod_log2_r;
    end
    longest = '0;
    for (int c = 0; c < int'(N); c++) begin
      if (need_r[c] > longest) begin
        longest = need_r[c];
      end
    end
    need_max_r <= longest;
    wider = (win_r.nnz > win_r.nrows) ? win_r.nnz : win_r.nrows;
    reserve_r <= (TIME_W'((32'(win_r.nrows) + N - 1) >> NB) << 1)
                 + TIME_W'((32'(wider) + N - 1) >> NB) + TIME_W'(RES_FIXED);
  end

  // The deadline is taken once, a few cycles into the build.
  logic [2:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (win_take) begin
      settle_r <= '0;
    end else if (settle_r != 3'd7) begin
      settle_r <= settle_r + 1'b1;
    end
    if (settle_r == 3'd3) begin
      deadline_r <= (need_max_r > reserve_r) ? need_max_r - reserve_r : '0;
    end
  end

  // A refinement pass starts only if it can end by the deadline, and a seed
  // level only if it and the first refinement round can. The test is
  // registered, so it counts the cycle that it lags by.
  logic [TIME_W-1:0] pass_max_r;
  logic              near_deadline_r;

  always_ff @(posedge i_clk) begin
    logic [TIME_W+1:0] span;
    pass_max_r <= TIME_W'((32'(win_r.nnz) + N - 1) >> NB) + TIME_W'(11);
    span = (phase_r == PH_SEED_ROW) ? ((TIME_W + 2)'(pass_max_r) << 2) : (TIME_W + 2)'(pass_max_r);
    near_deadline_r <= ((TIME_W + 2)'(elapsed_r) + span + 1'b1) > (TIME_W + 2)'(deadline_r);
  end

  always_ff @(posedge i_clk) begin
    if (win_take) begin
      elapsed_r <= '0;
    end else if (elapsed_r != '1) begin
      elapsed_r <= elapsed_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Cluster state: loads, rows and room used
  // ---------------------------------------------------------------------------
  logic [    N-1:0][ROOM_W-1:0] rows_r;
  logic [    N-1:0][ROOM_W-1:0] used_r;
  logic [    N-1:0][LOAD_W-1:0] build_load_add;
  logic [    N-1:0][ROOM_W-1:0] build_rows_add;
  logic [    N-1:0][ROOM_W-1:0] build_used_add;
  logic [    N-1:0][LOAD_W-1:0] seed_load_add;
  logic [    N-1:0][ROOM_W-1:0] seed_rows_add;
  logic [    N-1:0][LOAD_W-1:0] seed_load_sub;
  logic [    N-1:0][ROOM_W-1:0] seed_rows_sub;
  logic [    N-1:0][ROOM_W-1:0] seed_used_sub;
  logic [    N-1:0][LOAD_W-1:0] pass_load_add;
  logic [    N-1:0][LOAD_W-1:0] pass_load_sub;
  logic [    N-1:0][ROOM_W-1:0] pass_rows_add;
  logic [    N-1:0][ROOM_W-1:0] pass_rows_sub;
  logic [    N-1:0][ROOM_W-1:0] pass_used_add;
  logic [    N-1:0][ROOM_W-1:0] pass_used_sub;
  logic [    N-1:0][LOAD_W-1:0] left_load_add;
  logic [    N-1:0][ROOM_W-1:0] left_rows_add;
  logic [CNT_W-1:0]             placed;

  always_ff @(posedge i_clk) begin
    if (win_take) begin
      load_r <= '0;
      rows_r <= '0;
      used_r <= '0;
    end else begin
      for (int c = 0; c < int'(N); c++) begin
        load_r[c] <= ((load_r[c] + build_load_add[c]) + (seed_load_add[c] + left_load_add[c])
                      - seed_load_sub[c]) + (pass_load_add[c] - pass_load_sub[c]);
        rows_r[c] <= ((rows_r[c] + build_rows_add[c]) + (seed_rows_add[c] + left_rows_add[c])
                      - seed_rows_sub[c]) + (pass_rows_add[c] - pass_rows_sub[c]);
        used_r[c] <= ((used_r[c] + build_used_add[c]) + (seed_rows_add[c] + left_rows_add[c])
                      - seed_used_sub[c]) + (pass_used_add[c] - pass_used_sub[c]);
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
    placed = sum_count(rows_each);
  end

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  logic                                       build_start;
  logic                                       scatter_start;
  logic                                       build_done;
  logic                                       scatter_done;
  logic                                       pass_start;
  dsk_part_pass_e                             pass_kind;
  logic                                       pass_busy;
  logic                                       pass_done;
  logic            [    CLI_W:0]              pass_commits;
  logic                                       left_start;
  logic                                       left_done;
  logic                                       out_start;
  logic                                       out_done;

  logic                                       fill_row_rd_en;
  logic            [WADDR_W-1:0]              fill_row_rd_addr;
  dsk_part_row_t   [      N-1:0]              fill_row_rd_data;
  logic                                       fill_key_rd_en;
  logic            [WADDR_W-1:0]              fill_key_rd_addr;
  logic            [      N-1:0][  CNT_W-1:0] fill_key_rd_data;
  logic                                       fill_rec_rd_en;
  logic            [WADDR_W-1:0]              fill_rec_rd_addr;
  dsk_part_rec_t   [      N-1:0]              fill_rec_rd_data;
  logic                                       load_start;
  logic                                       load_done;
  logic                                       load_rd_en;
  logic            [WADDR_W-1:0]              load_rd_addr;
  logic                                       lane_row_rd_en;
  logic            [WADDR_W-1:0]              lane_row_rd_addr;
  dsk_part_row_t   [      N-1:0]              lane_row_rd_data;
  logic                                       out_row_rd_en;
  logic            [WADDR_W-1:0]              out_row_rd_addr;

  logic            [      N-1:0]              asg_rd_en;
  logic            [      N-1:0][WADDR_W-1:0] asg_rd_addr;
  logic            [      N-1:0][   CL_W-1:0] asg_rd_data;

  logic                                       build_place_we;
  logic            [WADDR_W-1:0]              build_place_waddr;
  dsk_part_place_t [      N-1:0]              build_place_wdata;
  dsk_part_top_t   [      N-1:0]              top;

  logic                                       run_rd_en;
  logic            [WADDR_W-1:0]              run_rd_addr;
  dsk_part_run_t   [      N-1:0]              row_run_rd_data;
  dsk_part_run_t   [      N-1:0]              key_run_rd_data;
  dsk_part_run_t   [      N-1:0]              run_rd_data;

  logic            [      N-1:0]              pass_place_re;
  logic            [      N-1:0][WADDR_W-1:0] pass_place_raddr;
  logic            [      N-1:0]              pass_home_re;
  logic            [      N-1:0][WADDR_W-1:0] pass_home_raddr;
  logic                                       pass_place_we;
  logic                                       pass_home_we;
  logic            [WADDR_W-1:0]              pass_waddr;
  dsk_part_place_t [      N-1:0]              pass_place_wdata;
  dsk_part_home_t  [      N-1:0]              pass_home_wdata;

  logic                                       out_place_re;
  logic            [WADDR_W-1:0]              out_place_raddr;
  logic                                       out_place_we;
  logic            [WADDR_W-1:0]              out_place_waddr;
  dsk_part_place_t [      N-1:0]              out_place_wdata;
  logic            [      N-1:0][ ROOM_W-1:0] out_listed;
  logic            [      N-1:0][ ROOM_W-1:0] out_kept;
  logic            [      N-1:0][ ROOM_W-1:0] out_leaving;

  logic                                       seed_place_re;
  logic            [WADDR_W-1:0]              seed_place_raddr;
  logic                                       seed_place_we_r;
  logic            [WADDR_W-1:0]              seed_place_waddr_r;
  dsk_part_place_t [      N-1:0]              seed_place_wdata_r;

  logic                                       home_clear_we;
  logic            [  CNT_W-1:0]              home_clear_r;

  logic                                       place_we;
  logic            [WADDR_W-1:0]              place_waddr;
  dsk_part_place_t [      N-1:0]              place_wdata;
  logic            [      N-1:0]              place_re;
  logic            [      N-1:0][WADDR_W-1:0] place_raddr;
  dsk_part_place_t [      N-1:0][      N-1:0] place_rdata;
  logic                                       home_we;
  logic            [WADDR_W-1:0]              home_waddr;
  dsk_part_home_t  [      N-1:0]              home_wdata;
  dsk_part_home_t  [      N-1:0][      N-1:0] home_rdata;

  logic                                       pass_phase;

  assign pass_phase = (phase_r == PH_SEED_KEY) || (phase_r == PH_SEED_ROW)
                      || (phase_r == PH_REF_KEY) || (phase_r == PH_REF_ROW);

  // The row load and the output sweeps read the row words in phases of
  // their own.
  assign lane_row_rd_en   = load_rd_en || out_row_rd_en;
  assign lane_row_rd_addr = load_rd_en ? load_rd_addr : out_row_rd_addr;

  dsk_part_fill #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_fill (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_stop          (i_stop),
      .i_tap_valid     (i_tap_valid),
      .i_tap           (i_tap),
      .o_res_rd_en     (o_res_rd_en),
      .o_res_rd_okey   (o_res_rd_okey),
      .i_res_rd_hit    (i_res_rd_hit),
      .i_res_rd_cluster(i_res_rd_cluster),
      .i_build_buf     (win_r.buf_sel),
      .i_row_rd_en     (fill_row_rd_en),
      .i_row_rd_addr   (fill_row_rd_addr),
      .o_row_rd_data   (fill_row_rd_data),
      .i_key_rd_en     (fill_key_rd_en),
      .i_key_rd_addr   (fill_key_rd_addr),
      .o_key_rd_data   (fill_key_rd_data),
      .i_rec_rd_en     (fill_rec_rd_en),
      .i_rec_rd_addr   (fill_rec_rd_addr),
      .o_rec_rd_data   (fill_rec_rd_data),
      .i_lane_buf        (win_r.buf_sel),
      .i_lane_row_rd_en  (lane_row_rd_en),
      .i_lane_row_rd_addr(lane_row_rd_addr),
      .o_lane_row_rd_data(lane_row_rd_data),
      .o_pending       (fill_pending)
  );

  dsk_part_build #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_build (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_build_start    (build_start),
      .i_scatter_start  (scatter_start),
      .i_nnz            (win_r.nnz),
      .i_nrows          (win_r.nrows),
      .i_nkeys          (win_r.nkeys),
      .i_build_buf      (win_r.buf_sel),
      .o_build_done     (build_done),
      .o_scatter_done   (scatter_done),
      .i_load_start     (load_start),
      .i_load_nrows     (win_r.nrows),
      .i_has_prev       (win_r.has_prev),
      .i_lane_buf       (win_r.buf_sel),
      .i_lanes_busy     (1'b0),
      .o_load_done      (load_done),
      .o_row_rd_en      (fill_row_rd_en),
      .o_row_rd_addr    (fill_row_rd_addr),
      .i_row_rd_data    (fill_row_rd_data),
      .o_key_rd_en      (fill_key_rd_en),
      .o_key_rd_addr    (fill_key_rd_addr),
      .i_key_rd_data    (fill_key_rd_data),
      .o_rec_rd_en      (fill_rec_rd_en),
      .o_rec_rd_addr    (fill_rec_rd_addr),
      .i_rec_rd_data    (fill_rec_rd_data),
      .o_load_rd_en     (load_rd_en),
      .o_load_rd_addr   (load_rd_addr),
      .i_load_rd_data   (lane_row_rd_data),
      .o_asg_rd_en      (asg_rd_en),
      .o_asg_rd_addr    (asg_rd_addr),
      .i_asg_rd_data    (asg_rd_data),
      .o_place_we       (build_place_we),
      .o_place_waddr    (build_place_waddr),
      .o_place_wdata    (build_place_wdata),
      .o_load_add       (build_load_add),
      .o_rows_add       (build_rows_add),
      .o_used_add       (build_used_add),
      .i_room           (room_r),
      .i_used           (used_r),
      .o_top            (top),
      .i_row_run_rd_en  (run_rd_en),
      .i_row_run_rd_addr(run_rd_addr),
      .o_row_run_rd_data(row_run_rd_data),
      .i_key_run_rd_en  (run_rd_en),
      .i_key_run_rd_addr(run_rd_addr),
      .o_key_run_rd_data(key_run_rd_data)
  );

  logic row_pass_r;

  always_ff @(posedge i_clk) begin
    if (pass_start) begin
      row_pass_r <= (pass_kind == PASS_SEED_ROW) || (pass_kind == PASS_REF_ROW);
    end
  end

  assign run_rd_data = row_pass_r ? row_run_rd_data : key_run_rd_data;

  // The lanes' table reads are addressed by the words of their run entries,
  // the entry's own vertex and its neighbour.
  always_comb begin
    for (int l = 0; l < int'(N); l++) begin
      if (row_pass_r) begin
        pass_place_raddr[l] = WADDR_W'(run_rd_data[l].vertex >> NB);
        pass_home_raddr[l]  = WADDR_W'(run_rd_data[l].other >> NB);
      end else begin
        pass_place_raddr[l] = WADDR_W'(run_rd_data[l].other >> NB);
        pass_home_raddr[l]  = WADDR_W'(run_rd_data[l].vertex >> NB);
      end
    end
  end

  dsk_part_pass #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_pass (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_start      (pass_start),
      .i_kind       (pass_kind),
      .i_nnz        (win_r.nnz),
      .i_ew         (ew_r),
      .i_lambda     (lambda_r),
      .i_move_cost  (move_cost_r),
      .i_limit      ((phase_r == PH_SEED_ROW) ? CAP_W'(share_r) : capload_r),
      .i_hub        (CNT_W'(HUB)),
      .i_room       (room_r),
      .o_busy       (pass_busy),
      .o_done       (pass_done),
      .i_load       (load_r),
      .i_used       (used_r),
      .o_load_add   (pass_load_add),
      .o_load_sub   (pass_load_sub),
      .o_rows_add   (pass_rows_add),
      .o_rows_sub   (pass_rows_sub),
      .o_used_add   (pass_used_add),
      .o_used_sub   (pass_used_sub),
      .o_commits    (pass_commits),
      .o_run_rd_en  (run_rd_en),
      .o_run_rd_addr(run_rd_addr),
      .i_run_rd_data(run_rd_data),
      .o_place_re   (pass_place_re),
      .i_place_rdata(place_rdata),
      .o_home_re    (pass_home_re),
      .i_home_rdata (home_rdata),
      .o_place_we   (pass_place_we),
      .o_home_we    (pass_home_we),
      .o_waddr      (pass_waddr),
      .o_place_wdata(pass_place_wdata),
      .o_home_wdata (pass_home_wdata)
  );

  dsk_part_out #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_left_start  (left_start),
      .o_left_done   (left_done),
      .i_out_start   (out_start),
      .o_out_done    (out_done),
      .i_nrows       (win_r.nrows),
      .i_buf         (win_r.buf_sel),
      .i_rows_cap    (rows_cap_r),
      .i_share       (share_r),
      .i_room        (room_r),
      .i_load        (load_r),
      .i_used        (used_r),
      .i_rows        (rows_r),
      .o_load_add    (left_load_add),
      .o_rows_add    (left_rows_add),
      .o_place_re    (out_place_re),
      .o_place_raddr (out_place_raddr),
      .i_place_rdata (place_rdata[0]),
      .o_place_we    (out_place_we),
      .o_place_waddr (out_place_waddr),
      .o_place_wdata (out_place_wdata),
      .o_row_rd_en   (out_row_rd_en),
      .o_row_rd_addr (out_row_rd_addr),
      .i_row_rd_data (lane_row_rd_data),
      .i_asg_rd_en   (asg_rd_en),
      .i_asg_rd_addr (asg_rd_addr),
      .o_asg_rd_data (asg_rd_data),
      .o_listed      (out_listed),
      .o_kept        (out_kept),
      .o_leaving     (out_leaving),
      .i_list_rd_en  (i_list_rd_en),
      .i_list_rd     (i_list_rd),
      .o_list_rd_data(o_list_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Table ports: the active phase owns them
  // ---------------------------------------------------------------------------
  always_comb begin
    place_we    = build_place_we || seed_place_we_r || pass_place_we || out_place_we;
    place_waddr = build_place_waddr;
    place_wdata = build_place_wdata;
    if (seed_place_we_r) begin
      place_waddr = seed_place_waddr_r;
      place_wdata = seed_place_wdata_r;
    end else if (pass_place_we) begin
      place_waddr = pass_waddr;
      place_wdata = pass_place_wdata;
    end else if (out_place_we) begin
      place_waddr = out_place_waddr;
      place_wdata = out_place_wdata;
    end

    home_we    = home_clear_we || pass_home_we;
    home_waddr = home_clear_we ? WADDR_W'(home_clear_r) : pass_waddr;
    home_wdata = home_clear_we ? '0 : pass_home_wdata;

    if (pass_phase) begin
      place_re    = pass_place_re;
      place_raddr = pass_place_raddr;
    end else begin
      place_re       = '0;
      place_raddr    = '0;
      place_re[0]    = seed_place_re || out_place_re;
      place_raddr[0] = seed_place_re ? seed_place_raddr : out_place_raddr;
    end
  end

  dsk_part_tables #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_tables (
      .i_clk        (i_clk),
      .i_place_we   (place_we),
      .i_place_waddr(place_waddr),
      .i_place_wdata(place_wdata),
      .i_place_re   (place_re),
      .i_place_raddr(place_raddr),
      .o_place_rdata(place_rdata),
      .i_home_we    (home_we),
      .i_home_waddr (home_waddr),
      .i_home_wdata (home_wdata),
      .i_home_re    (pass_home_re),
      .i_home_raddr (pass_home_raddr),
      .o_home_rdata (home_rdata)
  );

  // Homes start empty in every window.
  logic [CNT_W-1:0] key_words;

  assign key_words     = CNT_W'((32'(win_r.nkeys) + N - 1) >> NB);
  assign home_clear_we = (phase_r == PH_BUILD) && !enter_r && (home_clear_r < key_words);

  always_ff @(posedge i_clk) begin
    if (win_take) begin
      home_clear_r <= '0;
    end else if (home_clear_we) begin
      home_clear_r <= home_clear_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Seed rows: the heaviest rows on the clusters shortest of room
  // ---------------------------------------------------------------------------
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
  logic          [      LOAD_W:0] seed_target_load;
  dsk_part_top_t                  seed_row;
  logic                           seed_rows_done;
  logic          [   2*CNT_W-1:0] seed_square_r;
  logic          [SEED_BAL_W-1:0] seed_bal_r;

  assign seed_row = top[seed_k_r[CLI_W-1:0]];

  // 2 x LB x D x D, two cycles behind the row on the seed pointer
  always_ff @(posedge i_clk) begin
    seed_square_r <= (2 * CNT_W)'(seed_row.degree) * (2 * CNT_W)'(seed_row.degree);
    seed_bal_r    <= SEED_BAL_W'({seed_square_r, 1'b0}) * SEED_BAL_W'(lambda_r);
  end

  // A row placed by the load counts as fitting on its own cluster.
  always_comb begin
    logic [ROOM_W:0] best_left;
    logic [ROOM_W:0] own_left;
    seed_found  = 1'b0;
    seed_choice = '0;
    best_left   = '0;
    for (int c = 0; c < int'(N); c++) begin
      logic [ROOM_W:0] left;
      logic            own;
      left = (ROOM_W + 1)'(room_r[c]) - (ROOM_W + 1)'(used_r[c]);
      own  = seed_row.carried && (CLI_W'(seed_row.aff) == CLI_W'(c));
      if (!seeded_r[c] && (own || ((32'(used_r[c]) + 1) <= 32'(room_r[c])))
          && (!seed_found || (left < best_left))) begin
        seed_found  = 1'b1;
        seed_choice = CLI_W'(c);
        best_left   = left;
      end
    end
    own_left = (ROOM_W + 1)'(room_r[CLI_W'(seed_row.aff)])
               - (ROOM_W + 1)'(used_r[CLI_W'(seed_row.aff)]);
    seed_fewer = best_left < own_left;
  end

  // The target is taken one cycle before the decision, from the same state.
  assign seed_target_load = (LOAD_W + 1)'(load_r[seed_choice_r]) + (LOAD_W + 1)'(seed_row.degree);
  assign seed_leave = seed_found_r && (seed_choice_r != CLI_W'(seed_row.aff)) && seed_fewer_r
                      && (32'(seed_target_load) <= 32'(share_r))
                      && (seed_bal_r > SEED_BAL_W'(move_cost_r));

  assign seed_rows_done = (32'(seed_k_r) >= N);
  assign seed_place_re = (phase_r == PH_SEED_ROWS) && (seed_step_r == SEED_READ);
  assign seed_place_raddr = WADDR_W'(seed_row.row >> NB);

  always_ff @(posedge i_clk) begin
    seed_load_add   <= '0;
    seed_rows_add   <= '0;
    seed_load_sub   <= '0;
    seed_rows_sub   <= '0;
    seed_used_sub   <= '0;
    seed_place_we_r <= 1'b0;
    if (phase_r != PH_SEED_ROWS || enter_r) begin
      seed_k_r    <= '0;
      seed_step_r <= SEED_LOOK;
      seeded_r    <= '0;
    end else if (!seed_rows_done) begin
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
          seed_place_we_r                               <= 1'b1;
          seed_place_waddr_r                            <= WADDR_W'(seed_row.row >> NB);
          seed_place_wdata_r                            <= place_rdata[0];
          seed_place_wdata_r[NB'(seed_row.row)].placed  <= 1'b1;
          seed_place_wdata_r[NB'(seed_row.row)].cluster <= CL_W'(seed_cluster_r);
          seed_load_add[seed_cluster_r]                 <= seed_row.degree;
          seed_rows_add[seed_cluster_r]                 <= ROOM_W'(1);
          if (seed_move_r) begin
            seed_load_sub[seed_source_r] <= seed_row.degree;
            seed_rows_sub[seed_source_r] <= ROOM_W'(1);
            seed_used_sub[seed_source_r] <= place_rdata[0][NB'(seed_row.row)].carried
                                            ? '0 : ROOM_W'(1);
          end
          seeded_r[seed_cluster_r] <= 1'b1;
          seed_k_r                 <= seed_k_r + 1'b1;
          seed_step_r              <= SEED_LOOK;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Stops at pass boundaries
  // ---------------------------------------------------------------------------
  logic           [       7:0] seed_levels_r;
  logic           [       7:0] ref_passes_r;
  logic           [PCYC_W-1:0] ref_cycles_r;
  logic           [PCYC_W-1:0] level_commits_r;
  logic           [PCYC_W-1:0] round_moves_r;
  logic           [PCYC_W-1:0] row_moves_r;
  logic           [PCYC_W-1:0] key_moves_r;
  dsk_part_stop_e              stop_r;
  logic                        late_stop;
  dsk_part_stop_e              late_code;
  dsk_part_stop_e              ref_code;
  logic                        ref_go;

  always_comb begin
    late_stop = 1'b0;
    late_code = STOP_NONE;
    if (!win_r.last && near_deadline_r) begin
      late_stop = 1'b1;
      late_code = STOP_DEADLINE;
    end else if (!win_r.last && i_win_valid) begin
      late_stop = 1'b1;
      late_code = STOP_HANDOVER;
    end else if (yield_en_r && i_compute_waiting) begin
      late_stop = 1'b1;
      late_code = STOP_YIELD;
    end
  end

  // ref_go is evaluated in the cycle a refinement pass would start, which
  // is the done cycle of the pass before, so that pass is counted here.
  logic [7:0] passes_now;

  always_comb begin
    logic round_edge;
    passes_now = ref_passes_r + 8'((pass_done && ((phase_r == PH_REF_KEY)
                                                  || (phase_r == PH_REF_ROW))) ? 1 : 0);
    round_edge = !passes_now[0];
    ref_code = STOP_NONE;
    if (32'(ref_cycles_r) >= 32'(budget_r)) begin
      ref_code = STOP_BUDGET;
    end else if (round_edge && (passes_now != '0) && (round_moves_r == '0)) begin
      ref_code = STOP_NO_GAIN;
    end else if ((passes_now >= 8'd2) && late_stop) begin
      ref_code = late_code;
    end
    ref_go = (ref_code == STOP_NONE);
  end

  // ---------------------------------------------------------------------------
  // Phase sequence
  // ---------------------------------------------------------------------------
  logic out_valid_r;
  logic to_out;

  assign out_take = out_valid_r && i_out_ready;
  assign to_out   = !ref_go && (((phase_r == PH_LEFT) && !enter_r && left_done)
                               || (((phase_r == PH_REF_KEY) || (phase_r == PH_REF_ROW))
                                   && pass_done));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_r <= PH_IDLE;
      enter_r <= 1'b0;
    end else begin
      enter_r <= 1'b0;
      unique case (phase_r)
        PH_IDLE: begin
          if (win_take) begin
            phase_r <= PH_BUILD;
            enter_r <= 1'b1;
          end
        end
        PH_BUILD: begin
          if (!enter_r && build_done && !home_clear_we && (settle_r == 3'd7)) begin
            phase_r <= PH_SCATTER;
            enter_r <= 1'b1;
          end
        end
        PH_SCATTER: begin
          if (!enter_r && scatter_done && load_done) begin
            phase_r <= PH_SEED_ROWS;
            enter_r <= 1'b1;
          end
        end
        PH_SEED_ROWS: begin
          if (!enter_r && seed_rows_done && !seed_place_we_r) begin
            phase_r <= PH_SEED_KEY;
            enter_r <= 1'b1;
          end
        end
        PH_SEED_KEY: begin
          if (pass_done) begin
            phase_r <= PH_SEED_ROW;
            enter_r <= 1'b1;
          end
        end
        PH_SEED_ROW: begin
          if (pass_done) begin
            enter_r <= 1'b1;
            if ((level_commits_r == '0) || (32'(placed) >= 32'(win_r.nrows)) || late_stop) begin
              phase_r <= PH_LEFT;
            end else begin
              phase_r <= PH_SEED_KEY;
            end
          end
        end
        PH_LEFT: begin
          if (!enter_r && left_done) begin
            enter_r <= 1'b1;
            phase_r <= ref_go ? PH_REF_KEY : PH_OUT;
          end
        end
        PH_REF_KEY: begin
          if (pass_done) begin
            enter_r <= 1'b1;
            phase_r <= ref_go ? PH_REF_ROW : PH_OUT;
          end
        end
        PH_REF_ROW: begin
          if (pass_done) begin
            enter_r <= 1'b1;
            phase_r <= ref_go ? PH_REF_KEY : PH_OUT;
          end
        end
        PH_OUT: begin
          if (!enter_r && out_done) begin
            phase_r <= PH_OFFER;
          end
        end
        PH_OFFER: begin
          if (out_take) begin
            phase_r <= PH_IDLE;
          end
        end
        default: phase_r <= PH_IDLE;
      endcase
    end
  end

  assign build_start   = enter_r && (phase_r == PH_BUILD);
  assign scatter_start = enter_r && (phase_r == PH_SCATTER);
  assign load_start    = scatter_start;
  assign left_start    = enter_r && (phase_r == PH_LEFT);
  assign out_start     = enter_r && (phase_r == PH_OUT);
  assign pass_start    = enter_r && pass_phase;

  always_comb begin
    unique case (phase_r)
      PH_SEED_KEY: pass_kind = PASS_SEED_KEY;
      PH_SEED_ROW: pass_kind = PASS_SEED_ROW;
      PH_REF_KEY:  pass_kind = PASS_REF_KEY;
      default:     pass_kind = PASS_REF_ROW;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Status counters
  // ---------------------------------------------------------------------------
  dsk_part_stat_t stat_r;
  logic [PCYC_W-1:0] pass_len_r;

  always_ff @(posedge i_clk) begin
    if (win_take) begin
      stat_r          <= '0;
      seed_levels_r   <= '0;
      ref_passes_r    <= '0;
      ref_cycles_r    <= '0;
      level_commits_r <= '0;
      round_moves_r   <= '0;
      row_moves_r     <= '0;
      key_moves_r     <= '0;
      stop_r          <= STOP_NONE;
      pass_len_r      <= '0;
    end else begin
      unique case (phase_r)
        PH_BUILD: stat_r.build_cycles <= stat_r.build_cycles + 1'b1;
        PH_SCATTER: stat_r.scatter_cycles <= stat_r.scatter_cycles + 1'b1;
        PH_SEED_ROWS, PH_SEED_KEY, PH_SEED_ROW: stat_r.seed_cycles <= stat_r.seed_cycles + 1'b1;
        PH_LEFT: stat_r.left_cycles <= stat_r.left_cycles + 1'b1;
        PH_REF_KEY, PH_REF_ROW: begin
          stat_r.refine_cycles <= stat_r.refine_cycles + 1'b1;
          ref_cycles_r         <= ref_cycles_r + 1'b1;
        end
        PH_OUT: stat_r.out_cycles <= stat_r.out_cycles + 1'b1;
        default: ;
      endcase

      if (pass_start) begin
        pass_len_r <= '0;
      end else if (pass_phase) begin
        pass_len_r <= pass_len_r + 1'b1;
      end

      if (pass_start && (phase_r == PH_SEED_ROW)) begin
        level_commits_r <= '0;
      end else if (phase_r == PH_SEED_ROW) begin
        level_commits_r <= level_commits_r + PCYC_W'(pass_commits);
      end

      if (pass_start && (phase_r == PH_REF_KEY)) begin
        round_moves_r <= '0;
      end else if ((phase_r == PH_REF_KEY) || (phase_r == PH_REF_ROW)) begin
        round_moves_r <= round_moves_r + PCYC_W'(pass_commits);
      end

      if (phase_r == PH_REF_ROW) begin
        row_moves_r <= row_moves_r + PCYC_W'(pass_commits);
      end
      if (phase_r == PH_REF_KEY) begin
        key_moves_r <= key_moves_r + PCYC_W'(pass_commits);
      end

      if (pass_done) begin
        stat_r.pass_cycles <= pass_len_r + 1'b1;
        stat_r.edges       <= stat_r.edges + EDGE_W'(win_r.nnz);
        if (phase_r == PH_SEED_ROW) begin
          seed_levels_r <= seed_levels_r + 1'b1;
        end
        if ((phase_r == PH_REF_KEY) || (phase_r == PH_REF_ROW)) begin
          ref_passes_r <= ref_passes_r + 1'b1;
        end
      end

      if (to_out) begin
        stop_r <= ref_code;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
    end else if ((phase_r == PH_OUT) && !enter_r && out_done) begin
      out_valid_r <= 1'b1;
    end else if (i_out_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((phase_r == PH_OUT) && !enter_r && out_done) begin
      o_out.win     <= win_r;
      o_out.rows    <= '0;
      o_out.carried <= '0;
      o_out.leaving <= '0;
      for (int c = 0; c < int'(N); c++) begin
        o_out.rows[c]    <= out_listed[c];
        o_out.carried[c] <= out_kept[c];
        o_out.leaving[c] <= out_leaving[c];
      end
      o_stat               <= stat_r;
      o_stat.seed_levels   <= seed_levels_r;
      o_stat.refine_passes <= ref_passes_r;
      o_stat.row_moves     <= row_moves_r;
      o_stat.key_moves     <= key_moves_r;
      o_stat.deadline      <= deadline_r;
      o_stat.stop          <= stop_r;
    end
  end

  assign o_out_valid = out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_job_start) begin
      prev_rows_r <= '0;
    end else if (out_take) begin
      prev_rows_r <= rows_r;
    end
  end

  // List ports carry no cluster bits above the build.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_tap.value};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_pass_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) pass_start |-> !pass_busy);
  // dsk_part_pass keeps its own copy of the loads and room used, which
  // follows only its own changes while it runs.
  a_pass_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    pass_busy |-> ((build_load_add == '0) && (build_used_add == '0) && (seed_load_add == '0)
                   && (seed_load_sub == '0) && (seed_rows_add == '0) && (seed_used_sub == '0)
                   && (left_load_add == '0) && (left_rows_add == '0)));
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
      o_out
  )));
  a_win_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    win_take |-> ((32'(i_win.nrows) <= WINDOW_NNZ) && (i_win.nrows != '0)
                  && (i_win.nnz != '0) && (32'(i_win.nnz) <= WINDOW_NNZ)));
  a_tap_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_tap_valid && (phase_r != PH_IDLE)) |-> (i_tap.buf_sel != win_r.buf_sel));
  a_all_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    out_start |-> (32'(placed) == 32'(win_r.nrows)));
  for (genvar c = 0; c < int'(N); c++) begin : g_cluster_assert
    a_listed_rows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (phase_r == PH_OFFER) |-> (out_listed[c] == rows_r[c]));
    a_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ((phase_r == PH_OFFER) && (rows_cap_r <= ROOM_W'(1 << SLOT_W))) |->
      ((used_r[c] <= room_r[c]) || (rows_r[c] <= rows_cap_r)));
    a_load_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (phase_r == PH_OFFER) |-> (32'(load_r[c]) <= 32'(win_r.nnz)));
  end
`endif

endmodule
