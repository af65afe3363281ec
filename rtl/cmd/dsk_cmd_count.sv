// =============================================================================
// dsk_cmd_count.sv : 64-bit performance counters with read capture
// =============================================================================

module dsk_cmd_count
  import dsk_pkg::*;
#(
    localparam int unsigned CNT_BITS = 64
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
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // ACTIVE is loaded, not counted: it takes the cycles from the first issue
  // up to and including each merge write, so it ends at the last one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r   <= '0;
      started_r <= 1'b0;
      elapsed_r <= '0;
    end else if (i_run) begin
      for (int i = 0; i < N_COUNTERS; i++) begin
        if (i != int'(CNT_ACTIVE)) begin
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
  a_capture_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_capture |-> !i_high);
`endif

endmodule
