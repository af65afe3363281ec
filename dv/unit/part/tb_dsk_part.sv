// =============================================================================
// tb_dsk_part.sv : dsk_part testbench playing window scripts
// =============================================================================

module tb_dsk_part;
  import dsk_pkg::*;

  parameter int unsigned N_CLUSTERS = 8;
  parameter int unsigned WINDOW_NNZ = 2048;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                  clk;
  logic                                  rst_n;
  dsk_job_cfg_t                          cfg;
  logic                                  job_start;
  dsk_part_regs_t                        regs;
  logic                                  stop;
  logic                                  flush;
  logic                                  win_valid;
  logic                                  win_ready;
  dsk_win_info_t                         win;
  logic                                  tap_valid;
  dsk_tap_t                              tap;
  logic                                  res_rd_en;
  logic           [       KEY_W-1:0]     res_rd_okey;
  logic                                  res_rd_hit;
  logic           [        CL_W-1:0]     res_rd_cluster;
  logic                                  out_valid;
  logic                                  out_ready;
  dsk_part_out_t                         out;
  logic           [  N_CLUSTERS-1:0]     list_rd_en;
  dsk_list_rd_t   [  N_CLUSTERS-1:0]     list_rd;
  logic           [  N_CLUSTERS-1:0][ID_W-1:0] list_rd_data;
  logic                                  compute_waiting;
  logic           [  N_CLUSTERS-1:0][2:0] issue_count;
  dsk_part_pkg::dsk_part_stat_t          stat;
  dsk_part_pkg::dsk_part_phase_e         phase;

  initial clk = 1'b0;
  always #5 clk = !clk;

  int cycle_count;
  always @(posedge clk) cycle_count <= cycle_count + 1;

  int    errors;
  int    checks;
  string group;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 40) $display("ERROR: %s: %s (cycle %0d)", group, what, cycle_count);
    end
  endfunction

  // Delays of the tap and the handshakes draw from seeds of their own, so a
  // script plays the same stimulus whatever the design's cycle counts.
  int tap_seed = 32'h7a9e_11c3;
  int handshake_seed = 32'h51d0_4be7;

  function automatic int tap_draw(input int n);
    int v;
    v = $random(tap_seed) & 32'h7fff_ffff;
    return v % n;
  endfunction

  function automatic int handshake_draw(input int n);
    int v;
    v = $random(handshake_seed) & 32'h7fff_ffff;
    return v % n;
  endfunction

  // Handshake trace for failure reports (+trace)
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (tap_valid) begin
        $display("%0d tap buf %0d index %0d row %0d key %0d", cycle_count, tap.buf_sel, tap.index,
                 tap.row_id, tap.key_id);
      end
      if (win_valid && win_ready) begin
        $display("%0d window %0d taken, buf %0d nnz %0d rows %0d keys %0d", cycle_count,
                 win.window, win.buf_sel, win.nnz, win.nrows, win.nkeys);
      end
      if (out_valid && out_ready) $display("%0d result taken", cycle_count);
    end
  end

  // ---------------------------------------------------------------------------
  // Windows of the script
  // ---------------------------------------------------------------------------
  class part_window;
    string  name;
    int     nnz;
    int     rows;
    int     keys;
    bit     last;
    int     fill;
    string  event_kind;
    int     arg;
    int     row_of  [];
    int     key_of  [];
    longint okey    [];
    bit     carry   [];
    int     prev_row[];
    int     affinity[];
    int     number;
    int     buf_sel;
    int     taken_at;
    int     offered_at;
    bit     flushed;
    int     port_lines;
  endclass

  // ---------------------------------------------------------------------------
  // Resident-row directory model, latency RES_RD_LAT
  // ---------------------------------------------------------------------------
  int                    directory[longint];
  logic [RES_RD_LAT-1:0] res_valid_pipe;
  logic [RES_RD_LAT-1:0] res_hit_pipe;
  int                    res_cluster_pipe[RES_RD_LAT];
  int                    lookups;

  always @(posedge clk) begin
    for (int s = int'(RES_RD_LAT) - 1; s > 0; s--) begin
      res_valid_pipe[s]   <= res_valid_pipe[s-1];
      res_hit_pipe[s]     <= res_hit_pipe[s-1];
      res_cluster_pipe[s] <= res_cluster_pipe[s-1];
    end
    res_valid_pipe[0]   <= rst_n && res_rd_en;
    res_hit_pipe[0]     <= 1'b0;
    res_cluster_pipe[0] <= 0;
    if (rst_n && res_rd_en) begin
      lookups++;
      if (directory.exists(longint'(res_rd_okey))) begin
        res_hit_pipe[0]     <= 1'b1;
        res_cluster_pipe[0] <= directory[longint'(res_rd_okey)];
      end
    end
  end

  assign res_rd_hit     = res_valid_pipe[RES_RD_LAT-1] && res_hit_pipe[RES_RD_LAT-1];
  assign res_rd_cluster = CL_W'(res_cluster_pipe[RES_RD_LAT-1]);

  // ---------------------------------------------------------------------------
  // Compute side: each cluster issues its queued products, one operation
  // every c_lines cycles, or every cycle while compute_fast is set. While
  // compute_hold is set nothing issues, except when a job drains.
  // ---------------------------------------------------------------------------
  int  backlog   [N_CLUSTERS];
  int  issue_wait[N_CLUSTERS];
  bit  compute_fast;
  bit  compute_hold;
  bit  draining;
  bit  yield_force;
  int  in_progress;
  // lines owed by the port model hold every cluster
  bit  port_stall;

  always @(posedge clk) begin
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      issue_count[c] <= '0;
      if (!rst_n) begin
        backlog[c]    = 0;
        issue_wait[c] = 0;
      end else if ((compute_hold && !draining) || port_stall) begin
        issue_wait[c] = 0;
      end else if (issue_wait[c] > 0) begin
        issue_wait[c]--;
      end else if (backlog[c] > 0) begin
        int products;
        products = 1 << cfg.prod_log2;
        if (products > backlog[c]) products = backlog[c];
        backlog[c] -= products;
        issue_count[c] <= 3'(products);
        issue_wait[c] = compute_fast ? 0 : int'(cfg.c_lines) - 1;
      end
    end
  end

  // Products issued to each cluster in the job, as dsk_part sees them on
  // i_issue_count, sampled when the lanes take a window for the deadline
  // reference. The lanes take it after the build engine has, possibly
  // while the window before still refines.
  int issued_total[N_CLUSTERS];
  int issued_at_take[int][N_CLUSTERS];
  int window_in_lanes;
  bit waited_at_stop[int];
  int last_phase;

  always @(posedge clk) begin
    if (rst_n && u_dut.win_take) begin
      window_in_lanes = int'(u_dut.next_win_r.window);
      for (int c = 0; c < int'(N_CLUSTERS); c++) begin
        issued_at_take[window_in_lanes][c] = issued_total[c];
      end
    end
    if (!rst_n || job_start) begin
      for (int c = 0; c < int'(N_CLUSTERS); c++) issued_total[c] = 0;
    end else begin
      for (int c = 0; c < int'(N_CLUSTERS); c++) issued_total[c] += int'(issue_count[c]);
    end
    // whether a cluster had run out of work when refinement ended (9 is
    // the output phase of o_phase)
    if (rst_n && int'(phase) == 9 && last_phase != 9) begin
      bit idle;
      idle = 1'b0;
      for (int c = 0; c < int'(N_CLUSTERS); c++) if (backlog[c] == 0) idle = 1'b1;
      waited_at_stop[window_in_lanes] = idle;
    end
    last_phase = int'(phase);
  end

  // Windows on the compute side: taken from o_out and not yet issued on
  // every cluster. dsk_sched admits a window only while at most one other
  // is there. A window's loads are known once its lists are read.
  int side_load[$][N_CLUSTERS];
  bit side_known[$];

  function automatic int side_windows();
    int count;
    int ahead[N_CLUSTERS];
    count = 0;
    for (int c = 0; c < int'(N_CLUSTERS); c++) ahead[c] = 0;
    for (int w = 0; w < side_load.size(); w++) begin
      bit done;
      done = side_known[w];
      for (int c = 0; c < int'(N_CLUSTERS); c++) begin
        ahead[c] += side_load[w][c];
        if (issued_total[c] < ahead[c]) done = 1'b0;
      end
      if (!done) count++;
    end
    return count;
  endfunction

  // The compute side waits for a window when every queue is empty.
  always_comb begin
    bit idle;
    idle = 1'b1;
    for (int c = 0; c < int'(N_CLUSTERS); c++) if (backlog[c] != 0) idle = 1'b0;
    compute_waiting = yield_force || (idle && in_progress > 0);
  end

  // ---------------------------------------------------------------------------
  // Record tap
  // ---------------------------------------------------------------------------
  // Records queued by fill_buffer leave one per cycle, with one cycle in
  // eight idle.
  dsk_tap_t tap_queue[$];

  always @(posedge clk) begin
    tap_valid <= 1'b0;
    tap       <= 'x;
    if (rst_n && tap_queue.size() > 0 && tap_draw(8) != 0) begin
      tap_valid <= 1'b1;
      tap       <= tap_queue.pop_front();
    end
  end

  task automatic fill_buffer(input part_window w);
    int row_tail[int];
    int key_tail[int];
    for (int i = 0; i < w.nnz; i++) begin
      dsk_tap_t t;
      t          = '0;
      t.buf_sel  = w.buf_sel[0];
      t.index    = ID_W'(i);
      t.row_id   = ID_W'(w.row_of[i]);
      t.key_id   = ID_W'(w.key_of[i]);
      t.value    = VAL_W'($random(tap_seed));
      t.row_link = row_tail.exists(w.row_of[i]);
      t.row_tail = t.row_link ? ID_W'(row_tail[w.row_of[i]]) : '0;
      t.key_link = key_tail.exists(w.key_of[i]);
      t.key_tail = t.key_link ? ID_W'(key_tail[w.key_of[i]]) : '0;
      t.okey     = KEY_W'(w.okey[w.row_of[i]]);
      t.carry    = w.carry[w.row_of[i]];
      t.prev_row = ID_W'(w.prev_row[w.row_of[i]]);
      row_tail[w.row_of[i]] = i;
      key_tail[w.key_of[i]] = i;
      tap_queue.push_back(t);
    end
    while (tap_queue.size() > 0) @(posedge clk);
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Job state: the previous window's placement gives the carried rows
  // their clusters
  // ---------------------------------------------------------------------------
  int cap;
  int prev_place[];
  int prev_rows_on[N_CLUSTERS];
  int window_no;

  task automatic set_affinities(input part_window w);
    w.affinity = new[w.rows];
    for (int r = 0; r < w.rows; r++) begin
      if (w.carry[r]) w.affinity[r] = prev_place[w.prev_row[r]];
      else if (directory.exists(w.okey[r])) w.affinity[r] = directory[w.okey[r]];
      else w.affinity[r] = -1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Results: lists read back and checked, then written for the reference
  // ---------------------------------------------------------------------------
  // Each port reads its own cluster's row list, then its leaving list.
  logic [N_CLUSTERS-1:0][LIST_RD_LAT:1] lt_valid;
  logic [N_CLUSTERS-1:0][LIST_RD_LAT:1] lt_leave;
  int                                   got_list[2][N_CLUSTERS][$];

  always @(posedge clk) begin
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      lt_valid[c][1] <= list_rd_en[c];
      lt_leave[c][1] <= list_rd[c].leave;
      for (int s = 2; s <= int'(LIST_RD_LAT); s++) begin
        lt_valid[c][s] <= lt_valid[c][s-1];
        lt_leave[c][s] <= lt_leave[c][s-1];
      end
      if (lt_valid[c][LIST_RD_LAT]) begin
        got_list[lt_leave[c][LIST_RD_LAT]][c].push_back(int'(list_rd_data[c]));
        if (trace) begin
          $display("%0d list %0d of cluster %0d: row %0d", cycle_count, lt_leave[c][LIST_RD_LAT],
                   c, list_rd_data[c]);
        end
      end
    end
  end

  // One driver per port, so that the ports' processes never write the same
  // packed vector
  logic         port_en[N_CLUSTERS];
  dsk_list_rd_t port_rd[N_CLUSTERS];

  always_comb begin
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      list_rd_en[c] = port_en[c];
      list_rd[c]    = port_rd[c];
    end
  end

  task automatic read_port(input int c, input int buf_sel, input int rows, input int leaving);
    for (int l = 0; l < 2; l++) begin
      int len;
      len = (l == 0) ? rows : leaving;
      for (int i = 0; i < len; i++) begin
        dsk_list_rd_t rd;
        rd.buf_sel = buf_sel[0];
        rd.leave   = l[0];
        // the cluster field is ignored, so it carries another cluster
        rd.cluster = CL_W'(c + 1);
        rd.index   = SLOT_W'(i);
        port_en[c] <= 1'b1;
        port_rd[c] <= rd;
        @(posedge clk);
        if (handshake_draw(4) == 0) begin
          port_en[c] <= 1'b0;
          @(posedge clk);
        end
      end
    end
    port_en[c] <= 1'b0;
  endtask

  task automatic read_lists(input int buf_sel, input dsk_part_out_t result);
    for (int l = 0; l < 2; l++) for (int c = 0; c < int'(N_CLUSTERS); c++) got_list[l][c].delete();
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      fork
        automatic int cl = c;
        read_port(cl, buf_sel, int'(result.rows[cl]), int'(result.leaving[cl]));
      join_none
    end
    wait fork;
    repeat (LIST_RD_LAT + 1) @(posedge clk);
  endtask

  int result_fd;
  int place[];

  `include "tb_dsk_part_port.svh"
  `include "tb_dsk_part_dut.svh"

  // A window that never offers a result fails its case here rather than
  // hanging the run. The bound lies above PART_BUDGET's largest value plus
  // the build, seed, output and any wait behind an older window.
  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  task automatic take_result(input part_window w);
    dsk_part_out_t result;
    int            seen[];
    int unsigned   waited;
    waited = 0;
    while (!out_valid && !w.flushed) begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES) begin
        $display("ERROR: %s: watchdog, no result %0d cycles after the window was offered (cycle %0d)",
                 w.name, WATCHDOG_CYCLES, cycle_count);
        $fatal(1, "tb_dsk_part: watchdog");
      end
    end
    if (w.flushed) begin
      $fwrite(result_fd, "aborted %s\n", w.name);
      if (bound_lines.exists(w.number)) bound_lines.delete(w.number);
      return;
    end
    w.offered_at = cycle_count;
    result = out;
    repeat (handshake_draw(4)) begin
      @(posedge clk);
      check(out_valid && out == result, "result held until taken");
    end
    while (side_windows() >= 2) begin
      @(posedge clk);
      check(out_valid && out == result, "result held until taken");
    end
    out_ready <= 1'b1;
    @(posedge clk);
    out_ready <= 1'b0;
    begin
      int none[N_CLUSTERS];
      for (int c = 0; c < int'(N_CLUSTERS); c++) none[c] = 0;
      side_load.push_back(none);
      side_known.push_back(1'b0);
    end
    port_owe(w);
    collect_stats(w);
    set_affinities(w);
    read_lists(w.buf_sel, result);
    check(result.win.window == WIN_W'(w.number) && result.win.buf_sel == w.buf_sel[0],
          {"result of window ", w.name, " in order"});

    // every row on exactly one row list, rows kept on their affinity first
    seen  = new[w.rows];
    place = new[w.rows];
    for (int r = 0; r < w.rows; r++) begin
      seen[r]  = 0;
      place[r] = 0;
    end
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      int kept;
      int last_kept;
      int last_other;
      kept       = 0;
      last_kept  = -1;
      last_other = -1;
      check(got_list[0][c].size() == int'(result.rows[c]), "row list length matches its count");
      check(int'(result.rows[c]) <= cap, "rows within c_rows_cap");
      for (int i = 0; i < got_list[0][c].size(); i++) begin
        int r;
        r = got_list[0][c][i];
        if (r < 0 || r >= w.rows) begin
          check(1'b0, $sformatf("%s: list entry %0d names no row", w.name, r));
          continue;
        end
        seen[r]++;
        place[r] = c;
        if (i < int'(result.carried[c])) begin
          check(w.affinity[r] == c, "head of a row list holds rows kept on their affinity");
          check(r > last_kept, "kept rows in row order");
          last_kept = r;
          kept++;
        end else begin
          check(w.affinity[r] != c, "rows kept on their affinity only at the head");
          check(r > last_other, "other rows in row order");
          last_other = r;
        end
      end
      check(kept == int'(result.carried[c]), "kept count matches");
    end
    for (int r = 0; r < w.rows; r++) begin
      check(seen[r] == 1, $sformatf("%s: row %0d placed once (%0d)", w.name, r, seen[r]));
    end

    // leaving lists: every row placed away from its affinity, in row order
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      int expect_leave[$];
      for (int r = 0; r < w.rows; r++) begin
        if (w.affinity[r] == c && place[r] != c) expect_leave.push_back(r);
      end
      check(got_list[1][c].size() == int'(result.leaving[c]), "leaving list length matches");
      check(got_list[1][c] == expect_leave, "leaving list holds the rows placed elsewhere");
    end

    $fwrite(result_fd, "result %s %0d\n", w.name, w.rows);
    write_stats(w);
    write_bounds(w);
    for (int r = 0; r < w.rows; r++) begin
      if (r % 32 == 0) $fwrite(result_fd, "place");
      $fwrite(result_fd, " %0d", place[r]);
      if (r % 32 == 31 || r == w.rows - 1) $fwrite(result_fd, "\n");
    end
    $fwrite(result_fd, "endresult\n");

    // the window's work goes to the compute side, its rows become the
    // previous window
    for (int i = 0; i < w.nnz; i++) begin
      backlog[place[w.row_of[i]]]++;
      side_load[side_load.size()-1][place[w.row_of[i]]]++;
    end
    side_known[side_known.size()-1] = 1'b1;
    prev_place = new[w.rows];
    for (int r = 0; r < w.rows; r++) prev_place[r] = place[r];
    for (int c = 0; c < int'(N_CLUSTERS); c++) prev_rows_on[c] = int'(result.rows[c]);
  endtask

  // ---------------------------------------------------------------------------
  // Player
  // ---------------------------------------------------------------------------
  part_window pending[$];
  bit         buf_busy[2];
  int         offered;
  int         finished;
  bit         output_idle;

  `include "tb_dsk_part_held.svh"

  // Output side: results in window order
  initial begin
    output_idle = 1'b1;
    forever begin
      part_window w;
      wait (pending.size() > 0);
      output_idle = 1'b0;
      w = pending[0];
      take_result(w);
      void'(pending.pop_front());
      buf_busy[w.buf_sel] = 1'b0;
      in_progress--;
      finished++;
      output_idle = 1'b1;
    end
  end

  task automatic drain();
    while (finished != offered) @(posedge clk);
    @(posedge clk);
  endtask

  int offer_gap;

  task automatic offer(input part_window w);
    dsk_win_info_t info;
    repeat (offer_gap) @(posedge clk);
    info          = '0;
    info.buf_sel  = w.buf_sel[0];
    info.window   = WIN_W'(w.number);
    info.nnz      = CNT_W'(w.nnz);
    info.nrows    = CNT_W'(w.rows);
    info.nkeys    = CNT_W'(w.keys);
    info.cause    = CLOSE_NNZ;
    info.last     = w.last;
    info.has_prev = window_no > 0;
    win_valid <= 1'b1;
    win       <= info;
    @(posedge clk);
    while (!win_ready) @(posedge clk);
    win_valid <= 1'b0;
    win       <= 'x;
    w.taken_at = cycle_count;
  endtask

  task automatic new_job(input int k, input int prod_log2, input int c_lines, input int rows_cap,
                         input int rows_level);
    drain();
    // a job starts once the compute side has issued the one before
    draining = 1'b1;
    forever begin
      bit busy;
      busy = 1'b0;
      for (int c = 0; c < int'(N_CLUSTERS); c++) if (backlog[c] != 0) busy = 1'b1;
      if (!busy) break;
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    draining = 1'b0;
    side_load.delete();
    side_known.delete();
    cap                = rows_cap;
    cfg                = '0;
    cfg.k              = K_W'(k);
    cfg.prod_log2      = 2'(prod_log2);
    cfg.c_lines        = LPR_W'(c_lines);
    cfg.c_rows_cap     = (SLOT_W + 1)'(rows_cap);
    cfg.c_rows_level   = (SLOT_W + 1)'(rows_level);
    window_no          = 0;
    prev_place         = new[0];
    for (int c = 0; c < int'(N_CLUSTERS); c++) prev_rows_on[c] = 0;
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    @(posedge clk);
  endtask

  // One window of the script, filled into its buffer and offered
  task automatic play(input part_window w);
    w.number  = window_no;
    w.buf_sel = window_no % 2;
    if (w.fill == 0 || (w.event_kind != "none" && !held_event(w.event_kind))) drain();
    while (buf_busy[w.buf_sel]) @(posedge clk);
    buf_busy[w.buf_sel] = 1'b1;
    fill_buffer(w);
    if (w.event_kind == "stop" || w.event_kind == "reset") begin
      sweep(w);
      buf_busy[w.buf_sel] = 1'b0;
      return;
    end
    offer(w);
    in_progress++;
    offered++;
    pending.push_back(w);
    window_no++;
    if (held_event(w.event_kind)) held_flush(w);
    // YIELD: the compute side waits from ARG cycles into refinement until
    // the window's result is taken
    if (w.event_kind == "yield") begin
      fork
        begin
          automatic int target = offered;
          while (!in_refinement() && finished < target) @(posedge clk);
          repeat (w.arg) if (finished < target) @(posedge clk);
          if (finished < target) yield_force = 1'b1;
          while (finished < target) @(posedge clk);
          yield_force = 1'b0;
        end
      join_none
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stop, flush and reset in every phase of one window
  // ---------------------------------------------------------------------------
  int phases_hit[string];

  task automatic wait_phase(input int code, input int limit);
    while (!in_phase(code) && cycle_count < limit) @(posedge clk);
  endtask

  task automatic sweep(input part_window w);
    for (int p = 0; p < N_PHASES; p++) begin
      for (int offset = 0; offset < 2; offset++) begin
        int limit;
        if (p > 0 || offset > 0) begin
          new_job(int'(cfg.k), int'(cfg.prod_log2), int'(cfg.c_lines), cap, int'(cfg.c_rows_level));
          fill_buffer(w);
        end
        offer(w);
        limit = cycle_count + 100000;
        wait_phase(PHASES[p], limit);
        if (!in_phase(PHASES[p])) begin
          // a phase that this window skips is reported, not failed
          $display("  %s: phase %0d not reached", w.name, PHASES[p]);
        end else begin
          phases_hit[$sformatf("%s %0d", w.event_kind, PHASES[p])] = 1;
          repeat (offset * 3) @(posedge clk);
        end
        if (w.event_kind == "stop") begin
          bit quiet;
          bit offered_before;
          // a result offered before the stop may stay offered
          offered_before = out_valid;
          stop <= 1'b1;
          repeat (RES_RD_LAT + 2) @(posedge clk);
          quiet = 1'b1;
          repeat (20) begin
            @(posedge clk);
            if (res_rd_en || win_ready || (out_valid && !offered_before)) quiet = 1'b0;
          end
          check(quiet, $sformatf("no lookup, no window taken and no result while stopped (phase %0d)",
                                 PHASES[p]));
          flush <= 1'b1;
          @(posedge clk);
          flush <= 1'b0;
          stop  <= 1'b0;
          @(posedge clk);
          check(!out_valid && win_ready, "idle after flush");
        end else begin
          rst_n <= 1'b0;
          repeat (2) @(posedge clk);
          check(!win_ready && !out_valid && !res_rd_en, "no transfer accepted in reset");
          rst_n <= 1'b1;
          @(posedge clk);
          check(win_ready, "window taken in the first cycle after reset");
        end
      end
    end
    $fwrite(result_fd, "aborted %s\n", w.name);
    offered++;
    finished++;
  endtask

  // ---------------------------------------------------------------------------
  // Script reader
  // ---------------------------------------------------------------------------
  task automatic run_script(input string path);
    int    fd;
    string word;
    fd = $fopen(path, "r");
    check(fd != 0, {"script opens: ", path});
    if (fd == 0) return;
    forever begin
      if ($fscanf(fd, "%s", word) != 1) begin
        check(1'b0, "script ends without end");
        break;
      end
      if (word == "end") break;
      if (word == "job") begin
        int k, prod_log2, c_lines, rows_cap, rows_level;
        void'($fscanf(fd, "%d %d %d %d %d", k, prod_log2, c_lines, rows_cap, rows_level));
        new_job(k, prod_log2, c_lines, rows_cap, rows_level);
      end else if (word == "regs") begin
        int alpha, lcut, lbal, budget, capv, yield_en, move_cost;
        void'($fscanf(fd, "%d %d %d %d %d %d %d", alpha, lcut, lbal, budget, capv, yield_en,
                      move_cost));
        // registers are sampled when a window is taken
        while (win_valid) @(posedge clk);
        regs.alpha      = 16'(alpha);
        regs.lambda_cut = 16'(lcut);
        regs.lambda_bal = 16'(lbal);
        regs.budget     = 16'(budget);
        regs.cap        = 16'(capv);
        regs.yield_en   = yield_en[0];
        regs.move_cost  = 16'(move_cost);
      end else if (word == "dir") begin
        int count;
        void'($fscanf(fd, "%d", count));
        drain();
        directory.delete();
        for (int i = 0; i < count; i++) begin
          longint okey;
          int     cluster;
          void'($fscanf(fd, "%d %d", okey, cluster));
          directory[okey] = cluster;
        end
      end else if (word == "port") begin
        void'($fscanf(fd, "%d %d", port_next, port_row_lines));
      end else if (word == "compute") begin
        int mode;
        void'($fscanf(fd, "%d", mode));
        compute_fast = mode != 1;
        compute_hold = mode == 2;
      end else if (word == "window") begin
        part_window w;
        int last;
        w = new();
        void'($fscanf(fd, "%s %d %d %d %d %d %s %d", w.name, w.nnz, w.rows, w.keys, last,
                      w.fill, w.event_kind, w.arg));
        w.last     = last != 0;
        w.port_lines = port_next;
        port_next    = 0;
        w.row_of   = new[w.nnz];
        w.key_of   = new[w.nnz];
        w.okey     = new[w.rows];
        w.carry    = new[w.rows];
        w.prev_row = new[w.rows];
        for (int i = 0; i < w.nnz; i++) void'($fscanf(fd, "%d %d", w.row_of[i], w.key_of[i]));
        for (int r = 0; r < w.rows; r++) begin
          int c;
          void'($fscanf(fd, "%d %d %d", w.okey[r], c, w.prev_row[r]));
          w.carry[r] = c != 0;
        end
        play(w);
      end else begin
        check(1'b0, {"unknown script item ", word});
        break;
      end
    end
    drain();
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    string script;
    string results;
    errors          = 0;
    checks          = 0;
    cycle_count     = 0;
    lookups         = 0;
    offered         = 0;
    finished        = 0;
    in_progress     = 0;
    window_no       = 0;
    rst_n           = 1'b0;
    cfg             = '0;
    job_start       = 1'b0;
    regs            = '0;
    stop            = 1'b0;
    flush           = 1'b0;
    win_valid       = 1'b0;
    win             = '0;
    out_ready       = 1'b0;
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      port_en[c] = 1'b0;
      port_rd[c] = '0;
    end
    compute_fast    = 1'b1;
    compute_hold    = 1'b0;
    draining        = 1'b0;
    yield_force     = 1'b0;
    window_in_lanes = 0;
    last_phase      = 0;
    buf_busy[0]     = 1'b0;
    buf_busy[1]     = 1'b0;
    group           = "reset";
    repeat (5) @(posedge clk);
    check(!win_ready && !out_valid && !res_rd_en, "no transfer while in reset");
    rst_n <= 1'b1;
    @(posedge clk);
    check(win_ready, "window taken in the first cycle after reset");

    // dsk_window offers a window in the cycle after its last record
    if (!$value$plusargs("offer_gap=%d", offer_gap)) offer_gap = 0;
    if (!$value$plusargs("script=%s", script)) script = "";
    if (!$value$plusargs("results=%s", results)) results = "results.txt";
    check(script != "", "+script names the window script");
    result_fd = $fopen(results, "w");
    check(result_fd != 0, {"results file opens: ", results});
    group = script;
    if (script != "" && result_fd != 0) run_script(script);
    if (result_fd != 0) $fclose(result_fd);

    $display("directory lookups: %0d", lookups);
    foreach (phases_hit[name]) $display("stopped or reset in: %s", name);
    $display("stopped, flushed or reset with a window held behind a refining one: %0d",
             held_events_done);
    $display("tb_dsk_part: %0d windows, %0d checks, %0d errors", finished, checks, errors);
    if (errors != 0) $fatal(1, "tb_dsk_part FAILED");
    $finish;
  end

  initial begin
    #2_000_000_000;
    $fatal(1, "tb_dsk_part: time-out");
  end

endmodule
