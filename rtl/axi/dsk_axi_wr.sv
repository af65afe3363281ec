// =============================================================================
// dsk_axi_wr.sv : write streams, burst buffering and responses
// =============================================================================

module dsk_axi_wr
  import dsk_pkg::*;
  import dsk_axi_pkg::*;
#(
    parameter int unsigned MERGE_DATA_LINES = 128,
    parameter int unsigned MERGE_OUT_BURSTS = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,
    input logic i_flush,

    // clients
    input  logic      [N_WR_STREAMS-1:0] i_req_valid,
    output logic      [N_WR_STREAMS-1:0] o_req_ready,
    input  dsk_mreq_t [N_WR_STREAMS-1:0] i_req,
    input  logic      [N_WR_STREAMS-1:0] i_dat_valid,
    output logic      [N_WR_STREAMS-1:0] o_dat_ready,
    input  dsk_wdat_t [N_WR_STREAMS-1:0] i_dat,
    output logic      [N_WR_STREAMS-1:0] o_rsp_valid,
    output dsk_wrsp_t                    o_rsp,

    // error event and state
    output logic              o_err_valid,
    output logic [       1:0] o_err_stream,
    output logic [       1:0] o_err_resp,
    output logic [ADDR_W-1:0] o_err_addr,
    output logic              o_outstanding,
    output logic              o_pending,

    // AXI write channels
    output logic                o_awvalid,
    input  logic                i_awready,
    output logic [AXI_ID_W-1:0] o_awid,
    output logic [  ADDR_W-1:0] o_awaddr,
    output logic [   LEN_W-1:0] o_awlen,
    output logic                o_wvalid,
    input  logic                i_wready,
    output logic [  LINE_W-1:0] o_wdata,
    output logic [  STRB_W-1:0] o_wstrb,
    output logic                o_wlast,
    input  logic                i_bvalid,
    output logic                o_bready,
    input  logic [AXI_ID_W-1:0] i_bid,
    input  logic [         1:0] i_bresp
);

  localparam int unsigned REQ_W = $bits(dsk_mreq_t);
  localparam int unsigned DAT_W = $bits(dsk_wdat_t);
  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned WORD_DEPTH = 8;
  localparam int unsigned BURST_W = 8;

  // The status stream writes one beat per request, so two lines hold a burst.
  localparam int unsigned STATUS_DATA_LINES = 2;
  localparam int unsigned STATUS_OUT_BURSTS = 2;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic              split;
    logic [ADDR_W-1:0] addr;
  } out_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [LEN_W-1:0]    len;
  } aw_t;

  typedef struct packed {
    logic             stream;
    logic             final_part;
    logic [LEN_W-1:0] len;
  } word_t;

  typedef struct packed {
    logic [LINE_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } w_t;

  // ---------------------------------------------------------------------------
  // Per-stream request, data and outstanding queues
  // ---------------------------------------------------------------------------
  logic      [N_WR_STREAMS-1:0]              req_pop_valid;
  dsk_mreq_t [N_WR_STREAMS-1:0]              req_pop_data;
  logic      [N_WR_STREAMS-1:0]              cur_final;
  logic      [N_WR_STREAMS-1:0]              cur_load;
  logic      [N_WR_STREAMS-1:0]              req_pop;
  logic      [N_WR_STREAMS-1:0]              req_push_ready;
  logic      [N_WR_STREAMS-1:0]              dat_push_ready;
  logic      [N_WR_STREAMS-1:0]              dat_pop_valid;
  dsk_wdat_t [N_WR_STREAMS-1:0]              dat_pop_data;
  logic      [N_WR_STREAMS-1:0]              dat_pop;
  logic      [N_WR_STREAMS-1:0]              dat_empty;
  logic      [N_WR_STREAMS-1:0]              out_push;
  logic      [N_WR_STREAMS-1:0]              out_push_ready;
  out_t                                      out_push_data;
  logic      [N_WR_STREAMS-1:0]              out_pop_valid;
  out_t      [N_WR_STREAMS-1:0]              out_pop_data;
  logic      [N_WR_STREAMS-1:0]              out_pop;
  logic      [N_WR_STREAMS-1:0][BURST_W-1:0] complete_r;

  for (genvar s = 0; s < N_WR_STREAMS; s++) begin : g_stream
    localparam int unsigned DATA_LINES = (s == WR_MERGE) ? MERGE_DATA_LINES : STATUS_DATA_LINES;
    localparam int unsigned OUT_BURSTS = (s == WR_MERGE) ? MERGE_OUT_BURSTS : STATUS_OUT_BURSTS;

    // FIFO fill levels are not needed, the ready and valid flags suffice
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ $clog2(REQ_DEPTH + 1)-1:0] req_count;
    logic [$clog2(OUT_BURSTS + 1)-1:0] out_count;
    /* verilator lint_on UNUSEDSIGNAL */

    dsk_fifo #(
        .WIDTH(REQ_W),
        .DEPTH(REQ_DEPTH)
    ) u_req (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_flush),
        .i_push_valid(i_req_valid[s]),
        .o_push_ready(req_push_ready[s]),
        .i_push_data (i_req[s]),
        .o_pop_valid (req_pop_valid[s]),
        .i_pop_ready (req_pop[s]),
        .o_pop_data  (req_pop_data[s]),
        .o_count     (req_count)
    );

    dsk_axi_wbuf #(
        .WIDTH(DAT_W),
        .DEPTH(DATA_LINES)
    ) u_dat (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_flush),
        .i_push_valid(i_dat_valid[s]),
        .o_push_ready(dat_push_ready[s]),
        .i_push_data (i_dat[s]),
        .o_pop_valid (dat_pop_valid[s]),
        .i_pop_ready (dat_pop[s]),
        .o_pop_data  (dat_pop_data[s]),
        .o_empty     (dat_empty[s])
    );

    dsk_fifo #(
        .WIDTH($bits(out_t)),
        .DEPTH(OUT_BURSTS)
    ) u_out (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (1'b0),
        .i_push_valid(out_push[s]),
        .o_push_ready(out_push_ready[s]),
        .i_push_data (out_push_data),
        .o_pop_valid (out_pop_valid[s]),
        .i_pop_ready (out_pop[s]),
        .o_pop_data  (out_pop_data[s]),
        .o_count     (out_count)
    );

    // whole bursts buffered and not yet issued
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        complete_r[s] <= '0;
      end else begin
        complete_r[s] <= complete_r[s]
                         + BURST_W'(i_dat_valid[s] && dat_push_ready[s] && i_dat[s].last)
                         - BURST_W'(cur_final[s]);
      end
    end
  end

  assign o_req_ready = req_push_ready & {N_WR_STREAMS{i_rst_n}};
  assign o_dat_ready = dat_push_ready & {N_WR_STREAMS{i_rst_n}};

  // ---------------------------------------------------------------------------
  // Address issue
  // ---------------------------------------------------------------------------
  logic           [N_WR_STREAMS-1:0] cur_valid_r;
  dsk_axi_parts_t [N_WR_STREAMS-1:0] cur_r;
  logic           [N_WR_STREAMS-1:0] cur_second_r;
  logic           [N_WR_STREAMS-1:0] eligible;
  logic                              hold;
  logic           [N_WR_STREAMS-1:0] grant;
  logic                              sel_index;
  dsk_axi_parts_t                    sel;
  logic                              sel_second;
  logic                              aw_ready;
  logic                              word_ready;
  aw_t                               aw_push;
  aw_t                               aw_out;
  word_t                             word_push;

  // stop falls in the flush cycle, which must not issue either
  assign hold = i_stop || i_flush;

  for (genvar s = 0; s < N_WR_STREAMS; s++) begin : g_elig
    // The second part of a split burst goes out even under stop, so the
    // request still receives its one response.
    assign eligible[s] = cur_valid_r[s]
                         && (cur_second_r[s]
                             || (!hold && (complete_r[s] != '0) && out_push_ready[s]));
  end

  // status writes first
  always_comb begin
    grant = '0;
    if (aw_ready && word_ready) begin
      if (eligible[WR_STATUS]) begin
        grant[WR_STATUS] = 1'b1;
      end else if (eligible[WR_MERGE]) begin
        grant[WR_MERGE] = 1'b1;
      end
    end
  end

  assign sel_index  = grant[WR_STATUS];
  assign sel        = cur_r[sel_index];
  assign sel_second = cur_second_r[sel_index];

  always_comb begin
    aw_push.id           = AXI_ID_W'(sel_index);
    aw_push.addr         = sel_second ? sel.addr1 : sel.addr0;
    aw_push.len          = sel_second ? sel.len1 : sel.len0;
    word_push.stream     = sel_index;
    word_push.final_part = sel_second || !sel.split;
    word_push.len        = aw_push.len;
    out_push_data.tag    = sel.tag;
    out_push_data.split  = sel.split;
    out_push_data.addr   = sel.addr0;
  end

  for (genvar s = 0; s < N_WR_STREAMS; s++) begin : g_cur
    assign out_push[s]  = grant[s] && !cur_second_r[s];
    assign cur_final[s] = grant[s] && (cur_second_r[s] || !cur_r[s].split);
    assign cur_load[s]  = req_pop_valid[s] && (!cur_valid_r[s] || cur_final[s]) && !hold;

    // requests that can no longer issue drain away under stop
    assign req_pop[s]   = cur_load[s] || (req_pop_valid[s] && hold);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        cur_valid_r[s]  <= 1'b0;
        cur_second_r[s] <= 1'b0;
      end else begin
        if (cur_final[s]) begin
          cur_valid_r[s]  <= 1'b0;
          cur_second_r[s] <= 1'b0;
        end else if (grant[s]) begin
          cur_second_r[s] <= 1'b1;
        end
        if (cur_load[s]) begin
          cur_valid_r[s] <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (cur_load[s]) begin
        cur_r[s] <= split_request(req_pop_data[s]);
      end
    end
  end

  dsk_skid #(
      .WIDTH($bits(aw_t))
  ) u_aw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(|grant),
      .o_ready(aw_ready),
      .i_data (aw_push),
      .o_valid(o_awvalid),
      .i_ready(i_awready),
      .o_data (aw_out)
  );

  assign o_awid   = aw_out.id;
  assign o_awaddr = aw_out.addr;
  assign o_awlen  = aw_out.len;

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  logic                               word_valid;
  word_t                              word;
  logic                               word_pop;
  // fill level not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [$clog2(WORD_DEPTH + 1)-1:0] word_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [                 LEN_W-1:0] beat_r;
  logic                               mid_r;
  logic  [$clog2(WORD_DEPTH + 1)-1:0] aw_credit_r;
  logic                               w_ready;
  logic                               w_fire;
  w_t                                 w_push;
  w_t                                 w_out;

  dsk_fifo #(
      .WIDTH($bits(word_t)),
      .DEPTH(WORD_DEPTH)
  ) u_word (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(|grant),
      .o_push_ready(word_ready),
      .i_push_data (word_push),
      .o_pop_valid (word_valid),
      .i_pop_ready (word_pop),
      .o_pop_data  (word),
      .o_count     (word_count)
  );

  // A burst's first beat waits for its address handshake on the bus.
  assign w_fire   = word_valid && dat_pop_valid[word.stream] && w_ready
                    && (mid_r || (aw_credit_r != '0));
  assign word_pop = w_fire && (beat_r == word.len);
  assign dat_pop = {N_WR_STREAMS{w_fire}} & (N_WR_STREAMS'(1) << word.stream);

  always_comb begin
    w_push.data = dat_pop_data[word.stream].data;
    w_push.strb = dat_pop_data[word.stream].strb;
    w_push.last = (beat_r == word.len);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r      <= '0;
      mid_r       <= 1'b0;
      aw_credit_r <= '0;
    end else begin
      if (w_fire) begin
        beat_r <= word_pop ? '0 : (beat_r + 1'b1);
        mid_r  <= !word_pop;
      end
      aw_credit_r <= aw_credit_r + $bits(
          aw_credit_r
      )'(o_awvalid && i_awready) - $bits(
          aw_credit_r
      )'(w_fire && !mid_r);
    end
  end

  dsk_skid #(
      .WIDTH($bits(w_t))
  ) u_w (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(w_fire),
      .o_ready(w_ready),
      .i_data (w_push),
      .o_valid(o_wvalid),
      .i_ready(i_wready),
      .o_data (w_out)
  );

  assign o_wdata = w_out.data;
  assign o_wstrb = w_out.strb;
  assign o_wlast = w_out.last;

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------

  logic                         b_valid_r;
  logic      [    AXI_ID_W-1:0] b_id_r;
  logic      [             1:0] b_resp_r;
  logic                         b_stream;
  out_t                         b_head;
  logic      [N_WR_STREAMS-1:0] seen_r;
  logic      [N_WR_STREAMS-1:0] acc_err_r;
  logic                         b_final;
  logic      [N_WR_STREAMS-1:0] rsp_valid_r;
  dsk_wrsp_t                    rsp_r;
  logic                         err_valid_r;
  logic      [             1:0] err_stream_r;
  logic      [             1:0] err_resp_r;
  logic      [      ADDR_W-1:0] err_addr_r;

  // Responses are never refused, so ready follows reset directly and is
  // already high in the first cycle after it.
  assign o_bready = i_rst_n;
  assign b_stream = b_id_r[0];
  assign b_head   = out_pop_data[b_stream];
  assign b_final  = !b_head.split || seen_r[b_stream];
  assign out_pop  = {N_WR_STREAMS{b_valid_r && b_final}} & (N_WR_STREAMS'(1) << b_stream);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r   <= 1'b0;
      seen_r      <= '0;
      acc_err_r   <= '0;
      rsp_valid_r <= '0;
      err_valid_r <= 1'b0;
    end else begin
      b_valid_r   <= i_bvalid && o_bready;
      rsp_valid_r <= out_pop;
      err_valid_r <= b_valid_r && b_resp_r[1];
      if (b_valid_r) begin
        seen_r[b_stream]    <= !b_final;
        acc_err_r[b_stream] <= !b_final && b_resp_r[1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    b_id_r       <= i_bid;
    b_resp_r     <= i_bresp;
    rsp_r.tag    <= b_head.tag;
    rsp_r.err    <= b_resp_r[1] || acc_err_r[b_stream];
    err_stream_r <= 2'(b_stream);
    err_resp_r   <= b_resp_r;
    err_addr_r   <= seen_r[b_stream] ? {b_head.addr[ADDR_W-1:12] + 1'b1, 12'h000} : b_head.addr;
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_r;
  assign o_err_valid = err_valid_r;
  assign o_err_stream = err_stream_r;
  assign o_err_resp = err_resp_r;
  assign o_err_addr = err_addr_r;

  // ---------------------------------------------------------------------------
  // State for idle
  // ---------------------------------------------------------------------------
  assign o_outstanding = (|out_pop_valid) || word_valid || o_wvalid || o_awvalid || mid_r
                         || (|(cur_valid_r & cur_second_r));
  assign o_pending = (|req_pop_valid) || (|cur_valid_r) || !(&dat_empty);

`ifndef SYNTHESIS
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_valid_r |-> ((32'(b_id_r) < N_WR_STREAMS) && out_pop_valid[b_stream]));
  a_status_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid[WR_STATUS] |-> (i_req[WR_STATUS].len == '0));
  a_beats_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_fire |-> (dat_pop_data[word.stream].last == (word_pop && word.final_part)));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wvalid && !i_wready) |=> (o_wvalid && $stable(
      w_out
  )));
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_awvalid && !i_awready) |=> (o_awvalid && $stable(
      aw_out
  )));
  a_no_issue_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (hold && (grant != '0)) |-> (cur_second_r & grant) != '0);
  a_complete_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cur_final != '0) |-> ((complete_r[0] != '0) || !cur_final[0])
                          && ((complete_r[1] != '0) || !cur_final[1]));
`endif

endmodule
