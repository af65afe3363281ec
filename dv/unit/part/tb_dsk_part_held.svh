// =============================================================================
// tb_dsk_part_held.svh : waiting window at pass ends, held flush cases
// =============================================================================

  // ---------------------------------------------------------------------------
  // Window waiting for the lanes
  // ---------------------------------------------------------------------------
  // A window is waiting while it is offered or while the build engine holds
  // it. Its build and scatter count as done when the engine's prefix sums
  // and scatter go idle after its intake.
  bit held_valid;
  int held_nnz;
  int held_rows;
  bit held_built;
  bit held_scattered;
  bit held_prefix_seen;
  bit held_scatter_seen;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      held_valid = 1'b0;
    end else if (win_valid && win_ready) begin
      held_valid        = 1'b1;
      held_nnz          = int'(win.nnz);
      held_rows         = int'(win.nrows);
      held_built        = 1'b0;
      held_scattered    = 1'b0;
      held_prefix_seen  = 1'b0;
      held_scatter_seen = 1'b0;
    end else if (u_dut.win_take) begin
      held_valid = 1'b0;
    end else if (held_valid) begin
      if (u_dut.u_build.pre_active_r) held_prefix_seen = 1'b1;
      if (u_dut.u_build.scat_active_r) held_scatter_seen = 1'b1;
      if (held_prefix_seen && !u_dut.u_build.pre_active_r) held_built = 1'b1;
      if (held_scatter_seen && !u_dut.u_build.scat_active_r) held_scattered = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Refinement pass ends
  // ---------------------------------------------------------------------------
  // Sampled at the falling edge, after every clocked update. The stop test
  // of a pass end runs on counters a few cycles old, so each pass end
  // reports the state one and seven cycles before its phase change, and the
  // check decides from both.
  localparam int HISTORY = 16;
  localparam int AGE_NEW = 1;
  localparam int AGE_OLD = 7;

  typedef struct {
    int issued[N_CLUSTERS];
    bit waiting;
    int nnz;
    int rows;
    int stage;
  } sample_t;

  sample_t history[HISTORY];
  int      ref_passes_seen = 0;
  int      lanes_taken_at = 0;
  int      refine_entered_at = 0;
  int      negedge_phase = 0;
  string   bound_lines[int][$];

  function automatic sample_t sample_now();
    sample_t now;
    for (int c = 0; c < int'(N_CLUSTERS); c++) now.issued[c] = issued_total[c];
    now.waiting = win_valid || held_valid;
    now.nnz     = held_valid ? held_nnz : int'(win.nnz);
    now.rows    = held_valid ? held_rows : int'(win.nrows);
    now.stage   = !held_valid ? 0 : held_scattered ? 2 : held_built ? 1 : 0;
    return now;
  endfunction

  always @(negedge clk) begin
    if (!rst_n || flush) begin
      negedge_phase = 0;
      bound_lines.delete();
    end else begin
      history[cycle_count%HISTORY] = sample_now();
      if (negedge_phase == 0 && int'(phase) != 0) begin
        ref_passes_seen = 0;
        lanes_taken_at  = cycle_count;
      end
      if (int'(phase) == PH_REFINE_KEYS && negedge_phase != PH_REFINE_KEYS
          && negedge_phase != PH_REFINE_ROWS) begin
        refine_entered_at = cycle_count;
      end
      if ((negedge_phase == PH_REFINE_KEYS || negedge_phase == PH_REFINE_ROWS)
          && int'(phase) != negedge_phase) begin
        sample_t old_s;
        sample_t new_s;
        string   line;
        ref_passes_seen++;
        old_s = history[(cycle_count-AGE_OLD)%HISTORY];
        new_s = history[(cycle_count-AGE_NEW)%HISTORY];
        if (ref_passes_seen >= 2) begin
          line = $sformatf("bound %0d %0d %0d %0d %0d %0d %0d %0d", ref_passes_seen,
                           cycle_count - lanes_taken_at, old_s.waiting, new_s.waiting,
                           new_s.waiting ? new_s.nnz : old_s.nnz,
                           new_s.waiting ? new_s.rows : old_s.rows, old_s.stage, new_s.stage);
          for (int c = 0; c < int'(N_CLUSTERS); c++) begin
            line = {line, $sformatf(" %0d", old_s.issued[c])};
          end
          for (int c = 0; c < int'(N_CLUSTERS); c++) begin
            line = {line, $sformatf(" %0d", new_s.issued[c])};
          end
          bound_lines[window_in_lanes].push_back(line);
        end
      end
      negedge_phase = int'(phase);
    end
  end

  task automatic write_bounds(input part_window w);
    if (!bound_lines.exists(w.number)) return;
    foreach (bound_lines[w.number][i]) $fwrite(result_fd, "%s\n", bound_lines[w.number][i]);
    bound_lines.delete(w.number);
  endtask

  // ---------------------------------------------------------------------------
  // Stop, flush and reset with a window held behind a refining one
  // ---------------------------------------------------------------------------
  // The held state: the build engine holds a newer window, built or not,
  // and the lanes refine the window before it.
  bit held_state;
  assign held_state = rst_n && u_dut.next_valid_r && in_refinement();

  cp_part_stop_held : cover property (@(posedge clk) held_state && stop);
  cp_part_flush_held : cover property (@(posedge clk) held_state && flush && !stop);
  cp_part_reset_held : cover property (@(posedge clk) held_state ##1 !rst_n);

  function automatic bit held_event(input string kind);
    return kind == "stop_held" || kind == "flush_held" || kind == "reset_held";
  endfunction

  int held_events_done = 0;

  // The window w has just been offered behind the one that the lanes hold.
  // Both are flushed, so neither gives a result, and the compute side is
  // cleared as the block clears it on an error or abort.
  task automatic held_flush(input part_window w);
    int limit;
    limit = cycle_count + WATCHDOG_CYCLES;
    while (!(held_state && refine_entered_at > lanes_taken_at
             && (cycle_count - refine_entered_at) >= w.arg) && cycle_count < limit) begin
      @(posedge clk);
    end
    check(held_state, $sformatf("%s: engine holds the window while the lanes refine the one before",
                                w.name));
    check(!out_valid, {w.name, ": no result offered before the event"});
    if (w.event_kind == "stop_held") begin
      bit quiet;
      stop <= 1'b1;
      repeat (RES_RD_LAT + 2) @(posedge clk);
      quiet = 1'b1;
      repeat (20) begin
        @(posedge clk);
        if (res_rd_en || win_ready || out_valid) quiet = 1'b0;
      end
      check(quiet, {w.name, ": no lookup, no window taken and no result while stopped"});
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      stop  <= 1'b0;
      @(posedge clk);
    end else if (w.event_kind == "flush_held") begin
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      @(posedge clk);
    end else begin
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      check(!win_ready && !out_valid && !res_rd_en, {w.name, ": no transfer accepted in reset"});
      rst_n <= 1'b1;
      @(posedge clk);
    end
    check(win_ready, {w.name, ": window taken in the first cycle after the event"});

    // idle, and no result for either flushed window
    begin
      bit quiet;
      quiet = 1'b1;
      repeat (2000) begin
        if (out_valid || int'(phase) != 0 || u_dut.next_valid_r) quiet = 1'b0;
        @(posedge clk);
      end
      check(quiet, {w.name, ": idle and no result for 2,000 cycles after the flush"});
    end
    for (int c = 0; c < int'(N_CLUSTERS); c++) backlog[c] = 0;
    side_load.delete();
    side_known.delete();
    foreach (pending[i]) pending[i].flushed = 1'b1;
    while (finished != offered) @(posedge clk);
    held_events_done++;
  endtask
