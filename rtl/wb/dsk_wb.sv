// =============================================================================
// dsk_wb.sv : read-add-write merge of finished rows into C
// =============================================================================

module dsk_wb
  import dsk_pkg::*;
#(
  parameter int unsigned N_CLUSTERS  = 8,
  parameter int unsigned MERGE_LINES = 512
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  dsk_job_cfg_t     i_cfg,
  input  logic             i_job_start,
  input  logic             i_stop,
  input  logic             i_flush,

  // drained rows and window marks
  input  logic             i_drain_valid,
  output logic             o_drain_ready,
  input  dsk_drain_t       i_drain,

  // C reads
  output logic             o_rd_req_valid,
  input  logic             i_rd_req_ready,
  output dsk_mreq_t        o_rd_req,
  input  logic             i_rd_rsp_valid,
  input  dsk_rrsp_t        i_rd_rsp,

  // C writes
  output logic             o_wr_req_valid,
  input  logic             i_wr_req_ready,
  output dsk_mreq_t        o_wr_req,
  output logic             o_wr_dat_valid,
  input  logic             i_wr_dat_ready,
  output dsk_wdat_t        o_wr_dat,
  input  logic             i_wr_rsp_valid,
  input  dsk_wrsp_t        i_wr_rsp,

  output logic             o_job_done,
  output logic             o_perf_merge_write
);

endmodule
