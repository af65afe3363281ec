// =============================================================================
// tb_deadline_check.sv : partition deadline against the clusters' need
// =============================================================================

// The tables and counts start at their declared value and are updated with
// blocking assignments, so both style warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_deadline_check
  import dsk_pkg::*;
  import dsk_part_pkg::*;
  import tb_pkg::*;
  import tb_need_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_job_start,
    input logic i_flush,
    input logic i_stop,

    // window taken
    input logic          i_win_valid,
    input logic          i_win_ready,
    input dsk_win_info_t i_win,

    // partitioned window handed over
    input logic           i_out_valid,
    input logic           i_out_ready,
    input dsk_part_out_t  i_out,
    input dsk_part_stat_t i_stat
);

  // A product operation of window N - 2 handed to dsk_pe this close to the
  // lanes' take may or may not be in the sampled counters, so the window
  // is then taken as the older of two on the compute side. That can only
  // move the need later, which keeps the check free of false failures.
  localparam longint unsigned COUNT_MARGIN = 2;

  // ---------------------------------------------------------------------------
  // Per-window record of the job in progress
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned take;
    int              nnz;
    int              nrows;
    bit              last;
    bit              out;
    longint unsigned out_cycle;
    longint          deadline;
    int              stop;
    bit              done;
  } win_rec_t;

  typedef struct {
    int              count;
    longint unsigned first;
    int              first_cluster;
    longint unsigned last;
    int              last_cluster;
  } wend_rec_t;

  win_rec_t        wins      [int];
  wend_rec_t       wends     [int];
  longint unsigned prod_last [int];
  int              job = 0;
  bit              job_seen = 1'b0;
  bit              job_stopped = 1'b0;
  longint unsigned cycle = 0;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int     n_taken = 0;
  int     n_checked = 0;
  int     n_violations = 0;
  int     n_first = 0;
  int     n_td_zero = 0;
  int     n_flush_stop = 0;
  int     n_stopped = 0;
  int     n_open = 0;
  int     n_admission = 0;
  int     n_dry = 0;
  longint dry_most = 0;
  int     n_stop_code[8];
  longint slacks[$];

  function automatic longint ceil_div(input longint value, input longint divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // Output sweeps and schedule stage of the window, part notes section 9.1
  function automatic longint res_of(input int nnz, input int nrows);
    longint most = (nnz > nrows) ? longint'(nnz) : longint'(nrows);
    return 2 * ceil_div(longint'(nrows), longint'(N_CLUSTERS)) +
        ceil_div(most, longint'(N_CLUSTERS)) + 16;
  endfunction

  // ---------------------------------------------------------------------------
  // Decision for one window, once every figure is in
  // ---------------------------------------------------------------------------
  function automatic void try_decide(input int window);
    win_rec_t        rec;
    longint unsigned lanes;
    longint unsigned bound;
    longint unsigned need;
    longint unsigned first;
    longint          res;
    longint          slack;
    bit              two_ahead;
    bit              admitted;
    int              cluster;
    int              last_cluster;

    if (!wins.exists(window)) return;
    rec = wins[window];
    if (rec.done || job_stopped || !rec.out) return;

    // exclusions that need no cluster figure
    if (window == 0) begin
      n_first++;
      wins[window].done = 1'b1;
      return;
    end
    if (rec.stop == int'(STOP_FLUSH)) begin
      n_flush_stop++;
      wins[window].done = 1'b1;
      return;
    end
    if (rec.deadline == 0) begin
      n_td_zero++;
      wins[window].done = 1'b1;
      return;
    end

    // need: the first cluster done with window N - 1, and no earlier than
    // every cluster done with N - 2 when that window still held products
    if (!wins.exists(window - 1) || !wins[window-1].out) return;
    if (!wends.exists(window - 1)) return;
    if (window >= 2 && (!wends.exists(window - 2) || wends[window-2].count < int'(N_CLUSTERS)))
      return;

    lanes = (rec.take > wins[window-1].out_cycle) ? rec.take : wins[window-1].out_cycle;
    res = res_of(rec.nnz, rec.nrows);
    bound = lanes + longint'(rec.deadline) + res;
    first = wends[window-1].first;
    need = first;
    cluster = wends[window-1].first_cluster;
    two_ahead = (window >= 2) && prod_last.exists(window - 2) &&
                (prod_last[window-2] + COUNT_MARGIN >= lanes);
    admitted = two_ahead && (wends[window-2].last > need);
    if (admitted) begin
      need = wends[window-2].last;
      last_cluster = wends[window-2].last_cluster;
      n_admission++;
    end

    slack = longint'(need) - longint'(bound);
    if (first < bound) begin
      n_dry++;
      if (longint'(bound - first) > dry_most) dry_most = longint'(bound - first);
    end
    wins[window].done = 1'b1;
    n_checked++;
    n_stop_code[rec.stop]++;
    slacks.push_back(slack);
    $display("DEADLINE WINDOW job %0d window %0d take %0d lanes %0d td %0d res %0d first %0d cluster %0d two_ahead %0d need %0d slack %0d stop %0d",
             job, window, rec.take, lanes, rec.deadline, res, first, cluster, two_ahead, need,
             slack, rec.stop);
    if (slack < 0) begin
      n_violations++;
      if (admitted)
        tb_fail($sformatf("rule deadline, job %0d window %0d taken at cycle %0d (lanes %0d): TD %0d + RES %0d gives %0d, but it is needed at cycle %0d, when cluster %0d is the last to take WEND(%0d), %0d cycles early",
                          job, window, rec.take, lanes, rec.deadline, res, bound, need,
                          last_cluster, window - 2, -slack));
      else
        tb_fail($sformatf("rule deadline, job %0d window %0d taken at cycle %0d (lanes %0d): TD %0d + RES %0d gives %0d, but cluster %0d needs it at cycle %0d, %0d cycles early",
                          job, window, rec.take, lanes, rec.deadline, res, bound, cluster, need,
                          -slack));
    end
  endfunction

  // Windows left at the end of a job: a job stopped, flushed or reset
  // leaves them open by the rules, any other job must have decided them
  function automatic void end_job(input bit cut, input bit run_end);
    foreach (wins[window]) begin
      try_decide(window);
      if (!wins[window].done) begin
        if (window == 0) n_first++;
        else if (wins[window].out && wins[window].stop == int'(STOP_FLUSH)) n_flush_stop++;
        else if (wins[window].out && wins[window].deadline == 0) n_td_zero++;
        else if (cut || job_stopped) n_stopped++;
        else begin
          n_open++;
          if (!run_end)
            tb_fail($sformatf("rule deadline, job %0d window %0d undecided at the end of its job",
                              job, window));
        end
      end
    end
    wins.delete();
    wends.delete();
    prod_last.delete();
    job_stopped = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // dsk_pe events of a cycle are taken before this unit's events of the same
  // cycle, so a WEND in the cycle of a flush still counts for its job. Both
  // are handled one cycle late, when the events of dsk_pe are all queued.
  bit              held_valid = 1'b0;
  bit              held_rst_n;
  bit              held_job_start;
  bit              held_flush;
  bit              held_stop;
  bit              held_take;
  bit              held_out;
  dsk_win_info_t   held_win;
  dsk_part_out_t   held_out_data;
  dsk_part_stat_t  held_stat;
  longint unsigned held_cycle;

  always @(posedge i_clk) begin
    need_event_t event_now;
    cycle++;

    // cluster events of earlier cycles
    while (events.size() > 0 && events[0].cycle < cycle) begin
      event_now = events.pop_front();
      if (event_now.kind == NEED_PRODUCTS) begin
        prod_last[event_now.window] = event_now.cycle;
      end else begin
        if (!wends.exists(event_now.window)) begin
          wends[event_now.window].count         = 0;
          wends[event_now.window].first         = event_now.cycle;
          wends[event_now.window].first_cluster = event_now.cluster;
        end
        wends[event_now.window].count++;
        wends[event_now.window].last         = event_now.cycle;
        wends[event_now.window].last_cluster = event_now.cluster;
        try_decide(event_now.window + 1);
        try_decide(event_now.window + 2);
      end
    end

    // this unit's events of the cycle before
    if (held_valid) begin
      if (!held_rst_n || held_flush) begin
        end_job(1'b1, 1'b0);
      end else begin
        if (held_job_start) begin
          if (job_seen) begin
            end_job(1'b0, 1'b0);
            job++;
          end
          job_seen = 1'b1;
        end
        if (held_stop) job_stopped = 1'b1;
        if (held_take) begin
          n_taken++;
          wins[int'(held_win.window)] = '{
              take: held_cycle,
              nnz: int'(held_win.nnz),
              nrows: int'(held_win.nrows),
              last: held_win.last,
              out: 1'b0,
              out_cycle: 0,
              deadline: 0,
              stop: 0,
              done: 1'b0
          };
        end
        if (held_out && wins.exists(int'(held_out_data.win.window))) begin
          wins[int'(held_out_data.win.window)].out       = 1'b1;
          wins[int'(held_out_data.win.window)].out_cycle = held_cycle;
          wins[int'(held_out_data.win.window)].deadline  = longint'(held_stat.deadline);
          wins[int'(held_out_data.win.window)].stop      = int'(held_stat.stop);
          try_decide(int'(held_out_data.win.window));
          try_decide(int'(held_out_data.win.window) + 1);
        end
      end
    end

    held_valid     = 1'b1;
    held_cycle     = cycle;
    held_rst_n     = i_rst_n;
    held_job_start = i_job_start;
    held_flush     = i_flush;
    held_stop      = i_stop;
    held_take      = i_win_valid && i_win_ready;
    held_out       = i_out_valid && i_out_ready;
    held_win       = i_win;
    held_out_data  = i_out;
    held_stat      = i_stat;
  end

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  final begin
    longint sorted[$];
    end_job(1'b0, 1'b1);
    $display("DEADLINE CHECK windows %0d checked %0d violations %0d", n_taken, n_checked,
             n_violations);
    if (slacks.size() > 0) begin
      sorted = slacks;
      sorted.sort();
      $display("DEADLINE SLACK min %0d median %0d max %0d", sorted[0], sorted[sorted.size()/2],
               sorted[sorted.size()-1]);
    end else begin
      $display("DEADLINE SLACK none");
    end
    $display("DEADLINE EXCLUDED first %0d td_zero %0d flush_stop %0d stopped_job %0d open %0d",
             n_first, n_td_zero, n_flush_stop, n_stopped, n_open);
    $display("DEADLINE STOPS budget %0d no_gain %0d deadline %0d handover %0d yield %0d admission %0d",
             n_stop_code[STOP_BUDGET], n_stop_code[STOP_NO_GAIN], n_stop_code[STOP_DEADLINE],
             n_stop_code[STOP_HANDOVER], n_stop_code[STOP_YIELD], n_admission);
    $display("DEADLINE DRY windows %0d first cluster done before the bound, by up to %0d cycles",
             n_dry, dry_most);
  end

endmodule

/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
