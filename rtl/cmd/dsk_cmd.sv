// =============================================================================
// dsk_cmd.sv : CSR slave, descriptor ring and job control
// =============================================================================

module dsk_cmd
  import dsk_pkg::*;
#(
  parameter int unsigned N_CLUSTERS = 8,
  parameter int unsigned WINDOW_NNZ = 2048,
  parameter int unsigned RC_LINES   = 4096,
  parameter int unsigned ACC_LINES  = 512
) (
  input  logic            i_clk,
  input  logic            i_rst_n,

  // AXI4-Lite CSR slave
  input  logic            i_csr_awvalid,
  output logic            o_csr_awready,
  input  logic [11:0]     i_csr_awaddr,
  input  logic            i_csr_wvalid,
  output logic            o_csr_wready,
  input  logic [31:0]     i_csr_wdata,
  input  logic [3:0]      i_csr_wstrb,
  output logic            o_csr_bvalid,
  input  logic            i_csr_bready,
  output logic [1:0]      o_csr_bresp,
  input  logic            i_csr_arvalid,
  output logic            o_csr_arready,
  input  logic [11:0]     i_csr_araddr,
  output logic            o_csr_rvalid,
  input  logic            i_csr_rready,
  output logic [31:0]     o_csr_rdata,
  output logic [1:0]      o_csr_rresp,

  // descriptor reads
  output logic            o_desc_req_valid,
  input  logic            i_desc_req_ready,
  output dsk_mreq_t       o_desc_req,
  input  logic            i_desc_rsp_valid,
  input  dsk_rrsp_t       i_desc_rsp,

  // status writes
  output logic            o_stat_req_valid,
  input  logic            i_stat_req_ready,
  output dsk_mreq_t       o_stat_req,
  output logic            o_stat_dat_valid,
  input  logic            i_stat_dat_ready,
  output dsk_wdat_t       o_stat_dat,
  input  logic            i_stat_rsp_valid,
  input  dsk_wrsp_t       i_stat_rsp,

  // job control
  output dsk_job_cfg_t    o_cfg,
  output logic            o_job_start,
  output logic            o_job_active,
  output logic [GEN_W-1:0] o_job_gen,
  output logic            o_stop,
  output logic            o_flush,
  input  logic            i_init_done,
  input  logic            i_job_done,
  input  logic            i_axi_idle,

  // errors
  input  logic            i_coord_err_valid,
  input  logic [2:0]      i_coord_err_mode,
  input  logic [NNZ_W-1:0] i_coord_err_nnz,
  input  logic            i_axi_err_valid,
  input  dsk_axi_err_t    i_axi_err,

  // partition registers and counters
  output dsk_part_regs_t  o_part_regs,
  input  dsk_perf_t       i_perf,

  output logic            o_irq
);

endmodule
