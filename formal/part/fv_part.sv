// =============================================================================
// fv_part.sv : dsk_part row ownership proof harness
// =============================================================================

module fv_part
  import dsk_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 2,
    parameter int unsigned WINDOW_NNZ = 16,
    localparam int unsigned ROW_W = $clog2(WINDOW_NNZ)
) (
    input logic i_clk,
    input logic i_rst_n,

    // free window stimulus, taken when a buffer starts to fill
    input logic                                      i_fill,
    input logic                                      i_win_valid,
    input dsk_win_info_t                             i_win,
    input logic          [WINDOW_NNZ-1:0]            i_carry,
    input logic          [WINDOW_NNZ-1:0][ROW_W-1:0] i_prev_row,
    input logic          [WINDOW_NNZ-1:0][ROW_W-1:0] i_row_of,
    input logic          [WINDOW_NNZ-1:0][ROW_W-1:0] i_key_of,
    input logic          [      SLOT_W:0]            i_cap,
    input logic          [       LPR_W-1:0]          i_c_lines,
    input dsk_part_regs_t                            i_regs,
    input logic                                      i_res_hit,
    input logic          [        CL_W-1:0]          i_res_cluster,
    input logic                                      i_compute_waiting,
    input logic                                      i_out_ready,

    // free list reads, and the one read result kept per buffer
    input logic         i_list_rd_en,
    input dsk_list_rd_t i_list_rd,
    input logic         i_keep
);

  localparam int unsigned CLI_W = $clog2(N_CLUSTERS);
  localparam int unsigned ROWS_W = SLOT_W + 1;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  dsk_job_cfg_t                cfg;
  logic                        win_ready;
  logic                        win_valid;
  dsk_win_info_t               win;
  logic                        tap_valid;
  logic                        tap_buf;
  logic          [   ID_W-1:0] tap_index;
  logic          [   ID_W-1:0] tap_row_id;
  logic          [   ID_W-1:0] tap_key_id;
  logic                        tap_link;
  logic          [   ID_W-1:0] tap_tail;
  logic                        tap_key_link;
  logic          [   ID_W-1:0] tap_key_tail;
  logic                        out_valid;
  dsk_part_out_t               out;
  logic          [   ID_W-1:0] list_rd_data;
  logic          [   SLOT_W:0] cap_r;
  logic          [  LPR_W-1:0] c_lines_r;
  dsk_part_regs_t              regs_r;
  logic                        res_rd_en;
  logic          [  KEY_W-1:0] res_rd_okey;

  always_comb begin
    cfg            = '0;
    cfg.k          = K_W'(4);
    cfg.c_lines    = c_lines_r;
    cfg.c_rows_cap = cap_r;
  end

  // The window read ports are gone: the row fields travel on the tap, and
  // one list port per cluster serves the single free list read.
  dsk_tap_t                                tap;
  logic     [N_CLUSTERS-1:0]               list_rd_en;
  dsk_list_rd_t [N_CLUSTERS-1:0]           list_rd;
  logic     [N_CLUSTERS-1:0][ID_W-1:0]     list_rd_port;
  logic     [LIST_RD_LAT-1:0][CL_W-1:0]    list_cluster_r;


  always_ff @(posedge i_clk) begin
    list_cluster_r <= {list_cluster_r[LIST_RD_LAT-2:0], i_list_rd.cluster};
  end

  assign list_rd_data = list_rd_port[CLI_W'(list_cluster_r[LIST_RD_LAT-1])];

  dsk_part #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_job_start      (1'b0),
      .i_regs           (regs_r),
      .i_stop           (1'b0),
      .i_flush          (1'b0),
      .i_win_valid      (win_valid),
      .o_win_ready      (win_ready),
      .i_win            (win),
      .i_tap_valid      (tap_valid),
      .i_tap            (tap),
      .o_res_rd_en      (res_rd_en),
      .o_res_rd_okey    (res_rd_okey),
      .i_res_rd_hit     (i_res_hit),
      .i_res_rd_cluster (i_res_cluster),
      .o_out_valid      (out_valid),
      .i_out_ready      (i_out_ready),
      .o_out            (out),
      /* verilator lint_off PINCONNECTEMPTY */
      // The status and phase are not part of the ownership property.
      .o_stat           (),
      .o_phase          (),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_list_rd_en     (list_rd_en),
      .i_list_rd        (list_rd),
      .o_list_rd_data   (list_rd_port),
      .i_issue_count    ('0),
      .i_owed_lines     ('0),
      .i_compute_waiting(i_compute_waiting)
  );

  // ---------------------------------------------------------------------------
  // Abstract window buffers
  // ---------------------------------------------------------------------------
  // Contents are taken from the free inputs when a buffer starts to fill and
  // then stay fixed while the window is in its buffer. The fill writes one
  // record per cycle through the tap, and the window is offered from the
  // cycle after its last record. A buffer fills again once its result has
  // been taken.
  logic                                               started_r = 1'b0;
  logic                                               win_take;
  logic                                               fill_start;
  logic                                               filling_r;
  logic                                               fill_buf_r;
  logic        [     CNT_W-1:0]                       fill_index_r;
  logic        [      1:0]                            full_r;
  logic        [      1:0]                            busy_r;
  dsk_win_info_t [    1:0]                            info_r;
  logic        [      1:0][WINDOW_NNZ-1:0]            carry_r;
  logic        [      1:0][WINDOW_NNZ-1:0][ROW_W-1:0] prev_row_r;
  logic        [      1:0][WINDOW_NNZ-1:0][ROW_W-1:0] row_of_r;
  logic        [      1:0][WINDOW_NNZ-1:0][ROW_W-1:0] key_of_r;

  always_comb begin
    tap          = '0;
    tap.buf_sel  = tap_buf;
    tap.index    = tap_index;
    tap.row_id   = tap_row_id;
    tap.key_id   = tap_key_id;
    tap.row_link = tap_link;
    tap.row_tail = tap_tail;
    tap.key_link = tap_key_link;
    tap.key_tail = tap_key_tail;
    tap.okey     = KEY_W'(tap_row_id);
    tap.carry    = carry_r[fill_buf_r][tap_row_id[ROW_W-1:0]];
    tap.prev_row = ID_W'(prev_row_r[fill_buf_r][tap_row_id[ROW_W-1:0]]);
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      list_rd_en[c] = i_list_rd_en && (32'(i_list_rd.cluster) == c);
      list_rd[c]    = i_list_rd;
    end
  end
  logic        [      1:0][     CNT_W-1:0]            nnz_r;
  logic        [      1:0][     CNT_W-1:0]            nrows_r;
  logic        [      1:0]                            filled_r;
  logic                                               next_buf_r;

  assign fill_start = i_rst_n && i_fill && !filling_r && !full_r[fill_buf_r]
                      && !busy_r[fill_buf_r];
  assign win_valid  = i_win_valid && full_r[next_buf_r];
  assign win        = info_r[next_buf_r];
  assign win_take   = win_valid && win_ready;

  // index of the last earlier nonzero of the same row or key
  function automatic logic [ID_W:0] tail_of(input logic b, input logic is_key,
                                             input logic [ROW_W-1:0] n);
    logic [ID_W:0] t;
    t = '0;
    for (int i = 0; i < WINDOW_NNZ; i++) begin
      if ((i < 32'(n))
          && ((is_key ? key_of_r[b][i] : row_of_r[b][i])
              == (is_key ? key_of_r[b][n] : row_of_r[b][n]))) begin
        t = {1'b1, ID_W'(i)};
      end
    end
    return t;
  endfunction

  always_comb begin
    logic [ID_W:0] row_tail;
    logic [ID_W:0] key_tail;
    row_tail     = tail_of(fill_buf_r, 1'b0, fill_index_r[ROW_W-1:0]);
    key_tail     = tail_of(fill_buf_r, 1'b1, fill_index_r[ROW_W-1:0]);
    tap_valid    = i_rst_n && filling_r;
    tap_buf      = fill_buf_r;
    tap_index    = ID_W'(fill_index_r);
    tap_row_id   = ID_W'(row_of_r[fill_buf_r][fill_index_r[ROW_W-1:0]]);
    tap_key_id   = ID_W'(key_of_r[fill_buf_r][fill_index_r[ROW_W-1:0]]);
    tap_link     = row_tail[ID_W];
    tap_tail     = row_tail[ID_W-1:0];
    tap_key_link = key_tail[ID_W];
    tap_key_tail = key_tail[ID_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    if (fill_start) begin
      carry_r[fill_buf_r]    <= i_carry;
      prev_row_r[fill_buf_r] <= i_prev_row;
      row_of_r[fill_buf_r]   <= i_row_of;
      key_of_r[fill_buf_r]   <= i_key_of;
      nnz_r[fill_buf_r]      <= i_win.nnz;
      nrows_r[fill_buf_r]    <= i_win.nrows;
      info_r[fill_buf_r]     <= i_win;
    end
    if (!i_rst_n) begin
      filled_r     <= '0;
      next_buf_r   <= 1'b0;
      filling_r    <= 1'b0;
      fill_buf_r   <= 1'b0;
      fill_index_r <= '0;
      full_r       <= '0;
      busy_r       <= '0;
    end else begin
      if (fill_start) begin
        filling_r            <= 1'b1;
        fill_index_r         <= '0;
        filled_r[fill_buf_r] <= 1'b1;
      end else if (filling_r) begin
        fill_index_r <= fill_index_r + 1'b1;
        if ((fill_index_r + 1'b1) == nnz_r[fill_buf_r]) begin
          filling_r          <= 1'b0;
          full_r[fill_buf_r] <= 1'b1;
          fill_buf_r         <= !fill_buf_r;
        end
      end
      if (win_take) begin
        full_r[next_buf_r] <= 1'b0;
        busy_r[next_buf_r] <= 1'b1;
        next_buf_r         <= !next_buf_r;
      end
      if (out_valid && i_out_ready) begin
        busy_r[out.win.buf_sel] <= 1'b0;
      end
    end
  end

  // job constants
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      cap_r     <= i_cap;
      c_lines_r <= i_c_lines;
      regs_r    <= i_regs;
    end
  end

  // ---------------------------------------------------------------------------
  // Window results and list reads
  // ---------------------------------------------------------------------------
  // A buffer's lists are complete from its output until the buffer starts
  // to fill again.
  logic         [       1:0]                             done_r;
  logic         [       1:0][N_CLUSTERS-1:0][ROWS_W-1:0] rows_r;
  logic         [       2:1]                             lr_valid_r;
  dsk_list_rd_t [       2:1]                             lr_addr_r;
  logic                                                  lr_buf;
  logic         [ CLI_W-1:0]                             lr_cluster;
  logic                                                  lr_live;
  logic         [       1:0]                             kept_r;
  logic         [       1:0][     CLI_W-1:0]             kept_cluster_r;
  logic         [       1:0][    SLOT_W-1:0]             kept_index_r;
  logic         [       1:0][      ID_W-1:0]             kept_row_r;
  logic         [ ROW_W-1:0]                             lr_row;
  logic         [ROWS_W+1:0]                             rows_sum;

  assign lr_buf = lr_addr_r[2].buf_sel;
  assign lr_cluster = CLI_W'(lr_addr_r[2].cluster);
  assign lr_row = list_rd_data[ROW_W-1:0];
  assign lr_live    = i_rst_n && lr_valid_r[2] && done_r[lr_buf]
                      && (ROWS_W'(lr_addr_r[2].index) < rows_r[lr_buf][lr_cluster]);

  always_comb begin
    rows_sum = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      rows_sum = rows_sum + (ROWS_W + 2)'(out.rows[c]);
    end
  end

  // cluster turn of the list reads of the owner reach task
  logic read_turn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_turn_r <= 1'b0;
    end else begin
      read_turn_r <= !read_turn_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lr_addr_r[1] <= i_list_rd;
    lr_addr_r[2] <= lr_addr_r[1];
    if (!i_rst_n) begin
      lr_valid_r <= '0;
      done_r     <= '0;
      kept_r     <= '0;
    end else begin
      lr_valid_r <= {lr_valid_r[1], i_list_rd_en};
      if (out_valid && i_out_ready) begin
        done_r[out.win.buf_sel] <= 1'b1;
        for (int c = 0; c < N_CLUSTERS; c++) begin
          rows_r[out.win.buf_sel][c] <= out.rows[c];
        end
      end
      if (lr_live && i_keep && !kept_r[lr_buf]) begin
        kept_r[lr_buf]         <= 1'b1;
        kept_cluster_r[lr_buf] <= lr_cluster;
        kept_index_r[lr_buf]   <= lr_addr_r[2].index;
        kept_row_r[lr_buf]     <= list_rd_data;
      end
      if (fill_start) begin
        done_r[fill_buf_r] <= 1'b0;
        kept_r[fill_buf_r] <= 1'b0;
      end
    end
  end

  // carried row read back against the kept read of the window before
  logic       carry_read;
  logic       carry_heavy;
  logic [4:0] carry_degree;

  always_comb begin
    carry_degree = '0;
    for (int i = 0; i < WINDOW_NNZ; i++) begin
      if ((CNT_W'(i) < nnz_r[lr_buf]) && (row_of_r[lr_buf][i] == lr_row)) begin
        carry_degree = carry_degree + 1'b1;
      end
    end
  end

  assign carry_read  = lr_live && carry_r[lr_buf][lr_row] && kept_r[!lr_buf] && done_r[!lr_buf]
                       && (kept_row_r[!lr_buf] == ID_W'(prev_row_r[lr_buf][lr_row]));
  assign carry_heavy = (32'(regs_r.lambda_bal) * 32'(carry_degree) * 32'(carry_degree) * 2)
                       > 32'(regs_r.move_cost);

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end

    // Refinement is left out. With PART_BUDGET at zero a window goes from
    // its leftover pass straight to its output, so the first list read
    // comes about 69 cycles after reset rather than past 130.
    assume (i_regs.budget == '0);

`ifdef FV_SHORT
    // The cover tasks only show that the triggers lie within the depth, so
    // they search short windows under the reset weights.
    assume (i_regs.alpha == PART_ALPHA_RST);
    assume (i_regs.lambda_cut == PART_LCUT_RST);
    assume (i_regs.lambda_bal == PART_LBAL_RST);
    assume (i_regs.cap == PART_CAP_RST);
    assume (i_regs.move_cost == PART_MOVE_RST);
    assume (i_out_ready);
    if (fill_start) begin
      assume (i_win.nnz <= CNT_W'(2));
    end
`endif

`ifdef FV_EARLY
    // Each buffer is filled once from the first cycle after reset with one
    // or two nonzeros, and every window is offered and its result taken at
    // once, so the solver searches the data of the windows and not their
    // timing.
    assume (i_fill == !(filled_r[0] && filled_r[1]));
    assume (i_win_valid && i_out_ready);
    if (fill_start) begin
      assume (i_win.nnz <= CNT_W'(2));
    end
`endif

`ifdef FV_CARRY
    // Two windows of one nonzero each, each filled, offered and taken as
    // early as it can be, and no third fill, so that the first window's
    // lists stay readable while the second is read. has_prev is set as
    // dsk_window sets it, on every window but the first.
    assume (i_fill == !(filled_r[0] && filled_r[1]));
    assume (i_win_valid && i_out_ready);
    if (fill_start) begin
      assume (i_win.nnz == CNT_W'(1));
      assume (i_win.has_prev == filled_r[!fill_buf_r]);
    end
`endif

`ifdef FV_PIN
    // The reach tasks follow a single path. Each buffer is filled once and
    // offered at once, every input that no cover needs free is held at one
    // value, and the initial state is zero (script). Position 0 of a row
    // list is read in every cycle and the first live read is kept.
    assume (i_win_valid && i_out_ready);
    assume (i_fill == !(filled_r[0] && filled_r[1]));
    if (fill_start) begin
      assume (i_win.window == WIN_W'(filled_r[!fill_buf_r]));
      assume (i_win.cause == CLOSE_NNZ);
      assume (!i_win.last);
      assume (i_win.has_prev == filled_r[!fill_buf_r]);
      assume (i_prev_row == '0);
      assume (i_key_of == '0);
      for (int i = 0; i < WINDOW_NNZ; i++) begin
        assume (i_row_of[i] == ((CNT_W'(i) < i_win.nrows) ? ROW_W'(i) : '0));
      end
    end
    assume (i_cap == (SLOT_W + 1)'(1));
    assume (i_c_lines == LPR_W'(1));
    assume (!i_regs.yield_en);
    assume (!i_res_hit && (i_res_cluster == '0));
    assume (!i_compute_waiting);
    assume (i_list_rd_en && i_keep);
    assume (i_list_rd.index == '0);

`ifdef FV_PAIR
    // A window of two nonzeros in two rows, one on each cluster at a row
    // capacity of one, with the clusters read in turn.
    if (fill_start) begin
      assume ((i_win.nnz == CNT_W'(2)) && (i_win.nrows == CNT_W'(2)));
      assume (i_carry == '0);
    end
    assume (i_list_rd.cluster == CL_W'(read_turn_r));
    assume (!i_list_rd.buf_sel);
`elsif FV_CARRY
    // The second window carries its row. Cluster 0 is read from the first
    // window until a read is kept and from the second after it.
    if (fill_start) begin
      assume (i_carry == WINDOW_NNZ'(filled_r[!fill_buf_r]));
    end
    assume (i_list_rd.cluster == '0);
    assume (i_list_rd.buf_sel == kept_r[0]);
`else
    // A window of one nonzero and reads of cluster 0 of its buffer.
    if (fill_start) begin
      assume (i_win.nnz == CNT_W'(1));
      assume (i_carry == '0);
    end
    assume (i_list_rd.cluster == '0);
    assume (!i_list_rd.buf_sel);
`endif
`endif

    // the window fits the clusters and alternates buffers
    assume ((i_cap != '0) && (i_cap <= (SLOT_W + 1)'(WINDOW_NNZ)));
    assume ((i_c_lines != '0) && (i_c_lines <= LPR_W'(32)));
    if (fill_start) begin
      assume (i_win.buf_sel == fill_buf_r);
      assume ((i_win.nrows != '0) && (i_win.nrows <= CNT_W'(WINDOW_NNZ)));
      assume (32'(i_win.nrows) <= N_CLUSTERS * 32'(cap_r));
      assume ((i_win.nnz != '0) && (i_win.nnz <= CNT_W'(WINDOW_NNZ)));
      assume ((i_win.nkeys != '0) && (i_win.nkeys <= i_win.nnz));
      assume (i_win.nrows <= i_win.nnz);
      // every id below the counts has a nonzero, and no nonzero names another
      for (int i = 0; i < WINDOW_NNZ; i++) begin
        if (CNT_W'(i) < i_win.nnz) begin
          assume (CNT_W'(i_row_of[i]) < i_win.nrows);
          assume (CNT_W'(i_key_of[i]) < i_win.nkeys);
        end
      end
      for (int r = 0; r < WINDOW_NNZ; r++) begin
        logic row_seen;
        logic key_seen;
        row_seen = 1'b0;
        key_seen = 1'b0;
        for (int i = 0; i < WINDOW_NNZ; i++) begin
          if (CNT_W'(i) < i_win.nnz) begin
            row_seen = row_seen || (32'(i_row_of[i]) == r);
            key_seen = key_seen || (32'(i_key_of[i]) == r);
          end
        end
        if (CNT_W'(r) < i_win.nrows) assume (row_seen);
        if (CNT_W'(r) < i_win.nkeys) assume (key_seen);
      end
      for (int r = 0; r < WINDOW_NNZ; r++) begin
        // a carried row names a distinct row of the window before
        if (i_carry[r] && (r < 32'(i_win.nrows))) begin
          assume (filled_r[!fill_buf_r]);
          assume (CNT_W'(i_prev_row[r]) < nrows_r[!fill_buf_r]);
          for (int q = 0; q < r; q++) begin
            if (i_carry[q]) begin
              assume (i_prev_row[q] != i_prev_row[r]);
            end
          end
        end
      end
    end

    // list reads within the list depth
    assume (32'(i_list_rd.cluster) < N_CLUSTERS);
    assume (32'(i_list_rd.index) < WINDOW_NNZ);
    // the ownership properties read the row lists
    assume (!i_list_rd.leave);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifndef FV_CARRY_ONLY
  // the cluster lists together hold exactly the window's row count
  a_row_count :
  assert property (@(posedge i_clk)
    !(i_rst_n && out_valid) || (rows_sum == (ROWS_W + 2)'(out.win.nrows)));

  // every list entry is a row of its window
  a_entry_row :
  assert property (@(posedge i_clk) !lr_live || (CNT_W'(list_rd_data) < nrows_r[lr_buf]));
`endif

  // no row sits at two list positions, so with the count each row has one owner
`ifndef FV_COUNT_ONLY
  a_one_owner :
  assert property (@(posedge i_clk)
    !(lr_live && kept_r[lr_buf]
      && ((kept_cluster_r[lr_buf] != lr_cluster)
          || (kept_index_r[lr_buf] != lr_addr_r[2].index)))
    || (kept_row_r[lr_buf] != list_rd_data));
`endif

  // A carried row read back while the kept read of the window before names
  // its previous row stays on that row's cluster. Refinement is left out, and
  // the seed moves a carried row only when 2 x LAMBDA_B x D x D exceeds the
  // move cost.
`ifdef FV_CARRY
  a_carry_owner :
  assert property (@(posedge i_clk)
    !carry_read || (lr_cluster == kept_cluster_r[!lr_buf]) || carry_heavy);
`endif

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
`ifdef FV_REACH
  // Triggers of the count properties: an offer and a list read
  c_out_offered :
  cover property (@(posedge i_clk) i_rst_n && out_valid);
  c_list_live :
  cover property (@(posedge i_clk) lr_live);
`endif

`ifdef FV_PAIR
  // A second list position can first be read one step after the first live
  // read, and it implies the offer and that read, so it is covered alone.
  c_list_pair :
  cover property (@(posedge i_clk)
    lr_live && kept_r[lr_buf]
    && ((kept_cluster_r[lr_buf] != lr_cluster) || (kept_index_r[lr_buf] != lr_addr_r[2].index)));
`endif

`ifdef FV_CARRY_REACH
  c_carry_checked :
  cover property (@(posedge i_clk) carry_read);
`endif
`else
  // ---------------------------------------------------------------------------
  // Concurrent form for simulation
  // ---------------------------------------------------------------------------
  sva_row_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid |-> (rows_sum == (ROWS_W + 2)'(out.win.nrows)));
  sva_entry_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lr_live |-> (CNT_W'(list_rd_data) < nrows_r[lr_buf]));
  sva_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lr_live && kept_r[lr_buf]
     && ((kept_cluster_r[lr_buf] != lr_cluster)
         || (kept_index_r[lr_buf] != lr_addr_r[2].index)))
    |-> (kept_row_r[lr_buf] != list_rd_data));
  sva_carry_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    carry_read |-> ((lr_cluster == kept_cluster_r[!lr_buf]) || carry_heavy));
`endif

endmodule
