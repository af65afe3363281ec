// =============================================================================
// fv_axi.sv : dsk_axi master handshake proof harness
// =============================================================================

module fv_axi
  import dsk_pkg::*;
#(
    parameter int unsigned N_IDS       = 8,
    parameter int unsigned ROW_MIN_IDS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // free client stimulus
    input logic      [N_RD_STREAMS-1:0] i_rd_req_valid,
    input dsk_mreq_t [N_RD_STREAMS-1:0] i_rd_req,
    input logic      [N_WR_STREAMS-1:0] i_wr_req_valid,
    input dsk_mreq_t [N_WR_STREAMS-1:0] i_wr_req,
    input logic      [N_WR_STREAMS-1:0] i_wr_dat_valid,
    input dsk_wdat_t [N_WR_STREAMS-1:0] i_wr_dat,

    // free memory stimulus
    input logic                i_mem_awready,
    input logic                i_mem_wready,
    input logic                i_mem_bvalid,
    input logic [AXI_ID_W-1:0] i_mem_bid,
    input logic [         1:0] i_mem_bresp,
    input logic                i_mem_arready,
    input logic                i_mem_rvalid,
    input logic [AXI_ID_W-1:0] i_mem_rid,
    input logic [  LINE_W-1:0] i_mem_rdata,
    input logic [         1:0] i_mem_rresp,
    input logic                i_mem_rlast
);

  localparam int unsigned AW_DEPTH = 4;
  localparam int unsigned AW_PTR_W = $clog2(AW_DEPTH);
  localparam int unsigned REQ_DEPTH = 2;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic         [N_RD_STREAMS-1:0] rd_req_ready;
  logic         [N_RD_STREAMS-1:0] rd_rsp_valid;
  dsk_rrsp_t                       rd_rsp;
  logic         [N_WR_STREAMS-1:0] wr_req_ready;
  logic         [N_WR_STREAMS-1:0] wr_dat_ready;
  logic         [N_WR_STREAMS-1:0] wr_rsp_valid;
  dsk_wrsp_t                       wr_rsp;
  logic                            idle;
  logic                            err_valid;
  dsk_axi_err_t                    err;

  logic                            awvalid;
  logic         [    AXI_ID_W-1:0] awid;
  logic         [      ADDR_W-1:0] awaddr;
  logic         [             7:0] awlen;
  logic         [             2:0] awsize;
  logic         [             1:0] awburst;
  logic                            wvalid;
  logic         [      LINE_W-1:0] wdata;
  logic         [      STRB_W-1:0] wstrb;
  logic                            wlast;
  logic                            bready;
  logic                            arvalid;
  logic         [    AXI_ID_W-1:0] arid;
  logic         [      ADDR_W-1:0] araddr;
  logic         [             7:0] arlen;
  logic         [             2:0] arsize;
  logic         [             1:0] arburst;
  logic                            rready;

  dsk_axi #(
      .N_IDS      (N_IDS),
      .ROW_MIN_IDS(ROW_MIN_IDS)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stop        (1'b0),
      .i_flush       (1'b0),
      .o_idle        (idle),
      .i_rd_req_valid(i_rd_req_valid),
      .o_rd_req_ready(rd_req_ready),
      .i_rd_req      (i_rd_req),
      .o_rd_rsp_valid(rd_rsp_valid),
      .o_rd_rsp      (rd_rsp),
      .i_wr_req_valid(i_wr_req_valid),
      .o_wr_req_ready(wr_req_ready),
      .i_wr_req      (i_wr_req),
      .i_wr_dat_valid(i_wr_dat_valid),
      .o_wr_dat_ready(wr_dat_ready),
      .i_wr_dat      (i_wr_dat),
      .o_wr_rsp_valid(wr_rsp_valid),
      .o_wr_rsp      (wr_rsp),
      .o_err_valid   (err_valid),
      .o_err         (err),
      .o_mem_awvalid (awvalid),
      .i_mem_awready (i_mem_awready),
      .o_mem_awid    (awid),
      .o_mem_awaddr  (awaddr),
      .o_mem_awlen   (awlen),
      .o_mem_awsize  (awsize),
      .o_mem_awburst (awburst),
      .o_mem_wvalid  (wvalid),
      .i_mem_wready  (i_mem_wready),
      .o_mem_wdata   (wdata),
      .o_mem_wstrb   (wstrb),
      .o_mem_wlast   (wlast),
      .i_mem_bvalid  (i_mem_bvalid),
      .o_mem_bready  (bready),
      .i_mem_bid     (i_mem_bid),
      .i_mem_bresp   (i_mem_bresp),
      .o_mem_arvalid (arvalid),
      .i_mem_arready (i_mem_arready),
      .o_mem_arid    (arid),
      .o_mem_araddr  (araddr),
      .o_mem_arlen   (arlen),
      .o_mem_arsize  (arsize),
      .o_mem_arburst (arburst),
      .i_mem_rvalid  (i_mem_rvalid),
      .o_mem_rready  (rready),
      .i_mem_rid     (i_mem_rid),
      .i_mem_rdata   (i_mem_rdata),
      .i_mem_rresp   (i_mem_rresp),
      .i_mem_rlast   (i_mem_rlast)
  );

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  logic                    ar_fire;
  logic                    aw_fire;
  logic                    w_fire;
  logic                    r_fire;
  logic                    b_fire;
  logic [N_WR_STREAMS-1:0] wreq_fire;
  logic [N_WR_STREAMS-1:0] wdat_fire;

  assign ar_fire   = arvalid && i_mem_arready;
  assign aw_fire   = awvalid && i_mem_awready;
  assign w_fire    = wvalid && i_mem_wready;
  assign r_fire    = i_mem_rvalid && rready;
  assign b_fire    = i_mem_bvalid && bready;
  assign wreq_fire = i_wr_req_valid & wr_req_ready;
  assign wdat_fire = i_wr_dat_valid & wr_dat_ready;

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  logic                                                      started_r = 1'b0;

  // held payloads
  logic                                                      ar_wait_r;
  logic                                                      aw_wait_r;
  logic                                                      w_wait_r;
  logic      [AXI_ID_W+ADDR_W+8+3+2-1:0]                     ar_prev_r;
  logic      [AXI_ID_W+ADDR_W+8+3+2-1:0]                     aw_prev_r;
  logic      [          LINE_W+STRB_W:0]                     w_prev_r;
  logic      [         N_RD_STREAMS-1:0]                     rq_wait_r;
  dsk_mreq_t [         N_RD_STREAMS-1:0]                     rq_prev_r;
  logic      [         N_WR_STREAMS-1:0]                     wq_wait_r;
  dsk_mreq_t [         N_WR_STREAMS-1:0]                     wq_prev_r;
  logic      [         N_WR_STREAMS-1:0]                     wd_wait_r;
  dsk_wdat_t [         N_WR_STREAMS-1:0]                     wd_prev_r;
  logic                                                      rv_wait_r;
  logic      [      AXI_ID_W+LINE_W+2:0]                     rv_prev_r;
  logic                                                      bv_wait_r;
  logic      [             AXI_ID_W+1:0]                     bv_prev_r;

  // read bursts per ID, beats still owed by memory
  logic      [        (1<<AXI_ID_W)-1:0][          6:0]      r_owed_r;

  // write bursts in address order, beats sent in the current one
  logic      [             AW_DEPTH-1:0][          7:0]      aw_len_r;
  logic      [             AW_DEPTH-1:0][ AXI_ID_W-1:0]      aw_id_r;
  logic      [               AW_PTR_W:0]                     aw_count_r;
  logic      [             AW_PTR_W-1:0]                     aw_head_r;
  logic      [                      7:0]                     w_beat_r;
  logic      [        (1<<AXI_ID_W)-1:0][          3:0]      b_owed_r;

  // client write bursts, beats still owed per stream
  logic      [         N_WR_STREAMS-1:0][REQ_DEPTH-1:0][6:0] cl_len_r;
  logic      [         N_WR_STREAMS-1:0][          1:0]      cl_count_r;
  logic      [         N_WR_STREAMS-1:0]                     cl_head_r;
  logic      [         N_WR_STREAMS-1:0][          6:0]      cl_beat_r;

  logic      [AXI_ID_W+ADDR_W+8+3+2-1:0]                     ar_now;
  logic      [AXI_ID_W+ADDR_W+8+3+2-1:0]                     aw_now;
  logic      [          LINE_W+STRB_W:0]                     w_now;
  logic      [      AXI_ID_W+LINE_W+2:0]                     rv_now;
  logic      [             AXI_ID_W+1:0]                     bv_now;
  logic      [             AW_PTR_W-1:0]                     aw_tail;

  assign ar_now  = {arid, araddr, arlen, arsize, arburst};
  assign aw_now  = {awid, awaddr, awlen, awsize, awburst};
  assign w_now   = {wdata, wstrb, wlast};
  assign rv_now  = {i_mem_rid, i_mem_rdata, i_mem_rresp, i_mem_rlast};
  assign bv_now  = {i_mem_bid, i_mem_bresp};
  assign aw_tail = aw_head_r + AW_PTR_W'(aw_count_r);

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    ar_prev_r <= ar_now;
    aw_prev_r <= aw_now;
    w_prev_r  <= w_now;
    rq_prev_r <= i_rd_req;
    wq_prev_r <= i_wr_req;
    wd_prev_r <= i_wr_dat;
    rv_prev_r <= rv_now;
    bv_prev_r <= bv_now;
    if (!i_rst_n) begin
      ar_wait_r  <= 1'b0;
      aw_wait_r  <= 1'b0;
      w_wait_r   <= 1'b0;
      rq_wait_r  <= '0;
      wq_wait_r  <= '0;
      wd_wait_r  <= '0;
      rv_wait_r  <= 1'b0;
      bv_wait_r  <= 1'b0;
      r_owed_r   <= '0;
      aw_count_r <= '0;
      aw_head_r  <= '0;
      w_beat_r   <= '0;
      b_owed_r   <= '0;
      cl_count_r <= '0;
      cl_head_r  <= '0;
      cl_beat_r  <= '0;
    end else begin
      ar_wait_r <= arvalid && !i_mem_arready;
      aw_wait_r <= awvalid && !i_mem_awready;
      w_wait_r  <= wvalid && !i_mem_wready;
      rq_wait_r <= i_rd_req_valid & ~rd_req_ready;
      wq_wait_r <= i_wr_req_valid & ~wr_req_ready;
      wd_wait_r <= i_wr_dat_valid & ~wr_dat_ready;
      rv_wait_r <= i_mem_rvalid && !rready;
      bv_wait_r <= i_mem_bvalid && !bready;

      // read bursts
      if (r_fire) begin
        r_owed_r[i_mem_rid] <= r_owed_r[i_mem_rid] - 7'd1;
      end
      if (ar_fire) begin
        r_owed_r[arid] <= 7'(arlen) + 7'd1;
      end

      // write bursts
      if (w_fire) begin
        w_beat_r <= wlast ? 8'd0 : (w_beat_r + 8'd1);
      end
      if (aw_fire) begin
        aw_len_r[aw_tail] <= awlen;
        aw_id_r[aw_tail]  <= awid;
      end
      aw_count_r <= aw_count_r + (AW_PTR_W + 1)'(aw_fire) - (AW_PTR_W + 1)'(w_fire && wlast);
      if (w_fire && wlast) begin
        aw_head_r <= aw_head_r + 1'b1;
      end
      for (int i = 0; i < (1 << AXI_ID_W); i++) begin
        b_owed_r[i] <= b_owed_r[i]
                       + 4'(w_fire && wlast && (aw_id_r[aw_head_r] == AXI_ID_W'(i)))
                       - 4'(b_fire && (i_mem_bid == AXI_ID_W'(i)));
      end

      // client write bursts
      for (int s = 0; s < N_WR_STREAMS; s++) begin
        if (wreq_fire[s]) begin
          cl_len_r[s][cl_head_r[s]+cl_count_r[s][0]] <= 7'(i_wr_req[s].len) + 7'd1;
        end
        if (wdat_fire[s]) begin
          cl_beat_r[s] <= i_wr_dat[s].last ? 7'd0 : (cl_beat_r[s] + 7'd1);
        end
        if (wdat_fire[s] && i_wr_dat[s].last) begin
          cl_head_r[s] <= !cl_head_r[s];
        end
        cl_count_r[s] <= cl_count_r[s] + 2'(wreq_fire[s]) - 2'(wdat_fire[s] && i_wr_dat[s].last);
      end
    end
  end

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
`ifndef FV_RESET_ANY
    if (started_r) begin
      assume (i_rst_n);
    end
`endif

    // Payload bits are narrowed to keep the solver fast. No control path
    // reads data, strobes or address bits above the page number.
    assume (i_mem_rdata == '0);
    for (int s = 0; s < N_RD_STREAMS; s++) begin
      assume (i_rd_req[s].addr[ADDR_W-1:16] == '0);
    end
    for (int s = 0; s < N_WR_STREAMS; s++) begin
      assume (i_wr_req[s].addr[ADDR_W-1:16] == '0);
      assume (i_wr_dat[s].data[LINE_W-1:8] == '0);
      assume (i_wr_dat[s].strb[STRB_W-1:8] == '0);
    end

    // The read and write sides share no control state, so each proof
    // leaves the other side idle to keep the model small.
`ifdef FV_READ
    assume (i_wr_req_valid == '0);
    assume (i_wr_dat_valid == '0);
    assume (!i_mem_bvalid);
`endif
`ifdef FV_WRITE
    assume (i_rd_req_valid == '0);
    assume (!i_mem_rvalid);
`endif

    // clients hold requests and data until taken
    for (int s = 0; s < N_RD_STREAMS; s++) begin
      if (rq_wait_r[s]) begin
        assume (i_rd_req_valid[s] && (i_rd_req[s] == rq_prev_r[s]));
      end
      assume (i_rd_req[s].addr[5:0] == 6'd0);
    end
    for (int s = 0; s < N_WR_STREAMS; s++) begin
      if (wq_wait_r[s]) begin
        assume (i_wr_req_valid[s] && (i_wr_req[s] == wq_prev_r[s]));
      end
      if (wd_wait_r[s]) begin
        assume (i_wr_dat_valid[s] && (i_wr_dat[s] == wd_prev_r[s]));
      end
      assume (i_wr_req[s].addr[5:0] == 6'd0);
      // a client sends the beats of the requests it has made, in order
      assume (!i_wr_req_valid[s] || (cl_count_r[s] < 2'(REQ_DEPTH)) || wq_wait_r[s]);
      assume (!i_wr_dat_valid[s] || (cl_count_r[s] != 2'd0));
      assume (!i_wr_dat_valid[s]
              || (i_wr_dat[s].last == ((cl_beat_r[s] + 7'd1) == cl_len_r[s][cl_head_r[s]])));
    end
    assume (!i_wr_req_valid[WR_STATUS] || (i_wr_req[WR_STATUS].len == '0));

    // memory holds responses until taken and answers only outstanding bursts
    if (rv_wait_r) begin
      assume (i_mem_rvalid && (rv_now == rv_prev_r));
    end
    if (bv_wait_r) begin
      assume (i_mem_bvalid && (bv_now == bv_prev_r));
    end
    assume (!i_mem_rvalid || (r_owed_r[i_mem_rid] != 7'd0));
    assume (!i_mem_rvalid || (i_mem_rlast == (r_owed_r[i_mem_rid] == 7'd1)));
    assume (!i_mem_bvalid || (b_owed_r[i_mem_bid] != 4'd0));
    assume (!i_mem_awready || (aw_count_r < (AW_PTR_W + 1)'(AW_DEPTH - 1)));
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Reset is synchronous, so outputs are defined from the first edge in reset.
  logic rst_seen_r;
  initial rst_seen_r = 1'b0;
  always_ff @(posedge i_clk) rst_seen_r <= !i_rst_n;

`ifdef FV_RESET_ANY
  // every VALID and READY output is low from the first edge in reset on
  a_reset_quiet :
  assert property (@(posedge i_clk) i_rst_n || !rst_seen_r
                   || !(arvalid || awvalid || wvalid || rready || bready));
`endif
`ifdef FV_READ
  // ARVALID held with a stable payload until ARREADY
  a_ar_hold :
  assert property (@(posedge i_clk) !(i_rst_n && ar_wait_r) || (arvalid && (ar_now == ar_prev_r)));

  // bursts stay within one 4 KiB page and 64 beats
  a_ar_page :
  assert property (@(posedge i_clk)
    !(i_rst_n && arvalid) || ((13'(araddr[11:0]) + 13'(({5'd0, arlen} + 13'd1) << 6)) <= 13'd4096));
  a_ar_len :
  assert property (@(posedge i_clk) !(i_rst_n && arvalid) || (arlen <= 8'd63));
  a_ar_size :
  assert property (@(posedge i_clk)
    !(i_rst_n && arvalid) || ((arsize == 3'd6) && (arburst == 2'b01)));

  // a read ID is not reused while its burst is outstanding
  a_ar_id_free :
  assert property (@(posedge i_clk) !(i_rst_n && arvalid) || (r_owed_r[arid] == 7'd0));
`endif
`ifdef FV_WRITE
  // AWVALID and WVALID held with a stable payload until READY
  a_aw_hold :
  assert property (@(posedge i_clk) !(i_rst_n && aw_wait_r) || (awvalid && (aw_now == aw_prev_r)));
  a_w_hold :
  assert property (@(posedge i_clk) !(i_rst_n && w_wait_r) || (wvalid && (w_now == w_prev_r)));

  // bursts stay within one 4 KiB page and 64 beats
  a_aw_page :
  assert property (@(posedge i_clk)
    !(i_rst_n && awvalid) || ((13'(awaddr[11:0]) + 13'(({5'd0, awlen} + 13'd1) << 6)) <= 13'd4096));
  a_aw_len :
  assert property (@(posedge i_clk) !(i_rst_n && awvalid) || (awlen <= 8'd63));
  a_aw_size :
  assert property (@(posedge i_clk)
    !(i_rst_n && awvalid) || ((awsize == 3'd6) && (awburst == 2'b01)));

  // write data follows its address, WLAST on the final beat only
  a_w_after_aw :
  assert property (@(posedge i_clk) !(i_rst_n && wvalid) || (aw_count_r != '0));
  a_w_last :
  assert property (@(posedge i_clk)
    !(i_rst_n && wvalid) || (wlast == (w_beat_r == aw_len_r[aw_head_r])));
`endif

`ifdef FV_REACH_READ
  // triggers of the read properties: a held request, a read issued while
  // another ID is owed beats, and a finished multi-beat burst
  c_ar_held :
  cover property (@(posedge i_clk) i_rst_n && ar_wait_r && arvalid && (arlen != 8'd0));
  c_ar_while_owed :
  cover property (@(posedge i_clk) i_rst_n && ar_fire && (r_owed_r != '0));
  c_r_last_owed :
  cover property (@(posedge i_clk) i_rst_n && r_fire && i_mem_rlast && ar_wait_r);
`elsif FV_REACH_WRITE
  // triggers of the write properties: held address and data, a data beat
  // behind an address, and the last beat of a multi-beat burst
  c_aw_held :
  cover property (@(posedge i_clk) i_rst_n && aw_wait_r && awvalid);
  c_w_held :
  cover property (@(posedge i_clk) i_rst_n && w_wait_r && wvalid);
  c_w_multi_last :
  cover property (@(posedge i_clk) i_rst_n && w_fire && wlast && (aw_len_r[aw_head_r] != 8'd0));
`elsif FV_REACH_RESET
  // a second reset cycle, the first that a_reset_quiet checks
  c_reset_held :
  cover property (@(posedge i_clk) !i_rst_n && rst_seen_r);
`else
  // reachability of a multi-beat read at a page base and of finished bursts
  c_ar_page_base :
  cover property (@(posedge i_clk)
    i_rst_n && ar_fire && (araddr[11:0] == 12'h000) && (arlen != 8'd0));
  c_r_last :
  cover property (@(posedge i_clk) i_rst_n && r_fire && i_mem_rlast);
  c_w_last :
  cover property (@(posedge i_clk) i_rst_n && w_fire && wlast && (awlen != 8'd0));
`endif
`else
  // ---------------------------------------------------------------------------
  // Concurrent form for simulation
  // ---------------------------------------------------------------------------
  sva_reset_quiet :
  assert property (@(posedge i_clk)
    (!i_rst_n && rst_seen_r) |-> !(arvalid || awvalid || wvalid || rready || bready));
  sva_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (arvalid && !i_mem_arready) |=> (arvalid && $stable(
      ar_now
  )));
  sva_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (awvalid && !i_mem_awready) |=> (awvalid && $stable(
      aw_now
  )));
  sva_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wvalid && !i_mem_wready) |=> (wvalid && $stable(
      w_now
  )));
  sva_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arvalid |-> ((13'(araddr[11:0]) + 13'(({5'd0, arlen} + 13'd1) << 6)) <= 13'd4096));
  sva_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    awvalid |-> ((13'(awaddr[11:0]) + 13'(({5'd0, awlen} + 13'd1) << 6)) <= 13'd4096));
  sva_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arvalid |-> (arlen <= 8'd63));
  sva_aw_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) awvalid |-> (awlen <= 8'd63));
  sva_ar_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arvalid |-> (r_owed_r[arid] == 7'd0));
  sva_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wvalid |-> (aw_count_r != '0));
  sva_w_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wvalid |-> (wlast == (w_beat_r == aw_len_r[aw_head_r])));
`endif

endmodule
