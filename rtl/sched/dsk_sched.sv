// =============================================================================
// dsk_sched.sv : per-cluster operation ordering and queues
// =============================================================================

module dsk_sched
  import dsk_pkg::*;
#(
  parameter int unsigned N_CLUSTERS = 8,
  parameter int unsigned WINDOW_NNZ = 2048,
  parameter int unsigned ACC_LINES  = 512
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  dsk_job_cfg_t                    i_cfg,
  input  logic                            i_job_start,
  input  logic                            i_stop,
  input  logic                            i_flush,

  // partitioned window in
  input  logic                            i_part_valid,
  output logic                            o_part_ready,
  input  dsk_part_out_t                   i_part,
  output logic                            o_list_rd_en,
  output dsk_list_rd_t                    o_list_rd,
  input  logic [ID_W-1:0]                 i_list_rd_data,
  output logic                            o_compute_waiting,

  // window buffer reads and release
  output logic                            o_row_rd_en,
  output dsk_win_rd_t                     o_row_rd,
  input  dsk_row_info_t                   i_row_rd_data,
  output logic                            o_key_rd_en,
  output dsk_win_rd_t                     o_key_rd,
  input  dsk_key_info_t                   i_key_rd_data,
  output logic                            o_rec_rd_en,
  output dsk_win_rd_t                     o_rec_rd,
  input  dsk_rec_t                        i_rec_rd_data,
  output logic                            o_release_valid,
  output logic                            o_release_buf,

  // window keys to the row cache
  output logic                            o_key_valid,
  input  logic                            i_key_ready,
  output dsk_win_key_t                    o_key,

  // operation queues
  output logic [N_CLUSTERS-1:0]           o_op_valid,
  input  logic [N_CLUSTERS-1:0]           i_op_ready,
  output dsk_op_t [N_CLUSTERS-1:0]        o_op,

  // cluster progress and freed accumulator slots
  input  logic [N_CLUSTERS-1:0]           i_wend_valid,
  input  logic [N_CLUSTERS-1:0]           i_slot_free_valid,
  input  logic [N_CLUSTERS-1:0][SLOT_W-1:0] i_slot_free,

  output logic                            o_perf_stall_queue,
  output logic                            o_perf_stall_slot
);

endmodule
