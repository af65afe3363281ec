// =============================================================================
// dsk_pe.sv : multiply-accumulate clusters
// =============================================================================

module dsk_pe
  import dsk_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 8
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input dsk_job_cfg_t i_cfg,
    input logic         i_stop,
    input logic         i_flush,

    // operation queues
    input  logic    [N_CLUSTERS-1:0] i_op_valid,
    output logic    [N_CLUSTERS-1:0] o_op_ready,
    input  dsk_op_t [N_CLUSTERS-1:0] i_op,
    output logic    [N_CLUSTERS-1:0] o_wend_valid,

    // row-cache read ports
    output logic        [N_CLUSTERS-1:0]             o_rc_req_valid,
    input  logic        [N_CLUSTERS-1:0]             i_rc_req_ready,
    output dsk_rc_req_t [N_CLUSTERS-1:0]             o_rc_req,
    input  logic        [N_CLUSTERS-1:0]             i_rc_rsp_valid,
    input  logic        [N_CLUSTERS-1:0][LINE_W-1:0] i_rc_rsp_data,

    // accumulator access
    output logic           [N_CLUSTERS-1:0]             o_acc_rd_valid,
    output logic           [N_CLUSTERS-1:0][SLOT_W-1:0] o_acc_rd_line,
    input  logic           [N_CLUSTERS-1:0][LINE_W-1:0] i_acc_rd_data,
    output logic           [N_CLUSTERS-1:0]             o_acc_wr_valid,
    output dsk_acc_wr_t    [N_CLUSTERS-1:0]             o_acc_wr,
    input  logic           [N_CLUSTERS-1:0]             i_acc_hold,
    output logic           [N_CLUSTERS-1:0]             o_drain_valid,
    input  logic           [N_CLUSTERS-1:0]             i_drain_ready,
    output dsk_drain_req_t [N_CLUSTERS-1:0]             o_drain,
    input  logic           [N_CLUSTERS-1:0]             i_slot_free_valid,
    input  logic           [N_CLUSTERS-1:0][SLOT_W-1:0] i_slot_free,
    input  logic           [N_CLUSTERS-1:0]             i_drain_busy,
    input  logic           [N_CLUSTERS-1:0][SLOT_W-1:0] i_drain_slot,
    input  logic           [N_CLUSTERS-1:0][ LPR_W-1:0] i_drain_done,

    output logic                           o_perf_issue,
    output logic          [           7:0] o_perf_lane_busy,
    output logic                           o_perf_stall_row,
    output dsk_cl_state_e [N_CLUSTERS-1:0] o_cl_state
);

  logic          [N_CLUSTERS-1:0]      issue;
  logic          [N_CLUSTERS-1:0][4:0] lane_busy;
  logic          [N_CLUSTERS-1:0]      stall_row;
  dsk_cl_state_e [N_CLUSTERS-1:0]      cl_state;

  // ---------------------------------------------------------------------------
  // Clusters
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    dsk_pe_cluster u_cluster (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_cfg            (i_cfg),
        .i_stop           (i_stop),
        .i_flush          (i_flush),
        .i_op_valid       (i_op_valid[c]),
        .o_op_ready       (o_op_ready[c]),
        .i_op             (i_op[c]),
        .o_wend_valid     (o_wend_valid[c]),
        .o_rc_req_valid   (o_rc_req_valid[c]),
        .i_rc_req_ready   (i_rc_req_ready[c]),
        .o_rc_req         (o_rc_req[c]),
        .i_rc_rsp_valid   (i_rc_rsp_valid[c]),
        .i_rc_rsp_data    (i_rc_rsp_data[c]),
        .o_acc_rd_valid   (o_acc_rd_valid[c]),
        .o_acc_rd_line    (o_acc_rd_line[c]),
        .i_acc_rd_data    (i_acc_rd_data[c]),
        .o_acc_wr_valid   (o_acc_wr_valid[c]),
        .o_acc_wr         (o_acc_wr[c]),
        .i_acc_hold       (i_acc_hold[c]),
        .o_drain_valid    (o_drain_valid[c]),
        .i_drain_ready    (i_drain_ready[c]),
        .o_drain          (o_drain[c]),
        .i_slot_free_valid(i_slot_free_valid[c]),
        .i_slot_free      (i_slot_free[c]),
        .i_drain_busy     (i_drain_busy[c]),
        .i_drain_slot     (i_drain_slot[c]),
        .i_drain_done     (i_drain_done[c]),
        .o_perf_issue     (issue[c]),
        .o_perf_lane_busy (lane_busy[c]),
        .o_perf_stall_row (stall_row[c]),
        .o_cl_state       (cl_state[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Counters, summed over clusters
  // ---------------------------------------------------------------------------
  logic                           perf_issue_r;
  logic          [           7:0] perf_lane_busy_r;
  logic                           perf_stall_row_r;
  logic          [           7:0] lane_busy_sum;
  dsk_cl_state_e [N_CLUSTERS-1:0] cl_state_r;

  always_comb begin
    lane_busy_sum = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      lane_busy_sum = lane_busy_sum + 8'(lane_busy[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      perf_issue_r     <= 1'b0;
      perf_lane_busy_r <= '0;
      perf_stall_row_r <= 1'b0;
      cl_state_r       <= {N_CLUSTERS{CL_EMPTY}};
    end else begin
      cl_state_r       <= cl_state;
      perf_issue_r     <= |issue;
      perf_stall_row_r <= |stall_row;
      perf_lane_busy_r <= lane_busy_sum;
    end
  end

  assign o_perf_issue     = i_rst_n && perf_issue_r;
  assign o_perf_lane_busy = i_rst_n ? perf_lane_busy_r : '0;
  assign o_perf_stall_row = i_rst_n && perf_stall_row_r;
  assign o_cl_state       = i_rst_n ? cl_state_r : {N_CLUSTERS{CL_EMPTY}};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_lane_busy_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_perf_lane_busy <= 8'(LANES * N_CLUSTERS));
  a_issue_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_perf_lane_busy != '0) |-> o_perf_issue);
`endif

endmodule
