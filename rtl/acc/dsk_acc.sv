// =============================================================================
// dsk_acc.sv : per-cluster banked output accumulators
// =============================================================================

module dsk_acc
  import dsk_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 8,
    parameter int unsigned BANKS      = 4,
    parameter int unsigned BANK_LINES = 128
) (
    input logic         i_clk,
    input logic         i_rst_n,
    // only the line count of a row is used from the job configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input dsk_job_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         i_flush,

    // lane access
    input  logic        [N_CLUSTERS-1:0]             i_rd_valid,
    input  logic        [N_CLUSTERS-1:0][SLOT_W-1:0] i_rd_line,
    output logic        [N_CLUSTERS-1:0][LINE_W-1:0] o_rd_data,
    input  logic        [N_CLUSTERS-1:0]             i_wr_valid,
    input  dsk_acc_wr_t [N_CLUSTERS-1:0]             i_wr,
    output logic        [N_CLUSTERS-1:0]             o_hold,

    // drain requests
    input  logic           [N_CLUSTERS-1:0]             i_drain_valid,
    output logic           [N_CLUSTERS-1:0]             o_drain_ready,
    input  dsk_drain_req_t [N_CLUSTERS-1:0]             i_drain,
    output logic           [N_CLUSTERS-1:0]             o_slot_free_valid,
    output logic           [N_CLUSTERS-1:0][SLOT_W-1:0] o_slot_free,
    output logic           [N_CLUSTERS-1:0]             o_drain_busy,
    output logic           [N_CLUSTERS-1:0][SLOT_W-1:0] o_drain_slot,
    output logic           [N_CLUSTERS-1:0][ LPR_W-1:0] o_drain_done,

    // drained rows to the merge unit
    output logic       o_wb_valid,
    input  logic       i_wb_ready,
    output dsk_drain_t o_wb,

    output logic o_perf_stall_drain
);

  localparam int unsigned CL_IDX_W = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1;
  localparam int unsigned DRAIN_W = $bits(dsk_drain_t);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic       [N_CLUSTERS-1:0]            head_valid;
  logic       [N_CLUSTERS-1:0]            head_pop;
  dsk_drain_t [N_CLUSTERS-1:0]            head;
  logic       [N_CLUSTERS-1:0]            head_eligible;

  logic       [N_CLUSTERS-1:0]            arb_grant;
  logic       [  CL_IDX_W-1:0]            arb_index;
  logic                                   arb_valid;
  logic                                   arb_advance;

  logic                                   lock_r;
  logic       [  CL_IDX_W-1:0]            lock_idx_r;
  logic       [  CL_IDX_W-1:0]            pick_idx;
  logic                                   pick_valid;
  logic                                   skid_ready;
  logic                                   take;
  dsk_drain_t                             taken;
  logic                                   taken_end;
  logic       [   DRAIN_W-1:0]            skid_data;
  logic                                   wb_valid;
  logic                                   stall_drain_r;

  logic       [N_CLUSTERS-1:0][WIN_W-1:0] marks_r;
  logic       [N_CLUSTERS-1:0]            final_r;
  logic       [     WIN_W-1:0]            min_marks_r;
  logic       [     WIN_W-1:0]            min_marks;

  // ---------------------------------------------------------------------------
  // Cluster buffers
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    dsk_acc_cluster #(
        .CLUSTER   (c),
        .BANKS     (BANKS),
        .BANK_LINES(BANK_LINES)
    ) u_cluster (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_flush          (i_flush),
        .i_c_lines        (i_cfg.c_lines),
        .i_rd_valid       (i_rd_valid[c]),
        .i_rd_line        (i_rd_line[c]),
        .o_rd_data        (o_rd_data[c]),
        .i_wr_valid       (i_wr_valid[c]),
        .i_wr             (i_wr[c]),
        .o_hold           (o_hold[c]),
        .i_drain_valid    (i_drain_valid[c]),
        .o_drain_ready    (o_drain_ready[c]),
        .i_drain          (i_drain[c]),
        .o_slot_free_valid(o_slot_free_valid[c]),
        .o_slot_free      (o_slot_free[c]),
        .o_drain_busy     (o_drain_busy[c]),
        .o_drain_slot     (o_drain_slot[c]),
        .o_drain_done     (o_drain_done[c]),
        .o_out_valid      (head_valid[c]),
        .i_out_ready      (head_pop[c]),
        .o_out            (head[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Window order
  // ---------------------------------------------------------------------------
  // A row whose partial opened in window f is offered only once every
  // cluster has passed MARK(f - 1). Every earlier partial of the row drains
  // ahead of that mark, so merges of one row are accepted in window order.
  // The rule sits here rather than at the merge unit because a row held on
  // the shared stream would block the marks it waits for.

  // lowest count relative to cluster 0, as a tree
  always_comb begin
    logic signed [N_CLUSTERS-1:0][WIN_W-1:0] delta;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      delta[c] = $signed(marks_r[c] - marks_r[0]);
    end
    for (int stride = 1; stride < N_CLUSTERS; stride = stride * 2) begin
      for (int c = 0; c + stride < N_CLUSTERS; c = c + 2 * stride) begin
        if ($signed(delta[c+stride]) < $signed(delta[c])) begin
          delta[c] = delta[c+stride];
        end
      end
    end
    min_marks = marks_r[0] + delta[0];
  end

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      head_eligible[c] = head_valid[c] &&
          (head[c].mark || (head[c].line != '0) ||
           ($signed(head[c].first_window - min_marks_r) <= $signed(WIN_W'(0))));
    end
  end

  // ---------------------------------------------------------------------------
  // Output arbitration
  // ---------------------------------------------------------------------------
  dsk_arb_rr #(
      .N(N_CLUSTERS)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (head_eligible),
      .i_advance(arb_advance),
      .o_grant  (arb_grant),
      .o_index  (arb_index),
      .o_valid  (arb_valid)
  );

  assign pick_idx    = lock_r ? lock_idx_r : arb_index;
  assign pick_valid  = lock_r ? head_valid[lock_idx_r] : arb_valid;
  assign take        = pick_valid && skid_ready;
  assign arb_advance = take && !lock_r;
  assign taken       = head[pick_idx];
  assign taken_end   = taken.mark || taken.last;

  always_comb begin
    head_pop = '0;
    if (take) begin
      head_pop = lock_r ? (N_CLUSTERS'(1) << lock_idx_r) : arb_grant;
    end
  end

  // a row holds the output until its last line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      lock_r     <= 1'b0;
      lock_idx_r <= '0;
    end else if (take) begin
      lock_r     <= !taken_end;
      lock_idx_r <= pick_idx;
    end
  end

  // marks passed per cluster, cleared once every cluster has sent its last
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      marks_r     <= '0;
      final_r     <= '0;
      min_marks_r <= '0;
    end else begin
      min_marks_r <= min_marks;
      if (&final_r) begin
        marks_r     <= '0;
        final_r     <= '0;
        min_marks_r <= '0;
      end else if (take && taken.mark) begin
        marks_r[pick_idx] <= marks_r[pick_idx] + WIN_W'(1);
        final_r[pick_idx] <= taken.last;
      end
    end
  end

  dsk_skid #(
      .WIDTH(DRAIN_W)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(take),
      .o_ready(skid_ready),
      .i_data (taken),
      .o_valid(wb_valid),
      .i_ready(i_wb_ready),
      .o_data (skid_data)
  );

  // Stall event a cycle late, so that i_wb_ready reaches no output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_drain_r <= 1'b0;
    end else begin
      stall_drain_r <= wb_valid && !i_wb_ready;
    end
  end

  assign o_wb               = dsk_drain_t'(skid_data);
  assign o_wb_valid         = i_rst_n && wb_valid;
  assign o_perf_stall_drain = stall_drain_r;

`ifndef SYNTHESIS
  a_lock_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (take && lock_r) |-> (!taken.mark && (taken.line != '0)));
  a_start_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (take && !lock_r) |-> (taken.mark || (taken.line == '0)));
  a_wb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_wb_valid && !i_wb_ready) |=> (o_wb_valid && $stable(
      o_wb
  )));
  a_pop_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(head_pop));
`endif

endmodule
