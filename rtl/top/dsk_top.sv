// =============================================================================
// dsk_top.sv : sparse tensor contraction engine top level
// =============================================================================

module dsk_top
  import dsk_pkg::*;
#(
  parameter int unsigned N_CLUSTERS     = 8,
  parameter int unsigned WINDOW_NNZ     = 2048,
  parameter int unsigned RC_BANKS       = 16,
  parameter int unsigned RC_BANK_LINES  = 256,
  parameter int unsigned RC_MSHRS       = 32,
  parameter int unsigned ACC_BANKS      = 4,
  parameter int unsigned ACC_BANK_LINES = 128,
  parameter int unsigned AXI_IDS        = 64,
  parameter int unsigned MERGE_LINES    = 512
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  // AXI4-Lite CSR slave
  input  logic                i_csr_awvalid,
  output logic                o_csr_awready,
  input  logic [11:0]         i_csr_awaddr,
  input  logic                i_csr_wvalid,
  output logic                o_csr_wready,
  input  logic [31:0]         i_csr_wdata,
  input  logic [3:0]          i_csr_wstrb,
  output logic                o_csr_bvalid,
  input  logic                i_csr_bready,
  output logic [1:0]          o_csr_bresp,
  input  logic                i_csr_arvalid,
  output logic                o_csr_arready,
  input  logic [11:0]         i_csr_araddr,
  output logic                o_csr_rvalid,
  input  logic                i_csr_rready,
  output logic [31:0]         o_csr_rdata,
  output logic [1:0]          o_csr_rresp,

  // AXI4 memory master
  output logic                o_mem_awvalid,
  input  logic                i_mem_awready,
  output logic [AXI_ID_W-1:0] o_mem_awid,
  output logic [ADDR_W-1:0]   o_mem_awaddr,
  output logic [7:0]          o_mem_awlen,
  output logic [2:0]          o_mem_awsize,
  output logic [1:0]          o_mem_awburst,
  output logic                o_mem_wvalid,
  input  logic                i_mem_wready,
  output logic [LINE_W-1:0]   o_mem_wdata,
  output logic [STRB_W-1:0]   o_mem_wstrb,
  output logic                o_mem_wlast,
  input  logic                i_mem_bvalid,
  output logic                o_mem_bready,
  input  logic [AXI_ID_W-1:0] i_mem_bid,
  input  logic [1:0]          i_mem_bresp,
  output logic                o_mem_arvalid,
  input  logic                i_mem_arready,
  output logic [AXI_ID_W-1:0] o_mem_arid,
  output logic [ADDR_W-1:0]   o_mem_araddr,
  output logic [7:0]          o_mem_arlen,
  output logic [2:0]          o_mem_arsize,
  output logic [1:0]          o_mem_arburst,
  input  logic                i_mem_rvalid,
  output logic                o_mem_rready,
  input  logic [AXI_ID_W-1:0] i_mem_rid,
  input  logic [LINE_W-1:0]   i_mem_rdata,
  input  logic [1:0]          i_mem_rresp,
  input  logic                i_mem_rlast,

  output logic                o_irq
);

  localparam int unsigned RC_LINES  = RC_BANKS * RC_BANK_LINES;
  localparam int unsigned ACC_LINES = ACC_BANKS * ACC_BANK_LINES;

  // ---------------------------------------------------------------------------
  // Job control
  // ---------------------------------------------------------------------------
  dsk_job_cfg_t   cfg;
  logic           job_start;
  // Read by the testbench through the hierarchy only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           job_active;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GEN_W-1:0] job_gen;
  logic           stop;
  logic           flush;
  logic           job_done;
  logic           axi_idle;
  dsk_part_regs_t part_regs;
  dsk_perf_t      perf;
  logic           window_init_done;
  logic           rowcache_init_done;

  // ---------------------------------------------------------------------------
  // dsk_axi client side
  // ---------------------------------------------------------------------------
  logic [N_RD_STREAMS-1:0]      rd_req_valid;
  logic [N_RD_STREAMS-1:0]      rd_req_ready;
  dsk_mreq_t [N_RD_STREAMS-1:0] rd_req;
  logic [N_RD_STREAMS-1:0]      rd_rsp_valid;
  dsk_rrsp_t                    rd_rsp;
  logic [N_WR_STREAMS-1:0]      wr_req_valid;
  logic [N_WR_STREAMS-1:0]      wr_req_ready;
  dsk_mreq_t [N_WR_STREAMS-1:0] wr_req;
  logic [N_WR_STREAMS-1:0]      wr_dat_valid;
  logic [N_WR_STREAMS-1:0]      wr_dat_ready;
  dsk_wdat_t [N_WR_STREAMS-1:0] wr_dat;
  logic [N_WR_STREAMS-1:0]      wr_rsp_valid;
  dsk_wrsp_t                    wr_rsp;
  logic                         axi_err_valid;
  dsk_axi_err_t                 axi_err;

  // ---------------------------------------------------------------------------
  // Ingest
  // ---------------------------------------------------------------------------
  logic             nz_valid;
  logic             nz_ready;
  dsk_nz_t          nz;
  logic             coord_err_valid;
  logic [2:0]       coord_err_mode;
  logic [NNZ_W-1:0] coord_err_nnz;

  logic          win_valid;
  logic          win_ready;
  dsk_win_info_t win;
  logic          release_valid;
  logic          release_buf;

  logic          sched_key_rd_en;
  dsk_win_rd_t   sched_key_rd;
  dsk_key_info_t [KEY_LANES-1:0] sched_key_rd_data;
  logic             tap_valid;
  dsk_tap_t         tap;

  logic          part_valid;
  logic          part_ready;
  dsk_part_out_t part_out;
  // One list port per cluster, read by that cluster's walker
  logic [N_CLUSTERS-1:0]           list_rd_en;
  dsk_list_rd_t [N_CLUSTERS-1:0]   list_rd;
  logic [N_CLUSTERS-1:0][ID_W-1:0] list_rd_data;

  // Resident-row directory, read by dsk_part
  logic             res_rd_en;
  logic [KEY_W-1:0] res_rd_okey;
  logic             res_rd_hit;
  logic [CL_W-1:0]  res_rd_cluster;
  logic          compute_waiting;

  // ---------------------------------------------------------------------------
  // Compute
  // ---------------------------------------------------------------------------
  logic         win_key_valid;
  logic         win_key_ready;
  dsk_win_key_t win_key;

  logic [N_CLUSTERS-1:0]              op_valid;
  logic [N_CLUSTERS-1:0]              op_ready;
  dsk_op_t [N_CLUSTERS-1:0]           op;
  logic [N_CLUSTERS-1:0]              wend_valid;
  logic [N_CLUSTERS-1:0]              slot_free_valid;
  logic [N_CLUSTERS-1:0][SLOT_W-1:0]  slot_free;
  logic [N_CLUSTERS-1:0]              drain_busy;
  logic [N_CLUSTERS-1:0][SLOT_W-1:0]  drain_slot;
  logic [N_CLUSTERS-1:0][ LPR_W-1:0]  drain_done;

  logic [N_CLUSTERS-1:0]              rc_req_valid;
  logic [N_CLUSTERS-1:0]              rc_req_ready;
  dsk_rc_req_t [N_CLUSTERS-1:0]       rc_req;
  logic [N_CLUSTERS-1:0]              rc_rsp_valid;
  logic [N_CLUSTERS-1:0][LINE_W-1:0]  rc_rsp_data;

  logic [N_CLUSTERS-1:0]              acc_rd_valid;
  logic [N_CLUSTERS-1:0][SLOT_W-1:0]  acc_rd_line;
  logic [N_CLUSTERS-1:0][LINE_W-1:0]  acc_rd_data;
  logic [N_CLUSTERS-1:0]              acc_wr_valid;
  dsk_acc_wr_t [N_CLUSTERS-1:0]       acc_wr;
  logic [N_CLUSTERS-1:0]              acc_hold;
  logic [N_CLUSTERS-1:0]              drain_req_valid;
  logic [N_CLUSTERS-1:0]              drain_req_ready;
  dsk_drain_req_t [N_CLUSTERS-1:0]    drain_req;

  logic       drain_valid;
  logic       drain_ready;
  dsk_drain_t drain;

  // ---------------------------------------------------------------------------
  // Counter events
  // ---------------------------------------------------------------------------
  logic             perf_issue;
  logic [7:0]       perf_lane_busy;
  logic             perf_row_fetch;
  logic [LPR_W-1:0] perf_line_fetch;
  logic             perf_close;
  dsk_close_e       perf_close_cause;
  logic [CNT_W-1:0] perf_win_keys;
  logic             perf_stall_coord;
  logic             perf_stall_queue;
  logic             perf_stall_slot;
  logic             perf_c_evict;
  logic             perf_c_move;
  logic             perf_stall_row;
  logic             perf_stall_drain;
  logic             perf_merge_write;
  dsk_cl_state_e [N_CLUSTERS-1:0] perf_cl_state;

  always_comb begin
    perf             = '0;
    for (int c = 0; c < MAX_CLUSTERS; c++) begin
      perf.cl_state[c] = CL_EMPTY;
    end
    for (int c = 0; c < N_CLUSTERS; c++) begin
      perf.cl_state[c] = perf_cl_state[c];
    end
    perf.issue       = perf_issue;
    perf.lane_busy   = perf_lane_busy;
    perf.row_fetch   = perf_row_fetch;
    perf.line_fetch  = perf_line_fetch;
    perf.win_close   = perf_close;
    perf.close_cause = perf_close_cause;
    perf.win_keys    = perf_win_keys;
    perf.stall_coord = perf_stall_coord;
    perf.stall_queue = perf_stall_queue;
    perf.stall_slot  = perf_stall_slot;
    perf.c_evict     = perf_c_evict;
    perf.c_move      = perf_c_move;
    perf.stall_row   = perf_stall_row;
    perf.stall_drain = perf_stall_drain;
    perf.merge_write = perf_merge_write;
    perf.rd_beat     = i_mem_rvalid && o_mem_rready;
  end

  // ---------------------------------------------------------------------------
  // Command and CSR
  // ---------------------------------------------------------------------------
  dsk_cmd #(
    .N_CLUSTERS(N_CLUSTERS),
    .WINDOW_NNZ(WINDOW_NNZ),
    .RC_LINES  (RC_LINES),
    .ACC_LINES (ACC_LINES)
  ) u_cmd (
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
    .o_desc_req_valid (rd_req_valid[RD_DESC]),
    .i_desc_req_ready (rd_req_ready[RD_DESC]),
    .o_desc_req       (rd_req[RD_DESC]),
    .i_desc_rsp_valid (rd_rsp_valid[RD_DESC]),
    .i_desc_rsp       (rd_rsp),
    .o_stat_req_valid (wr_req_valid[WR_STATUS]),
    .i_stat_req_ready (wr_req_ready[WR_STATUS]),
    .o_stat_req       (wr_req[WR_STATUS]),
    .o_stat_dat_valid (wr_dat_valid[WR_STATUS]),
    .i_stat_dat_ready (wr_dat_ready[WR_STATUS]),
    .o_stat_dat       (wr_dat[WR_STATUS]),
    .i_stat_rsp_valid (wr_rsp_valid[WR_STATUS]),
    .i_stat_rsp       (wr_rsp),
    .o_cfg            (cfg),
    .o_job_start      (job_start),
    .o_job_active     (job_active),
    .o_job_gen        (job_gen),
    .o_stop           (stop),
    .o_flush          (flush),
    .i_init_done      (window_init_done && rowcache_init_done),
    .i_job_done       (job_done),
    .i_axi_idle       (axi_idle),
    .i_coord_err_valid(coord_err_valid),
    .i_coord_err_mode (coord_err_mode),
    .i_coord_err_nnz  (coord_err_nnz),
    .i_axi_err_valid  (axi_err_valid),
    .i_axi_err        (axi_err),
    .o_part_regs      (part_regs),
    .i_perf           (perf),
    .o_irq            (o_irq)
  );

  // ---------------------------------------------------------------------------
  // Memory master
  // ---------------------------------------------------------------------------
  dsk_axi #(
    .N_IDS      (AXI_IDS),
    .ROW_MIN_IDS(RC_MSHRS)
  ) u_axi (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_stop        (stop),
    .i_flush       (flush),
    .o_idle        (axi_idle),
    .i_rd_req_valid(rd_req_valid),
    .o_rd_req_ready(rd_req_ready),
    .i_rd_req      (rd_req),
    .o_rd_rsp_valid(rd_rsp_valid),
    .o_rd_rsp      (rd_rsp),
    .i_wr_req_valid(wr_req_valid),
    .o_wr_req_ready(wr_req_ready),
    .i_wr_req      (wr_req),
    .i_wr_dat_valid(wr_dat_valid),
    .o_wr_dat_ready(wr_dat_ready),
    .i_wr_dat      (wr_dat),
    .o_wr_rsp_valid(wr_rsp_valid),
    .o_wr_rsp      (wr_rsp),
    .o_err_valid   (axi_err_valid),
    .o_err         (axi_err),
    .o_mem_awvalid (o_mem_awvalid),
    .i_mem_awready (i_mem_awready),
    .o_mem_awid    (o_mem_awid),
    .o_mem_awaddr  (o_mem_awaddr),
    .o_mem_awlen   (o_mem_awlen),
    .o_mem_awsize  (o_mem_awsize),
    .o_mem_awburst (o_mem_awburst),
    .o_mem_wvalid  (o_mem_wvalid),
    .i_mem_wready  (i_mem_wready),
    .o_mem_wdata   (o_mem_wdata),
    .o_mem_wstrb   (o_mem_wstrb),
    .o_mem_wlast   (o_mem_wlast),
    .i_mem_bvalid  (i_mem_bvalid),
    .o_mem_bready  (o_mem_bready),
    .i_mem_bid     (i_mem_bid),
    .i_mem_bresp   (i_mem_bresp),
    .o_mem_arvalid (o_mem_arvalid),
    .i_mem_arready (i_mem_arready),
    .o_mem_arid    (o_mem_arid),
    .o_mem_araddr  (o_mem_araddr),
    .o_mem_arlen   (o_mem_arlen),
    .o_mem_arsize  (o_mem_arsize),
    .o_mem_arburst (o_mem_arburst),
    .i_mem_rvalid  (i_mem_rvalid),
    .o_mem_rready  (o_mem_rready),
    .i_mem_rid     (i_mem_rid),
    .i_mem_rdata   (i_mem_rdata),
    .i_mem_rresp   (i_mem_rresp),
    .i_mem_rlast   (i_mem_rlast)
  );

  // ---------------------------------------------------------------------------
  // Coordinates
  // ---------------------------------------------------------------------------
  dsk_coord u_coord (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (cfg),
    .i_job_start   (job_start),
    .i_stop        (stop),
    .i_flush       (flush),
    .o_rd_req_valid(rd_req_valid[RD_COORD]),
    .i_rd_req_ready(rd_req_ready[RD_COORD]),
    .o_rd_req      (rd_req[RD_COORD]),
    .i_rd_rsp_valid(rd_rsp_valid[RD_COORD]),
    .i_rd_rsp      (rd_rsp),
    .o_nz_valid    (nz_valid),
    .i_nz_ready    (nz_ready),
    .o_nz          (nz),
    .o_err_valid   (coord_err_valid),
    .o_err_mode    (coord_err_mode),
    .o_err_nnz     (coord_err_nnz)
  );

  // ---------------------------------------------------------------------------
  // Reorder windows
  // ---------------------------------------------------------------------------
  dsk_window #(
    .N_CLUSTERS(N_CLUSTERS),
    .WINDOW_NNZ(WINDOW_NNZ)
  ) u_window (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_cfg              (cfg),
    .i_job_start        (job_start),
    .i_job_gen          (job_gen),
    .i_stop             (stop),
    .i_flush            (flush),
    .o_init_done        (window_init_done),
    .i_nz_valid         (nz_valid),
    .o_nz_ready         (nz_ready),
    .i_nz               (nz),
    .o_win_valid        (win_valid),
    .i_win_ready        (win_ready),
    .o_win              (win),
    .i_release_valid    (release_valid),
    .i_release_buf      (release_buf),
    .i_sched_key_rd_en  (sched_key_rd_en),
    .i_sched_key_rd     (sched_key_rd),
    .o_sched_key_rd_data(sched_key_rd_data),
    .o_tap_valid        (tap_valid),
    .o_tap              (tap),
    .o_perf_close       (perf_close),
    .o_perf_close_cause (perf_close_cause),
    .o_perf_win_keys    (perf_win_keys),
    .o_perf_stall_coord (perf_stall_coord)
  );

  // ---------------------------------------------------------------------------
  // Partitioner
  // ---------------------------------------------------------------------------
  // Valid products handed to each cluster, for the partitioner's backlog
  logic [N_CLUSTERS-1:0][2:0] part_issue_count;
  // B lines that the row cache still owes each window parity
  dsk_owed_t [1:0] owed_lines;

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      part_issue_count[c] = '0;
      if (op_valid[c] && op_ready[c]) begin
        for (int p = 0; p < MAX_PROD; p++) begin
          part_issue_count[c] = part_issue_count[c] + 3'(op[c].valid[p]);
        end
      end
    end
  end

  // The partition status is read by the testbenches through the hierarchy.
  /* verilator lint_off UNUSEDSIGNAL */
  dsk_part_pkg::dsk_part_stat_t  part_stat;
  dsk_part_pkg::dsk_part_phase_e part_phase;
  /* verilator lint_on UNUSEDSIGNAL */

  dsk_part #(
    .N_CLUSTERS(N_CLUSTERS),
    .WINDOW_NNZ(WINDOW_NNZ)
  ) u_part (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (cfg),
    .i_job_start      (job_start),
    .i_regs           (part_regs),
    .i_stop           (stop),
    .i_flush          (flush),
    .i_win_valid      (win_valid),
    .o_win_ready      (win_ready),
    .i_win            (win),
    .i_tap_valid      (tap_valid),
    .i_tap            (tap),
    .o_res_rd_en      (res_rd_en),
    .o_res_rd_okey    (res_rd_okey),
    .i_res_rd_hit     (res_rd_hit),
    .i_res_rd_cluster (res_rd_cluster),
    .o_out_valid      (part_valid),
    .i_out_ready      (part_ready),
    .o_out            (part_out),
    .o_stat           (part_stat),
    .o_phase          (part_phase),
    .i_list_rd_en     (list_rd_en),
    .i_list_rd        (list_rd),
    .o_list_rd_data   (list_rd_data),
    .i_issue_count    (part_issue_count),
    .i_owed_lines     (owed_lines),
    .i_compute_waiting(compute_waiting)
  );

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  dsk_sched #(
    .N_CLUSTERS(N_CLUSTERS),
    .WINDOW_NNZ(WINDOW_NNZ),
    .ACC_LINES (ACC_LINES)
  ) u_sched (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cfg             (cfg),
    .i_job_start       (job_start),
    .i_stop            (stop),
    .i_flush           (flush),
    .i_part_valid      (part_valid),
    .o_part_ready      (part_ready),
    .i_part            (part_out),
    .o_list_rd_en      (list_rd_en),
    .o_list_rd         (list_rd),
    .i_list_rd_data    (list_rd_data),
    .o_compute_waiting (compute_waiting),
    .i_res_rd_en       (res_rd_en),
    .i_res_rd_okey     (res_rd_okey),
    .o_res_rd_hit      (res_rd_hit),
    .o_res_rd_cluster  (res_rd_cluster),
    .o_key_rd_en       (sched_key_rd_en),
    .o_key_rd          (sched_key_rd),
    .i_key_rd_data     (sched_key_rd_data),
    .o_release_valid   (release_valid),
    .o_release_buf     (release_buf),
    .i_tap_valid       (tap_valid),
    .i_tap             (tap),
    .o_key_valid       (win_key_valid),
    .i_key_ready       (win_key_ready),
    .o_key             (win_key),
    .o_op_valid        (op_valid),
    .i_op_ready        (op_ready),
    .o_op              (op),
    .i_wend_valid      (wend_valid),
    .i_slot_free_valid (slot_free_valid),
    .i_slot_free       (slot_free),
    .o_perf_stall_queue(perf_stall_queue),
    .o_perf_stall_slot (perf_stall_slot),
    .o_perf_c_evict    (perf_c_evict),
    .o_perf_c_move     (perf_c_move)
  );

  // ---------------------------------------------------------------------------
  // Row cache
  // ---------------------------------------------------------------------------
  dsk_rowcache #(
    .N_CLUSTERS(N_CLUSTERS),
    .WINDOW_NNZ(WINDOW_NNZ),
    .BANKS     (RC_BANKS),
    .BANK_LINES(RC_BANK_LINES),
    .MSHRS     (RC_MSHRS)
  ) u_rowcache (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (cfg),
    .i_job_start      (job_start),
    .i_job_gen        (job_gen),
    .i_stop           (stop),
    .i_flush          (flush),
    .o_init_done      (rowcache_init_done),
    .i_key_valid      (win_key_valid),
    .o_key_ready      (win_key_ready),
    .i_key            (win_key),
    .i_req_valid      (rc_req_valid),
    .o_req_ready      (rc_req_ready),
    .i_req            (rc_req),
    .o_rsp_valid      (rc_rsp_valid),
    .o_rsp_data       (rc_rsp_data),
    .o_rd_req_valid   (rd_req_valid[RD_ROW]),
    .i_rd_req_ready   (rd_req_ready[RD_ROW]),
    .o_rd_req         (rd_req[RD_ROW]),
    .i_rd_rsp_valid   (rd_rsp_valid[RD_ROW]),
    .i_rd_rsp         (rd_rsp),
    .o_owed_lines     (owed_lines),
    .o_perf_row_fetch (perf_row_fetch),
    .o_perf_line_fetch(perf_line_fetch)
  );

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  dsk_pe #(
    .N_CLUSTERS(N_CLUSTERS)
  ) u_pe (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_cfg           (cfg),
    .i_stop          (stop),
    .i_flush         (flush),
    .i_op_valid      (op_valid),
    .o_op_ready      (op_ready),
    .i_op            (op),
    .o_wend_valid    (wend_valid),
    .o_rc_req_valid  (rc_req_valid),
    .i_rc_req_ready  (rc_req_ready),
    .o_rc_req        (rc_req),
    .i_rc_rsp_valid  (rc_rsp_valid),
    .i_rc_rsp_data   (rc_rsp_data),
    .o_acc_rd_valid  (acc_rd_valid),
    .o_acc_rd_line   (acc_rd_line),
    .i_acc_rd_data   (acc_rd_data),
    .o_acc_wr_valid  (acc_wr_valid),
    .o_acc_wr        (acc_wr),
    .i_acc_hold      (acc_hold),
    .o_drain_valid   (drain_req_valid),
    .i_drain_ready   (drain_req_ready),
    .o_drain         (drain_req),
    .i_slot_free_valid(slot_free_valid),
    .i_slot_free     (slot_free),
    .i_drain_busy    (drain_busy),
    .i_drain_slot    (drain_slot),
    .i_drain_done    (drain_done),
    .o_perf_issue    (perf_issue),
    .o_perf_lane_busy(perf_lane_busy),
    .o_perf_stall_row(perf_stall_row),
    .o_cl_state      (perf_cl_state)
  );

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  dsk_acc #(
    .N_CLUSTERS(N_CLUSTERS),
    .BANKS     (ACC_BANKS),
    .BANK_LINES(ACC_BANK_LINES)
  ) u_acc (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cfg             (cfg),
    .i_flush           (flush),
    .i_rd_valid        (acc_rd_valid),
    .i_rd_line         (acc_rd_line),
    .o_rd_data         (acc_rd_data),
    .i_wr_valid        (acc_wr_valid),
    .i_wr              (acc_wr),
    .o_hold            (acc_hold),
    .i_drain_valid     (drain_req_valid),
    .o_drain_ready     (drain_req_ready),
    .i_drain           (drain_req),
    .o_slot_free_valid (slot_free_valid),
    .o_slot_free       (slot_free),
    .o_drain_busy      (drain_busy),
    .o_drain_slot      (drain_slot),
    .o_drain_done      (drain_done),
    .o_wb_valid        (drain_valid),
    .i_wb_ready        (drain_ready),
    .o_wb              (drain),
    .o_perf_stall_drain(perf_stall_drain)
  );

  // ---------------------------------------------------------------------------
  // Merge into C
  // ---------------------------------------------------------------------------
  dsk_wb #(
    .N_CLUSTERS (N_CLUSTERS),
    .MERGE_LINES(MERGE_LINES)
  ) u_wb (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cfg             (cfg),
    .i_job_start       (job_start),
    .i_stop            (stop),
    .i_flush           (flush),
    .i_drain_valid     (drain_valid),
    .o_drain_ready     (drain_ready),
    .i_drain           (drain),
    .o_rd_req_valid    (rd_req_valid[RD_MERGE]),
    .i_rd_req_ready    (rd_req_ready[RD_MERGE]),
    .o_rd_req          (rd_req[RD_MERGE]),
    .i_rd_rsp_valid    (rd_rsp_valid[RD_MERGE]),
    .i_rd_rsp          (rd_rsp),
    .o_wr_req_valid    (wr_req_valid[WR_MERGE]),
    .i_wr_req_ready    (wr_req_ready[WR_MERGE]),
    .o_wr_req          (wr_req[WR_MERGE]),
    .o_wr_dat_valid    (wr_dat_valid[WR_MERGE]),
    .i_wr_dat_ready    (wr_dat_ready[WR_MERGE]),
    .o_wr_dat          (wr_dat[WR_MERGE]),
    .i_wr_rsp_valid    (wr_rsp_valid[WR_MERGE]),
    .i_wr_rsp          (wr_rsp),
    .o_job_done        (job_done),
    .o_perf_merge_write(perf_merge_write)
  );

`ifndef SYNTHESIS
  a_no_valid_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |=> (!i_rst_n |-> !(o_mem_arvalid || o_mem_awvalid || o_mem_wvalid)));
`endif

endmodule
