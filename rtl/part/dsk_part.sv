// =============================================================================
// dsk_part.sv : window output rows onto clusters
// =============================================================================

module dsk_part
  import dsk_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 8,
    parameter int unsigned WINDOW_NNZ = 2048,
    parameter int unsigned N_PORTS    = 2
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

    // window buffer reads
    output logic          [N_PORTS-1:0] o_row_rd_en,
    output dsk_win_rd_t   [N_PORTS-1:0] o_row_rd,
    input  dsk_row_info_t [N_PORTS-1:0] i_row_rd_data,
    output logic          [N_PORTS-1:0] o_key_rd_en,
    output dsk_win_rd_t   [N_PORTS-1:0] o_key_rd,
    input  dsk_key_info_t [N_PORTS-1:0] i_key_rd_data,

    // record tap of the window fill
    input logic            i_tap_valid,
    input logic            i_tap_buf,
    input logic [ID_W-1:0] i_tap_index,
    input logic [ID_W-1:0] i_tap_row_id,
    input logic [ID_W-1:0] i_tap_key_id,
    input logic            i_tap_link,
    input logic [ID_W-1:0] i_tap_tail,
    input logic            i_tap_key_link,
    input logic [ID_W-1:0] i_tap_key_tail,

    // resident-row directory of dsk_sched
    output logic             o_res_rd_en,
    output logic [KEY_W-1:0] o_res_rd_okey,
    input  logic             i_res_rd_hit,
    input  logic [ CL_W-1:0] i_res_rd_cluster,

    // partitioned window out
    output logic          o_out_valid,
    input  logic          i_out_ready,
    output dsk_part_out_t o_out,

    // per-cluster row and leaving lists
    input  logic                    i_list_rd_en,
    input  dsk_list_rd_t            i_list_rd,
    output logic         [ID_W-1:0] o_list_rd_data,

    input logic i_compute_waiting
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned CL_IDX_W = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1;
  localparam int unsigned NB = $clog2(N_CLUSTERS);
  localparam int unsigned WIN_IDX_W = $clog2(WINDOW_NNZ);
  localparam int unsigned LIST_DEPTH = ((1 << SLOT_W) < WINDOW_NNZ) ? (1 << SLOT_W) : WINDOW_NNZ;
  localparam int unsigned LIST_IDX_W = $clog2(LIST_DEPTH);
  localparam int unsigned LIST_WORDS = 2 * (1 << CL_IDX_W) * LIST_DEPTH;
  localparam int unsigned ROOM_W = SLOT_W + 1;
  localparam int unsigned CAP_W = 20;
  localparam int unsigned TIME_W = 20;
  localparam int unsigned KINFO_W = WIN_IDX_W + CNT_W;
  // fixed cycles of the leftover, refinement exit and list passes
  localparam int unsigned STOP_MARGIN = 16;
  localparam int unsigned OFFER_SLACK = 4;

  typedef enum logic [1:0] {
    S_IDLE,
    S_RUN,
    S_LIST,
    S_OFFER
  } state_e;

  // ---------------------------------------------------------------------------
  // Window take and per-window constants
  // ---------------------------------------------------------------------------
  state_e                                     state_r;
  dsk_win_info_t                              win_r;
  logic                                       win_take;
  logic          [    ROOM_W-1:0]             rows_cap_r;
  logic          [     LPR_W-1:0]             c_lines_r;
  logic          [           1:0]             prod_log2_r;
  logic          [          16:0]             edge_weight_r;
  logic          [          15:0]             lambda_bal_r;
  logic          [          15:0]             move_cost_r;
  logic          [          15:0]             budget_r;
  logic          [          15:0]             cap_r;
  logic                                       yield_en_r;
  logic          [N_CLUSTERS-1:0][ROOM_W-1:0] prev_rows_r;
  logic          [N_CLUSTERS-1:0][ROOM_W-1:0] room_r;
  logic          [     CNT_W-1:0]             share_r;
  logic          [     CAP_W-1:0]             capload_r;
  logic          [N_CLUSTERS-1:0][ CNT_W-1:0] seed_pos_r;
  logic          [N_CLUSTERS-1:0]             seed_region_r;
  logic          [    TIME_W-1:0]             compute_est_r;
  logic          [    TIME_W-1:0]             deadline_r;
  logic          [    TIME_W-1:0]             elapsed_r;
  logic                                       engine_start;

  assign o_win_ready  = i_rst_n && (state_r == S_IDLE) && !i_stop && !i_flush;
  assign win_take     = i_win_valid && o_win_ready;
  assign engine_start = win_take;

  always_ff @(posedge i_clk) begin
    if (win_take) begin
      win_r         <= i_win;
      rows_cap_r    <= i_cfg.c_rows_cap;
      c_lines_r     <= i_cfg.c_lines;
      prod_log2_r   <= i_cfg.prod_log2;
      edge_weight_r <= 17'(i_regs.alpha) + 17'(i_regs.lambda_cut);
      lambda_bal_r  <= i_regs.lambda_bal;
      move_cost_r   <= i_regs.move_cost;
      budget_r      <= i_regs.budget;
      cap_r         <= i_regs.cap;
      yield_en_r    <= i_regs.yield_en;
      for (int c = 0; c < int'(N_CLUSTERS); c++) begin
        room_r[c] <= i_cfg.c_rows_cap - (i_win.has_prev ? prev_rows_r[c] : '0);
      end
    end
  end

  // Second cycle: shares, caps and seed positions from the registered window
  always_ff @(posedge i_clk) begin
    logic [CNT_W+16-1:0] cap_product;
    logic [  TIME_W-1:0] compute_product;
    cap_product     = (CNT_W + 16)'(cap_r) * (CNT_W + 16)'(win_r.nnz);
    compute_product = TIME_W'(c_lines_r) * TIME_W'(win_r.nnz);
    share_r       <= CNT_W'((32'(win_r.nnz) + N_CLUSTERS - 1) >> NB);
    capload_r     <= CAP_W'(cap_product >> (8 + NB));
    compute_est_r <= (compute_product >> NB) >> prod_log2_r;
    for (int g = 0; g < int'(N_CLUSTERS); g++) begin
      seed_pos_r[g]    <= CNT_W'((32'(g) * 32'(win_r.nrows)) >> NB);
      seed_region_r[g] <= 32'(g) < 32'(win_r.nrows);
    end
  end

  // Third cycle: the deadline, 2 x max(fill, compute) - fill - schedule
  always_ff @(posedge i_clk) begin
    logic [TIME_W-1:0] fill;
    logic [TIME_W-1:0] longer;
    fill   = TIME_W'(win_r.nnz);
    longer = (compute_est_r > fill) ? compute_est_r : fill;
    deadline_r <= (longer << 1) - fill - (fill >> NB);
  end

  // Fourth cycle: the stop time, which leaves the list pass its R cycles
  logic [TIME_W-1:0] stop_at_r;

  always_ff @(posedge i_clk) begin
    logic [TIME_W-1:0] list_reserve;
    list_reserve = TIME_W'(win_r.nrows) + TIME_W'(STOP_MARGIN);
    stop_at_r <= (deadline_r > list_reserve) ? deadline_r - list_reserve : '0;
  end

  // The stop compare is made one cycle ahead on the next count, so the flag
  // leaves a flop. The rows still ahead of the leftover pass move the stop
  // earlier. Their count is one cycle old, which can only stop early,
  // because it never rises after the load. The constants settle by cycle
  // 4, before the first row decision, and the flag is low until then.
  logic [TIME_W-1:0] elapsed_nxt;
  logic              deadline_hit_r;
  logic              deadline_hit;
  logic [   CNT_W:0] pending;

  assign elapsed_nxt = (elapsed_r != '1) ? elapsed_r + 1'b1 : elapsed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      elapsed_r      <= '0;
      deadline_hit_r <= 1'b0;
    end else if (win_take) begin
      elapsed_r      <= '0;
      deadline_hit_r <= 1'b0;
    end else begin
      elapsed_r      <= elapsed_nxt;
      deadline_hit_r <= (elapsed_nxt >= 4) && ((elapsed_nxt + TIME_W'(pending)) >= stop_at_r);
    end
  end

  assign deadline_hit = deadline_hit_r;

  // ---------------------------------------------------------------------------
  // Load: window reads
  // ---------------------------------------------------------------------------
  logic             loading_r;
  logic [CNT_W-1:0] row_issue_r;
  logic [CNT_W-1:0] key_issue_r;
  logic             row_rd_fire;
  logic             key_rd_fire;
  logic [      1:0] key_rd_lane;

  assign row_rd_fire = loading_r && (row_issue_r != win_r.nrows) && !i_stop;
  assign key_rd_fire = loading_r && (key_issue_r < win_r.nkeys) && !i_stop;
  assign key_rd_lane = {key_rd_fire && ((key_issue_r + 1'b1) < win_r.nkeys), key_rd_fire};

  always_comb begin
    o_row_rd_en         = '0;
    o_row_rd            = '0;
    o_key_rd_en         = '0;
    o_key_rd            = '0;
    o_row_rd_en[0]      = row_rd_fire;
    o_row_rd[0].buf_sel = win_r.buf_sel;
    o_row_rd[0].addr    = ID_W'(row_issue_r);
    for (int p = 0; p < 2; p++) begin
      o_key_rd_en[p]      = key_rd_lane[p];
      o_key_rd[p].buf_sel = win_r.buf_sel;
      o_key_rd[p].addr    = ID_W'(key_issue_r) + ID_W'(p);
    end
  end

  // read tags, WIN_RD_LAT cycles deep
  logic [2:1]            row_tag_valid_r;
  logic [2:1][CNT_W-1:0] row_tag_r;
  logic [2:1][      1:0] key_tag_valid_r;
  logic [2:1][CNT_W-1:0] key_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      row_tag_valid_r <= '0;
      key_tag_valid_r <= '0;
    end else begin
      row_tag_valid_r <= {row_tag_valid_r[1], row_rd_fire};
      key_tag_valid_r <= {key_tag_valid_r[1], key_rd_lane};
    end
  end

  always_ff @(posedge i_clk) begin
    row_tag_r <= {row_tag_r[1], row_issue_r};
    key_tag_r <= {key_tag_r[1], key_issue_r};
  end

  // ---------------------------------------------------------------------------
  // Load: keys into the engine
  // ---------------------------------------------------------------------------
  logic [1:0]                eng_key_we;
  logic [1:0][WIN_IDX_W-1:0] eng_key_waddr;
  logic [1:0][  KINFO_W-1:0] eng_key_wdata;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      // The key itself plays no part in the partition.
      /* verilator lint_off UNUSEDSIGNAL */
      dsk_key_info_t key;
      /* verilator lint_on UNUSEDSIGNAL */
      key = i_key_rd_data[p];
      eng_key_we[p] = key_tag_valid_r[2][p];
      eng_key_waddr[p] = WIN_IDX_W'(key_tag_r[2]) + WIN_IDX_W'(p);
      eng_key_wdata[p] = {key.head[WIN_IDX_W-1:0], key.degree};
    end
  end

  // ---------------------------------------------------------------------------
  // Load: rows, with the carried cluster or the directory's affinity
  // ---------------------------------------------------------------------------
  dsk_row_info_t                  row_info;
  logic                           assign_re;
  logic          [  CL_IDX_W-1:0] assign_rdata;
  logic                           assign_we;
  logic          [   WIN_IDX_W:0] assign_waddr;
  logic          [  CL_IDX_W-1:0] assign_wdata;
  logic                           row3_valid_r;
  logic                           row4_valid_r;
  dsk_row_info_t                  row3_info_r;
  dsk_row_info_t                  row4_info_r;
  logic          [ WIN_IDX_W-1:0] row3_id_r;
  logic          [ WIN_IDX_W-1:0] row4_id_r;
  logic          [  CL_IDX_W-1:0] row4_prev_cluster_r;
  logic                           row5_valid_r;
  dsk_row_info_t                  row5_info_r;
  logic          [ WIN_IDX_W-1:0] row5_id_r;
  logic                           row5_aff_valid_r;
  logic          [  CL_IDX_W-1:0] row5_aff_r;
  logic          [N_CLUSTERS-1:0] row5_aff_hot_r;
  logic          [N_CLUSTERS-1:0] row5_seed_ok_r;
  logic                           row4_aff_valid;
  logic          [  CL_IDX_W-1:0] row4_aff;

  assign row_info      = i_row_rd_data[0];
  assign assign_re     = row_tag_valid_r[2] && row_info.carry;
  assign o_res_rd_en   = row_tag_valid_r[2] && !row_info.carry;
  assign o_res_rd_okey = row_info.okey;

  dsk_ram_1r1w #(
      .WIDTH(CL_IDX_W),
      .DEPTH(2 * WINDOW_NNZ)
  ) u_assign (
      .i_clk  (i_clk),
      .i_re   (assign_re),
      .i_raddr({!win_r.buf_sel, row_info.prev_row[WIN_IDX_W-1:0]}),
      .o_rdata(assign_rdata),
      .i_we   (assign_we),
      .i_waddr(assign_waddr),
      .i_wdata(assign_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      row3_valid_r <= 1'b0;
      row4_valid_r <= 1'b0;
      row5_valid_r <= 1'b0;
    end else begin
      row3_valid_r <= row_tag_valid_r[2];
      row4_valid_r <= row3_valid_r;
      row5_valid_r <= row4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    row3_info_r         <= row_info;
    row3_id_r           <= WIN_IDX_W'(row_tag_r[2]);
    row4_info_r         <= row3_info_r;
    row4_id_r           <= row3_id_r;
    row4_prev_cluster_r <= assign_rdata;
  end

  // The affinity, from the assignment table or the directory answer, is
  // registered with its one-hot form before it steers any placement, so the
  // lookup path ends at a flop instead of in the cluster counters.
  assign row4_aff_valid = row4_info_r.carry || (row4_valid_r && i_res_rd_hit);
  assign row4_aff = row4_info_r.carry ? row4_prev_cluster_r : i_res_rd_cluster[CL_IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    row5_info_r      <= row4_info_r;
    row5_id_r        <= row4_id_r;
    row5_aff_valid_r <= row4_aff_valid;
    row5_aff_r       <= row4_aff;
    for (int g = 0; g < int'(N_CLUSTERS); g++) begin
      row5_aff_hot_r[g] <= row4_aff_valid && (row4_aff == CL_IDX_W'(g));
      row5_seed_ok_r[g] <= seed_region_r[g] && (seed_pos_r[g] <= CNT_W'(row4_id_r));
    end
  end

  logic load_busy;
  logic load_done;

  assign load_busy = (row_issue_r != win_r.nrows) || (key_issue_r < win_r.nkeys)
                     || (|row_tag_valid_r) || (|key_tag_valid_r)
                     || row3_valid_r || row4_valid_r
                     || row5_valid_r;
  assign load_done = loading_r && !load_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      loading_r   <= 1'b0;
      row_issue_r <= '0;
      key_issue_r <= '0;
    end else begin
      if (win_take) begin
        loading_r   <= 1'b1;
        row_issue_r <= '0;
        key_issue_r <= '0;
      end else if (load_done) begin
        loading_r <= 1'b0;
      end
      if (row_rd_fire) begin
        row_issue_r <= row_issue_r + 1'b1;
      end
      if (key_rd_fire) begin
        key_issue_r <= key_issue_r + CNT_W'(2);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  logic                              out_rd_en;
  logic [ WIN_IDX_W-1:0]             out_rd_row;
  logic [  CL_IDX_W-1:0]             out_cluster;
  logic                              out_aff_valid;
  logic [  CL_IDX_W-1:0]             out_aff;
  logic                              engine_done;
  logic [N_CLUSTERS-1:0][ROOM_W-1:0] engine_rows;
  logic [N_CLUSTERS-1:0][ROOM_W-1:0] engine_kept;
  // Loads, room used and phase flags are watched by the testbench.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_CLUSTERS-1:0][ CNT_W-1:0] engine_load;
  logic [N_CLUSTERS-1:0][ROOM_W-1:0] engine_used;
  logic                              seed_active;
  logic                              refine_active;
  logic [          15:0]             moves;
  /* verilator lint_on UNUSEDSIGNAL */

  dsk_part_engine #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_engine (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_stop           (i_stop),
      .i_start          (engine_start),
      .i_nrows          (win_r.nrows),
      .i_nkeys          (win_r.nkeys),
      .i_share          (share_r),
      .i_capload        (capload_r),
      .i_room           (room_r),
      .i_rows_cap       (rows_cap_r),
      .i_edge_weight    (edge_weight_r),
      .i_lambda_bal     (lambda_bal_r),
      .i_move_cost      (move_cost_r),
      .i_budget         (budget_r),
      .i_yield_en       (yield_en_r),
      .i_compute_waiting(i_compute_waiting),
      .i_deadline       (deadline_hit),
      .i_buf_sel        (win_r.buf_sel),
      .i_tap_we         (i_tap_valid && i_rst_n),
      .i_tap_buf        (i_tap_buf),
      .i_tap_index      (WIN_IDX_W'(i_tap_index)),
      .i_tap_row_id     (WIN_IDX_W'(i_tap_row_id)),
      .i_tap_key_id     (WIN_IDX_W'(i_tap_key_id)),
      .i_tap_link       (i_tap_link),
      .i_tap_tail       (WIN_IDX_W'(i_tap_tail)),
      .i_tap_key_link   (i_tap_key_link),
      .i_tap_key_tail   (WIN_IDX_W'(i_tap_key_tail)),
      .i_key_we         (eng_key_we),
      .i_key_waddr      (eng_key_waddr),
      .i_key_wdata      (eng_key_wdata),
      .i_row_valid      (row5_valid_r),
      .i_row_id         (row5_id_r),
      .i_row_head       (row5_info_r.head[WIN_IDX_W-1:0]),
      .i_row_degree     (row5_info_r.degree),
      .i_row_carried    (row5_info_r.carry),
      .i_row_aff_valid  (row5_aff_valid_r),
      .i_row_aff        (row5_aff_r),
      .i_row_aff_hot    (row5_aff_hot_r),
      .i_row_seed_ok    (row5_seed_ok_r),
      .i_load_done      (load_done),
      .i_out_rd_en      (out_rd_en),
      .i_out_rd_row     (out_rd_row),
      .o_out_cluster    (out_cluster),
      .o_out_aff_valid  (out_aff_valid),
      .o_out_aff        (out_aff),
      .o_done           (engine_done),
      .o_rows           (engine_rows),
      .o_kept           (engine_kept),
      .o_load           (engine_load),
      .o_used           (engine_used),
      .o_pending        (pending),
      .o_seed_active    (seed_active),
      .o_refine_active  (refine_active),
      .o_moves          (moves)
  );

  // ---------------------------------------------------------------------------
  // List pass: row lists, leaving lists and the assignment table
  // ---------------------------------------------------------------------------
  // Three stages: the placement read, the list counters on registered read
  // data, and the array writes from registered addresses. The read data and
  // the write addresses each fan out to every tile of an array, so neither
  // shares a cycle with the counters.
  logic [     CNT_W-1:0]             list_row_r;
  logic                              list_data_valid_r;
  logic [ WIN_IDX_W-1:0]             list_data_row_r;
  logic                              list_b_valid_r;
  logic [ WIN_IDX_W-1:0]             list_b_row_r;
  logic [  CL_IDX_W-1:0]             list_b_cluster_r;
  logic [  CL_IDX_W-1:0]             list_b_aff_r;
  logic                              list_b_kept_r;
  logic                              list_b_leave_r;
  logic                              list_c_valid_r;
  logic                              list_c_leave_r;
  logic [ WIN_IDX_W-1:0]             list_c_row_r;
  logic [  CL_IDX_W-1:0]             list_c_cluster_r;
  logic [LIST_IDX_W-1:0]             list_c_index_r;
  logic [  CL_IDX_W-1:0]             list_c_aff_r;
  logic [LIST_IDX_W-1:0]             list_c_leave_index_r;
  logic [N_CLUSTERS-1:0][ROOM_W-1:0] kept_next_r;
  logic [N_CLUSTERS-1:0][ROOM_W-1:0] other_next_r;
  logic [N_CLUSTERS-1:0][ROOM_W-1:0] leave_next_r;
  logic [    ROOM_W-1:0]             list_index;
  logic                              list_busy;

  assign out_rd_en  = (state_r == S_LIST) && (list_row_r != win_r.nrows);
  assign out_rd_row = WIN_IDX_W'(list_row_r);
  assign list_busy  = out_rd_en || list_data_valid_r || list_b_valid_r || list_c_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      list_data_valid_r <= 1'b0;
      list_b_valid_r    <= 1'b0;
      list_c_valid_r    <= 1'b0;
    end else begin
      list_data_valid_r <= out_rd_en;
      list_b_valid_r    <= list_data_valid_r;
      list_c_valid_r    <= list_b_valid_r;
    end
  end

  // Every row that may be resident on its cluster heads that cluster's
  // list, so dsk_sched looks it up before it takes any victim there.
  always_ff @(posedge i_clk) begin
    list_data_row_r  <= WIN_IDX_W'(list_row_r);
    list_b_row_r     <= list_data_row_r;
    list_b_cluster_r <= out_cluster;
    list_b_aff_r     <= out_aff;
    list_b_kept_r    <= out_aff_valid && (out_aff == out_cluster);
    list_b_leave_r   <= out_aff_valid && (out_aff != out_cluster);
  end

  assign list_index = list_b_kept_r ? kept_next_r[list_b_cluster_r]
                                    : other_next_r[list_b_cluster_r];

  always_ff @(posedge i_clk) begin
    list_c_row_r         <= list_b_row_r;
    list_c_cluster_r     <= list_b_cluster_r;
    list_c_index_r       <= list_index[LIST_IDX_W-1:0];
    list_c_aff_r         <= list_b_aff_r;
    list_c_leave_index_r <= leave_next_r[list_b_aff_r][LIST_IDX_W-1:0];
    list_c_leave_r       <= list_b_valid_r && list_b_leave_r;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_RUN) begin
      list_row_r   <= '0;
      kept_next_r  <= '0;
      other_next_r <= engine_kept;
      leave_next_r <= '0;
    end else begin
      if (out_rd_en) begin
        list_row_r <= list_row_r + 1'b1;
      end
      if (list_b_valid_r) begin
        if (list_b_kept_r) begin
          kept_next_r[list_b_cluster_r] <= kept_next_r[list_b_cluster_r] + 1'b1;
        end else begin
          other_next_r[list_b_cluster_r] <= other_next_r[list_b_cluster_r] + 1'b1;
        end
        if (list_b_leave_r) begin
          leave_next_r[list_b_aff_r] <= leave_next_r[list_b_aff_r] + 1'b1;
        end
      end
    end
  end

  assign assign_we    = list_c_valid_r;
  assign assign_waddr = {win_r.buf_sel, list_c_row_r};
  assign assign_wdata = list_c_cluster_r;

  // ---------------------------------------------------------------------------
  // Row and leaving lists, read back by dsk_sched
  // ---------------------------------------------------------------------------
  logic [1:0][              ID_W-1:0] list_rdata;
  logic                               list_rd_valid_r;
  logic                               list_rd_leave_r;
  logic [1:0]                         list_we;
  logic [1:0][$clog2(LIST_WORDS)-1:0] list_waddr;

  assign list_we[0]    = list_c_valid_r;
  assign list_waddr[0] = {win_r.buf_sel, list_c_cluster_r, list_c_index_r};
  assign list_we[1]    = list_c_leave_r;
  assign list_waddr[1] = {win_r.buf_sel, list_c_aff_r, list_c_leave_index_r};

  for (genvar l = 0; l < 2; l++) begin : g_list
    dsk_ram_1r1w #(
        .WIDTH(ID_W),
        .DEPTH(LIST_WORDS)
    ) u_list (
        .i_clk(i_clk),
        .i_re(i_list_rd_en && (i_list_rd.leave == 1'(l))),
        .i_raddr({
          i_list_rd.buf_sel, i_list_rd.cluster[CL_IDX_W-1:0], i_list_rd.index[LIST_IDX_W-1:0]
        }),
        .o_rdata(list_rdata[l]),
        .i_we(list_we[l]),
        .i_waddr(list_waddr[l]),
        .i_wdata(ID_W'(list_c_row_r))
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_rd_valid_r <= 1'b0;
    end else begin
      list_rd_valid_r <= i_list_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_list_rd_en) begin
      list_rd_leave_r <= i_list_rd.leave;
    end
    if (list_rd_valid_r) begin
      o_list_rd_data <= list_rdata[list_rd_leave_r];
    end
  end

  // ---------------------------------------------------------------------------
  // Window control
  // ---------------------------------------------------------------------------
  logic out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r     <= S_IDLE;
      prev_rows_r <= '0;
    end else begin
      if (i_job_start) begin
        prev_rows_r <= '0;
      end
      unique case (state_r)
        S_IDLE: begin
          if (win_take) begin
            state_r <= S_RUN;
          end
        end
        S_RUN: begin
          if (engine_done && !loading_r) begin
            state_r <= S_LIST;
          end
        end
        S_LIST: begin
          if (!list_busy) begin
            state_r     <= S_OFFER;
            prev_rows_r <= engine_rows;
          end
        end
        S_OFFER: begin
          if (!out_valid_r) begin
            state_r <= S_IDLE;
          end
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
    end else if (state_r == S_LIST && !list_busy) begin
      out_valid_r <= 1'b1;
    end else if (i_out_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_LIST && !list_busy) begin
      o_out.win     <= win_r;
      o_out.rows    <= '0;
      o_out.carried <= '0;
      o_out.leaving <= '0;
      for (int c = 0; c < int'(N_CLUSTERS); c++) begin
        o_out.rows[c]    <= engine_rows[c];
        o_out.carried[c] <= engine_kept[c];
        o_out.leaving[c] <= leave_next_r[c];
      end
    end
  end

  assign o_out_valid = out_valid_r;

  // Port 1 of the row reads and the cluster bits above the build are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{
    i_row_rd_data[N_PORTS-1:1],
    i_res_rd_cluster,
    i_list_rd.cluster,
    i_list_rd.index,
    i_cfg,
    row_info.okey,
    row_info.head,
    row_info.degree,
    row5_info_r.okey,
    row5_info_r.prev_row,
    row3_info_r,
    i_key_rd_data,
    i_tap_index,
    i_tap_row_id,
    i_tap_key_id,
    i_tap_tail,
    i_tap_key_tail
  };
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Every row listed exactly once per window
  logic [WINDOW_NNZ-1:0] listed_r;
  logic [    TIME_W-1:0] load_end_r;
  logic [    TIME_W-1:0] refine_end_r;
  logic                  refine_seen_r;

  always_ff @(posedge i_clk) begin
    if (win_take) begin
      listed_r <= '0;
    end else if (list_b_valid_r) begin
      listed_r[list_b_row_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (win_take) begin
      refine_seen_r <= 1'b0;
    end else if (load_done) begin
      load_end_r <= elapsed_r;
    end
    if (state_r == S_RUN && engine_done && !refine_seen_r) begin
      refine_seen_r <= 1'b1;
      refine_end_r  <= elapsed_r;
    end
  end

  a_ports :
  assert property (@(posedge i_clk) N_PORTS >= 2);
  a_list_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    list_b_valid_r |-> !listed_r[list_b_row_r]);
  a_all_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (state_r == S_OFFER) |-> (listed_r == ((WINDOW_NNZ)'(1) << win_r.nrows) - 1'b1));
  a_list_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    list_b_valid_r |-> (32'(list_index) < LIST_DEPTH)
                       && (32'(leave_next_r[list_b_aff_r]) < LIST_DEPTH));
  a_rows_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    list_b_valid_r |-> (list_index < rows_cap_r));
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
      o_out
  )));
  a_win_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    win_take |-> ((32'(i_win.nrows) <= WINDOW_NNZ) && (i_win.nrows != '0)
                  && (32'(i_win.nnz) <= WINDOW_NNZ)));
  a_tap_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_tap_valid && (state_r != S_IDLE)) |-> (i_tap_buf != win_r.buf_sel));
  a_tap_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tap_valid |-> (32'(i_tap_index) < WINDOW_NNZ) && (32'(i_tap_row_id) < WINDOW_NNZ)
                    && (32'(i_tap_key_id) < WINDOW_NNZ));
  a_list_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_list_rd_en |-> ((32'(i_list_rd.cluster) < N_CLUSTERS)
                      && (32'(i_list_rd.index) < LIST_DEPTH)));
  a_load_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_stop)
    load_done |-> (32'(elapsed_r) <= ((32'(win_r.nrows) > ((32'(win_r.nkeys) + 1) >> 1))
                                      ? 32'(win_r.nrows) : ((32'(win_r.nkeys) + 1) >> 1)) + 9));
  a_seed_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_stop)
    seed_active |-> (32'(elapsed_r) <= ((32'(deadline_r) > 32'(load_end_r))
                                        ? 32'(deadline_r) : 32'(load_end_r)) + 2));
  a_refine_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_stop)
    refine_active |-> (elapsed_r <= deadline_r) || $rose(
      refine_active
  ));
  // A window is offered by T plus a constant, unless the load, the leftover
  // list and the list pass alone run past T.
  logic [TIME_W-1:0] pending_load_r;
  logic [      31:0] offer_floor;

  always_ff @(posedge i_clk) begin
    if (load_done) begin
      pending_load_r <= TIME_W'(pending);
    end
  end

  assign offer_floor = 32'(load_end_r) + 32'(pending_load_r) + 32'(win_r.nrows) + STOP_MARGIN;

  a_offer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_stop)
    ((state_r == S_LIST) && !list_busy)
    |-> (32'(elapsed_r) <= ((32'(deadline_r) > offer_floor) ? 32'(deadline_r) : offer_floor)
                           + OFFER_SLACK));
  a_list_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_stop)
    ((state_r == S_LIST) && !list_busy)
    |-> (32'(elapsed_r) <= 32'(refine_end_r) + 32'(win_r.nrows) + 10));
`endif

endmodule
