// =============================================================================
// dsk_coord.sv : coordinate streaming, range check and key forming
// =============================================================================

module dsk_coord
  import dsk_pkg::*;
#(
  parameter int unsigned READ_AHEAD_BEATS = 256
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  dsk_job_cfg_t     i_cfg,
  input  logic             i_job_start,
  input  logic             i_stop,
  input  logic             i_flush,

  // memory reads
  output logic             o_rd_req_valid,
  input  logic             i_rd_req_ready,
  output dsk_mreq_t        o_rd_req,
  input  logic             i_rd_rsp_valid,
  input  dsk_rrsp_t        i_rd_rsp,

  // nonzero stream
  output logic             o_nz_valid,
  input  logic             i_nz_ready,
  output dsk_nz_t          o_nz,

  // index out of range
  output logic             o_err_valid,
  output logic [2:0]       o_err_mode,
  output logic [NNZ_W-1:0] o_err_nnz
);

endmodule
