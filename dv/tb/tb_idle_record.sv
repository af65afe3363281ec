// =============================================================================
// tb_idle_record.sv : per-cluster idle counts at dsk_cmd's ports
// =============================================================================

// The counts start at their declared value and are updated with blocking
// assignments, so both style warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_idle_record
  import dsk_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 8
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_job_start,
    input dsk_perf_t i_perf
);

  // ---------------------------------------------------------------------------
  // States counted
  // ---------------------------------------------------------------------------
  // Column order of the IDLE_CLUSTER line: BUSY, IDLE_WINDOW, IDLE_TAIL,
  // IDLE_BLINE, IDLE_HOLD, IDLE_DRAIN, IDLE_SLOT.
  localparam int unsigned N_KINDS = 7;
  localparam int unsigned K_BUSY = 0;
  localparam int unsigned K_WINDOW = 1;
  localparam int unsigned K_TAIL = 2;
  localparam int unsigned K_BLINE = 3;
  localparam int unsigned K_HOLD = 4;
  localparam int unsigned K_DRAIN = 5;
  localparam int unsigned K_SLOT = 6;

  longint unsigned run_count [N_CLUSTERS][N_KINDS];
  longint unsigned snap_count[N_CLUSTERS][N_KINDS];
  longint unsigned run_active = 0;
  longint unsigned snap_active = 0;
  bit              started = 1'b0;
  bit              seen_job = 1'b0;
  int unsigned     job = 0;

  function automatic int unsigned kind_of(input dsk_cl_state_e state, input bit all_empty);
    case (state)
      CL_BUSY:  return K_BUSY;
      CL_EMPTY: return all_empty ? K_WINDOW : K_TAIL;
      CL_WAITB: return K_BLINE;
      CL_HOLD:  return K_HOLD;
      CL_DRAIN: return K_DRAIN;
      default:  return K_SLOT;
    endcase
  endfunction

  task automatic clear();
    foreach (run_count[c, k]) begin
      run_count[c][k]  = 0;
      snap_count[c][k] = 0;
    end
    run_active  = 0;
    snap_active = 0;
    started     = 1'b0;
  endtask

  // One line per cluster, the cycles of ACTIVE split by state
  task automatic report();
    for (int c = 0; c < int'(N_CLUSTERS); c++)
      $display("IDLE_CLUSTER job %0d cluster %0d active %0d busy %0d window %0d tail %0d bline %0d hold %0d drain %0d slot %0d",
               job, c, snap_active, snap_count[c][K_BUSY], snap_count[c][K_WINDOW],
               snap_count[c][K_TAIL], snap_count[c][K_BLINE], snap_count[c][K_HOLD],
               snap_count[c][K_DRAIN], snap_count[c][K_SLOT]);
  endtask

  initial clear();

  final if (seen_job) report();

  // ---------------------------------------------------------------------------
  // Counting, as the counters of dsk_cmd
  // ---------------------------------------------------------------------------
  // The counts run from the first issue of a job and are copied out at each
  // merge write, that cycle included, so they cover the cycles of ACTIVE.
  always @(posedge i_clk) begin
    bit all_empty;
    if (!i_rst_n) begin
      clear();
    end else begin
      if (i_job_start) begin
        if (seen_job) report();
        if (seen_job) job++;
        seen_job = 1'b1;
        clear();
      end
      if (i_perf.issue) started = 1'b1;
      if (started) begin
        all_empty = 1'b1;
        for (int c = 0; c < int'(N_CLUSTERS); c++)
          if (i_perf.cl_state[c] != CL_EMPTY) all_empty = 1'b0;
        for (int c = 0; c < int'(N_CLUSTERS); c++)
          run_count[c][kind_of(i_perf.cl_state[c], all_empty)]++;
        run_active++;
        if (i_perf.merge_write) begin
          snap_count  = run_count;
          snap_active = run_active;
        end
      end
    end
  end

endmodule

/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
