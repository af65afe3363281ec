// =============================================================================
// dsk_wb.sv : read-add-write merge of finished rows into C
// =============================================================================

module dsk_wb
  import dsk_pkg::*;
#(
    parameter int unsigned N_CLUSTERS    = 8,
    parameter int unsigned MERGE_LINES   = 512,
    parameter int unsigned ENTRIES       = 64,
    parameter int unsigned ORDER_BUCKETS = 256
) (
    input logic         i_clk,
    input logic         i_rst_n,
    // k, format, line count and the C base and stride are used
    /* verilator lint_off UNUSEDSIGNAL */
    input dsk_job_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         i_job_start,
    input logic         i_stop,
    input logic         i_flush,

    // drained rows and window marks
    input  logic       i_drain_valid,
    output logic       o_drain_ready,
    input  dsk_drain_t i_drain,

    // C reads
    output logic      o_rd_req_valid,
    input  logic      i_rd_req_ready,
    output dsk_mreq_t o_rd_req,
    input  logic      i_rd_rsp_valid,
    input  dsk_rrsp_t i_rd_rsp,

    // C writes
    output logic      o_wr_req_valid,
    input  logic      i_wr_req_ready,
    output dsk_mreq_t o_wr_req,
    output logic      o_wr_dat_valid,
    input  logic      i_wr_dat_ready,
    output dsk_wdat_t o_wr_dat,
    input  logic      i_wr_rsp_valid,
    // write errors reach dsk_cmd through dsk_axi, so err is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dsk_wrsp_t i_wr_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic o_job_done,
    output logic o_perf_merge_write
);

  localparam int unsigned CL_IDX_W = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1;
  localparam int unsigned ENT_W = $clog2(ENTRIES);
  localparam int unsigned BKT_W = $clog2(ORDER_BUCKETS);
  localparam int unsigned MAX_ROWS = 2 * ENTRIES;
  localparam int unsigned MLINE_W = $clog2(MERGE_LINES);
  localparam int unsigned MBANKS = 8;
  localparam int unsigned MBANK_W = $clog2(MBANKS);
  localparam int unsigned WORD_IDX_W = $clog2(LANES);
  localparam int unsigned DRAIN_W = $bits(dsk_drain_t);
  localparam int unsigned MREQ_W = $bits(dsk_mreq_t);

  function automatic logic [MLINE_W-1:0] base_of(input logic [ENT_W-1:0] entry,
                                                 input logic [LPR_W-1:0] lines);
    return MLINE_W'(entry * lines);
  endfunction

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic                        in_valid;
  logic                        in_ready;
  logic                        rd_req_valid;
  logic                        wr_req_valid;
  logic                        in_pop;
  // the windows of a drained row are not needed for the merge order
  /* verilator lint_off UNUSEDSIGNAL */
  dsk_drain_t                  in_line;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   DRAIN_W-1:0] in_data;

  logic       [  CL_IDX_W-1:0] mark_cluster;
  logic       [N_CLUSTERS-1:0] final_r;
  logic                        all_final_r;
  logic                        done_r;
  logic                        job_done_r;
  logic                        merge_write_r;

  logic       [   ENTRIES-1:0] busy_r;
  logic       [   ENTRIES-1:0] usable_r;
  logic       [   ENTRIES-1:0] poison_r;
  logic       [   ENTRIES-1:0] addr_ok_r;
  logic                        alloc_any;
  logic       [     ENT_W-1:0] alloc_idx;
  logic                        free_drop;

  logic                        row_open_r;
  logic       [     ENT_W-1:0] cur_r;
  logic       [     ENT_W-1:0] fill_entry;
  logic       [   MLINE_W-1:0] fill_line;
  logic                        fill_start;
  logic                        fill_ok;
  logic                        fill_write;
  logic                        fill_done;

  logic                        addr_valid;
  logic       [     ENT_W-1:0] addr_entry;
  logic       [    ADDR_W-1:0] addr_value;

  logic                        order_room;
  logic                        order_idle;
  logic                        start_valid;
  logic       [     ENT_W-1:0] start_entry;
  logic                        start_issue;
  logic       [     BKT_W-1:0] done_bucket;
  logic                        drop_ready;
  logic                        rd_skid_ready;
  logic       [    ADDR_W-1:0] rd_addr;
  dsk_mreq_t                   rd_req;
  logic       [    MREQ_W-1:0] rd_req_data;

  logic       [     ENT_W-1:0] rsp_entry;
  logic                        sum_valid;
  logic       [   MBANK_W-1:0] sum_bank;
  logic       [    LINE_W-1:0] add_c;
  logic       [    LINE_W-1:0] add_partial;
  logic       [    LINE_W-1:0] add_sum;

  logic                        done_valid;
  logic       [     ENT_W-1:0] done_head;
  logic                        done_pop;
  logic                        wr_skid_ready;
  logic       [    ADDR_W-1:0] wr_addr;
  dsk_mreq_t                   wr_req;
  logic       [    MREQ_W-1:0] wr_req_data;
  logic                        wr_issue;

  logic                        stream_push_ready;
  logic                        free_stream;
  logic       [     ENT_W-1:0] stream_head;
  logic                        wr_dat_valid;
  dsk_wdat_t                   wr_dat;

  logic                        job_clear;

  assign job_clear = !i_rst_n || i_flush || i_job_start;

  // ---------------------------------------------------------------------------
  // Drain input
  // ---------------------------------------------------------------------------
  dsk_skid #(
      .WIDTH(DRAIN_W)
  ) u_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_drain_valid),
      .o_ready(in_ready),
      .i_data (i_drain),
      .o_valid(in_valid),
      .i_ready(in_pop),
      .o_data (in_data)
  );

  assign in_line       = dsk_drain_t'(in_data);
  assign mark_cluster  = CL_IDX_W'(in_line.cluster);
  assign o_drain_ready = i_rst_n && in_ready;

  // ---------------------------------------------------------------------------
  // Final marks and job end
  // ---------------------------------------------------------------------------
  // Merge order rests on the order in which rows are taken, so the window
  // marks only signal the end of the job here.
  always_ff @(posedge i_clk) begin
    if (job_clear) begin
      final_r     <= '0;
      all_final_r <= 1'b0;
    end else begin
      all_final_r <= &final_r;
      if (in_valid && in_line.mark) begin
        final_r[mark_cluster] <= in_line.last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_clear) begin
      done_r        <= 1'b0;
      job_done_r    <= 1'b0;
      merge_write_r <= 1'b0;
    end else begin
      job_done_r    <= all_final_r && order_idle && !row_open_r && !done_r && !job_done_r;
      merge_write_r <= i_wr_rsp_valid;
      if (job_done_r) begin
        done_r <= 1'b1;
      end
    end
  end

  assign o_job_done         = i_rst_n && job_done_r;
  assign o_perf_merge_write = i_rst_n && merge_write_r;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  // An entry holds c_lines consecutive buffer lines from entry x c_lines, so
  // the buffer is shared by line and no divide sets the entry count.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      usable_r[e] <= (16'(e + 1) * 16'(i_cfg.c_lines)) <= 16'(MERGE_LINES);
    end
  end

  always_comb begin
    alloc_any = 1'b0;
    alloc_idx = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!busy_r[e] && usable_r[e]) begin
        alloc_any = 1'b1;
        alloc_idx = ENT_W'(e);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r <= '0;
    end else begin
      if (free_stream) begin
        busy_r[stream_head] <= 1'b0;
      end
      if (free_drop) begin
        busy_r[done_head] <= 1'b0;
      end
      if (fill_start) begin
        busy_r[alloc_idx] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row fill
  // ---------------------------------------------------------------------------
  assign fill_entry = (in_line.line == '0) ? alloc_idx : cur_r;
  assign fill_line  = base_of(fill_entry, i_cfg.c_lines) + MLINE_W'(in_line.line);

  always_comb begin
    fill_ok = 1'b1;
    if (in_line.line == '0) begin
      fill_ok = alloc_any && !row_open_r && order_room;
    end
    if (sum_valid && (sum_bank == fill_line[MBANK_W-1:0])) begin
      fill_ok = 1'b0;
    end
  end

  assign fill_write = in_valid && !in_line.mark && fill_ok;
  assign fill_start = fill_write && (in_line.line == '0);
  assign fill_done  = fill_write && in_line.last;
  assign in_pop     = in_valid && (in_line.mark || fill_ok);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      row_open_r <= 1'b0;
      cur_r      <= '0;
    end else if (fill_write) begin
      row_open_r <= !in_line.last;
      cur_r      <= fill_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // C row address
  // ---------------------------------------------------------------------------
  dsk_wb_addr #(
      .ENT_W(ENT_W)
  ) u_addr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (fill_start),
      .i_entry (alloc_idx),
      .i_okey  (in_line.okey),
      .i_base  (i_cfg.c_base),
      .i_stride(i_cfg.c_stride),
      .o_valid (addr_valid),
      .o_entry (addr_entry),
      .o_addr  (addr_value)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      addr_ok_r <= '0;
    end else begin
      if (fill_start) begin
        addr_ok_r[alloc_idx] <= 1'b0;
      end
      if (addr_valid) begin
        addr_ok_r[addr_entry] <= 1'b1;
      end
    end
  end

  dsk_wb_table #(
      .ENTRIES(ENTRIES)
  ) u_table (
      .i_clk      (i_clk),
      .i_set_valid(addr_valid),
      .i_set_entry(addr_entry),
      .i_set_addr (addr_value),
      .i_rd_entry (start_entry),
      .o_rd_addr  (rd_addr),
      .i_wr_entry (done_head),
      .o_wr_addr  (wr_addr)
  );

  // ---------------------------------------------------------------------------
  // Same-key order
  // ---------------------------------------------------------------------------
  dsk_wb_order #(
      .ENTRIES (ENTRIES),
      .BUCKETS (ORDER_BUCKETS),
      .MAX_ROWS(MAX_ROWS)
  ) u_order (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_flush),
      .o_alloc_room  (order_room),
      .i_alloc_valid (fill_start),
      .i_alloc_entry (alloc_idx),
      .i_alloc_okey  (in_line.okey),
      .i_filled_valid(fill_done),
      .i_filled_entry(fill_entry),
      .o_start_valid (start_valid),
      .o_start_entry (start_entry),
      .i_start_pop   (start_issue),
      .i_tag_entry   (done_head),
      .o_tag_bucket  (done_bucket),
      .i_rsp_valid   (i_wr_rsp_valid),
      .i_rsp_bucket  (BKT_W'(i_wr_rsp.tag)),
      .i_drop_valid  (done_valid && poison_r[done_head]),
      .o_drop_ready  (drop_ready),
      .i_drop_bucket (done_bucket),
      .o_idle        (order_idle)
  );

  // ---------------------------------------------------------------------------
  // C reads
  // ---------------------------------------------------------------------------
  assign start_issue = start_valid && addr_ok_r[start_entry] && !i_stop && rd_skid_ready;

  always_comb begin
    rd_req      = '0;
    rd_req.addr = rd_addr;
    rd_req.len  = LEN_W'(i_cfg.c_lines - LPR_W'(1));
    rd_req.tag  = TAG_W'(start_entry);
  end

  dsk_skid #(
      .WIDTH(MREQ_W)
  ) u_rd_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(start_issue),
      .o_ready(rd_skid_ready),
      .i_data (rd_req),
      .o_valid(rd_req_valid),
      .i_ready(i_rd_req_ready),
      .o_data (rd_req_data)
  );

  assign o_rd_req       = dsk_mreq_t'(rd_req_data);
  assign o_rd_req_valid = i_rst_n && rd_req_valid;

  // ---------------------------------------------------------------------------
  // Read errors
  // ---------------------------------------------------------------------------
  assign rsp_entry      = ENT_W'(i_rd_rsp.tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      poison_r <= '0;
    end else begin
      if (fill_start) begin
        poison_r[alloc_idx] <= 1'b0;
      end
      if (i_rd_rsp_valid && i_rd_rsp.err) begin
        poison_r[rsp_entry] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Merge buffer and add pipeline
  // ---------------------------------------------------------------------------
  dsk_wb_buf #(
      .MERGE_LINES(MERGE_LINES),
      .ENTRIES    (ENTRIES),
      .BANKS      (MBANKS)
  ) u_buf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_c_lines     (i_cfg.c_lines),
      .i_k_words     (i_cfg.k[WORD_IDX_W-1:0]),
      .i_fill_valid  (fill_write),
      .i_fill_line   (fill_line),
      .i_fill_data   (in_line.data),
      .o_sum_valid   (sum_valid),
      .o_sum_bank    (sum_bank),
      .i_rsp_valid   (i_rd_rsp_valid),
      .i_rsp_entry   (rsp_entry),
      .i_rsp_beat    (i_rd_rsp.beat),
      .i_rsp_last    (i_rd_rsp.last),
      .i_rsp_data    (i_rd_rsp.data),
      .o_add_c       (add_c),
      .o_add_partial (add_partial),
      .i_add_sum     (add_sum),
      .o_done_valid  (done_valid),
      .i_done_ready  (done_pop),
      .o_done_entry  (done_head),
      .i_stream_valid(wr_issue),
      .o_stream_ready(stream_push_ready),
      .i_stream_entry(done_head),
      .o_free_valid  (free_stream),
      .o_free_entry  (stream_head),
      .o_wr_dat_valid(wr_dat_valid),
      .i_wr_dat_ready(i_wr_dat_ready),
      .o_wr_dat      (wr_dat)
  );

  for (genvar w = 0; w < LANES; w++) begin : g_lane
    dsk_wb_fadd u_fadd (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_int(i_cfg.fmt == FMT_INT8),
        .i_a  (add_c[w*WORD_W+:WORD_W]),
        .i_b  (add_partial[w*WORD_W+:WORD_W]),
        .o_sum(add_sum[w*WORD_W+:WORD_W])
    );
  end

  // ---------------------------------------------------------------------------
  // C writes
  // ---------------------------------------------------------------------------
  // A row with a read error is dropped: the job is failing and its sum is
  // not written back.
  assign free_drop = done_valid && poison_r[done_head] && drop_ready;
  assign wr_issue  = done_valid && !poison_r[done_head] && !i_stop && wr_skid_ready
                     && stream_push_ready;
  assign done_pop = free_drop || wr_issue;

  always_comb begin
    wr_req      = '0;
    wr_req.addr = wr_addr;
    wr_req.len  = LEN_W'(i_cfg.c_lines - LPR_W'(1));
    wr_req.tag  = TAG_W'(done_bucket);
  end

  dsk_skid #(
      .WIDTH(MREQ_W)
  ) u_wr_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(wr_issue),
      .o_ready(wr_skid_ready),
      .i_data (wr_req),
      .o_valid(wr_req_valid),
      .i_ready(i_wr_req_ready),
      .o_data (wr_req_data)
  );

  assign o_wr_req       = dsk_mreq_t'(wr_req_data);
  assign o_wr_req_valid = i_rst_n && wr_req_valid;

  assign o_wr_dat       = wr_dat;
  assign o_wr_dat_valid = i_rst_n && wr_dat_valid;

