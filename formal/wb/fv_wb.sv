// =============================================================================
// fv_wb.sv : dsk_wb same-row merge order proof harness
// =============================================================================

module fv_wb
  import dsk_pkg::*;
#(
    parameter int unsigned N_CLUSTERS    = 2,
    parameter int unsigned MERGE_LINES   = 16,
    parameter int unsigned ENTRIES       = 2,
    parameter int unsigned ORDER_BUCKETS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // free drain stimulus
    input logic                  i_drain_valid,
    input logic                  i_mark,
    input logic [ CL_W-1:0]      i_cluster,
    input logic [      1:0]      i_key,
    input logic [      1:0]      i_first,
    input logic [      1:0]      i_latest,

    // free memory-side stimulus
    input logic                  i_rd_req_ready,
    input logic                  i_rd_rsp_valid,
    input logic [TAG_W-1:0]      i_rd_rsp_tag,
    input logic                  i_wr_req_ready,
    input logic                  i_wr_dat_ready,
    input logic                  i_wr_rsp_valid,

    // memory latencies of the latency task, taken in the first cycle
    input logic [      1:0]      i_lat_rd_req,
    input logic [ENTRIES-1:0][1:0] i_lat_rd_rsp,
    input logic [      1:0]      i_lat_wr_req,
    input logic [      1:0]      i_lat_wr_dat,
    input logic [      1:0]      i_lat_wr_rsp
);

  // Keys 1 and 2 share order bucket 1, key 0 has bucket 0.
  localparam int unsigned KEYS = 3;
  localparam int unsigned KEY_IDX_W = 2;
  localparam int unsigned WINDOWS = 4;
  localparam int unsigned MAX_MARKS = 3;
  localparam int unsigned WIN_IDX_W = 2;
  localparam int unsigned ENT_W = $clog2(ENTRIES);
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned WQ_PTR_W = $clog2(WQ_DEPTH);
  localparam logic [ADDR_W-1:0] C_STRIDE = ADDR_W'(64);
  localparam int unsigned DRAIN_CYCLES = 10;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  // INT32 merges of C = 0 write the partial back unchanged, so each write
  // names its partial by the first window held in word 0.
  dsk_job_cfg_t cfg;
  dsk_drain_t   drain;
  logic         drain_ready;
  logic         rd_req_valid;
  dsk_mreq_t    rd_req;
  dsk_rrsp_t    rd_rsp;
  logic         wr_req_valid;
  dsk_mreq_t    wr_req;
  logic         wr_dat_valid;
  dsk_wdat_t    wr_dat;
  dsk_wrsp_t    wr_rsp;
  logic         job_done;
  logic         perf_merge_write;

  always_comb begin
    cfg          = '0;
    cfg.fmt      = FMT_INT8;
    cfg.k        = K_W'(4);
    cfg.c_lines  = LPR_W'(1);
    cfg.c_base   = '0;
    cfg.c_stride = C_STRIDE;
  end

  always_comb begin
    drain              = '0;
    drain.mark         = i_mark;
    drain.cluster      = i_cluster;
    drain.okey         = KEY_W'(i_key);
    drain.window       = WIN_W'(i_latest);
    drain.first_window = WIN_W'(i_first);
    drain.last         = !i_mark;
    drain.data         = LINE_W'(i_first);
  end

  always_comb begin
    rd_rsp      = '0;
    rd_rsp.tag  = i_rd_rsp_tag;
    rd_rsp.last = 1'b1;
  end

  dsk_wb #(
      .N_CLUSTERS   (N_CLUSTERS),
      .MERGE_LINES  (MERGE_LINES),
      .ENTRIES      (ENTRIES),
      .ORDER_BUCKETS(ORDER_BUCKETS)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_job_start       (1'b0),
      .i_stop            (1'b0),
      .i_flush           (1'b0),
      .i_drain_valid     (i_drain_valid),
      .o_drain_ready     (drain_ready),
      .i_drain           (drain),
      .o_rd_req_valid    (rd_req_valid),
      .i_rd_req_ready    (i_rd_req_ready),
      .o_rd_req          (rd_req),
      .i_rd_rsp_valid    (i_rd_rsp_valid),
      .i_rd_rsp          (rd_rsp),
      .o_wr_req_valid    (wr_req_valid),
      .i_wr_req_ready    (i_wr_req_ready),
      .o_wr_req          (wr_req),
      .o_wr_dat_valid    (wr_dat_valid),
      .i_wr_dat_ready    (i_wr_dat_ready),
      .o_wr_dat          (wr_dat),
      .i_wr_rsp_valid    (i_wr_rsp_valid),
      .i_wr_rsp          (wr_rsp),
      .o_job_done        (job_done),
      .o_perf_merge_write(perf_merge_write)
  );

  // ---------------------------------------------------------------------------
  // Handshakes and keys
  // ---------------------------------------------------------------------------
  logic                 drain_fire;
  logic                 row_fire;
  logic                 mark_fire;
  logic                 rd_fire;
  logic                 wr_fire;
  logic                 wd_fire;
  logic                 wrsp_fire;
  logic [KEY_IDX_W-1:0] rd_key;
  logic [KEY_IDX_W-1:0] wr_key;
  logic [WIN_IDX_W-1:0] wd_window;

  assign drain_fire = i_drain_valid && drain_ready;
  assign row_fire   = drain_fire && !i_mark;
  assign mark_fire  = drain_fire && i_mark;
  assign rd_fire    = rd_req_valid && i_rd_req_ready;
  assign wr_fire    = wr_req_valid && i_wr_req_ready;
  assign wd_fire    = wr_dat_valid && i_wr_dat_ready;
  assign wrsp_fire  = i_wr_rsp_valid;
  assign rd_key     = rd_req.addr[6+:KEY_IDX_W];
  assign wr_key     = wr_req.addr[6+:KEY_IDX_W];
  assign wd_window  = wr_dat.data[WIN_IDX_W-1:0];

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  logic                                       started_r = 1'b0;
  logic                                       dr_wait_r;
  logic       [                       10:0]   dr_prev_r;
  logic       [N_CLUSTERS-1:0][  WIN_IDX_W:0] marks_r;
  logic       [ WIN_IDX_W:0]                  min_marks;
  logic       [      KEYS-1:0]                seen_r;
  logic       [      KEYS-1:0][  WIN_IDX_W:0] seg_r;
  logic       [      KEYS-1:0][ CL_W-1:0]     cl_r;
  logic       [      KEYS-1:0][  WIN_IDX_W:0] latest_r;
  logic       [      KEYS-1:0][  WINDOWS-1:0] pending_r;
  logic       [      KEYS-1:0][          1:0] writes_r;
  logic       [      KEYS-1:0]                overlap_r;
  logic       [      KEYS-1:0]                moved_r;
  logic       [      KEYS-1:0]                recur_r;
  logic       [   ENTRIES-1:0]                rd_out_r;
  logic       [      KEYS-1:0][          2:0] merge_open_r;
  logic       [      KEYS-1:0][          2:0] write_open_r;
  logic       [  WQ_DEPTH-1:0][KEY_IDX_W-1:0] wq_key_r;
  logic       [  WQ_DEPTH-1:0][    TAG_W-1:0] wq_tag_r;
  logic       [    WQ_PTR_W:0]                wq_count_r;
  logic       [  WQ_PTR_W-1:0]                wq_head_r;
  logic       [    WQ_PTR_W:0]                wd_count_r;
  logic       [  WQ_PTR_W-1:0]                wd_head_r;
  logic       [  WQ_PTR_W-1:0]                wq_tail;
  logic                                       rd_last_r;
  logic       [     TAG_W-1:0]                rd_last_tag_r;
  logic       [ KEY_IDX_W-1:0]                rsp_key;
  logic       [ KEY_IDX_W-1:0]                wd_key;
  logic       [      KEYS-1:0][WIN_IDX_W-1:0] oldest;

  assign wq_tail = wq_head_r + WQ_PTR_W'(wq_count_r);
  assign rsp_key = wq_key_r[wq_head_r];
  assign wd_key  = wq_key_r[wd_head_r];

  always_comb begin
    min_marks = marks_r[0];
    for (int c = 1; c < N_CLUSTERS; c++) begin
      if (marks_r[c] < min_marks) begin
        min_marks = marks_r[c];
      end
    end
  end

  // oldest partial of each key taken and not yet written
  always_comb begin
    for (int k = 0; k < KEYS; k++) begin
      oldest[k] = '0;
      for (int w = WINDOWS - 1; w >= 0; w--) begin
        if (pending_r[k][w]) begin
          oldest[k] = WIN_IDX_W'(w);
        end
      end
    end
  end

  always_comb begin
    wr_rsp     = '0;
    wr_rsp.tag = wq_tag_r[wq_head_r];
  end

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    dr_prev_r <= {i_mark, i_cluster, i_key, i_first, i_latest, 1'b0};
    if (!i_rst_n) begin
      dr_wait_r    <= 1'b0;
      marks_r      <= '0;
      seen_r       <= '0;
      pending_r    <= '0;
      writes_r     <= '0;
      overlap_r    <= '0;
      moved_r      <= '0;
      recur_r      <= '0;
      rd_out_r     <= '0;
      merge_open_r <= '0;
      write_open_r <= '0;
      wq_count_r   <= '0;
      wq_head_r    <= '0;
      wd_count_r   <= '0;
      wd_head_r    <= '0;
      rd_last_r    <= 1'b0;
    end else begin
      rd_last_r     <= rd_fire;
      rd_last_tag_r <= rd_req.tag;
      dr_wait_r <= i_drain_valid && !drain_ready;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (mark_fire && (i_cluster == CL_W'(c))) begin
          marks_r[c] <= marks_r[c] + 1'b1;
        end
      end

      // partials taken, with the segment they drained in
      if (row_fire) begin
        seen_r[i_key]              <= 1'b1;
        seg_r[i_key]               <= marks_r[i_cluster];
        cl_r[i_key]                <= i_cluster;
        latest_r[i_key]            <= (WIN_IDX_W + 1)'(i_latest);
        pending_r[i_key][i_first]  <= 1'b1;
        overlap_r[i_key]           <= (pending_r[i_key] != '0) || (merge_open_r[i_key] != '0);
        moved_r[i_key]             <= seen_r[i_key] && (cl_r[i_key] != i_cluster)
                                      && ((WIN_IDX_W + 1)'(i_first) == seg_r[i_key] + 1'b1);
        recur_r[i_key]             <= seen_r[i_key] && (latest_r[i_key] < seg_r[i_key])
                                      && ((WIN_IDX_W + 1)'(i_first) == seg_r[i_key] + 1'b1);
      end
      if (wd_fire) begin
        pending_r[wd_key][wd_window] <= 1'b0;
        writes_r[wd_key]             <= writes_r[wd_key] + 1'b1;
      end

      // reads outstanding by tag
      for (int e = 0; e < ENTRIES; e++) begin
        if (rd_fire && (rd_req.tag == TAG_W'(e))) begin
          rd_out_r[e] <= 1'b1;
        end else if (i_rd_rsp_valid && (i_rd_rsp_tag == TAG_W'(e))) begin
          rd_out_r[e] <= 1'b0;
        end
      end

      // open merges and writes per key
      for (int k = 0; k < KEYS; k++) begin
        merge_open_r[k] <= merge_open_r[k] + 3'(rd_fire && (rd_key == KEY_IDX_W'(k)))
                           - 3'(wrsp_fire && (rsp_key == KEY_IDX_W'(k)));
        write_open_r[k] <= write_open_r[k] + 3'(wr_fire && (wr_key == KEY_IDX_W'(k)))
                           - 3'(wrsp_fire && (rsp_key == KEY_IDX_W'(k)));
      end

      // write requests queued for their data beat and their response
      if (wr_fire) begin
        wq_key_r[wq_tail] <= wr_key;
        wq_tag_r[wq_tail] <= wr_req.tag;
      end
      wq_count_r <= wq_count_r + (WQ_PTR_W + 1)'(wr_fire) - (WQ_PTR_W + 1)'(wrsp_fire);
      if (wrsp_fire) begin
        wq_head_r <= wq_head_r + 1'b1;
      end
      wd_count_r <= wd_count_r + (WQ_PTR_W + 1)'(wr_fire) - (WQ_PTR_W + 1)'(wd_fire);
      if (wd_fire) begin
        wd_head_r <= wd_head_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Memory responder of the latency task
  // ---------------------------------------------------------------------------
  // Each request waits its channel's latency for READY, each C read tag is
  // answered its own latency after its request, so reads can return out of
  // order, and write responses follow the previous one or their beat by
  // their latency.
  logic [        1:0]      lat_rd_req_r;
  logic [ENTRIES-1:0][1:0] lat_rd_rsp_r;
  logic [        1:0]      lat_wr_req_r;
  logic [        1:0]      lat_wr_dat_r;
  logic [        1:0]      lat_wr_rsp_r;
  logic [        1:0]      rd_wait_r;
  logic [        1:0]      wr_wait_r;
  logic [        1:0]      wd_wait_r;
  logic [        1:0]      wrsp_wait_r;
  logic [ENTRIES-1:0][1:0] rd_age_r;
  logic [ENTRIES-1:0]      rd_due;
  logic                    rd_due_any;
  logic [   ENT_W-1:0]     rd_due_tag;
  logic                    wrsp_due;
  logic [        5:0]      cycle_r;

  always_comb begin
    rd_due_any = 1'b0;
    rd_due_tag = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      rd_due[e] = rd_out_r[e] && (rd_age_r[e] >= lat_rd_rsp_r[e]);
      if (rd_due[e]) begin
        rd_due_any = 1'b1;
        rd_due_tag = ENT_W'(e);
      end
    end
  end

  assign wrsp_due = (wq_count_r != '0) && (wd_count_r < wq_count_r) && (wrsp_wait_r >= lat_wr_rsp_r);

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      lat_rd_req_r <= i_lat_rd_req;
      lat_rd_rsp_r <= i_lat_rd_rsp;
      lat_wr_req_r <= i_lat_wr_req;
      lat_wr_dat_r <= i_lat_wr_dat;
      lat_wr_rsp_r <= i_lat_wr_rsp;
    end
    if (!i_rst_n) begin
      cycle_r     <= '0;
      rd_wait_r   <= '0;
      wr_wait_r   <= '0;
      wd_wait_r   <= '0;
      wrsp_wait_r <= '0;
      rd_age_r    <= '0;
    end else begin
      if (cycle_r != '1) begin
        cycle_r <= cycle_r + 1'b1;
      end
      rd_wait_r <= (rd_req_valid && !i_rd_req_ready) ? rd_wait_r + 1'b1 : '0;
      wr_wait_r <= (wr_req_valid && !i_wr_req_ready) ? wr_wait_r + 1'b1 : '0;
      wd_wait_r <= ((wd_count_r != '0) && !i_wr_dat_ready) ? wd_wait_r + 1'b1 : '0;
      if (wrsp_fire || !((wq_count_r != '0) && (wd_count_r < wq_count_r))) begin
        wrsp_wait_r <= '0;
      end else if (wrsp_wait_r != '1) begin
        wrsp_wait_r <= wrsp_wait_r + 1'b1;
      end
      for (int e = 0; e < ENTRIES; e++) begin
        if (rd_fire && (rd_req.tag == TAG_W'(e))) begin
          rd_age_r[e] <= '0;
        end else if (rd_out_r[e] && (rd_age_r[e] != '1)) begin
          rd_age_r[e] <= rd_age_r[e] + 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // A partial [first, latest] of cluster c drains in c's segment s (between
  // MARK(s - 1) and MARK(s)) with latest <= s, and dsk_acc offers it once
  // every cluster has passed MARK(first - 1). The next partial of the row
  // opens after the segment in which the one before drained.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end

    if (dr_wait_r) begin
      assume (i_drain_valid && ({i_mark, i_cluster, i_key, i_first, i_latest, 1'b0}
                                == dr_prev_r));
    end
    assume (32'(i_cluster) < N_CLUSTERS);
    assume (32'(i_key) < KEYS);
    if (i_drain_valid && i_mark) begin
      assume (marks_r[i_cluster] < (WIN_IDX_W + 1)'(MAX_MARKS));
    end
    if (i_drain_valid && !i_mark) begin
      assume (i_first <= i_latest);
      assume ((WIN_IDX_W + 1)'(i_latest) <= marks_r[i_cluster]);
      assume ((WIN_IDX_W + 1)'(i_first) <= min_marks);
      if (seen_r[i_key]) begin
        assume ((WIN_IDX_W + 1)'(i_first) > seg_r[i_key]);
      end
    end

    // C reads answered in any order, one beat of zeros, no error
    if (i_rd_rsp_valid) begin
      assume (i_rd_rsp_tag < TAG_W'(ENTRIES));
      assume (rd_out_r[i_rd_rsp_tag[ENT_W-1:0]]);
    end

    // C writes answered in order, each after its data beat
    assume (!i_wr_req_ready || (wq_count_r < (WQ_PTR_W + 1)'(WQ_DEPTH)));
    assume (!i_wr_rsp_valid || ((wq_count_r != '0) && (wd_count_r < wq_count_r)));
    assume (!i_wr_dat_ready || (wd_count_r != '0));

`ifdef FV_LATENCY
    // drains are offered in the first cycles only, so that the search past
    // them runs over the latencies
    if (32'(cycle_r) >= DRAIN_CYCLES) begin
      assume (!i_drain_valid || dr_wait_r);
    end
    // latencies of 0 or 2 cycles
    assume (!lat_rd_req_r[0] && !lat_wr_req_r[0] && !lat_wr_dat_r[0] && !lat_wr_rsp_r[0]);
    for (int e = 0; e < ENTRIES; e++) begin
      assume (!lat_rd_rsp_r[e][0]);
    end
    assume (i_rd_req_ready == (rd_wait_r >= lat_rd_req_r));
    assume (i_rd_rsp_valid == rd_due_any);
    assume (i_rd_rsp_tag == TAG_W'(rd_due_tag));
    assume (i_wr_req_ready == ((wr_wait_r >= lat_wr_req_r)
                               && (wq_count_r < (WQ_PTR_W + 1)'(WQ_DEPTH))));
    assume (i_wr_dat_ready == ((wd_count_r != '0) && (wd_wait_r >= lat_wr_dat_r)));
    assume (i_wr_rsp_valid == wrsp_due);
`elsif FV_DIRECTED
    // The cover task answers every request at once, so that its search
    // runs over the drain stream only.
    assume (i_rd_req_ready);
    assume (i_rd_rsp_valid == rd_last_r);
    assume (i_rd_rsp_tag == rd_last_tag_r);
    assume (i_wr_req_ready == (wq_count_r < (WQ_PTR_W + 1)'(WQ_DEPTH)));
    assume (i_wr_dat_ready == (wd_count_r != '0));
    assume (i_wr_rsp_valid == ((wq_count_r != '0) && (wd_count_r < wq_count_r)));
`elsif FV_WRITE_LATE
    // C reads and write beats are answered at once, and only the write
    // responses keep their free timing.
    assume (i_rd_req_ready);
    assume (i_rd_rsp_valid == rd_last_r);
    assume (i_rd_rsp_tag == rd_last_tag_r);
    assume (i_wr_req_ready == (wq_count_r < (WQ_PTR_W + 1)'(WQ_DEPTH)));
    assume (i_wr_dat_ready == (wd_count_r != '0));
`endif
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // the write of a later merge of a row waits for the earlier write response
  a_write_order :
  assert property (@(posedge i_clk) !(i_rst_n && wr_req_valid) || (write_open_r[wr_key] == '0));

  // the C read of a later merge waits for the earlier write response
  a_read_after_write :
  assert property (@(posedge i_clk) !(i_rst_n && rd_req_valid) || (merge_open_r[rd_key] == '0));

  // merges of a row reach memory in window order, with their own data
  a_window_order :
  assert property (@(posedge i_clk)
    !(i_rst_n && wd_fire) || (pending_r[wd_key][wd_window] && (wd_window == oldest[wd_key])));

`ifdef FV_MEM_REACH
  // Points where the properties can fail under free memory timing: a later
  // partial of a row held behind its open merge, a write with a later
  // partial of its row pending, and the C read of a second merge of a row
  c_held_behind_merge :
  cover property (@(posedge i_clk)
    i_rst_n && overlap_r[0] && (merge_open_r[0] != '0) && ($countones(pending_r[0]) > 1));
  c_write_with_later :
  cover property (@(posedge i_clk) i_rst_n && wd_fire && ($countones(pending_r[wd_key]) > 1));
  c_second_read :
  cover property (@(posedge i_clk) i_rst_n && rd_fire && (writes_r[rd_key] != '0));
`ifdef FV_LATENCY
  // the write of a second merge of a row, and reads answered out of order
  c_second_write :
  cover property (@(posedge i_clk) i_rst_n && wd_fire && (writes_r[wd_key] != '0));
  c_read_overtaken :
  cover property (@(posedge i_clk)
    i_rst_n && i_rd_rsp_valid && rd_out_r[!rd_due_tag]
    && (rd_age_r[!rd_due_tag] > rd_age_r[rd_due_tag]));
`endif
`else
  // two merges of one row in memory, the second taken while the first was
  // in flight, for a moved row and for a row evicted and used again
  c_row_taken :
  cover property (@(posedge i_clk) i_rst_n && row_fire);
  c_first_read :
  cover property (@(posedge i_clk) i_rst_n && rd_fire);
  c_first_write :
  cover property (@(posedge i_clk) i_rst_n && wd_fire);
  c_second_write :
  cover property (@(posedge i_clk) i_rst_n && wd_fire && (writes_r[wd_key] != '0));
  c_second_overlap :
  cover property (@(posedge i_clk)
    i_rst_n && wd_fire && (writes_r[wd_key] != '0) && overlap_r[wd_key]);
  c_second_moved :
  cover property (@(posedge i_clk)
    i_rst_n && wd_fire && (writes_r[wd_key] != '0) && overlap_r[wd_key] && moved_r[wd_key]);
  c_second_recur :
  cover property (@(posedge i_clk)
    i_rst_n && wd_fire && (writes_r[wd_key] != '0) && recur_r[wd_key]);
`endif
`else
  // ---------------------------------------------------------------------------
  // Concurrent form for simulation
  // ---------------------------------------------------------------------------
  sva_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_req_valid |-> (write_open_r[wr_key] == '0));
  sva_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_req_valid |-> (merge_open_r[rd_key] == '0));
  sva_window_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wd_fire |-> (pending_r[wd_key][wd_window] && (wd_window == oldest[wd_key])));
`endif

endmodule
