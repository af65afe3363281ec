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
    output logic          [N_PORTS-1:0] o_rec_rd_en,
    output dsk_win_rd_t   [N_PORTS-1:0] o_rec_rd,
    input  dsk_rec_t      [N_PORTS-1:0] i_rec_rd_data,

    // partitioned window out
    output logic          o_out_valid,
    input  logic          i_out_ready,
    output dsk_part_out_t o_out,

    // per-cluster row lists
    input  logic                    i_list_rd_en,
    input  dsk_list_rd_t            i_list_rd,
    output logic         [ID_W-1:0] o_list_rd_data,

    input logic i_compute_waiting
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned CL_IDX_W = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1;
  localparam int unsigned ROW_IDX_W = $clog2(WINDOW_NNZ);
  localparam int unsigned LIST_DEPTH = ((1 << SLOT_W) < WINDOW_NNZ) ? (1 << SLOT_W) : WINDOW_NNZ;
  localparam int unsigned LIST_IDX_W = $clog2(LIST_DEPTH);
  localparam int unsigned LIST_ADDR_W = 1 + CL_IDX_W + LIST_IDX_W;
  localparam int unsigned LIST_WORDS = 2 * (1 << CL_IDX_W) * LIST_DEPTH;
  localparam int unsigned PEND_W = ID_W + CNT_W;
  localparam int unsigned ROWS_W = SLOT_W + 1;
  localparam int unsigned FEED_DEPTH = 4;
  localparam int unsigned FEED_CNT_W = $clog2(FEED_DEPTH + 1);

  typedef enum logic [1:0] {
    S_IDLE,
    S_CARRY,
    S_PLACE,
    S_OUT
  } state_e;

  // ---------------------------------------------------------------------------
  // Window state
  // ---------------------------------------------------------------------------
  state_e                                     state_r;
  dsk_win_info_t                              win_r;
  logic          [    ROWS_W-1:0]             cap_r;
  logic          [     CNT_W-1:0]             issue_idx_r;
  logic          [     CNT_W-1:0]             pend_cnt_r;
  logic          [     CNT_W-1:0]             pend_rd_idx_r;
  logic          [N_CLUSTERS-1:0][ CNT_W-1:0] load_r;
  logic          [N_CLUSTERS-1:0][ROWS_W-1:0] count_r;
  logic          [N_CLUSTERS-1:0][ROWS_W-1:0] carried_r;
  logic          [N_CLUSTERS-1:0]             room_r;
  logic                                       prev_valid_r;
  logic          [  CL_IDX_W-1:0]             prev_r;
  logic                                       win_take;
  logic                                       commit_valid_r;
  logic                                       commit_carried_r;
  logic          [      ID_W-1:0]             commit_row_r;
  logic          [     CNT_W-1:0]             commit_degree_r;
  logic          [  CL_IDX_W-1:0]             commit_cluster_r;
  logic          [    ROWS_W-1:0]             commit_index;

  assign o_win_ready = i_rst_n && (state_r == S_IDLE) && !i_stop && !i_flush;
  assign win_take    = i_win_valid && o_win_ready;

  // ---------------------------------------------------------------------------
  // Carry pass: row info reads
  // ---------------------------------------------------------------------------
  logic                          row_rd_issue;
  logic          [2:1]           row_tag_valid_r;
  logic          [2:1][ID_W-1:0] row_tag_r;
  dsk_row_info_t                 row_info;
  logic                          row_is_carried;
  logic                          row_is_new;

  assign row_rd_issue   = (state_r == S_CARRY) && (issue_idx_r != win_r.nrows) && !i_stop;
  assign row_info       = i_row_rd_data[0];
  assign row_is_carried = row_tag_valid_r[2] && row_info.carry;
  assign row_is_new     = row_tag_valid_r[2] && !row_info.carry;

  always_comb begin
    o_row_rd_en         = '0;
    o_row_rd            = '0;
    o_row_rd_en[0]      = row_rd_issue;
    o_row_rd[0].buf_sel = win_r.buf_sel;
    o_row_rd[0].addr    = ID_W'(issue_idx_r);
  end

  // Key and record ports are kept for the seed and refinement.
  assign o_key_rd_en = '0;
  assign o_key_rd    = '0;
  assign o_rec_rd_en = '0;
  assign o_rec_rd    = '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      row_tag_valid_r <= '0;
    end else begin
      row_tag_valid_r <= {row_tag_valid_r[1], row_rd_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    row_tag_r[1] <= ID_W'(issue_idx_r);
    row_tag_r[2] <= row_tag_r[1];
  end

  // ---------------------------------------------------------------------------
  // Assignment table, cluster of every row of both buffers
  // ---------------------------------------------------------------------------
  logic                assign_we;
  logic [ ROW_IDX_W:0] assign_waddr;
  logic [CL_IDX_W-1:0] assign_rdata;
  logic                carry_valid_r;
  logic [    ID_W-1:0] carry_row_r;
  logic [   CNT_W-1:0] carry_degree_r;

  dsk_ram_1r1w #(
      .WIDTH(CL_IDX_W),
      .DEPTH(2 * WINDOW_NNZ)
  ) u_assign (
      .i_clk  (i_clk),
      .i_re   (row_is_carried),
      .i_raddr({!win_r.buf_sel, row_info.prev_row[ROW_IDX_W-1:0]}),
      .o_rdata(assign_rdata),
      .i_we   (assign_we),
      .i_waddr(assign_waddr),
      .i_wdata(commit_cluster_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      carry_valid_r <= 1'b0;
    end else begin
      carry_valid_r <= row_is_carried;
    end
  end

  always_ff @(posedge i_clk) begin
    carry_row_r    <= row_tag_r[2];
    carry_degree_r <= row_info.degree;
  end

  // ---------------------------------------------------------------------------
  // Rows left for the placement pass
  // ---------------------------------------------------------------------------
  logic [    PEND_W-1:0] pend_rdata;
  logic                  pend_rd_issue;
  logic                  pend_rd_valid_r;
  logic                  feed_push_ready;
  logic                  feed_valid;
  logic                  feed_pop;
  logic [    PEND_W-1:0] feed_data;
  logic [FEED_CNT_W-1:0] feed_count;
  logic [      ID_W-1:0] feed_row;
  logic [     CNT_W-1:0] feed_degree;

  dsk_ram_1r1w #(
      .WIDTH(PEND_W),
      .DEPTH(WINDOW_NNZ)
  ) u_pend (
      .i_clk  (i_clk),
      .i_re   (pend_rd_issue),
      .i_raddr(pend_rd_idx_r[ROW_IDX_W-1:0]),
      .o_rdata(pend_rdata),
      .i_we   (row_is_new),
      .i_waddr(pend_cnt_r[ROW_IDX_W-1:0]),
      .i_wdata({row_tag_r[2], row_info.degree})
  );

  assign pend_rd_issue = (state_r == S_PLACE) && (pend_rd_idx_r != pend_cnt_r)
                         && ((32'(feed_count) + 32'(pend_rd_valid_r)) < FEED_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pend_rd_valid_r <= 1'b0;
    end else begin
      pend_rd_valid_r <= pend_rd_issue;
    end
  end

  dsk_fifo #(
      .WIDTH(PEND_W),
      .DEPTH(FEED_DEPTH)
  ) u_feed (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(pend_rd_valid_r),
      .o_push_ready(feed_push_ready),
      .i_push_data (pend_rdata),
      .o_pop_valid (feed_valid),
      .i_pop_ready (feed_pop),
      .o_pop_data  (feed_data),
      .o_count     (feed_count)
  );

  assign feed_row    = feed_data[PEND_W-1-:ID_W];
  assign feed_degree = feed_data[CNT_W-1:0];

  // ---------------------------------------------------------------------------
  // Least-loaded choice
  // ---------------------------------------------------------------------------
  // The loads miss the placement still in the commit register, so the cluster
  // of the previous row is left out. It is taken only when no other cluster
  // has room. Its own room flag may be stale then, but a window never has
  // more rows than the clusters can hold, so it must have room.
  logic [N_CLUSTERS-1:0] prev_mask;
  logic [N_CLUSTERS-1:0] other_room;
  logic [N_CLUSTERS-1:0] pick_mask;
  logic                  pick_valid;
  logic [  CL_IDX_W-1:0] pick_cluster;
  logic                  place_fire;

  always_comb begin
    prev_mask = '0;
    if (prev_valid_r) begin
      prev_mask[prev_r] = 1'b1;
    end
  end

  assign other_room = room_r & ~prev_mask;
  assign pick_mask  = (|other_room) ? other_room : prev_mask;

  dsk_part_argmin #(
      .N     (N_CLUSTERS),
      .LOAD_W(CNT_W)
  ) u_argmin (
      .i_load (load_r),
      .i_mask (pick_mask),
      .o_valid(pick_valid),
      .o_index(pick_cluster)
  );

  assign place_fire = (state_r == S_PLACE) && feed_valid && pick_valid && !i_stop;
  assign feed_pop   = place_fire;

  // ---------------------------------------------------------------------------
  // Commit: list entry, assignment, load and row count
  // ---------------------------------------------------------------------------
  logic [LIST_ADDR_W-1:0] list_waddr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      commit_valid_r <= 1'b0;
    end else begin
      commit_valid_r <= carry_valid_r || place_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (carry_valid_r) begin
      commit_carried_r <= 1'b1;
      commit_row_r     <= carry_row_r;
      commit_degree_r  <= carry_degree_r;
      commit_cluster_r <= assign_rdata;
    end else begin
      commit_carried_r <= 1'b0;
      commit_row_r     <= feed_row;
      commit_degree_r  <= feed_degree;
      commit_cluster_r <= pick_cluster;
    end
  end

  assign commit_index = count_r[commit_cluster_r];
  assign list_waddr   = {win_r.buf_sel, commit_cluster_r, commit_index[LIST_IDX_W-1:0]};
  assign assign_we    = commit_valid_r;
  assign assign_waddr = {win_r.buf_sel, commit_row_r[ROW_IDX_W-1:0]};

  // ---------------------------------------------------------------------------
  // Window control
  // ---------------------------------------------------------------------------
  logic carry_busy;
  logic place_busy;

  assign carry_busy = (issue_idx_r != win_r.nrows) || (|row_tag_valid_r) || carry_valid_r
                      || commit_valid_r;
  assign place_busy = (pend_rd_idx_r != pend_cnt_r) || pend_rd_valid_r || feed_valid
                      || commit_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r       <= S_IDLE;
      issue_idx_r   <= '0;
      pend_cnt_r    <= '0;
      pend_rd_idx_r <= '0;
      prev_valid_r  <= 1'b0;
      prev_r        <= '0;
      load_r        <= '0;
      count_r       <= '0;
      carried_r     <= '0;
      room_r        <= '0;
    end else begin
      unique case (state_r)
        S_IDLE: begin
          if (win_take) begin
            state_r       <= S_CARRY;
            issue_idx_r   <= '0;
            pend_cnt_r    <= '0;
            pend_rd_idx_r <= '0;
            prev_valid_r  <= 1'b0;
            load_r        <= '0;
            count_r       <= '0;
            carried_r     <= '0;
            room_r        <= {N_CLUSTERS{i_cfg.c_rows_cap != '0}};
          end
        end
        S_CARRY: begin
          if (!carry_busy) begin
            state_r <= S_PLACE;
          end
        end
        S_PLACE: begin
          if (!place_busy) begin
            state_r <= S_OUT;
          end
        end
        S_OUT: begin
          if (!o_out_valid) begin
            state_r <= S_IDLE;
          end
        end
        default: state_r <= S_IDLE;
      endcase

      if (row_rd_issue) begin
        issue_idx_r <= issue_idx_r + 1'b1;
      end
      if (row_is_new) begin
        pend_cnt_r <= pend_cnt_r + 1'b1;
      end
      if (pend_rd_issue) begin
        pend_rd_idx_r <= pend_rd_idx_r + 1'b1;
      end
      if (place_fire) begin
        prev_valid_r <= 1'b1;
        prev_r       <= pick_cluster;
      end

      if (commit_valid_r) begin
        load_r[commit_cluster_r]  <= load_r[commit_cluster_r] + commit_degree_r;
        count_r[commit_cluster_r] <= commit_index + 1'b1;
        room_r[commit_cluster_r]  <= (commit_index + 1'b1) < cap_r;
        if (commit_carried_r) begin
          carried_r[commit_cluster_r] <= carried_r[commit_cluster_r] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (win_take) begin
      win_r <= i_win;
      cap_r <= i_cfg.c_rows_cap;
    end
  end

  // ---------------------------------------------------------------------------
  // Row lists, read back by dsk_sched
  // ---------------------------------------------------------------------------
  logic [ID_W-1:0] list_rdata;
  logic            list_rd_valid_r;

  dsk_ram_1r1w #(
      .WIDTH(ID_W),
      .DEPTH(LIST_WORDS)
  ) u_list (
      .i_clk(i_clk),
      .i_re(i_list_rd_en),
      .i_raddr({
        i_list_rd.buf_sel, i_list_rd.cluster[CL_IDX_W-1:0], i_list_rd.index[LIST_IDX_W-1:0]
      }),
      .o_rdata(list_rdata),
      .i_we(commit_valid_r),
      .i_waddr(list_waddr),
      .i_wdata(commit_row_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_rd_valid_r <= 1'b0;
    end else begin
      list_rd_valid_r <= i_list_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (list_rd_valid_r) begin
      o_list_rd_data <= list_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Partitioned window out
  // ---------------------------------------------------------------------------
  logic out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
    end else if (state_r == S_OUT && !out_valid_r) begin
      out_valid_r <= 1'b1;
    end else if (i_out_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_OUT && !out_valid_r) begin
      o_out.win     <= win_r;
      o_out.rows    <= '0;
      o_out.carried <= '0;
      for (int c = 0; c < int'(N_CLUSTERS); c++) begin
        o_out.rows[c]    <= count_r[c];
        o_out.carried[c] <= carried_r[c];
      end
    end
  end

  assign o_out_valid = out_valid_r;

  // Seed and refinement inputs, unused until those stages are built
  /* verilator lint_off UNUSEDSIGNAL */
  logic seed_inputs_unused;
  assign seed_inputs_unused = ^{
    i_job_start,
    i_cfg,
    i_regs,
    row_info.okey,
    row_info.head,
    i_compute_waiting,
    i_key_rd_data,
    i_rec_rd_data,
    i_row_rd_data[N_PORTS-1:1],
    feed_push_ready,
    i_list_rd.cluster,
    i_list_rd.index
  };
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // Every row placed exactly once per window
  logic [WINDOW_NNZ-1:0] placed_r;

  always_ff @(posedge i_clk) begin
    if (win_take) begin
      placed_r <= '0;
    end else if (commit_valid_r) begin
      placed_r[commit_row_r[ROW_IDX_W-1:0]] <= 1'b1;
    end
  end

  a_place_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    commit_valid_r |-> !placed_r[commit_row_r[ROW_IDX_W-1:0]]);
  a_row_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    commit_valid_r |-> (CNT_W'(commit_row_r) < win_r.nrows));
  a_all_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (state_r == S_OUT) |-> (placed_r == ((WINDOW_NNZ)'(1) << win_r.nrows) - 1'b1));
  a_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    commit_valid_r |-> (commit_index < cap_r));
  a_pick_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    place_fire |-> room_r[pick_cluster]);
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !(carry_valid_r && place_fire));
  a_feed_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    pend_rd_valid_r |-> feed_push_ready);
  a_pend_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    32'(pend_cnt_r) <= WINDOW_NNZ);
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
      o_out
  )));
  a_win_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    win_take |-> (32'(i_win.nrows) <= WINDOW_NNZ));
  a_list_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_list_rd_en |-> ((32'(i_list_rd.cluster) < N_CLUSTERS)
                      && (32'(i_list_rd.index) < LIST_DEPTH)));
`endif

endmodule
