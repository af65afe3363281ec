// =============================================================================
// dsk_window.sv : two reorder windows with key tables and chains
// =============================================================================

module dsk_window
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
  input  logic [GEN_W-1:0]              i_job_gen,
  input  logic                          i_stop,
  input  logic                          i_flush,
  output logic                          o_init_done,

  // nonzeros in
  input  logic                          i_nz_valid,
  output logic                          o_nz_ready,
  input  dsk_nz_t                       i_nz,

  // closed window out
  output logic                          o_win_valid,
  input  logic                          i_win_ready,
  output dsk_win_info_t                 o_win,

  // buffer release after scheduling
  input  logic                          i_release_valid,
  input  logic                          i_release_buf,

  // partition read ports
  input  logic [N_PORTS-1:0]            i_part_row_rd_en,
  input  dsk_win_rd_t [N_PORTS-1:0]     i_part_row_rd,
  output dsk_row_info_t [N_PORTS-1:0]   o_part_row_rd_data,
  input  logic [N_PORTS-1:0]            i_part_key_rd_en,
  input  dsk_win_rd_t [N_PORTS-1:0]     i_part_key_rd,
  output dsk_key_info_t [N_PORTS-1:0]   o_part_key_rd_data,
  input  logic [N_PORTS-1:0]            i_part_rec_rd_en,
  input  dsk_win_rd_t [N_PORTS-1:0]     i_part_rec_rd,
  output dsk_rec_t [N_PORTS-1:0]        o_part_rec_rd_data,

  // schedule read ports
  input  logic                          i_sched_row_rd_en,
  input  dsk_win_rd_t                   i_sched_row_rd,
  output dsk_row_info_t                 o_sched_row_rd_data,
  input  logic                          i_sched_key_rd_en,
  input  dsk_win_rd_t                   i_sched_key_rd,
  output dsk_key_info_t                 o_sched_key_rd_data,
  input  logic                          i_sched_rec_rd_en,
  input  dsk_win_rd_t                   i_sched_rec_rd,
  output dsk_rec_t                      o_sched_rec_rd_data,

  // counters
  output logic                          o_perf_close,
  output dsk_close_e                    o_perf_close_cause,
  output logic [CNT_W-1:0]              o_perf_win_keys,
  output logic                          o_perf_stall_coord
);

endmodule
