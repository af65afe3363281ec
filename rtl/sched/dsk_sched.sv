// =============================================================================
// dsk_sched.sv : per-cluster operation ordering and queues
// =============================================================================

module dsk_sched
  import dsk_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 8,
    parameter int unsigned WINDOW_NNZ = 2048,
    parameter int unsigned ACC_LINES  = 512
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input dsk_job_cfg_t i_cfg,
    input logic         i_job_start,
    input logic         i_stop,
    input logic         i_flush,

    // partitioned window in
    input  logic                     i_part_valid,
    output logic                     o_part_ready,
    input  dsk_part_out_t            i_part,
    output logic                     o_list_rd_en,
    output dsk_list_rd_t             o_list_rd,
    input  logic          [ID_W-1:0] i_list_rd_data,
    output logic                     o_compute_waiting,

    // resident-row directory for the partitioner
    input  logic             i_res_rd_en,
    input  logic [KEY_W-1:0] i_res_rd_okey,
    output logic             o_res_rd_hit,
    output logic [ CL_W-1:0] o_res_rd_cluster,

    // window buffer reads and release
    output logic          o_row_rd_en,
    output dsk_win_rd_t   o_row_rd,
    input  dsk_row_info_t i_row_rd_data,
    output logic          o_key_rd_en,
    output dsk_win_rd_t   o_key_rd,
    input  dsk_key_info_t i_key_rd_data,
    output logic          o_release_valid,
    output logic          o_release_buf,

    // record tap of the window fill
    input logic     i_tap_valid,
    input dsk_tap_t i_tap,

    // window keys to the row cache
    output logic         o_key_valid,
    input  logic         i_key_ready,
    output dsk_win_key_t o_key,

    // operation queues
    output logic    [N_CLUSTERS-1:0] o_op_valid,
    input  logic    [N_CLUSTERS-1:0] i_op_ready,
    output dsk_op_t [N_CLUSTERS-1:0] o_op,

    // cluster progress and freed accumulator slots
    input logic [N_CLUSTERS-1:0]             i_wend_valid,
    input logic [N_CLUSTERS-1:0]             i_slot_free_valid,
    input logic [N_CLUSTERS-1:0][SLOT_W-1:0] i_slot_free,

    output logic o_perf_stall_queue,
    output logic o_perf_stall_slot,
    output logic o_perf_c_evict,
    output logic o_perf_c_move
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned OPEN_ROWS = 8;
  localparam int unsigned READ_PORTS = 2;
  localparam int unsigned READERS = N_CLUSTERS * READ_PORTS;
  localparam int unsigned CTX_W = $clog2(OPEN_ROWS);
  localparam int unsigned CL_IDX_W = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1;
  localparam int unsigned IDX_SETS = (N_CLUSTERS * ACC_LINES) / 4;
  localparam int unsigned LOC_W = 1 + $clog2(IDX_SETS) + 2;
  localparam int unsigned LOOKUP_AT = LIST_RD_LAT + WIN_RD_LAT;
  localparam int unsigned OPEN_LAT = LOOKUP_AT + 3;

  typedef enum logic {
    T_IDLE,
    T_BUSY
  } state_e;

  // ---------------------------------------------------------------------------
  // Window hand-over and the two-window limit
  // ---------------------------------------------------------------------------
  state_e                              state_r;
  dsk_part_out_t                       part_r;
  logic                                start_r;
  logic                                key_wait_r;
  logic                                cl_start_r;
  logic                                first_key;
  logic                                release_r;
  logic                                job_live_r;
  logic          [N_CLUSTERS-1:0][1:0] outstanding_r;
  logic                                window_ok;
  logic                                part_take;
  logic          [N_CLUSTERS-1:0]      cl_done;
  logic          [N_CLUSTERS-1:0]      cl_wended;
  logic                                released_r;
  logic                                keys_busy;
  logic                                buf_sel;

  assign buf_sel = part_r.win.buf_sel;

  // Window w + 2 waits until every cluster has taken WEND(w).
  always_comb begin
    window_ok = 1'b1;
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      if (outstanding_r[c] > 2'd1) begin
        window_ok = 1'b0;
      end
    end
  end

  assign o_part_ready = i_rst_n && (state_r == T_IDLE) && !release_r && window_ok && !i_stop
                        && !i_flush;
  assign part_take = i_part_valid && o_part_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r       <= T_IDLE;
      start_r       <= 1'b0;
      key_wait_r    <= 1'b0;
      cl_start_r    <= 1'b0;
      release_r     <= 1'b0;
      released_r    <= 1'b0;
      job_live_r    <= 1'b0;
      outstanding_r <= '0;
    end else begin
      start_r    <= part_take;
      cl_start_r <= first_key;
      release_r  <= 1'b0;
      if (start_r) begin
        key_wait_r <= 1'b1;
      end else if (first_key) begin
        key_wait_r <= 1'b0;
      end
      unique case (state_r)
        T_IDLE: begin
          if (part_take) begin
            state_r    <= T_BUSY;
            released_r <= 1'b0;
          end
        end
        T_BUSY: begin
          if (!released_r && !start_r && !key_wait_r && !cl_start_r && (&cl_wended)
              && !keys_busy) begin
            released_r <= 1'b1;
            release_r  <= 1'b1;
          end
          if (released_r && (&cl_done)) begin
            state_r <= T_IDLE;
          end
        end
        default: state_r <= T_IDLE;
      endcase

      if (i_job_start) begin
        job_live_r <= 1'b1;
      end else if (part_take && i_part.win.last) begin
        job_live_r <= 1'b0;
      end

      for (int c = 0; c < int'(N_CLUSTERS); c++) begin
        outstanding_r[c] <= outstanding_r[c] + 2'(part_take) - 2'(i_wend_valid[c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (part_take) begin
      part_r <= i_part;
    end
  end

  // The clusters start once the row cache has taken the window's first key.
  // Requests name only the window parity, so an operation of window w must
  // not reach the row cache while window w - 2 still holds that parity.
  assign first_key = key_wait_r && o_key_valid && i_key_ready;

  assign o_release_valid = release_r;
  assign o_release_buf = buf_sel;

  // ---------------------------------------------------------------------------
  // Job constants
  // ---------------------------------------------------------------------------
  // The slot cap decides the install slot and its index write, which missed
  // 3.0 ns behind the port's input budget, so the job constants come from
  // flops. They change only between jobs, long before the first window.
  logic [      1:0] prod_log2_r;
  logic [      1:0] val_bytes_log2_r;
  logic [LPR_W-1:0] c_lines_r;
  logic [ SLOT_W:0] c_rows_cap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_log2_r      <= '0;
      val_bytes_log2_r <= '0;
      c_lines_r        <= '0;
      c_rows_cap_r     <= '0;
    end else begin
      prod_log2_r      <= i_cfg.prod_log2;
      val_bytes_log2_r <= i_cfg.val_bytes_log2;
      c_lines_r        <= i_cfg.c_lines;
      c_rows_cap_r     <= i_cfg.c_rows_cap;
    end
  end

  // ---------------------------------------------------------------------------
  // Key list
  // ---------------------------------------------------------------------------
  dsk_sched_keys #(
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_keys (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_stop       (i_stop),
      .i_start      (start_r),
      .i_buf_sel    (buf_sel),
      .i_wpar       (part_r.win.window[0]),
      .i_nkeys      (part_r.win.nkeys),
      .o_busy       (keys_busy),
      .o_key_rd_en  (o_key_rd_en),
      .o_key_rd     (o_key_rd),
      .i_key_rd_data(i_key_rd_data),
      .o_key_valid  (o_key_valid),
      .i_key_ready  (i_key_ready),
      .o_key        (o_key)
  );

  // ---------------------------------------------------------------------------
  // Record copy, READ_PORTS reads per cluster per cycle
  // ---------------------------------------------------------------------------
  logic [READERS-1:0]            rec_req;
  logic [READERS-1:0][ ID_W-1:0] rec_addr;
  logic [READERS-1:0]            rec_grant;
  logic [READERS-1:0][ ID_W-1:0] rec_key_id;
  logic [READERS-1:0][VAL_W-1:0] rec_value;
  logic [READERS-1:0][ ID_W-1:0] rec_prev;
  logic [   ID_W-1:0]            row_tail;

  dsk_sched_mirror #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ),
      .READ_PORTS(READ_PORTS)
  ) u_mirror (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_tap_valid  (i_tap_valid),
      .i_tap        (i_tap),
      .i_buf_sel    (buf_sel),
      .i_tail_rd_en (o_row_rd_en),
      .i_tail_rd_row(i_list_rd_data),
      .o_tail       (row_tail),
      .i_rd_req     (rec_req),
      .i_rd_addr    (rec_addr),
      .o_rd_grant   (rec_grant),
      .o_rd_key_id  (rec_key_id),
      .o_rd_value   (rec_value),
      .o_rd_prev    (rec_prev)
  );

  // ---------------------------------------------------------------------------
  // Row open pipeline: list, row info, key index
  // ---------------------------------------------------------------------------
  logic [N_CLUSTERS-1:0]             open_req;
  logic [N_CLUSTERS-1:0]             open_leave;
  logic [N_CLUSTERS-1:0][SLOT_W-1:0] open_idx;
  logic [N_CLUSTERS-1:0]             open_retry;
  logic [N_CLUSTERS-1:0][ CTX_W-1:0] open_ctx;
  logic [N_CLUSTERS-1:0]             open_grant;
  logic [  CL_IDX_W-1:0]             open_cl;
  logic                              open_any;

  dsk_arb_rr #(
      .N(N_CLUSTERS)
  ) u_open_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (open_req),
      .i_advance(1'b1),
      .o_grant  (open_grant),
      .o_index  (open_cl),
      .o_valid  (open_any)
  );

  typedef struct packed {
    logic [CL_IDX_W-1:0] cluster;
    logic                leave;
    logic [SLOT_W-1:0]   idx;
    logic                retry;
    logic [CTX_W-1:0]    ctx;
    logic [KEY_W-1:0]    okey;
    logic [ID_W-1:0]     tail;
    logic [CNT_W-1:0]    degree;
  } open_stage_t;

  logic        [OPEN_LAT:1] os_valid_r;
  open_stage_t [OPEN_LAT:1] os_r;
  open_stage_t              os_last;

  assign o_list_rd_en      = open_any;
  assign o_list_rd.buf_sel = buf_sel;
  assign o_list_rd.leave   = open_leave[open_cl];
  assign o_list_rd.cluster = CL_W'(open_cl);
  assign o_list_rd.index   = open_idx[open_cl];

  // row info read once the list entry is back
  assign o_row_rd_en       = os_valid_r[LIST_RD_LAT];
  assign o_row_rd.buf_sel  = buf_sel;
  assign o_row_rd.addr     = i_list_rd_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      os_valid_r <= '0;
    end else begin
      os_valid_r <= {os_valid_r[OPEN_LAT-1:1], open_any};
    end
  end

  always_ff @(posedge i_clk) begin
    os_r[1].cluster <= open_cl;
    os_r[1].leave   <= open_leave[open_cl];
    os_r[1].idx     <= open_idx[open_cl];
    os_r[1].retry   <= open_retry[open_cl];
    os_r[1].ctx     <= open_ctx[open_cl];
    os_r[1].okey    <= '0;
    os_r[1].tail    <= '0;
    os_r[1].degree  <= '0;
    for (int s = 2; s <= int'(OPEN_LAT); s++) begin
      os_r[s] <= os_r[s-1];
    end
    os_r[LOOKUP_AT+1].okey   <= i_row_rd_data.okey;
    os_r[LOOKUP_AT+1].tail   <= row_tail;
    os_r[LOOKUP_AT+1].degree <= i_row_rd_data.degree;
  end

  assign os_last = os_r[OPEN_LAT];

  // ---------------------------------------------------------------------------
  // Key index and directory
  // ---------------------------------------------------------------------------
  logic                              lk_hit;
  logic [    SLOT_W-1:0]             lk_slot;
  logic [     LOC_W-1:0]             lk_loc;
  logic                              lk_room;
  logic [     LOC_W-1:0]             lk_free_loc;
  logic [N_CLUSTERS-1:0]             ins_en;
  logic [N_CLUSTERS-1:0][ LOC_W-1:0] ins_loc;
  logic [N_CLUSTERS-1:0][SLOT_W-1:0] ins_slot;
  logic [N_CLUSTERS-1:0]             del_en;
  logic [N_CLUSTERS-1:0][ LOC_W-1:0] del_loc;
  logic [      CL_W-1:0]             res_rd_cluster;

  dsk_sched_index #(
      .N_CLUSTERS(N_CLUSTERS),
      .ACC_LINES (ACC_LINES)
  ) u_index (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_flush || i_job_start),
      .i_lk_en      (os_valid_r[LOOKUP_AT]),
      .i_lk_okey    (i_row_rd_data.okey),
      .i_lk_cluster (CL_W'(os_r[LOOKUP_AT].cluster)),
      .o_lk_hit     (lk_hit),
      .o_lk_slot    (lk_slot),
      .o_lk_loc     (lk_loc),
      .o_lk_room    (lk_room),
      .o_lk_free_loc(lk_free_loc),
      .i_ins_en     (|ins_en),
      .i_ins_loc    (ins_loc[os_last.cluster]),
      .i_ins_okey   (os_last.okey),
      .i_ins_cluster(CL_W'(os_last.cluster)),
      .i_ins_slot   (ins_slot[os_last.cluster]),
      .i_del_en     (|del_en),
      .i_del_loc    (del_loc[os_last.cluster]),
      .i_dir_en     (i_res_rd_en),
      .i_dir_okey   (i_res_rd_okey),
      .o_dir_hit    (o_res_rd_hit),
      .o_dir_cluster(res_rd_cluster)
  );

  assign o_res_rd_cluster = res_rd_cluster;

  // ---------------------------------------------------------------------------
  // Clusters
  // ---------------------------------------------------------------------------
  logic [N_CLUSTERS-1:0] queue_empty;
  logic [N_CLUSTERS-1:0] stall_queue;
  logic [N_CLUSTERS-1:0] stall_slot;
  logic [N_CLUSTERS-1:0] evict;
  logic [N_CLUSTERS-1:0] move;

  for (genvar c = 0; c < int'(N_CLUSTERS); c++) begin : g_cluster
    dsk_sched_cluster #(
        .N_CLUSTERS(N_CLUSTERS),
        .WINDOW_NNZ(WINDOW_NNZ),
        .ACC_LINES (ACC_LINES),
        .OPEN_ROWS (OPEN_ROWS),
        .LOC_W     (LOC_W),
        .READ_PORTS(READ_PORTS)
    ) u_cluster (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_job_start      (i_job_start),
        .i_stop           (i_stop),
        .i_flush          (i_flush),
        .i_prod_log2      (prod_log2_r),
        .i_val_bytes_log2 (val_bytes_log2_r),
        .i_c_lines        (c_lines_r),
        .i_cap            (c_rows_cap_r),
        .i_start          (cl_start_r),
        .i_window         (part_r.win.window),
        .i_rows           (part_r.rows[c]),
        .i_carried        (part_r.carried[c]),
        .i_leaving        (part_r.leaving[c]),
        .i_last           (part_r.win.last),
        .o_wended         (cl_wended[c]),
        .o_done           (cl_done[c]),
        .o_open_req       (open_req[c]),
        .o_open_leave     (open_leave[c]),
        .o_open_idx       (open_idx[c]),
        .o_open_retry     (open_retry[c]),
        .o_open_ctx       (open_ctx[c]),
        .i_open_grant     (open_grant[c]),
        .i_inst_next      (os_valid_r[OPEN_LAT-1] && (os_r[OPEN_LAT-1].cluster == CL_IDX_W'(c))),
        .i_ev_valid       (os_valid_r[OPEN_LAT] && (os_last.cluster == CL_IDX_W'(c))),
        .i_ev_leave       (os_last.leave),
        .i_ev_idx         (os_last.idx),
        .i_ev_retry       (os_last.retry),
        .i_ev_ctx         (os_last.ctx),
        .i_ev_okey        (os_last.okey),
        .i_ev_tail        (os_last.tail),
        .i_ev_degree      (os_last.degree),
        .i_ev_hit         (lk_hit),
        .i_ev_hit_slot    (lk_slot),
        .i_ev_hit_loc     (lk_loc),
        .i_ev_room        (lk_room),
        .i_ev_free_loc    (lk_free_loc),
        .o_ins_en         (ins_en[c]),
        .o_ins_loc        (ins_loc[c]),
        .o_ins_slot       (ins_slot[c]),
        .o_del_en         (del_en[c]),
        .o_del_loc        (del_loc[c]),
        .o_rec_req        (rec_req[c*READ_PORTS+:READ_PORTS]),
        .o_rec_addr       (rec_addr[c*READ_PORTS+:READ_PORTS]),
        .i_rec_grant      (rec_grant[c*READ_PORTS+:READ_PORTS]),
        .i_rec_key_id     (rec_key_id[c*READ_PORTS+:READ_PORTS]),
        .i_rec_value      (rec_value[c*READ_PORTS+:READ_PORTS]),
        .i_rec_prev       (rec_prev[c*READ_PORTS+:READ_PORTS]),
        .i_slot_free_valid(i_slot_free_valid[c]),
        .i_slot_free      (i_slot_free[c]),
        .o_op_valid       (o_op_valid[c]),
        .i_op_ready       (i_op_ready[c]),
        .o_op             (o_op[c]),
        .o_queue_empty    (queue_empty[c]),
        .o_stall_queue    (stall_queue[c]),
        .o_stall_slot     (stall_slot[c]),
        .o_evict          (evict[c]),
        .o_move           (move[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Compute-waiting hint and counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_compute_waiting  <= 1'b0;
      o_perf_stall_queue <= 1'b0;
      o_perf_stall_slot  <= 1'b0;
      o_perf_c_evict     <= 1'b0;
      o_perf_c_move      <= 1'b0;
    end else begin
      o_compute_waiting  <= job_live_r && (state_r == T_IDLE) && (&queue_empty);
      o_perf_stall_queue <= |stall_queue;
      o_perf_stall_slot  <= |stall_slot;
      o_perf_c_evict     <= |evict;
      o_perf_c_move      <= |move;
    end
  end

  // Configuration fields and window fields used elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  logic inputs_unused;
  assign inputs_unused = ^{i_cfg, i_part.win, i_row_rd_data, part_r};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) part_take |-> window_ok);
  for (genvar c = 0; c < int'(N_CLUSTERS); c++) begin : g_check
    a_wend_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_wend_valid[c] |-> (outstanding_r[c] != 2'd0));
    a_two_windows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) outstanding_r[c] <= 2'd2);
  end
  a_cfg_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    part_take |-> (c_rows_cap_r == i_cfg.c_rows_cap) && (c_lines_r == i_cfg.c_lines));
  a_window_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    part_take |-> ((32'(i_part.win.nnz) <= WINDOW_NNZ) && (32'(i_part.win.nrows) <= WINDOW_NNZ)
                   && (32'(i_part.win.nkeys) <= WINDOW_NNZ)));
  a_part_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_part_valid && !o_part_ready) |=> i_part_valid);
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(open_grant));
  a_one_install :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(
      ins_en
  ) && $onehot0(
      del_en
  ) && $onehot0(
      evict | move
  ));
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) release_r |=> !release_r);
  a_no_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (released_r || (state_r == T_IDLE && !release_r)) |-> !((rec_req != '0) || o_list_rd_en));
`endif

endmodule
