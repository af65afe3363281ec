// =============================================================================
// dsk_cmd_count.sv : 64-bit performance counters with read capture
// =============================================================================

module dsk_cmd_count
  import dsk_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    localparam int unsigned CNT_BITS   = 64
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_run,
    input  dsk_perf_t        i_perf,
    input  logic      [ 4:0] i_index,
    input  logic             i_high,
    input  logic             i_capture,
    output logic      [31:0] o_rdata
);

  logic [N_COUNTERS-1:0][CNT_BITS-1:0] count_r;
  logic [N_COUNTERS-1:0][        31:0] high_r;
  logic [N_COUNTERS-1:0][CNT_BITS-1:0] incr;
  logic                                started_r;
  logic [  CNT_BITS-1:0]               elapsed_r;

  // Cluster-cycle counters of the ACTIVE span run ahead in their own
  // registers and are copied out at each merge write, because the span only
  // ends at the last merge write of the job.
  localparam int unsigned N_SPAN = 6;
  localparam int unsigned CL_CNT_W = $clog2(MAX_CLUSTERS + 1);

  // IDLE_SLOT was added after C_EVICT and C_MOVE, so it sits apart from the
  // other span counters.
  function automatic int span_index(input int span);
    return (span < (N_SPAN - 1)) ? int'(CNT_IDLE_WINDOW) + span : int'(CNT_IDLE_SLOT);
  endfunction

  logic [  N_SPAN-1:0][CNT_BITS-1:0] span_r;
  logic [  N_SPAN-1:0][CL_CNT_W-1:0] span_incr;
  logic [CL_CNT_W-1:0]               n_empty;
  logic [CL_CNT_W-1:0]               n_waitb;
  logic [CL_CNT_W-1:0]               n_hold;
  logic [CL_CNT_W-1:0]               n_drain;
  logic [CL_CNT_W-1:0]               n_slot;
  logic                              all_empty;

  // ---------------------------------------------------------------------------
  // Cluster states
  // ---------------------------------------------------------------------------
  always_comb begin
    n_empty = '0;
    n_waitb = '0;
    n_hold  = '0;
    n_drain = '0;
    n_slot  = '0;
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      n_empty = n_empty + CL_CNT_W'(i_perf.cl_state[c] == CL_EMPTY);
      n_waitb = n_waitb + CL_CNT_W'(i_perf.cl_state[c] == CL_WAITB);
      n_hold  = n_hold + CL_CNT_W'(i_perf.cl_state[c] == CL_HOLD);
      n_drain = n_drain + CL_CNT_W'(i_perf.cl_state[c] == CL_DRAIN);
      n_slot  = n_slot + CL_CNT_W'(i_perf.cl_state[c] == CL_SLOT);
    end
    all_empty = (n_empty == CL_CNT_W'(N_CLUSTERS));
  end

  // CNT_IDLE_WINDOW to CNT_IDLE_DRAIN, then CNT_IDLE_SLOT
  assign span_incr[0] = all_empty ? n_empty : '0;
  assign span_incr[1] = all_empty ? '0 : n_empty;
  assign span_incr[2] = n_waitb;
  assign span_incr[3] = n_hold;
  assign span_incr[4] = n_drain;
  assign span_incr[5] = n_slot;

  // ---------------------------------------------------------------------------
  // Increments per counter
  // ---------------------------------------------------------------------------
  always_comb begin
    incr                  = '0;
    incr[CNT_CYCLES]      = CNT_BITS'(1);
    incr[CNT_LANE_BUSY]   = CNT_BITS'(i_perf.lane_busy);
    incr[CNT_B_ROWS]      = CNT_BITS'(i_perf.row_fetch);
    incr[CNT_B_LINES]     = i_perf.row_fetch ? CNT_BITS'(i_perf.line_fetch) : '0;
    incr[CNT_WIN_KEYS]    = i_perf.win_close ? CNT_BITS'(i_perf.win_keys) : '0;
    incr[CNT_WINDOWS]     = CNT_BITS'(i_perf.win_close);
    incr[CNT_CLOSE_NNZ]   = CNT_BITS'(i_perf.win_close && (i_perf.close_cause == CLOSE_NNZ));
    incr[CNT_CLOSE_BCAP]  = CNT_BITS'(i_perf.win_close && (i_perf.close_cause == CLOSE_BCAP));
    incr[CNT_CLOSE_CCAP]  = CNT_BITS'(i_perf.win_close && (i_perf.close_cause == CLOSE_CCAP));
    incr[CNT_CLOSE_HASH]  = CNT_BITS'(i_perf.win_close && (i_perf.close_cause == CLOSE_HASH));
    incr[CNT_STALL_COORD] = CNT_BITS'(i_perf.stall_coord);
    incr[CNT_STALL_QUEUE] = CNT_BITS'(i_perf.stall_queue);
    incr[CNT_STALL_SLOT]  = CNT_BITS'(i_perf.stall_slot);
    incr[CNT_STALL_ROW]   = CNT_BITS'(i_perf.stall_row);
    incr[CNT_STALL_DRAIN] = CNT_BITS'(i_perf.stall_drain);
    incr[CNT_MERGES]      = CNT_BITS'(i_perf.merge_write);
    incr[CNT_RD_BEATS]    = CNT_BITS'(i_perf.rd_beat);
    incr[CNT_C_EVICT]     = CNT_BITS'(i_perf.c_evict);
    incr[CNT_C_MOVE]      = CNT_BITS'(i_perf.c_move);
  end

  function automatic logic span_counter(input int index);
    return (index == int'(CNT_ACTIVE)) || (index == int'(CNT_IDLE_SLOT))
           || ((index >= int'(CNT_IDLE_WINDOW)) && (index <= int'(CNT_IDLE_DRAIN)));
  endfunction

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // ACTIVE and the span counters are loaded, not counted: they take the
  // cycles from the first issue up to and including each merge write, so
  // they end at the last one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r   <= '0;
      started_r <= 1'b0;
      elapsed_r <= '0;
      span_r    <= '0;
    end else if (i_run) begin
      for (int i = 0; i < N_COUNTERS; i++) begin
        if (!span_counter(i)) begin
          count_r[i] <= count_r[i] + incr[i];
        end
      end

      if (started_r) begin
        elapsed_r <= elapsed_r + 1'b1;
        if (i_perf.merge_write) begin
          count_r[CNT_ACTIVE] <= elapsed_r + 1'b1;
        end
      end else if (i_perf.issue) begin
        started_r <= 1'b1;
        elapsed_r <= CNT_BITS'(1);
      end

      if (started_r || i_perf.issue) begin
        for (int s = 0; s < N_SPAN; s++) begin
          span_r[s] <= span_r[s] + CNT_BITS'(span_incr[s]);
        end
        if (started_r && i_perf.merge_write) begin
          for (int s = 0; s < N_SPAN; s++) begin
            count_r[span_index(s)] <= span_r[s] + CNT_BITS'(span_incr[s]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_r <= '0;
    end else if (i_capture && (32'(i_index) < N_COUNTERS)) begin
      high_r[i_index] <= count_r[i_index][CNT_BITS-1:32];
    end
  end

  always_comb begin
    o_rdata = '0;
    if (32'(i_index) < N_COUNTERS) begin
      o_rdata = i_high ? high_r[i_index] : count_r[i_index][31:0];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert ((N_CLUSTERS >= 1) && (N_CLUSTERS <= MAX_CLUSTERS))
    else $error("dsk_cmd_count: N_CLUSTERS must be 1 to MAX_CLUSTERS");
    assert ((int'(CNT_IDLE_DRAIN) - int'(CNT_IDLE_WINDOW)) == (N_SPAN - 2))
    else $error("dsk_cmd_count: span counters up to IDLE_DRAIN must be consecutive");
  end
  a_capture_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_capture |-> !i_high);
  a_span_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(n_empty) + 32'(n_waitb) + 32'(n_hold) + 32'(n_drain) + 32'(n_slot)) <= N_CLUSTERS);
`endif

endmodule
