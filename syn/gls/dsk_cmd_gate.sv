// =============================================================================
// dsk_cmd_gate.sv : dsk_cmd ports around its synthesized netlist
// =============================================================================

// The netlist is the layout configuration of dsk_cmd with its module renamed
// to dsk_cmd_netlist. It has no parameters, so this shell takes the RTL
// parameters and stops elaboration when they differ from the synthesized ones.
module dsk_cmd
  import dsk_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 2,
    parameter int unsigned WINDOW_NNZ = 512,
    parameter int unsigned RC_LINES   = 4096,
    parameter int unsigned ACC_LINES  = 512
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite CSR slave
    input  logic        i_csr_awvalid,
    output logic        o_csr_awready,
    input  logic [11:0] i_csr_awaddr,
    input  logic        i_csr_wvalid,
    output logic        o_csr_wready,
    input  logic [31:0] i_csr_wdata,
    input  logic [ 3:0] i_csr_wstrb,
    output logic        o_csr_bvalid,
    input  logic        i_csr_bready,
    output logic [ 1:0] o_csr_bresp,
    input  logic        i_csr_arvalid,
    output logic        o_csr_arready,
    input  logic [11:0] i_csr_araddr,
    output logic        o_csr_rvalid,
    input  logic        i_csr_rready,
    output logic [31:0] o_csr_rdata,
    output logic [ 1:0] o_csr_rresp,

    // descriptor reads
    output logic      o_desc_req_valid,
    input  logic      i_desc_req_ready,
    output dsk_mreq_t o_desc_req,
    input  logic      i_desc_rsp_valid,
    input  dsk_rrsp_t i_desc_rsp,

    // status writes
    output logic      o_stat_req_valid,
    input  logic      i_stat_req_ready,
    output dsk_mreq_t o_stat_req,
    output logic      o_stat_dat_valid,
    input  logic      i_stat_dat_ready,
    output dsk_wdat_t o_stat_dat,
    input  logic      i_stat_rsp_valid,
    input  dsk_wrsp_t i_stat_rsp,

    // job control
    output dsk_job_cfg_t             o_cfg,
    output logic                     o_job_start,
    output logic                     o_job_active,
    output logic         [GEN_W-1:0] o_job_gen,
    output logic                     o_stop,
    output logic                     o_flush,
    input  logic                     i_init_done,
    input  logic                     i_job_done,
    input  logic                     i_axi_idle,

    // errors
    input logic                     i_coord_err_valid,
    input logic         [      2:0] i_coord_err_mode,
    input logic         [NNZ_W-1:0] i_coord_err_nnz,
    input logic                     i_axi_err_valid,
    input dsk_axi_err_t             i_axi_err,

    // partition registers and counters
    output dsk_part_regs_t o_part_regs,
    input  dsk_perf_t      i_perf,

    output logic o_irq
);

  localparam int unsigned SYNTH_CLUSTERS = 2;
  localparam int unsigned SYNTH_WINDOW_NNZ = 512;
  localparam int unsigned SYNTH_RC_LINES = 4096;
  localparam int unsigned SYNTH_ACC_LINES = 512;

  // The top-level cover points read these registers of the RTL by name. The
  // netlist keeps no such names, so they read as no error here.
  logic [3:0] err_cause_r;
  logic [7:0] err_detail_r;
  logic [1:0] err_resp_r;

  assign err_cause_r  = CAUSE_NONE;
  assign err_detail_r = '0;
  assign err_resp_r   = '0;

  dsk_cmd_netlist u_netlist (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_csr_awvalid    (i_csr_awvalid),
      .o_csr_awready    (o_csr_awready),
      .i_csr_awaddr     (i_csr_awaddr),
      .i_csr_wvalid     (i_csr_wvalid),
      .o_csr_wready     (o_csr_wready),
      .i_csr_wdata      (i_csr_wdata),
      .i_csr_wstrb      (i_csr_wstrb),
      .o_csr_bvalid     (o_csr_bvalid),
      .i_csr_bready     (i_csr_bready),
      .o_csr_bresp      (o_csr_bresp),
      .i_csr_arvalid    (i_csr_arvalid),
      .o_csr_arready    (o_csr_arready),
      .i_csr_araddr     (i_csr_araddr),
      .o_csr_rvalid     (o_csr_rvalid),
      .i_csr_rready     (i_csr_rready),
      .o_csr_rdata      (o_csr_rdata),
      .o_csr_rresp      (o_csr_rresp),
      .o_desc_req_valid (o_desc_req_valid),
      .i_desc_req_ready (i_desc_req_ready),
      .o_desc_req       (o_desc_req),
      .i_desc_rsp_valid (i_desc_rsp_valid),
      .i_desc_rsp       (i_desc_rsp),
      .o_stat_req_valid (o_stat_req_valid),
      .i_stat_req_ready (i_stat_req_ready),
      .o_stat_req       (o_stat_req),
      .o_stat_dat_valid (o_stat_dat_valid),
      .i_stat_dat_ready (i_stat_dat_ready),
      .o_stat_dat       (o_stat_dat),
      .i_stat_rsp_valid (i_stat_rsp_valid),
      .i_stat_rsp       (i_stat_rsp),
      .o_cfg            (o_cfg),
      .o_job_start      (o_job_start),
      .o_job_active     (o_job_active),
      .o_job_gen        (o_job_gen),
      .o_stop           (o_stop),
      .o_flush          (o_flush),
      .i_init_done      (i_init_done),
      .i_job_done       (i_job_done),
      .i_axi_idle       (i_axi_idle),
      .i_coord_err_valid(i_coord_err_valid),
      .i_coord_err_mode (i_coord_err_mode),
      .i_coord_err_nnz  (i_coord_err_nnz),
      .i_axi_err_valid  (i_axi_err_valid),
      .i_axi_err        (i_axi_err),
      .o_part_regs      (o_part_regs),
      .i_perf           (i_perf),
      .o_irq            (o_irq)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (N_CLUSTERS != SYNTH_CLUSTERS || WINDOW_NNZ != SYNTH_WINDOW_NNZ ||
      RC_LINES != SYNTH_RC_LINES || ACC_LINES != SYNTH_ACC_LINES) begin : g_config_check
    $error("dsk_cmd netlist: parameters differ from the synthesized layout configuration");
  end

endmodule
