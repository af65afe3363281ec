// =============================================================================
// dsk_wb.sv : read-add-write merge of finished rows into C
// =============================================================================

module dsk_wb
  import dsk_pkg::*;
#(
    parameter int unsigned N_CLUSTERS  = 8,
    parameter int unsigned MERGE_LINES = 512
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

  localparam int unsigned ENTRIES = 64;
  localparam int unsigned CL_IDX_W = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1;
  localparam int unsigned ENT_W = $clog2(ENTRIES);
  localparam int unsigned WIN_SLOTS = 4;
  localparam int unsigned WSLOT_W = $clog2(WIN_SLOTS);
  localparam int unsigned MLINE_W = $clog2(MERGE_LINES);
  localparam int unsigned MBANKS = 8;
  localparam int unsigned MBANK_W = $clog2(MBANKS);
  localparam int unsigned BANK_DEPTH = MERGE_LINES / MBANKS;
  localparam int unsigned BIDX_W = MLINE_W - MBANK_W;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STREAM_DEPTH = 8;
  localparam int unsigned STREAM_CNT_W = $clog2(STREAM_DEPTH + 1);
  localparam int unsigned DRAIN_W = $bits(dsk_drain_t);
  localparam int unsigned MREQ_W = $bits(dsk_mreq_t);
  localparam int unsigned WDAT_W = $bits(dsk_wdat_t);
  localparam int unsigned ADD_LAT = 4;

  function automatic logic [MLINE_W-1:0] base_of(input logic [ENT_W-1:0] entry,
                                                 input logic [LPR_W-1:0] lines);
    return MLINE_W'(entry * lines);
  endfunction

  function automatic logic window_le(input logic [WIN_W-1:0] a, input logic [WIN_W-1:0] b,
                                     input logic signed [WIN_W-1:0] distance);
    return $signed(a - b) <= distance;
  endfunction

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic                                       in_valid;
  logic                                       in_ready;
  logic                                       rd_req_valid;
  logic                                       wr_req_valid;
  logic                                       wr_dat_valid;
  logic                                       in_pop;
  dsk_drain_t                                 in_line;
  logic       [     DRAIN_W-1:0]              in_data;

  logic       [    CL_IDX_W-1:0]              mark_cluster;
  logic       [  N_CLUSTERS-1:0][  WIN_W-1:0] marks_r;
  logic       [  N_CLUSTERS-1:0]              final_r;
  logic                                       all_final_r;
  logic       [       WIN_W-1:0]              min_marks;
  logic       [       WIN_W-1:0]              min_marks_r;
  logic       [       WIN_W-1:0]              base_r;
  logic       [   WIN_SLOTS-1:0][  CNT_W-1:0] win_cnt_r;
  logic       [   WIN_SLOTS-1:0]              win_inc;
  logic       [   WIN_SLOTS-1:0]              win_dec_rsp;
  logic       [   WIN_SLOTS-1:0]              win_dec_drop;
  logic                                       base_step;
  logic                                       done_r;
  logic                                       job_done_r;
  logic                                       merge_write_r;

  logic       [     ENTRIES-1:0]              busy_r;
  logic       [     ENTRIES-1:0]              usable_r;
  logic       [     ENTRIES-1:0]              poison_r;
  logic       [     ENTRIES-1:0]              addr_ok_r;
  logic       [     ENTRIES-1:0][  WIN_W-1:0] win_r;
  logic       [     ENTRIES-1:0][ ADDR_W-1:0] addr_r;
  logic                                       alloc_any;
  logic       [       ENT_W-1:0]              alloc_idx;
  logic                                       free_stream;
  logic                                       free_drop;

  logic                                       row_open_r;
  logic       [       ENT_W-1:0]              cur_r;
  logic       [       ENT_W-1:0]              fill_entry;
  logic       [     MLINE_W-1:0]              fill_line;
  logic                                       fill_start;
  logic                                       fill_ok;
  logic                                       fill_write;
  logic                                       fill_done;

  logic                                       addr_valid;
  logic       [       ENT_W-1:0]              addr_entry;
  logic       [      ADDR_W-1:0]              addr_value;

  logic       [   WIN_SLOTS-1:0]              pend_valid;
  logic       [   WIN_SLOTS-1:0][    ENT_W:0] pend_count;
  logic       [   WIN_SLOTS-1:0]              pend_push_ready;
  logic       [   WIN_SLOTS-1:0][  ENT_W-1:0] pend_head;
  logic       [   WIN_SLOTS-1:0]              pend_pop;
  logic       [     WSLOT_W-1:0]              pend_old;
  logic       [     WSLOT_W-1:0]              pend_young;
  logic                                       pend_ok_old;
  logic                                       pend_ok_young;
  logic       [     WSLOT_W-1:0]              pend_sel;
  logic                                       pend_issue;
  logic       [       ENT_W-1:0]              pend_entry;
  logic       [         ENT_W:0]              done_count;
  logic                                       rd_skid_ready;
  dsk_mreq_t                                  rd_req;
  logic       [      MREQ_W-1:0]              rd_req_data;

  logic       [       ENT_W-1:0]              rsp_entry;
  logic       [     MLINE_W-1:0]              rsp_line;
  logic       [       ADD_LAT:1]              p_valid_r;
  logic       [       ADD_LAT:1][MLINE_W-1:0] p_line_r;
  logic       [       ADD_LAT:1][  ENT_W-1:0] p_entry_r;
  logic       [       ADD_LAT:1]              p_last_r;
  logic       [      LINE_W-1:0]              p1_cdata_r;
  logic       [      LINE_W-1:0]              add_sum;
  logic       [      LINE_W-1:0]              partial;

  logic                                       done_valid;
  logic       [       ENT_W-1:0]              done_head;
  logic                                       done_pop;
  logic                                       done_push_ready;
  logic                                       wr_skid_ready;
  dsk_mreq_t                                  wr_req;
  logic       [      MREQ_W-1:0]              wr_req_data;
  logic                                       wr_issue;

  logic                                       stream_valid;
  logic       [       ENT_W-1:0]              stream_head;
  logic                                       stream_push_ready;
  logic       [STREAM_CNT_W-1:0]              stream_count;
  logic       [       LPR_W-1:0]              beat_r;
  logic       [     MLINE_W-1:0]              stream_line;
  logic                                       stream_last;
  logic                                       stream_room;
  logic                                       stream_read;
  logic                                       q1_valid_r;
  logic       [     MBANK_W-1:0]              q1_bank_r;
  logic                                       q1_last_r;
  logic       [      STRB_W-1:0]              q1_strb_r;
  logic       [      STRB_W-1:0]              last_strb;
  dsk_wdat_t                                  out_push;
  logic                                       out_push_ready;
  logic       [   OUT_CNT_W-1:0]              out_count;
  logic       [      WDAT_W-1:0]              out_data;

  logic       [      MBANKS-1:0]              ram_re;
  logic       [      MBANKS-1:0][ BIDX_W-1:0] ram_raddr;
  logic       [      MBANKS-1:0][ LINE_W-1:0] ram_rdata;
  logic       [      MBANKS-1:0]              ram_we;
  logic       [      MBANKS-1:0][ BIDX_W-1:0] ram_waddr;
  logic       [      MBANKS-1:0][ LINE_W-1:0] ram_wdata;

  logic                                       job_clear;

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
  // Window marks and per-window merge counts
  // ---------------------------------------------------------------------------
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

  always_ff @(posedge i_clk) begin
    if (job_clear) begin
      marks_r     <= '0;
      final_r     <= '0;
      all_final_r <= 1'b0;
      min_marks_r <= '0;
    end else begin
      min_marks_r <= min_marks;
      all_final_r <= &final_r;
      if (in_valid && in_line.mark) begin
        marks_r[mark_cluster] <= marks_r[mark_cluster] + WIN_W'(1);
        final_r[mark_cluster] <= in_line.last;
      end
    end
  end

  // A window is complete once every cluster has passed its mark and every
  // merge of it has its write response.
  assign base_step = window_le(
      base_r, min_marks_r, -WIN_W'(1)
  ) && (win_cnt_r[WSLOT_W'(base_r)] == '0);

  always_comb begin
    win_inc      = '0;
    win_dec_rsp  = '0;
    win_dec_drop = '0;
    if (fill_start) begin
      win_inc[WSLOT_W'(in_line.window)] = 1'b1;
    end
    if (i_wr_rsp_valid) begin
      win_dec_rsp[WSLOT_W'(i_wr_rsp.tag)] = 1'b1;
    end
    if (free_drop) begin
      win_dec_drop[WSLOT_W'(win_r[done_head])] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_clear) begin
      base_r    <= '0;
      win_cnt_r <= '0;
      done_r    <= 1'b0;
    end else begin
      if (base_step) begin
        base_r <= base_r + WIN_W'(1);
      end
      for (int s = 0; s < WIN_SLOTS; s++) begin
        win_cnt_r[s] <= win_cnt_r[s] + CNT_W'(win_inc[s]) - CNT_W'(win_dec_rsp[s])
                        - CNT_W'(win_dec_drop[s]);
      end
      if (job_done_r) begin
        done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_clear) begin
      job_done_r    <= 1'b0;
      merge_write_r <= 1'b0;
    end else begin
      job_done_r    <= all_final_r && (base_r == min_marks_r) && !done_r && !job_done_r;
      merge_write_r <= i_wr_rsp_valid;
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

  always_ff @(posedge i_clk) begin
    if (fill_start) begin
      win_r[alloc_idx] <= in_line.window;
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
      fill_ok = alloc_any && !row_open_r && window_le(in_line.window, min_marks_r, WIN_W'(1)) &&
          window_le(in_line.window, base_r, WIN_W'(WIN_SLOTS - 1));
    end
    if (p_valid_r[ADD_LAT] && (p_line_r[ADD_LAT][MBANK_W-1:0] == fill_line[MBANK_W-1:0])) begin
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

  always_ff @(posedge i_clk) begin
    if (addr_valid) begin
      addr_r[addr_entry] <= addr_value;
    end
  end

  // ---------------------------------------------------------------------------
  // C reads
  // ---------------------------------------------------------------------------
  // One queue per window slot, so rows of window w - 1 pass rows of
  // window w that still wait for window w - 2.
  for (genvar q = 0; q < WIN_SLOTS; q++) begin : g_pend
    dsk_fifo #(
        .WIDTH(ENT_W),
        .DEPTH(ENTRIES)
    ) u_pend (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_flush),
        .i_push_valid(fill_done && (WSLOT_W'(in_line.window) == WSLOT_W'(q))),
        .o_push_ready(pend_push_ready[q]),
        .i_push_data (fill_entry),
        .o_pop_valid (pend_valid[q]),
        .i_pop_ready (pend_pop[q]),
        .o_pop_data  (pend_head[q]),
        .o_count     (pend_count[q])
    );
  end

  // A row of window w starts once windows up to w - 2 are complete, so only
  // the slots of windows base and base + 1 are read, the older first.
  assign pend_old = WSLOT_W'(base_r);
  assign pend_young = WSLOT_W'(base_r + WIN_W'(1));
  assign pend_ok_old = pend_valid[pend_old] && addr_ok_r[pend_head[pend_old]];
  assign pend_ok_young = pend_valid[pend_young] && addr_ok_r[pend_head[pend_young]];
  assign pend_sel = pend_ok_old ? pend_old : pend_young;
  assign pend_issue = (pend_ok_old || pend_ok_young) && !i_stop && rd_skid_ready;
  assign pend_entry = pend_head[pend_sel];

  always_comb begin
    pend_pop = '0;
    if (pend_issue) begin
      pend_pop[pend_sel] = 1'b1;
    end
  end

  always_comb begin
    rd_req      = '0;
    rd_req.addr = addr_r[pend_entry];
    rd_req.len  = LEN_W'(i_cfg.c_lines - LPR_W'(1));
    rd_req.tag  = TAG_W'(pend_entry);
  end

  dsk_skid #(
      .WIDTH(MREQ_W)
  ) u_rd_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(pend_issue),
      .o_ready(rd_skid_ready),
      .i_data (rd_req),
      .o_valid(rd_req_valid),
      .i_ready(i_rd_req_ready),
      .o_data (rd_req_data)
  );

  assign o_rd_req       = dsk_mreq_t'(rd_req_data);
  assign o_rd_req_valid = i_rst_n && rd_req_valid;

  // ---------------------------------------------------------------------------
  // Add pipeline
  // ---------------------------------------------------------------------------
  assign rsp_entry      = ENT_W'(i_rd_rsp.tag);
  assign rsp_line       = base_of(rsp_entry, i_cfg.c_lines) + MLINE_W'(i_rd_rsp.beat);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p_valid_r <= '0;
      poison_r  <= '0;
    end else begin
      p_valid_r <= {p_valid_r[ADD_LAT-1:1], i_rd_rsp_valid};
      if (fill_start) begin
        poison_r[alloc_idx] <= 1'b0;
      end
      if (i_rd_rsp_valid && i_rd_rsp.err) begin
        poison_r[rsp_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    p_line_r  <= {p_line_r[ADD_LAT-1:1], rsp_line};
    p_entry_r <= {p_entry_r[ADD_LAT-1:1], rsp_entry};
    p_last_r  <= {p_last_r[ADD_LAT-1:1], i_rd_rsp.last};
    if (i_rd_rsp_valid) begin
      p1_cdata_r <= i_rd_rsp.data;
    end
  end

  assign partial = ram_rdata[p_line_r[1][MBANK_W-1:0]];

  for (genvar w = 0; w < LANES; w++) begin : g_lane
    dsk_wb_fadd u_fadd (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_int(i_cfg.fmt == FMT_INT8),
        .i_a  (p1_cdata_r[w*WORD_W+:WORD_W]),
        .i_b  (partial[w*WORD_W+:WORD_W]),
        .o_sum(add_sum[w*WORD_W+:WORD_W])
    );
  end

  // ---------------------------------------------------------------------------
  // Merge buffer, banked by line
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < MBANKS; b++) begin
      ram_re[b]    = 1'b0;
      ram_raddr[b] = '0;
      ram_we[b]    = 1'b0;
      ram_waddr[b] = '0;
      ram_wdata[b] = '0;
      if (i_rd_rsp_valid && (rsp_line[MBANK_W-1:0] == MBANK_W'(b))) begin
        ram_re[b]    = 1'b1;
        ram_raddr[b] = rsp_line[MLINE_W-1:MBANK_W];
      end else if (stream_read && (stream_line[MBANK_W-1:0] == MBANK_W'(b))) begin
        ram_re[b]    = 1'b1;
        ram_raddr[b] = stream_line[MLINE_W-1:MBANK_W];
      end
      if (p_valid_r[ADD_LAT] && (p_line_r[ADD_LAT][MBANK_W-1:0] == MBANK_W'(b))) begin
        ram_we[b]    = 1'b1;
        ram_waddr[b] = p_line_r[ADD_LAT][MLINE_W-1:MBANK_W];
        ram_wdata[b] = add_sum;
      end else if (fill_write && (fill_line[MBANK_W-1:0] == MBANK_W'(b))) begin
        ram_we[b]    = 1'b1;
        ram_waddr[b] = fill_line[MLINE_W-1:MBANK_W];
        ram_wdata[b] = in_line.data;
      end
    end
  end

  for (genvar b = 0; b < MBANKS; b++) begin : g_bank
    dsk_ram_1r1w #(
        .WIDTH(LINE_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (ram_re[b]),
        .i_raddr(ram_raddr[b]),
        .o_rdata(ram_rdata[b]),
        .i_we   (ram_we[b]),
        .i_waddr(ram_waddr[b]),
        .i_wdata(ram_wdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // C writes
  // ---------------------------------------------------------------------------
  dsk_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(ENTRIES)
  ) u_done (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(p_valid_r[ADD_LAT] && p_last_r[ADD_LAT]),
      .o_push_ready(done_push_ready),
      .i_push_data (p_entry_r[ADD_LAT]),
      .o_pop_valid (done_valid),
      .i_pop_ready (done_pop),
      .o_pop_data  (done_head),
      .o_count     (done_count)
  );

  // A row with a read error is dropped: the job is failing and its sum is
  // not written back.
  assign free_drop = done_valid && poison_r[done_head];
  assign wr_issue  = done_valid && !poison_r[done_head] && !i_stop && wr_skid_ready
                     && stream_push_ready;
  assign done_pop = free_drop || wr_issue;

  always_comb begin
    wr_req      = '0;
    wr_req.addr = addr_r[done_head];
    wr_req.len  = LEN_W'(i_cfg.c_lines - LPR_W'(1));
    wr_req.tag  = TAG_W'(WSLOT_W'(win_r[done_head]));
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

  dsk_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(STREAM_DEPTH)
  ) u_stream (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(wr_issue),
      .o_push_ready(stream_push_ready),
      .i_push_data (done_head),
      .o_pop_valid (stream_valid),
      .i_pop_ready (free_stream),
      .o_pop_data  (stream_head),
      .o_count     (stream_count)
  );

  // write data, response reads take the bank first
  assign stream_line = base_of(stream_head, i_cfg.c_lines) + MLINE_W'(beat_r);
  assign stream_last = (beat_r == i_cfg.c_lines - LPR_W'(1));
  assign stream_room = (OUT_CNT_W'(out_count) + OUT_CNT_W'(q1_valid_r)) < OUT_CNT_W'(OUT_DEPTH);
  assign stream_read = stream_valid && stream_room
                       && !(i_rd_rsp_valid && (rsp_line[MBANK_W-1:0] == stream_line[MBANK_W-1:0]));
  assign free_stream = stream_read && stream_last;

  always_comb begin
    last_strb = '0;
    for (int w = 0; w < LANES; w++) begin
      if ((i_cfg.k[3:0] == 4'd0) || (w < int'(i_cfg.k[3:0]))) begin
        last_strb[w*4+:4] = 4'hF;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      beat_r     <= '0;
      q1_valid_r <= 1'b0;
    end else begin
      q1_valid_r <= stream_read;
      if (stream_read) begin
        beat_r <= stream_last ? '0 : beat_r + LPR_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stream_read) begin
      q1_bank_r <= stream_line[MBANK_W-1:0];
      q1_last_r <= stream_last;
      q1_strb_r <= stream_last ? last_strb : '1;
    end
  end

  always_comb begin
    out_push      = '0;
    out_push.data = ram_rdata[q1_bank_r];
    out_push.strb = q1_strb_r;
    out_push.last = q1_last_r;
  end

  dsk_fifo #(
      .WIDTH(WDAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(q1_valid_r),
      .o_push_ready(out_push_ready),
      .i_push_data (out_push),
      .o_pop_valid (wr_dat_valid),
      .i_pop_ready (i_wr_dat_ready),
      .o_pop_data  (out_data),
      .o_count     (out_count)
  );

  assign o_wr_dat       = dsk_wdat_t'(out_data);
  assign o_wr_dat_valid = i_rst_n && wr_dat_valid;

`ifndef SYNTHESIS
  initial begin
    assert (MERGE_LINES == (1 << MLINE_W))
    else $error("dsk_wb merge lines must be a power of two");
  end
  a_rsp_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_rd_rsp_valid |-> (busy_r[rsp_entry] && (32'(i_rd_rsp.tag) < ENTRIES)));
  a_rsp_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_rd_rsp_valid |-> (7'(i_rd_rsp.beat) < 7'(i_cfg.c_lines)));
  a_wr_rsp_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_wr_rsp_valid |-> (win_cnt_r[WSLOT_W'(i_wr_rsp.tag)] != '0));
  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (in_valid && !in_line.mark) |-> ((in_line.line == '0) != row_open_r));
  a_line_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (in_valid && !in_line.mark) |-> (7'(in_line.line) < 7'(i_cfg.c_lines)));
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (!fill_done || (&pend_push_ready)) && (!(p_valid_r[ADD_LAT] && p_last_r[ADD_LAT])
                                        || done_push_ready));
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    q1_valid_r |-> out_push_ready);
  a_drop_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (free_drop && free_stream) |-> (done_head != stream_head));
  a_entry_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (32'(pend_count[WSLOT_W'(base_r)]) <= ENTRIES) && (32'(done_count) <= ENTRIES));
  a_pend_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) pend_issue |-> window_le(
      win_r[pend_entry], base_r, WIN_W'(1)
  ));
  a_stream_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    32'(stream_count) <= STREAM_DEPTH);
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
