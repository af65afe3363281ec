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

    output logic       o_perf_issue,
    output logic [4:0] o_perf_lane_busy,
    output logic       o_perf_stall_row
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned B_DEPTH = RC_CREDITS;
  localparam int unsigned B_PTR_W = $clog2(B_DEPTH);
  localparam int unsigned B_CNT_W = $clog2(B_DEPTH + 1);
  localparam int unsigned OPQ_DEPTH = 16;
  localparam int unsigned OPQ_CNT_W = $clog2(OPQ_DEPTH + 1);
  localparam int unsigned BEAT_W = LPR_W + 2;
  localparam int unsigned PROD_W = $clog2(MAX_PROD);

  typedef struct packed {
    dsk_op_kind_e        kind;
    logic [SLOT_W-1:0]   slot;
    logic [MAX_PROD-1:0] valid;
    logic [PROD_W:0]     n_valid;
    logic [BEAT_W-1:0]   length;
    logic [VAL_W-1:0]    value;
    logic [KEY_W-1:0]    okey;
    logic [WIN_W-1:0]    window;
    logic                last;
  } issue_op_t;

  localparam int unsigned ISSUE_OP_W = $bits(issue_op_t);

  function automatic logic [PROD_W:0] count_ones(input logic [MAX_PROD-1:0] mask);
    logic [PROD_W:0] count;
    count = '0;
    for (int p = 0; p < MAX_PROD; p++) begin
      count = count + (PROD_W + 1)'(mask[p]);
    end
    return count;
  endfunction

  // Lowest product of mask at or above index from
  function automatic logic [PROD_W:0] next_product(input logic [MAX_PROD-1:0] mask,
                                                   input logic [PROD_W:0] from);
    logic [PROD_W:0] found;
    found = (PROD_W + 1)'(MAX_PROD);
    for (int p = MAX_PROD - 1; p >= 0; p--) begin
      if (mask[p] && ((PROD_W + 1)'(p) >= from)) begin
        found = (PROD_W + 1)'(p);
      end
    end
    return found;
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
  // Operation intake and row-cache requests
  // ===========================================================================
  logic        [MAX_PROD-1:0]           op_mask;
  logic        [    PROD_W:0]           op_n_valid;
  logic        [  BEAT_W-1:0]           op_lines;
  issue_op_t                            op_entry;
  logic                                 op_accept;
  logic                                 opq_push_ready;

  logic                                 gen_busy_r;
  logic                                 gen_wpar_r;
  logic        [MAX_PROD-1:0][ID_W-1:0] gen_key_r;
  logic        [MAX_PROD-1:0]           gen_mask_r;
  logic        [    PROD_W:0]           gen_prod_r;
  logic        [   LPR_W-1:0]           gen_group_r;
  logic        [    PROD_W:0]           gen_next;
  logic                                 gen_load;
  logic                                 gen_last;
  logic        [    PROD_W:0]           b_pop;

  logic                                 req_valid_r;
  dsk_rc_req_t                          req_r;
  logic        [ B_CNT_W-1:0]           reserved_r;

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
    op_entry.last    = i_op.last;
  end

  // one line request per cycle, group by group, products in order
  assign gen_next = next_product(gen_mask_r, gen_prod_r + 1'b1);
  assign gen_load   = gen_busy_r && !i_stop && (!req_valid_r || i_rc_req_ready) &&
                      (reserved_r - B_CNT_W'(b_pop) < B_CNT_W'(B_DEPTH));
  assign gen_last   = gen_load && (gen_next == (PROD_W + 1)'(MAX_PROD)) &&
                      (gen_group_r == b_lines_r - 1'b1);
  // Ready and every valid output are gated by the reset, because the flops
  // behind them clear only at the first edge of a synchronous reset.
  assign o_op_ready = i_rst_n && !i_stop && opq_push_ready && (!gen_busy_r || gen_last);
  assign op_accept = i_op_valid && o_op_ready;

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
      if (op_accept && (i_op.kind == OP_MAC) && (op_n_valid != '0)) begin
        gen_busy_r  <= 1'b1;
        gen_wpar_r  <= i_op.wpar;
        gen_key_r   <= i_op.key_id;
        gen_mask_r  <= op_mask;
        gen_prod_r  <= next_product(op_mask, '0);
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
  logic                            group_swap;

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
      .i_push_valid(op_accept),
      .o_push_ready(opq_push_ready),
      .i_push_data (op_entry),
      .o_pop_valid (opq_valid),
      .i_pop_ready (opq_pop),
      .o_pop_data  (opq_data),
      .o_count     (opq_count)
  );

  assign head = issue_op_t'(opq_data);

  // ===========================================================================
  // Issue
  // ===========================================================================
  logic           [LANE_STAGES:0]             ctl_valid_r;
  logic           [LANE_STAGES:0][SLOT_W-1:0] ctl_line_r;
  logic                                       front_advance;
  logic                                       line_conflict;
  logic                                       pipe_empty;

  logic           [   BEAT_W-1:0]             beat_r;
  logic                                       head_mac;
  logic                                       head_drain;
  logic                                       compute;
  logic                                       group_start;
  logic                                       lines_ready;
  logic                                       mac_step;
  logic                                       op_done;
  logic                                       drain_take;
  logic                                       wend_take;
  logic                                       stall_row;
  logic           [    LANES-1:0]             lane_mask;

  logic                                       drain_valid_r;
  dsk_drain_req_t                             drain_r;
  logic                                       wend_r;

  logic           [          1:0]             r0_phase;
  logic           [    LANES-1:0]             r0_lanes;
  logic           [ MAX_PROD-1:0]             r0_mask;
  logic           [    VAL_W-1:0]             r0_value;
  logic           [ MAX_PROD-1:0][LINE_W-1:0] cur_line_r;

  assign head_mac    = opq_valid && (head.kind == OP_MAC);
  assign head_drain  = opq_valid && ((head.kind == OP_DRAIN) || (head.kind == OP_MARK));
  assign compute     = (beat_r < BEAT_W'(c_lines_r));
  assign group_start = compute && ((beat_r[1:0] & phase_mask_r) == 2'b00);
  assign lines_ready = (head.n_valid == '0) || next_full_r;
  assign mac_step    = head_mac && !i_stop && front_advance && (!group_start || lines_ready);
  assign op_done     = mac_step && (beat_r == head.length - 1'b1);
  assign stall_row   = head_mac && !i_stop && front_advance && group_start && !lines_ready;
  assign pipe_empty  = (ctl_valid_r[LANE_STAGES-1:0] == '0);
  assign drain_take  = head_drain && !i_stop && pipe_empty && (!drain_valid_r || i_drain_ready);
  assign wend_take   = opq_valid && (head.kind == OP_WEND) && !i_stop;
  assign opq_pop     = op_done || drain_take || wend_take;
  assign group_swap  = mac_step && group_start && (head.n_valid != '0);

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
      cur_line_r <= next_line_r;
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
  // Beat control pipeline
  // ===========================================================================
  // r0..r5 stall together while the read in r5 waits, and r6 onward never
  // stalls because the accumulator data arrives at a fixed time.
  always_comb begin
    line_conflict = 1'b0;
    for (int s = READ_STAGE + 1; s < LANE_STAGES; s++) begin
      if (ctl_valid_r[s] && (ctl_line_r[s] == ctl_line_r[READ_STAGE])) begin
        line_conflict = 1'b1;
      end
    end
  end

  assign front_advance = !(ctl_valid_r[READ_STAGE] && (i_acc_hold || line_conflict));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ctl_valid_r <= '0;
      ctl_line_r  <= '0;
    end else begin
      if (front_advance) begin
        ctl_valid_r[0] <= mac_step && compute;
        ctl_line_r[0]  <= head.slot + SLOT_W'(beat_r);
        for (int s = 1; s <= READ_STAGE; s++) begin
          ctl_valid_r[s] <= ctl_valid_r[s-1];
          ctl_line_r[s]  <= ctl_line_r[s-1];
        end
      end
      ctl_valid_r[READ_STAGE+1] <= ctl_valid_r[READ_STAGE] && front_advance;
      ctl_line_r[READ_STAGE+1]  <= ctl_line_r[READ_STAGE];
      for (int s = READ_STAGE + 2; s <= LANE_STAGES; s++) begin
        ctl_valid_r[s] <= ctl_valid_r[s-1];
        ctl_line_r[s]  <= ctl_line_r[s-1];
      end
    end
  end

  assign o_acc_rd_valid = i_rst_n && ctl_valid_r[READ_STAGE] && front_advance;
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
        drain_valid_r  <= 1'b1;
        drain_r.mark   <= (head.kind == OP_MARK);
        drain_r.slot   <= head.slot;
        drain_r.okey   <= head.okey;
        drain_r.window <= head.window;
        drain_r.last   <= head.last;
      end else if (i_drain_ready) begin
        drain_valid_r <= 1'b0;
      end
      wend_r <= wend_take;
    end
  end

  assign o_drain_valid = i_rst_n && drain_valid_r;
  assign o_drain       = drain_r;
  assign o_wend_valid  = i_rst_n && wend_r;

  logic       perf_issue_r;
  logic [4:0] perf_lanes_r;
  logic       perf_stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      perf_issue_r <= 1'b0;
      perf_lanes_r <= '0;
      perf_stall_r <= 1'b0;
    end else begin
      perf_issue_r <= mac_step && compute;
      perf_lanes_r <= '0;
      if (mac_step && compute && (head.valid != '0)) begin
        perf_lanes_r <= 5'($countones(lane_mask));
      end
      perf_stall_r <= stall_row;
    end
  end

  assign o_perf_issue     = i_rst_n && perf_issue_r;
  assign o_perf_lane_busy = i_rst_n ? perf_lanes_r : '0;
  assign o_perf_stall_row = i_rst_n && perf_stall_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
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
  a_drain_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_drain_valid && !i_drain_ready |=> o_drain_valid && $stable(
      o_drain
  ));
  a_read_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acc_rd_valid |-> !i_acc_hold);
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acc_rd_valid |-> !line_conflict);
  a_drain_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_take |-> (ctl_valid_r[LANE_STAGES-1:0] == '0));
  a_opq_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) opq_count <= OPQ_CNT_W'(OPQ_DEPTH));
  a_length_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_mac |-> (head.length != '0) && (head.length <= BEAT_W'(32)));
  initial begin
    a_add_latency : assert (L_ADD <= L_ADD_MAX);
    a_acc_timing : assert (ACC_STAGE == READ_STAGE + ACC_RD_LAT);
  end
`endif

endmodule
