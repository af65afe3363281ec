// =============================================================================
// dsk_sched_cluster.sv : one cluster's walk, sequence and queue
// =============================================================================

module dsk_sched_cluster
  import dsk_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned WINDOW_NNZ = 2048,
    parameter  int unsigned ACC_LINES  = 512,
    parameter  int unsigned CLUSTER    = 0,
    parameter  int unsigned OPEN_ROWS  = 8,
    parameter  int unsigned READ_PORTS = 2,
    parameter  int unsigned OPEN_LANES = 2,
    localparam int unsigned CTX_W      = $clog2(OPEN_ROWS),
    localparam int unsigned ROWS_W     = SLOT_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_job_start,
    input logic i_stop,
    input logic i_flush,

    // job constants
    input logic [       1:0] i_prod_log2,
    input logic [       1:0] i_val_bytes_log2,
    input logic [ LPR_W-1:0] i_c_lines,
    input logic [ROWS_W-1:0] i_cap,

    // window start
    input  logic              i_start,
    input  logic              i_relax_ok,
    input  logic [ WIN_W-1:0] i_window,
    input  logic [ROWS_W-1:0] i_rows,
    input  logic [ROWS_W-1:0] i_carried,
    input  logic [ROWS_W-1:0] i_leaving,
    input  logic              i_last,
    output logic              o_wended,
    output logic              o_done,

    // this cluster's list port of dsk_part, window buffer
    input  logic                    i_buf_sel,
    output logic                    o_list_rd_en,
    output dsk_list_rd_t            o_list_rd,
    input  logic         [ID_W-1:0] i_list_rd_data,

    // row table reads, one port per lane
    output logic [OPEN_LANES-1:0]            o_row_req,
    output logic [OPEN_LANES-1:0][ ID_W-1:0] o_row_addr,
    input  logic [OPEN_LANES-1:0]            i_row_grant,
    input  logic [OPEN_LANES-1:0][KEY_W-1:0] i_row_okey,
    input  logic [OPEN_LANES-1:0][ ID_W-1:0] i_row_tail,

    // resident-row directory, hit one cycle after the read
    input  logic             i_dir_en,
    input  logic [KEY_W-1:0] i_dir_okey,
    output logic             o_dir_hit,

    // record reads from the record copy, one per port
    output logic [READ_PORTS-1:0]            o_rec_req,
    output logic [READ_PORTS-1:0][ ID_W-1:0] o_rec_addr,
    input  logic [READ_PORTS-1:0]            i_rec_grant,
    input  logic [READ_PORTS-1:0][ ID_W-1:0] i_rec_key_id,
    input  logic [READ_PORTS-1:0][VAL_W-1:0] i_rec_value,
    input  logic [READ_PORTS-1:0][ ID_W-1:0] i_rec_prev,
    input  logic [READ_PORTS-1:0]            i_rec_first,

    // freed slots
    input logic              i_slot_free_valid,
    input logic [SLOT_W-1:0] i_slot_free,

    // operation queue
    output logic    o_op_valid,
    input  logic    i_op_ready,
    output dsk_op_t o_op,
    output logic    o_queue_empty,

    output logic o_stall_queue,
    output logic o_stall_slot,
    output logic o_evict,
    output logic o_move
);

  // ---------------------------------------------------------------------------
  // Sizes and states
  // ---------------------------------------------------------------------------
  localparam int unsigned QDEPTH = 2 * WINDOW_NNZ / N_CLUSTERS;
  localparam int unsigned Q_CNT_W = $clog2(QDEPTH + 3);
  localparam int unsigned RETRY_CNT_W = $clog2(ACC_LINES + 3);
  localparam int unsigned START_DEPTH = 6;
  localparam int unsigned START_CNT_W = $clog2(START_DEPTH + 1);
  localparam int unsigned LOC_W = 1 + $clog2(ACC_LINES / 4) + 2;

  typedef enum logic [3:0] {
    P_IDLE,
    P_LEAVE,
    P_UNIDX,
    P_MARK,
    P_MAC,
    P_WEND,
    P_FLUSH,
    P_MARK_LAST,
    P_DONE
  } phase_e;

  typedef enum logic {
    C_FREE,
    C_ACTIVE
  } ctx_state_e;

  phase_e              phase_r;
  logic   [ WIN_W-1:0] window_r;
  logic   [ROWS_W-1:0] rows_r;
  logic   [ROWS_W-1:0] carried_r;
  logic   [ROWS_W-1:0] looked_r;
  logic   [ROWS_W-1:0] leaving_r;
  logic                last_r;
  logic   [ROWS_W-1:0] leave_idx_r;
  logic   [ROWS_W-1:0] leave_done_r;
  logic   [ROWS_W-1:0] open_idx_r;
  logic                win_start_r;
  logic                cur_par;

  assign cur_par  = window_r[0];
  assign o_done   = (phase_r == P_DONE);
  assign o_wended = (phase_r inside {P_FLUSH, P_MARK_LAST, P_DONE});

  logic                  push_valid;
  dsk_op_t               push_op;
  logic                  push_ready;
  logic    [Q_CNT_W-1:0] q_count;

  // ---------------------------------------------------------------------------
  // Resident rows, slots and drains
  // ---------------------------------------------------------------------------
  // The list starts with the rows that may be resident here. No victim is
  // taken until each of them has been looked up, so a row of this window is
  // never evicted ahead of its own open.
  logic                  inst_ok;
  logic    [ SLOT_W-1:0] inst_slot;
  logic                  can_open;
  logic    [        3:0] slot_avail;
  logic                  slot_reject;
  logic                  slot_wait;
  logic                  res_idle;
  logic                  flush_done;
  logic                  drain_valid;
  logic                  drain_ready;
  dsk_op_t               drain_op;
  logic                  inst_row;
  logic                  victim_gate;
  logic    [        1:0] inflight;
  logic                  inst_next;
  logic                  ev_valid;
  logic                  ev_leave;
  logic                  ev_retry;
  logic                  ev_prefix;
  logic    [ SLOT_W-1:0] ev_idx;
  logic    [  KEY_W-1:0] ev_okey;
  logic    [   ID_W-1:0] ev_tail;
  logic                  ev_hit;
  logic    [ SLOT_W-1:0] ev_hit_slot;
  logic    [  LOC_W-1:0] ev_hit_loc;
  logic                  ev_room;
  logic    [  LOC_W-1:0] ev_free_loc;
  logic                  ins_en;
  logic    [  LOC_W-1:0] ins_loc;
  logic                  del_en;
  logic    [  LOC_W-1:0] del_loc;

  assign inst_row = ev_valid && !ev_leave;

  dsk_sched_resident #(
      .ACC_LINES(ACC_LINES),
      .LOC_W    (LOC_W)
  ) u_resident (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (i_flush || i_job_start),
      .i_c_lines        (i_c_lines),
      .i_cap            (i_cap),
      .i_win_start      (win_start_r),
      .i_relax_ok       (i_relax_ok),
      .i_window         (window_r),
      .i_inst_next      (inst_next),
      .i_inflight       (inflight),
      .i_victim_gate    (victim_gate),
      .i_inst_valid     (ev_valid),
      .i_inst_leave     (ev_leave),
      .i_inst_hit       (ev_hit),
      .i_inst_hit_slot  (ev_hit_slot),
      .i_inst_hit_loc   (ev_hit_loc),
      .i_inst_okey      (ev_okey),
      .i_inst_room      (ev_room),
      .i_inst_free_loc  (ev_free_loc),
      .o_inst_ok        (inst_ok),
      .o_inst_slot      (inst_slot),
      .o_can_open       (can_open),
      .o_slot_avail     (slot_avail),
      .o_ins_en         (ins_en),
      .o_ins_loc        (ins_loc),
      .o_del_en         (del_en),
      .o_del_loc        (del_loc),
      .i_unidx_go       (phase_r == P_UNIDX),
      .i_flush_go       (phase_r == P_FLUSH),
      .o_idle           (res_idle),
      .o_flush_done     (flush_done),
      .o_drain_valid    (drain_valid),
      .i_drain_ready    (drain_ready),
      .o_drain          (drain_op),
      .i_slot_free_valid(i_slot_free_valid),
      .i_slot_free      (i_slot_free),
      .o_evict          (o_evict),
      .o_move           (o_move),
      .o_stall_slot     (slot_reject)
  );

  assign o_stall_slot = slot_reject || slot_wait;


  // ---------------------------------------------------------------------------
  // Row-open pipeline and this cluster's index bank
  // ---------------------------------------------------------------------------
  logic                   req_valid;
  logic                   req_ready;
  logic                   req_take;
  logic                   req_retry;
  logic                   req_prefix;
  logic [     SLOT_W-1:0] req_idx;
  logic                   leave_req;
  logic                   row_req;
  logic                   issue_ok;
  logic                   open_busy;

  // Rejected opens wait here. They go before the next list entry once
  // victims may be taken, and only then, so they never hold up the lookups
  // that open the victim gate.
  logic                   retry_valid;
  logic [     SLOT_W-1:0] retry_idx;
  logic                   retry_pop;
  logic                   retry_push_ready;
  logic [RETRY_CNT_W-1:0] retry_count;
  logic                   retry_first;

  assign leave_req = (phase_r == P_LEAVE) && (leave_idx_r != leaving_r);
  assign victim_gate = (looked_r >= carried_r);
  assign retry_first = retry_valid && (victim_gate || (open_idx_r == rows_r));
  assign row_req = (phase_r == P_MAC) && (retry_first || (open_idx_r != rows_r));
  assign req_valid = leave_req || row_req;
  assign req_retry = !leave_req && retry_first;
  assign req_idx     = leave_req ? leave_idx_r[SLOT_W-1:0]
                     : retry_first ? retry_idx : open_idx_r[SLOT_W-1:0];
  assign req_prefix = row_req && !retry_first && (open_idx_r < carried_r);
  assign req_take = req_valid && req_ready;
  assign retry_pop = req_take && row_req && retry_first;

  dsk_sched_open #(
      .CLUSTER   (CLUSTER),
      .ACC_LINES (ACC_LINES),
      .OPEN_LANES(OPEN_LANES)
  ) u_open (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_clear       (i_flush || i_job_start),
      .i_stop        (i_stop),
      .i_buf_sel     (i_buf_sel),
      .i_req_valid   (req_valid),
      .i_req_leave   (leave_req),
      .i_req_retry   (req_retry),
      .i_req_prefix  (req_prefix),
      .i_req_idx     (req_idx),
      .o_req_ready   (req_ready),
      .o_list_rd_en  (o_list_rd_en),
      .o_list_rd     (o_list_rd),
      .i_list_rd_data(i_list_rd_data),
      .o_row_req     (o_row_req),
      .o_row_addr    (o_row_addr),
      .i_row_grant   (i_row_grant),
      .i_row_okey    (i_row_okey),
      .i_row_tail    (i_row_tail),
      .i_issue_ok    (issue_ok),
      .i_slot_avail  (slot_avail),
      .o_slot_wait   (slot_wait),
      .o_inflight    (inflight),
      .o_busy        (open_busy),
      .o_inst_next   (inst_next),
      .o_ev_valid    (ev_valid),
      .o_ev_leave    (ev_leave),
      .o_ev_retry    (ev_retry),
      .o_ev_prefix   (ev_prefix),
      .o_ev_idx      (ev_idx),
      .o_ev_okey     (ev_okey),
      .o_ev_tail     (ev_tail),
      .o_ev_hit      (ev_hit),
      .o_ev_hit_slot (ev_hit_slot),
      .o_ev_hit_loc  (ev_hit_loc),
      .o_ev_room     (ev_room),
      .o_ev_free_loc (ev_free_loc),
      .i_ins_en      (ins_en),
      .i_ins_loc     (ins_loc),
      .i_ins_slot    (inst_slot),
      .i_del_en      (del_en),
      .i_del_loc     (del_loc),
      .i_dir_en      (i_dir_en),
      .i_dir_okey    (i_dir_okey),
      .o_dir_hit     (o_dir_hit)
  );

  dsk_fifo_ram #(
      .WIDTH(SLOT_W),
      .DEPTH(ACC_LINES)
  ) u_retry (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush || i_start),
      .i_push_valid(inst_row && !inst_ok),
      .o_push_ready(retry_push_ready),
      .i_push_data (ev_idx),
      .o_pop_valid (retry_valid),
      .i_pop_ready (retry_pop),
      .o_pop_data  (retry_idx),
      .o_count     (retry_count)
  );

  // ---------------------------------------------------------------------------
  // Opened rows waiting for a context
  // ---------------------------------------------------------------------------
  // A lookup goes ahead only with room here for every open in flight, so an
  // install never waits. The queue is bypassed when empty.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ID_W-1:0]   tail;
  } started_t;

  logic                       inst_start;
  started_t                   start_in;
  logic                       sq_valid;
  started_t                   sq_data;
  logic                       sq_push;
  logic                       sq_pop;
  logic                       sq_ready;
  logic     [START_CNT_W-1:0] sq_count;
  logic                       head_valid;
  started_t                   head;
  logic                       rows_pending;

  assign inst_start = inst_row && inst_ok;
  assign start_in   = '{slot: inst_slot, tail: ev_tail};
  assign head_valid = sq_valid || inst_start;
  assign head       = sq_valid ? sq_data : start_in;
  assign issue_ok   = can_open && ((32'(sq_count) + 32'(inflight)) < START_DEPTH);

  dsk_fifo #(
      .WIDTH($bits(started_t)),
      .DEPTH(START_DEPTH)
  ) u_started (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(sq_push),
      .o_push_ready(sq_ready),
      .i_push_data (start_in),
      .o_pop_valid (sq_valid),
      .i_pop_ready (sq_pop),
      .o_pop_data  (sq_data),
      .o_count     (sq_count)
  );

  // The retry count covers an entry still on its way through the FIFO.
  assign rows_pending = (open_idx_r != rows_r) || (retry_count != '0) || open_busy || sq_valid;

  // ---------------------------------------------------------------------------
  // Open contexts
  // ---------------------------------------------------------------------------
  ctx_state_e [OPEN_ROWS-1:0]                         ctx_state_r;
  logic       [OPEN_ROWS-1:0][  SLOT_W-1:0]           ctx_slot_r;
  logic       [OPEN_ROWS-1:0][    ID_W-1:0]           ctx_next_r;
  logic       [OPEN_ROWS-1:0]                         ctx_wait_r;
  logic       [OPEN_ROWS-1:0]                         ctx_end_r;
  logic       [OPEN_ROWS-1:0]                         grp_full_r;
  logic       [OPEN_ROWS-1:0]                         grp_end;
  logic       [OPEN_ROWS-1:0][         2:0]           grp_cnt_r;
  logic       [OPEN_ROWS-1:0][MAX_PROD-1:0]           grp_valid_r;
  logic       [OPEN_ROWS-1:0][   VAL_W-1:0]           grp_value_r;
  logic       [OPEN_ROWS-1:0][MAX_PROD-1:0][ID_W-1:0] grp_key_r;

  // one record read ahead while the group waits for its turn
  logic       [OPEN_ROWS-1:0]                         ahd_valid_r;
  logic       [OPEN_ROWS-1:0]                         ahd_last_r;
  logic       [OPEN_ROWS-1:0][    ID_W-1:0]           ahd_key_r;
  logic       [OPEN_ROWS-1:0][   VAL_W-1:0]           ahd_value_r;

  logic       [OPEN_ROWS-1:0]                         ctx_free;
  logic       [OPEN_ROWS-1:0]                         free_grant;
  logic                                               any_free;
  logic       [    CTX_W-1:0]                         first_free;
  logic       [          2:0]                         grp_size;
  logic                                               end_load;
  logic                                               free_load;
  logic                                               load;
  logic       [    CTX_W-1:0]                         load_ctx;

  assign grp_size = 3'd1 << i_prod_log2;

  always_comb begin
    for (int k = 0; k < int'(OPEN_ROWS); k++) begin
      ctx_free[k] = (ctx_state_r[k] == C_FREE);
    end
  end

  dsk_arb_fixed #(
      .N(OPEN_ROWS)
  ) u_first_free (
      .i_req  (ctx_free),
      .o_grant(free_grant),
      .o_index(first_free),
      .o_valid(any_free)
  );

  // ---------------------------------------------------------------------------
  // Record reads, one port per group of contexts
  // ---------------------------------------------------------------------------
  // Each port serves OPEN_ROWS / READ_PORTS contexts. A read lost to another
  // cluster on a bank costs that port a cycle, and the other port carries on.
  localparam int unsigned PORT_CTX = OPEN_ROWS / READ_PORTS;
  localparam int unsigned PORT_CTX_W = (PORT_CTX > 1) ? $clog2(PORT_CTX) : 1;

  logic [ OPEN_ROWS-1:0]                            rec_elig;
  logic [READ_PORTS-1:0][  PORT_CTX-1:0]            rec_pick;
  logic [READ_PORTS-1:0][PORT_CTX_W-1:0]            rec_pick_ofs;
  logic [READ_PORTS-1:0][     CTX_W-1:0]            rec_pick_idx;
  logic [READ_PORTS-1:0]                            rec_any;
  logic [READ_PORTS-1:0][WIN_RD_LAT-1:0]            rt_valid_r;
  logic [READ_PORTS-1:0][WIN_RD_LAT-1:0][CTX_W-1:0] rt_ctx_r;
  logic [READ_PORTS-1:0]                            rec_valid;
  logic [READ_PORTS-1:0][     CTX_W-1:0]            rec_ctx;
  logic [READ_PORTS-1:0]                            rec_last;
  logic [READ_PORTS-1:0]                            rec_push;
  logic [READ_PORTS-1:0]                            rec_ahead;
  logic [READ_PORTS-1:0][           2:0]            rec_slot;

  // a value in the first product of a group, packed by element size
  function automatic logic [VAL_W-1:0] first_value(input logic [VAL_W-1:0] value);
    unique case (i_val_bytes_log2)
      2'd1:    first_value = {16'd0, value[15:0]};
      2'd0:    first_value = {24'd0, value[7:0]};
      default: first_value = value;
    endcase
  endfunction

  always_comb begin
    for (int k = 0; k < int'(OPEN_ROWS); k++) begin
      rec_elig[k] = (ctx_state_r[k] == C_ACTIVE) && !ctx_wait_r[k] && !ctx_end_r[k]
                    && !ahd_valid_r[k];
      grp_end[k] = ctx_end_r[k] && !ahd_valid_r[k];
    end
  end

  // The walk runs from the row's latest record to the record that opened
  // the row, which is marked in the record copy.
  for (genvar p = 0; p < int'(READ_PORTS); p++) begin : g_port
    dsk_arb_rr #(
        .N(PORT_CTX)
    ) u_rec_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (rec_elig[p*PORT_CTX+:PORT_CTX]),
        .i_advance(i_rec_grant[p]),
        .o_grant  (rec_pick[p]),
        .o_index  (rec_pick_ofs[p]),
        .o_valid  (rec_any[p])
    );

    assign rec_pick_idx[p] = CTX_W'(p * PORT_CTX) + CTX_W'(rec_pick_ofs[p]);
    assign o_rec_req[p]    = rec_any[p] && !i_stop;
    assign o_rec_addr[p]   = ctx_next_r[rec_pick_idx[p]];
    assign rec_valid[p]    = rt_valid_r[p][WIN_RD_LAT-1];
    assign rec_ctx[p]      = rt_ctx_r[p][WIN_RD_LAT-1];
    assign rec_last[p]     = i_rec_first[p];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rt_valid_r <= '0;
    end else begin
      for (int p = 0; p < int'(READ_PORTS); p++) begin
        rt_valid_r[p] <= {rt_valid_r[p][WIN_RD_LAT-2:0], i_rec_grant[p]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < int'(READ_PORTS); p++) begin
      rt_ctx_r[p] <= {rt_ctx_r[p][WIN_RD_LAT-2:0], rec_pick_idx[p]};
    end
  end

  // ---------------------------------------------------------------------------
  // Emission in rotation over the open contexts
  // ---------------------------------------------------------------------------
  // A context that is free while rows remain to be opened is waited for, not
  // skipped, so one row's operations stay OPEN_ROWS entries apart.
  logic    [    CTX_W-1:0] rot_r;
  logic    [OPEN_ROWS-1:0] live;
  logic    [OPEN_ROWS-1:0] live_rot;
  logic    [OPEN_ROWS-1:0] rot_grant;
  logic    [    CTX_W-1:0] cand_ofs;
  logic                    cand_any;
  logic    [    CTX_W-1:0] cand;
  logic                    cand_ready;
  logic                    mac_push;
  logic                    mac_done;
  dsk_op_t                 mac_op;

  always_comb begin
    for (int k = 0; k < int'(OPEN_ROWS); k++) begin
      live[k] = !ctx_free[k] || rows_pending;
    end
    for (int j = 0; j < int'(OPEN_ROWS); j++) begin
      live_rot[j] = live[CTX_W'(rot_r+CTX_W'(j))];
    end
  end

  dsk_arb_fixed #(
      .N(OPEN_ROWS)
  ) u_rot_pick (
      .i_req  (live_rot),
      .o_grant(rot_grant),
      .o_index(cand_ofs),
      .o_valid(cand_any)
  );

  // A victim's drain leaves the drain FIFO before any MAC, so it precedes the
  // first operation on its slot.
  assign cand       = rot_r + cand_ofs;
  assign cand_ready = cand_any && (ctx_state_r[cand] == C_ACTIVE) && grp_full_r[cand];
  assign mac_push   = (phase_r == P_MAC) && cand_ready && !drain_valid && push_ready && !i_stop;
  assign mac_done   = !rows_pending && !cand_any && !drain_valid;

  // A record that meets its group's push starts the next group, and one
  // that finds the group full waits ahead of it.
  for (genvar p = 0; p < int'(READ_PORTS); p++) begin : g_return
    assign rec_push[p]  = mac_push && (cand == rec_ctx[p]);
    assign rec_ahead[p] = grp_full_r[rec_ctx[p]] && !rec_push[p];
    assign rec_slot[p]  = rec_push[p] ? 3'd0 : grp_cnt_r[rec_ctx[p]];
  end

  // A context whose last group leaves takes the next opened row in the same
  // cycle; otherwise the first free context takes it.
  assign end_load  = mac_push && grp_end[cand] && head_valid;
  assign free_load = !end_load && any_free && head_valid;
  assign load      = end_load || free_load;
  assign load_ctx  = end_load ? cand : first_free;
  assign sq_pop    = load && sq_valid;
  assign sq_push   = inst_start && (sq_valid || !load);

  always_comb begin
    mac_op        = '0;
    mac_op.kind   = OP_MAC;
    mac_op.wpar   = cur_par;
    mac_op.window = window_r;
    mac_op.slot   = ctx_slot_r[cand];
    mac_op.valid  = grp_valid_r[cand];
    mac_op.value  = grp_value_r[cand];
    mac_op.key_id = grp_key_r[cand];
  end

  // ---------------------------------------------------------------------------
  // Context updates
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ctx_state_r <= {OPEN_ROWS{C_FREE}};
      ctx_wait_r  <= '0;
      ctx_end_r   <= '0;
      grp_full_r  <= '0;
      ahd_valid_r <= '0;
      rot_r       <= '0;
    end else begin
      if (i_start) begin
        rot_r <= '0;
      end

      // emitted, and at a row end the context is freed or reloaded below
      if (mac_push) begin
        grp_full_r[cand]  <= ahd_valid_r[cand] && (ahd_last_r[cand] || (grp_size == 3'd1));
        ahd_valid_r[cand] <= 1'b0;
        rot_r             <= cand + 1'b1;
        if (grp_end[cand]) begin
          ctx_state_r[cand] <= C_FREE;
        end
      end

      for (int p = 0; p < int'(READ_PORTS); p++) begin
        // record read issued
        if (i_rec_grant[p]) begin
          ctx_wait_r[rec_pick_idx[p]] <= 1'b1;
        end

        // record returned, into the group or read ahead behind a full one
        if (rec_valid[p]) begin
          ctx_wait_r[rec_ctx[p]] <= 1'b0;
          if (rec_last[p]) begin
            ctx_end_r[rec_ctx[p]] <= 1'b1;
          end
          if (rec_ahead[p]) begin
            ahd_valid_r[rec_ctx[p]] <= 1'b1;
            ahd_last_r[rec_ctx[p]]  <= rec_last[p];
          end else if (rec_last[p] || (rec_slot[p] + 1'b1) == grp_size) begin
            grp_full_r[rec_ctx[p]] <= 1'b1;
          end
        end
      end

      // the next opened row moves in
      if (load) begin
        ctx_state_r[load_ctx] <= C_ACTIVE;
        ctx_wait_r[load_ctx]  <= 1'b0;
        ctx_end_r[load_ctx]   <= 1'b0;
        grp_full_r[load_ctx]  <= 1'b0;
        ahd_valid_r[load_ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // A pushed group restarts with the record read ahead, if there is one.
    if (mac_push) begin
      grp_cnt_r[cand] <= 3'(ahd_valid_r[cand]);
      grp_valid_r[cand] <= MAX_PROD'(ahd_valid_r[cand]);
      grp_value_r[cand] <= ahd_valid_r[cand] ? first_value(ahd_value_r[cand]) : '0;
      grp_key_r[cand] <= '0;
      grp_key_r[cand][0] <= ahd_valid_r[cand] ? ahd_key_r[cand] : '0;
    end
    for (int p = 0; p < int'(READ_PORTS); p++) begin
      if (rec_valid[p]) begin
        ctx_next_r[rec_ctx[p]] <= i_rec_prev[p];
        if (rec_ahead[p]) begin
          ahd_key_r[rec_ctx[p]]   <= i_rec_key_id[p];
          ahd_value_r[rec_ctx[p]] <= i_rec_value[p];
        end else begin
          grp_cnt_r[rec_ctx[p]] <= rec_slot[p] + 1'b1;
          grp_valid_r[rec_ctx[p]][rec_slot[p][1:0]] <= 1'b1;
          grp_key_r[rec_ctx[p]][rec_slot[p][1:0]] <= i_rec_key_id[p];
          // packed by element size, so FP8 dot2 uses bytes 0 and 1
          unique case (i_val_bytes_log2)
            2'd1: grp_value_r[rec_ctx[p]][16*rec_slot[p][0]+:16] <= i_rec_value[p][15:0];
            2'd0: grp_value_r[rec_ctx[p]][8*rec_slot[p][1:0]+:8] <= i_rec_value[p][7:0];
            default: grp_value_r[rec_ctx[p]] <= i_rec_value[p];
          endcase
        end
      end
    end
    if (load) begin
      ctx_slot_r[load_ctx]  <= head.slot;
      ctx_next_r[load_ctx]  <= head.tail;
      grp_cnt_r[load_ctx]   <= '0;
      grp_valid_r[load_ctx] <= '0;
      grp_value_r[load_ctx] <= '0;
      grp_key_r[load_ctx]   <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue push and phase sequence
  // ---------------------------------------------------------------------------
  assign drain_ready = push_ready && !i_stop;

  always_comb begin
    push_valid = 1'b0;
    push_op    = '0;
    if (drain_valid) begin
      push_valid = !i_stop;
      push_op    = drain_op;
    end else begin
      unique case (phase_r)
        P_MARK: begin
          push_valid     = !i_stop;
          push_op.kind   = OP_MARK;
          push_op.window = window_r - 1'b1;
          push_op.wpar   = !cur_par;
        end
        P_MAC: begin
          push_valid = mac_push;
          push_op    = mac_op;
        end
        P_WEND: begin
          push_valid     = !i_stop;
          push_op.kind   = OP_WEND;
          push_op.window = window_r;
          push_op.wpar   = cur_par;
        end
        P_MARK_LAST: begin
          push_valid     = !i_stop;
          push_op.kind   = OP_MARK;
          push_op.window = window_r;
          push_op.wpar   = cur_par;
          push_op.last   = 1'b1;
        end
        default: begin
          push_valid = 1'b0;
        end
      endcase
    end
  end

  dsk_fifo_ram #(
      .WIDTH($bits(dsk_op_t)),
      .DEPTH(QDEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_op),
      .o_pop_valid (o_op_valid),
      .i_pop_ready (i_op_ready),
      .o_pop_data  (o_op),
      .o_count     (q_count)
  );

  logic push_done;

  assign push_done = push_valid && push_ready && !drain_valid;
  assign o_queue_empty = (q_count == '0);
  assign o_stall_queue = !push_ready && (drain_valid || (phase_r == P_MAC && cand_ready)
                                         || (phase_r inside {P_MARK, P_WEND, P_MARK_LAST}));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_r      <= P_IDLE;
      window_r     <= '0;
      rows_r       <= '0;
      carried_r    <= '0;
      looked_r     <= '0;
      leaving_r    <= '0;
      last_r       <= 1'b0;
      leave_idx_r  <= '0;
      leave_done_r <= '0;
      open_idx_r   <= '0;
      win_start_r  <= 1'b0;
    end else begin
      win_start_r <= i_start;

      unique case (phase_r)
        P_IDLE, P_DONE: begin
          if (i_start) begin
            phase_r      <= P_LEAVE;
            window_r     <= i_window;
            rows_r       <= i_rows;
            carried_r    <= i_carried;
            looked_r     <= '0;
            leaving_r    <= i_leaving;
            last_r       <= i_last;
            leave_idx_r  <= '0;
            leave_done_r <= '0;
            open_idx_r   <= '0;
          end
        end
        P_LEAVE: begin
          if (!win_start_r && (leave_done_r == leaving_r)) begin
            phase_r <= P_UNIDX;
          end
        end
        P_UNIDX: begin
          if (res_idle) begin
            phase_r <= (window_r != '0) ? P_MARK : P_MAC;
          end
        end
        P_MARK: begin
          if (push_done) begin
            phase_r <= P_MAC;
          end
        end
        P_MAC: begin
          if (mac_done) begin
            phase_r <= P_WEND;
          end
        end
        P_WEND: begin
          if (push_done) begin
            phase_r <= last_r ? P_FLUSH : P_DONE;
          end
        end
        P_FLUSH: begin
          if (flush_done) begin
            phase_r <= P_MARK_LAST;
          end
        end
        P_MARK_LAST: begin
          if (push_done) begin
            phase_r <= P_DONE;
          end
        end
        default: phase_r <= P_IDLE;
      endcase

      if (req_take && leave_req) begin
        leave_idx_r <= leave_idx_r + 1'b1;
      end
      if (req_take && row_req && !retry_first) begin
        open_idx_r <= open_idx_r + 1'b1;
      end
      if (ev_valid && ev_leave) begin
        leave_done_r <= leave_done_r + 1'b1;
      end
      // The victim gate counts the first look-up of each list-prefix row,
      // in whatever order the lanes deliver them.
      if (inst_row && ev_prefix && !ev_retry) begin
        looked_r <= looked_r + 1'b1;
      end
    end
  end

  // One-hot grants, and fields of an install that only the index follows
  /* verilator lint_off UNUSEDSIGNAL */
  logic cluster_unused;
  assign cluster_unused = ^{free_grant, rot_grant, rec_pick};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (push_valid && !push_ready) |-> (drain_valid || phase_r inside {P_MARK, P_MAC, P_WEND,
                                                                     P_MARK_LAST}));
  a_req_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    req_take |-> (phase_r inside {P_LEAVE, P_MAC}));
  a_rec_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) (i_rec_grant & ~o_rec_req) == '0);
  a_start_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) sq_push |-> sq_ready);
  a_load_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    load |-> (phase_r == P_MAC) && (ctx_free[load_ctx] || (end_load && grp_end[load_ctx])));
  a_leave_no_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (ev_valid && ev_leave) |-> (phase_r == P_LEAVE));
  for (genvar p = 0; p < int'(READ_PORTS); p++) begin : g_port_check
    a_rec_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      rec_valid[p] |-> (ctx_wait_r[rec_ctx[p]] && ctx_state_r[rec_ctx[p]] == C_ACTIVE));
    a_group_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      rec_valid[p] |-> ((rec_slot[p] < grp_size) || rec_ahead[p]) && !ahd_valid_r[rec_ctx[p]]
                       && !ctx_end_r[rec_ctx[p]]);
    a_ahead_behind_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      rec_valid[p] && rec_ahead[p] |-> grp_full_r[rec_ctx[p]] && !ctx_end_r[rec_ctx[p]]);
  end
  a_retry_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (inst_row && !inst_ok) |-> retry_push_ready);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_start |-> (phase_r == P_IDLE || phase_r == P_DONE));
  a_mac_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) mac_push |-> !drain_valid);
  a_slot_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    mac_push |-> (32'(ctx_slot_r[cand]) < ACC_LINES));
  a_op_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_op_valid && !i_op_ready) |=> (o_op_valid && $stable(
      o_op
  )));
`endif

endmodule
