// =============================================================================
// fv_sched.sv : dsk_sched issue-once and issue-bound proof harness
// =============================================================================

module fv_sched
  import dsk_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 2,
    parameter int unsigned WINDOW_NNZ = 16,
    parameter int unsigned ACC_LINES = 8,
    parameter int unsigned BOUND_BASE = 25,
    parameter int unsigned BOUND_NNZ = 3,
    localparam int unsigned ROW_W = $clog2(WINDOW_NNZ),
    localparam int unsigned CLI_W = $clog2(N_CLUSTERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // free window stimulus, taken when the window is handed over
    input logic                                      i_part_valid,
    input logic          [       ROW_W:0]            i_nnz,
    input logic          [       ROW_W:0]            i_nrows,
    input logic                                      i_last,
    input logic          [WINDOW_NNZ-1:0][ROW_W-1:0] i_rec_row,
    input logic          [WINDOW_NNZ-1:0][CLI_W-1:0] i_row_cluster,
    input logic          [WINDOW_NNZ-1:0]            i_carry,
    input logic          [WINDOW_NNZ-1:0][ROW_W-1:0] i_prev_row,
    input dsk_key_info_t [KEY_LANES-1:0]             i_key_rd_data,

    // free consumer stimulus
    input logic                  i_key_ready,
    input logic [N_CLUSTERS-1:0] i_op_ready
);

  localparam int unsigned ROWS_W = SLOT_W + 1;

  typedef logic [WINDOW_NNZ-1:0][ROW_W-1:0] rows_of_t;
  typedef logic [WINDOW_NNZ-1:0][CLI_W-1:0] clusters_of_t;

  // ---------------------------------------------------------------------------
  // Window structure functions
  // ---------------------------------------------------------------------------
  // Position of a row in its cluster's list: carried rows first, each group
  // in row order, as dsk_part writes them.
  function automatic logic [ROW_W:0] list_pos(
      input clusters_of_t cl, input logic [WINDOW_NNZ-1:0] carry, input logic [ROW_W:0] nrows,
      input logic [ROW_W-1:0] row);
    logic [ROW_W:0] pos;
    pos = '0;
    for (int q = 0; q < WINDOW_NNZ; q++) begin
      if ((q < 32'(nrows)) && (cl[q] == cl[row])) begin
        if (carry[row]) begin
          if (carry[q] && (q < 32'(row))) begin
            pos = pos + 1'b1;
          end
        end else if (carry[q] || (q < 32'(row))) begin
          pos = pos + 1'b1;
        end
      end
    end
    return pos;
  endfunction

  function automatic logic [ROWS_W-1:0] rows_on(
      input clusters_of_t cl, input logic [WINDOW_NNZ-1:0] carry, input logic [ROW_W:0] nrows,
      input int c, input logic carried_only);
    logic [ROWS_W-1:0] count;
    count = '0;
    for (int q = 0; q < WINDOW_NNZ; q++) begin
      if ((q < 32'(nrows)) && (cl[q] == CLI_W'(c)) && (carry[q] || !carried_only)) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  dsk_job_cfg_t                               cfg;
  dsk_part_out_t                              part;
  logic                                       part_ready;
  logic          [N_CLUSTERS-1:0]             list_rd_en;
  dsk_list_rd_t  [N_CLUSTERS-1:0]             list_rd;
  logic          [N_CLUSTERS-1:0][ID_W-1:0]   list_rd_data;
  logic                                       compute_waiting;
  logic                                       key_rd_en;
  dsk_win_rd_t                                key_rd;
  logic                                       dut_part_valid;
  logic                                       tap_valid;
  dsk_tap_t                                   tap;
  logic                                       release_valid;
  logic                                       release_buf;
  logic                                       key_valid;
  dsk_win_key_t                               key;
  logic          [N_CLUSTERS-1:0]             op_valid;
  dsk_op_t       [N_CLUSTERS-1:0]             op;
  logic          [N_CLUSTERS-1:0]             wend_valid;
  logic          [N_CLUSTERS-1:0]             slot_free_valid;
  logic          [N_CLUSTERS-1:0][SLOT_W-1:0] slot_free;
  logic                                       perf_stall_queue;
  logic                                       perf_stall_slot;
  logic                                       perf_c_evict;
  logic                                       perf_c_move;
  logic                                       res_rd_hit;
  logic          [      CL_W-1:0]             res_rd_cluster;

  always_comb begin
    cfg                = '0;
    cfg.fmt            = FMT_FP32;
    cfg.k              = K_W'(4);
    cfg.prod_log2      = 2'd0;
    cfg.val_bytes_log2 = 2'd2;
    cfg.c_lines        = LPR_W'(1);
    cfg.c_rows_cap     = (SLOT_W + 1)'(ACC_LINES);
  end

  dsk_sched #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ),
      .ACC_LINES (ACC_LINES)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_job_start       (1'b0),
      .i_stop            (1'b0),
      .i_flush           (1'b0),
      .i_part_valid      (dut_part_valid),
      .o_part_ready      (part_ready),
      .i_part            (part),
      .o_list_rd_en      (list_rd_en),
      .o_list_rd         (list_rd),
      .i_list_rd_data    (list_rd_data),
      .o_compute_waiting (compute_waiting),
      .i_res_rd_en       (1'b0),
      .i_res_rd_okey     ('0),
      .o_res_rd_hit      (res_rd_hit),
      .o_res_rd_cluster  (res_rd_cluster),
      .o_key_rd_en       (key_rd_en),
      .o_key_rd          (key_rd),
      .i_key_rd_data     (i_key_rd_data),
      .o_release_valid   (release_valid),
      .o_release_buf     (release_buf),
      .i_tap_valid       (tap_valid),
      .i_tap             (tap),
      .o_key_valid       (key_valid),
      .i_key_ready       (i_key_ready),
      .o_key             (key),
      .o_op_valid        (op_valid),
      .i_op_ready        (i_op_ready),
      .o_op              (op),
      .i_wend_valid      (wend_valid),
      .i_slot_free_valid (slot_free_valid),
      .i_slot_free       (slot_free),
      .o_perf_stall_queue(perf_stall_queue),
      .o_perf_stall_slot (perf_stall_slot),
      .o_perf_c_evict    (perf_c_evict),
      .o_perf_c_move     (perf_c_move)
  );

  // ---------------------------------------------------------------------------
  // Window hand-over
  // ---------------------------------------------------------------------------
  logic                                     started_r = 1'b0;
  logic                                     part_take;
  logic         [WIN_W-1:0]                 win_count_r;
  logic                                     ended_r;
  logic         [      1:0]                 filled_r;
  logic         [      1:0][       ROW_W:0] nnz_r;
  logic         [      1:0][       ROW_W:0] nrows_r;
  logic         [      1:0][     WIN_W-1:0] window_r;
  logic         [      1:0]                 last_r;
  rows_of_t     [      1:0]                 rec_row_r;
  clusters_of_t [      1:0]                 row_cl_r;
  logic         [      1:0][WINDOW_NNZ-1:0] carry_r;
  rows_of_t     [      1:0]                 prev_row_r;
  logic                                     cur_buf;

  assign part_take = dut_part_valid && part_ready;
  assign cur_buf   = win_count_r[0];

  always_comb begin
    part              = '0;
    part.win.buf_sel  = cur_buf;
    part.win.window   = win_count_r;
    part.win.nnz      = CNT_W'(i_nnz);
    part.win.nrows    = CNT_W'(i_nrows);
    part.win.nkeys    = CNT_W'(1);
    part.win.last     = i_last;
    part.win.has_prev = (win_count_r != '0);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      part.rows[c]    = rows_on(i_row_cluster, i_carry, i_nrows, c, 1'b0);
      part.carried[c] = rows_on(i_row_cluster, i_carry, i_nrows, c, 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (part_take) begin
      nnz_r[cur_buf]      <= i_nnz;
      nrows_r[cur_buf]    <= i_nrows;
      window_r[cur_buf]   <= win_count_r;
      last_r[cur_buf]     <= i_last;
      rec_row_r[cur_buf]  <= i_rec_row;
      row_cl_r[cur_buf]   <= i_row_cluster;
      carry_r[cur_buf]    <= i_carry;
      prev_row_r[cur_buf] <= i_prev_row;
    end
    if (!i_rst_n) begin
      win_count_r <= '0;
      ended_r     <= 1'b0;
      filled_r    <= '0;
    end else if (part_take) begin
      win_count_r       <= win_count_r + 1'b1;
      ended_r           <= i_last;
      filled_r[cur_buf] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Record tap: an offered window's records, one per cycle, before hand-over
  // ---------------------------------------------------------------------------
  logic [ROW_W:0] fill_r;

  assign dut_part_valid = i_part_valid && (fill_r == i_nnz);
  assign tap_valid      = i_part_valid && (fill_r != i_nnz);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || part_take) begin
      fill_r <= '0;
    end else if (tap_valid) begin
      fill_r <= fill_r + 1'b1;
    end
  end

  always_comb begin
    tap         = '0;
    tap.buf_sel = cur_buf;
    tap.index   = ID_W'(fill_r);
    tap.row_id  = ID_W'(i_rec_row[fill_r[ROW_W-1:0]]);
    tap.value   = VAL_W'(fill_r);
    tap.okey    = KEY_W'(i_rec_row[fill_r[ROW_W-1:0]]);
    for (int m = 0; m < WINDOW_NNZ; m++) begin
      if ((m < 32'(fill_r)) && (i_rec_row[m] == i_rec_row[fill_r[ROW_W-1:0]])) begin
        tap.row_link = 1'b1;
        tap.row_tail = ID_W'(m);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row lists, one read port per cluster, two cycles of latency
  // ---------------------------------------------------------------------------
  dsk_list_rd_t [N_CLUSTERS-1:0][2:1] lq_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      lq_r[c] <= {lq_r[c][1], list_rd[c]};
    end
  end

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      logic lb;
      lb              = lq_r[c][2].buf_sel;
      list_rd_data[c] = '0;
      for (int r = 0; r < WINDOW_NNZ; r++) begin
        if ((r < 32'(nrows_r[lb])) && (row_cl_r[lb][r] == CLI_W'(c)) && (list_pos(
                row_cl_r[lb], carry_r[lb], nrows_r[lb], ROW_W'(r)
            ) == (ROW_W + 1)'(lq_r[c][2].index))) begin
          list_rd_data[c] = ID_W'(r);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clusters: WEND and freed slots follow the queue pops
  // ---------------------------------------------------------------------------
  logic [N_CLUSTERS-1:0] pop;

  assign pop = op_valid & i_op_ready;

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      wend_valid[c]      = pop[c] && (op[c].kind == OP_WEND);
      slot_free_valid[c] = pop[c] && (op[c].kind == OP_DRAIN);
      slot_free[c]       = op[c].slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue record
  // ---------------------------------------------------------------------------
  logic [           1:0][WINDOW_NNZ-1:0] issued_r;
  logic [N_CLUSTERS-1:0]                 mac_pop;
  logic [N_CLUSTERS-1:0][     ROW_W-1:0] mac_rec;
  logic [N_CLUSTERS-1:0]                 mac_par;
  logic [N_CLUSTERS-1:0]                 mac_ok;
  logic [N_CLUSTERS-1:0]                 mac_fresh;
  logic [N_CLUSTERS-1:0]                 wend_all;
  logic [           1:0][          31:0] age_r;
  logic [           1:0][N_CLUSTERS-1:0] wend_seen_r;
  logic [           1:0]                 offered_r;
  logic [           1:0]                 late;

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      mac_pop[c] = pop[c] && (op[c].kind == OP_MAC);
      mac_rec[c] = op[c].value[ROW_W-1:0];
      mac_par[c] = op[c].wpar;
      mac_ok[c]    = (op[c].valid == MAX_PROD'(1)) && (op[c].value < VAL_W'(nnz_r[mac_par[c]]))
                     && (op[c].window == window_r[mac_par[c]])
                     && (row_cl_r[mac_par[c]][rec_row_r[mac_par[c]][mac_rec[c]]] == CLI_W'(c));
      mac_fresh[c] = !issued_r[mac_par[c]][mac_rec[c]];
      // every nonzero of this cluster's rows has issued when its WEND leaves
      wend_all[c] = 1'b1;
      for (int n = 0; n < WINDOW_NNZ; n++) begin
        if ((n < 32'(nnz_r[op[c].wpar]))
            && (row_cl_r[op[c].wpar][rec_row_r[op[c].wpar][n]] == CLI_W'(c))
            && !issued_r[op[c].wpar][n]) begin
          wend_all[c] = 1'b0;
        end
      end
    end
  end

  // Limit from the first offer of a window to dsk_sched, after its records
  // have passed the tap, to its last WEND. A window offered while the other
  // window is open inherits what is left of that window's limit, because
  // dsk_sched takes it only once idle. Every cycle counts. The slot waits
  // that tb_sched_check leaves out cannot occur here, because with at most
  // ACC_LINES / 2 rows per cluster the first two windows always find a
  // never-used slot.
  logic [1:0][31:0] limit_r;
  logic [31:0]      carry_over;

  always_comb begin
    carry_over = '0;
    if (offered_r[!cur_buf] && !(&wend_seen_r[!cur_buf])
        && (limit_r[!cur_buf] > age_r[!cur_buf])) begin
      carry_over = limit_r[!cur_buf] - age_r[!cur_buf];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r    <= '0;
      age_r       <= '0;
      wend_seen_r <= '0;
      offered_r   <= '0;
    end else begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (mac_pop[c]) begin
          issued_r[mac_par[c]][mac_rec[c]] <= 1'b1;
        end
        if (wend_valid[c]) begin
          wend_seen_r[op[c].wpar][c] <= 1'b1;
        end
      end
      for (int b = 0; b < 2; b++) begin
        if (offered_r[b]) begin
          age_r[b] <= age_r[b] + 1;
        end
        if (offered_r[b] && (&wend_seen_r[b])) begin
          offered_r[b] <= 1'b0;
        end
      end
      if (dut_part_valid && !offered_r[cur_buf]) begin
        offered_r[cur_buf]   <= 1'b1;
        limit_r[cur_buf]     <= BOUND_BASE + BOUND_NNZ * 32'(i_nnz) + carry_over;
        age_r[cur_buf]       <= 1;
        wend_seen_r[cur_buf] <= '0;
      end
      if (part_take) begin
        issued_r[cur_buf] <= '0;
      end
    end
  end

  // An offer of window w + 2 counts from the end of window w, which uses the
  // same buffer parity.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      late[b] = offered_r[b] && !(&wend_seen_r[b]) && (age_r[b] > limit_r[b]);
    end
  end

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic                          pv_wait_r;
  logic         [       ROW_W:0] nnz_prev_r;
  logic         [       ROW_W:0] nrows_prev_r;
  logic                          last_prev_r;
  rows_of_t                      rec_row_prev_r;
  clusters_of_t                  row_cl_prev_r;
  logic         [WINDOW_NNZ-1:0] carry_prev_r;
  rows_of_t                      prev_row_prev_r;

  always_ff @(posedge i_clk) begin
    pv_wait_r       <= i_rst_n && i_part_valid && !part_take;
    nnz_prev_r      <= i_nnz;
    nrows_prev_r    <= i_nrows;
    last_prev_r     <= i_last;
    rec_row_prev_r  <= i_rec_row;
    row_cl_prev_r   <= i_row_cluster;
    carry_prev_r    <= i_carry;
    prev_row_prev_r <= i_prev_row;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end

`ifdef FV_PROGRESS
    // consumers keep up
    assume (i_key_ready);
    assume (&i_op_ready);
`endif

    // an offered window is held until taken, and none follows the last
    if (pv_wait_r) begin
      assume (i_part_valid);
      assume ((i_nnz == nnz_prev_r) && (i_nrows == nrows_prev_r) && (i_last == last_prev_r));
      assume ((i_rec_row == rec_row_prev_r) && (i_row_cluster == row_cl_prev_r));
      assume ((i_carry == carry_prev_r) && (i_prev_row == prev_row_prev_r));
    end
    if (ended_r) begin
      assume (!i_part_valid);
    end

    // a well-formed window: every row has a nonzero and fits its cluster
    if (i_part_valid) begin
      assume ((i_nnz != '0) && (i_nnz <= (ROW_W + 1)'(WINDOW_NNZ)));
      assume ((i_nrows != '0) && (i_nrows <= i_nnz));
      for (int n = 0; n < WINDOW_NNZ; n++) begin
        if (n < 32'(i_nnz)) begin
          assume ((ROW_W + 1)'(i_rec_row[n]) < i_nrows);
        end
      end
      for (int r = 0; r < WINDOW_NNZ; r++) begin
        if (r < 32'(i_nrows)) begin
          logic used;
          used = 1'b0;
          for (int n = 0; n < WINDOW_NNZ; n++) begin
            if ((n < 32'(i_nnz)) && (i_rec_row[n] == ROW_W'(r))) begin
              used = 1'b1;
            end
          end
          assume (used);
          assume (32'(i_row_cluster[r]) < N_CLUSTERS);
          // a carried row is a distinct row of the window before, on the same cluster
          if (i_carry[r]) begin
            assume (win_count_r != '0);
            assume ((ROW_W + 1)'(i_prev_row[r]) < nrows_r[!cur_buf]);
            assume (row_cl_r[!cur_buf][i_prev_row[r]] == i_row_cluster[r]);
            for (int q = 0; q < r; q++) begin
              if (i_carry[q]) begin
                assume (i_prev_row[q] != i_prev_row[r]);
              end
            end
          end
        end
      end
      for (int c = 0; c < N_CLUSTERS; c++) begin
        // two consecutive windows fit every cluster's accumulator
        assume (rows_on(i_row_cluster, i_carry, i_nrows, c, 1'b0) <= ROWS_W'(ACC_LINES / 2));
      end
    end

`ifdef FV_SECOND
    // A first window of one nonzero, so that the second one is taken early
    // enough to end within the depth, and no third window.
    if (i_part_valid && (win_count_r == '0)) begin
      assume (i_nnz == (ROW_W + 1)'(1));
      assume (!i_last);
    end
    if (i_part_valid && (win_count_r == WIN_W'(1))) begin
      assume (i_nnz <= (ROW_W + 1)'(2));
    end
    if (win_count_r > WIN_W'(1)) begin
      assume (!i_part_valid);
    end
`endif

`ifdef FV_SHORT
    // The reach tasks only show that the triggers lie within the depth, so
    // they search a first window of one or two nonzeros offered from the
    // first cycle after reset, with every consumer ready.
    assume (i_key_ready);
    assume (&i_op_ready);
    if (started_r && (win_count_r == '0)) begin
      assume (i_part_valid);
      assume (i_nnz <= (ROW_W + 1)'(2));
    end
`endif
`ifdef FV_ONE_WINDOW
    if (win_count_r != '0) begin
      assume (!i_part_valid);
    end
`endif
`ifdef FV_TWO_WINDOWS
    // a second window of one nonzero, offered as soon as it can be
    if (i_part_valid && (win_count_r == '0)) begin
      assume (!i_last);
    end
    if (win_count_r == WIN_W'(1)) begin
      assume (i_part_valid);
      assume (i_nnz == (ROW_W + 1)'(1));
    end
    if (win_count_r > WIN_W'(1)) begin
      assume (!i_part_valid);
    end
`endif
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FV_ONCE_ONE
  // The rules below as one assertion, because btormc checks every
  // assertion on its own at every step.
  a_issue_once :
  assert property (@(posedge i_clk)
    !i_rst_n || (((mac_pop & ~(mac_ok & mac_fresh)) == '0)
                 && !(mac_pop[0] && mac_pop[1] && (mac_par[0] == mac_par[1])
                      && (mac_rec[0] == mac_rec[1]))
                 && ((wend_valid & ~wend_all) == '0)));
`elsif FV_BOUND_ONLY
`else
  // a MAC names one valid nonzero of its window, on the cluster owning its row
  a_mac_valid_0 :
  assert property (@(posedge i_clk) !(i_rst_n && mac_pop[0]) || mac_ok[0]);
  a_mac_valid_1 :
  assert property (@(posedge i_clk) !(i_rst_n && mac_pop[1]) || mac_ok[1]);

  // no nonzero issues twice
  a_mac_once_0 :
  assert property (@(posedge i_clk) !(i_rst_n && mac_pop[0]) || mac_fresh[0]);
  a_mac_once_1 :
  assert property (@(posedge i_clk) !(i_rst_n && mac_pop[1]) || mac_fresh[1]);
  a_mac_once_x :
  assert property (@(posedge i_clk)
    !(i_rst_n && mac_pop[0] && mac_pop[1])
    || (mac_par[0] != mac_par[1]) || (mac_rec[0] != mac_rec[1]));

  // every nonzero has issued when its cluster's WEND leaves the queue
  a_wend_all_0 :
  assert property (@(posedge i_clk) !(i_rst_n && wend_valid[0]) || wend_all[0]);
  a_wend_all_1 :
  assert property (@(posedge i_clk) !(i_rst_n && wend_valid[1]) || wend_all[1]);
`endif

`ifdef FV_PROGRESS
  // every cluster's WEND leaves within its window's limit
  a_issue_bound :
  assert property (@(posedge i_clk) !i_rst_n || (late == '0));
`endif

`ifdef FV_REACH
  // ---------------------------------------------------------------------------
  // Triggers of the issue properties
  // ---------------------------------------------------------------------------
  // A MAC on each cluster, two in one cycle, a MAC of a window with a
  // nonzero already issued, a second MAC of one row, and a WEND of a
  // cluster that owns a nonzero
  logic [N_CLUSTERS-1:0] owns;

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      owns[c] = 1'b0;
      for (int n = 0; n < WINDOW_NNZ; n++) begin
        if ((n < 32'(nnz_r[op[c].wpar]))
            && (row_cl_r[op[c].wpar][rec_row_r[op[c].wpar][n]] == CLI_W'(c))) begin
          owns[c] = 1'b1;
        end
      end
    end
  end

  // a MAC of a row that has already issued a nonzero of its window
  logic [N_CLUSTERS-1:0] row_again;

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      row_again[c] = 1'b0;
      for (int n = 0; n < WINDOW_NNZ; n++) begin
        if (issued_r[mac_par[c]][n]
            && (rec_row_r[mac_par[c]][n] == rec_row_r[mac_par[c]][mac_rec[c]])) begin
          row_again[c] = 1'b1;
        end
      end
    end
  end

  c_mac_0 :
  cover property (@(posedge i_clk) i_rst_n && mac_pop[0]);
  c_mac_1 :
  cover property (@(posedge i_clk) i_rst_n && mac_pop[1]);
  c_mac_both :
  cover property (@(posedge i_clk) i_rst_n && mac_pop[0] && mac_pop[1]);
  c_mac_again :
  cover property (@(posedge i_clk)
    i_rst_n && ((mac_pop[0] && (issued_r[mac_par[0]] != '0))
                || (mac_pop[1] && (issued_r[mac_par[1]] != '0))));
  c_mac_row_again :
  cover property (@(posedge i_clk) i_rst_n && ((mac_pop & row_again) != '0));
  c_wend_owner_0 :
  cover property (@(posedge i_clk) i_rst_n && wend_valid[0] && owns[0]);
  c_wend_owner_1 :
  cover property (@(posedge i_clk) i_rst_n && wend_valid[1] && owns[1]);
`elsif FV_LIMIT_REACH
  // ---------------------------------------------------------------------------
  // Triggers of the issue bound
  // ---------------------------------------------------------------------------
  // A window's limit runs out within the depth, whether or not the window
  // has ended. The count starts at the offer, as age_r does, and is not
  // cleared at the window's end.
  logic [1:0]       spans_r;
  logic [1:0][31:0] span_age_r;
  logic [1:0]       span_multi_r;
  logic [1:0]       span_inherit_r;
  logic [1:0]       span_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spans_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (spans_r[b]) begin
          span_age_r[b] <= span_age_r[b] + 1;
        end
      end
      if (dut_part_valid && !offered_r[cur_buf]) begin
        spans_r[cur_buf]        <= 1'b1;
        span_age_r[cur_buf]     <= 1;
        span_multi_r[cur_buf]   <= (i_nnz > (ROW_W + 1)'(1));
        span_inherit_r[cur_buf] <= (carry_over != '0);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      span_out[b] = spans_r[b] && (span_age_r[b] == limit_r[b] + 1);
    end
  end

`ifdef FV_SECOND_REACH
  // the limit of a window offered while the one before it is open runs
  // out, and the second window ends on both clusters
  c_limit_out_inherit :
  cover property (@(posedge i_clk)
    i_rst_n && ((span_out[0] && span_inherit_r[0]) || (span_out[1] && span_inherit_r[1])));
  c_wend_second :
  cover property (@(posedge i_clk) i_rst_n && offered_r[1] && (&wend_seen_r[1]));
`else
  // the limit of a first window runs out, and so does that of a window of
  // two nonzeros
  c_limit_out :
  cover property (@(posedge i_clk) i_rst_n && (span_out != '0));
  c_limit_out_multi :
  cover property (@(posedge i_clk)
    i_rst_n && ((span_out[0] && span_multi_r[0]) || (span_out[1] && span_multi_r[1])));
`endif
`else
  // reachability of the end of a first window on both clusters
  c_wend_both :
  cover property (@(posedge i_clk) i_rst_n && offered_r[0] && (&wend_seen_r[0]));
`endif
`else
  // ---------------------------------------------------------------------------
  // Concurrent form for simulation
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_sva
    sva_mac_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) mac_pop[c] |-> mac_ok[c]);
    sva_mac_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) mac_pop[c] |-> mac_fresh[c]);
    sva_wend_all :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wend_valid[c] |-> wend_all[c]);
  end
  sva_mac_once_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (mac_pop[0] && mac_pop[1]) |-> ((mac_par[0] != mac_par[1]) || (mac_rec[0] != mac_rec[1])));
  sva_issue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late == '0);
`endif

endmodule
