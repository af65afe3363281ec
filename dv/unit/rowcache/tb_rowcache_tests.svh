// =============================================================================
// tb_rowcache_tests.svh : dsk_rowcache test sequence
// =============================================================================

longint unsigned pool[$];

// keys of window w drawn from the pool, distinct within the window
task automatic pool_keys(input int unsigned w, input int unsigned n, input int unsigned dmin,
                         input int unsigned dmax);
  longint unsigned pick[$];
  pick = pool;
  pick.shuffle();
  win_keys[w] = n;
  for (int k = 0; k < n; k++) begin
    win_ckey[w][k]   = pick[k];
    win_degree[w][k] = $urandom_range(dmin, dmax);
  end
endtask

task automatic copy_window(input int unsigned to, input int unsigned from);
  win_keys[to] = win_keys[from];
  for (int k = 0; k < win_keys[from]; k++) begin
    win_ckey[to][k]   = win_ckey[from][k];
    win_degree[to][k] = win_degree[from][k];
  end
endtask

task automatic memory_profile(input int unsigned lmin, input int unsigned lmax,
                              input int unsigned rdy, input int unsigned beat);
  lat_min       = lmin;
  lat_max       = lmax;
  req_ready_pct = rdy;
  beat_pct      = beat;
endtask

int unsigned fail_before;
int unsigned hot_lines;
int unsigned hot_cycles;
int unsigned hot_degree;
real         hot_demand;
int unsigned init_cycles;

