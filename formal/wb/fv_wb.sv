// =============================================================================
// fv_wb.sv : dsk_wb same-row merge order proof harness
// =============================================================================

module fv_wb
  import dsk_pkg::*;
#(
    parameter int unsigned N_CLUSTERS  = 2,
    parameter int unsigned MERGE_LINES = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // free drain stimulus
    input logic       i_drain_valid,
    input dsk_drain_t i_drain,

    // free memory-side stimulus
    input logic      i_rd_req_ready,
    input logic      i_rd_rsp_valid,
    input dsk_rrsp_t i_rd_rsp,
    input logic      i_wr_req_ready,
    input logic      i_wr_dat_ready,
    input logic      i_wr_rsp_valid
);

  localparam int unsigned KEYS = 4;
  localparam int unsigned KEY_IDX_W = $clog2(KEYS);
  localparam int unsigned WINDOWS = 8;
  localparam int unsigned WIN_IDX_W = $clog2(WINDOWS);
  localparam int unsigned ENTRIES = MERGE_LINES;
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned WQ_PTR_W = $clog2(WQ_DEPTH);
  localparam logic [ADDR_W-1:0] C_STRIDE = ADDR_W'(64);

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  dsk_job_cfg_t cfg;
  logic         drain_ready;
  logic         rd_req_valid;
  dsk_mreq_t    rd_req;
  logic         wr_req_valid;
  dsk_mreq_t    wr_req;
  logic         wr_dat_valid;
  dsk_wdat_t    wr_dat;
  dsk_wrsp_t    wr_rsp;
  logic         job_done;
  logic         perf_merge_write;

  always_comb begin
    cfg          = '0;
    cfg.fmt      = FMT_FP32;
    cfg.k        = K_W'(4);
    cfg.c_lines  = LPR_W'(1);
    cfg.c_base   = '0;
    cfg.c_stride = C_STRIDE;
  end

  dsk_wb #(
      .N_CLUSTERS (N_CLUSTERS),
      .MERGE_LINES(MERGE_LINES)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_job_start       (1'b0),
      .i_stop            (1'b0),
      .i_flush           (1'b0),
      .i_drain_valid     (i_drain_valid),
      .o_drain_ready     (drain_ready),
      .i_drain           (i_drain),
      .o_rd_req_valid    (rd_req_valid),
      .i_rd_req_ready    (i_rd_req_ready),
      .o_rd_req          (rd_req),
      .i_rd_rsp_valid    (i_rd_rsp_valid),
      .i_rd_rsp          (i_rd_rsp),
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
  logic [KEY_IDX_W-1:0] drain_key;
  logic [KEY_IDX_W-1:0] rd_key;
  logic [KEY_IDX_W-1:0] wr_key;
  logic [WIN_IDX_W-1:0] drain_win;

  assign drain_fire = i_drain_valid && drain_ready;
  assign row_fire   = drain_fire && !i_drain.mark;
  assign mark_fire  = drain_fire && i_drain.mark;
  assign rd_fire    = rd_req_valid && i_rd_req_ready;
  assign wr_fire    = wr_req_valid && i_wr_req_ready;
  assign wd_fire    = wr_dat_valid && i_wr_dat_ready;
  assign wrsp_fire  = i_wr_rsp_valid;
  assign drain_key  = KEY_IDX_W'(i_drain.okey);
  assign drain_win  = WIN_IDX_W'(i_drain.window);
  assign rd_key     = rd_req.addr[6+:KEY_IDX_W];
  assign wr_key     = wr_req.addr[6+:KEY_IDX_W];

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  logic                                       started_r = 1'b0;
  logic                                       dr_wait_r;
  dsk_drain_t                                 dr_prev_r;
  logic       [N_CLUSTERS-1:0][  WIN_IDX_W:0] marks_r;
  logic       [      KEYS-1:0][  WINDOWS-1:0] drained_r;
  logic       [      KEYS-1:0][  WINDOWS-1:0] written_r;
  logic       [   ENTRIES-1:0]                rd_out_r;
  logic       [      KEYS-1:0][          2:0] merge_open_r;
  logic       [      KEYS-1:0][          2:0] write_open_r;
  logic       [  WQ_DEPTH-1:0][KEY_IDX_W-1:0] wq_key_r;
  logic       [  WQ_DEPTH-1:0][    TAG_W-1:0] wq_tag_r;
  logic       [    WQ_PTR_W:0]                wq_count_r;
  logic       [  WQ_PTR_W-1:0]                wq_head_r;
  logic       [           2:0]                wd_count_r;
  logic       [      KEYS-1:0][  WINDOWS-1:0] pending;
  logic       [      KEYS-1:0][WIN_IDX_W-1:0] oldest;
  logic       [  WQ_PTR_W-1:0]                wq_tail;
  logic       [ KEY_IDX_W-1:0]                rsp_key;

  assign wq_tail = wq_head_r + WQ_PTR_W'(wq_count_r);
  assign rsp_key = wq_key_r[wq_head_r];

  // oldest drained window of each key whose merge is not yet written
  always_comb begin
    for (int k = 0; k < KEYS; k++) begin
      pending[k] = drained_r[k] & ~written_r[k];
      oldest[k]  = '0;
      for (int w = WINDOWS - 1; w >= 0; w--) begin
        if (pending[k][w]) begin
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
    dr_prev_r <= i_drain;
    if (!i_rst_n) begin
      dr_wait_r    <= 1'b0;
      marks_r      <= '0;
      drained_r    <= '0;
      written_r    <= '0;
      rd_out_r     <= '0;
      merge_open_r <= '0;
      write_open_r <= '0;
      wq_count_r   <= '0;
      wq_head_r    <= '0;
      wd_count_r   <= '0;
    end else begin
      dr_wait_r <= i_drain_valid && !drain_ready;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (mark_fire && (i_drain.cluster == CL_W'(c))) begin
          marks_r[c] <= marks_r[c] + 1'b1;
        end
      end
      if (row_fire) begin
        drained_r[drain_key][drain_win] <= 1'b1;
      end
      if (wr_fire) begin
        written_r[wr_key][oldest[wr_key]] <= 1'b1;
      end

      // reads outstanding by tag
      for (int e = 0; e < ENTRIES; e++) begin
        if (rd_fire && (rd_req.tag == TAG_W'(e))) begin
          rd_out_r[e] <= 1'b1;
        end else if (i_rd_rsp_valid && i_rd_rsp.last && (i_rd_rsp.tag == TAG_W'(e))) begin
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

      // writes answered in order, after their data beat
      if (wr_fire) begin
        wq_key_r[wq_tail] <= wr_key;
        wq_tag_r[wq_tail] <= wr_req.tag;
      end
      wq_count_r <= wq_count_r + (WQ_PTR_W + 1)'(wr_fire) - (WQ_PTR_W + 1)'(wrsp_fire);
      if (wrsp_fire) begin
        wq_head_r <= wq_head_r + 1'b1;
      end
      wd_count_r <= wd_count_r + 3'(wd_fire) - 3'(wrsp_fire);
    end
  end

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end

    // drains: held until taken, one line per row, window from the marks
    if (dr_wait_r) begin
      assume (i_drain_valid && (i_drain == dr_prev_r));
    end
    assume (32'(i_drain.cluster) < N_CLUSTERS);
    assume (i_drain.okey < KEY_W'(KEYS));
    assume (i_drain.line == '0);
    if (i_drain.mark) begin
      assume (!i_drain.last);
      assume (marks_r[i_drain.cluster] < (WIN_IDX_W + 1)'(WINDOWS - 2));
    end else begin
      assume (i_drain.last);
      assume (i_drain.window == WIN_W'(marks_r[i_drain.cluster]));
    end

    // one owner per window, and a row recurs two windows later at the earliest
    if (i_drain_valid && !i_drain.mark) begin
      assume (!drained_r[drain_key][drain_win]);
      if (drain_win != '0) begin
        assume (!drained_r[drain_key][drain_win-1'b1]);
      end
      if (drain_win != WIN_IDX_W'(WINDOWS - 1)) begin
        assume (!drained_r[drain_key][drain_win+1'b1]);
      end
    end

    // C reads answered in any order, one beat, no error
    if (i_rd_rsp_valid) begin
      assume (i_rd_rsp.tag < TAG_W'(ENTRIES));
      assume (rd_out_r[i_rd_rsp.tag[$clog2(ENTRIES)-1:0]]);
      assume (i_rd_rsp.beat == '0);
      assume (i_rd_rsp.last);
      assume (!i_rd_rsp.err);
    end

    // C writes answered in order once their beat is sent
    assume (!i_wr_req_ready || (wq_count_r < (WQ_PTR_W + 1)'(WQ_DEPTH)));
    assume (!i_wr_rsp_valid || ((wq_count_r != '0) && (wd_count_r != '0)));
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

  // merges of a row are written in window order
  a_window_order :
  assert property (@(posedge i_clk)
    !(i_rst_n && wr_req_valid)
    || ((pending[wr_key] != '0) && (wr_req.tag == TAG_W'(oldest[wr_key][1:0]))));

  // reachability of a first and a second merge write of one row
  c_first_write :
  cover property (@(posedge i_clk) i_rst_n && wr_fire);
  c_second_write :
  cover property (@(posedge i_clk) i_rst_n && wr_fire && (written_r[wr_key] != '0));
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
    wr_req_valid |-> ((pending[wr_key] != '0)
                      && (wr_req.tag == TAG_W'(oldest[wr_key][1:0]))));
`endif

endmodule
