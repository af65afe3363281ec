// =============================================================================
// dsk_acc.sv : per-cluster banked output accumulators
// =============================================================================

module dsk_acc
  import dsk_pkg::*;
#(
  parameter int unsigned N_CLUSTERS = 8,
  parameter int unsigned BANKS      = 4,
  parameter int unsigned BANK_LINES = 128
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  dsk_job_cfg_t                      i_cfg,
  input  logic                              i_flush,

  // lane access
  input  logic [N_CLUSTERS-1:0]             i_rd_valid,
  input  logic [N_CLUSTERS-1:0][SLOT_W-1:0] i_rd_line,
  output logic [N_CLUSTERS-1:0][LINE_W-1:0] o_rd_data,
  input  logic [N_CLUSTERS-1:0]             i_wr_valid,
  input  dsk_acc_wr_t [N_CLUSTERS-1:0]      i_wr,
  output logic [N_CLUSTERS-1:0]             o_hold,

  // drain requests
  input  logic [N_CLUSTERS-1:0]             i_drain_valid,
  output logic [N_CLUSTERS-1:0]             o_drain_ready,
  input  dsk_drain_req_t [N_CLUSTERS-1:0]   i_drain,
  output logic [N_CLUSTERS-1:0]             o_slot_free_valid,
  output logic [N_CLUSTERS-1:0][SLOT_W-1:0] o_slot_free,

  // drained rows to the merge unit
  output logic                              o_wb_valid,
  input  logic                              i_wb_ready,
  output dsk_drain_t                        o_wb,

  output logic                              o_perf_stall_drain
);

endmodule
