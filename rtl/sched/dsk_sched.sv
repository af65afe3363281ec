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

    // window buffer reads and release
    output logic          o_row_rd_en,
    output dsk_win_rd_t   o_row_rd,
    input  dsk_row_info_t i_row_rd_data,
    output logic          o_key_rd_en,
    output dsk_win_rd_t   o_key_rd,
    input  dsk_key_info_t i_key_rd_data,
    output logic          o_rec_rd_en,
    output dsk_win_rd_t   o_rec_rd,
    input  dsk_rec_t      i_rec_rd_data,
    output logic          o_release_valid,
    output logic          o_release_buf,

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
    output logic o_perf_stall_slot
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned OPEN_ROWS = 8;
  localparam int unsigned CTX_W = $clog2(OPEN_ROWS);
  localparam int unsigned CL_IDX_W = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1;
  localparam int unsigned ROW_IDX_W = $clog2(WINDOW_NNZ);
  localparam int unsigned OPEN_LAT = 2 * WIN_RD_LAT + 1;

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
            state_r <= T_BUSY;
          end
        end
        T_BUSY: begin
          if (!start_r && !key_wait_r && !cl_start_r && (&cl_done) && !keys_busy) begin
            state_r   <= T_IDLE;
            release_r <= 1'b1;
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
  assign o_release_buf   = buf_sel;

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
  // Row open pipeline: list, row info, row-to-slot table
  // ---------------------------------------------------------------------------
  logic [N_CLUSTERS-1:0]             open_req;
  logic [N_CLUSTERS-1:0]             open_carry;
  logic [N_CLUSTERS-1:0]             open_old;
  logic [N_CLUSTERS-1:0][SLOT_W-1:0] open_idx;
  logic [N_CLUSTERS-1:0][ CTX_W-1:0] open_ctx;
  logic [N_CLUSTERS-1:0][SLOT_W-1:0] open_slot;
  logic [N_CLUSTERS-1:0]             open_grant;
  logic [  CL_IDX_W-1:0]             open_cl;
  logic                              open_any;

  logic [N_CLUSTERS-1:0]             open_row;
  logic [N_CLUSTERS-1:0]             row_grant;
  logic [  CL_IDX_W-1:0]             row_cl;
  logic                              row_any;
  logic [N_CLUSTERS-1:0]             carry_grant;
  logic [  CL_IDX_W-1:0]             carry_cl;
  logic                              carry_any;

  // Row opens go first. Carry passes are served one cluster at a time, so
  // early clusters reach their MAC phase while later ones still carry.
  dsk_arb_rr #(
      .N(N_CLUSTERS)
  ) u_open_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (open_row),
      .i_advance(1'b1),
      .o_grant  (row_grant),
      .o_index  (row_cl),
      .o_valid  (row_any)
  );

  dsk_arb_fixed #(
      .N(N_CLUSTERS)
  ) u_carry_arb (
      .i_req  (open_req & ~open_row),
      .o_grant(carry_grant),
      .o_index(carry_cl),
      .o_valid(carry_any)
  );

  assign open_any   = row_any || carry_any;
  assign open_cl    = row_any ? row_cl : carry_cl;
  assign open_grant = row_any ? row_grant : carry_grant;

  typedef struct packed {
    logic [CL_IDX_W-1:0] cluster;
    logic                carry;
    logic                old;
    logic [CTX_W-1:0]    ctx;
    logic [SLOT_W-1:0]   slot;
    logic [ID_W-1:0]     row;
    logic [KEY_W-1:0]    okey;
    logic [ID_W-1:0]     head;
  } open_stage_t;

  logic        [ OPEN_LAT:1] os_valid_r;
  open_stage_t [ OPEN_LAT:1] os_r;
  logic                      slot_re;
  logic        [ROW_IDX_W:0] slot_raddr;
  logic        [ SLOT_W-1:0] slot_rdata;
  logic        [ SLOT_W-1:0] ev_slot;
  logic                      ev_write;
  open_stage_t               os_last;

  assign o_list_rd_en = open_any;
  assign o_list_rd.buf_sel = buf_sel;
  assign o_list_rd.cluster = CL_W'(open_cl);
  assign o_list_rd.index = open_idx[open_cl];

  // row info read once the list entry is back
  assign o_row_rd_en = os_valid_r[WIN_RD_LAT];
  assign o_row_rd.buf_sel = buf_sel;
  assign o_row_rd.addr = i_list_rd_data;

  // A carried row takes the slot of its previous-window row; an opened row
  // that was carried finds its own entry written during the carry pass.
  assign slot_re = os_valid_r[2*WIN_RD_LAT] && (os_r[2*WIN_RD_LAT].carry || os_r[2*WIN_RD_LAT].old);
  assign slot_raddr = os_r[2*WIN_RD_LAT].carry
                      ? {!buf_sel, i_row_rd_data.prev_row[ROW_IDX_W-1:0]}
                      : {buf_sel, os_r[2*WIN_RD_LAT].row[ROW_IDX_W-1:0]};

  dsk_ram_1r1w #(
      .WIDTH(SLOT_W),
      .DEPTH(2 * WINDOW_NNZ)
  ) u_row_slot (
      .i_clk  (i_clk),
      .i_re   (slot_re),
      .i_raddr(slot_raddr),
      .o_rdata(slot_rdata),
      .i_we   (os_valid_r[OPEN_LAT] && ev_write),
      .i_waddr({buf_sel, os_last.row[ROW_IDX_W-1:0]}),
      .i_wdata(ev_slot)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      os_valid_r <= '0;
    end else begin
      os_valid_r <= {os_valid_r[OPEN_LAT-1:1], open_any};
    end
  end

  always_ff @(posedge i_clk) begin
    os_r[1].cluster <= open_cl;
    os_r[1].carry   <= open_carry[open_cl];
    os_r[1].old     <= open_old[open_cl];
    os_r[1].ctx     <= open_ctx[open_cl];
    os_r[1].slot    <= open_slot[open_cl];
    os_r[1].row     <= '0;
    os_r[1].okey    <= '0;
    os_r[1].head    <= '0;
    for (int s = 2; s <= int'(OPEN_LAT); s++) begin
      os_r[s].cluster <= os_r[s-1].cluster;
      os_r[s].carry   <= os_r[s-1].carry;
      os_r[s].old     <= os_r[s-1].old;
      os_r[s].ctx     <= os_r[s-1].ctx;
      os_r[s].slot    <= os_r[s-1].slot;
      os_r[s].row     <= os_r[s-1].row;
      os_r[s].okey    <= os_r[s-1].okey;
      os_r[s].head    <= os_r[s-1].head;
    end
    os_r[WIN_RD_LAT+1].row    <= i_list_rd_data;
    os_r[2*WIN_RD_LAT+1].okey <= i_row_rd_data.okey;
    os_r[2*WIN_RD_LAT+1].head <= i_row_rd_data.head;
  end

  assign os_last  = os_r[OPEN_LAT];
  assign ev_slot  = (os_last.carry || os_last.old) ? slot_rdata : os_last.slot;
  assign ev_write = os_last.carry || !os_last.old;

  // ---------------------------------------------------------------------------
  // Record reads, one per cycle over every open row of every cluster
  // ---------------------------------------------------------------------------
  logic [N_CLUSTERS-1:0]               rec_req;
  logic [N_CLUSTERS-1:0][    ID_W-1:0] rec_addr;
  logic [N_CLUSTERS-1:0][   CTX_W-1:0] rec_ctx;
  logic [N_CLUSTERS-1:0]               rec_grant;
  logic [  CL_IDX_W-1:0]               rec_cl;
  logic                                rec_any;
  logic [WIN_RD_LAT-1:0]               rt_valid_r;
  logic [WIN_RD_LAT-1:0][CL_IDX_W-1:0] rt_cluster_r;
  logic [WIN_RD_LAT-1:0][   CTX_W-1:0] rt_ctx_r;

  dsk_arb_rr #(
      .N(N_CLUSTERS)
  ) u_rec_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (rec_req),
      .i_advance(1'b1),
      .o_grant  (rec_grant),
      .o_index  (rec_cl),
      .o_valid  (rec_any)
  );

  assign o_rec_rd_en      = rec_any;
  assign o_rec_rd.buf_sel = buf_sel;
  assign o_rec_rd.addr    = rec_addr[rec_cl];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rt_valid_r <= '0;
    end else begin
      rt_valid_r <= {rt_valid_r[WIN_RD_LAT-2:0], rec_any};
    end
  end

  always_ff @(posedge i_clk) begin
    rt_cluster_r <= {rt_cluster_r[WIN_RD_LAT-2:0], rec_cl};
    rt_ctx_r     <= {rt_ctx_r[WIN_RD_LAT-2:0], rec_ctx[rec_cl]};
  end

  // ---------------------------------------------------------------------------
  // Clusters
  // ---------------------------------------------------------------------------
  logic [N_CLUSTERS-1:0] queue_empty;
  logic [N_CLUSTERS-1:0] stall_queue;
  logic [N_CLUSTERS-1:0] stall_slot;

  for (genvar c = 0; c < int'(N_CLUSTERS); c++) begin : g_cluster
    dsk_sched_cluster #(
        .N_CLUSTERS(N_CLUSTERS),
        .WINDOW_NNZ(WINDOW_NNZ),
        .ACC_LINES (ACC_LINES),
        .OPEN_ROWS (OPEN_ROWS)
    ) u_cluster (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_job_start(i_job_start),
        .i_stop(i_stop),
        .i_flush(i_flush),
        .i_prod_log2(i_cfg.prod_log2),
        .i_val_bytes_log2(i_cfg.val_bytes_log2),
        .i_c_lines(i_cfg.c_lines),
        .i_cap(i_cfg.c_rows_cap),
        .i_start(cl_start_r),
        .i_window(part_r.win.window),
        .i_rows(part_r.rows[c]),
        .i_carried(part_r.carried[c]),
        .i_last(part_r.win.last),
        .o_done(cl_done[c]),
        .o_open_req(open_req[c]),
        .o_open_carry(open_carry[c]),
        .o_open_row(open_row[c]),
        .o_open_old(open_old[c]),
        .o_open_idx(open_idx[c]),
        .o_open_ctx(open_ctx[c]),
        .o_open_slot(open_slot[c]),
        .i_open_grant(open_grant[c]),
        .i_ev_valid(os_valid_r[OPEN_LAT] && (os_last.cluster == CL_IDX_W'(c))),
        .i_ev_carry(os_last.carry),
        .i_ev_write(ev_write),
        .i_ev_ctx(os_last.ctx),
        .i_ev_slot(ev_slot),
        .i_ev_okey(os_last.okey),
        .i_ev_head(os_last.head),
        .o_rec_req(rec_req[c]),
        .o_rec_addr(rec_addr[c]),
        .o_rec_ctx(rec_ctx[c]),
        .i_rec_grant(rec_grant[c]),
        .i_rec_valid(rt_valid_r[WIN_RD_LAT-1] && (rt_cluster_r[WIN_RD_LAT-1] == CL_IDX_W'(c))),
        .i_rec_ctx(rt_ctx_r[WIN_RD_LAT-1]),
        .i_rec(i_rec_rd_data),
        .i_slot_free_valid(i_slot_free_valid[c]),
        .i_slot_free(i_slot_free[c]),
        .o_op_valid(o_op_valid[c]),
        .i_op_ready(i_op_ready[c]),
        .o_op(o_op[c]),
        .o_queue_empty(queue_empty[c]),
        .o_stall_queue(stall_queue[c]),
        .o_stall_slot(stall_slot[c])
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
    end else begin
      o_compute_waiting  <= job_live_r && (state_r == T_IDLE) && (&queue_empty);
      o_perf_stall_queue <= |stall_queue;
      o_perf_stall_slot  <= |stall_slot;
    end
  end

  // Configuration fields and window fields used elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  logic inputs_unused;
  assign inputs_unused = ^{i_cfg, i_part.win, i_row_rd_data, i_list_rd_data, part_r};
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
  a_window_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    part_take |-> ((32'(i_part.win.nnz) <= WINDOW_NNZ) && (32'(i_part.win.nrows) <= WINDOW_NNZ)
                   && (32'(i_part.win.nkeys) <= WINDOW_NNZ)));
  a_part_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_part_valid && !o_part_ready) |=> i_part_valid);
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(
      open_grant
  ) && $onehot0(
      rec_grant
  ));
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) release_r |=> !release_r);
  a_no_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (state_r == T_IDLE && !release_r) |-> !(o_rec_rd_en || o_list_rd_en));
`endif

endmodule
