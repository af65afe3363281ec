// =============================================================================
// dsk_part.sv : window output rows onto clusters
// =============================================================================

module dsk_part
  import dsk_pkg::*;
#(
  parameter int unsigned N_CLUSTERS = 8,
  parameter int unsigned WINDOW_NNZ = 2048,
  parameter int unsigned N_PORTS    = 2
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  dsk_job_cfg_t                  i_cfg,
  input  logic                          i_job_start,
  input  dsk_part_regs_t                i_regs,
  input  logic                          i_stop,
  input  logic                          i_flush,

  // closed window in
  input  logic                          i_win_valid,
  output logic                          o_win_ready,
  input  dsk_win_info_t                 i_win,

  // window buffer reads
  output logic [N_PORTS-1:0]            o_row_rd_en,
  output dsk_win_rd_t [N_PORTS-1:0]     o_row_rd,
  input  dsk_row_info_t [N_PORTS-1:0]   i_row_rd_data,
  output logic [N_PORTS-1:0]            o_key_rd_en,
  output dsk_win_rd_t [N_PORTS-1:0]     o_key_rd,
  input  dsk_key_info_t [N_PORTS-1:0]   i_key_rd_data,
  output logic [N_PORTS-1:0]            o_rec_rd_en,
  output dsk_win_rd_t [N_PORTS-1:0]     o_rec_rd,
  input  dsk_rec_t [N_PORTS-1:0]        i_rec_rd_data,

  // partitioned window out
  output logic                          o_out_valid,
  input  logic                          i_out_ready,
  output dsk_part_out_t                 o_out,

  // per-cluster row lists
  input  logic                          i_list_rd_en,
  input  dsk_list_rd_t                  i_list_rd,
  output logic [ID_W-1:0]               o_list_rd_data,

  input  logic                          i_compute_waiting
);

endmodule
