// =============================================================================
// dsk_rowcache.sv : banked dense-row cache with MSHRs
// =============================================================================

module dsk_rowcache
  import dsk_pkg::*;
#(
  parameter int unsigned N_CLUSTERS = 8,
  parameter int unsigned WINDOW_NNZ = 2048,
  parameter int unsigned BANKS      = 16,
  parameter int unsigned BANK_LINES = 256,
  parameter int unsigned MSHRS      = 32
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  dsk_job_cfg_t                    i_cfg,
  input  logic                            i_job_start,
  input  logic [GEN_W-1:0]                i_job_gen,
  input  logic                            i_stop,
  input  logic                            i_flush,
  output logic                            o_init_done,

  // keys of a window entering the compute side
  input  logic                            i_key_valid,
  output logic                            o_key_ready,
  input  dsk_win_key_t                    i_key,

  // cluster read ports
  input  logic [N_CLUSTERS-1:0]           i_req_valid,
  output logic [N_CLUSTERS-1:0]           o_req_ready,
  input  dsk_rc_req_t [N_CLUSTERS-1:0]    i_req,
  output logic [N_CLUSTERS-1:0]           o_rsp_valid,
  output logic [N_CLUSTERS-1:0][LINE_W-1:0] o_rsp_data,

  // row fetches
  output logic                            o_rd_req_valid,
  input  logic                            i_rd_req_ready,
  output dsk_mreq_t                       o_rd_req,
  input  logic                            i_rd_rsp_valid,
  input  dsk_rrsp_t                       i_rd_rsp,

  output logic                            o_perf_row_fetch,
  output logic [LPR_W-1:0]                o_perf_line_fetch
);

endmodule
