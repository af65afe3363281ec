// =============================================================================
// dsk_window.sv : two reorder windows with key tables and a record tap
// =============================================================================

module dsk_window
  import dsk_pkg::*;
  import dsk_window_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 8,
    parameter int unsigned WINDOW_NNZ = 2048,
    parameter int unsigned EPOCH_W    = 12
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Only the capacity fields of the job configuration are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dsk_job_cfg_t             i_cfg,
    input  logic                     i_job_start,
    // Every window fill takes a new epoch, which covers the job generation.
    input  logic         [GEN_W-1:0] i_job_gen,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_stop,
    input  logic                     i_flush,
    output logic                     o_init_done,

    // nonzeros in
    input  logic    i_nz_valid,
    output logic    o_nz_ready,
    input  dsk_nz_t i_nz,

    // closed window out
    output logic          o_win_valid,
    input  logic          i_win_ready,
    output dsk_win_info_t o_win,

    // buffer release after scheduling
    input logic i_release_valid,
    input logic i_release_buf,

    // schedule read port, key info only
    input  logic          i_sched_key_rd_en,
    input  dsk_win_rd_t   i_sched_key_rd,
    output dsk_key_info_t o_sched_key_rd_data,

    // records of the fill, one per cycle
    output logic     o_tap_valid,
    output dsk_tap_t o_tap,

    // counters
    output logic                   o_perf_close,
    output dsk_close_e             o_perf_close_cause,
    output logic       [CNT_W-1:0] o_perf_win_keys,
    output logic                   o_perf_stall_coord
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned SETS = WINDOW_NNZ / WAYS;
  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int unsigned RB_DEPTH = 8;
  localparam int unsigned RB_W = $clog2(RB_DEPTH);
  localparam int unsigned CAP_W = RC_LINE_W + 2;

  typedef enum logic [1:0] {
    BUF_FREE = 2'd0,
    BUF_FILL = 2'd1,
    BUF_HELD = 2'd2
  } buf_state_e;

  // ---------------------------------------------------------------------------
  // Buffer state, epochs and scrubbing
  // ---------------------------------------------------------------------------
  buf_state_e [      1:0]              buf_state_r;
  logic       [      1:0]              released_r;
  logic       [      1:0]              succ_closed_r;
  logic       [      1:0]              was_last_r;
  logic       [      1:0][EPOCH_W-1:0] epoch_r;
  logic       [      1:0][  SET_W-1:0] scrub_ptr_r;
  logic       [      1:0]              swept_r;
  logic                                init_done_r;
  logic       [      1:0]              scrub_en;
  logic       [      1:0][  SET_W-1:0] scrub_set;

  // ---------------------------------------------------------------------------
  // Window state
  // ---------------------------------------------------------------------------
  logic                                job_active_r;
  logic                                open_r;
  logic       [WIN_W-1:0]              window_r;
  // The window number can wrap within a long job, so the first window of
  // the job is tracked on its own.
  logic                                first_r;
  logic                                cur_buf;
  logic       [CNT_W-1:0]              nnz_r;
  logic       [CNT_W-1:0]              nrows_r;
  logic       [CNT_W-1:0]              nkeys_r;
  logic       [CAP_W-1:0]              b_cap_r;
  logic       [CAP_W-1:0]              c_cap_r;
  logic                                prev_en_r;
  logic                                open_now;

  // A level of zero would close every window before its first nonzero, so
  // it acts as one.
  logic       [ SLOT_W:0]              c_level;

  assign c_level = (i_cfg.c_rows_level == '0) ? (SLOT_W + 1)'(1) : i_cfg.c_rows_level;

  assign cur_buf = window_r[0];
  assign open_now = job_active_r && !open_r && init_done_r && !i_stop
                    && (buf_state_r[cur_buf] == BUF_FREE);

  // ---------------------------------------------------------------------------
  // Replay buffer
  // ---------------------------------------------------------------------------
  // Entries stay until they commit, so a closing window can hand the
  // nonzeros behind it to the next window.

  // The sequence number is not needed once the nonzero is in the window.
  /* verilator lint_off UNUSEDSIGNAL */
  dsk_nz_t [RB_DEPTH-1:0] rb_mem_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [      RB_W:0] rb_wr_r;
  logic    [      RB_W:0] rb_issue_r;
  logic    [      RB_W:0] rb_commit_r;
  logic                   rb_push;
  logic                   issue;
  logic                   issue_block_r;
  logic                   commit;
  logic                   close;
  logic                   kill;
  logic    [   KEY_W-1:0] a_ckey_r;
  logic    [   KEY_W-1:0] a_okey_r;
  logic                   a_valid_r;
  logic    [   VAL_W-1:0] e_value;
  logic                   e_last;

  assign o_nz_ready = init_done_r && ((rb_wr_r - rb_commit_r) < (RB_W + 1)'(RB_DEPTH));
  assign rb_push    = i_nz_valid && o_nz_ready;
  assign issue      = open_r && (rb_issue_r != rb_wr_r) && !issue_block_r && !i_stop && !kill;
  assign e_value    = rb_mem_r[rb_commit_r[RB_W-1:0]].value;
  assign e_last     = rb_mem_r[rb_commit_r[RB_W-1:0]].last;

  always_ff @(posedge i_clk) begin
    if (rb_push) begin
      rb_mem_r[rb_wr_r[RB_W-1:0]] <= i_nz;
    end
    if (issue) begin
      a_ckey_r <= rb_mem_r[rb_issue_r[RB_W-1:0]].ckey;
      a_okey_r <= rb_mem_r[rb_issue_r[RB_W-1:0]].okey;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rb_wr_r       <= '0;
      rb_issue_r    <= '0;
      rb_commit_r   <= '0;
      a_valid_r     <= 1'b0;
      issue_block_r <= 1'b0;
    end else begin
      a_valid_r <= issue;
      if (rb_push) begin
        rb_wr_r <= rb_wr_r + 1'b1;
      end
      if (commit) begin
        rb_commit_r <= rb_commit_r + 1'b1;
      end
      if (close) begin
        rb_issue_r    <= rb_commit_r + (RB_W + 1)'(commit);
        issue_block_r <= 1'b0;
      end else if (issue) begin
        rb_issue_r <= rb_issue_r + 1'b1;
        if (rb_mem_r[rb_issue_r[RB_W-1:0]].last) begin
          issue_block_r <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Key tables
  // ---------------------------------------------------------------------------
  logic                    ck_e_valid;
  logic                    ck_hit;
  logic                    ck_full;
  dsk_win_ent_t            ck_ent;
  logic         [ID_W-1:0] ck_old_tail;
  logic                    ok_e_valid;
  logic                    ok_hit;
  logic                    ok_full;
  dsk_win_ent_t            ok_ent;
  logic         [ID_W-1:0] ok_old_tail;

  dsk_window_table #(
      .SETS       (SETS),
      .EPOCH_W    (EPOCH_W),
      .PREV_LOOKUP(1'b0)
  ) u_ckey (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_buf       (cur_buf),
      .i_epoch     (epoch_r),
      .i_prev_en   (1'b0),
      .i_a_valid   (a_valid_r),
      .i_a_key     (a_ckey_r),
      .i_kill      (kill),
      .o_e_valid   (ck_e_valid),
      .o_e_hit     (ck_hit),
      .o_e_full    (ck_full),
      .o_e_entry   (ck_ent),
      .o_e_old_tail(ck_old_tail),
      .i_e_commit  (commit),
      .i_e_index   (ID_W'(nnz_r)),
      .i_e_new_id  (ID_W'(nkeys_r)),
      .i_scrub_en  (scrub_en),
      .i_scrub_addr(scrub_set)
  );

  dsk_window_table #(
      .SETS       (SETS),
      .EPOCH_W    (EPOCH_W),
      .PREV_LOOKUP(1'b1)
  ) u_okey (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_buf       (cur_buf),
      .i_epoch     (epoch_r),
      .i_prev_en   (prev_en_r),
      .i_a_valid   (a_valid_r),
      .i_a_key     (a_okey_r),
      .i_kill      (kill),
      .o_e_valid   (ok_e_valid),
      .o_e_hit     (ok_hit),
      .o_e_full    (ok_full),
      .o_e_entry   (ok_ent),
      .o_e_old_tail(ok_old_tail),
      .i_e_commit  (commit),
      .i_e_index   (ID_W'(nnz_r)),
      .i_e_new_id  (ID_W'(nrows_r)),
      .i_scrub_en  (scrub_en),
      .i_scrub_addr(scrub_set)
  );

  // ---------------------------------------------------------------------------
  // Stage E: close decisions
  // ---------------------------------------------------------------------------
  logic       e_valid;
  logic       bcap_hit;
  logic       ccap_hit;
  logic       early;
  logic       full_after;
  logic       close_after;
  dsk_close_e close_cause;

  assign e_valid     = ck_e_valid && !i_flush;
  assign bcap_hit    = !ck_hit && (CAP_W'(nkeys_r) >= b_cap_r);
  assign ccap_hit    = !ok_hit && (CAP_W'(nrows_r) >= c_cap_r);
  assign early       = e_valid && (bcap_hit || ccap_hit || ck_full || ok_full);
  assign commit      = e_valid && !early;
  assign full_after  = (nnz_r == CNT_W'(WINDOW_NNZ - 1));
  assign close_after = commit && (full_after || e_last);
  assign close       = early || close_after;
  assign kill        = close || i_flush;

  always_comb begin
    if (bcap_hit) begin
      close_cause = CLOSE_BCAP;
    end else if (ccap_hit) begin
      close_cause = CLOSE_CCAP;
    end else if (ck_full || ok_full) begin
      close_cause = CLOSE_HASH;
    end else if (full_after) begin
      close_cause = CLOSE_NNZ;
    end else begin
      close_cause = CLOSE_END;
    end
  end

  // ---------------------------------------------------------------------------
  // Window open and close
  // ---------------------------------------------------------------------------
  dsk_win_info_t win_push;
  logic          win_push_valid_r;
  dsk_win_info_t win_push_r;
  logic          win_fifo_ready;

  always_comb begin
    win_push.buf_sel  = cur_buf;
    win_push.window   = window_r;
    win_push.nnz      = nnz_r + CNT_W'(commit);
    win_push.nrows    = nrows_r + CNT_W'(commit && !ok_hit);
    win_push.nkeys    = nkeys_r + CNT_W'(commit && !ck_hit);
    win_push.cause    = close_cause;
    win_push.last     = close_after && e_last;
    win_push.has_prev = !first_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      job_active_r <= 1'b0;
      open_r       <= 1'b0;
      window_r     <= '0;
      nnz_r        <= '0;
      nrows_r      <= '0;
      nkeys_r      <= '0;
      b_cap_r      <= '0;
      c_cap_r      <= '0;
      prev_en_r    <= 1'b0;
      first_r      <= 1'b1;
    end else begin
      if (i_job_start) begin
        job_active_r <= 1'b1;
        window_r     <= '0;
        first_r      <= 1'b1;
        b_cap_r      <= CAP_W'(i_cfg.b_rows_cap);
        c_cap_r      <= CAP_W'(c_level) * CAP_W'(N_CLUSTERS);
      end
      if (open_now) begin
        open_r    <= 1'b1;
        nnz_r     <= '0;
        nrows_r   <= '0;
        nkeys_r   <= '0;
        prev_en_r <= !first_r;
      end
      if (commit) begin
        nnz_r   <= nnz_r + 1'b1;
        nrows_r <= nrows_r + CNT_W'(!ok_hit);
        nkeys_r <= nkeys_r + CNT_W'(!ck_hit);
      end
      if (close) begin
        open_r   <= 1'b0;
        window_r <= window_r + 1'b1;
        first_r  <= 1'b0;
        if (win_push.last) begin
          job_active_r <= 1'b0;
        end
      end
    end
  end

  // buffer life cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      buf_state_r   <= {BUF_FREE, BUF_FREE};
      released_r    <= '0;
      succ_closed_r <= '0;
      was_last_r    <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (i_release_valid && (i_release_buf == 1'(b))) begin
          released_r[b] <= 1'b1;
        end
        if ((buf_state_r[b] == BUF_HELD) && released_r[b] && (succ_closed_r[b] || was_last_r[b])) begin
          buf_state_r[b] <= BUF_FREE;
        end
      end
      if (open_now) begin
        buf_state_r[cur_buf] <= BUF_FILL;
      end
      if (close) begin
        buf_state_r[cur_buf]    <= BUF_HELD;
        released_r[cur_buf]     <= 1'b0;
        succ_closed_r[cur_buf]  <= 1'b0;
        was_last_r[cur_buf]     <= win_push.last;
        succ_closed_r[!cur_buf] <= 1'b1;
      end
    end
  end

  // Epochs survive flush because RAM contents do.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= '0;
    end else if (open_now) begin
      epoch_r[cur_buf] <= epoch_r[cur_buf] + 1'b1;
    end
  end

  // init sweep and background scrub of free buffers
  for (genvar b = 0; b < 2; b++) begin : g_scrub
    assign scrub_en[b]  = (buf_state_r[b] == BUF_FREE);
    assign scrub_set[b] = scrub_ptr_r[b];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        scrub_ptr_r[b] <= '0;
        swept_r[b]     <= 1'b0;
      end else if (scrub_en[b]) begin
        scrub_ptr_r[b] <= scrub_ptr_r[b] + 1'b1;
        if (scrub_ptr_r[b] == SET_W'(SETS - 1)) begin
          swept_r[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else if (&swept_r) begin
      init_done_r <= 1'b1;
    end
  end

  assign o_init_done = init_done_r;

  // ---------------------------------------------------------------------------
  // Closed windows toward the partitioner
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      win_push_valid_r <= 1'b0;
    end else begin
      win_push_valid_r <= close;
    end
  end

  always_ff @(posedge i_clk) begin
    if (close) begin
      win_push_r <= win_push;
    end
  end

  dsk_fifo #(
      .WIDTH($bits(dsk_win_info_t)),
      .DEPTH(2)
  ) u_win_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(win_push_valid_r),
      .o_push_ready(win_fifo_ready),
      .i_push_data (win_push_r),
      .o_pop_valid (o_win_valid),
      .i_pop_ready (i_win_ready),
      .o_pop_data  (o_win),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is bounded by the two buffers, so the count is not needed.
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Stage F: key info write and record tap
  // ---------------------------------------------------------------------------
  logic                      f_valid_r;
  logic                      f_buf_r;
  logic          [ ID_W-1:0] f_index_r;
  logic          [VAL_W-1:0] f_value_r;
  // The tails stay in the tables, rows have no degree and keys no carry.
  /* verilator lint_off UNUSEDSIGNAL */
  dsk_win_ent_t              f_row_r;
  dsk_win_ent_t              f_key_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      f_row_hit_r;
  logic                      f_key_hit_r;
  logic          [ ID_W-1:0] f_row_tail_r;
  logic          [ ID_W-1:0] f_key_tail_r;
  dsk_key_info_t             f_key_info;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      f_valid_r <= 1'b0;
    end else begin
      f_valid_r <= commit;
    end
  end

  always_ff @(posedge i_clk) begin
    f_buf_r      <= cur_buf;
    f_index_r    <= ID_W'(nnz_r);
    f_value_r    <= e_value;
    f_row_r      <= ok_ent;
    f_key_r      <= ck_ent;
    f_row_hit_r  <= ok_hit;
    f_key_hit_r  <= ck_hit;
    f_row_tail_r <= ok_old_tail;
    f_key_tail_r <= ck_old_tail;
  end

  assign f_key_info.ckey   = f_key_r.key;
  assign f_key_info.degree = f_key_r.degree;

  // record tap
  assign o_tap_valid       = i_rst_n && f_valid_r;
  assign o_tap.buf_sel     = f_buf_r;
  assign o_tap.index       = f_index_r;
  assign o_tap.row_id      = f_row_r.id;
  assign o_tap.key_id      = f_key_r.id;
  assign o_tap.value       = f_value_r;
  assign o_tap.row_link    = f_row_hit_r;
  assign o_tap.row_tail    = f_row_tail_r;
  assign o_tap.key_link    = f_key_hit_r;
  assign o_tap.key_tail    = f_key_tail_r;
  assign o_tap.okey        = f_row_r.key;
  assign o_tap.carry       = f_row_r.carry;
  assign o_tap.prev_row    = f_row_r.prev_row;

  dsk_window_store #(
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_store (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_valid         (f_valid_r),
      .i_wr_buf           (f_buf_r),
      .i_wr_key_id        (f_key_r.id),
      .i_wr_key           (f_key_info),
      .i_sched_key_rd_en  (i_sched_key_rd_en),
      .i_sched_key_rd     (i_sched_key_rd),
      .o_sched_key_rd_data(o_sched_key_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_perf_close       <= 1'b0;
      o_perf_close_cause <= CLOSE_NNZ;
      o_perf_win_keys    <= '0;
      o_perf_stall_coord <= 1'b0;
    end else begin
      o_perf_close       <= close;
      o_perf_stall_coord <= open_r && !i_stop && !issue_block_r && (rb_issue_r == rb_wr_r);
      if (close) begin
        o_perf_close_cause <= close_cause;
        o_perf_win_keys    <= win_push.nkeys;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_win_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    win_push_valid_r |-> win_fifo_ready);
  a_tables_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ck_e_valid == ok_e_valid);
  a_no_empty_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) early |-> (nnz_r != '0));
  a_e_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    ck_e_valid |-> (open_r && (rb_commit_r != rb_issue_r)));
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_release_valid |-> (buf_state_r[i_release_buf] == BUF_HELD));
  a_nz_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_nz_valid && !o_nz_ready) |=> i_nz_valid);
  a_win_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_win_valid && !i_win_ready) |=> (o_win_valid && $stable(
      o_win
  )));
  a_rb_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((rb_issue_r - rb_commit_r) <= (rb_wr_r - rb_commit_r)));
  a_caps_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_r |-> ((b_cap_r != '0) && (c_cap_r != '0)));
  initial begin
    assert ((1 << EPOCH_W) >= SETS)
    else $error("dsk_window epoch must outlast one scrub sweep");
    assert (WINDOW_NNZ == (1 << $clog2(WINDOW_NNZ)) && WINDOW_NNZ >= 16)
    else $error("dsk_window window size must be a power of two, at least 16");
  end
`endif

endmodule
