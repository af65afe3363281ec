// =============================================================================
// tb_dsk_part.sv : dsk_part testbench with window-buffer model
// =============================================================================

module tb_dsk_part;
  import dsk_pkg::*;

  parameter int unsigned N_CLUSTERS = 8;
  parameter int unsigned WINDOW_NNZ = 2048;
  localparam int unsigned N_PORTS = 2;
  // Cycles a window may take beyond one per row in each pass
  localparam int unsigned PART_OVERHEAD = 16;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                         clk;
  logic                         rst_n;
  dsk_job_cfg_t                 cfg;
  logic                         job_start;
  dsk_part_regs_t               regs;
  logic                         stop;
  logic                         flush;
  logic                         win_valid;
  logic                         win_ready;
  dsk_win_info_t                win;
  logic           [N_PORTS-1:0] row_rd_en;
  dsk_win_rd_t    [N_PORTS-1:0] row_rd;
  dsk_row_info_t  [N_PORTS-1:0] row_rd_data;
  logic           [N_PORTS-1:0] key_rd_en;
  dsk_win_rd_t    [N_PORTS-1:0] key_rd;
  dsk_key_info_t  [N_PORTS-1:0] key_rd_data;
  logic           [N_PORTS-1:0] rec_rd_en;
  dsk_win_rd_t    [N_PORTS-1:0] rec_rd;
  dsk_rec_t       [N_PORTS-1:0] rec_rd_data;
  logic                         out_valid;
  logic                         out_ready;
  dsk_part_out_t                out;
  logic                         list_rd_en;
  dsk_list_rd_t                 list_rd;
  logic           [   ID_W-1:0] list_rd_data;
  logic                         compute_waiting;

  dsk_part #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ),
      .N_PORTS   (N_PORTS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_job_start      (job_start),
      .i_regs           (regs),
      .i_stop           (stop),
      .i_flush          (flush),
      .i_win_valid      (win_valid),
      .o_win_ready      (win_ready),
      .i_win            (win),
      .o_row_rd_en      (row_rd_en),
      .o_row_rd         (row_rd),
      .i_row_rd_data    (row_rd_data),
      .o_key_rd_en      (key_rd_en),
      .o_key_rd         (key_rd),
      .i_key_rd_data    (key_rd_data),
      .o_rec_rd_en      (rec_rd_en),
      .o_rec_rd         (rec_rd),
      .i_rec_rd_data    (rec_rd_data),
      .o_out_valid      (out_valid),
      .i_out_ready      (out_ready),
      .o_out            (out),
      .i_list_rd_en     (list_rd_en),
      .i_list_rd        (list_rd),
      .o_list_rd_data   (list_rd_data),
      .i_compute_waiting(compute_waiting)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Window buffer model, read latency WIN_RD_LAT
  // ---------------------------------------------------------------------------
  dsk_row_info_t row_mem [      2] [WINDOW_NNZ];
  int            buf_rows[      2];
  dsk_row_info_t row_pipe[N_PORTS] [WIN_RD_LAT];
  int            errors;
  int            checks;

  always @(posedge clk) begin
    for (int p = 0; p < int'(N_PORTS); p++) begin
      for (int s = int'(WIN_RD_LAT) - 1; s > 0; s--) begin
        row_pipe[p][s] <= row_pipe[p][s-1];
      end
      if (rst_n && row_rd_en[p]) begin
        if (int'(row_rd[p].addr) >= buf_rows[row_rd[p].buf_sel]) begin
          $error("row read past the window: buffer %0d row %0d", row_rd[p].buf_sel, row_rd[p].addr);
          errors++;
        end
        row_pipe[p][0] <= row_mem[row_rd[p].buf_sel][row_rd[p].addr];
      end else begin
        row_pipe[p][0] <= 'x;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < int'(N_PORTS); p++) begin
      row_rd_data[p] = row_pipe[p][WIN_RD_LAT-1];
    end
  end

  assign key_rd_data = '0;
  assign rec_rd_data = '0;

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // Per window: row degree, carry flag and previous row
  int degree[WINDOW_NNZ];
  bit carry[WINDOW_NNZ];
  int prev_row[WINDOW_NNZ];
  int nrows;
  int nnz;
  int cap;
  int window_no;
  bit have_prev;
  // Cluster of every row of the previous window, from the DUT's lists
  int prev_cluster[WINDOW_NNZ];
  int prev_nrows;
  // Lists read back from the DUT
  int got_list[N_CLUSTERS][$];
  int got_cluster[WINDOW_NNZ];
  longint total_cycles;
  longint total_bound;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR: %s (window %0d)", what, window_no);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Window generation
  // ---------------------------------------------------------------------------
  // Rows of the previous window may carry at most once each.
  task automatic gen_carries(input int percent);
    int pool[$];
    for (int r = 0; r < prev_nrows; r++) pool.push_back(r);
    pool.shuffle();
    for (int r = 0; r < nrows; r++) begin
      carry[r]    = 1'b0;
      prev_row[r] = 0;
      if (have_prev && pool.size() > 0 && ($urandom_range(99) < percent)) begin
        carry[r]    = 1'b1;
        prev_row[r] = pool.pop_front();
      end
    end
  endtask

  task automatic gen_random(input int max_rows, input int max_degree, input int carry_pct);
    int limit;
    limit = N_CLUSTERS * cap;
    if (limit > max_rows) limit = max_rows;
    nrows = $urandom_range(limit, 1);
    nnz   = 0;
    for (int r = 0; r < nrows; r++) begin
      int room;
      room = WINDOW_NNZ - nnz - (nrows - r - 1);
      degree[r] = $urandom_range(max_degree, 1);
      if (degree[r] > room) degree[r] = room;
      nnz += degree[r];
    end
    gen_carries(carry_pct);
  endtask

  // ---------------------------------------------------------------------------
  // Reference placement of the rows that are not carried
  // ---------------------------------------------------------------------------
  task automatic model_place(output int expect_cluster[WINDOW_NNZ],
                             output int expect_list[N_CLUSTERS][$]);
    int load [N_CLUSTERS];
    int count[N_CLUSTERS];
    int prev;
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      load[c]  = 0;
      count[c] = 0;
      expect_list[c].delete();
    end
    for (int r = 0; r < nrows; r++) begin
      if (carry[r]) begin
        int c;
        c = prev_cluster[prev_row[r]];
        expect_cluster[r] = c;
        expect_list[c].push_back(r);
        load[c] += degree[r];
        count[c]++;
      end
    end
    prev = -1;
    for (int r = 0; r < nrows; r++) begin
      if (!carry[r]) begin
        int best;
        best = -1;
        for (int pass = 0; pass < 2 && best < 0; pass++) begin
          for (int c = 0; c < int'(N_CLUSTERS); c++) begin
            if (count[c] < cap && (pass == 1 || c != prev)) begin
              if (best < 0 || load[c] < load[best]) best = c;
            end
          end
        end
        expect_cluster[r] = best;
        if (best >= 0) begin
          expect_list[best].push_back(r);
          load[best] += degree[r];
          count[best]++;
        end
        prev = best;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drive one window and check its result
  // ---------------------------------------------------------------------------
  task automatic read_lists(input int buf_sel, input dsk_part_out_t result);
    for (int c = 0; c < int'(N_CLUSTERS); c++) got_list[c].delete();
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      for (int i = 0; i < int'(result.rows[c]); i++) begin
        @(posedge clk);
        list_rd_en      <= 1'b1;
        list_rd.buf_sel <= buf_sel[0];
        list_rd.cluster <= CL_W'(c);
        list_rd.index   <= SLOT_W'(i);
        if ($urandom_range(3) == 0) begin
          @(posedge clk);
          list_rd_en <= 1'b0;
        end
      end
    end
    @(posedge clk);
    list_rd_en <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // Capture list data WIN_RD_LAT cycles after each read
  logic [LIST_RD_LAT:1]           lt_valid;
  logic [LIST_RD_LAT:1][CL_W-1:0] lt_cluster;
  always @(posedge clk) begin
    lt_valid[1]   <= list_rd_en;

    lt_cluster[1] <= list_rd.cluster;
    for (int s = 2; s <= int'(LIST_RD_LAT); s++) begin
      lt_valid[s]   <= lt_valid[s-1];
      lt_cluster[s] <= lt_cluster[s-1];
    end
    if (lt_valid[LIST_RD_LAT]) begin
      got_list[lt_cluster[LIST_RD_LAT]].push_back(int'(list_rd_data));

    end
  end

  task automatic run_window(input string group);
    int            buf_sel;
    int            start_cycle;
    int            cycles;
    int            ncarried;
    int            expect_cluster[WINDOW_NNZ];
    int            expect_list   [N_CLUSTERS] [$];
    int            seen          [WINDOW_NNZ];
    dsk_win_info_t info;
    dsk_part_out_t result;

    buf_sel  = window_no % 2;
    ncarried = 0;
    for (int r = 0; r < nrows; r++) begin
      row_mem[buf_sel][r].okey     = KEY_W'(r * 7 + window_no);
      row_mem[buf_sel][r].degree   = CNT_W'(degree[r]);
      row_mem[buf_sel][r].head     = ID_W'(r);
      row_mem[buf_sel][r].carry    = carry[r];
      row_mem[buf_sel][r].prev_row = ID_W'(prev_row[r]);
      ncarried += carry[r];
    end
    buf_rows[buf_sel] = nrows;

    info              = '0;
    info.buf_sel      = buf_sel[0];
    info.window       = WIN_W'(window_no);
    info.nnz          = CNT_W'(nnz);
    info.nrows        = CNT_W'(nrows);
    info.nkeys        = CNT_W'(1);
    info.cause        = CLOSE_NNZ;
    info.has_prev     = have_prev;

    // offer the window
    @(posedge clk);
    win_valid <= 1'b1;
    win       <= info;
    do @(posedge clk); while (!win_ready);
    start_cycle = cycle_count;
    win_valid <= 1'b0;

    // take the result after a random delay
    while (!out_valid) @(posedge clk);
    cycles = cycle_count - start_cycle;
    repeat ($urandom_range(3)) @(posedge clk);
    result = out;
    out_ready <= 1'b1;
    @(posedge clk);
    out_ready <= 1'b0;
    read_lists(buf_sel, result);

    model_place(expect_cluster, expect_list);

    // window info and counts
    check(result.win == info, {group, ": window info passed through"});
    for (int r = 0; r < nrows; r++) seen[r] = 0;
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      int ncar;
      ncar = 0;
      check(int'(result.rows[c]) <= cap, {group, ": rows within c_rows_cap"});
      check(got_list[c].size() == int'(result.rows[c]), {group, ": list length matches count"});
      for (int i = 0; i < got_list[c].size(); i++) begin
        int r;
        r = got_list[c][i];
        if (r < 0 || r >= nrows) begin
          check(1'b0, {group, ": list entry names a row of the window"});
          continue;
        end
        seen[r]++;
        got_cluster[r] = c;
        if (carry[r]) ncar++;
        check(carry[r] == (i < int'(result.carried[c])), {group, ": carried rows first"});
      end
      check(ncar == int'(result.carried[c]), {group, ": carried count matches"});
      check(got_list[c] == expect_list[c], {group, ": list equals reference placement"});
    end
    for (int r = 0; r < nrows; r++) begin
      check(seen[r] == 1, {group, ": row placed exactly once"});
      if (carry[r]) begin
        check(got_cluster[r] == prev_cluster[prev_row[r]], {group, ": carried row pinned"});
      end
    end
    for (int r = 0; r < nrows; r++) begin
      check(expect_cluster[r] >= 0, {group, ": reference found room"});
    end

    // both passes at one row per cycle
    check(cycles <= nrows + (nrows - ncarried) + int'(PART_OVERHEAD), {
          group, ": placement at one row per cycle"});
    total_cycles += cycles;
    total_bound += nrows + (nrows - ncarried);

    // keep this window as the previous one
    for (int r = 0; r < nrows; r++) prev_cluster[r] = got_cluster[r];
    prev_nrows = nrows;
    have_prev  = 1'b1;
    window_no++;
  endtask

  task automatic new_job(input int new_cap);
    cap            = new_cap;
    cfg            = '0;
    cfg.c_rows_cap = (SLOT_W + 1)'(new_cap);
    have_prev      = 1'b0;
    prev_nrows     = 0;
    window_no      = 0;
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
  endtask

  task automatic report(input string group, input int before_checks, input int before_errors);
    $display("%-40s %6d checks %4d errors", group, checks - before_checks, errors - before_errors);
  endtask

  int cycle_count;
  always @(posedge clk) cycle_count <= cycle_count + 1;

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int c0;
    int e0;
    errors          = 0;
    checks          = 0;
    cycle_count     = 0;
    total_cycles    = 0;
    total_bound     = 0;
    rst_n           = 1'b0;
    cfg             = '0;
    job_start       = 1'b0;
    regs            = '0;
    stop            = 1'b0;
    flush           = 1'b0;
    win_valid       = 1'b0;
    win             = '0;
    out_ready       = 1'b0;
    list_rd_en      = 1'b0;
    list_rd         = '0;
    compute_waiting = 1'b0;
    buf_rows[0]     = 0;
    buf_rows[1]     = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // random windows with carried rows across several jobs
    c0 = checks;
    e0 = errors;
    for (int job = 0; job < 6; job++) begin
      new_job((job % 3 == 0) ? 512 : $urandom_range(64, 4));
      for (int w = 0; w < 8; w++) begin
        gen_random(WINDOW_NNZ, (w % 2 == 1) ? 4 : 40, 40);
        run_window("random windows");
      end
    end
    report("random windows", c0, e0);

    // a window with one output row
    c0 = checks;
    e0 = errors;
    new_job(512);
    nrows     = 1;
    degree[0] = WINDOW_NNZ;
    nnz       = WINDOW_NNZ;
    gen_carries(0);
    run_window("single output row");
    nrows     = 1;
    degree[0] = 17;
    nnz       = 17;
    gen_carries(100);
    run_window("single output row");
    report("single output row", c0, e0);

    // more heavy rows than clusters, each above the balance cap
    c0 = checks;
    e0 = errors;
    new_job(294);
    nrows = N_CLUSTERS + 1;
    nnz   = 0;
    for (int r = 0; r < nrows; r++) begin
      degree[r] = WINDOW_NNZ / nrows;
      nnz += degree[r];
    end
    gen_carries(0);
    run_window("heavy rows above the cap");
    nrows = 20;
    nnz   = 0;
    for (int r = 0; r < nrows; r++) begin
      degree[r] = (r < 12) ? (WINDOW_NNZ / 16) : 3;
      nnz += degree[r];
    end
    gen_carries(30);
    run_window("heavy rows above the cap");
    report("heavy rows above the cap", c0, e0);

    // row counts at c_rows_cap on every cluster
    c0 = checks;
    e0 = errors;
    for (int job = 0; job < 3; job++) begin
      new_job(job + 1);
      for (int w = 0; w < 6; w++) begin
        nrows = N_CLUSTERS * cap - ((w == 0) ? 0 : $urandom_range(2));
        nnz   = 0;
        for (int r = 0; r < nrows; r++) begin
          degree[r] = $urandom_range(30, 1);
          nnz += degree[r];
        end
        gen_carries(70);
        run_window("rows at c_rows_cap");
      end
    end
    new_job(256);
    nrows = WINDOW_NNZ;
    nnz   = WINDOW_NNZ;
    for (int r = 0; r < nrows; r++) degree[r] = 1;
    gen_carries(0);
    run_window("rows at c_rows_cap");
    nrows = WINDOW_NNZ;
    for (int r = 0; r < nrows; r++) degree[r] = 1;
    gen_carries(90);
    run_window("rows at c_rows_cap");
    report("rows at c_rows_cap", c0, e0);

    // every row carried, then none
    c0 = checks;
    e0 = errors;
    new_job(64);
    gen_random(300, 8, 0);
    run_window("carried rows pinned");
    for (int w = 0; w < 6; w++) begin
      int keep;
      keep  = prev_nrows;
      nrows = keep;
      nnz   = 0;
      for (int r = 0; r < nrows; r++) begin
        degree[r] = $urandom_range(8, 1);
        nnz += degree[r];
      end
      gen_carries(100);
      run_window("carried rows pinned");
    end
    report("carried rows pinned", c0, e0);

    // reset in the middle of a window, then a clean window
    c0 = checks;
    e0 = errors;
    new_job(128);
    gen_random(WINDOW_NNZ, 4, 0);
    buf_rows[0] = nrows;
    for (int r = 0; r < nrows; r++) row_mem[0][r] = '0;
    @(posedge clk);
    win_valid <= 1'b1;
    win       <= '0;
    win.nrows <= CNT_W'(nrows);
    win.nnz   <= CNT_W'(nnz);
    do @(posedge clk); while (!win_ready);
    win_valid <= 1'b0;
    repeat (nrows / 2) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    check(!win_ready && !out_valid, "reset: no transfer accepted in reset");
    rst_n <= 1'b1;
    @(posedge clk);
    new_job(128);
    gen_random(WINDOW_NNZ, 4, 0);
    run_window("reset mid-window");
    gen_random(WINDOW_NNZ, 4, 50);
    run_window("reset mid-window");
    report("reset mid-window", c0, e0);

    // stop and flush in the middle of a window, then a clean window
    c0 = checks;
    e0 = errors;
    new_job(64);
    gen_random(WINDOW_NNZ, 4, 0);
    buf_rows[0] = nrows;
    for (int r = 0; r < nrows; r++) row_mem[0][r] = '0;
    @(posedge clk);
    win_valid <= 1'b1;
    win       <= '0;
    win.nrows <= CNT_W'(nrows);
    win.nnz   <= CNT_W'(nnz);
    do @(posedge clk); while (!win_ready);
    win_valid <= 1'b0;
    repeat (nrows / 3) @(posedge clk);
    stop <= 1'b1;
    @(posedge clk);
    begin
      bit quiet;
      quiet = 1'b1;
      repeat (20) begin
        @(posedge clk);
        if (row_rd_en != '0 || win_ready) quiet = 1'b0;
      end
      check(quiet, "stop and flush: no read and no window taken while stopped");
    end
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    stop  <= 1'b0;
    @(posedge clk);
    check(!out_valid && win_ready, "stop and flush: idle after flush");
    new_job(64);
    gen_random(WINDOW_NNZ, 4, 0);
    run_window("stop and flush");
    gen_random(WINDOW_NNZ, 4, 50);
    run_window("stop and flush");
    report("stop and flush", c0, e0);

    $display("placement cycles %0d against one row per cycle per pass %0d", total_cycles,
             total_bound);
    $display("tb_dsk_part: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_dsk_part FAILED");
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "tb_dsk_part: time-out");
  end

endmodule
