// =============================================================================
// dsk_sched_cluster.sv : one cluster's walk, slots and queue
// =============================================================================

module dsk_sched_cluster
  import dsk_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned WINDOW_NNZ = 2048,
    parameter  int unsigned ACC_LINES  = 512,
    parameter  int unsigned OPEN_ROWS  = 8,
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
    input  logic              i_last,
    output logic              o_done,

    // row open requests
    output logic              o_open_req,
    output logic              o_open_carry,
    output logic              o_open_row,
    output logic              o_open_old,
    output logic [SLOT_W-1:0] o_open_idx,
    output logic [ CTX_W-1:0] o_open_ctx,
    output logic [SLOT_W-1:0] o_open_slot,
    input  logic              i_open_grant,

    // opened rows
    input logic              i_ev_valid,
    input logic              i_ev_carry,
    input logic              i_ev_write,
    input logic [ CTX_W-1:0] i_ev_ctx,
    input logic [SLOT_W-1:0] i_ev_slot,
    input logic [ KEY_W-1:0] i_ev_okey,
    input logic [  ID_W-1:0] i_ev_head,

    // record reads
    output logic                 o_rec_req,
    output logic     [ ID_W-1:0] o_rec_addr,
    output logic     [CTX_W-1:0] o_rec_ctx,
    input  logic                 i_rec_grant,
    input  logic                 i_rec_valid,
    input  logic     [CTX_W-1:0] i_rec_ctx,
    input  dsk_rec_t             i_rec,

    // freed slots
    input logic              i_slot_free_valid,
    input logic [SLOT_W-1:0] i_slot_free,

    // operation queue
    output logic    o_op_valid,
    input  logic    i_op_ready,
    output dsk_op_t o_op,
    output logic    o_queue_empty,

    output logic o_stall_queue,
    output logic o_stall_slot
);

  // ---------------------------------------------------------------------------
  // Sizes and states
  // ---------------------------------------------------------------------------
  localparam int unsigned QDEPTH = 2 * WINDOW_NNZ / N_CLUSTERS;
  localparam int unsigned Q_CNT_W = $clog2(QDEPTH + 3);
  localparam int unsigned RES_A_W = $clog2(ACC_LINES);
  localparam int unsigned LIST_DEPTH = (ACC_LINES < WINDOW_NNZ) ? ACC_LINES : WINDOW_NNZ;
  localparam int unsigned LIST_A_W = $clog2(LIST_DEPTH);
  localparam int unsigned FREE_CNT_W = $clog2(ACC_LINES + 3);
  localparam int unsigned RES_W = KEY_W + WIN_W;

  typedef enum logic [3:0] {
    P_IDLE,
    P_CARRY,
    P_DRAIN,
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

  phase_e                          phase_r;
  logic   [ WIN_W-1:0]             window_r;
  logic   [ROWS_W-1:0]             rows_r;
  logic   [ROWS_W-1:0]             carried_r;
  logic                            last_r;
  logic   [ROWS_W-1:0]             carry_idx_r;
  logic   [ROWS_W-1:0]             carry_done_r;
  logic   [ROWS_W-1:0]             open_idx_r;
  logic                            cur_par;
  logic   [       1:0][ROWS_W-1:0] list_cnt_r;

  assign cur_par = window_r[0];
  assign o_done  = (phase_r == P_DONE);

  // queue push, one source per phase
  logic                     push_valid;
  dsk_op_t                  push_op;
  logic                     push_ready;
  logic    [   Q_CNT_W-1:0] q_count;

  // ---------------------------------------------------------------------------
  // Slot allocation: never-used slots first, then freed ones
  // ---------------------------------------------------------------------------
  logic    [    ROWS_W-1:0] fresh_cnt_r;
  logic    [      SLOT_W:0] fresh_base_r;
  logic                     free_valid;
  logic    [    SLOT_W-1:0] free_slot;
  logic                     free_pop;
  logic                     free_push_ready;
  logic    [FREE_CNT_W-1:0] free_count;
  logic                     fresh_avail;
  logic                     slot_avail;
  logic    [    SLOT_W-1:0] slot_next;

  assign fresh_avail = (fresh_cnt_r < i_cap);
  assign slot_avail  = fresh_avail || free_valid;
  assign slot_next   = fresh_avail ? fresh_base_r[SLOT_W-1:0] : free_slot;

  dsk_fifo_ram #(
      .WIDTH(SLOT_W),
      .DEPTH(ACC_LINES)
  ) u_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush || i_job_start),
      .i_push_valid(i_slot_free_valid),
      .o_push_ready(free_push_ready),
      .i_push_data (i_slot_free),
      .o_pop_valid (free_valid),
      .i_pop_ready (free_pop),
      .o_pop_data  (free_slot),
      .o_count     (free_count)
  );

  // ---------------------------------------------------------------------------
  // Open contexts
  // ---------------------------------------------------------------------------
  ctx_state_e [OPEN_ROWS-1:0]                         ctx_state_r;
  logic       [OPEN_ROWS-1:0][  SLOT_W-1:0]           ctx_slot_r;
  logic       [OPEN_ROWS-1:0][    ID_W-1:0]           ctx_next_r;
  logic       [OPEN_ROWS-1:0]                         ctx_wait_r;
  logic       [OPEN_ROWS-1:0]                         ctx_end_r;
  logic       [OPEN_ROWS-1:0]                         grp_full_r;
  logic       [OPEN_ROWS-1:0][         2:0]           grp_cnt_r;
  logic       [OPEN_ROWS-1:0][MAX_PROD-1:0]           grp_valid_r;
  logic       [OPEN_ROWS-1:0][   VAL_W-1:0]           grp_value_r;
  logic       [OPEN_ROWS-1:0][MAX_PROD-1:0][ID_W-1:0] grp_key_r;

  logic       [OPEN_ROWS-1:0]                         ctx_free;
  logic       [OPEN_ROWS-1:0]                         free_grant;
  logic                                               any_free;
  logic       [    CTX_W-1:0]                         first_free;
  logic                                               all_opened;
  logic       [          2:0]                         grp_size;

  assign grp_size   = 3'd1 << i_prod_log2;
  assign all_opened = (open_idx_r == rows_r);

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
  // Row open requests
  // ---------------------------------------------------------------------------
  logic walk_phase;
  logic open_carry_req;
  logic open_row_req;
  logic open_old;
  logic open_new_take;

  // Rows are opened and fetched while the previous window drains. Only the
  // emission of MAC operations waits for MARK.
  assign walk_phase     = (phase_r == P_DRAIN) || (phase_r == P_MARK) || (phase_r == P_MAC);
  assign open_carry_req = (phase_r == P_CARRY) && (carry_idx_r != carried_r);
  assign open_old       = (open_idx_r < carried_r);
  assign open_row_req   = walk_phase && !all_opened && any_free && (open_old || slot_avail);
  assign o_open_req     = (open_carry_req || open_row_req) && !i_stop;
  assign o_open_carry   = open_carry_req;
  assign o_open_row     = open_row_req && !i_stop;
  assign o_open_old     = open_old;
  assign o_open_idx     = open_carry_req ? carry_idx_r[SLOT_W-1:0] : open_idx_r[SLOT_W-1:0];
  assign o_open_ctx     = first_free;
  assign o_open_slot    = slot_next;
  assign open_new_take  = i_open_grant && open_row_req && !open_old;
  assign free_pop       = open_new_take && !fresh_avail;
  assign o_stall_slot   = walk_phase && !all_opened && any_free && !open_old && !slot_avail;

  // ---------------------------------------------------------------------------
  // Record reads
  // ---------------------------------------------------------------------------
  logic [OPEN_ROWS-1:0] rec_elig;
  logic [OPEN_ROWS-1:0] rec_pick;
  logic [    CTX_W-1:0] rec_pick_idx;
  logic                 rec_any;

  always_comb begin
    for (int k = 0; k < int'(OPEN_ROWS); k++) begin
      rec_elig[k] = walk_phase && (ctx_state_r[k] == C_ACTIVE) && !ctx_wait_r[k]
                    && !ctx_end_r[k] && !grp_full_r[k];
    end
  end

  dsk_arb_rr #(
      .N(OPEN_ROWS)
  ) u_rec_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (rec_elig),
      .i_advance(i_rec_grant),
      .o_grant  (rec_pick),
      .o_index  (rec_pick_idx),
      .o_valid  (rec_any)
  );

  assign o_rec_req  = rec_any && !i_stop;
  assign o_rec_ctx  = rec_pick_idx;
  assign o_rec_addr = ctx_next_r[rec_pick_idx];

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
      live[k] = !ctx_free[k] || !all_opened;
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

  assign cand       = rot_r + cand_ofs;
  assign cand_ready = cand_any && (ctx_state_r[cand] == C_ACTIVE) && grp_full_r[cand];
  assign mac_push   = (phase_r == P_MAC) && cand_ready && push_ready && !i_stop;
  assign mac_done   = all_opened && !cand_any;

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
      grp_full_r  <= '0;
      rot_r       <= '0;
    end else begin
      if (i_start) begin
        rot_r <= '0;
      end

      // reserve
      if (i_open_grant && open_row_req) begin
        ctx_state_r[first_free] <= C_OPENING;
      end

      // install
      if (i_ev_valid && !i_ev_carry) begin
        ctx_state_r[i_ev_ctx] <= C_ACTIVE;
        ctx_wait_r[i_ev_ctx]  <= 1'b0;
        grp_full_r[i_ev_ctx]  <= 1'b0;
      end

      // record read issued
      if (i_rec_grant) begin
        ctx_wait_r[rec_pick_idx] <= 1'b1;
      end

      // record returned
      if (i_rec_valid) begin
        ctx_wait_r[i_rec_ctx] <= 1'b0;
        if (i_rec.row_end || (grp_cnt_r[i_rec_ctx] + 1'b1) == grp_size) begin
          grp_full_r[i_rec_ctx] <= 1'b1;
        end
      end

      // emitted
      if (mac_push) begin
        grp_full_r[cand] <= 1'b0;
        rot_r            <= cand + 1'b1;
        if (ctx_end_r[cand]) begin
          ctx_state_r[cand] <= C_FREE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ev_valid && !i_ev_carry) begin
      ctx_slot_r[i_ev_ctx]  <= i_ev_slot;
      ctx_next_r[i_ev_ctx]  <= i_ev_head;
      ctx_end_r[i_ev_ctx]   <= 1'b0;
      grp_cnt_r[i_ev_ctx]   <= '0;
      grp_valid_r[i_ev_ctx] <= '0;
      grp_value_r[i_ev_ctx] <= '0;
      grp_key_r[i_ev_ctx]   <= '0;
    end
    if (i_rec_valid) begin
      grp_cnt_r[i_rec_ctx]                              <= grp_cnt_r[i_rec_ctx] + 1'b1;
      grp_valid_r[i_rec_ctx][grp_cnt_r[i_rec_ctx][1:0]] <= 1'b1;
      grp_key_r[i_rec_ctx][grp_cnt_r[i_rec_ctx][1:0]]   <= i_rec.key_id;
      // packed by element size, so FP8 dot2 uses bytes 0 and 1
      unique case (i_val_bytes_log2)
        2'd1: grp_value_r[i_rec_ctx][16*grp_cnt_r[i_rec_ctx][0]+:16] <= i_rec.value[15:0];
        2'd0: grp_value_r[i_rec_ctx][8*grp_cnt_r[i_rec_ctx][1:0]+:8] <= i_rec.value[7:0];
        default: grp_value_r[i_rec_ctx] <= i_rec.value;
      endcase
      ctx_next_r[i_rec_ctx] <= i_rec.row_next;
      if (i_rec.row_end) begin
        ctx_end_r[i_rec_ctx] <= 1'b1;
      end
    end
    if (mac_push) begin
      grp_cnt_r[cand]   <= '0;
      grp_valid_r[cand] <= '0;
      grp_value_r[cand] <= '0;
      grp_key_r[cand]   <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Resident rows and per-window slot lists
  // ---------------------------------------------------------------------------
  logic [ RES_W-1:0] res_rdata;
  logic              res_re;
  logic [SLOT_W-1:0] res_raddr;
  logic [SLOT_W-1:0] list_rdata;
  logic              list_re;
  logic [LIST_A_W:0] list_raddr;
  logic              ev_store;
  logic [ROWS_W-1:0] list_widx;

  assign ev_store  = i_ev_valid && i_ev_write;
  assign list_widx = list_cnt_r[cur_par];

  dsk_ram_1r1w #(
      .WIDTH(RES_W),
      .DEPTH(ACC_LINES)
  ) u_resident (
      .i_clk  (i_clk),
      .i_re   (res_re),
      .i_raddr(res_raddr[RES_A_W-1:0]),
      .o_rdata(res_rdata),
      .i_we   (ev_store),
      .i_waddr(i_ev_slot[RES_A_W-1:0]),
      .i_wdata({i_ev_okey, window_r})
  );

  dsk_ram_1r1w #(
      .WIDTH(SLOT_W),
      .DEPTH(2 * LIST_DEPTH)
  ) u_slot_list (
      .i_clk  (i_clk),
      .i_re   (list_re),
      .i_raddr(list_raddr),
      .o_rdata(list_rdata),
      .i_we   (ev_store),
      .i_waddr({cur_par, list_widx[LIST_A_W-1:0]}),
      .i_wdata(i_ev_slot)
  );

  // ---------------------------------------------------------------------------
  // Drain walk over a window's slot list
  // ---------------------------------------------------------------------------
  logic                 walk_active;
  logic                 walk_par;
  logic    [ROWS_W-1:0] walk_idx_r;
  logic                 walk_s1_r;
  logic                 walk_s2_r;
  logic    [SLOT_W-1:0] walk_slot_r;
  logic                 walk_issue;
  logic                 walk_done;
  logic                 walk_emit;
  logic    [ KEY_W-1:0] res_okey;
  logic    [ WIN_W-1:0] res_window;
  dsk_op_t              drain_op;

  assign walk_active = (phase_r == P_DRAIN) || (phase_r == P_FLUSH);
  assign walk_par = (phase_r == P_DRAIN) ? !cur_par : cur_par;
  assign walk_issue  = walk_active && (walk_idx_r != list_cnt_r[walk_par]) && !i_stop
                       && ((32'(q_count) + 32'(walk_s1_r) + 32'(walk_s2_r)) < QDEPTH);
  assign walk_done   = walk_active && (walk_idx_r == list_cnt_r[walk_par]) && !walk_s1_r
                       && !walk_s2_r;
  assign list_re = walk_issue;
  assign list_raddr = {walk_par, walk_idx_r[LIST_A_W-1:0]};
  assign res_re = walk_s1_r;
  assign res_raddr = list_rdata;
  assign res_okey = res_rdata[RES_W-1-:KEY_W];
  assign res_window = res_rdata[WIN_W-1:0];

  // A row carried into this window has its latest window moved on, so it
  // is skipped here and keeps its slot.
  assign walk_emit = walk_s2_r && ((phase_r == P_FLUSH) || (res_window != window_r));

  always_comb begin
    drain_op        = '0;
    drain_op.kind   = OP_DRAIN;
    drain_op.wpar   = res_window[0];
    drain_op.window = res_window;
    drain_op.slot   = walk_slot_r;
    drain_op.okey   = res_okey;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      walk_s1_r <= 1'b0;
      walk_s2_r <= 1'b0;
    end else begin
      walk_s1_r <= walk_issue;
      walk_s2_r <= walk_s1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_s1_r) begin
      walk_slot_r <= list_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue push and phase sequence
  // ---------------------------------------------------------------------------
  always_comb begin
    push_valid = 1'b0;
    push_op    = '0;
    unique case (phase_r)
      P_DRAIN, P_FLUSH: begin
        push_valid = walk_emit;
        push_op    = drain_op;
      end
      P_MARK: begin
        push_valid    = !i_stop;
        push_op.kind  = OP_MARK;
        push_op.window = window_r - 1'b1;
        push_op.wpar  = !cur_par;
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

  assign o_queue_empty = (q_count == '0);
  assign o_stall_queue = ((phase_r == P_MAC) && cand_ready && !push_ready)
                         || (walk_active && (walk_idx_r != list_cnt_r[walk_par]) && !walk_issue)
                         || ((phase_r inside {P_MARK, P_WEND, P_MARK_LAST}) && !push_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_r      <= P_IDLE;
      window_r     <= '0;
      rows_r       <= '0;
      carried_r    <= '0;
      last_r       <= 1'b0;
      carry_idx_r  <= '0;
      carry_done_r <= '0;
      open_idx_r   <= '0;
      walk_idx_r   <= '0;
      list_cnt_r   <= '0;
      fresh_cnt_r  <= '0;
      fresh_base_r <= '0;
    end else begin
      if (i_job_start) begin
        list_cnt_r   <= '0;
        fresh_cnt_r  <= '0;
        fresh_base_r <= '0;
      end

      unique case (phase_r)
        P_IDLE, P_DONE: begin
          if (i_start) begin
            phase_r      <= P_CARRY;
            window_r     <= i_window;
            rows_r       <= i_rows;
            carried_r    <= i_carried;
            last_r       <= i_last;
            carry_idx_r  <= '0;
            carry_done_r <= '0;
            open_idx_r   <= '0;
            walk_idx_r   <= '0;
          end
        end
        P_CARRY: begin
          if (carry_done_r == carried_r) begin
            phase_r <= (window_r != '0) ? P_DRAIN : P_MAC;
          end
        end
        P_DRAIN: begin
          if (walk_done) begin
            phase_r <= P_MARK;
          end
        end
        P_MARK: begin
          if (push_valid && push_ready) begin
            phase_r              <= P_MAC;
            list_cnt_r[!cur_par] <= '0;
          end
        end
        P_MAC: begin
          if (mac_done) begin
            phase_r <= P_WEND;
          end
        end
        P_WEND: begin
          if (push_valid && push_ready) begin
            phase_r    <= last_r ? P_FLUSH : P_DONE;
            walk_idx_r <= '0;
          end
        end
        P_FLUSH: begin
          if (walk_done) begin
            phase_r <= P_MARK_LAST;
          end
        end
        P_MARK_LAST: begin
          if (push_valid && push_ready) begin
            phase_r             <= P_DONE;
            list_cnt_r[cur_par] <= '0;
          end
        end
        default: phase_r <= P_IDLE;
      endcase

      if (i_open_grant && open_carry_req) begin
        carry_idx_r <= carry_idx_r + 1'b1;
      end
      if (i_open_grant && open_row_req) begin
        open_idx_r <= open_idx_r + 1'b1;
      end
      if (i_ev_valid && i_ev_carry) begin
        carry_done_r <= carry_done_r + 1'b1;
      end
      if (ev_store) begin
        list_cnt_r[cur_par] <= list_widx + 1'b1;
      end
      if (walk_issue) begin
        walk_idx_r <= walk_idx_r + 1'b1;
      end
      if (open_new_take && fresh_avail) begin
        fresh_cnt_r  <= fresh_cnt_r + 1'b1;
        fresh_base_r <= fresh_base_r + (SLOT_W + 1)'(i_c_lines);
      end
    end
  end

  // One-hot grants, record fields that only the row cache follows, and slot
  // bits above a small accumulator
  /* verilator lint_off UNUSEDSIGNAL */
  logic cluster_unused;
  assign cluster_unused = ^{
    free_grant, rot_grant, rec_pick, i_rec.row_id, i_rec.key_next, i_rec.key_end, res_raddr
  };
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    push_valid |-> push_ready || (phase_r != P_DRAIN && phase_r != P_FLUSH));
  a_free_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_slot_free_valid |-> free_push_ready);
  a_free_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) 32'(free_count) <= ACC_LINES);
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_open_grant |-> o_open_req);
  a_rec_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_rec_grant |-> o_rec_req);
  a_install_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_ev_valid && !i_ev_carry) |-> (ctx_state_r[i_ev_ctx] == C_OPENING));
  a_rec_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_rec_valid |-> (ctx_wait_r[i_rec_ctx] && ctx_state_r[i_rec_ctx] == C_ACTIVE));
  a_group_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_rec_valid |-> (grp_cnt_r[i_rec_ctx] < grp_size));
  a_rows_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    ev_store |-> (32'(list_widx) < LIST_DEPTH));
  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    ev_store |-> (32'(i_ev_slot) < ACC_LINES));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_start |-> (phase_r == P_IDLE || phase_r == P_DONE));
  a_op_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_op_valid && !i_op_ready) |=> (o_op_valid && $stable(
      o_op
  )));
`endif

endmodule
