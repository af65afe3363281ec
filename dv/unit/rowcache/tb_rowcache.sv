// =============================================================================
// tb_rowcache.sv : dsk_rowcache unit testbench
// =============================================================================

// The testbench processes sample and drive on the falling edge with
// blocking assignments, away from the clock edge the design uses.
/* verilator lint_off BLKSEQ */
module tb_rowcache #(
    parameter int unsigned N_CLUSTERS = 8,
    parameter int unsigned WINDOW_NNZ = 2048
);

  import dsk_pkg::*;
  import dsk_rowcache_pkg::*;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  localparam int unsigned BANKS = 16;
  localparam int unsigned BANK_LINES = 256;
  localparam int unsigned MSHRS = 32;
  localparam int unsigned RC_LINES = BANKS * BANK_LINES;
  localparam int unsigned KEY_BANKS = rc_key_banks(N_CLUSTERS);
  localparam int unsigned TAG_SETS = RC_LINES / RC_TAG_WAYS;
  localparam int unsigned MAXW = 16;
  localparam int unsigned MAXK = WINDOW_NNZ;
  localparam int unsigned INIT_LIMIT = 4200;

  typedef struct {
    int unsigned key_id;
    int unsigned line;
    bit          last_use;
  } tb_req_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    longint unsigned  addr;
    int unsigned      beats;
    bit [63:0]        sent;
    int unsigned      left;
    longint unsigned  due;
  } tb_mem_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                      clk;
  logic                                      rst_n;
  dsk_job_cfg_t                              cfg;
  logic                                      job_start;
  logic         [     GEN_W-1:0]             job_gen;
  logic                                      stop;
  logic                                      flush;
  logic                                      init_done;
  logic                                      key_valid;
  logic                                      key_ready;
  dsk_win_key_t                              key;
  logic         [N_CLUSTERS-1:0]             req_valid;
  logic         [N_CLUSTERS-1:0]             req_ready;
  dsk_rc_req_t  [N_CLUSTERS-1:0]             req;
  logic         [N_CLUSTERS-1:0]             rsp_valid;
  logic         [N_CLUSTERS-1:0][LINE_W-1:0] rsp_data;
  logic                                      rd_req_valid;
  logic                                      rd_req_ready;
  dsk_mreq_t                                 rd_req;
  logic                                      rd_rsp_valid;
  dsk_rrsp_t                                 rd_rsp;
  logic                                      perf_row_fetch;
  logic         [     LPR_W-1:0]             perf_line_fetch;
  dsk_owed_t    [           1:0]             owed_lines;

  dsk_rowcache #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ),
      .BANKS     (BANKS),
      .BANK_LINES(BANK_LINES),
      .MSHRS     (MSHRS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_job_start      (job_start),
      .i_job_gen        (job_gen),
      .i_stop           (stop),
      .i_flush          (flush),
      .o_init_done      (init_done),
      .i_key_valid      (key_valid),
      .o_key_ready      (key_ready),
      .i_key            (key),
      .i_req_valid      (req_valid),
      .o_req_ready      (req_ready),
      .i_req            (req),
      .o_rsp_valid      (rsp_valid),
      .o_rsp_data       (rsp_data),
      .o_rd_req_valid   (rd_req_valid),
      .i_rd_req_ready   (rd_req_ready),
      .o_rd_req         (rd_req),
      .i_rd_rsp_valid   (rd_rsp_valid),
      .i_rd_rsp         (rd_rsp),
      .o_owed_lines     (owed_lines),
      .o_perf_row_fetch (perf_row_fetch),
      .o_perf_line_fetch(perf_line_fetch)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  longint unsigned cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned checks;
  int unsigned group_checks;
  int unsigned failures;

  task automatic check(input bit ok, input string what);
    checks++;
    group_checks++;
    if (!ok) begin
      failures++;
      $display("[%0t] FAIL %s", $time, what);
      if (failures > 20) begin
        $fatal(1, "too many failures");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Memory contents : a hash of address and epoch
  // ---------------------------------------------------------------------------
  int unsigned epoch;

  function automatic logic [31:0] mix(input longint unsigned x);
    longint unsigned z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    return z[31:0];
  endfunction

  function automatic logic [LINE_W-1:0] line_at(input longint unsigned addr, input int unsigned ep);
    logic [LINE_W-1:0] data;
    for (int w = 0; w < 16; w++) begin
      data[32*w+:32] = mix(addr + 64'(4 * w) + (64'(ep) << 56));
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Job under test
  // ---------------------------------------------------------------------------
  longint unsigned job_base;
  longint unsigned job_stride;
  int unsigned     job_lines;
  int unsigned     n_windows;
  int unsigned     win_keys   [      MAXW];
  longint unsigned win_ckey   [      MAXW] [MAXK];
  int unsigned     win_degree [      MAXW] [MAXK];
  tb_req_t         plan       [N_CLUSTERS] [MAXW] [$];

  function automatic longint unsigned row_addr(input longint unsigned ckey,
                                               input int unsigned line);
    return job_base + ckey * job_stride + 64'(64 * line);
  endfunction

  // ---------------------------------------------------------------------------
  // Memory model : random latency, out-of-order beats, backpressure
  // ---------------------------------------------------------------------------
  tb_mem_t     mem_q          [    $];
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned req_ready_pct;
  int unsigned beat_pct;
  int unsigned fetches;
  int unsigned perf_rows;
  int unsigned perf_lines;
  int unsigned fetch_count    [longint unsigned];
  bit          tag_busy       [MSHRS];
  logic        stop_edge;
  bit          fetch_in_stop;
  logic        rd_req_valid_q;

  always @(negedge clk) begin
    if (!rst_n) begin
      mem_q.delete();
      rd_req_ready = 1'b0;
      rd_rsp_valid <= 1'b0;
      for (int i = 0; i < MSHRS; i++) tag_busy[i] = 1'b0;
      rd_req_valid_q = 1'b0;
    end else begin
      // request channel : ready for the coming edge, taken with the valid
      // the design presents until then
      rd_req_ready = ($urandom_range(99) < req_ready_pct);
      if (rd_req_valid && rd_req_ready) begin
        tb_mem_t m;
        check(rd_req.addr[5:0] == 6'd0, "fetch address is line aligned");
        check(32'(rd_req.len) + 1 == job_lines, "fetch length is one row");
        check(32'(rd_req.tag) < MSHRS && !tag_busy[5'(rd_req.tag)], "fetch tag free");
        m.tag   = rd_req.tag;
        m.addr  = rd_req.addr;
        m.beats = 32'(rd_req.len) + 1;
        m.sent  = '0;
        m.left  = m.beats;
        m.due   = cycle + 64'(lat_min) + 64'($urandom_range(lat_max - lat_min));
        mem_q.push_back(m);
        tag_busy[5'(rd_req.tag)] = 1'b1;
        fetches++;
        if (((rd_req.addr - job_base) % job_stride) == 0) begin
          fetch_count[(rd_req.addr-job_base)/job_stride]++;
        end
      end
      // a fetch raised at an edge where stop was already high
      if (stop_edge && rd_req_valid && !rd_req_valid_q) begin
        fetch_in_stop = 1'b1;
      end
      rd_req_valid_q = rd_req_valid;

      // response channel : one beat from any request whose latency is over
      rd_rsp_valid <= 1'b0;
      if ($urandom_range(99) < beat_pct) begin
        int ready_idx[$];
        ready_idx.delete();
        foreach (mem_q[i]) begin
          if (mem_q[i].due <= cycle) ready_idx.push_back(i);
        end
        if (ready_idx.size() > 0) begin
          int i;
          int b;
          i = ready_idx[$urandom_range(ready_idx.size()-1)];
          do b = $urandom_range(mem_q[i].beats - 1); while (mem_q[i].sent[b]);
          mem_q[i].sent[b] = 1'b1;
          mem_q[i].left--;
          rd_rsp_valid <= 1'b1;
          rd_rsp.tag   <= mem_q[i].tag;
          rd_rsp.beat  <= LEN_W'(b);
          rd_rsp.last  <= (mem_q[i].left == 0);
          rd_rsp.err   <= 1'b0;
          rd_rsp.data  <= line_at(mem_q[i].addr + 64'(64 * b), epoch);
          if (mem_q[i].left == 0) begin
            tag_busy[5'(mem_q[i].tag)] = 1'b0;
            mem_q.delete(i);
          end
        end
      end
    end
  end

  always @(posedge clk) stop_edge <= stop;

  // Lines owed to the windows: never fewer than the beats that the memory
  // still has to return, because a beat is paid a cycle after it arrives
  // and a fetch is owed from its slot decision on.
  int unsigned owed_short;

  always @(negedge clk) begin
    #3;
    if (rst_n && !flush) begin
      int unsigned to_come;
      to_come = 0;
      foreach (mem_q[i]) to_come += mem_q[i].left;
      if (32'(owed_lines[0].fetched) + 32'(owed_lines[1].fetched) < to_come) owed_short++;
    end
  end

  // Lines still to fetch: never more than the lines of the fetches that the
  // job requests from this cycle on. The check takes the largest sum of the
  // count and the lines requested so far, and compares it at the end of the
  // job with all the lines requested.
  int unsigned ahead_peak;
  int unsigned ahead_max  [2];

  always @(negedge clk) begin
    #3;
    if (rst_n && !flush) begin
      int unsigned sum;
      sum = 32'(owed_lines[0].ahead) + 32'(owed_lines[1].ahead) + fetches * job_lines;
      if (sum > ahead_peak) ahead_peak = sum;
      for (int p = 0; p < 2; p++) begin
        if (32'(owed_lines[p].ahead) > ahead_max[p]) ahead_max[p] = 32'(owed_lines[p].ahead);
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && perf_row_fetch) begin
      perf_rows++;
      perf_lines += 32'(perf_line_fetch);
    end
  end

  // ---------------------------------------------------------------------------
  // Key-bank and slot monitors
  // ---------------------------------------------------------------------------
  // Banks 2c and 2c+1 hold the even and odd key ids that a key beat writes
  // together. The counts show that a test reached the traffic it names. They
  // are sampled after the falling-edge drivers have settled.
  int unsigned pair_xlat_cycles;
  int unsigned pair_evt_cycles;
  int unsigned pair_load_cycles;
  int unsigned all_evt_cycles;
  int unsigned asg_key_id       [$];
  int unsigned asg_wpar         [$];
  int unsigned asg_base         [$];

  function automatic bit evt_waits(input int unsigned bank);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (u_dut.evt_valid[c] && (32'(u_dut.evt[c].key_id) % KEY_BANKS == bank)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic reset_monitors();
    pair_xlat_cycles = 0;
    pair_evt_cycles  = 0;
    pair_load_cycles = 0;
    all_evt_cycles   = 0;
    asg_key_id.delete();
    asg_wpar.delete();
    asg_base.delete();
  endtask

  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      bit same;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if ((u_dut.u_keys.xgrant[2*c] != '0) && (u_dut.u_keys.xgrant[2*c+1] != '0)) begin
          pair_xlat_cycles++;
        end
        if ((u_dut.u_keys.egrant[2*c] != '0) && (u_dut.u_keys.egrant[2*c+1] != '0)) begin
          pair_evt_cycles++;
        end
      end
      // a key beat one cycle from its write, with an event of the same banks
      if ((u_dut.u_keys.ld1_valid_r == '1)
          && (evt_waits(32'(u_dut.u_keys.ld1_bank_r[0]))
              || evt_waits(32'(u_dut.u_keys.ld1_bank_r[1])))) begin
        pair_load_cycles++;
      end
      same = (u_dut.evt_valid == '1);
      for (int c = 1; c < N_CLUSTERS; c++) begin
        if ((u_dut.evt[c].wpar != u_dut.evt[0].wpar)
            || (u_dut.evt[c].key_id != u_dut.evt[0].key_id)) begin
          same = 1'b0;
        end
      end
      if (same) all_evt_cycles++;
      if (u_dut.set_valid) begin
        asg_key_id.push_back(32'(u_dut.set_key_id));
        asg_wpar.push_back(32'(u_dut.set_wpar));
        asg_base.push_back(32'(u_dut.set_slot.base));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cluster models
  // ---------------------------------------------------------------------------
  logic            [LINE_W-1:0] expect_q     [N_CLUSTERS] [$];
  string                        expect_tag_q [N_CLUSTERS] [$];
  int unsigned                  expect_win_q [N_CLUSTERS] [$];
  bit                           expect_last_q[N_CLUSTERS] [$];
  int unsigned                  sent         [N_CLUSTERS];
  longint unsigned              first_rsp    [      MAXW];
  longint unsigned              last_rsp     [      MAXW];
  int unsigned                  rcvd         [N_CLUSTERS];
  int unsigned                  stall_pct;
  bit                           lockstep;
  bit                           win_open     [      MAXW];
  int unsigned                  win_last_left[      MAXW];

  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (rsp_valid[c]) begin
          rcvd[c]++;
          if (expect_q[c].size() == 0) begin
            check(1'b0, $sformatf("cluster %0d response with nothing outstanding", c));
          end else begin
            logic [LINE_W-1:0] exp;
            int unsigned w;
            exp = expect_q[c].pop_front();
            w   = expect_win_q[c].pop_front();
            if (c == 0) begin
              if (first_rsp[w] == 0) first_rsp[w] = cycle;
              last_rsp[w] = cycle;
            end
            check(rsp_data[c] === exp, $sformatf(
                  "cluster %0d response data (window %0d, %s)", c, w, expect_tag_q[c].pop_front()));
            if (rsp_data[c] !== exp) explain(rsp_data[c]);
            if (expect_last_q[c].pop_front()) begin
              win_last_left[w]--;
            end
          end
        end
      end
    end
  end

  bit run_go;
  bit run_abort;
  bit cluster_done[N_CLUSTERS];
  // With hold_requests set, the clusters send nothing, so no row dies.
  // No cluster starts window hold_window or later.
  bit          hold_requests;
  int unsigned hold_window;

  task automatic cluster_run(input int c);
    for (int w = 0; w < n_windows; w++) begin
      while (!win_open[w] || hold_requests || (w >= hold_window)) begin
        if (run_abort) return;
        @(negedge clk);
      end
      foreach (plan[c][w][i]) begin
        tb_req_t r;
        r = plan[c][w][i];
        if (!lockstep && ($urandom_range(99) < stall_pct)) begin
          repeat ($urandom_range(1, 6)) @(negedge clk);
        end
        while ((sent[c] - rcvd[c]) >= RC_CREDITS) begin
          if (run_abort) return;
          @(negedge clk);
        end
        req_valid[c]    = 1'b1;
        req[c].wpar     = w[0];
        req[c].key_id   = ID_W'(r.key_id);
        req[c].line     = LINE_IDX_W'(r.line);
        req[c].last_use = r.last_use;
        #1;
        while (!req_ready[c]) begin
          @(negedge clk);
          #1;
        end
        sent[c]++;
        expect_q[c].push_back(line_at(row_addr(win_ckey[w][r.key_id], r.line), epoch));
        expect_win_q[c].push_back(w);
        expect_last_q[c].push_back(r.last_use);
        expect_tag_q[c].push_back(
            $sformatf(
            "key %0d ckey %0h line %0d at %0d", r.key_id, win_ckey[w][r.key_id], r.line, cycle));
        @(negedge clk);
        req_valid[c] = 1'b0;
        if (run_abort) return;
      end
    end
  endtask

  for (genvar g = 0; g < N_CLUSTERS; g++) begin : g_cluster
    initial begin
      cluster_done[g] = 1'b0;
      forever begin
        wait (run_go);
        cluster_run(g);
        cluster_done[g] = 1'b1;
        wait (!run_go);
        cluster_done[g] = 1'b0;
      end
    end
  end

  function automatic bit clusters_done();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (!cluster_done[c]) return 1'b0;
    end
    return 1'b1;
  endfunction

  bit              key_busy;
  bit              start_keys;
  bit              start_taken;
  longint unsigned intake_first [MAXW];
  longint unsigned intake_last  [MAXW];
  int unsigned     intake_fetches[MAXW];
  int unsigned     intake_assigned[MAXW];

  // key beat taken in the cycle of a job start
  always @(posedge clk) begin
    if (rst_n && job_start && key_valid && key_ready) start_taken <= 1'b1;
  end

  // KEY_LANES keys per beat from an even id, a short last beat for odd counts
  task automatic keys_run();
    if (!start_keys) @(negedge clk);
    for (int w = 0; w < n_windows; w++) begin
      for (int k = 0; k < win_keys[w]; k += KEY_LANES) begin
        key_busy   = 1'b1;
        key_valid  = 1'b1;
        key        = '0;
        key.wpar   = w[0];
        key.key_id = ID_W'(k);
        for (int l = 0; l < KEY_LANES; l++) begin
          if (k + l < win_keys[w]) begin
            key.lane[l].valid  = 1'b1;
            key.lane[l].ckey   = KEY_W'(win_ckey[w][k+l]);
            key.lane[l].degree = CNT_W'(win_degree[w][k+l]);
          end
        end
        key.last = (k + KEY_LANES >= win_keys[w]);
        #1;
        while (!key_ready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        key_valid = 1'b0;
        key_busy  = 1'b0;
        if (run_abort) return;
        if (k == 0) intake_first[w] = cycle;
        if (key.last) begin
          intake_last[w]     = cycle;
          intake_fetches[w]  = fetches;
          intake_assigned[w] = int'(u_dut.assigned_r[w%2]);
        end
        if (k == 0) begin
          win_open[w] = 1'b1;
          // the table of this parity frees only after every last use of w - 2
          if (w >= 2) begin
            check(win_last_left[w-2] == 0, $sformatf(
                  "window %0d accepted after window %0d finished", w, w - 2));
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Plans
  // ---------------------------------------------------------------------------
  task automatic set_job(input int unsigned k, input int unsigned bytes,
                         input longint unsigned base, input longint unsigned stride);
    job_lines      = (k * bytes + 63) / 64;
    job_base       = base;
    job_stride     = stride;
    cfg            = '0;
    cfg.k          = K_W'(k);
    cfg.fmt        = (bytes == 4) ? FMT_FP32 : ((bytes == 2) ? FMT_BF16 : FMT_INT8);
    cfg.b_base     = base;
    cfg.b_stride   = stride;
    cfg.b_lines    = LPR_W'(job_lines);
    cfg.b_rows_cap = (RC_LINE_W + 1)'(RC_LINES / job_lines);
  endtask

  task automatic clear_plan();
    n_windows = 0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      for (int w = 0; w < MAXW; w++) plan[c][w].delete();
    end
  endtask

  // Spread each key's uses over the clusters, lines of one use together.
  task automatic plan_window(input int unsigned w, input int unsigned spread_all);
    tb_req_t uses[N_CLUSTERS][$];
    for (int k = 0; k < win_keys[w]; k++) begin
      for (int u = 0; u < win_degree[w][k]; u++) begin
        int c;
        tb_req_t r;
        c          = (spread_all != 0) ? (u % N_CLUSTERS) : $urandom_range(N_CLUSTERS - 1);
        r.key_id   = k;
        r.line     = 0;
        r.last_use = 1'b0;
        uses[c].push_back(r);
      end
    end
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (!lockstep) uses[c].shuffle();
      foreach (uses[c][i]) begin
        for (int l = 0; l < job_lines; l++) begin
          tb_req_t r;
          r.key_id   = uses[c][i].key_id;
          r.line     = l;
          r.last_use = (l == job_lines - 1);
          plan[c][w].push_back(r);
        end
      end
    end
    if (w + 1 > n_windows) n_windows = w + 1;
  endtask

  // ---------------------------------------------------------------------------
  // Running a job
  // ---------------------------------------------------------------------------
  logic [GEN_W-1:0] next_gen;
  bit               early_keys;

  task automatic start_job(input logic [GEN_W-1:0] gen);
    if (!early_keys) @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    job_gen   = gen;
    repeat (4) @(negedge clk);
  endtask

  // Keys offered from the first cycle after reset must wait for the sweep.
  task automatic watch_init(output int unsigned cycles);
    cycles = 0;
    forever begin
      #1;
      if (init_done) break;
      check(!key_ready, "no key taken before the init sweep ends");
      cycles++;
      @(negedge clk);
    end
  endtask

  task automatic reset_counts();
    fetches    = 0;
    owed_short = 0;
    ahead_peak = 0;
    ahead_max  = '{0, 0};
    perf_rows  = 0;
    perf_lines = 0;
    fetch_count.delete();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      sent[c] = 0;
      rcvd[c] = 0;
      expect_q[c].delete();
      expect_win_q[c].delete();
      expect_last_q[c].delete();
      expect_tag_q[c].delete();
    end
    for (int w = 0; w < MAXW; w++) begin
      win_open[w]        = 1'b0;
      first_rsp[w]       = 0;
      last_rsp[w]        = 0;
      win_last_left[w]   = 0;
      intake_first[w]    = 0;
      intake_last[w]     = 0;
      intake_fetches[w]  = 0;
      intake_assigned[w] = 0;
    end
  endtask

  // Runs the planned windows as one job. With abort_after set the job is
  // left in mid-traffic after that many cycles and no end checks are made.
  task automatic run_job(input string name, input longint unsigned limit,
                         input longint unsigned abort_after);
    longint unsigned start;
    reset_counts();
    check_plan(name);
    for (int w = 0; w < n_windows; w++) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        foreach (plan[c][w][i]) begin
          if (plan[c][w][i].last_use) win_last_left[w]++;
        end
      end
    end
    if (!early_keys) start_job(next_gen);
    start = cycle;
    fork
      begin : run
        run_go = 1'b1;
        fork
          if (early_keys) start_job(next_gen);
          keys_run();
        join
        while (!clusters_done() || (responses_left() != 0)) @(negedge clk);
      end
      begin : watchdog
        if (abort_after != 0) begin
          repeat (32'(abort_after)) @(negedge clk);
        end else begin
          while (cycle - start < limit) @(negedge clk);
          $display("[%0t] %s: timeout, %0d responses missing", $time, name, responses_left());
          dump_state();
          $fatal(1, "%s: no progress (deadlock)", name);
        end
      end
    join_any
    // offers already up finish their handshake, or are cleared by the reset
    // or flush that follows within 100 cycles
    run_abort = 1'b1;
    for (int i = 0; i < 100; i++) begin
      if (clusters_done() && !key_busy) break;
      @(negedge clk);
    end
    disable fork;
    next_gen  = next_gen + 1'b1;
    run_go    = 1'b0;
    run_abort = 1'b0;
    // an offer cut short stays up until the reset or flush that follows
    if (abort_after != 0) return;
    key_valid = 1'b0;
    req_valid = '0;
    repeat (20) @(negedge clk);
    check(responses_left() == 0, $sformatf("%s: every request answered", name));
    check(perf_rows == fetches, $sformatf("%s: row fetch counter", name));
    check(perf_lines == fetches * job_lines, $sformatf("%s: line fetch counter", name));
    check(mem_q.size() == 0, $sformatf("%s: no fetch left in memory", name));
    check(owed_lines == '0, $sformatf("%s: no B line owed at the end (%0d, %0d, %0d, %0d)",
                                      name, owed_lines[0].fetched, owed_lines[1].fetched,
                                      owed_lines[0].ahead, owed_lines[1].ahead));
    check(ahead_peak <= fetches * job_lines, $sformatf(
          "%s: %0d lines counted still to fetch where %0d are fetched", name, ahead_peak,
          fetches * job_lines));
    check(owed_short == 0, $sformatf("%s: owed lines below the beats to come in %0d cycles",
                                     name, owed_short));
  endtask

  // A window that dsk_window could close: at most WINDOW_NNZ nonzeros and
  // no more distinct keys than the job has slots, every key used.
  task automatic check_plan(input string name);
    for (int w = 0; w < n_windows; w++) begin
      int unsigned nnz;
      int unsigned uses[];
      nnz  = 0;
      uses = new[win_keys[w]];
      for (int k = 0; k < win_keys[w]; k++) nnz += win_degree[w][k];
      for (int c = 0; c < N_CLUSTERS; c++) begin
        foreach (plan[c][w][i]) begin
          if (plan[c][w][i].last_use) uses[plan[c][w][i].key_id]++;
        end
      end
      if ((win_keys[w] == 0) || (win_keys[w] > WINDOW_NNZ) || (nnz > WINDOW_NNZ)
          || (win_keys[w] > RC_LINES / job_lines)) begin
        $fatal(1, "%s: window %0d of %0d keys and %0d nonzeros is not a window", name, w,
               win_keys[w], nnz);
      end
      for (int k = 0; k < win_keys[w]; k++) begin
        if (uses[k] != win_degree[w][k]) begin
          $fatal(1, "%s: window %0d key %0d has %0d last uses for degree %0d", name, w, k, uses[k],
                 win_degree[w][k]);
        end
      end
    end
  endtask

  // name the row line that a wrong response holds
  task automatic explain(input logic [LINE_W-1:0] data);
    for (int w = 0; w < n_windows; w++) begin
      for (int k = 0; k < win_keys[w]; k++) begin
        for (int l = 0; l < job_lines; l++) begin
          if (line_at(row_addr(win_ckey[w][k], l), epoch) == data) begin
            $display("    holds window %0d key %0d ckey %0h line %0d", w, k, win_ckey[w][k], l);
            return;
          end
        end
      end
    end
    $display("    holds no line of this job");
  endtask

  task automatic dump_state();
    $display("  tables live %b complete %b loaded %0d/%0d assigned %0d/%0d released %0d/%0d",
             u_dut.live_r, u_dut.complete_r, u_dut.loaded_r[0], u_dut.loaded_r[1],
             u_dut.assigned_r[0], u_dut.assigned_r[1], u_dut.released_r[0], u_dut.released_r[1]);
    $display("  mshr used %0d active %h fetches %0d memory queue %0d sweep %b", u_dut.mshr_used,
             u_dut.mshr_active_r, fetches, mem_q.size(), u_dut.sweep_r);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      $display("  cluster %0d sent %0d received %0d planned %0d", c, sent[c], rcvd[c], plan_size(c
               ));
    end
  endtask

  function automatic int unsigned responses_left();
    int unsigned left;
    left = 0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      left += expect_q[c].size();
      left += plan_size(c) - sent[c];
    end
    return left;
  endfunction

  function automatic int unsigned plan_size(input int c);
    int unsigned n;
    n = 0;
    for (int w = 0; w < n_windows; w++) n += plan[c][w].size();
    return n;
  endfunction

  function automatic int unsigned distinct_in_job();
    int unsigned seen[longint unsigned];
    for (int w = 0; w < n_windows; w++) begin
      for (int k = 0; k < win_keys[w]; k++) seen[win_ckey[w][k]] = 1;
    end
    return seen.num();
  endfunction

  function automatic int unsigned keys_over_windows();
    int unsigned n;
    n = 0;
    for (int w = 0; w < n_windows; w++) n += win_keys[w];
    return n;
  endfunction

  function automatic int unsigned max_fetch_per_key();
    int unsigned m;
    m = 0;
    foreach (fetch_count[k]) if (fetch_count[k] > m) m = fetch_count[k];
    return m;
  endfunction

  // distinct random keys below a bound
  task automatic random_keys(input int unsigned w, input int unsigned n,
                             input longint unsigned bound, input int unsigned dmin,
                             input int unsigned dmax);
    int unsigned used[longint unsigned];
    win_keys[w] = n;
    for (int k = 0; k < n; k++) begin
      longint unsigned ck;
      do ck = {$urandom, $urandom} % bound; while (used.exists(ck));
      used[ck]         = 1;
      win_ckey[w][k]   = ck;
      win_degree[w][k] = $urandom_range(dmin, dmax);
    end
  endtask

  task automatic begin_group();
    group_checks = 0;
  endtask

  task automatic end_group(input string name, input int unsigned fail_before);
    $display("%s %s : %0d checks", (failures == fail_before) ? "PASS" : "FAIL", name, group_checks);
  endtask

  task automatic do_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n     = 1'b0;
    key_valid = 1'b0;
    key_busy  = 1'b0;
    req_valid = '0;
    repeat (cycles) begin
      @(negedge clk);
      #1;
      check(!key_ready && (req_ready == '0) && (rsp_valid == '0) && !rd_req_valid,
            "ports quiet in reset");
    end
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "tb_rowcache_tests.svh"

endmodule
/* verilator lint_on BLKSEQ */
