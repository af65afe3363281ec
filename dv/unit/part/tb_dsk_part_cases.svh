// =============================================================================
// tb_dsk_part_cases.svh : dsk_part test groups
// =============================================================================

  // Groups 1 and 16 measure the partition targets and run with +accept only.
  // +group=<n> runs one group.
  function automatic bit want_group(input int n);
    int only;
    bit accept;
    if ($value$plusargs("group=%d", only)) return only == n;
    accept = $test$plusargs("accept");
    return accept == (n == 1 || n == 16);
  endfunction

  // Windows of the throughput tensors, written by part_windows.py
  task automatic run_window_file(input string path, input string result_path);
    int fd;
    int out_fd;
    int count;
    string word;
    fd = $fopen(path, "r");
    check(fd != 0, {"window file opens: ", path});
    if (fd == 0) return;
    out_fd = $fopen(result_path, "w");
    check(out_fd != 0, {"placement file opens: ", result_path});
    void'($fscanf(fd, "%s %d", word, count));
    for (int w = 0; w < count; w++) begin
      int n;
      int rows;
      int keys;
      int first;
      int     row_label[WINDOW_NNZ];
      int     key_label[WINDOW_NNZ];
      longint label_okey[$];
      void'($fscanf(fd, "%s %d %d %d %d", word, n, rows, keys, first));
      for (int i = 0; i < n; i++) void'($fscanf(fd, "%d %d", row_label[i], key_label[i]));
      for (int r = 0; r < rows; r++) begin
        longint okey;
        void'($fscanf(fd, "%d", okey));
        label_okey.push_back(okey);
      end
      if (first != 0) new_job(64, 8);
      compact(n, row_label, key_label, label_okey);
      check(nrows == rows && nkeys == keys, "window file ids in order of first appearance");
      run_window();
      note_objective();
      $fwrite(out_fd, "window %0d %0d %0d %0d %0d\n", w, nrows, last_cycles, last_deadline,
              last_exact);
      for (int r = 0; r < nrows; r++) $fwrite(out_fd, "%0d\n", got_cluster[r]);
    end
    $fclose(fd);
    $fclose(out_fd);
  endtask

  int hub_windows;
  // Three hubs each above WINDOW_NNZ / N_CLUSTERS need N_CLUSTERS of 4 or more.
  localparam int HUBS = (N_CLUSTERS >= 4) ? 3 : 1;
  int hubs = HUBS;
  int moved_rows;

  // Window from an explicit stream of row and key labels, rows fresh or kept
  int     stream_row[WINDOW_NNZ];
  int     stream_key[WINDOW_NNZ];
  longint stream_okey[$];

  task automatic gen_stream(input int n, input int rows);
    stream_okey.delete();
    for (int r = 0; r < rows; r++) begin
      stream_okey.push_back(next_okey);
      next_okey++;
    end
    compact(n, stream_row, stream_key, stream_okey);
  endtask

  // Same rows as the previous window, new nonzeros
  task automatic gen_all_carried(input int n, input int key_pool);
    stream_okey.delete();
    for (int r = 0; r < prev_nrows; r++) stream_okey.push_back(prev_okey[r]);
    for (int i = 0; i < n; i++) begin
      stream_row[i] = (i < prev_nrows) ? i : pick(prev_nrows, 1.5);
      stream_key[i] = pick(key_pool, 2.0);
    end
    compact(n, stream_row, stream_key, stream_okey);
  endtask

  // Placement of the last window, to compare register settings
  int saved_cluster[WINDOW_NNZ];

  function automatic bit differs_from_saved();
    for (int r = 0; r < nrows; r++) if (saved_cluster[r] != got_cluster[r]) return 1'b1;
    return 1'b0;
  endfunction

  // Rerun the current window contents from the same previous state
  int     keep_prev_cluster[WINDOW_NNZ];
  int     keep_prev_rows_on[N_CLUSTERS];
  longint keep_prev_okey[WINDOW_NNZ];
  int     keep_prev_nrows;
  int     keep_window_no;

  task automatic save_state();
    for (int r = 0; r < prev_nrows; r++) begin
      keep_prev_cluster[r] = prev_cluster[r];
      keep_prev_okey[r]    = prev_okey[r];
    end
    for (int c = 0; c < int'(N_CLUSTERS); c++) keep_prev_rows_on[c] = prev_rows_on[c];
    keep_prev_nrows = prev_nrows;
    keep_window_no  = window_no;
  endtask

  task automatic restore_state();
    for (int r = 0; r < keep_prev_nrows; r++) begin
      prev_cluster[r] = keep_prev_cluster[r];
      prev_okey[r]    = keep_prev_okey[r];
    end
    for (int c = 0; c < int'(N_CLUSTERS); c++) prev_rows_on[c] = keep_prev_rows_on[c];
    prev_nrows = keep_prev_nrows;
    window_no  = keep_window_no;
  endtask

  // True when the change moves the reference's placement of the window
  task automatic reference_differs(input dsk_part_regs_t changed, output bit differs);
    int base_p[WINDOW_NNZ];
    regs = open_regs();
    ref_partition(1'b1);
    for (int r = 0; r < nrows; r++) base_p[r] = ref_p[r];
    regs = changed;
    ref_partition(1'b1);
    differs = 1'b0;
    for (int r = 0; r < nrows; r++) if (base_p[r] != ref_p[r]) differs = 1'b1;
  endtask

  // One register changed on a window, against the unbudgeted settings. A
  // register that does not cut refinement gets a window on which the
  // reference's placement changes, drawn again when the current one shows
  // none, so the check does not depend on one draw.
  task automatic register_effect(input string name, input dsk_part_regs_t changed,
                                 input int yield_after = -1);
    int base_moves;
    if (yield_after < 0 && changed.budget == open_regs().budget) begin
      bit differs;
      int draws;
      draws = 0;
      restore_state();
      reference_differs(changed, differs);
      while (!differs && draws < 16) begin
        gen_window(N_CLUSTERS * 16, WINDOW_NNZ / 2, WINDOW_NNZ / 4, 1.3, 2.0, 60, 0);
        reference_differs(changed, differs);
        draws++;
      end
      check(differs, {name, " changes the reference placement of a window"});
    end
    regs = open_regs();
    restore_state();
    run_window();
    base_moves = last_moves;
    for (int r = 0; r < nrows; r++) saved_cluster[r] = got_cluster[r];
    regs = changed;
    restore_state();
    run_window(1'b1, yield_after);
    check(differs_from_saved(), {name, " changes the placement"});
    $display("  %-12s moves %4d against %4d, seed cut %0d, refine cut %0d, refine cycles %0d, cycles %0d deadline %0d",
             name, last_moves, base_moves, seed_cut, refine_cut, refine_cycles, last_cycles,
             last_deadline);
  endtask

  // F_hw / F_ref over a group, for the report
  longint grp_f_hw;
  longint grp_f_ref;
  real    worst_ratio;
  real    worst_balance;
  int     balance_windows;

  task automatic note_objective();
    longint load[N_CLUSTERS];
    longint busiest;
    int     biggest;
    real    ratio;
    grp_f_hw += last_f_hw;
    grp_f_ref += last_f_ref;
    check(last_f_hw >= last_f_ref - ((last_f_ref < 0) ? -last_f_ref : last_f_ref) / 10,
          "objective within 10% of the unbudgeted reference");
    for (int j = 0; j < int'(N_CLUSTERS); j++) load[j] = 0;
    biggest = 0;
    for (int r = 0; r < nrows; r++) begin
      load[got_cluster[r]] += degree[r];
      if (degree[r] > biggest) biggest = degree[r];
    end
    busiest = 0;
    for (int j = 0; j < int'(N_CLUSTERS); j++) if (load[j] > busiest) busiest = load[j];
    if (biggest * int'(N_CLUSTERS) <= nnz) begin
      ratio = real'(busiest) * N_CLUSTERS / nnz;
      if (ratio > worst_balance) worst_balance = ratio;
      balance_windows++;
      check(ratio <= 1.15, "busiest cluster within 1.15 of the mean");
    end
  endtask

  initial begin
    errors          = 0;
    checks          = 0;
    cycle_count     = 0;
    lookups         = 0;
    exact_windows   = 0;
    converged_windows = 0;
    f_hw_sum        = 0;
    f_ref_sum       = 0;
    next_okey       = 1000;
    rst_n           = 1'b0;
    cfg             = '0;
    job_start       = 1'b0;
    regs            = reset_regs();
    stop            = 1'b0;
    flush           = 1'b0;
    win_valid       = 1'b0;
    win             = '0;
    out_ready       = 1'b0;
    list_rd_en      = 1'b0;
    list_rd         = '0;
    compute_waiting = 1'b0;
    group           = "reset";
    for (int b = 0; b < 2; b++) begin
      buf_rows[b] = 0;
      buf_keys[b] = 0;
    end
    tap_noise       = 1'b0;
    tap_noise_count = 0;
    repeat (5) @(posedge clk);
    check(!win_ready && !out_valid && !res_rd_en && row_rd_en == '0,
          "no transfer while in reset");
    rst_n <= 1'b1;
    @(posedge clk);

    // -------------------------------------------------------------------------
    if (want_group(0)) begin
      begin_group("random windows, reference exact");
      for (int job = 0; job < 4; job++) begin
        int jcap;
        jcap = (job == 0) ? 64 : ((job == 1) ? 512 : $urandom_range(48, 4));
        regs = open_regs();
        new_job(jcap, 32);
        for (int w = 0; w < 6; w++) begin
          int rows_max;
          int n;
          rows_max = int'(N_CLUSTERS) * jcap / 2;
          if (rows_max > int'(WINDOW_NNZ) / 2) rows_max = WINDOW_NNZ / 2;
          n = $urandom_range(WINDOW_NNZ, 16);
          gen_window($urandom_range(rows_max, 1), n, $urandom_range(WINDOW_NNZ / 2, 4),
                     (w % 2) ? 1.0 : 2.0, 2.5, 40, 20);
          run_window();
          age_residents(30);
        end
      end
      end_group();
    end

    // -------------------------------------------------------------------------
    if (want_group(1)) begin
      begin_group("reset register values, k = 128");
      grp_f_hw        = 0;
      grp_f_ref       = 0;
      worst_balance   = 0.0;
      balance_windows = 0;
      regs            = reset_regs();
      new_job(64, 8);
      for (int w = 0; w < 8; w++) begin
        int rows_max;
        rows_max = int'(N_CLUSTERS) * 32;
        gen_window(rows_max, (w % 2) ? WINDOW_NNZ / 2 : WINDOW_NNZ / 4, WINDOW_NNZ / 4, 1.6, 2.0,
                   30, 10);
        run_window();
        note_objective();
        begin
          longint f_seed;
          ref_partition(1'b0);
          f_seed = objective(ref_p);
          $display("  seed-only reference F / refined reference F %0.3f",
                   real'(f_seed) / real'(last_f_ref));
        end
        $display("  window %2d: nnz %4d rows %4d keys %4d cycles %5d deadline %5d seed %5d refine %4d moves %3d F_hw/F_ref %0.3f",
                 window_no - 1, nnz, nrows, nkeys, last_cycles, last_deadline, seed_cycles,
                 refine_cycles, last_moves, real'(last_f_hw) / real'(last_f_ref));
        age_residents(30);
      end
      $display("  F_hw / F_ref over the group %0.3f, worst balance %0.3f over %0d windows",
               real'(grp_f_hw) / real'(grp_f_ref), worst_balance, balance_windows);
      end_group();
    end

    // -------------------------------------------------------------------------
    if (want_group(2)) begin
      begin_group("single output row");
      regs = open_regs();
      new_job(512, 32);
      for (int i = 0; i < int'(WINDOW_NNZ); i++) begin
        stream_row[i] = 0;
        stream_key[i] = i;
      end
      gen_stream(WINDOW_NNZ, 1);
      run_window();
      for (int i = 0; i < int'(WINDOW_NNZ); i++) stream_key[i] = 0;
      gen_stream(WINDOW_NNZ, 1);
      run_window();
      gen_all_carried(17, 1);
      run_window();
      end_group();
    end

    // -------------------------------------------------------------------------
    if (want_group(3)) begin
      begin_group("every nonzero on one key");
      regs = open_regs();
      new_job(64, 32);
      for (int i = 0; i < int'(WINDOW_NNZ); i++) begin
        stream_row[i] = i % (N_CLUSTERS * 32);
        stream_key[i] = 0;
      end
      gen_stream(WINDOW_NNZ, N_CLUSTERS * 32);
      run_window();
      end_group();
    end

    // -------------------------------------------------------------------------
    if (want_group(4)) begin
      begin_group("hub keys above the degree limit");
      regs = open_regs();
      new_job(64, 32);
      for (int w = 0; w < 3; w++) begin
        for (int i = 0; i < int'(WINDOW_NNZ); i++) begin
          stream_row[i] = pick(N_CLUSTERS * 24, 1.3);
          // the hubs take three quarters of the nonzeros, the rest spread thin
          stream_key[i] = (i % 4 != 3) ? (i % hubs) : hubs + pick(WINDOW_NNZ / 4, 1.5);
        end
        gen_stream(WINDOW_NNZ, N_CLUSTERS * 24);
        for (int c = 0; c < hubs && c < nkeys; c++) begin
          if (kdegree[c] > int'(HUB)) hub_windows++;
        end
        run_window();
      end
      check(hub_windows > 0, "hub keys present");
      end_group();
    end

    // -------------------------------------------------------------------------
    if (want_group(5)) begin
      begin_group("budget 0");
      regs        = reset_regs();
      regs.budget = 16'd0;
      new_job(64, 32);
      for (int w = 0; w < 4; w++) begin
        gen_window(N_CLUSTERS * 16, WINDOW_NNZ / 2, WINDOW_NNZ / 8, 1.5, 2.0, 40, 0);
        run_window();
        check(last_moves == 0, "no refinement move with a budget of 0");
        check(refine_cycles <= 1, "refinement takes no cycle with a budget of 0");
      end
      end_group();
    end

    // -------------------------------------------------------------------------
    if (want_group(6)) begin
      begin_group("YIELD in mid-refinement");
      regs          = open_regs();
      regs.yield_en = 1'b1;
      new_job(64, 32);
      for (int w = 0; w < 4; w++) begin
        gen_window(N_CLUSTERS * 24, WINDOW_NNZ / 2, WINDOW_NNZ / 4, 1.5, 2.0, 40, 0);
        run_window(1'b1, 20 + 10 * w);
        check(refine_yield, "refinement stopped by YIELD");
      end
      regs.yield_en = 1'b0;
      gen_window(N_CLUSTERS * 24, WINDOW_NNZ / 2, WINDOW_NNZ / 4, 1.5, 2.0, 40, 0);
      run_window(1'b1, 20);
      check(!refine_yield, "compute waiting without YIELD does not stop refinement");
      end_group();
    end

    // -------------------------------------------------------------------------
    if (want_group(7)) begin
      begin_group("every row carried");
      regs = open_regs();
      new_job(64, 32);
      gen_window(N_CLUSTERS * 16, WINDOW_NNZ / 2, WINDOW_NNZ / 4, 1.5, 2.0, 0, 0);
      run_window();
      for (int w = 0; w < 4; w++) begin
        gen_all_carried(WINDOW_NNZ / 2, WINDOW_NNZ / 4);
        run_window();
      end
      end_group();
    end

    // -------------------------------------------------------------------------
    if (want_group(8)) begin
      begin_group("carried rows that move");
      moved_rows = 0;
      regs       = open_regs();
      regs.move_cost = 16'd0;
      new_job(64, 32);
      // the first window puts every row on the clusters in stripes the keys ignore
      gen_window(N_CLUSTERS * 16, WINDOW_NNZ / 2, WINDOW_NNZ / 4, 1.0, 2.0, 0, 0);
      run_window();
      for (int w = 0; w < 4; w++) begin
        gen_all_carried(WINDOW_NNZ / 2, WINDOW_NNZ / 8);
        run_window();
        for (int c = 0; c < int'(N_CLUSTERS); c++) moved_rows += got_list[1][c].size();
      end
      check(moved_rows > 0, "carried rows move when the cost is 0");
      regs.move_cost = 16'hFFFF;
      for (int w = 0; w < 2; w++) begin
        gen_all_carried(WINDOW_NNZ / 2, WINDOW_NNZ / 8);
        run_window();
        for (int c = 0; c < int'(N_CLUSTERS); c++) begin
          check(got_list[1][c].size() == 0, "no carried row moves at the largest cost");
        end
      end
      end_group();
    end

    // -------------------------------------------------------------------------
    if (want_group(9)) begin
      begin_group("resident rows from older windows");
      regs = open_regs();
      new_job(32, 32);
      for (int w = 0; w < 8; w++) begin
        gen_window(N_CLUSTERS * 16, WINDOW_NNZ / 2, WINDOW_NNZ / 4, 1.3, 2.0, 10, 60);
        run_window();
        age_residents(20);
      end
      check(lookups > 0, "directory looked up");
      end_group();
    end

    // -------------------------------------------------------------------------
    if (want_group(10)) begin
      begin_group("rows at capacity");
      regs = open_regs();
      for (int job = 0; job < 3; job++) begin
        new_job(job + 1, 32);
        for (int w = 0; w < 4; w++) begin
          int rows;
          rows = int'(N_CLUSTERS) * cap - ((w == 0) ? 0 : $urandom_range(1));
          gen_window(rows, rows * 3, rows, 1.0, 1.5, 70, 0);
          run_window(1'b0);
        end
      end
      // half the rows at the C-row level, room rule kept
      new_job(4, 32);
      for (int w = 0; w < 4; w++) begin
        gen_window(N_CLUSTERS * 2, N_CLUSTERS * 6, N_CLUSTERS * 4, 1.0, 1.5, 50, 0);
        run_window();
      end
      end_group();
    end

    // -------------------------------------------------------------------------
    if (want_group(11)) begin
      begin_group("light rows with a few heavy ones");
      regs = reset_regs();
      new_job(64, 8);
      for (int w = 0; w < 4; w++) begin
        int n;
        n = 0;
        for (int r = 0; r < int'(N_CLUSTERS) * 32; r++) begin
          int d;
          d = (r < 4) ? int'(WINDOW_NNZ) / 16 : 1 + (r % 2);
          for (int e = 0; e < d && n < int'(WINDOW_NNZ); e++) begin
            stream_row[n] = r;
            stream_key[n] = pick(WINDOW_NNZ / 4, 2.0);
            n++;
          end
        end
        gen_stream(n, N_CLUSTERS * 32);
        run_window();
      end
      end_group();
    end

    // -------------------------------------------------------------------------
    if (want_group(12)) begin
      begin_group("register effects");
      new_job(64, 32);
      regs = reset_regs();
      gen_window(N_CLUSTERS * 16, WINDOW_NNZ / 2, WINDOW_NNZ / 4, 1.3, 2.0, 0, 0);
      run_window();
      gen_window(N_CLUSTERS * 16, WINDOW_NNZ / 2, WINDOW_NNZ / 4, 1.3, 2.0, 60, 0);
      save_state();
      begin
        dsk_part_regs_t changed;
        changed = open_regs();
        changed.alpha = 16'h0010;
        register_effect("ALPHA", changed);
        changed = open_regs();
        changed.lambda_cut = 16'h0800;
        register_effect("LAMBDA_CUT", changed);
        changed = open_regs();
        changed.lambda_bal = 16'h0100;
        register_effect("LAMBDA_B", changed);
        changed = open_regs();
        changed.budget = 16'd200;
        register_effect("BUDGET", changed);
        changed = open_regs();
        changed.cap = 16'h0100;
        register_effect("CAP", changed);
        changed = open_regs();
        changed.move_cost = 16'h0000;
        register_effect("MOVE_COST", changed);
        changed = open_regs();
        changed.yield_en = 1'b1;
        register_effect("YIELD", changed, 20);
      end
      end_group();
    end

    // -------------------------------------------------------------------------
    if (want_group(13)) begin
      begin_group("cycle counts by window size, k = 128");
      regs = reset_regs();
      new_job(64, 8);
      for (int size = 64; size <= int'(WINDOW_NNZ); size *= 2) begin
        int rows;
        rows = size / 3;
        if (rows > int'(N_CLUSTERS) * 32) rows = N_CLUSTERS * 32;
        gen_window(rows, size, size / 2, 1.5, 2.0, 30, 0);
        run_window();
        $display("  W %4d rows %4d keys %4d: %5d cycles, deadline %5d, seed %5d, refine %4d, seed cut %0d",
                 nnz, nrows, nkeys, last_cycles, last_deadline, seed_cycles, refine_cycles,
                 seed_cut);
      end
      end_group();
    end

    // -------------------------------------------------------------------------
    if (want_group(14)) begin
      begin_group("reset mid-window");
      regs = reset_regs();
      new_job(64, 8);
      gen_window(N_CLUSTERS * 16, WINDOW_NNZ, WINDOW_NNZ / 4, 1.5, 2.0, 0, 0);
      load_buffer(0);
      @(posedge clk);
      win_valid    <= 1'b1;
      win          <= '0;
      win.nrows    <= CNT_W'(nrows);
      win.nkeys    <= CNT_W'(nkeys);
      win.nnz      <= CNT_W'(nnz);
      do @(posedge clk); while (!win_ready);
      win_valid <= 1'b0;
      repeat (nnz / 2 + 40) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      check(!win_ready && !out_valid, "no transfer accepted in reset");
      rst_n <= 1'b1;
      @(posedge clk);
      check(win_ready, "window taken in the first cycle after reset");
      new_job(64, 8);
      gen_window(N_CLUSTERS * 16, WINDOW_NNZ / 2, WINDOW_NNZ / 4, 1.5, 2.0, 0, 0);
      run_window();
      gen_window(N_CLUSTERS * 16, WINDOW_NNZ / 2, WINDOW_NNZ / 4, 1.5, 2.0, 50, 0);
      run_window();
      end_group();
    end

    // -------------------------------------------------------------------------
    if (want_group(15)) begin
      begin_group("stop and flush mid-window");
      regs = reset_regs();
      // The stop cycle sweeps the load, the seed and refinement.
      for (int stop_at = 16; stop_at < 3 * WINDOW_NNZ / 4; stop_at += 3 * WINDOW_NNZ / 64 + 5) begin
        new_job(64, 8);
        gen_window(N_CLUSTERS * 16, WINDOW_NNZ, WINDOW_NNZ / 4, 1.5, 2.0, 0, 0);
        load_buffer(0);
        @(posedge clk);
        win_valid    <= 1'b1;
        win          <= '0;
        win.nrows    <= CNT_W'(nrows);
        win.nkeys    <= CNT_W'(nkeys);
        win.nnz      <= CNT_W'(nnz);
        do @(posedge clk); while (!win_ready);
        win_valid <= 1'b0;
        repeat (stop_at) @(posedge clk);
        stop <= 1'b1;
        // lookups already issued finish within the read latency
        repeat (WIN_RD_LAT + 1) @(posedge clk);
        begin
          bit quiet;
          quiet = 1'b1;
          repeat (20) begin
            @(posedge clk);
            if (row_rd_en != '0 || key_rd_en != '0 || res_rd_en || win_ready) begin
              quiet = 1'b0;
            end
          end
          check(quiet, "no read and no window taken while stopped");
        end
        flush <= 1'b1;
        @(posedge clk);
        flush <= 1'b0;
        stop  <= 1'b0;
        @(posedge clk);
        check(!out_valid && win_ready, "idle after flush");
      end
      new_job(64, 8);
      gen_window(N_CLUSTERS * 16, WINDOW_NNZ / 2, WINDOW_NNZ / 4, 1.5, 2.0, 0, 0);
      run_window();
      gen_window(N_CLUSTERS * 16, WINDOW_NNZ / 2, WINDOW_NNZ / 4, 1.5, 2.0, 50, 0);
      run_window();
      end_group();
    end

    if (want_group(16)) begin
      string path;
      string result_path;
      begin_group("throughput-tensor windows");
      grp_f_hw        = 0;
      grp_f_ref       = 0;
      worst_balance   = 0.0;
      balance_windows = 0;
      regs            = reset_regs();
      if (!$value$plusargs("windows=%s", path)) path = "";
      if (!$value$plusargs("placements=%s", result_path)) result_path = "placements.txt";
      check(path != "", "+windows names the window file");
      if (path != "") run_window_file(path, result_path);
      $display("  F_hw / F_ref over the group %0.3f, worst balance %0.3f over %0d windows",
               real'(grp_f_hw) / real'(grp_f_ref), worst_balance, balance_windows);
      end_group();
    end

    $display("windows compared exactly with the reference: %0d, %0d of them converged",
             exact_windows, converged_windows);
    $display("records written to the other buffer during partitions: %0d", tap_noise_count);
    check(tap_noise_count > 0, "other-buffer records written during partitions");
    // A seed or refinement that stops early leaves every window cut, and a
    // cut window is only checked against the invariants.
    check(exact_windows > 0, "some windows are compared exactly with the reference");
    $display("tb_dsk_part: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_dsk_part FAILED");
    $finish;
  end