initial begin
  $display("tb_rowcache: N_CLUSTERS %0d, WINDOW_NNZ %0d, %0d key banks", N_CLUSTERS, WINDOW_NNZ,
           KEY_BANKS);
  rst_n         = 1'b0;
  job_start     = 1'b0;
  job_gen       = '0;
  stop          = 1'b0;
  flush         = 1'b0;
  key_valid     = 1'b0;
  key           = '0;
  req_valid     = '0;
  req           = '0;
  cfg           = '0;
  epoch         = 0;
  next_gen      = '0;
  lockstep      = 1'b0;
  early_keys    = 1'b0;
  start_keys    = 1'b0;
  start_taken   = 1'b0;
  stall_pct     = 0;
  fetch_in_stop = 1'b0;
  hold_requests = 1'b0;
  hold_window   = MAXW;
  memory_profile(200, 240, 90, 100);
  set_job(128, 4, 64'h1000_0000, 512);

  // -------------------------------------------------------------------------
  // Reset, init sweep, one row for several clusters at once
  // -------------------------------------------------------------------------
  begin_group();
  fail_before = failures;
  set_job(128, 4, 64'h1000_0000, 512);
  clear_plan();
  random_keys(0, 40, 64'h1_0000_0000, N_CLUSTERS, 2 * N_CLUSTERS);
  plan_window(0, 1);
  do_reset(6);
  early_keys = 1'b1;
  fork
    watch_init(init_cycles);
    run_job("shared", 200000, 0);
  join
  early_keys = 1'b0;
  check(init_cycles <= INIT_LIMIT, $sformatf("init sweep took %0d cycles", init_cycles));
  check(fetches == 40, $sformatf("shared: %0d fetches for 40 rows", fetches));
  check(max_fetch_per_key() == 1, "shared: each row fetched once");
  end_group($sformatf(
            "reset and shared rows: init in %0d cycles, one fetch per row of %0d clusters",
            init_cycles, N_CLUSTERS), fail_before);

  // -------------------------------------------------------------------------
  // Rows shared by consecutive windows
  // -------------------------------------------------------------------------
  begin_group();
  fail_before = failures;
  epoch++;
  set_job(64, 4, 64'h3000_0000, 256);
  pool.delete();
  for (int i = 0; i < 100; i++) pool.push_back(64'(i * 7919 + 3));
  clear_plan();
  stall_pct = 20;
  for (int w = 0; w < 5; w++) begin
    pool_keys(w, 60, 1, 6);
    plan_window(w, 0);
  end
  run_job("reuse", 400000, 0);
  check(fetches == distinct_in_job(), $sformatf(
        "reuse: %0d fetches for %0d distinct rows", fetches, distinct_in_job()));
  check(max_fetch_per_key() == 1, "reuse: no row fetched twice");
  end_group("window reuse: hits across windows without refetch", fail_before);

  // -------------------------------------------------------------------------
  // Capacity at k = 512 FP32 with alternating row sets
  // -------------------------------------------------------------------------
  begin_group();
  fail_before = failures;
  epoch++;
  set_job(512, 4, 64'h4000_0000, 2048);
  clear_plan();
  stall_pct = 10;
  random_keys(0, 128, 64'h10_0000, 1, 3);
  random_keys(1, 128, 64'h10_0000, 1, 3);
  for (int k = 0; k < 128; k++) win_ckey[1][k] = win_ckey[1][k] + 64'h10_0000;
  copy_window(2, 0);
  copy_window(3, 1);
  for (int w = 0; w < 4; w++) plan_window(w, 0);
  run_job("capacity", 400000, 0);
  // A row that dies early frees its slot inside its own window, so a row
  // of the window before can survive and hit. Each row is fetched at most
  // once per window that uses it.
  check((fetches <= 512) && (fetches >= distinct_in_job()), $sformatf(
        "capacity: %0d fetches, between %0d and 512", fetches, distinct_in_job()));
  check(max_fetch_per_key() <= 2, "capacity: a row fetched at most once per window");
  end_group("capacity k=512: alternating sets, no deadlock", fail_before);

  // -------------------------------------------------------------------------
  // Lines still to fetch: two windows sharing missing rows
  // -------------------------------------------------------------------------
  // At k = 128 FP32 a row takes eight lines. Window 0 opens 20 rows Z, which
  // stay resident. Window 1 has 350 rows A, none resident. Window 2 has 200
  // rows of A, the 20 rows Z and 130 rows N. The probe of window 2 runs only
  // once window 1 has a slot for every row, so the rows of A are in flight
  // or resident by then and only N can count: at most 130 x 8 = 1,040 lines,
  // where counting each window's rows not yet resident would give 2,800.
  // While the walk waits for MSHRs the probe runs ahead, so at least half
  // of each window's lines must show at some point.
  begin_group();
  fail_before = failures;
  epoch++;
  set_job(128, 4, 64'h4800_0000, 512);
  clear_plan();
  stall_pct = 0;
  win_keys[0] = 20;
  for (int k = 0; k < 20; k++) win_ckey[0][k] = 64'h5000 + 64'(k);
  win_keys[1] = 350;
  for (int k = 0; k < 350; k++) win_ckey[1][k] = 64'h6000 + 64'(k);
  win_keys[2] = 350;
  for (int k = 0; k < 200; k++) win_ckey[2][k] = 64'h6000 + 64'(k);
  for (int k = 0; k < 20; k++) win_ckey[2][200+k] = 64'h5000 + 64'(k);
  for (int k = 0; k < 130; k++) win_ckey[2][220+k] = 64'h7000 + 64'(k);
  for (int w = 0; w < 3; w++) begin
    longint unsigned order[$];
    order.delete();
    for (int k = 0; k < win_keys[w]; k++) order.push_back(win_ckey[w][k]);
    order.shuffle();
    for (int k = 0; k < win_keys[w]; k++) begin
      win_ckey[w][k]   = order[k];
      win_degree[w][k] = 1;
    end
    plan_window(w, 0);
  end
  run_job("ahead", 400000, 0);
  check(fetches == 500, $sformatf("ahead: %0d fetches for 500 distinct rows", fetches));
  check(ahead_max[1] <= 350 * 8 && ahead_max[1] >= 175 * 8, $sformatf(
        "ahead: window 1 showed at most %0d lines still to fetch, 1,400 to 2,800 expected",
        ahead_max[1]));
  check(ahead_max[0] <= 130 * 8 && ahead_max[0] >= 65 * 8, $sformatf(
        "ahead: window 2 showed at most %0d lines still to fetch, 520 to 1,040 expected",
        ahead_max[0]));
  end_group($sformatf("lines still to fetch: %0d and %0d lines at most, shared rows once",
                      ahead_max[1], ahead_max[0]), fail_before);
  stall_pct = 10;

  // -------------------------------------------------------------------------
  // Victim order: a row used in two windows outlives rows used in one
  // -------------------------------------------------------------------------
  // 128 slots at k = 512 FP32, one cluster reading in key-id order. Eight
  // hot rows H are used in windows 0 and 1 and die first in window 1, then
  // 56 rows Y of window 1 die. Window 2 takes the 8 unused slots and the 56
  // rows X of window 0. Window 3 opens 56 new rows Q before it looks up H
  // again. Lowest class first takes the 56 rows Y and H hits, so the job
  // fetches 64 + 56 + 64 + 56 = 240 rows. Death order alone would evict H
  // and fetch it again, 248 rows.
  begin_group();
  fail_before = failures;
  epoch++;
  lockstep  = 1'b1;
  stall_pct = 0;
  set_job(512, 4, 64'h5400_0000, 2048);
  clear_plan();
  for (int w = 0; w < 4; w++) win_keys[w] = 64;
  for (int k = 0; k < 64; k++) begin
    win_ckey[0][k] = (k < 8) ? 64'(16'h0100 + k) : 64'(16'h0200 + k);
    win_ckey[1][k] = (k < 8) ? 64'(16'h0100 + k) : 64'(16'h0300 + k);
    win_ckey[2][k] = 64'(16'h0400 + k);
    win_ckey[3][k] = (k < 56) ? 64'(16'h0500 + k) : 64'(16'h0100 + k - 56);
    for (int w = 0; w < 4; w++) win_degree[w][k] = 1;
  end
  for (int w = 0; w < 4; w++) plan_window(w, 1);
  run_job("victim class", 400000, 0);
  check(fetches == 240, $sformatf("victim class: %0d fetches, 240 expected", fetches));
  for (int k = 0; k < 8; k++) begin
    check(fetch_count[64'(16'h0100 + k)] == 1, $sformatf(
          "victim class: hot row %0d fetched %0d times", k, fetch_count[64'(16'h0100 + k)]));
  end
  lockstep = 1'b0;
  end_group("victim order: rows of two windows kept over rows of one", fail_before);

  // -------------------------------------------------------------------------
  // Tag set overflow: a held row keeps its tag
  // -------------------------------------------------------------------------
  // Keys j | j << 10 all fold to tag set 0. Rows 1 to 4 are used in windows
  // 0 to 3, which fills the set. Windows 4 and 5 look up rows 5 and 6 of the
  // same set first and then rows 1 to 4 again. Rows 5 and 6 find no free
  // way, so they are fetched without a tag, once per window, and rows 1 to
  // 4 hit: 4 + 2 + 2 = 8 fetches. Replacing a way instead would take the
  // tag of a held row, fetch it a second time and leave its first slot
  // unreachable in a high class.
  begin_group();
  fail_before = failures;
  epoch++;
  lockstep  = 1'b1;
  stall_pct = 0;
  set_job(128, 4, 64'h5800_0000, 2048);
  clear_plan();
  for (int w = 0; w < 6; w++) begin
    win_keys[w] = (w < 4) ? 4 : 6;
    for (int k = 0; k < win_keys[w]; k++) begin
      automatic int unsigned j = (w < 4) ? k + 1 : ((k < 2) ? k + 5 : k - 1);
      win_ckey[w][k]   = 64'(j) | (64'(j) << 10);
      win_degree[w][k] = 1;
    end
  end
  for (int w = 0; w < 6; w++) plan_window(w, 1);
  run_job("tag set", 400000, 0);
  check(fetches == 8, $sformatf("tag set: %0d fetches, 8 expected", fetches));
  for (int j = 1; j <= 4; j++) begin
    check(fetch_count[64'(j) | (64'(j) << 10)] == 1, $sformatf(
          "tag set: held row %0d fetched %0d times", j, fetch_count[64'(j) | (64'(j) << 10)]));
  end
  lockstep = 1'b0;
  end_group("tag set overflow: a held row keeps its tag", fail_before);

  // -------------------------------------------------------------------------
  // Same cycle last uses from every cluster
  // -------------------------------------------------------------------------
  begin_group();
  fail_before = failures;
  epoch++;
  lockstep  = 1'b1;
  stall_pct = 0;
  reset_monitors();
  set_job(512, 4, 64'h5000_0000, 2048);
  clear_plan();
  for (int w = 0; w < 4; w++) begin
    win_keys[w] = 128;
    for (int k = 0; k < 128; k++) begin
      win_ckey[w][k]   = 64'(w * 1000 + k);
      win_degree[w][k] = N_CLUSTERS;
    end
    plan_window(w, 1);
  end
  run_job("lockstep-32", 400000, 0);
  check(fetches == distinct_in_job(), $sformatf(
        "lockstep-32: %0d fetches, %0d expected", fetches, distinct_in_job()));
  set_job(16, 4, 64'h5800_0000, 64);
  clear_plan();
  for (int w = 0; w < 4; w++) begin
    win_keys[w] = 240;
    for (int k = 0; k < 240; k++) begin
      win_ckey[w][k]   = 64'(w * 1000 + k);
      win_degree[w][k] = N_CLUSTERS;
    end
    plan_window(w, 1);
  end
  run_job("lockstep-1", 400000, 0);
  check(fetches == distinct_in_job(), $sformatf(
        "lockstep-1: %0d fetches, %0d expected", fetches, distinct_in_job()));
  check(all_evt_cycles > 0,
        "use counting: a cycle with the last use of one row from every cluster");
  lockstep = 1'b0;
  end_group($sformatf("use counting: last uses of all %0d clusters in one cycle (%0d cycles)",
                      N_CLUSTERS, all_evt_cycles), fail_before);

  // -------------------------------------------------------------------------
  // Back-to-back jobs sharing keys, generation reuse
  // -------------------------------------------------------------------------
  begin_group();
  fail_before = failures;
  memory_profile(150, 220, 80, 90);
  stall_pct = 20;
  pool.delete();
  for (int i = 0; i < 80; i++) pool.push_back(64'(i * 13 + 5));
  begin
    logic [GEN_W-1:0] gen_a;
    int unsigned ks[4];
    int unsigned by[4];
    longint unsigned bs[4];
    longint unsigned st[4];
    ks = '{128, 20, 512, 128};
    by = '{4, 2, 1, 4};
    bs = '{64'h2000_0000, 64'h6000_0000, 64'h2000_0000, 64'h2000_0000};
    st = '{512, 64, 512, 512};
    for (int j = 0; j < 4; j++) begin
      epoch++;
      set_job(ks[j], by[j], bs[j], st[j]);
      clear_plan();
      for (int w = 0; w < 3; w++) begin
        pool_keys(w, 50, 1, 5);
        plan_window(w, 0);
      end
      if (j == 0) gen_a = next_gen;
      // The last job offers its first key beat in the cycle of its start,
      // so the beat waits in the intake buffer through the sweep of the
      // reused generation.
      if (j == 3) begin
        next_gen    = gen_a;
        early_keys  = 1'b1;
        start_keys  = 1'b1;
        start_taken = 1'b0;
      end
      run_job($sformatf("jobs-%0d", j), 400000, 0);
      check(fetches == distinct_in_job(), $sformatf(
            "jobs-%0d: %0d fetches for %0d rows, no stale hit", j, fetches, distinct_in_job()));
    end
    early_keys = 1'b0;
    start_keys = 1'b0;
    check(start_taken, "jobs-3: first key beat taken in the cycle of the job start");
  end
  end_group("back-to-back jobs: new k, format, base and reused generation", fail_before);

  // -------------------------------------------------------------------------
  // Generation wrap : stale tags of a generation used 256 jobs earlier
  // -------------------------------------------------------------------------
  begin_group();
  fail_before = failures;
  memory_profile(10, 30, 100, 100);
  stall_pct = 0;
  for (int j = 0; j <= 256; j++) begin
    epoch++;
    set_job(32, 4, 64'h7000_0000, 128);
    clear_plan();
    // The first and last jobs place four keys behind 100 others, so their
    // stale tag and slot entries survive the small jobs in between.
    if ((j == 0) || (j == 256)) begin
      win_keys[0] = 104;
      for (int k = 0; k < 104; k++) begin
        win_ckey[0][k]   = (k < 100) ? 64'(50000 + 200 * j + k) : 64'(k - 99);
        win_degree[0][k] = 1;
      end
    end else begin
      win_keys[0] = 2;
      for (int k = 0; k < 2; k++) begin
        win_ckey[0][k]   = 64'(510 + 2 * j + k);
        win_degree[0][k] = 2;
      end
    end
    plan_window(0, 0);
    run_job("wrap", 40000, 0);
    check(fetches == win_keys[0], $sformatf(
          "wrap job %0d: %0d fetches, %0d expected", j, fetches, win_keys[0]));
  end
  end_group("generation wrap: a key of job 0 reused 256 jobs later", fail_before);

  // -------------------------------------------------------------------------
  // Every cluster on resident rows of eight lines
  // -------------------------------------------------------------------------
  // Every cluster reads every row of window 2 in its own random order, with
  // no stall. The figure is the lines per cycle that cluster 0 receives.
  begin_group();
  fail_before = failures;
  memory_profile(200, 240, 100, 100);
  stall_pct = 0;
  epoch++;
  set_job(128, 4, 64'hB800_0000, 512);
  clear_plan();
  for (int w = 0; w < 3; w++) begin
    win_keys[w] = 64;
    for (int k = 0; k < 64; k++) begin
      win_ckey[w][k]   = 64'(k * 5 + 11);
      win_degree[w][k] = (w == 0) ? 1 : N_CLUSTERS;
    end
    plan_window(w, 1);
  end
  run_job("all clusters", 400000, 0);
  check(fetches == 64, $sformatf("all clusters: %0d fetches, 64 expected", fetches));
  end_group($sformatf("%0d clusters on resident rows: 512 lines to cluster 0 in %0d cycles",
                      N_CLUSTERS, last_rsp[2] - first_rsp[2] + 1), fail_before);

  // -------------------------------------------------------------------------
  // Every cluster on hot keys of one key bank
  // -------------------------------------------------------------------------
  // Key ids 0, KEY_BANKS, 2 KEY_BANKS and 3 KEY_BANKS share key bank 0, and
  // the other 60 keys have one use per cluster. The hot keys take the share
  // of window 2's reads at which one translation per line would ask bank 0
  // for 2.3 translations per cycle (29% at eight clusters, as the hottest
  // keys of a Zipf tensor do), or for 1.5 where the clusters are too few
  // for that (75% at two). The bank serves one. Cluster 0 must see at least
  // 0.85 lines per cycle.
  begin_group();
  fail_before = failures;
  memory_profile(200, 240, 100, 100);
  stall_pct = 0;
  epoch++;
  set_job(128, 4, 64'hBC00_0000, 512);
  hot_demand = (2.3 < 0.75 * N_CLUSTERS) ? 2.3 : 0.75 * N_CLUSTERS;
  hot_degree = int'(15.0 * N_CLUSTERS * hot_demand / (N_CLUSTERS - hot_demand));
  clear_plan();
  for (int w = 0; w < 3; w++) begin
    win_keys[w] = 64;
    for (int k = 0; k < 64; k++) begin
      win_ckey[w][k]   = 64'(k * 7 + 13);
      win_degree[w][k] = (w == 0) ? 1 :
          (((k % KEY_BANKS == 0) && (k < 4 * KEY_BANKS)) ? hot_degree : N_CLUSTERS);
    end
    plan_window(w, 1);
  end
  hot_lines = plan[0][2].size();
  run_job("hot key bank", 400000, 0);
  check(fetches == 64, $sformatf("hot key bank: %0d fetches, 64 expected", fetches));
  hot_cycles = int'(last_rsp[2] - first_rsp[2] + 1);
  check(hot_cycles * 85 <= hot_lines * 100, $sformatf(
        "hot key bank: %0d lines to cluster 0 in %0d cycles, below 0.85 per cycle", hot_lines,
        hot_cycles));
  end_group($sformatf("hot key bank: degree %0d, %0d lines to cluster 0 in %0d cycles", hot_degree,
                      hot_lines, hot_cycles), fail_before);

  // -------------------------------------------------------------------------
  // One cluster on resident rows : one response per cycle
  // -------------------------------------------------------------------------
  begin_group();
  fail_before = failures;
  memory_profile(200, 240, 100, 100);
  stall_pct = 0;
  lockstep  = 1'b1;
  epoch++;
  set_job(16, 4, 64'hB000_0000, 64);
  clear_plan();
  for (int w = 0; w < 3; w++) begin
    win_keys[w] = 64;
    for (int k = 0; k < 64; k++) begin
      win_ckey[w][k]   = 64'(k * 3 + 7);
      win_degree[w][k] = (w == 0) ? 1 : 4;
    end
    for (int u = 0; u < ((w == 0) ? 1 : 4); u++) begin
      for (int k = 0; k < 64; k++) begin
        tb_req_t r;
        r.key_id   = k;
        r.line     = 0;
        r.last_use = 1'b1;
        plan[0][w].push_back(r);
      end
    end
  end
  n_windows = 3;
  run_job("rate", 200000, 0);
  lockstep = 1'b0;
  check(fetches == 64, $sformatf("rate: %0d fetches, 64 expected", fetches));
  check(last_rsp[2] - first_rsp[2] + 1 <= 256 + 2, $sformatf(
        "rate: 256 hits answered in %0d cycles", last_rsp[2] - first_rsp[2] + 1));
  end_group($sformatf(
            "one cluster on resident rows: 256 hits in %0d cycles", last_rsp[2] - first_rsp[2] + 1),
            fail_before);

  // -------------------------------------------------------------------------
  // Key intake while allocation has no free slot
  // -------------------------------------------------------------------------
  // At k = 512 FP32 a row takes 32 lines, so window 0's 128 rows fill the
  // cache. The clusters hold their requests until both key lists are in, so
  // no row of window 0 dies and window 1 finds no slot, yet its 128 keys
  // must be taken at KEY_LANES per cycle.
  begin_group();
  fail_before = failures;
  memory_profile(200, 240, 100, 100);
  stall_pct = 0;
  epoch++;
  set_job(512, 4, 64'hC000_0000, 2048);
  clear_plan();
  random_keys(0, 128, 64'h10_0000, 1, 3);
  random_keys(1, 128, 64'h10_0000, 1, 3);
  for (int k = 0; k < 128; k++) win_ckey[1][k] = win_ckey[1][k] + 64'h10_0000;
  for (int w = 0; w < 2; w++) plan_window(w, 0);
  hold_requests = 1'b1;
  fork
    run_job("stalled allocation", 400000, 0);
    begin
      @(negedge clk);
      while (!(win_open[1] && !key_busy)) @(negedge clk);
      // window 0's fetches drain through the MSHRs, then window 1 still waits
      for (int i = 0; (i < 20000) && (fetches < 128); i++) @(negedge clk);
      repeat (200) @(negedge clk);
      check(fetches == 128, $sformatf(
            "stalled allocation: %0d fetches with the cache full of window 0, 128 expected",
            fetches));
      check(u_dut.assigned_r[1] == '0, "stalled allocation: window 1 has no slot before any use");
      hold_requests = 1'b0;
    end
  join
  check(intake_assigned[1] == 0, $sformatf(
        "stalled allocation: window 1 intake ended with %0d rows assigned, 0 expected",
        intake_assigned[1]));
  check(intake_last[1] - intake_first[1] + 1 <= 128 / KEY_LANES + 2, $sformatf(
        "stalled allocation: 128 keys of window 1 taken in %0d cycles",
        intake_last[1] - intake_first[1] + 1));
  check(intake_first[1] - intake_last[0] <= 2, $sformatf(
        "stalled allocation: window 1 intake starts %0d cycles after window 0",
        intake_first[1] - intake_last[0]));
  check(fetches == 256, $sformatf("stalled allocation: %0d fetches, 256 expected", fetches));
  check(max_fetch_per_key() == 1, "stalled allocation: each row fetched once");
  end_group($sformatf(
            "key intake with no free slot: 128 keys in %0d cycles, %0d rows assigned at its end",
            intake_last[1] - intake_first[1] + 1, intake_assigned[1]), fail_before);

  // -------------------------------------------------------------------------
  // Both key-id parities in the two key banks of one cluster
  // -------------------------------------------------------------------------
  // Rows of one line, so every read is a last use. Window 1 reuses the
  // rows of window 0, and cluster c reads only the keys of bank c, then of
  // bank c + N_CLUSTERS, in lockstep. Clusters 2c and 2c+1 therefore
  // translate and count an even and an odd key id in banks 2c and 2c+1 in
  // the same cycles. Window 2, a full window of new keys, is loaded while
  // they do, and its key beats write the same bank pairs.
  begin_group();
  fail_before = failures;
  memory_profile(200, 240, 100, 100);
  stall_pct = 0;
  lockstep  = 1'b1;
  epoch++;
  set_job(16, 4, 64'hD000_0000, 64);
  clear_plan();
  begin
    int unsigned n;
    int unsigned per_bank;
    int unsigned degree;
    n        = 8 * KEY_BANKS;
    per_bank = n / KEY_BANKS;
    degree   = WINDOW_NNZ / n;
    for (int w = 0; w < 2; w++) begin
      win_keys[w] = n;
      for (int k = 0; k < n; k++) begin
        win_ckey[w][k]   = 64'(k * 11 + 3);
        win_degree[w][k] = (w == 0) ? 1 : degree;
      end
    end
    for (int k = 0; k < n; k++) begin
      tb_req_t r;
      r.key_id   = k;
      r.line     = 0;
      r.last_use = 1'b1;
      plan[k%N_CLUSTERS][0].push_back(r);
    end
    for (int c = 0; c < N_CLUSTERS; c++) begin
      for (int half = 0; half < 2; half++) begin
        for (int u = 0; u < degree; u++) begin
          for (int j = 0; j < per_bank; j++) begin
            tb_req_t r;
            r.key_id   = c + half * N_CLUSTERS + j * KEY_BANKS;
            r.line     = 0;
            r.last_use = 1'b1;
            plan[c][1].push_back(r);
          end
        end
      end
    end
    random_keys(2, WINDOW_NNZ, 64'h1_0000_0000, 1, 1);
    for (int k = 0; k < WINDOW_NNZ; k++) win_ckey[2][k] = win_ckey[2][k] * 16 + 1;
    plan_window(2, 0);
    reset_monitors();
    run_job("bank pair", 400000, 0);
    check(fetches == n + WINDOW_NNZ, $sformatf(
          "bank pair: %0d fetches, %0d expected", fetches, n + WINDOW_NNZ));
    check(max_fetch_per_key() == 1, "bank pair: each row fetched once");
    check(pair_xlat_cycles > 0, "bank pair: even and odd ids translated in one bank pair at once");
    check(pair_evt_cycles > 0, "bank pair: even and odd ids counted in one bank pair at once");
    check(pair_load_cycles > 0, "bank pair: key beat written to a bank pair with an event waiting");
    end_group($sformatf({"bank pair: %0d and %0d cycles of paired translations and counts, ",
                         "%0d key beats against waiting events, window 1 in %0d cycles"},
                        pair_xlat_cycles, pair_evt_cycles, pair_load_cycles,
                        last_rsp[1] - first_rsp[1] + 1), fail_before);
  end
  lockstep = 1'b0;

  // -------------------------------------------------------------------------
  // Full windows taken while allocation stalls
  // -------------------------------------------------------------------------
  // Rows of RC_LINES / WINDOW_NNZ lines, so a full window of distinct keys
  // fills the cache. The clusters hold their requests, window 0 allocates
  // behind the MSHRs, and window 1 must still be taken at KEY_LANES keys per
  // cycle with no slot. No row of window 1 is read before every key of
  // window 1 has a slot, so window 2 finds all of them again with the key
  // table of window 0. Key g of the job is (s ^ j) + TAG_SETS j with s = g mod
  // TAG_SETS and j = g / TAG_SETS + 1, which folds to tag set s, so no set
  // ever holds more than four keys and every row keeps a tag.
  begin_group();
  fail_before = failures;
  memory_profile(200, 240, 100, 100);
  stall_pct = 0;
  epoch++;
  set_job(16 * RC_LINES / WINDOW_NNZ, 4, 64'hE000_0000, 64'(64 * RC_LINES / WINDOW_NNZ));
  clear_plan();
  for (int w = 0; w < 2; w++) begin
    win_keys[w] = WINDOW_NNZ;
    for (int k = 0; k < WINDOW_NNZ; k++) begin
      automatic int unsigned g = w * WINDOW_NNZ + k;
      automatic int unsigned j = g / TAG_SETS + 1;
      automatic int unsigned ckey = ((g % TAG_SETS) ^ j) + TAG_SETS * j;
      win_ckey[w][k]   = 64'(ckey);
      win_degree[w][k] = 1;
    end
  end
  copy_window(2, 1);
  for (int w = 0; w < 3; w++) plan_window(w, 0);
  hold_requests = 1'b1;
  fork
    run_job("full windows", 1000000, 0);
    begin
      @(negedge clk);
      while (intake_last[1] == 0) @(negedge clk);
      check(fetches < WINDOW_NNZ, $sformatf(
            "full windows: window 1 taken while window 0 allocates (%0d fetches)", fetches));
      for (int i = 0; (i < 40000) && (fetches < WINDOW_NNZ); i++) @(negedge clk);
      repeat (200) @(negedge clk);
      check(fetches == WINDOW_NNZ, $sformatf(
            "full windows: %0d fetches with the cache full of window 0, %0d expected", fetches,
            WINDOW_NNZ));
      check(u_dut.assigned_r[1] == '0, "full windows: window 1 has no slot before any use");
      hold_window   = 1;
      hold_requests = 1'b0;
      while (u_dut.assigned_r[1] != CNT_W'(WINDOW_NNZ)) @(negedge clk);
      hold_window = MAXW;
    end
  join
  check(intake_assigned[1] == 0, $sformatf(
        "full windows: window 1 intake ended with %0d rows assigned, 0 expected",
        intake_assigned[1]));
  check(intake_last[1] - intake_first[1] + 1 <= 64'(WINDOW_NNZ / KEY_LANES + 2), $sformatf(
        "full windows: %0d keys of window 1 taken in %0d cycles", WINDOW_NNZ,
        intake_last[1] - intake_first[1] + 1));
  check(intake_first[1] - intake_last[0] <= 2, $sformatf(
        "full windows: window 1 intake starts %0d cycles after window 0",
        intake_first[1] - intake_last[0]));
  check(fetches == 2 * WINDOW_NNZ, $sformatf(
        "full windows: %0d fetches, %0d expected", fetches, 2 * WINDOW_NNZ));
  check(max_fetch_per_key() == 1, "full windows: each row fetched once");
  end_group($sformatf(
            "full windows with no free slot: %0d keys in %0d cycles, %0d rows assigned at its end",
            WINDOW_NNZ, intake_last[1] - intake_first[1] + 1, intake_assigned[1]), fail_before);

  // -------------------------------------------------------------------------
  // Slot release and reuse in one key bank
  // -------------------------------------------------------------------------
  // At k = 512 FP32 (128 slots) windows 0 and 1 hold 127 rows A, used by
  // both, so they leave in class 1. Windows 2 to 13 have one new key X each,
  // id 0 of key bank 0, read by every cluster. Every X row dies in class 0
  // and is released through bank 0, the next window of its parity reloads
  // the same bank entry, and each X takes a checked victim: the one unused
  // slot, a dead X row or, with no class-0 row ready, a row A.
  begin_group();
  fail_before = failures;
  memory_profile(200, 240, 100, 100);
  stall_pct = 0;
  lockstep  = 1'b1;
  epoch++;
  set_job(512, 4, 64'hF000_0000, 2048);
  clear_plan();
  for (int w = 0; w < 14; w++) begin
    win_keys[w] = (w < 2) ? 127 : 1;
    for (int k = 0; k < win_keys[w]; k++) begin
      win_ckey[w][k]   = (w < 2) ? 64'(k * 3 + 1) : 64'(16'h4000 + w);
      win_degree[w][k] = (w < 2) ? 1 : 2 * N_CLUSTERS;
    end
    plan_window(w, 1);
  end
  reset_monitors();
  hold_requests = 1'b1;
  fork
    run_job("one bank", 400000, 0);
    begin
      // every row A is claimed by window 1 before any of them dies
      @(negedge clk);
      while (u_dut.assigned_r[1] != CNT_W'(127)) @(negedge clk);
      hold_requests = 1'b0;
    end
  join
  begin
    int unsigned x_base[$];
    int unsigned a_bases[int unsigned];
    int unsigned reused;
    int unsigned from_a;
    for (int i = 0; i < asg_base.size(); i++) begin
      if (i < 127) a_bases[asg_base[i]] = 1;
      if (i >= 254) x_base.push_back(asg_base[i]);
    end
    check(asg_base.size() == 254 + 12, $sformatf(
          "one bank: %0d slot assignments, 266 expected", asg_base.size()));
    for (int i = 127; (i < 254) && (i < asg_base.size()); i++) begin
      check(a_bases.exists(asg_base[i]), $sformatf("one bank: window 1 row %0d hit", i - 127));
    end
    for (int i = 0; i < x_base.size(); i++) begin
      check(asg_key_id[254+i] == 0 && asg_wpar[254+i] == i % 2, $sformatf(
            "one bank: window %0d assigned key 0", i + 2));
    end
    check((x_base.size() > 0) && !a_bases.exists(x_base[0]),
          "one bank: window 2 takes the unused slot");
    reused = 0;
    from_a = 0;
    for (int i = 1; i < x_base.size(); i++) begin
      bit seen;
      seen = 1'b0;
      for (int j = 0; j < i - 1; j++) if (x_base[j] == x_base[i]) seen = 1'b1;
      if (seen) reused++;
      if (a_bases.exists(x_base[i])) from_a++;
      // the row of the window before is still being read
      check(x_base[i] != x_base[i-1], $sformatf(
            "one bank: window %0d slot differs from window %0d", i + 2, i + 1));
    end
    check(fetches == 127 + 12, $sformatf("one bank: %0d fetches, 139 expected", fetches));
    check(max_fetch_per_key() == 1, "one bank: each row fetched once");
    check(reused > 0, "one bank: a slot released by one window taken by a later one");
    end_group($sformatf({"slot release and reuse in key bank 0: 12 windows, %0d slots of earlier ",
                         "windows retaken, %0d taken from rows A"}, reused, from_a), fail_before);
  end
  lockstep = 1'b0;

  // -------------------------------------------------------------------------
  // Random traffic
  // -------------------------------------------------------------------------
  begin_group();
  fail_before = failures;
  memory_profile(200, 260, 70, 90);
  stall_pct = 30;
  begin
    int unsigned ks[3];
    int unsigned by[3];
    ks = '{16, 96, 200};
    by = '{4, 2, 4};
    for (int j = 0; j < 3; j++) begin
      int unsigned cap;
      epoch++;
      set_job(ks[j], by[j], 64'h8000_0000 + 64'(j) * 64'h100_0000_0000, 64 * job_lines);
      set_job(ks[j], by[j], 64'h8000_0000 + 64'(j) * 64'h100_0000_0000, 64 * job_lines);
      cap = RC_LINES / job_lines;
      clear_plan();
      for (int w = 0; w < 4; w++) begin
        int unsigned n;
        n = $urandom_range(60, (cap / 2 < 300) ? cap / 2 : 300);
        random_keys(w, n, 64'h1000_0000_0000, 1, (WINDOW_NNZ / n < 8) ? WINDOW_NNZ / n : 8);
        for (int k = 0; k < n; k++) begin
          win_ckey[w][k] = win_ckey[w][k] / 4 * 4 + 64'(w);
        end
        plan_window(w, 0);
      end
      run_job($sformatf("random-%0d", j), 1000000, 0);
      check(fetches == keys_over_windows(), $sformatf(
            "random-%0d: %0d fetches for %0d window keys", j, fetches, keys_over_windows()));
    end
  end
  end_group($sformatf("random traffic: %0d clusters, stalls, 200-cycle memory", N_CLUSTERS),
            fail_before);

  // -------------------------------------------------------------------------
  // Reset in mid-traffic
  // -------------------------------------------------------------------------
  begin_group();
  fail_before = failures;
  memory_profile(200, 240, 90, 100);
  stall_pct = 10;
  epoch++;
  set_job(64, 4, 64'h9000_0000, 256);
  clear_plan();
  for (int w = 0; w < 3; w++) begin
    random_keys(w, 100, 64'h1_0000, 1, 4);
    plan_window(w, 0);
  end
  next_gen = '0;
  run_job("reset-a", 400000, 700);
  do_reset(3);
  epoch++;
  next_gen   = '0;
  early_keys = 1'b1;
  fork
    watch_init(init_cycles);
    run_job("reset-b", 400000, 0);
  join
  early_keys = 1'b0;
  check(init_cycles <= INIT_LIMIT, $sformatf("init sweep took %0d cycles", init_cycles));
  check(fetches == distinct_in_job(), $sformatf(
        "reset-b: %0d fetches for %0d rows, none from before reset", fetches, distinct_in_job()));
  end_group("reset in mid-traffic, same generation after reset", fail_before);

  // -------------------------------------------------------------------------
  // Stop and flush in mid-traffic
  // -------------------------------------------------------------------------
  begin_group();
  fail_before = failures;
  epoch++;
  set_job(128, 4, 64'hA000_0000, 512);
  clear_plan();
  for (int w = 0; w < 3; w++) begin
    random_keys(w, 100, 64'h1_0000, 1, 4);
    plan_window(w, 0);
  end
  run_job("flush-a", 400000, 900);
  @(negedge clk);
  stop = 1'b1;
  repeat (8) @(negedge clk);
  while (mem_q.size() != 0) @(negedge clk);
  repeat (8) @(negedge clk);
  flush     = 1'b1;
  key_valid = 1'b0;
  req_valid = '0;
  @(negedge clk);
  flush = 1'b0;
  stop  = 1'b0;
  check(!fetch_in_stop, "flush: no new fetch raised while stopped");
  epoch++;
  run_job("flush-b", 400000, 0);
  check(fetches == distinct_in_job(), $sformatf(
        "flush-b: %0d fetches for %0d rows", fetches, distinct_in_job()));
  end_group("stop and flush in mid-traffic, then a clean job", fail_before);

  $display("rowcache: %0d checks, %0d failures", checks, failures);
  if (failures != 0) begin
    $fatal(1, "rowcache: %0d failures", failures);
  end
  $finish;
end
