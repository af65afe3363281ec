// =============================================================================
// tb_window.sv : dsk_window testbench with reference windowing model
// =============================================================================

module tb_window #(
  parameter int unsigned N_CLUSTERS = 8,
  parameter int unsigned WINDOW_NNZ = 2048,
  parameter int unsigned EPOCH_W    = 12,
  parameter bit          PRODUCT    = 1'b1
);
  import dsk_pkg::*;

  // The model computes in 32- and 64-bit integers and narrows on compare, and
  // testbench processes use blocking temporaries.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off MULTIDRIVENPROC */
  /* verilator lint_off WIDTHEXPAND */

  localparam int unsigned SETS  = WINDOW_NNZ / 4;
  localparam int unsigned SET_W = $clog2(SETS);

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                        clk;
  logic                        rst_n;
  dsk_job_cfg_t                cfg;
  logic                        job_start;
  logic [GEN_W-1:0]            job_gen;
  logic                        stop;
  logic                        flush;
  logic                        init_done;
  logic                        nz_valid;
  logic                        nz_ready;
  dsk_nz_t                     nz;
  logic                        win_valid;
  logic                        win_ready;
  dsk_win_info_t               win;
  logic                        release_valid;
  logic                        release_buf;
  logic                        sched_key_en;
  dsk_win_rd_t                 sched_key_rd;
  dsk_key_info_t               sched_key_data;
  logic                        tap_valid;
  dsk_tap_t                    tap;
  logic                        perf_close;
  dsk_close_e                  perf_cause;
  logic [CNT_W-1:0]            perf_keys;
  logic                        perf_stall;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  dsk_window #(
    .N_CLUSTERS(N_CLUSTERS),
    .WINDOW_NNZ(WINDOW_NNZ),
    .EPOCH_W   (EPOCH_W)
  ) u_dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_cfg              (cfg),
    .i_job_start        (job_start),
    .i_job_gen          (job_gen),
    .i_stop             (stop),
    .i_flush            (flush),
    .o_init_done        (init_done),
    .i_nz_valid         (nz_valid),
    .o_nz_ready         (nz_ready),
    .i_nz               (nz),
    .o_win_valid        (win_valid),
    .i_win_ready        (win_ready),
    .o_win              (win),
    .i_release_valid    (release_valid),
    .i_release_buf      (release_buf),
    .i_sched_key_rd_en  (sched_key_en),
    .i_sched_key_rd     (sched_key_rd),
    .o_sched_key_rd_data(sched_key_data),
    .o_tap_valid        (tap_valid),
    .o_tap              (tap),
    .o_perf_close       (perf_close),
    .o_perf_close_cause (perf_cause),
    .o_perf_win_keys    (perf_keys),
    .o_perf_stall_coord (perf_stall)
  );

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned checks;
  int unsigned failures;
  int unsigned group_checks;
  int unsigned group_failures;

  task automatic check(input bit ok, input string what);
    checks++;
    group_checks++;
    if (!ok) begin
      failures++;
      group_failures++;
      if (failures < 25) $display("FAIL: %s", what);
    end
  endtask

  task automatic group_begin();
    group_checks   = 0;
    group_failures = 0;
  endtask

  task automatic group_end(input string name);
    $display("%s %-52s %0d checks", (group_failures == 0) ? "PASS" : "FAIL", name, group_checks);
  endtask

  // ---------------------------------------------------------------------------
  // Hash functions as specified: XOR fold, and fold of a rotated mix
  // ---------------------------------------------------------------------------
  function automatic int unsigned spec_fold(input longint unsigned key);
    int unsigned acc;
    acc = 0;
    for (int b = 0; b < 48; b++) begin
      if (key[b]) acc = acc ^ (1 << (b % SET_W));
    end
    return acc;
  endfunction

  function automatic int unsigned spec_hash(input int sub, input longint unsigned key);
    longint unsigned mixed;
    if (sub == 0) return spec_fold(key);
    mixed = ((key << 5) | (key >> 43)) & 48'hFFFF_FFFF_FFFF;
    mixed = mixed ^ (key >> 3);
    return spec_fold(mixed);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of one window
  // ---------------------------------------------------------------------------
  class win_model;
    int unsigned     buf_sel;
    int unsigned     window;
    int unsigned     cause;
    bit              last;
    bit              has_prev;
    longint unsigned row_okey[$];
    int unsigned     row_deg[$];
    int unsigned     row_head[$];
    bit              row_carry[$];
    int unsigned     row_prev[$];
    longint unsigned key_ckey[$];
    int unsigned     key_deg[$];
    int unsigned     key_head[$];
    int unsigned     rec_row[$];
    int unsigned     rec_key[$];
    logic [31:0]     rec_val[$];
    int              rec_rprev[$];
    int              rec_kprev[$];
    int unsigned     row_of[longint unsigned];
    int unsigned     key_of[longint unsigned];
    int unsigned     row_tail[$];
    int unsigned     key_tail[$];
    int unsigned     c_occ[2][];
    int unsigned     o_occ[2][];
    dsk_tap_t        taps[$];
    longint unsigned tap_okey[$];
    int unsigned     tap_key_deg[$];

    function new(int unsigned w);
      window   = w;
      buf_sel  = w % 2;
      has_prev = (w != 0);
      for (int s = 0; s < 2; s++) begin
        c_occ[s] = new[SETS];
        o_occ[s] = new[SETS];
      end
    endfunction
  endclass

  win_model        expect_q[$];
  int unsigned     b_cap;
  int unsigned     c_cap;

  // true when the key is new and both of its sets are full
  function automatic bit set_full(ref int unsigned occ[2][], input longint unsigned key);
    return (occ[0][spec_hash(0, key)] == 4) && (occ[1][spec_hash(1, key)] == 4);
  endfunction

  function automatic void set_insert(ref int unsigned occ[2][], input longint unsigned key);
    int unsigned h0;
    int unsigned h1;
    h0 = spec_hash(0, key);
    h1 = spec_hash(1, key);
    if (occ[1][h1] < occ[0][h0]) occ[1][h1]++;
    else occ[0][h0]++;
  endfunction

  // Windows of one job, from the stream
  task automatic model_job(input dsk_nz_t stream[$]);
    win_model cur;
    win_model prev;
    int unsigned w;
    int unsigned i;
    w    = 0;
    prev = null;
    cur  = new(0);
    i    = 0;
    while (i < stream.size()) begin
      longint unsigned ck;
      longint unsigned ok;
      bit ck_new;
      bit ok_new;
      int early;
      int unsigned n;
      ck     = stream[i].ckey;
      ok     = stream[i].okey;
      ck_new = !cur.key_of.exists(ck);
      ok_new = !cur.row_of.exists(ok);
      early  = -1;
      if (ck_new && cur.key_ckey.size() >= b_cap) early = CLOSE_BCAP;
      else if (ok_new && cur.row_okey.size() >= c_cap) early = CLOSE_CCAP;
      else if ((ck_new && set_full(cur.c_occ, ck)) || (ok_new && set_full(cur.o_occ, ok))) early = CLOSE_HASH;
      if (early >= 0) begin
        cur.cause = early;
        cur.last  = 1'b0;
        expect_q.push_back(cur);
        prev = cur;
        w++;
        cur = new(w);
        continue;
      end
      n = cur.rec_row.size();
      cur.rec_kprev.push_back(ck_new ? -1 : int'(cur.key_tail[cur.key_of[ck]]));
      cur.rec_rprev.push_back(ok_new ? -1 : int'(cur.row_tail[cur.row_of[ok]]));
      if (ck_new) begin
        cur.key_of[ck] = cur.key_ckey.size();
        cur.key_ckey.push_back(ck);
        cur.key_deg.push_back(0);
        cur.key_head.push_back(n);
        cur.key_tail.push_back(n);
        set_insert(cur.c_occ, ck);
      end else begin
        cur.key_tail[cur.key_of[ck]] = n;
      end
      if (ok_new) begin
        cur.row_of[ok] = cur.row_okey.size();
        cur.row_okey.push_back(ok);
        cur.row_deg.push_back(0);
        cur.row_head.push_back(n);
        cur.row_tail.push_back(n);
        if (prev != null && prev.row_of.exists(ok)) begin
          cur.row_carry.push_back(1'b1);
          cur.row_prev.push_back(prev.row_of[ok]);
        end else begin
          cur.row_carry.push_back(1'b0);
          cur.row_prev.push_back(0);
        end
        set_insert(cur.o_occ, ok);
      end else begin
        cur.row_tail[cur.row_of[ok]] = n;
      end
      cur.key_deg[cur.key_of[ck]]++;
      cur.row_deg[cur.row_of[ok]]++;
      cur.rec_row.push_back(cur.row_of[ok]);
      cur.rec_key.push_back(cur.key_of[ck]);
      cur.rec_val.push_back(stream[i].value);
      i++;
      if (cur.rec_row.size() == WINDOW_NNZ || stream[i-1].last) begin
        cur.cause = (cur.rec_row.size() == WINDOW_NNZ) ? CLOSE_NNZ : CLOSE_END;
        cur.last  = stream[i-1].last;
        expect_q.push_back(cur);
        prev = cur;
        w++;
        cur = new(w);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Record tap, kept per buffer until the window is taken
  // ---------------------------------------------------------------------------
  dsk_tap_t tap_q[2][$];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tap_q[0].delete();
      tap_q[1].delete();
    end else if (tap_valid) begin
      tap_q[tap.buf_sel].push_back(tap);
    end
  end

  // Every committed record once, in index order, with the previous record
  // of its row and of its key and the fields of its row. The taps of the
  // window are kept with its model.
  task automatic check_taps(input win_model m);
    dsk_tap_t t;
    m.taps.delete();
    check(tap_q[m.buf_sel].size() == m.rec_row.size(),
          $sformatf("window %0d: %0d taps for %0d records", m.window, tap_q[m.buf_sel].size(),
                    m.rec_row.size()));
    for (int n = 0; n < m.rec_row.size() && tap_q[m.buf_sel].size() > 0; n++) begin
      int unsigned r;
      t = tap_q[m.buf_sel].pop_front();
      r = m.rec_row[n];
      m.taps.push_back(t);
      check(t.buf_sel == 1'(m.buf_sel) && t.index == ID_W'(n)
            && t.row_id == ID_W'(r) && t.key_id == ID_W'(m.rec_key[n]) && t.value == m.rec_val[n],
            $sformatf("window %0d tap %0d: buf %0d index %0d row %0d key %0d value %h, expected %0d %0d %h",
                      m.window, n, t.buf_sel, t.index, t.row_id, t.key_id, t.value,
                      r, m.rec_key[n], m.rec_val[n]));
      check(t.row_link == (m.rec_rprev[n] >= 0)
            && (!t.row_link || t.row_tail == ID_W'(m.rec_rprev[n]))
            && t.key_link == (m.rec_kprev[n] >= 0)
            && (!t.key_link || t.key_tail == ID_W'(m.rec_kprev[n])),
            $sformatf("window %0d tap %0d: row link %0d tail %0d key link %0d tail %0d, expected %0d %0d",
                      m.window, n, t.row_link, t.row_tail, t.key_link, t.key_tail,
                      m.rec_rprev[n], m.rec_kprev[n]));
      check(t.okey == KEY_W'(m.row_okey[r]) && t.carry == m.row_carry[r]
            && (!t.carry || t.prev_row == ID_W'(m.row_prev[r])),
            $sformatf("window %0d tap %0d: okey %h carry %0d prev %0d, expected %h %0d %0d",
                      m.window, n, t.okey, t.carry, t.prev_row,
                      m.row_okey[r], m.row_carry[r], m.row_prev[r]));
    end
    tap_q[m.buf_sel].delete();
  endtask

  // The window's rows and key degrees rebuilt from its taps alone: ids in
  // order of first record, each row's fields from its first record and
  // equal on every later one. Every row and key is then compared with the
  // model.
  task automatic check_rebuild(input win_model m);
    longint unsigned okey[$];
    bit              carry[$];
    int unsigned     prev[$];
    int unsigned     row_deg[$];
    int unsigned     row_head[$];
    int unsigned     key_deg[$];
    int unsigned     key_head[$];
    foreach (m.taps[n]) begin
      dsk_tap_t    t;
      int unsigned r;
      int unsigned k;
      t = m.taps[n];
      r = t.row_id;
      k = t.key_id;
      if (!t.row_link) begin
        check(r == okey.size(), $sformatf("window %0d tap %0d: row %0d opens after %0d rows",
                                          m.window, n, r, okey.size()));
        okey.push_back(t.okey);
        carry.push_back(t.carry);
        prev.push_back(t.prev_row);
        row_deg.push_back(0);
        row_head.push_back(n);
      end
      if (!t.key_link) begin
        check(k == key_deg.size(), $sformatf("window %0d tap %0d: key %0d opens after %0d keys",
                                             m.window, n, k, key_deg.size()));
        key_deg.push_back(0);
        key_head.push_back(n);
      end
      if (r < okey.size()) begin
        row_deg[r]++;
        check(t.okey == okey[r] && t.carry == carry[r] && (!t.carry || t.prev_row == prev[r]),
              $sformatf("window %0d tap %0d: okey %h carry %0d prev %0d, row %0d opened with %h %0d %0d",
                        m.window, n, t.okey, t.carry, t.prev_row, r, okey[r], carry[r], prev[r]));
      end else begin
        check(1'b0, $sformatf("window %0d tap %0d: row %0d not opened", m.window, n, r));
      end
      if (k < key_deg.size()) begin
        key_deg[k]++;
      end else begin
        check(1'b0, $sformatf("window %0d tap %0d: key %0d not opened", m.window, n, k));
      end
    end
    check(okey.size() == m.row_okey.size() && key_deg.size() == m.key_ckey.size(),
          $sformatf("window %0d: %0d rows and %0d keys on the tap, expected %0d %0d", m.window,
                    okey.size(), key_deg.size(), m.row_okey.size(), m.key_ckey.size()));
    foreach (okey[r]) begin
      if (r < m.row_okey.size()) begin
        check(okey[r] == KEY_W'(m.row_okey[r]) && row_deg[r] == m.row_deg[r]
              && row_head[r] == m.row_head[r] && carry[r] == m.row_carry[r]
              && (!carry[r] || prev[r] == m.row_prev[r]),
              $sformatf("w%0d row %0d: okey %h deg %0d head %0d carry %0d prev %0d, expected %h %0d %0d %0d %0d",
                        m.window, r, okey[r], row_deg[r], row_head[r], carry[r], prev[r],
                        m.row_okey[r], m.row_deg[r], m.row_head[r], m.row_carry[r], m.row_prev[r]));
      end
    end
    foreach (key_deg[k]) begin
      if (k < m.key_ckey.size()) begin
        check(key_deg[k] == m.key_deg[k] && key_head[k] == m.key_head[k],
              $sformatf("w%0d key %0d: deg %0d head %0d on the tap, expected %0d %0d",
                        m.window, k, key_deg[k], key_head[k], m.key_deg[k], m.key_head[k]));
      end
    end
    m.tap_okey    = okey;
    m.tap_key_deg = key_deg;
  endtask

  // ---------------------------------------------------------------------------
  // Nonzero source
  // ---------------------------------------------------------------------------
  dsk_nz_t     src_q[$];
  int unsigned valid_pct;
  int unsigned accepted;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      nz_valid <= 1'b0;
    end else begin
      if (nz_valid && nz_ready) begin
        accepted++;
        void'(src_q.pop_front());
      end
      if (nz_valid && !nz_ready) begin
        nz_valid <= 1'b1;
      end else if ((src_q.size() != 0) && ($urandom_range(99, 0) < valid_pct)) begin
        nz_valid <= 1'b1;
        nz       <= src_q[0];
      end else begin
        nz_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Key-port sampler, data checked two cycles after the enable
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic        valid;
    logic [15:0] addr;
  } rd_tag_t;

  rd_tag_t         tag_d1;
  rd_tag_t         tag_d2;
  win_model        chk_sched;
  longint unsigned got_key_ckey[int unsigned];

  always @(posedge clk) begin
    if (tag_d2.valid && chk_sched != null) begin
      int unsigned   a;
      dsk_key_info_t k;
      a = tag_d2.addr;
      k = sched_key_data;
      got_key_ckey[a] = k.ckey;
      check(a < chk_sched.key_ckey.size() && k.ckey == KEY_W'(chk_sched.key_ckey[a])
            && k.degree == CNT_W'(chk_sched.key_deg[a])
            && k.degree == CNT_W'(chk_sched.tap_key_deg[a]),
            $sformatf("w%0d key %0d: ckey %h deg %0d, expected %h %0d (%0d on the tap)",
                      chk_sched.window, a, k.ckey, k.degree, chk_sched.key_ckey[a],
                      chk_sched.key_deg[a], chk_sched.tap_key_deg[a]));
    end
    tag_d2 <= tag_d1;
    tag_d1 <= '{sched_key_en, 16'(sched_key_rd.addr)};
  end

  // ---------------------------------------------------------------------------
  // Consumer: take each window, read its keys, release it
  // ---------------------------------------------------------------------------
  int unsigned     release_min;
  int unsigned     release_max;
  bit              readback;
  int unsigned     windows_seen;
  dsk_nz_t         seen_q[$];
  int unsigned     perf_closes;
  int unsigned     perf_cause_q[$];
  int unsigned     perf_keys_q[$];
  bit              busy_part;
  bit              busy_sched;
  dsk_win_info_t   sched_q[$];
  win_model        sched_model_q[$];

  function automatic bit consumer_busy();
    return busy_part || busy_sched || (sched_q.size() != 0);
  endfunction

  // cycles in which the key port reads one buffer while the other fills
  int unsigned overlap_cycles;

  always @(posedge clk) begin
    if (rst_n && sched_key_en && tap_valid) begin
      overlap_cycles++;
      check(tap.buf_sel != sched_key_rd.buf_sel, "key port reads the buffer being filled");
    end
  end

  always @(posedge clk) begin
    if (rst_n && perf_close) begin
      perf_closes++;
      perf_cause_q.push_back(perf_cause);
      perf_keys_q.push_back(perf_keys);
    end
  end

  task automatic idle_sched();
    sched_key_en <= 1'b0;
  endtask

  task automatic read_keys(input dsk_win_info_t w);
    got_key_ckey.delete();
    for (int c = 0; c < w.nkeys; c++) begin
      @(posedge clk);
      sched_key_en <= 1'b1;
      sched_key_rd <= '{w.buf_sel, ID_W'(c)};
    end
    @(posedge clk);
    idle_sched();
    repeat (4) @(posedge clk);
  endtask

  // Partition side: takes the window, checks its taps and rebuilds its
  // rows and key degrees from them.
  initial begin
    forever begin
      win_model m;
      dsk_win_info_t w;
      @(posedge clk);
      if (!rst_n) begin
        win_ready <= 1'b0;
        busy_part  = 1'b0;
        continue;
      end
      if (!win_valid) begin
        win_ready <= ($urandom_range(3, 0) != 0);
        continue;
      end
      if (!win_ready) begin
        win_ready <= 1'b1;
        continue;
      end
      // transfer in this cycle
      busy_part = 1'b1;
      w = win;
      win_ready <= 1'b0;
      windows_seen++;
      if (expect_q.size() == 0) begin
        check(1'b0, $sformatf("unexpected window %0d", w.window));
        busy_part = 1'b0;
        continue;
      end
      m = expect_q.pop_front();
      check_taps(m);
      check_rebuild(m);
      check(w.buf_sel == 1'(m.buf_sel) && w.window == WIN_W'(m.window) && w.nnz == CNT_W'(m.rec_row.size())
            && w.nrows == CNT_W'(m.row_okey.size()) && w.nkeys == CNT_W'(m.key_ckey.size())
            && w.cause == dsk_close_e'(m.cause) && w.last == m.last && w.has_prev == m.has_prev,
            $sformatf("window %0d info: buf %0d nnz %0d rows %0d keys %0d cause %0d last %0d prev %0d, expected w%0d %0d %0d %0d %0d %0d %0d",
                      w.window, w.buf_sel, w.nnz, w.nrows, w.nkeys, w.cause, w.last, w.has_prev,
                      m.window, m.rec_row.size(), m.row_okey.size(), m.key_ckey.size(), m.cause, m.last, m.has_prev));
      sched_q.push_back(w);
      sched_model_q.push_back(m);
      busy_part = 1'b0;
    end
  end

  // Schedule side: reads every key through the key port while the next
  // window fills, rebuilds the window's nonzeros from the taps, the rows
  // and the keys read, then releases the buffer.
  initial begin
    forever begin
      win_model m;
      dsk_win_info_t w;
      int unsigned delay;
      @(posedge clk);
      if (!rst_n) begin
        release_valid <= 1'b0;
        busy_sched     = 1'b0;
        sched_q.delete();
        sched_model_q.delete();
        continue;
      end
      if (sched_q.size() == 0) continue;
      busy_sched = 1'b1;
      w = sched_q.pop_front();
      m = sched_model_q.pop_front();
      if (readback) begin
        chk_sched = m;
        read_keys(w);
        chk_sched = null;
        foreach (m.taps[n]) begin
          dsk_nz_t     e;
          int unsigned r;
          r       = m.taps[n].row_id;
          e.ckey  = got_key_ckey.exists(m.taps[n].key_id) ? KEY_W'(got_key_ckey[m.taps[n].key_id]) : '1;
          e.okey  = (r < m.tap_okey.size()) ? KEY_W'(m.tap_okey[r]) : '1;
          e.value = m.taps[n].value;
          e.seq   = 0;
          e.last  = 1'b0;
          seen_q.push_back(e);
        end
      end
      delay = $urandom_range(release_max, release_min);
      repeat (delay) @(posedge clk);
      release_valid <= 1'b1;
      release_buf   <= w.buf_sel;
      @(posedge clk);
      release_valid <= 1'b0;
      busy_sched     = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Job runner
  // ---------------------------------------------------------------------------
  int unsigned seq_base;
  bit          job_quiet;

  task automatic run_job(input dsk_nz_t stream[$], input int unsigned timeout, input string name);
    int unsigned t;
    int unsigned n_windows;
    int unsigned closes_before;
    int unsigned cause_count[5];
    expect_q.delete();
    model_job(stream);
    n_windows     = expect_q.size();
    closes_before = perf_closes;
    perf_cause_q.delete();
    perf_keys_q.delete();
    seen_q.delete();
    foreach (cause_count[c]) cause_count[c] = 0;
    foreach (expect_q[i]) cause_count[expect_q[i].cause]++;
    begin
      win_model copy_q[$];
      copy_q = expect_q;
      @(posedge clk);
      job_start <= 1'b1;
      job_gen   <= job_gen + 1'b1;
      @(posedge clk);
      job_start <= 1'b0;
      foreach (stream[i]) src_q.push_back(stream[i]);
      t = 0;
      while ((expect_q.size() != 0 || consumer_busy() || win_valid) && t < timeout) begin
        @(posedge clk);
        t++;
      end
      check(expect_q.size() == 0 && !win_valid, $sformatf("%s: timeout with %0d windows missing", name, expect_q.size()));
      repeat (4) @(posedge clk);
      check(perf_closes - closes_before == n_windows,
            $sformatf("%s: %0d close pulses for %0d windows", name, perf_closes - closes_before, n_windows));
      foreach (perf_cause_q[i]) begin
        if (i < copy_q.size()) begin
          check(perf_cause_q[i] == copy_q[i].cause && perf_keys_q[i] == copy_q[i].key_ckey.size(),
                $sformatf("%s: counter of window %0d", name, i));
        end
      end
      if (readback) begin
        check(seen_q.size() == stream.size(),
              $sformatf("%s: %0d nonzeros read back, %0d sent", name, seen_q.size(), stream.size()));
        foreach (seen_q[i]) begin
          if (i < stream.size()) begin
            check(seen_q[i].ckey == stream[i].ckey && seen_q[i].okey == stream[i].okey
                  && seen_q[i].value == stream[i].value,
                  $sformatf("%s: nonzero %0d read back differs", name, i));
          end
        end
      end
    end
    if (!job_quiet) $display("     %-40s %0d nonzeros, %0d windows (nnz %0d, bcap %0d, ccap %0d, hash %0d, end %0d)",
             name, stream.size(), n_windows, cause_count[0], cause_count[1], cause_count[2],
             cause_count[3], cause_count[4]);
  endtask

  function automatic dsk_nz_t mk(input longint unsigned ck, input longint unsigned ok);
    dsk_nz_t e;
    e.ckey  = KEY_W'(ck);
    e.okey  = KEY_W'(ok);
    e.value = $urandom();
    e.seq   = seq_base;
    e.last  = 1'b0;
    seq_base++;
    return e;
  endfunction

  function automatic void finish_stream(ref dsk_nz_t s[$]);
    foreach (s[i]) s[i].seq = i;
    s[s.size()-1].last = 1'b1;
  endfunction

  // C_LEVEL in eighths of the accumulator rows, 8 for a full accumulator.
  // The level is formed here as dsk_cmd forms it, and a level of zero
  // rows acts as one.
  task automatic set_caps(input int unsigned b_rows, input int unsigned c_rows,
                          input int unsigned c_level = 8);
    int unsigned level_rows;
    level_rows       = (c_rows * c_level) / 8;
    cfg              = '0;
    cfg.b_rows_cap   = (RC_LINE_W + 1)'(b_rows);
    cfg.c_rows_cap   = (SLOT_W + 1)'(c_rows);
    cfg.c_rows_level = (SLOT_W + 1)'(level_rows);
    b_cap            = b_rows;
    c_cap            = ((level_rows == 0) ? 1 : level_rows) * N_CLUSTERS;
  endtask

  // Windows of random rows close at N_CLUSTERS x level rows
  task automatic level_case(input int unsigned c_rows, input int unsigned c_level,
                            input int unsigned n, input int unsigned row_span,
                            input int unsigned key_span);
    dsk_nz_t s[$];
    int unsigned expect_rows;
    int unsigned ccap_windows;
    set_caps(4096, c_rows, c_level);
    expect_rows = c_cap;
    for (int i = 0; i < n; i++) s.push_back(mk($urandom_range(key_span, 0), $urandom_range(row_span, 0)));
    finish_stream(s);
    expect_q.delete();
    model_job(s);
    ccap_windows = 0;
    foreach (expect_q[i]) begin
      if (expect_q[i].cause == CLOSE_CCAP) begin
        ccap_windows++;
        check(expect_q[i].row_okey.size() == expect_rows,
              $sformatf("level model: window %0d has %0d rows", i, expect_q[i].row_okey.size()));
      end
    end
    check(ccap_windows > 0, $sformatf("level %0d of %0d rows: no window closed on C rows",
                                      c_level, c_rows));
    run_job(s, 400000, $sformatf("C_LEVEL %0d of %0d rows, %0d rows a window",
                                 c_level, c_rows, expect_rows));
  endtask

  // keys colliding in both sub-tables
  task automatic colliding_keys(input int unsigned count, input longint unsigned salt,
                                output longint unsigned keys[$]);
    int unsigned want0;
    int unsigned want1;
    keys.delete();
    want0 = spec_hash(0, salt);
    want1 = spec_hash(1, salt);
    for (longint unsigned k = salt; keys.size() < count; k++) begin
      if (spec_hash(0, k) == want0 && spec_hash(1, k) == want1) keys.push_back(k);
    end
  endtask

  task automatic do_reset(input bit check_init);
    int unsigned t;
    @(posedge clk);
    rst_n <= 1'b0;
    src_q.delete();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    t = 0;
    while (!init_done && t < 10000) begin
      @(posedge clk);
      check(!nz_ready || init_done, "no nonzero accepted before init done");
      t++;
    end
    if (check_init) begin
      check(t <= 4200, $sformatf("init done after %0d cycles", t));
      $display("     init done %0d cycles after reset", t);
    end
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  initial begin
    dsk_nz_t         s[$];
    longint unsigned keys[$];

    rst_n       = 1'b0;
    job_start   = 1'b0;
    job_gen     = '0;
    stop        = 1'b0;
    flush       = 1'b0;
    cfg         = '0;
    valid_pct   = 90;
    release_min = 0;
    release_max = 40;
    readback    = 1'b1;
    seq_base    = 0;
    checks      = 0;
    failures    = 0;
    sched_key_rd = '0;
    idle_sched();

    group_begin();
    do_reset(1'b1);
    group_end("init sweep after reset");

    if (PRODUCT) begin
      // k = 512 FP32: 32 lines per row, 128 B rows and 128 C rows
      group_begin();
      set_caps(128, 16);
      s.delete();
      for (int i = 0; i < 3000; i++) s.push_back(mk($urandom_range(99999, 0), $urandom_range(60, 0)));
      finish_stream(s);
      run_job(s, 400000, "k = 512 FP32, B-row capacity");
      group_end("close on B capacity at k = 512 FP32");

      group_begin();
      set_caps(4096, 512);
      s.delete();
      for (int i = 0; i < 2500; i++) s.push_back(mk(48'hABCD_0000_1234, $urandom_range(9999, 0)));
      finish_stream(s);
      run_job(s, 400000, "one contraction key");
      s.delete();
      for (int i = 0; i < 2500; i++) s.push_back(mk($urandom_range(99999, 0), 48'h0));
      finish_stream(s);
      run_job(s, 400000, "one output row");
      group_end("one contraction key, one output row");

      group_begin();
      set_caps(4096, 512);
      s.delete();
      for (int i = 0; i < 6000; i++) begin
        longint unsigned base;
        base = longint'(i / 1000) * 3;
        s.push_back(mk($urandom_range(400, 0), base + longint'($urandom_range(150, 0))));
      end
      finish_stream(s);
      release_min = 0;
      release_max = 0;
      run_job(s, 400000, "carry, early release");
      release_min = 3000;
      release_max = 6000;
      run_job(s, 600000, "carry, late release");
      release_min = 0;
      release_max = 40;
      group_end("carry flags and previous rows");

      // C-row level at k = 128 (64 rows) and k = 368 (21 rows)
      group_begin();
      level_case(64, 1, 3000, 5000, 3000);
      level_case(64, 4, 3000, 5000, 3000);
      level_case(64, 8, 5000, 20000, 3000);
      level_case(64, 3, 3000, 5000, 3000);
      level_case(21, 5, 3000, 5000, 3000);
      group_end("C-row level: C_LEVEL 1, 4, 8, 3 and 5");

      // rate: no read-back, prompt release
      group_begin();
      begin
        longint unsigned t0;
        longint unsigned t1;
        real rate;
        int unsigned n;
        readback    = 1'b0;
        valid_pct   = 100;
        release_max = 0;
        set_caps(4096, 512);
        s.delete();
        for (int i = 0; i < 8192; i++) s.push_back(mk($urandom_range(3000, 0), $urandom_range(3000, 0)));
        finish_stream(s);
        accepted = 0;
        fork
          run_job(s, 400000, "rate");
          begin
            wait (accepted > 0);
            t0 = $time;
            wait (accepted >= s.size());
            t1 = $time;
          end
        join
        n = s.size();
        rate = real'(n - 1) / (real'(t1 - t0) / 2.0);
        $display("     rate %0.4f nonzeros per cycle over %0d nonzeros in %0d-nonzero windows", rate, n, WINDOW_NNZ);
        check(rate >= 0.99, $sformatf("fill rate %0.4f", rate));
        readback    = 1'b1;
        valid_pct   = 90;
        release_max = 40;
      end
      group_end("fill rate");
    end else begin
      // small windows
      group_begin();
      set_caps(1000, 1000);
      s.delete();
      for (int i = 0; i < 700; i++) s.push_back(mk($urandom_range(40, 0), $urandom_range(40, 0)));
      finish_stream(s);
      run_job(s, 200000, "nonzero limit");
      s.delete();
      for (int i = 0; i < 45; i++) s.push_back(mk($urandom_range(20, 0), $urandom_range(20, 0)));
      finish_stream(s);
      run_job(s, 200000, "job ending mid-window");
      s.delete();
      s.push_back(mk(5, 6));
      finish_stream(s);
      run_job(s, 200000, "job of one nonzero");
      group_end("nonzero limit and end of job");

      group_begin();
      set_caps(1000, 3);
      s.delete();
      for (int i = 0; i < 500; i++) s.push_back(mk($urandom_range(6, 0), $urandom_range(30, 0)));
      finish_stream(s);
      run_job(s, 200000, "C capacity");
      set_caps(5, 1000);
      s.delete();
      for (int i = 0; i < 500; i++) s.push_back(mk($urandom_range(30, 0), $urandom_range(6, 0)));
      finish_stream(s);
      run_job(s, 200000, "B capacity");
      group_end("capacity closes");

      group_begin();
      level_case(16, 1, 400, 60, 20);
      level_case(16, 4, 400, 60, 20);
      level_case(12, 8, 400, 200, 20);
      level_case(12, 3, 400, 60, 20);
      level_case(13, 5, 400, 60, 20);
      level_case(3, 1, 200, 60, 20);
      group_end("C-row level: C_LEVEL 1, 4, 8, 3, 5 and a zero level");

      group_begin();
      set_caps(1000, 1000);
      colliding_keys(12, 64'h1234, keys);
      s.delete();
      for (int i = 0; i < 300; i++) s.push_back(mk(keys[$urandom_range(11, 0)], $urandom_range(3, 0)));
      finish_stream(s);
      run_job(s, 200000, "colliding contraction keys");
      colliding_keys(12, 64'h777, keys);
      s.delete();
      for (int i = 0; i < 300; i++) s.push_back(mk($urandom_range(3, 0), keys[$urandom_range(11, 0)]));
      finish_stream(s);
      run_job(s, 200000, "colliding output keys");

      // A pool of keys on two sets of each sub-table, so that where a key
      // lands decides when a set overflows.
      keys.delete();
      for (longint unsigned k = 5000; keys.size() < 40; k++) begin
        if (spec_hash(0, k) < 2 && spec_hash(1, k) < 2) keys.push_back(k);
      end
      s.delete();
      for (int i = 0; i < 600; i++) s.push_back(mk(keys[$urandom_range(39, 0)], $urandom_range(5, 0)));
      finish_stream(s);
      run_job(s, 200000, "two-set contraction key pool");
      s.delete();
      for (int i = 0; i < 600; i++) s.push_back(mk($urandom_range(5, 0), keys[$urandom_range(39, 0)]));
      finish_stream(s);
      run_job(s, 200000, "two-set output key pool");
      group_end("hash-set overflow");

      group_begin();
      set_caps(1000, 1000);
      for (int d = 1; d <= 8; d++) begin
        s.delete();
        for (int i = 0; i < 200; i++) begin
          longint unsigned fresh;
          fresh = 1000 + longint'(i);
          if (i % d == 0) s.push_back(mk(77, 88));
          else if (i % d == d / 2) s.push_back(mk(fresh, 99));
          else s.push_back(mk(fresh, fresh + 5000));
        end
        finish_stream(s);
        run_job(s, 200000, $sformatf("repeat distance %0d", d));
      end
      group_end("keys repeated at distance 1 to 8");

      group_begin();
      set_caps(1000, 1000);
      s.delete();
      for (int i = 0; i < 400; i++) s.push_back(mk(9, $urandom_range(50, 0)));
      finish_stream(s);
      run_job(s, 200000, "one contraction key");
      s.delete();
      for (int i = 0; i < 400; i++) s.push_back(mk($urandom_range(50, 0), 0));
      finish_stream(s);
      run_job(s, 200000, "one output row");
      group_end("one contraction key, one output row");

      group_begin();
      set_caps(1000, 1000);
      s.delete();
      for (int i = 0; i < 800; i++) s.push_back(mk($urandom_range(20, 0), (i / 64) * 2 + $urandom_range(12, 0)));
      finish_stream(s);
      release_min = 0;
      release_max = 0;
      run_job(s, 200000, "carry, early release");
      release_min = 100;
      release_max = 300;
      run_job(s, 400000, "carry, late release");
      release_min = 0;
      release_max = 40;
      group_end("carry flags and previous rows");

      // Many short windows per buffer run the epoch past its wrap. Keys
      // change between jobs so a stale entry would show as a false hit.
      group_begin();
      set_caps(1000, 1000);
      release_min = 0;
      release_max = 2;
      for (int j = 0; j < 6; j++) begin
        s.delete();
        for (int i = 0; i < 1200; i++) s.push_back(mk(j * 100 + $urandom_range(25, 0), j * 100 + $urandom_range(25, 0)));
        finish_stream(s);
        run_job(s, 200000, $sformatf("epoch wrap, job %0d", j));
      end
      s.delete();
      job_quiet = 1'b1;
      for (int i = 0; i < 40; i++) begin
        s.push_back(mk(i, i));
        finish_stream(s);
        run_job(s, 200000, $sformatf("one-nonzero job %0d", i));
        s.delete();
      end
      job_quiet   = 1'b0;
      release_max = 40;
      group_end("epoch wrap with short windows");

      group_begin();
      set_caps(1000, 1000);
      s.delete();
      for (int i = 0; i < 300; i++) s.push_back(mk($urandom_range(20, 0), $urandom_range(20, 0)));
      finish_stream(s);
      run_job(s, 200000, "before reset");
      do_reset(1'b1);
      s.delete();
      for (int i = 0; i < 300; i++) s.push_back(mk(50 + $urandom_range(20, 0), 50 + $urandom_range(20, 0)));
      finish_stream(s);
      run_job(s, 200000, "after reset, changed keys");
      group_end("generation reuse after reset");

      // Stop in mid-window, drain what already closed, flush, then a job
      // that must match the model as if nothing had run.
      group_begin();
      begin
        int unsigned t;
        set_caps(1000, 1000);
        s.delete();
        for (int i = 0; i < 400; i++) s.push_back(mk($urandom_range(20, 0), $urandom_range(20, 0)));
        finish_stream(s);
        expect_q.delete();
        model_job(s);
        @(posedge clk);
        job_start <= 1'b1;
        @(posedge clk);
        job_start <= 1'b0;
        foreach (s[i]) src_q.push_back(s[i]);
        repeat (150) @(posedge clk);
        stop <= 1'b1;
        t = 0;
        while ((consumer_busy() || win_valid || t < 30) && t < 20000) begin
          @(posedge clk);
          t++;
        end
        check(!win_valid && !consumer_busy(), "windows drained under stop");
        check(!perf_stall, "no coordinate stall counted under stop");
        flush <= 1'b1;
        @(posedge clk);
        flush <= 1'b0;
        stop  <= 1'b0;
        src_q.delete();
        @(posedge clk);
        @(posedge clk);
        check(!win_valid, "no window after flush");
        expect_q.delete();
        s.delete();
        for (int i = 0; i < 300; i++) s.push_back(mk(7 + $urandom_range(20, 0), $urandom_range(20, 0)));
        finish_stream(s);
        run_job(s, 200000, "after stop and flush");
      end
      group_end("stop and flush in mid-window");

      // Reset while the first window fills, with a job start and a
      // nonzero offered in the first cycle after reset.
      group_begin();
      begin
        int unsigned t;
        set_caps(1000, 1000);
        valid_pct = 10;
        s.delete();
        for (int i = 0; i < 400; i++) s.push_back(mk($urandom_range(20, 0), $urandom_range(20, 0)));
        finish_stream(s);
        @(posedge clk);
        job_start <= 1'b1;
        @(posedge clk);
        job_start <= 1'b0;
        foreach (s[i]) src_q.push_back(s[i]);
        repeat (60) @(posedge clk);
        check(!win_valid && !consumer_busy(), "still in the first window");
        rst_n <= 1'b0;
        @(posedge clk);
        @(posedge clk);
        check(!nz_ready && !win_valid, "no transfer during reset");
        rst_n     <= 1'b1;
        src_q.delete();
        valid_pct = 90;
        s.delete();
        for (int i = 0; i < 300; i++) s.push_back(mk(3 + $urandom_range(20, 0), 1 + $urandom_range(20, 0)));
        finish_stream(s);
        expect_q.delete();
        model_job(s);
        job_start <= 1'b1;
        foreach (s[i]) src_q.push_back(s[i]);
        @(posedge clk);
        job_start <= 1'b0;
        t = 0;
        while (!init_done && t < 10000) begin
          check(!nz_ready, "no nonzero taken before init done");
          @(posedge clk);
          t++;
        end
        check(t <= 4200, $sformatf("init done after %0d cycles", t));
        t = 0;
        while ((expect_q.size() != 0 || consumer_busy() || win_valid) && t < 200000) begin
          @(posedge clk);
          t++;
        end
        check(expect_q.size() == 0, "job after mid-traffic reset completes");
      end
      group_end("reset in mid-traffic, access right after");

      // The stall counter runs while a window is open and no nonzero waits.
      group_begin();
      begin
        int unsigned t;
        int unsigned stalls;
        set_caps(1000, 1000);
        s.delete();
        for (int i = 0; i < 100; i++) s.push_back(mk($urandom_range(20, 0), $urandom_range(20, 0)));
        finish_stream(s);
        expect_q.delete();
        model_job(s);
        @(posedge clk);
        job_start <= 1'b1;
        @(posedge clk);
        job_start <= 1'b0;
        stalls = 0;
        for (int c = 0; c < 200; c++) begin
          @(posedge clk);
          stalls += perf_stall;
        end
        check(stalls >= 195, $sformatf("%0d stall cycles of 200 with no nonzero offered", stalls));
        valid_pct = 100;
        foreach (s[i]) src_q.push_back(s[i]);
        stalls = 0;
        t = 0;
        while ((expect_q.size() != 0 || consumer_busy() || win_valid) && t < 200000) begin
          @(posedge clk);
          stalls += perf_stall;
          t++;
        end
        check(expect_q.size() == 0, "job after the idle start completes");
        check(stalls <= 5, $sformatf("%0d stall cycles in %0d with nonzeros offered", stalls, t));
        valid_pct = 90;
      end
      group_end("coordinate stall counter");
    end

    group_begin();
    check(overlap_cycles > 0, "key port reads while the other buffer fills");
    $display("     %0d cycles with key reads of one buffer and fill of the other", overlap_cycles);
    group_end("key reads during the fill of the other buffer");

    $display("tb_window: %0d checks, %0d failures", checks, failures);
    if (failures != 0) $fatal(1, "tb_window failed");
    $finish;
  end

  initial begin
    #100_000_000;
    $fatal(1, "tb_window: watchdog timeout");
  end

  /* verilator lint_on BLKSEQ */
  /* verilator lint_on MULTIDRIVENPROC */
  /* verilator lint_on WIDTHEXPAND */

endmodule
