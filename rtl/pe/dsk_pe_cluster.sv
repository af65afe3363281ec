// =============================================================================
// dsk_pe_cluster.sv : one cluster, front end and 16 lanes
// =============================================================================

module dsk_pe_cluster
  import dsk_pkg::*;
  import dsk_pe_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    // Only the format and size fields of the job configuration are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input dsk_job_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         i_stop,
    input logic         i_flush,

    // operation queue
    input  logic    i_op_valid,
    output logic    o_op_ready,
    input  dsk_op_t i_op,
    output logic    o_wend_valid,

    // row-cache read port
    output logic                     o_rc_req_valid,
    input  logic                     i_rc_req_ready,
    output dsk_rc_req_t              o_rc_req,
    input  logic                     i_rc_rsp_valid,
    input  logic        [LINE_W-1:0] i_rc_rsp_data,

    // accumulator access
    output logic                        o_acc_rd_valid,
    output logic           [SLOT_W-1:0] o_acc_rd_line,
    input  logic           [LINE_W-1:0] i_acc_rd_data,
    output logic                        o_acc_wr_valid,
    output dsk_acc_wr_t                 o_acc_wr,
    input  logic                        i_acc_hold,
    output logic                        o_drain_valid,
    input  logic                        i_drain_ready,
    output dsk_drain_req_t              o_drain,
    input  logic                        i_slot_free_valid,
    input  logic           [SLOT_W-1:0] i_slot_free,
    input  logic                        i_drain_busy,
    input  logic           [SLOT_W-1:0] i_drain_slot,
    input  logic           [ LPR_W-1:0] i_drain_done,

    output logic                o_perf_issue,
    output logic          [4:0] o_perf_lane_busy,
    output logic                o_perf_stall_row,
    output dsk_cl_state_e       o_cl_state
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned B_DEPTH = RC_CREDITS;
  localparam int unsigned B_PTR_W = $clog2(B_DEPTH);
  localparam int unsigned B_CNT_W = $clog2(B_DEPTH + 1);
  localparam int unsigned JOBQ_DEPTH = 2;
  localparam int unsigned JOBQ_CNT_W = $clog2(JOBQ_DEPTH + 1);
  localparam int unsigned JOB_W = $bits(fetch_job_t);
  localparam int unsigned OPQ_DEPTH = 16;
  localparam int unsigned OPQ_CNT_W = $clog2(OPQ_DEPTH + 1);
  localparam int unsigned PEND_DEPTH = 4;
  localparam int unsigned PEND_PTR_W = $clog2(PEND_DEPTH);
  localparam int unsigned PARK_DEPTH = 8;

  localparam int unsigned ISSUE_OP_W = $bits(issue_op_t);

  function automatic logic [PROD_W:0] count_ones(input logic [MAX_PROD-1:0] mask);
    logic [PROD_W:0] count;
    count = '0;
    for (int p = 0; p < MAX_PROD; p++) begin
      count = count + (PROD_W + 1)'(mask[p]);
    end
    return count;
  endfunction

  // ===========================================================================
  // Job configuration
  // ===========================================================================
  dsk_fmt_e                fmt_r;
  logic     [     K_W-1:0] k_r;
  logic     [   LPR_W-1:0] c_lines_r;
  logic     [   LPR_W-1:0] b_lines_r;
  logic     [         1:0] phase_mask_r;
  logic     [MAX_PROD-1:0] prod_mask_r;

  // Plain copies of the configuration, loaded in every cycle including reset,
  // so an operation in the first cycle after reset already sees the job.
  always_ff @(posedge i_clk) begin
    fmt_r     <= i_cfg.fmt;
    k_r       <= i_cfg.k;
    c_lines_r <= i_cfg.c_lines;
    b_lines_r <= i_cfg.b_lines;
    // cycles per B line: 1 for FP32, 2 for 16-bit data, 4 for 8-bit data
    unique case (i_cfg.fmt)
      FMT_FP32:           phase_mask_r <= 2'b00;
      FMT_BF16, FMT_FP16: phase_mask_r <= 2'b01;
      default:            phase_mask_r <= 2'b11;
    endcase
    unique case (i_cfg.prod_log2)
      2'd0:    prod_mask_r <= 4'b0001;
      2'd1:    prod_mask_r <= 4'b0011;
      default: prod_mask_r <= 4'b1111;
    endcase
  end

  // ===========================================================================
  // Operation intake
  // ===========================================================================
  logic       [MAX_PROD-1:0]             op_mask;
  logic       [    PROD_W:0]             op_n_valid;
  logic       [  BEAT_W-1:0]             op_lines;
  issue_op_t                             op_entry;
  logic                                  op_accept;
  logic                                  opq_push_ready;
  logic                                  park_ready;
  logic                                  queue_push;
  logic                                  queue_ready;
  logic                                  queue_ready_nxt;
  issue_op_t                             queue_op;
  fetch_job_t                            queue_job;
  logic                                  parked;

  fetch_job_t                            fetch_job;
  logic                                  fetch_push;
  logic                                  fetch_ready;
  logic                                  group_valid;
  logic       [MAX_PROD-1:0][LINE_W-1:0] next_line;
  logic                                  group_swap;

  always_comb begin
    op_mask    = i_op.valid & prod_mask_r;
    op_n_valid = count_ones(op_mask);
    op_lines   = '0;
    for (int p = 0; p < MAX_PROD; p++) begin
      if (op_mask[p]) begin
        op_lines = op_lines + BEAT_W'(b_lines_r);
      end
    end
    op_entry.kind    = i_op.kind;
    op_entry.slot    = i_op.slot;
    op_entry.valid   = op_mask;
    op_entry.n_valid = op_n_valid;
    op_entry.length  = (op_lines > BEAT_W'(c_lines_r)) ? op_lines : BEAT_W'(c_lines_r);
    op_entry.value   = i_op.value;
    op_entry.okey    = i_op.okey;
    op_entry.window  = i_op.window;
    op_entry.first_window = i_op.first_window;
    op_entry.last    = i_op.last;
    fetch_job.wpar   = i_op.wpar;
    fetch_job.key    = i_op.key_id;
    fetch_job.mask   = op_mask;
  end

  // Ready and every valid output are gated by the reset, because the flops
  // behind them clear only at the first edge of a synchronous reset. Ready
  // is a flop of the parking queue that also covers the room behind it.
  assign o_op_ready = i_rst_n && !i_stop && park_ready;
  assign op_accept  = i_op_valid && o_op_ready;
  assign fetch_push = queue_push && (queue_op.kind == OP_MAC) && (queue_op.n_valid != '0);

  // ===========================================================================
  // Parking queue
  // ===========================================================================
  // Work on a slot whose DRAIN has not been read out yet waits here, so the
  // operations on other slots reach the lanes meanwhile. The row requests
  // of a parked MAC are formed when it leaves the parking queue.
  dsk_pe_park #(
      .PARK_DEPTH(PARK_DEPTH)
  ) u_park (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_stop           (i_stop),
      .i_in_valid       (op_accept),
      .o_in_ready       (park_ready),
      .i_in_op          (op_entry),
      .i_in_job         (fetch_job),
      .o_out_valid      (queue_push),
      .i_out_ready      (queue_ready),
      .i_out_ready_nxt  (queue_ready_nxt),
      .o_out_op         (queue_op),
      .o_out_job        (queue_job),
      .i_slot_free_valid(i_slot_free_valid),
      .i_slot_free      (i_slot_free),
      .o_parked         (parked)
  );

  assign queue_ready = opq_push_ready && fetch_ready;

  // ===========================================================================
  // Row-cache requests
  // ===========================================================================
  fetch_job_t                             gen_job;
  logic        [     JOB_W-1:0]           jobq_data;
  logic                                   jobq_valid;
  logic        [JOBQ_CNT_W-1:0]           jobq_count;
  logic                                   gen_start;

  logic                                   gen_busy_r;
  logic                                   gen_wpar_r;
  logic        [  MAX_PROD-1:0][ID_W-1:0] gen_key_r;
  logic        [  MAX_PROD-1:0]           gen_mask_r;
  logic        [      PROD_W:0]           gen_prod_r;
  logic        [     LPR_W-1:0]           gen_group_r;
  logic        [      PROD_W:0]           gen_next;
  logic                                   gen_load;
  logic                                   gen_last;
  logic        [      PROD_W:0]           b_pop;

  logic                                   req_valid_r;
  dsk_rc_req_t                            req_r;
  logic        [   B_CNT_W-1:0]           reserved_r;

  // one entry per MAC operation with a valid product
  dsk_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOBQ_DEPTH)
  ) u_jobq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(fetch_push),
      .o_push_ready(fetch_ready),
      .i_push_data (queue_job),
      .o_pop_valid (jobq_valid),
      .i_pop_ready (gen_start),
      .o_pop_data  (jobq_data),
      .o_count     (jobq_count)
  );

  assign gen_job = fetch_job_t'(jobq_data);
  assign gen_start = jobq_valid && !i_stop && (!gen_busy_r || gen_last);

  // one line request per cycle, group by group, products in order
  assign gen_next = next_product(gen_mask_r, gen_prod_r + 1'b1);
  assign gen_load   = gen_busy_r && !i_stop && (!req_valid_r || i_rc_req_ready) &&
                      (reserved_r - B_CNT_W'(b_pop) < B_CNT_W'(B_DEPTH));
  assign gen_last   = gen_load && (gen_next == (PROD_W + 1)'(MAX_PROD)) &&
                      (gen_group_r == b_lines_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      gen_busy_r  <= 1'b0;
      gen_wpar_r  <= 1'b0;
      gen_key_r   <= '0;
      gen_mask_r  <= '0;
      gen_prod_r  <= '0;
      gen_group_r <= '0;
    end else begin
      if (gen_load) begin
        if (gen_next == (PROD_W + 1)'(MAX_PROD)) begin
          gen_prod_r  <= next_product(gen_mask_r, '0);
          gen_group_r <= gen_group_r + 1'b1;
        end else begin
          gen_prod_r <= gen_next;
        end
      end
      if (gen_last) begin
        gen_busy_r <= 1'b0;
      end
      if (gen_start) begin
        gen_busy_r  <= 1'b1;
        gen_wpar_r  <= gen_job.wpar;
        gen_key_r   <= gen_job.key;
        gen_mask_r  <= gen_job.mask;
        gen_prod_r  <= next_product(gen_job.mask, '0);
        gen_group_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      req_valid_r <= 1'b0;
      req_r       <= '0;
    end else if (gen_load) begin
      req_valid_r    <= 1'b1;
      req_r.wpar     <= gen_wpar_r;
      req_r.key_id   <= gen_key_r[gen_prod_r[PROD_W-1:0]];
      req_r.line     <= LINE_IDX_W'(gen_group_r);
      req_r.last_use <= (gen_group_r == b_lines_r - 1'b1);
    end else if (i_rc_req_ready) begin
      req_valid_r <= 1'b0;
    end
  end

  assign o_rc_req_valid = i_rst_n && req_valid_r;
  assign o_rc_req       = req_r;

  // ===========================================================================
  // B line buffer and group staging
  // ===========================================================================
  // Space is reserved when a request is formed and returned when its line
  // moves to the staging registers, so responses always find room. Each
  // entry carries the product of its line and whether it ends a group.
  logic [ B_DEPTH-1:0][LINE_W-1:0] b_mem_r;
  logic [ B_DEPTH-1:0][  PROD_W:0] b_tag_r;
  logic [ B_PTR_W-1:0]             b_wr_ptr_r;
  logic [ B_PTR_W-1:0]             b_rd_ptr_r;
  logic [ B_PTR_W-1:0]             tag_wr_ptr_r;
  logic [ B_CNT_W-1:0]             b_count_r;
  logic [MAX_PROD-1:0][LINE_W-1:0] next_line_r;
  logic                            next_full_r;

  // A line moves on while the staged group is free or leaves this cycle.
  assign b_pop = (PROD_W + 1)'((b_count_r != '0) && (!next_full_r || group_swap));

  always_ff @(posedge i_clk) begin
    if (i_rc_rsp_valid) begin
      b_mem_r[b_wr_ptr_r] <= i_rc_rsp_data;
    end
    if (gen_load) begin
      b_tag_r[tag_wr_ptr_r] <= {gen_next == (PROD_W + 1)'(MAX_PROD), gen_prod_r[PROD_W-1:0]};
    end
    if (b_pop != '0) begin
      next_line_r[b_tag_r[b_rd_ptr_r][PROD_W-1:0]] <= b_mem_r[b_rd_ptr_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      b_wr_ptr_r   <= '0;
      b_rd_ptr_r   <= '0;
      tag_wr_ptr_r <= '0;
      b_count_r    <= '0;
      reserved_r   <= '0;
      next_full_r  <= 1'b0;
    end else begin
      b_wr_ptr_r   <= b_wr_ptr_r + B_PTR_W'(i_rc_rsp_valid);
      b_rd_ptr_r   <= b_rd_ptr_r + B_PTR_W'(b_pop);
      tag_wr_ptr_r <= tag_wr_ptr_r + B_PTR_W'(gen_load);
      b_count_r    <= b_count_r + B_CNT_W'(i_rc_rsp_valid) - B_CNT_W'(b_pop);
      reserved_r   <= reserved_r + B_CNT_W'(gen_load) - B_CNT_W'(b_pop);
      if (group_swap) begin
        next_full_r <= 1'b0;
      end
      if ((b_pop != '0) && b_tag_r[b_rd_ptr_r][PROD_W]) begin
        next_full_r <= 1'b1;
      end
    end
  end

  assign group_valid = next_full_r;
  assign next_line   = next_line_r;

  // ===========================================================================
  // Operation queue
  // ===========================================================================
  logic                       opq_valid;
  logic                       opq_pop;
  logic      [ISSUE_OP_W-1:0] opq_data;
  issue_op_t                  head;
  logic      [ OPQ_CNT_W-1:0] opq_count;

  dsk_fifo #(
      .WIDTH(ISSUE_OP_W),
      .DEPTH(OPQ_DEPTH)
  ) u_opq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(queue_push),
      .o_push_ready(opq_push_ready),
      .i_push_data (queue_op),
      .o_pop_valid (opq_valid),
      .i_pop_ready (opq_pop),
      .o_pop_data  (opq_data),
      .o_count     (opq_count)
  );

  assign head = issue_op_t'(opq_data);

  // room after this cycle's pushes and pops, for the registered ready
  logic [ OPQ_CNT_W-1:0] opq_count_nxt;
  logic [JOBQ_CNT_W-1:0] jobq_count_nxt;

  assign opq_count_nxt   = opq_count + OPQ_CNT_W'(queue_push && opq_push_ready) -
                           OPQ_CNT_W'(opq_valid && opq_pop);
  assign jobq_count_nxt  = jobq_count + JOBQ_CNT_W'(fetch_push && fetch_ready) -
                           JOBQ_CNT_W'(jobq_valid && gen_start);
  assign queue_ready_nxt = (opq_count_nxt != OPQ_CNT_W'(OPQ_DEPTH)) &&
                           (jobq_count_nxt != JOBQ_CNT_W'(JOBQ_DEPTH));

  // ===========================================================================
  // Issue
  // ===========================================================================
  logic           [  LANE_STAGES:0]             ctl_valid_r;
  logic           [  LANE_STAGES:0][SLOT_W-1:0] ctl_line_r;
  logic           [LANE_STAGES-1:0][SLOT_W-1:0] ctl_slot_r;
  logic                                         front_advance;
  logic                                         conflict_r;
  logic                                         conflict_nxt;
  logic                                         owed_r;
  logic                                         slot_stall;
  logic                                         owed_nxt;
  logic           [     SLOT_W-1:0]             owed_line;
  logic           [     SLOT_W-1:0]             owed_slot;
  logic           [   FWD_TAPS-1:0]             fwd_nxt;
  logic           [   FWD_TAPS-1:0]             r6_fwd_r;
  logic           [   FWD_TAPS-1:0]             r7_fwd_r;
  logic                                         slot_in_flight;

  logic           [     BEAT_W-1:0]             beat_r;
  logic                                         head_mac;
  logic                                         head_drain;
  logic                                         compute;
  logic                                         group_start;
  logic                                         lines_ready;
  logic                                         mac_go;
  logic                                         mac_step;
  logic                                         op_done;
  logic                                         drain_clear;
  logic                                         drain_take;
  logic                                         wend_take;
  logic                                         stall_row;
  logic           [      LANES-1:0]             lane_mask;

  logic           [ PEND_DEPTH-1:0]             pend_valid_r;
  logic           [ PEND_DEPTH-1:0][SLOT_W-1:0] pend_slot_r;
  logic           [ PEND_PTR_W-1:0]             pend_wr_ptr_r;
  logic           [ PEND_PTR_W-1:0]             pend_rd_ptr_r;
  logic                                         pend_push;
  logic                                         slot_wait;
  logic                                         slot_clear;

  logic                                         drain_valid_r;
  dsk_drain_req_t                               drain_r;
  logic                                         wend_r;

  logic           [            1:0]             r0_phase;
  logic           [      LANES-1:0]             r0_lanes;
  logic           [   MAX_PROD-1:0]             r0_mask;
  logic           [      VAL_W-1:0]             r0_value;
  logic           [   MAX_PROD-1:0][LINE_W-1:0] cur_line_r;

  // A DRAIN of the head's slot still awaits read-out
  always_comb begin
    slot_wait = 1'b0;
    for (int i = 0; i < PEND_DEPTH; i++) begin
      if (pend_valid_r[i] && (pend_slot_r[i] == head.slot)) begin
        slot_wait = 1'b1;
      end
    end
  end

  // A DRAIN waits only for writes to its own slot.
  always_comb begin
    slot_in_flight = 1'b0;
    for (int s = 0; s < LANE_STAGES; s++) begin
      if (ctl_valid_r[s] && (ctl_slot_r[s] == head.slot)) begin
        slot_in_flight = 1'b1;
      end
    end
  end

  assign head_mac    = opq_valid && (head.kind == OP_MAC);
  assign head_drain  = opq_valid && ((head.kind == OP_DRAIN) || (head.kind == OP_MARK));
  assign compute     = (beat_r < BEAT_W'(c_lines_r));
  assign group_start = compute && ((beat_r[1:0] & phase_mask_r) == 2'b00);
  assign lines_ready = (head.n_valid == '0) || group_valid;
  assign mac_go      = head_mac && !i_stop && front_advance;
  assign mac_step    = mac_go && (!group_start || lines_ready);
  assign op_done     = mac_step && (beat_r == head.length - 1'b1);
  assign stall_row   = mac_go && group_start && !lines_ready;
  assign slot_clear  = !slot_in_flight && !slot_wait && !pend_valid_r[pend_wr_ptr_r];
  assign drain_clear = (head.kind == OP_MARK) || slot_clear;
  assign drain_take  = head_drain && !i_stop && drain_clear && (!drain_valid_r || i_drain_ready);
  assign wend_take   = opq_valid && (head.kind == OP_WEND) && !i_stop;
  assign opq_pop     = op_done || drain_take || wend_take;
  assign group_swap  = mac_step && group_start && (head.n_valid != '0);
  assign pend_push   = drain_take && (head.kind == OP_DRAIN);

  // lanes whose feature is below k
  always_comb begin
    logic signed [K_W+1:0] remaining;
    remaining = $signed({2'b00, k_r}) - $signed((K_W + 2)'({beat_r, 4'd0}));
    if (remaining >= (K_W + 2)'(LANES)) begin
      lane_mask = '1;
    end else if (remaining <= 0) begin
      lane_mask = '0;
    end else begin
      lane_mask = LANES'((17'd1 << remaining[4:0]) - 17'd1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      beat_r <= '0;
    end else if (op_done) begin
      beat_r <= '0;
    end else if (mac_step) begin
      beat_r <= beat_r + 1'b1;
    end
  end

  // lines of the current group
  always_ff @(posedge i_clk) begin
    if (group_swap) begin
      cur_line_r <= next_line;
    end
  end

  always_ff @(posedge i_clk) begin
    if (front_advance) begin
      r0_phase <= beat_r[1:0] & phase_mask_r;
      r0_lanes <= lane_mask;
      r0_mask  <= head.valid;
      r0_value <= head.value;
    end
  end

  // ===========================================================================
  // Drains awaiting read-out
  // ===========================================================================
  // dsk_acc reads out drains in order and frees each slot after its last
  // line, so the entries retire in push order.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pend_valid_r  <= '0;
      pend_wr_ptr_r <= '0;
      pend_rd_ptr_r <= '0;
    end else begin
      if (i_slot_free_valid) begin
        pend_valid_r[pend_rd_ptr_r] <= 1'b0;
        pend_rd_ptr_r               <= pend_rd_ptr_r + 1'b1;
      end
      if (pend_push) begin
        pend_valid_r[pend_wr_ptr_r] <= 1'b1;
        pend_wr_ptr_r               <= pend_wr_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pend_push) begin
      pend_slot_r[pend_wr_ptr_r] <= head.slot;
    end
  end

  // ===========================================================================
  // Beat control pipeline
  // ===========================================================================
  // r0..r5 stall together while the read in r5 waits, and r6 onward never
  // stalls because the accumulator data arrives at a fixed time. The
  // same-line check for the beat that sits in r5 next cycle is made one
  // cycle early, so the stall is a hold input and one flop.
  // A beat on a slot whose DRAIN is still being read out waits in r5 until
  // dsk_acc has read its line, so a reused slot starts from zero line by
  // line and the operations behind it are held only as long as the drain
  // runs ahead. The check uses the drain progress of the previous cycle,
  // which can only hold a beat one cycle longer than needed.
  assign owed_line = front_advance ? ctl_line_r[READ_STAGE-1] : ctl_line_r[READ_STAGE];
  assign owed_slot = front_advance ? ctl_slot_r[READ_STAGE-1] : ctl_slot_r[READ_STAGE];

  always_comb begin
    owed_nxt = 1'b0;
    for (int i = 0; i < PEND_DEPTH; i++) begin
      if (pend_valid_r[i] && (pend_slot_r[i] == owed_slot)) begin
        owed_nxt = 1'b1;
      end
    end
    if (i_drain_busy && (i_drain_slot == owed_slot)
        && ((owed_line - owed_slot) < SLOT_W'(i_drain_done))) begin
      owed_nxt = 1'b0;
    end
    if (i_slot_free_valid && (i_slot_free == owed_slot)) begin
      owed_nxt = 1'b0;
    end
  end

  always_comb begin
    conflict_nxt = 1'b0;
    for (int d = 1; d < SAME_LINE_DIST; d++) begin
      if (front_advance) begin
        if (ctl_valid_r[READ_STAGE+d-1] &&
            (ctl_line_r[READ_STAGE+d-1] == ctl_line_r[READ_STAGE-1])) begin
          conflict_nxt = 1'b1;
        end
      end else if ((d > 1) && ctl_valid_r[READ_STAGE+d-1] &&
                   (ctl_line_r[READ_STAGE+d-1] == ctl_line_r[READ_STAGE])) begin
        conflict_nxt = 1'b1;
      end
    end
  end

  // forwarding taps for the beat read this cycle
  always_comb begin
    for (int t = 0; t < FWD_TAPS; t++) begin
      fwd_nxt[t] = ctl_valid_r[READ_STAGE+SAME_LINE_DIST+t] &&
                   (ctl_line_r[READ_STAGE+SAME_LINE_DIST+t] == ctl_line_r[READ_STAGE]);
    end
  end

  assign front_advance = !(ctl_valid_r[READ_STAGE] && (i_acc_hold || conflict_r || owed_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ctl_valid_r <= '0;
      ctl_line_r  <= '0;
      ctl_slot_r  <= '0;
      conflict_r  <= 1'b0;
      owed_r      <= 1'b0;
      r6_fwd_r    <= '0;
      r7_fwd_r    <= '0;
    end else begin
      conflict_r <= conflict_nxt;
      owed_r     <= owed_nxt;
      if (front_advance) begin
        ctl_valid_r[0] <= mac_step && compute;
        ctl_line_r[0]  <= head.slot + SLOT_W'(beat_r);
        ctl_slot_r[0]  <= head.slot;
        for (int s = 1; s <= READ_STAGE; s++) begin
          ctl_valid_r[s] <= ctl_valid_r[s-1];
          ctl_line_r[s]  <= ctl_line_r[s-1];
          ctl_slot_r[s]  <= ctl_slot_r[s-1];
        end
      end
      ctl_valid_r[READ_STAGE+1] <= ctl_valid_r[READ_STAGE] && front_advance;
      ctl_line_r[READ_STAGE+1]  <= ctl_line_r[READ_STAGE];
      ctl_slot_r[READ_STAGE+1]  <= ctl_slot_r[READ_STAGE];
      for (int s = READ_STAGE + 2; s <= LANE_STAGES; s++) begin
        ctl_valid_r[s] <= ctl_valid_r[s-1];
        ctl_line_r[s]  <= ctl_line_r[s-1];
      end
      for (int s = READ_STAGE + 2; s < LANE_STAGES; s++) begin
        ctl_slot_r[s] <= ctl_slot_r[s-1];
      end
      r6_fwd_r <= (ctl_valid_r[READ_STAGE] && front_advance) ? fwd_nxt : '0;
      r7_fwd_r <= r6_fwd_r;
    end
  end

  // The read is offered from flops alone. dsk_acc takes it only while hold
  // is low, and r0 to r5 stall on hold, so a refused read stays in r5.
  assign o_acc_rd_valid = i_rst_n && ctl_valid_r[READ_STAGE] && !conflict_r && !owed_r;
  assign o_acc_rd_line  = ctl_line_r[READ_STAGE];
  logic [LINE_W-1:0] wr_data;

  assign o_acc_wr_valid = i_rst_n && ctl_valid_r[LANE_STAGES];
  assign o_acc_wr.line  = ctl_line_r[LANE_STAGES];
  assign o_acc_wr.data  = wr_data;

  // ===========================================================================
  // Lanes
  // ===========================================================================
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [  WORD_W-1:0] b_word;
    logic [MAX_PROD-1:0] valid;
    logic [         5:0] element;

    always_comb begin
      element = {r0_phase, 4'(l)};
      unique case (fmt_r)
        FMT_FP32: begin
          b_word = cur_line_r[0][32*l+:32];
        end
        FMT_BF16, FMT_FP16: begin
          b_word = {cur_line_r[1][16*element[4:0]+:16], cur_line_r[0][16*element[4:0]+:16]};
        end
        default: begin
          b_word = {
            cur_line_r[3][8*element+:8],
            cur_line_r[2][8*element+:8],
            cur_line_r[1][8*element+:8],
            cur_line_r[0][8*element+:8]
          };
        end
      endcase
      valid = r0_lanes[l] ? r0_mask : '0;
    end

    dsk_pe_lane u_lane (
        .i_clk    (i_clk),
        .i_advance(front_advance),
        .i_fmt    (fmt_r),
        .i_a      (r0_value),
        .i_b      (b_word),
        .i_valid  (valid),
        .i_acc    (i_acc_rd_data[WORD_W*l+:WORD_W]),
        .i_fwd    (r7_fwd_r),
        .o_result (wr_data[WORD_W*l+:WORD_W])
    );
  end

  // ===========================================================================
  // Drain, window end and counters
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      drain_valid_r <= 1'b0;
      drain_r       <= '0;
      wend_r        <= 1'b0;
    end else begin
      if (drain_take) begin
        drain_valid_r        <= 1'b1;
        drain_r.mark         <= (head.kind == OP_MARK);
        drain_r.slot         <= head.slot;
        drain_r.okey         <= head.okey;
        drain_r.window       <= head.window;
        drain_r.first_window <= head.first_window;
        drain_r.last         <= head.last;
      end else if (i_drain_ready) begin
        drain_valid_r <= 1'b0;
      end
      wend_r <= wend_take;
    end
  end

  assign o_drain_valid = i_rst_n && drain_valid_r;
  assign o_drain       = drain_r;
  assign o_wend_valid  = i_rst_n && wend_r;

  // cluster state for the lane-idle counters
  dsk_cl_state_e cl_state;
  dsk_cl_state_e cl_state_r;

  // A beat held in r5 for a drain counts as SLOT also when the head has
  // moved on, because nothing behind it can run.
  assign slot_stall = ctl_valid_r[READ_STAGE] && owed_r;

  always_comb begin
    cl_state = CL_EMPTY;
    if (head_mac) begin
      if (mac_step) begin
        cl_state = CL_BUSY;
      end else if (stall_row) begin
        cl_state = CL_WAITB;
      end else if (slot_stall && !i_stop) begin
        cl_state = CL_SLOT;
      end else begin
        cl_state = CL_HOLD;
      end
    end else if (slot_stall) begin
      cl_state = CL_SLOT;
    end else if (head_drain) begin
      cl_state = CL_DRAIN;
    end else if (parked) begin
      cl_state = CL_SLOT;
    end
  end

  logic       perf_issue_r;
  logic [4:0] perf_lanes_r;
  logic       perf_stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      perf_issue_r <= 1'b0;
      perf_lanes_r <= '0;
      perf_stall_r <= 1'b0;
      cl_state_r   <= CL_EMPTY;
    end else begin
      perf_issue_r <= mac_step && compute;
      perf_lanes_r <= '0;
      if (mac_step && compute && (head.valid != '0)) begin
        perf_lanes_r <= 5'($countones(lane_mask));
      end
      perf_stall_r <= stall_row;
      cl_state_r   <= cl_state;
    end
  end

  assign o_perf_issue     = i_rst_n && perf_issue_r;
  assign o_perf_lane_busy = i_rst_n ? perf_lanes_r : '0;
  assign o_perf_stall_row = i_rst_n && perf_stall_r;
  assign o_cl_state       = i_rst_n ? cl_state_r : CL_EMPTY;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic line_conflict;
  logic [B_CNT_W:0] outstanding;
  assign outstanding = (B_CNT_W + 1)'(reserved_r) - (B_CNT_W + 1)'(b_count_r) -
                       (B_CNT_W + 1)'(req_valid_r);

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_rc_rsp_valid |-> (outstanding != '0) && (b_count_r < B_CNT_W'(B_DEPTH)));
  a_reserved_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved_r <= B_CNT_W'(B_DEPTH));
  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outstanding <= (B_CNT_W + 1)'(RC_CREDITS));
  a_pop_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) B_CNT_W'(b_pop) <= b_count_r);
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_rc_req_valid && !i_rc_req_ready |=> o_rc_req_valid && $stable(
      o_rc_req
  ));
  a_jobq_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jobq_count <= JOBQ_CNT_W'(JOBQ_DEPTH));
  a_take_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) group_swap |-> group_valid);

  always_comb begin
    line_conflict = 1'b0;
    for (int s = READ_STAGE + 1; s < READ_STAGE + SAME_LINE_DIST; s++) begin
      if (ctl_valid_r[s] && (ctl_line_r[s] == ctl_line_r[READ_STAGE])) begin
        line_conflict = 1'b1;
      end
    end
  end

  a_drain_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_drain_valid && !i_drain_ready |=> o_drain_valid && $stable(
      o_drain
  ));
  a_read_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_acc_rd_valid && !i_acc_hold) == (ctl_valid_r[READ_STAGE] && front_advance));
  a_held_read_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_acc_rd_valid && i_acc_hold |=> ctl_valid_r[READ_STAGE] && $stable(
      o_acc_rd_line
  ));
  a_conflict_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    ctl_valid_r[READ_STAGE] |-> (conflict_r == line_conflict));
  a_drain_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (drain_take && (head.kind == OP_DRAIN)) |-> !slot_in_flight);
  a_opq_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) opq_count <= OPQ_CNT_W'(OPQ_DEPTH));
  a_length_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_mac |-> (head.length != '0) && (head.length <= BEAT_W'(32)));
  a_slot_free_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_slot_free_valid |-> pend_valid_r[pend_rd_ptr_r] &&
                          (i_slot_free == pend_slot_r[pend_rd_ptr_r]));
  a_one_drain_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) pend_push |-> !slot_wait);
  a_fwd_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(r7_fwd_r));

  // Two reads of one line are never closer than the same-line distance.
  logic read_taken;
  assign read_taken = o_acc_rd_valid && !i_acc_hold;

  for (genvar d = 1; d < SAME_LINE_DIST; d++) begin : g_distance
    a_same_line_distance :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) read_taken |-> !($past(
        read_taken, d
    ) && ($past(
        o_acc_rd_line, d
    ) == o_acc_rd_line)));
  end

  initial begin
    a_add_latency : assert (L_ADD <= L_ADD_MAX);
    a_acc_timing : assert (ACC_STAGE == READ_STAGE + ACC_RD_LAT);
    a_fwd_taps : assert ((FWD_TAPS >= 1) && (SAME_LINE_DIST + FWD_TAPS == L_ADD));
  end
`endif

endmodule
