// =============================================================================
// dsk_pe.sv : multiply-accumulate clusters
// =============================================================================

module dsk_pe
  import dsk_pkg::*;
#(
  parameter int unsigned N_CLUSTERS = 8
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  dsk_job_cfg_t                      i_cfg,
  input  logic                              i_stop,
  input  logic                              i_flush,

  // operation queues
  input  logic [N_CLUSTERS-1:0]             i_op_valid,
  output logic [N_CLUSTERS-1:0]             o_op_ready,
  input  dsk_op_t [N_CLUSTERS-1:0]          i_op,
  output logic [N_CLUSTERS-1:0]             o_wend_valid,

  // row-cache read ports
  output logic [N_CLUSTERS-1:0]             o_rc_req_valid,
  input  logic [N_CLUSTERS-1:0]             i_rc_req_ready,
  output dsk_rc_req_t [N_CLUSTERS-1:0]      o_rc_req,
  input  logic [N_CLUSTERS-1:0]             i_rc_rsp_valid,
  input  logic [N_CLUSTERS-1:0][LINE_W-1:0] i_rc_rsp_data,

  // accumulator access
  output logic [N_CLUSTERS-1:0]             o_acc_rd_valid,
  output logic [N_CLUSTERS-1:0][SLOT_W-1:0] o_acc_rd_line,
  input  logic [N_CLUSTERS-1:0][LINE_W-1:0] i_acc_rd_data,
  output logic [N_CLUSTERS-1:0]             o_acc_wr_valid,
  output dsk_acc_wr_t [N_CLUSTERS-1:0]      o_acc_wr,
  input  logic [N_CLUSTERS-1:0]             i_acc_hold,
  output logic [N_CLUSTERS-1:0]             o_drain_valid,
  input  logic [N_CLUSTERS-1:0]             i_drain_ready,
  output dsk_drain_req_t [N_CLUSTERS-1:0]   o_drain,

  output logic                              o_perf_issue,
  output logic [7:0]                        o_perf_lane_busy,
  output logic                              o_perf_stall_row
);

endmodule
