// =============================================================================
// tb_cover.sv : cover points of the top-level test plan
// =============================================================================

// Monitor state is updated with blocking assignments in clocked blocks.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_cover #(
    parameter int unsigned N_CLUSTERS = 8,
    parameter int unsigned WINDOW_NNZ = 2048
) (
    input logic i_clk,
    input logic i_rst_n
);
  import dsk_pkg::*;

  localparam int unsigned CTRL_ABORT_BIT = 1;
  localparam int unsigned PART_CAP = 32'h126;
  localparam longint unsigned BACK_TO_BACK_GAP = 64;

  typedef enum int {
    PH_IDLE,
    PH_FILL,
    PH_PARTITION,
    PH_COMPUTE,
    PH_MERGE
  } phase_e;

  // ---------------------------------------------------------------------------
  // Nets of the block
  // ---------------------------------------------------------------------------
  dsk_job_cfg_t                  cfg;
  logic                          job_start;
  logic                          job_active;
  logic                          nz_fire;
  dsk_nz_t                       nz;
  logic                          win_fire;
  dsk_win_info_t                 win;
  logic         [N_CLUSTERS-1:0] op_fire;
  dsk_op_t      [N_CLUSTERS-1:0] op;
  logic         [N_CLUSTERS-1:0] rc_rsp_valid;
  logic         [N_CLUSTERS-1:0][LINE_W-1:0] rc_rsp_data;
  logic                          drain_fire;
  dsk_drain_t                    drain;
  logic                          merge_req_fire;
  logic                          status_req_fire;
  logic                          status_rsp;
  logic                          close;
  dsk_close_e                    close_cause;
  logic                          c_move;
  logic         [           3:0] err_cause;
  logic         [           7:0] err_detail;
  logic         [           1:0] err_resp;
  logic                          csr_aw_fire;
  logic         [          11:0] csr_awaddr;
  logic                          csr_w_fire;
  logic         [          31:0] csr_wdata;
  logic                          csr_request;

  assign cfg             = tb_top.u_dut.cfg;
  assign job_start       = tb_top.u_dut.job_start;
  assign job_active      = tb_top.u_dut.job_active;
  assign nz_fire         = tb_top.u_dut.nz_valid && tb_top.u_dut.nz_ready;
  assign nz              = tb_top.u_dut.nz;
  assign win_fire        = tb_top.u_dut.win_valid && tb_top.u_dut.win_ready;
  assign win             = tb_top.u_dut.win;
  assign op_fire         = tb_top.u_dut.op_valid & tb_top.u_dut.op_ready;
  assign op              = tb_top.u_dut.op;
  assign rc_rsp_valid    = tb_top.u_dut.rc_rsp_valid;
  assign rc_rsp_data     = tb_top.u_dut.rc_rsp_data;
  assign drain_fire      = tb_top.u_dut.drain_valid && tb_top.u_dut.drain_ready;
  assign drain           = tb_top.u_dut.drain;
  assign merge_req_fire  = tb_top.u_dut.wr_req_valid[WR_MERGE] && tb_top.u_dut.wr_req_ready[WR_MERGE];
  assign status_req_fire = tb_top.u_dut.wr_req_valid[WR_STATUS] && tb_top.u_dut.wr_req_ready[WR_STATUS];
  assign status_rsp      = tb_top.u_dut.wr_rsp_valid[WR_STATUS];
  assign close           = tb_top.u_dut.perf_close;
  assign close_cause     = tb_top.u_dut.perf_close_cause;
  assign c_move          = tb_top.u_dut.perf_c_move;
  assign err_cause       = tb_top.u_dut.u_cmd.err_cause_r;
  assign err_detail      = tb_top.u_dut.u_cmd.err_detail_r;
  assign err_resp        = tb_top.u_dut.u_cmd.err_resp_r;
  assign csr_aw_fire     = tb_top.csr_awvalid && tb_top.csr_awready;
  assign csr_awaddr      = tb_top.csr_awaddr;
  assign csr_w_fire      = tb_top.csr_wvalid && tb_top.csr_wready;
  assign csr_wdata       = tb_top.csr_wdata;
  assign csr_request     = tb_top.csr_awvalid || tb_top.csr_arvalid;

  // ---------------------------------------------------------------------------
  // Special operand codes
  // ---------------------------------------------------------------------------
  // INT8 has no NaN or infinity, so its extreme codes stand in for them
  function automatic bit line_special(input logic [LINE_W-1:0] line, input dsk_fmt_e fmt);
    bit found = 1'b0;
    for (int i = 0; i < LINE_W / 16; i++) begin
      logic [15:0] half = line[16*i+:16];
      if (fmt == FMT_BF16 && half[14:7] == 8'hff) found = 1'b1;
      if (fmt == FMT_FP16 && half[14:10] == 5'h1f) found = 1'b1;
    end
    for (int i = 0; i < LINE_W / 8; i++) begin
      logic [7:0] byte_value = line[8*i+:8];
      if (fmt == FMT_E4M3 && byte_value[6:0] == 7'h7f) found = 1'b1;
      if (fmt == FMT_E5M2 && byte_value[6:2] == 5'h1f) found = 1'b1;
      if (fmt == FMT_INT8 && (byte_value == 8'h80 || byte_value == 8'h7f)) found = 1'b1;
    end
    return found;
  endfunction

  function automatic bit dot2(input dsk_fmt_e fmt);
    return fmt == FMT_BF16 || fmt == FMT_FP16;
  endfunction

  function automatic bit dot4(input dsk_fmt_e fmt);
    return fmt == FMT_E4M3 || fmt == FMT_E5M2 || fmt == FMT_INT8;
  endfunction

  // ---------------------------------------------------------------------------
  // Job tracking
  // ---------------------------------------------------------------------------
  dsk_job_cfg_t                    job_cfg = '0;
  phase_e                          phase = PH_IDLE;
  logic                            active_q = 1'b0;
  logic                            rst_q = 1'b0;
  logic                            job_end = 1'b0;
  bit                              partial_op = 1'b0;
  bit                              special_b = 1'b0;
  bit                              odd_special_done = 1'b0;
  int unsigned                     jobs_since_head = 0;
  longint unsigned                 cycle = 0;
  longint unsigned                 last_end = 0;
  bit                              ended_once = 1'b0;
  logic         [    ADDR_W-1:0]   prev_desc = '0;
  bit                              prev_desc_valid = 1'b0;
  bit                              back_to_back = 1'b0;
  bit                              ring_wrap = 1'b0;
  bit                              job_failed = 1'b0;
  bit                              prev_failed = 1'b0;
  bit                              failed_twice = 1'b0;
  logic         [           3:0]   err_cause_q = '0;
  bit                              err_cleared = 1'b0;
  bit                              stop_recorded = 1'b0;
  phase_e                          stop_phase = PH_IDLE;
  bit                              reset_in_job = 1'b0;
  phase_e                          reset_phase = PH_IDLE;
  logic         [          11:0]   last_awaddr = '0;
  bit                              status_open = 1'b0;
  bit                              abort_in_status = 1'b0;
  bit                              abort_in_status_cause = 1'b0;
  bit                              k1_two_windows = 1'b0;
  bit                              started_since_status = 1'b0;
  bit                              zero_nnz_done = 1'b0;
  bit                              k1_window_valid [N_CLUSTERS];
  logic         [     WIN_W-1:0]   k1_window [N_CLUSTERS];

  always @(posedge i_clk) begin
    cycle++;
    job_end        = active_q && !job_active && i_rst_n;
    k1_two_windows = 1'b0;

    // Reset in mid-job and at each phase
    reset_in_job = rst_q && !i_rst_n && active_q;
    reset_phase  = phase;

    // Job start
    if (i_rst_n && job_start) begin
      job_cfg          = cfg;
      phase            = PH_FILL;
      partial_op       = 1'b0;
      special_b        = 1'b0;
      jobs_since_head++;
      back_to_back     = jobs_since_head >= 2 || (ended_once && cycle - last_end <= BACK_TO_BACK_GAP);
      ring_wrap        = prev_desc_valid && cfg.desc_addr < prev_desc;
      prev_desc        = cfg.desc_addr;
      prev_desc_valid  = 1'b1;
      for (int c = 0; c < N_CLUSTERS; c++) k1_window_valid[c] = 1'b0;
    end else begin
      back_to_back = 1'b0;
      ring_wrap    = 1'b0;
    end

    // Phase of the running job
    if (i_rst_n && phase == PH_FILL && win_fire) phase = PH_PARTITION;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (i_rst_n && op_fire[c] && op[c].kind == OP_MAC) begin
        if (phase == PH_FILL || phase == PH_PARTITION) phase = PH_COMPUTE;
        if ((dot2(job_cfg.fmt) && op[c].valid != 4'b0011) ||
            (dot4(job_cfg.fmt) && op[c].valid != 4'b1111))
          partial_op = 1'b1;
        if (job_cfg.k == 1) begin
          if (k1_window_valid[c] && k1_window[c] != op[c].window) k1_two_windows = 1'b1;
          k1_window[c]       = op[c].window;
          k1_window_valid[c] = 1'b1;
        end
      end
      if (i_rst_n && rc_rsp_valid[c] && line_special(rc_rsp_data[c], job_cfg.fmt))
        special_b = 1'b1;
    end
    if (i_rst_n && merge_req_fire && phase != PH_IDLE) phase = PH_MERGE;

    // Error recorded, with the phase it stopped
    stop_recorded = i_rst_n && err_cause_q == CAUSE_NONE && err_cause != CAUSE_NONE;
    stop_phase    = phase;
    err_cleared   = i_rst_n && rst_q && err_cause_q != CAUSE_NONE && err_cause == CAUSE_NONE;

    // Job end
    odd_special_done = job_end && partial_op && special_b;
    failed_twice = 1'b0;
    if (job_end) begin
      job_failed   = err_cause != CAUSE_NONE;
      failed_twice = job_failed && prev_failed;
      prev_failed  = job_failed;
      last_end     = cycle;
      ended_once   = 1'b1;
      phase        = PH_IDLE;
    end

    // Abort written while the status write is in flight
    abort_in_status       = 1'b0;
    abort_in_status_cause = 1'b0;
    if (i_rst_n && csr_aw_fire) last_awaddr = csr_awaddr;
    if (i_rst_n && status_req_fire) status_open = 1'b1;
    if (i_rst_n && csr_w_fire && last_awaddr == CSR_CTRL && csr_wdata[CTRL_ABORT_BIT] && status_open) begin
      abort_in_status       = err_cause == CAUSE_NONE;
      abort_in_status_cause = err_cause != CAUSE_NONE && err_cause != CAUSE_ABORT;
    end
    if (status_rsp) status_open = 1'b0;

    // A job with NNZ = 0 passes its checks and writes its status with no
    // job start, so it is seen as a clean status write with no start since
    // the last one.
    zero_nnz_done = i_rst_n && status_req_fire && !started_since_status && err_cause == CAUSE_NONE;
    if (i_rst_n && status_req_fire) started_since_status = 1'b0;
    if (i_rst_n && job_start) started_since_status = 1'b1;
    if (i_rst_n && csr_aw_fire && csr_awaddr == CSR_RING_HEAD) jobs_since_head = 0;

    if (!i_rst_n) begin
      phase           = PH_IDLE;
      status_open     = 1'b0;
      prev_desc_valid = 1'b0;
      prev_failed     = 1'b0;
      ended_once      = 1'b0;
      jobs_since_head = 0;
      started_since_status = 1'b0;
    end
    err_cause_q = i_rst_n ? err_cause : CAUSE_NONE;
    active_q    = i_rst_n && job_active;
    rst_q       = i_rst_n;
  end

  // ---------------------------------------------------------------------------
  // Windows rebuilt from the nonzero stream
  // ---------------------------------------------------------------------------
  // The nonzeros of each window enter before the window is handed over, in
  // order, so the window's own count takes them off the front of the queue.
  dsk_nz_t         nz_queue         [$];
  int unsigned     window_count = 0;
  int unsigned     last_window      [logic [KEY_W-1:0]];
  bit              row_carried = 1'b0;
  bit              row_recur = 1'b0;
  bit              row_above_mean = 1'b0;
  bit              row_above_cap = 1'b0;
  bit              key_above_share = 1'b0;
  bit              key_above_32 = 1'b0;
  bit              key_bit_47 = 1'b0;

  always @(posedge i_clk) begin
    int unsigned row_degree[logic [KEY_W-1:0]];
    int unsigned key_degree[logic [KEY_W-1:0]];
    int unsigned count;
    dsk_nz_t     item;

    row_degree.delete();
    key_degree.delete();
    row_carried     = 1'b0;
    row_recur       = 1'b0;
    row_above_mean  = 1'b0;
    row_above_cap   = 1'b0;
    key_above_share = 1'b0;
    key_above_32    = 1'b0;
    key_bit_47      = 1'b0;

    if (!i_rst_n || job_start) begin
      nz_queue.delete();
      last_window.delete();
      window_count = 0;
    end

    if (i_rst_n && nz_fire) begin
      nz_queue.push_back(nz);
      key_above_32 = (nz.ckey >> 32) != 0 || (nz.okey >> 32) != 0;
      key_bit_47   = nz.ckey[KEY_W-1] || nz.okey[KEY_W-1];
    end

    if (i_rst_n && win_fire) begin
      count = 32'(win.nnz);
      for (int unsigned i = 0; i < count && nz_queue.size() != 0; i++) begin
        item = nz_queue.pop_front();
        if (row_degree.exists(item.okey)) row_degree[item.okey]++;
        else row_degree[item.okey] = 1;
        if (key_degree.exists(item.ckey)) key_degree[item.ckey]++;
        else key_degree[item.ckey] = 1;
      end
      foreach (row_degree[okey]) begin
        if (last_window.exists(okey) && last_window[okey] + 1 == window_count) row_carried = 1'b1;
        if (last_window.exists(okey) && last_window[okey] + 2 == window_count) row_recur = 1'b1;
        if (row_degree[okey] * N_CLUSTERS > count) row_above_mean = 1'b1;
        if (row_degree[okey] * N_CLUSTERS * 256 > PART_CAP * count) row_above_cap = 1'b1;
        last_window[okey] = window_count;
      end
      foreach (key_degree[ckey]) if (key_degree[ckey] * N_CLUSTERS > WINDOW_NNZ) key_above_share = 1'b1;
      window_count++;
    end
  end

  // ---------------------------------------------------------------------------
  // Rows drained and touched again
  // ---------------------------------------------------------------------------
  logic [WIN_W-1:0] drained_window [logic [KEY_W-1:0]];
  bit               evict_return = 1'b0;
  bit               merge_in_order = 1'b0;

  always @(posedge i_clk) begin
    evict_return   = 1'b0;
    merge_in_order = 1'b0;
    if (!i_rst_n || job_start) drained_window.delete();
    if (i_rst_n) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (op_fire[c] && op[c].kind == OP_MAC && drained_window.exists(op[c].okey) &&
            drained_window[op[c].okey] + 1'b1 == op[c].window)
          evict_return = 1'b1;
      end
      if (drain_fire && !drain.mark && drain.line == '0) begin
        if (drained_window.exists(drain.okey) && drained_window[drain.okey] < drain.window)
          merge_in_order = 1'b1;
        drained_window[drain.okey] = drain.window;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // Format with k either side of 16
  cp_k15_fp32 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_FP32 && cfg.k == 15);
  cp_k16_fp32 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_FP32 && cfg.k == 16);
  cp_k17_fp32 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_FP32 && cfg.k == 17);
  cp_k15_bf16 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_BF16 && cfg.k == 15);
  cp_k16_bf16 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_BF16 && cfg.k == 16);
  cp_k17_bf16 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_BF16 && cfg.k == 17);
  cp_k15_fp16 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_FP16 && cfg.k == 15);
  cp_k16_fp16 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_FP16 && cfg.k == 16);
  cp_k17_fp16 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_FP16 && cfg.k == 17);
  cp_k15_e4m3 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_E4M3 && cfg.k == 15);
  cp_k16_e4m3 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_E4M3 && cfg.k == 16);
  cp_k17_e4m3 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_E4M3 && cfg.k == 17);
  cp_k15_e5m2 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_E5M2 && cfg.k == 15);
  cp_k16_e5m2 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_E5M2 && cfg.k == 16);
  cp_k17_e5m2 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_E5M2 && cfg.k == 17);
  cp_k15_int8 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_INT8 && cfg.k == 15);
  cp_k16_int8 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_INT8 && cfg.k == 16);
  cp_k17_int8 : cover property (@(posedge i_clk) disable iff (!i_rst_n) job_start && cfg.fmt == FMT_INT8 && cfg.k == 17);

  // Odd row degree with special B values
  cp_dot2_odd_special : cover property (@(posedge i_clk) odd_special_done && dot2(job_cfg.fmt));
  cp_dot4_odd_special : cover property (@(posedge i_clk) odd_special_done && dot4(job_cfg.fmt));

  // Window close causes
  cp_close_nnz : cover property (@(posedge i_clk) disable iff (!i_rst_n) close && close_cause == CLOSE_NNZ);
  cp_close_bcap : cover property (@(posedge i_clk) disable iff (!i_rst_n) close && close_cause == CLOSE_BCAP);
  cp_close_ccap : cover property (@(posedge i_clk) disable iff (!i_rst_n) close && close_cause == CLOSE_CCAP);
  cp_close_end : cover property (@(posedge i_clk) disable iff (!i_rst_n) close && close_cause == CLOSE_END);

  // Rows and keys of a window
  cp_row_carried : cover property (@(posedge i_clk) row_carried);
  cp_row_recur2 : cover property (@(posedge i_clk) row_recur);
  cp_row_above_mean : cover property (@(posedge i_clk) row_above_mean);
  cp_row_above_cap : cover property (@(posedge i_clk) row_above_cap);
  cp_key_above_share : cover property (@(posedge i_clk) key_above_share);

  // Descriptor check details
  cp_desc_order : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_DESC && err_detail == FIELD_ORDER);
  cp_desc_cmask : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_DESC && err_detail == FIELD_CMASK);
  cp_desc_extent : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_DESC && err_detail == FIELD_EXTENT);
  cp_desc_keywidth : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_DESC && err_detail == FIELD_KEYWIDTH);
  cp_desc_k : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_DESC && err_detail == FIELD_K);
  cp_desc_format : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_DESC && err_detail == FIELD_FORMAT);
  cp_desc_align : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_DESC && err_detail == FIELD_ALIGN);
  cp_desc_stride : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_DESC && err_detail == FIELD_STRIDE);
  cp_desc_addr : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_DESC && err_detail == FIELD_ADDR);
  cp_desc_overlap : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_DESC && err_detail == FIELD_OVERLAP);

  // Error causes, streams and responses
  cp_cause_index : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_INDEX);
  cp_rderr_desc : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_RDERR && err_detail == 8'(RD_DESC));
  cp_rderr_coord : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_RDERR && err_detail == 8'(RD_COORD));
  cp_rderr_row : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_RDERR && err_detail == 8'(RD_ROW));
  cp_rderr_merge : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_RDERR && err_detail == 8'(RD_MERGE));
  cp_wrerr_merge : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      err_cause == CAUSE_WRERR && err_detail == STREAM_WR_BASE + 8'(WR_MERGE));
  cp_wrerr_status : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      err_cause == CAUSE_WRERR && err_detail == STREAM_WR_BASE + 8'(WR_STATUS));
  cp_cause_abort : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_cause == CAUSE_ABORT);
  cp_resp_slverr : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (err_cause == CAUSE_RDERR || err_cause == CAUSE_WRERR) && err_resp == 2'b10);
  cp_resp_decerr : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (err_cause == CAUSE_RDERR || err_cause == CAUSE_WRERR) && err_resp == 2'b11);

  // Ring
  cp_job_zero_nnz : cover property (@(posedge i_clk) zero_nnz_done);
  cp_job_back_to_back : cover property (@(posedge i_clk) back_to_back);
  cp_ring_wrap : cover property (@(posedge i_clk) ring_wrap);
  cp_ring_above_4g : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      job_start && (cfg.desc_addr >> 32) != 0);

  // Reset
  cp_reset_traffic : cover property (@(posedge i_clk) reset_in_job);
  cp_csr_first_cycle : cover property (@(posedge i_clk) !rst_q && i_rst_n && csr_request);

  // Wide keys
  cp_key_above_32 : cover property (@(posedge i_clk) key_above_32);
  cp_key_bit_47 : cover property (@(posedge i_clk) key_bit_47);

  // Error or abort by phase
  cp_stop_fill : cover property (@(posedge i_clk) stop_recorded && stop_phase == PH_FILL);
  cp_stop_partition : cover property (@(posedge i_clk) stop_recorded && stop_phase == PH_PARTITION);
  cp_stop_compute : cover property (@(posedge i_clk) stop_recorded && stop_phase == PH_COMPUTE);
  cp_stop_merge : cover property (@(posedge i_clk) stop_recorded && stop_phase == PH_MERGE);

  // Reset by phase
  cp_reset_fill : cover property (@(posedge i_clk) reset_in_job && reset_phase == PH_FILL);
  cp_reset_partition : cover property (@(posedge i_clk) reset_in_job && reset_phase == PH_PARTITION);
  cp_reset_compute : cover property (@(posedge i_clk) reset_in_job && reset_phase == PH_COMPUTE);
  cp_reset_merge : cover property (@(posedge i_clk) reset_in_job && reset_phase == PH_MERGE);

  // Abort during the status write
  cp_abort_status : cover property (@(posedge i_clk) abort_in_status);
  cp_abort_status_cause : cover property (@(posedge i_clk) abort_in_status_cause);

  // Error registers over jobs
  cp_err_two_jobs : cover property (@(posedge i_clk) failed_twice);
  cp_err_cleared : cover property (@(posedge i_clk) err_cleared);

  // Resident rows
  cp_evict_return : cover property (@(posedge i_clk) evict_return);
  cp_row_moved : cover property (@(posedge i_clk) disable iff (!i_rst_n) c_move);
  cp_k1_two_windows : cover property (@(posedge i_clk) k1_two_windows);

  // Merge order
  cp_merge_in_order : cover property (@(posedge i_clk) merge_in_order);

endmodule
