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

    // partitioned window in, one list port per cluster
    input  logic                                     i_part_valid,
    output logic                                     o_part_ready,
    input  dsk_part_out_t                            i_part,
    output logic          [N_CLUSTERS-1:0]           o_list_rd_en,
    output dsk_list_rd_t  [N_CLUSTERS-1:0]           o_list_rd,
    input  logic          [N_CLUSTERS-1:0][ID_W-1:0] i_list_rd_data,
    output logic                                     o_compute_waiting,

    // resident-row directory for the partitioner
    input  logic             i_res_rd_en,
    input  logic [KEY_W-1:0] i_res_rd_okey,
    output logic             o_res_rd_hit,
    output logic [ CL_W-1:0] o_res_rd_cluster,

    // window key reads and release
    output logic                          o_key_rd_en,
    output dsk_win_rd_t                   o_key_rd,
    input  dsk_key_info_t [KEY_LANES-1:0] i_key_rd_data,
    output logic                          o_release_valid,
    output logic                          o_release_buf,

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
  localparam int unsigned OPEN_LANES = 2;
  localparam int unsigned ROW_READERS = N_CLUSTERS * OPEN_LANES;
  localparam int unsigned REC_BANKS = 2 * N_CLUSTERS;
  localparam int unsigned ROW_BANKS = 2 * N_CLUSTERS;
  localparam int unsigned NZ_W = $clog2(WINDOW_NNZ);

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
  logic             over_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_log2_r      <= '0;
      val_bytes_log2_r <= '0;
      c_lines_r        <= '0;
      c_rows_cap_r     <= '0;
      over_half_r      <= 1'b0;
    end else begin
      prod_log2_r      <= i_cfg.prod_log2;
      val_bytes_log2_r <= i_cfg.val_bytes_log2;
      c_lines_r        <= i_cfg.c_lines;
      c_rows_cap_r     <= i_cfg.c_rows_cap;
      over_half_r      <= ({i_cfg.c_rows_level, 1'b0} > {1'b0, i_cfg.c_rows_cap});
    end
  end

  // Two windows can need more slots than a cluster has only when the level
  // is above half the rows, and only then may a walk take the rows of the
  // window before once that window has left the cluster.
  logic [N_CLUSTERS-1:0] relax_ok;

  always_comb begin
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      relax_ok[c] = over_half_r && (outstanding_r[c] == 2'd1);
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
      .i_start      (part_take),
      .i_buf_sel    (i_part.win.buf_sel),
      .i_wpar       (i_part.win.window[0]),
      .i_nkeys      (i_part.win.nkeys),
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
  // A record keeps the previous record of its row and a mark on the record
  // that opened the row, so it is written once, in its arrival cycle.
  typedef struct packed {
    logic [ID_W-1:0]  key_id;
    logic [VAL_W-1:0] value;
    logic [ID_W-1:0]  prev;
    logic             first;
  } record_t;

  typedef struct packed {
    logic [KEY_W-1:0] okey;
    logic [ID_W-1:0]  tail;
  } row_word_t;

  record_t [READERS-1:0]            rec_word;
  logic    [READERS-1:0]            rec_req;
  logic    [READERS-1:0][ ID_W-1:0] rec_addr;
  logic    [READERS-1:0][ NZ_W-1:0] rec_bank_addr;
  logic    [READERS-1:0]            rec_grant;
  logic    [READERS-1:0][ ID_W-1:0] rec_key_id;
  logic    [READERS-1:0][VAL_W-1:0] rec_value;
  logic    [READERS-1:0][ ID_W-1:0] rec_prev;
  logic    [READERS-1:0]            rec_first;
  record_t                          tap_record;

  assign tap_record = '{
          key_id: i_tap.key_id,
          value: i_tap.value,
          prev: i_tap.row_tail,
          first: !i_tap.row_link
      };

  always_comb begin
    for (int r = 0; r < int'(READERS); r++) begin
      rec_bank_addr[r] = rec_addr[r][NZ_W-1:0];
      rec_key_id[r]    = rec_word[r].key_id;
      rec_value[r]     = rec_word[r].value;
      rec_prev[r]      = rec_word[r].prev;
      rec_first[r]     = rec_word[r].first;
    end
  end

  dsk_sched_banks #(
      .WIDTH     ($bits(record_t)),
      .WINDOW_NNZ(WINDOW_NNZ),
      .BANKS     (REC_BANKS),
      .READERS   (READERS)
  ) u_records (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_we      (i_tap_valid),
      .i_wbuf    (i_tap.buf_sel),
      .i_waddr   (i_tap.index[NZ_W-1:0]),
      .i_wdata   (tap_record),
      .i_buf_sel (buf_sel),
      .i_rd_req  (rec_req),
      .i_rd_addr (rec_bank_addr),
      .o_rd_grant(rec_grant),
      .o_rd_data (rec_word)
  );

  // ---------------------------------------------------------------------------
  // Row table: output key and latest record of each row, OPEN_LANES reads per
  // cluster per cycle
  // ---------------------------------------------------------------------------
  // Every record of a row rewrites the row's word, so the word holds the
  // row's latest record once the window closes.
  row_word_t [ROW_READERS-1:0]            row_word;
  logic      [ROW_READERS-1:0]            row_req;
  logic      [ROW_READERS-1:0][ ID_W-1:0] row_addr;
  logic      [ROW_READERS-1:0][ NZ_W-1:0] row_bank_addr;
  logic      [ROW_READERS-1:0]            row_grant;
  logic      [ROW_READERS-1:0][KEY_W-1:0] row_okey;
  logic      [ROW_READERS-1:0][ ID_W-1:0] row_tail;
  row_word_t                              tap_row;

  assign tap_row = '{okey: i_tap.okey, tail: i_tap.index};

  always_comb begin
    for (int r = 0; r < int'(ROW_READERS); r++) begin
      row_bank_addr[r] = row_addr[r][NZ_W-1:0];
      row_okey[r]      = row_word[r].okey;
      row_tail[r]      = row_word[r].tail;
    end
  end

  dsk_sched_banks #(
      .WIDTH     ($bits(row_word_t)),
      .WINDOW_NNZ(WINDOW_NNZ),
      .BANKS     (ROW_BANKS),
      .READERS   (ROW_READERS)
  ) u_rows (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_we      (i_tap_valid),
      .i_wbuf    (i_tap.buf_sel),
      .i_waddr   (i_tap.row_id[NZ_W-1:0]),
      .i_wdata   (tap_row),
      .i_buf_sel (buf_sel),
      .i_rd_req  (row_req),
      .i_rd_addr (row_bank_addr),
      .o_rd_grant(row_grant),
      .o_rd_data (row_word)
  );

  // ---------------------------------------------------------------------------
  // Directory: the key index is banked by cluster, and every bank is probed
  // ---------------------------------------------------------------------------
  logic [N_CLUSTERS-1:0] dir_hit;
  logic                  dir_any;
  logic [      CL_W-1:0] dir_cluster;

  always_comb begin
    dir_any     = |dir_hit;
    dir_cluster = '0;
    for (int c = int'(N_CLUSTERS) - 1; c >= 0; c--) begin
      if (dir_hit[c]) begin
        dir_cluster = CL_W'(c);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_res_rd_hit     <= 1'b0;
      o_res_rd_cluster <= '0;
    end else begin
      o_res_rd_hit     <= dir_any;
      o_res_rd_cluster <= dir_cluster;
    end
  end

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
        .CLUSTER   (c),
        .OPEN_ROWS (OPEN_ROWS),
        .READ_PORTS(READ_PORTS),
        .OPEN_LANES(OPEN_LANES)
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
        .i_relax_ok       (relax_ok[c]),
        .i_window         (part_r.win.window),
        .i_rows           (part_r.rows[c]),
        .i_carried        (part_r.carried[c]),
        .i_leaving        (part_r.leaving[c]),
        .i_last           (part_r.win.last),
        .o_wended         (cl_wended[c]),
        .o_done           (cl_done[c]),
        .i_buf_sel        (buf_sel),
        .o_list_rd_en     (o_list_rd_en[c]),
        .o_list_rd        (o_list_rd[c]),
        .i_list_rd_data   (i_list_rd_data[c]),
        .o_row_req        (row_req[c*OPEN_LANES+:OPEN_LANES]),
        .o_row_addr       (row_addr[c*OPEN_LANES+:OPEN_LANES]),
        .i_row_grant      (row_grant[c*OPEN_LANES+:OPEN_LANES]),
        .i_row_okey       (row_okey[c*OPEN_LANES+:OPEN_LANES]),
        .i_row_tail       (row_tail[c*OPEN_LANES+:OPEN_LANES]),
        .i_dir_en         (i_res_rd_en),
        .i_dir_okey       (i_res_rd_okey),
        .o_dir_hit        (dir_hit[c]),
        .o_rec_req        (rec_req[c*READ_PORTS+:READ_PORTS]),
        .o_rec_addr       (rec_addr[c*READ_PORTS+:READ_PORTS]),
        .i_rec_grant      (rec_grant[c*READ_PORTS+:READ_PORTS]),
        .i_rec_key_id     (rec_key_id[c*READ_PORTS+:READ_PORTS]),
        .i_rec_value      (rec_value[c*READ_PORTS+:READ_PORTS]),
        .i_rec_prev       (rec_prev[c*READ_PORTS+:READ_PORTS]),
        .i_rec_first      (rec_first[c*READ_PORTS+:READ_PORTS]),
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
  // Clusters install in the same cycle, so victim and move events are
  // counted here and leave as one pulse per cycle. The count is behind by
  // at most the events of the last few cycles, far less than a drain takes.
  localparam int unsigned EVENT_W = 16;

  logic [EVENT_W-1:0] evict_pending_r;
  logic [EVENT_W-1:0] move_pending_r;
  logic [EVENT_W-1:0] evict_now;
  logic [EVENT_W-1:0] move_now;

  always_comb begin
    evict_now = '0;
    move_now  = '0;
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      evict_now = evict_now + EVENT_W'(evict[c]);
      move_now  = move_now + EVENT_W'(move[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_compute_waiting  <= 1'b0;
      o_perf_stall_queue <= 1'b0;
      o_perf_stall_slot  <= 1'b0;
      o_perf_c_evict     <= 1'b0;
      o_perf_c_move      <= 1'b0;
      evict_pending_r    <= '0;
      move_pending_r     <= '0;
    end else begin
      o_compute_waiting  <= job_live_r && (state_r == T_IDLE) && (&queue_empty);
      o_perf_stall_queue <= |stall_queue;
      o_perf_stall_slot  <= |stall_slot;
      o_perf_c_evict     <= (evict_pending_r != '0);
      o_perf_c_move      <= (move_pending_r != '0);
      evict_pending_r    <= evict_pending_r + evict_now - EVENT_W'(evict_pending_r != '0);
      move_pending_r     <= move_pending_r + move_now - EVENT_W'(move_pending_r != '0);
    end
  end

  // Configuration fields and window fields used elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  logic inputs_unused;
  assign inputs_unused = ^{i_cfg, i_part.win, part_r, i_tap, rec_addr, row_addr};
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
  a_event_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (evict_pending_r < EVENT_W'(1 << (EVENT_W - 1))) && (move_pending_r < EVENT_W'(1 << (EVENT_W - 1))));
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) release_r |=> !release_r);
  a_no_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (released_r || (state_r == T_IDLE && !release_r))
    |-> !((rec_req != '0) || (row_req != '0) || (o_list_rd_en != '0)));
  a_tap_other_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_tap_valid && ((rec_req != '0) || (row_req != '0))) |-> (i_tap.buf_sel != buf_sel));
  a_tap_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_tap_valid |-> (32'(i_tap.index) < WINDOW_NNZ) && (32'(i_tap.row_id) < WINDOW_NNZ));
  a_tap_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_tap_valid && i_tap.row_link) |-> (i_tap.row_tail < i_tap.index));
`endif

endmodule
