// =============================================================================
// dsk_sched_cluster.sv : one cluster's walk, sequence and queue
// =============================================================================

module dsk_sched_cluster
  import dsk_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned WINDOW_NNZ = 2048,
    parameter  int unsigned ACC_LINES  = 512,
    parameter  int unsigned OPEN_ROWS  = 8,
    parameter  int unsigned LOC_W      = 13,
    parameter  int unsigned READ_PORTS = 2,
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
    input  logic [ WIN_W-1:0] i_window,
    input  logic [ROWS_W-1:0] i_rows,
    input  logic [ROWS_W-1:0] i_carried,
    input  logic [ROWS_W-1:0] i_leaving,
    input  logic              i_last,
    output logic              o_wended,
    output logic              o_done,

    // row open requests
    output logic              o_open_req,
    output logic              o_open_leave,
    output logic [SLOT_W-1:0] o_open_idx,
    output logic              o_open_retry,
    output logic [ CTX_W-1:0] o_open_ctx,
    input  logic              i_open_grant,

    // install stage of an open
    input logic              i_inst_next,
    input logic              i_ev_valid,
    input logic              i_ev_leave,
    input logic [SLOT_W-1:0] i_ev_idx,
    input logic              i_ev_retry,
    input logic [ CTX_W-1:0] i_ev_ctx,
    input logic [ KEY_W-1:0] i_ev_okey,
    input logic [  ID_W-1:0] i_ev_tail,
    input logic [ CNT_W-1:0] i_ev_degree,
    input logic              i_ev_hit,
    input logic [SLOT_W-1:0] i_ev_hit_slot,
    input logic [ LOC_W-1:0] i_ev_hit_loc,
    input logic              i_ev_room,
    input logic [ LOC_W-1:0] i_ev_free_loc,

    // key index updates
    output logic              o_ins_en,
    output logic [ LOC_W-1:0] o_ins_loc,
    output logic [SLOT_W-1:0] o_ins_slot,
    output logic              o_del_en,
    output logic [ LOC_W-1:0] o_del_loc,

    // record reads from the record copy, one per port
    output logic [READ_PORTS-1:0]            o_rec_req,
    output logic [READ_PORTS-1:0][ ID_W-1:0] o_rec_addr,
    input  logic [READ_PORTS-1:0]            i_rec_grant,
    input  logic [READ_PORTS-1:0][ ID_W-1:0] i_rec_key_id,
    input  logic [READ_PORTS-1:0][VAL_W-1:0] i_rec_value,
    input  logic [READ_PORTS-1:0][ ID_W-1:0] i_rec_prev,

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
  localparam int unsigned MAX_INFLIGHT = 2;
  localparam int unsigned RETRY_CNT_W = $clog2(ACC_LINES + 3);
  localparam int unsigned PREOPEN_LEFT = 8;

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

  typedef enum logic [1:0] {
    C_FREE,
    C_OPENING,
    C_ACTIVE
  } ctx_state_e;

  typedef enum logic [1:0] {
    N_NONE,
    N_OPENING,
    N_READY
  } next_state_e;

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
  logic   [       1:0] inflight_r;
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
  logic                  res_idle;
  logic                  flush_done;
  logic                  drain_valid;
  logic                  drain_ready;
  dsk_op_t               drain_op;
  logic                  inst_row;
  logic                  victim_gate;

  assign inst_row = i_ev_valid && !i_ev_leave;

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
      .i_window         (window_r),
      .i_inst_next      (i_inst_next),
      .i_inflight       (inflight_r),
      .i_victim_gate    (victim_gate),
      .i_inst_valid     (i_ev_valid),
      .i_inst_leave     (i_ev_leave),
      .i_inst_hit       (i_ev_hit),
      .i_inst_hit_slot  (i_ev_hit_slot),
      .i_inst_hit_loc   (i_ev_hit_loc),
      .i_inst_okey      (i_ev_okey),
      .i_inst_room      (i_ev_room),
      .i_inst_free_loc  (i_ev_free_loc),
      .o_inst_ok        (inst_ok),
      .o_inst_slot      (inst_slot),
      .o_can_open       (can_open),
      .o_ins_en         (o_ins_en),
      .o_ins_loc        (o_ins_loc),
      .o_del_en         (o_del_en),
      .o_del_loc        (o_del_loc),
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
      .o_stall_slot     (o_stall_slot)
  );

  assign o_ins_slot = inst_slot;

  // ---------------------------------------------------------------------------
  // Open contexts
  // ---------------------------------------------------------------------------
  ctx_state_e  [  OPEN_ROWS-1:0]                         ctx_state_r;
  logic        [  OPEN_ROWS-1:0][  SLOT_W-1:0]           ctx_slot_r;
  logic        [  OPEN_ROWS-1:0][    ID_W-1:0]           ctx_next_r;
  logic        [  OPEN_ROWS-1:0][   CNT_W-1:0]           ctx_left_r;
  logic        [  OPEN_ROWS-1:0]                         ctx_wait_r;
  logic        [  OPEN_ROWS-1:0]                         ctx_end_r;
  logic        [  OPEN_ROWS-1:0]                         grp_full_r;
  logic        [  OPEN_ROWS-1:0]                         grp_end;
  logic        [  OPEN_ROWS-1:0][         2:0]           grp_cnt_r;
  logic        [  OPEN_ROWS-1:0][MAX_PROD-1:0]           grp_valid_r;
  logic        [  OPEN_ROWS-1:0][   VAL_W-1:0]           grp_value_r;
  logic        [  OPEN_ROWS-1:0][MAX_PROD-1:0][ID_W-1:0] grp_key_r;

  // one record read ahead while the group waits for its turn
  logic        [  OPEN_ROWS-1:0]                         ahd_valid_r;
  logic        [  OPEN_ROWS-1:0]                         ahd_last_r;
  logic        [  OPEN_ROWS-1:0][    ID_W-1:0]           ahd_key_r;
  logic        [  OPEN_ROWS-1:0][   VAL_W-1:0]           ahd_value_r;

  // next row of a context, opened while its current row ends
  next_state_e [  OPEN_ROWS-1:0]                         nxt_state_r;
  logic        [  OPEN_ROWS-1:0][  SLOT_W-1:0]           nxt_slot_r;
  logic        [  OPEN_ROWS-1:0][    ID_W-1:0]           nxt_tail_r;
  logic        [  OPEN_ROWS-1:0][   CNT_W-1:0]           nxt_degree_r;
  logic        [  OPEN_ROWS-1:0]                         ctx_pre;
  logic        [  OPEN_ROWS-1:0]                         pre_grant;
  logic                                                  any_pre;
  logic        [      CTX_W-1:0]                         first_pre;
  logic        [      CTX_W-1:0]                         open_target;
  logic                                                  inst_direct;
  logic                                                  end_now;
  logic                                                  end_now_any;
  logic        [  OPEN_ROWS-1:0]                         nxt_ready;
  logic        [  OPEN_ROWS-1:0]                         ready_grant;
  logic                                                  any_ready;
  logic        [      CTX_W-1:0]                         first_ready;
  logic                                                  steal;
  logic                                                  pre_take;

  logic        [  OPEN_ROWS-1:0]                         ctx_free;
  logic        [  OPEN_ROWS-1:0]                         free_grant;
  logic                                                  any_free;
  logic        [      CTX_W-1:0]                         first_free;
  logic                                                  all_opened;
  logic        [            2:0]                         grp_size;

  // Rejected opens wait here. They go before the next list entry once
  // victims may be taken, and only then, so they never hold up the lookups
  // that open the victim gate.
  logic                                                  retry_valid;
  logic        [     SLOT_W-1:0]                         retry_idx;
  logic                                                  retry_pop;
  logic                                                  retry_push_ready;
  logic        [RETRY_CNT_W-1:0]                         retry_count;
  logic                                                  retry_first;

  assign grp_size   = 3'd1 << i_prod_log2;
  // The retry count covers an entry still on its way through the FIFO.
  assign all_opened = (open_idx_r == rows_r) && (retry_count == '0) && (inflight_r == '0);

  // A context whose row has at most PREOPEN_LEFT records to come opens its
  // next row ahead, so the rotation does not wait for the open pipeline when
  // the row ends.
  always_comb begin
    for (int k = 0; k < int'(OPEN_ROWS); k++) begin
      ctx_free[k] = (ctx_state_r[k] == C_FREE);
      ctx_pre[k] = (ctx_state_r[k] == C_ACTIVE) && (nxt_state_r[k] == N_NONE)
                   && (ctx_left_r[k] <= CNT_W'(PREOPEN_LEFT));
      nxt_ready[k] = (nxt_state_r[k] == N_READY);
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

  dsk_arb_fixed #(
      .N(OPEN_ROWS)
  ) u_first_pre (
      .i_req  (ctx_pre),
      .o_grant(pre_grant),
      .o_index(first_pre),
      .o_valid(any_pre)
  );

  dsk_arb_fixed #(
      .N(OPEN_ROWS)
  ) u_first_ready (
      .i_req  (nxt_ready),
      .o_grant(ready_grant),
      .o_index(first_ready),
      .o_valid(any_ready)
  );

  assign open_target = any_free ? first_free : first_pre;

  dsk_fifo_ram #(
      .WIDTH(SLOT_W),
      .DEPTH(ACC_LINES)
  ) u_retry (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush || i_start),
      .i_push_valid(inst_row && !inst_ok),
      .o_push_ready(retry_push_ready),
      .i_push_data (i_ev_idx),
      .o_pop_valid (retry_valid),
      .i_pop_ready (retry_pop),
      .o_pop_data  (retry_idx),
      .o_count     (retry_count)
  );

  // ---------------------------------------------------------------------------
  // Open requests, at most two in flight
  // ---------------------------------------------------------------------------
  logic leave_req;
  logic row_req;
  logic row_grant;

  assign leave_req = (phase_r == P_LEAVE) && (leave_idx_r != leaving_r);
  assign victim_gate = (looked_r >= carried_r);
  assign retry_first = retry_valid && (victim_gate || (open_idx_r == rows_r));
  assign row_req = (phase_r == P_MAC) && (any_free || any_pre) && !steal
                   && (retry_first || (open_idx_r != rows_r));
  assign o_open_req   = (leave_req || row_req) && can_open && (inflight_r < 2'(MAX_INFLIGHT))
                        && !i_stop;
  assign o_open_leave = leave_req;
  assign o_open_idx   = leave_req ? leave_idx_r[SLOT_W-1:0]
                      : retry_first ? retry_idx : open_idx_r[SLOT_W-1:0];
  assign o_open_ctx = open_target;
  assign o_open_retry = !leave_req && retry_first;
  assign row_grant = i_open_grant && !leave_req;
  assign retry_pop = row_grant && retry_first;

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
    assign rec_last[p]     = (ctx_left_r[rec_ctx[p]] == CNT_W'(1));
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
      live[k] = !ctx_free[k] || !all_opened || any_ready;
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
  assign mac_done   = all_opened && !cand_any && !drain_valid;

  // A record that meets its group's push starts the next group, and one
  // that finds the group full waits ahead of it.
  for (genvar p = 0; p < int'(READ_PORTS); p++) begin : g_return
    assign rec_push[p]  = mac_push && (cand == rec_ctx[p]);
    assign rec_ahead[p] = grp_full_r[rec_ctx[p]] && !rec_push[p];
    assign rec_slot[p]  = rec_push[p] ? 3'd0 : grp_cnt_r[rec_ctx[p]];
  end

  // A free context takes a next row that waits behind another context's
  // row, so a row never waits while a context is free.
  assign steal    = any_free && any_ready && !(end_now_any && (cand == first_ready));
  assign pre_take = row_grant && !any_free;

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
      nxt_state_r <= {OPEN_ROWS{N_NONE}};
      ctx_wait_r  <= '0;
      ctx_end_r   <= '0;
      grp_full_r  <= '0;
      ahd_valid_r <= '0;
      rot_r       <= '0;
    end else begin
      if (i_start) begin
        rot_r <= '0;
      end

      // reserve a free context or the next row of an ending one
      if (row_grant && any_free) begin
        ctx_state_r[first_free] <= C_OPENING;
      end
      if (pre_take) begin
        nxt_state_r[first_pre] <= N_OPENING;
      end

      // emitted, and at a row end the next row moves in
      if (mac_push) begin
        grp_full_r[cand]  <= ahd_valid_r[cand] && (ahd_last_r[cand] || (grp_size == 3'd1));
        ahd_valid_r[cand] <= 1'b0;
        rot_r             <= cand + 1'b1;
        if (grp_end[cand]) begin
          nxt_state_r[cand] <= N_NONE;
          unique case (nxt_state_r[cand])
            N_READY: begin
              ctx_end_r[cand]  <= 1'b0;
              ctx_wait_r[cand] <= 1'b0;
            end
            N_OPENING: ctx_state_r[cand] <= C_OPENING;
            default:   ctx_state_r[cand] <= (pre_take && (first_pre == cand)) ? C_OPENING : C_FREE;
          endcase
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

      // install into the context, or into its next row while the row runs
      if (inst_row) begin
        if (inst_direct) begin
          ctx_state_r[i_ev_ctx] <= inst_ok ? C_ACTIVE : C_FREE;
          ctx_wait_r[i_ev_ctx]  <= 1'b0;
          ctx_end_r[i_ev_ctx]   <= 1'b0;
          grp_full_r[i_ev_ctx]  <= 1'b0;
          ahd_valid_r[i_ev_ctx] <= 1'b0;
          nxt_state_r[i_ev_ctx] <= N_NONE;
        end else begin
          nxt_state_r[i_ev_ctx] <= inst_ok ? N_READY : N_NONE;
        end
      end

      if (steal) begin
        ctx_state_r[first_free]  <= C_ACTIVE;
        ctx_wait_r[first_free]   <= 1'b0;
        ctx_end_r[first_free]    <= 1'b0;
        grp_full_r[first_free]   <= 1'b0;
        ahd_valid_r[first_free]  <= 1'b0;
        nxt_state_r[first_ready] <= N_NONE;
      end
    end
  end

  // An install into the context whose row ends in the same cycle loads the
  // context itself.
  assign end_now_any = mac_push && grp_end[cand];
  assign end_now     = end_now_any && (cand == i_ev_ctx);
  assign inst_direct = (ctx_state_r[i_ev_ctx] == C_OPENING) || end_now;

  always_ff @(posedge i_clk) begin
    if (inst_row && !inst_direct) begin
      nxt_slot_r[i_ev_ctx]   <= inst_slot;
      nxt_tail_r[i_ev_ctx]   <= i_ev_tail;
      nxt_degree_r[i_ev_ctx] <= i_ev_degree;
    end
    if (inst_row && inst_direct) begin
      ctx_slot_r[i_ev_ctx]  <= inst_slot;
      ctx_next_r[i_ev_ctx]  <= i_ev_tail;
      ctx_left_r[i_ev_ctx]  <= i_ev_degree;
      grp_cnt_r[i_ev_ctx]   <= '0;
      grp_valid_r[i_ev_ctx] <= '0;
      grp_value_r[i_ev_ctx] <= '0;
      grp_key_r[i_ev_ctx]   <= '0;
    end
    // A pushed group restarts with the record read ahead, if there is one.
    if (mac_push) begin
      grp_cnt_r[cand] <= 3'(ahd_valid_r[cand]);
      grp_valid_r[cand] <= MAX_PROD'(ahd_valid_r[cand]);
      grp_value_r[cand] <= ahd_valid_r[cand] ? first_value(ahd_value_r[cand]) : '0;
      grp_key_r[cand] <= '0;
      grp_key_r[cand][0] <= ahd_valid_r[cand] ? ahd_key_r[cand] : '0;
      if (grp_end[cand] && (nxt_state_r[cand] == N_READY)) begin
        ctx_slot_r[cand] <= nxt_slot_r[cand];
        ctx_next_r[cand] <= nxt_tail_r[cand];
        ctx_left_r[cand] <= nxt_degree_r[cand];
      end
    end
    for (int p = 0; p < int'(READ_PORTS); p++) begin
      if (rec_valid[p]) begin
        ctx_left_r[rec_ctx[p]] <= ctx_left_r[rec_ctx[p]] - 1'b1;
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
    if (steal) begin
      ctx_slot_r[first_free]  <= nxt_slot_r[first_ready];
      ctx_next_r[first_free]  <= nxt_tail_r[first_ready];
      ctx_left_r[first_free]  <= nxt_degree_r[first_ready];
      grp_cnt_r[first_free]   <= '0;
      grp_valid_r[first_free] <= '0;
      grp_value_r[first_free] <= '0;
      grp_key_r[first_free]   <= '0;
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
      inflight_r   <= '0;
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

      if (i_open_grant && leave_req) begin
        leave_idx_r <= leave_idx_r + 1'b1;
      end
      if (row_grant && !retry_first) begin
        open_idx_r <= open_idx_r + 1'b1;
      end
      if (i_ev_valid && i_ev_leave) begin
        leave_done_r <= leave_done_r + 1'b1;
      end
      if (inst_row && !i_ev_retry) begin
        looked_r <= looked_r + 1'b1;
      end
      inflight_r <= inflight_r + 2'(i_open_grant) - 2'(i_ev_valid);
    end
  end

  // One-hot grants and record fields that only the row cache follows
  /* verilator lint_off UNUSEDSIGNAL */
  logic cluster_unused;
  assign cluster_unused = ^{free_grant, pre_grant, ready_grant, rot_grant, rec_pick};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (push_valid && !push_ready) |-> (drain_valid || phase_r inside {P_MARK, P_MAC, P_WEND,
                                                                     P_MARK_LAST}));
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_open_grant |-> o_open_req);
  a_rec_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) (i_rec_grant & ~o_rec_req) == '0);
  a_install_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    inst_row |-> ((ctx_state_r[i_ev_ctx] == C_OPENING) || (nxt_state_r[i_ev_ctx] == N_OPENING)));
  a_next_on_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (nxt_state_r != {OPEN_ROWS{N_NONE}}) |-> (phase_r == P_MAC));
  for (genvar p = 0; p < int'(READ_PORTS); p++) begin : g_port_check
    a_rec_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      rec_valid[p] |-> (ctx_wait_r[rec_ctx[p]] && ctx_state_r[rec_ctx[p]] == C_ACTIVE));
    a_group_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      rec_valid[p] |-> ((rec_slot[p] < grp_size) || rec_ahead[p]) && !ahd_valid_r[rec_ctx[p]]
                       && (ctx_left_r[rec_ctx[p]] != '0));
    a_ahead_behind_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      rec_valid[p] && rec_ahead[p] |-> grp_full_r[rec_ctx[p]] && !ctx_end_r[rec_ctx[p]]);
  end
  a_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (inflight_r <= 2'(MAX_INFLIGHT)) && (!i_ev_valid || (inflight_r != '0)));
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
