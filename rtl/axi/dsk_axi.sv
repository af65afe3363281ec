// =============================================================================
// dsk_axi.sv : AXI4 master with stream arbitration and ID pool
// =============================================================================

module dsk_axi
  import dsk_pkg::*;
#(
  parameter int unsigned N_IDS        = 64,
  parameter int unsigned ROW_MIN_IDS  = 32
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_stop,
  input  logic                          i_flush,
  output logic                          o_idle,

  // read clients
  input  logic [N_RD_STREAMS-1:0]       i_rd_req_valid,
  output logic [N_RD_STREAMS-1:0]       o_rd_req_ready,
  input  dsk_mreq_t [N_RD_STREAMS-1:0]  i_rd_req,
  output logic [N_RD_STREAMS-1:0]       o_rd_rsp_valid,
  output dsk_rrsp_t                     o_rd_rsp,

  // write clients
  input  logic [N_WR_STREAMS-1:0]       i_wr_req_valid,
  output logic [N_WR_STREAMS-1:0]       o_wr_req_ready,
  input  dsk_mreq_t [N_WR_STREAMS-1:0]  i_wr_req,
  input  logic [N_WR_STREAMS-1:0]       i_wr_dat_valid,
  output logic [N_WR_STREAMS-1:0]       o_wr_dat_ready,
  input  dsk_wdat_t [N_WR_STREAMS-1:0]  i_wr_dat,
  output logic [N_WR_STREAMS-1:0]       o_wr_rsp_valid,
  output dsk_wrsp_t                     o_wr_rsp,

  output logic                          o_err_valid,
  output dsk_axi_err_t                  o_err,

  // AXI4 master
  output logic                          o_mem_awvalid,
  input  logic                          i_mem_awready,
  output logic [AXI_ID_W-1:0]           o_mem_awid,
  output logic [ADDR_W-1:0]             o_mem_awaddr,
  output logic [7:0]                    o_mem_awlen,
  output logic [2:0]                    o_mem_awsize,
  output logic [1:0]                    o_mem_awburst,
  output logic                          o_mem_wvalid,
  input  logic                          i_mem_wready,
  output logic [LINE_W-1:0]             o_mem_wdata,
  output logic [STRB_W-1:0]             o_mem_wstrb,
  output logic                          o_mem_wlast,
  input  logic                          i_mem_bvalid,
  output logic                          o_mem_bready,
  input  logic [AXI_ID_W-1:0]           i_mem_bid,
  input  logic [1:0]                    i_mem_bresp,
  output logic                          o_mem_arvalid,
  input  logic                          i_mem_arready,
  output logic [AXI_ID_W-1:0]           o_mem_arid,
  output logic [ADDR_W-1:0]             o_mem_araddr,
  output logic [7:0]                    o_mem_arlen,
  output logic [2:0]                    o_mem_arsize,
  output logic [1:0]                    o_mem_arburst,
  input  logic                          i_mem_rvalid,
  output logic                          o_mem_rready,
  input  logic [AXI_ID_W-1:0]           i_mem_rid,
  input  logic [LINE_W-1:0]             i_mem_rdata,
  input  logic [1:0]                    i_mem_rresp,
  input  logic                          i_mem_rlast
);

endmodule