`ifndef SYNTHESIS
  initial begin
    assert ((MERGE_LINES == (1 << MLINE_W)) && (ENTRIES == (1 << ENT_W))
            && (ORDER_BUCKETS == (1 << BKT_W)) && (BKT_W <= TAG_W))
    else $error("dsk_wb sizes must be powers of two and buckets must fit the tag");
  end
  a_rsp_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_rd_rsp_valid |-> (busy_r[rsp_entry] && (32'(i_rd_rsp.tag) < ENTRIES)));
  a_rsp_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_rd_rsp_valid |-> (7'(i_rd_rsp.beat) < 7'(i_cfg.c_lines)));
  a_wr_rsp_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_wr_rsp_valid |-> (32'(i_wr_rsp.tag) < ORDER_BUCKETS) && !order_idle);
  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (in_valid && !in_line.mark) |-> ((in_line.line == '0) != row_open_r));
  a_line_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (in_valid && !in_line.mark) |-> (7'(in_line.line) < 7'(i_cfg.c_lines)));
  a_drop_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (free_drop && free_stream) |-> (done_head != stream_head));
  a_start_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    start_issue |-> (busy_r[start_entry] && !(row_open_r && (cur_r == start_entry))));
  a_rd_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_rd_req_valid && !i_rd_req_ready) |=> (o_rd_req_valid && $stable(
      o_rd_req
  )));
  a_wr_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_wr_req_valid && !i_wr_req_ready) |=> (o_wr_req_valid && $stable(
      o_wr_req
  )));
  a_wr_dat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_wr_dat_valid && !i_wr_dat_ready) |=> (o_wr_dat_valid && $stable(
      o_wr_dat
  )));
`endif

endmodule
