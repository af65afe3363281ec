// =============================================================================
// dsk_axi.sv : AXI4 master with stream arbitration and ID pool
// =============================================================================

module dsk_axi
  import dsk_pkg::*;
#(
    parameter int unsigned N_IDS       = 64,
    parameter int unsigned ROW_MIN_IDS = 32
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_stop,
    input  logic i_flush,
    output logic o_idle,

    // read clients
    input  logic      [N_RD_STREAMS-1:0] i_rd_req_valid,
    output logic      [N_RD_STREAMS-1:0] o_rd_req_ready,
    input  dsk_mreq_t [N_RD_STREAMS-1:0] i_rd_req,
    output logic      [N_RD_STREAMS-1:0] o_rd_rsp_valid,
    output dsk_rrsp_t                    o_rd_rsp,

    // write clients
    input  logic      [N_WR_STREAMS-1:0] i_wr_req_valid,
    output logic      [N_WR_STREAMS-1:0] o_wr_req_ready,
    input  dsk_mreq_t [N_WR_STREAMS-1:0] i_wr_req,
    input  logic      [N_WR_STREAMS-1:0] i_wr_dat_valid,
    output logic      [N_WR_STREAMS-1:0] o_wr_dat_ready,
    input  dsk_wdat_t [N_WR_STREAMS-1:0] i_wr_dat,
    output logic      [N_WR_STREAMS-1:0] o_wr_rsp_valid,
    output dsk_wrsp_t                    o_wr_rsp,

    output logic         o_err_valid,
    output dsk_axi_err_t o_err,

    // AXI4 master
    output logic                o_mem_awvalid,
    input  logic                i_mem_awready,
    output logic [AXI_ID_W-1:0] o_mem_awid,
    output logic [  ADDR_W-1:0] o_mem_awaddr,
    output logic [         7:0] o_mem_awlen,
    output logic [         2:0] o_mem_awsize,
    output logic [         1:0] o_mem_awburst,
    output logic                o_mem_wvalid,
    input  logic                i_mem_wready,
    output logic [  LINE_W-1:0] o_mem_wdata,
    output logic [  STRB_W-1:0] o_mem_wstrb,
    output logic                o_mem_wlast,
    input  logic                i_mem_bvalid,
    output logic                o_mem_bready,
    input  logic [AXI_ID_W-1:0] i_mem_bid,
    input  logic [         1:0] i_mem_bresp,
    output logic                o_mem_arvalid,
    input  logic                i_mem_arready,
    output logic [AXI_ID_W-1:0] o_mem_arid,
    output logic [  ADDR_W-1:0] o_mem_araddr,
    output logic [         7:0] o_mem_arlen,
    output logic [         2:0] o_mem_arsize,
    output logic [         1:0] o_mem_arburst,
    input  logic                i_mem_rvalid,
    output logic                o_mem_rready,
    input  logic [AXI_ID_W-1:0] i_mem_rid,
    input  logic [  LINE_W-1:0] i_mem_rdata,
    input  logic [         1:0] i_mem_rresp,
    input  logic                i_mem_rlast
);

  localparam logic [2:0] SIZE_64B = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic              rd_err_valid;
  logic [       1:0] rd_err_stream;
  logic [       1:0] rd_err_resp;
  logic [ADDR_W-1:0] rd_err_addr;
  logic              rd_outstanding;
  logic              rd_pending;
  logic [ LEN_W-1:0] arlen;

  logic              wr_err_valid;
  logic [       1:0] wr_err_stream;
  logic [       1:0] wr_err_resp;
  logic [ADDR_W-1:0] wr_err_addr;
  logic              wr_outstanding;
  logic              wr_pending;
  logic [ LEN_W-1:0] awlen;

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  dsk_axi_rd #(
      .N_IDS      (N_IDS),
      .ROW_MIN_IDS(ROW_MIN_IDS)
  ) u_rd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stop       (i_stop),
      .i_flush      (i_flush),
      .i_req_valid  (i_rd_req_valid),
      .o_req_ready  (o_rd_req_ready),
      .i_req        (i_rd_req),
      .o_rsp_valid  (o_rd_rsp_valid),
      .o_rsp        (o_rd_rsp),
      .o_err_valid  (rd_err_valid),
      .o_err_stream (rd_err_stream),
      .o_err_resp   (rd_err_resp),
      .o_err_addr   (rd_err_addr),
      .o_outstanding(rd_outstanding),
      .o_pending    (rd_pending),
      .o_arvalid    (o_mem_arvalid),
      .i_arready    (i_mem_arready),
      .o_arid       (o_mem_arid),
      .o_araddr     (o_mem_araddr),
      .o_arlen      (arlen),
      .i_rvalid     (i_mem_rvalid),
      .o_rready     (o_mem_rready),
      .i_rid        (i_mem_rid),
      .i_rdata      (i_mem_rdata),
      .i_rresp      (i_mem_rresp),
      .i_rlast      (i_mem_rlast)
  );

  assign o_mem_arlen   = 8'(arlen);
  assign o_mem_arsize  = SIZE_64B;
  assign o_mem_arburst = BURST_INCR;

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  dsk_axi_wr u_wr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stop       (i_stop),
      .i_flush      (i_flush),
      .i_req_valid  (i_wr_req_valid),
      .o_req_ready  (o_wr_req_ready),
      .i_req        (i_wr_req),
      .i_dat_valid  (i_wr_dat_valid),
      .o_dat_ready  (o_wr_dat_ready),
      .i_dat        (i_wr_dat),
      .o_rsp_valid  (o_wr_rsp_valid),
      .o_rsp        (o_wr_rsp),
      .o_err_valid  (wr_err_valid),
      .o_err_stream (wr_err_stream),
      .o_err_resp   (wr_err_resp),
      .o_err_addr   (wr_err_addr),
      .o_outstanding(wr_outstanding),
      .o_pending    (wr_pending),
      .o_awvalid    (o_mem_awvalid),
      .i_awready    (i_mem_awready),
      .o_awid       (o_mem_awid),
      .o_awaddr     (o_mem_awaddr),
      .o_awlen      (awlen),
      .o_wvalid     (o_mem_wvalid),
      .i_wready     (i_mem_wready),
      .o_wdata      (o_mem_wdata),
      .o_wstrb      (o_mem_wstrb),
      .o_wlast      (o_mem_wlast),
      .i_bvalid     (i_mem_bvalid),
      .o_bready     (o_mem_bready),
      .i_bid        (i_mem_bid),
      .i_bresp      (i_mem_bresp)
  );

  assign o_mem_awlen   = 8'(awlen);
  assign o_mem_awsize  = SIZE_64B;
  assign o_mem_awburst = BURST_INCR;

  // ---------------------------------------------------------------------------
  // Error report, once until the next flush
  // ---------------------------------------------------------------------------
  logic         err_sent_r;
  logic         err_valid_r;
  dsk_axi_err_t err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      err_sent_r  <= 1'b0;
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= !err_sent_r && (rd_err_valid || wr_err_valid);
      if (rd_err_valid || wr_err_valid) begin
        err_sent_r <= 1'b1;
      end
    end
  end

  // reads win a tie
  always_ff @(posedge i_clk) begin
    if (rd_err_valid) begin
      err_r.write  <= 1'b0;
      err_r.stream <= rd_err_stream;
      err_r.resp   <= rd_err_resp;
      err_r.addr   <= rd_err_addr;
    end else begin
      err_r.write  <= 1'b1;
      err_r.stream <= wr_err_stream;
      err_r.resp   <= wr_err_resp;
      err_r.addr   <= wr_err_addr;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  // Under stop, requests and write data that can no longer issue do not hold
  // idle low, because only the flush that follows idle removes them.
  logic idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= !rd_outstanding && !wr_outstanding && (i_stop || (!rd_pending && !wr_pending));
    end
  end

  assign o_idle = idle_r;

`ifndef SYNTHESIS
  a_flush_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flush |-> (!rd_outstanding && !wr_outstanding));
  a_err_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) err_valid_r |=> !err_valid_r);
  a_ar_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_arvalid |-> !$isunknown(
      {o_mem_arid, o_mem_araddr, o_mem_arlen}
  ));
  a_aw_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_awvalid |-> !$isunknown(
      {o_mem_awid, o_mem_awaddr, o_mem_awlen}
  ));
  a_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_arvalid |-> ({1'b0, o_mem_araddr[11:6]} + 7'(o_mem_arlen)) < 7'd64);
  a_page_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_awvalid |-> ({1'b0, o_mem_awaddr[11:6]} + 7'(o_mem_awlen)) < 7'd64);
`endif

endmodule
