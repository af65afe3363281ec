// =============================================================================
// tb_coord.sv : dsk_coord testbench with memory responder and model
// =============================================================================

module tb_coord;
  import dsk_pkg::*;

  // Testbench processes use blocking temporaries, and the responder queue is
  // filled and drained by two processes.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off MULTIDRIVENPROC */
  /* verilator lint_off WIDTHEXPAND */

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic             clk;
  logic             rst_n;
  dsk_job_cfg_t     cfg;
  logic             job_start;
  logic             stop;
  logic             flush;
  logic             rd_req_valid;
  logic             rd_req_ready;
  dsk_mreq_t        rd_req;
  logic             rd_rsp_valid;
  dsk_rrsp_t        rd_rsp;
  logic             nz_valid;
  logic             nz_ready;
  dsk_nz_t          nz;
  logic             err_valid;
  logic [2:0]       err_mode;
  logic [NNZ_W-1:0] err_nnz;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  dsk_coord u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_cfg         (cfg),
    .i_job_start   (job_start),
    .i_stop        (stop),
    .i_flush       (flush),
    .o_rd_req_valid(rd_req_valid),
    .i_rd_req_ready(rd_req_ready),
    .o_rd_req      (rd_req),
    .i_rd_rsp_valid(rd_rsp_valid),
    .i_rd_rsp      (rd_rsp),
    .o_nz_valid    (nz_valid),
    .i_nz_ready    (nz_ready),
    .o_nz          (nz),
    .o_err_valid   (err_valid),
    .o_err_mode    (err_mode),
    .o_err_nnz     (err_nnz)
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
      if (failures < 20) $display("FAIL: %s", what);
    end
  endtask

  task automatic group_begin();
    group_checks   = 0;
    group_failures = 0;
  endtask

  task automatic group_end(input string name);
    $display("%s %-44s %0d checks", (group_failures == 0) ? "PASS" : "FAIL", name, group_checks);
  endtask

  // ---------------------------------------------------------------------------
  // Memory: 64-byte lines, sparse
  // ---------------------------------------------------------------------------
  logic [LINE_W-1:0] mem [longint unsigned];

  function automatic void mem_write(input longint unsigned addr, input int unsigned bytes,
                                    input logic [31:0] data);
    longint unsigned line;
    int unsigned     offset;
    line   = addr >> 6;
    offset = int'(addr[5:0]);
    if (!mem.exists(line)) mem[line] = '0;
    for (int b = 0; b < bytes; b++) begin
      mem[line][8*(offset+b)+:8] = data[8*b+:8];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Responder: random acceptance, random latency, beats out of order
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned due;
    longint unsigned addr;
    logic [TAG_W-1:0] tag;
    int unsigned     beat;
    bit              last;
  } beat_t;

  beat_t           pending[$];

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
  } req_rec_t;

  req_rec_t        req_log[$];
  bit              log_reqs;
  longint unsigned cycle;
  int unsigned     lat_min;
  int unsigned     lat_max;
  int unsigned     accept_pct;
  bit              in_order;
  int unsigned     req_count;
  longint unsigned err_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // request side
  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) begin
      longint unsigned due;
      due = cycle + longint'($urandom_range(lat_max, lat_min));
      req_count++;
      if (log_reqs) req_log.push_back('{addr: rd_req.addr, len: int'(rd_req.len)});
      for (int b = 0; b <= int'(rd_req.len); b++) begin
        beat_t e;
        e.due  = in_order ? due + longint'(b) : due + longint'($urandom_range(8, 0));
        e.addr = rd_req.addr + 64 * longint'(b);
        e.tag  = rd_req.tag;
        e.beat = b;
        e.last = (b == int'(rd_req.len));
        pending.push_back(e);
      end
    end
    rd_req_ready <= ($urandom_range(99, 0) < accept_pct);
  end

  // response side, one beat per cycle
  always @(posedge clk) begin
    rd_rsp_valid <= 1'b0;
    rd_rsp       <= 'x;
    if (!rst_n) pending.delete();
    if (rst_n && pending.size() != 0) begin
      int pick;
      int ready_count;
      pick        = -1;
      ready_count = 0;
      for (int i = 0; i < pending.size(); i++) begin
        if (pending[i].due <= cycle) begin
          ready_count++;
          if (pick < 0 || (!in_order && $urandom_range(ready_count - 1, 0) == 0)) pick = i;
          if (in_order) break;
        end
      end
      if (pick >= 0) begin
        longint unsigned line;
        line              = pending[pick].addr >> 6;
        rd_rsp_valid     <= 1'b1;
        rd_rsp.tag       <= pending[pick].tag;
        rd_rsp.beat      <= LEN_W'(pending[pick].beat);
        rd_rsp.last      <= pending[pick].last;
        rd_rsp.err       <= (pending[pick].addr == err_addr);
        rd_rsp.data      <= mem.exists(line) ? mem[line] : {16{32'hDEAD_BEEF}};
        pending.delete(pick);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Nonzero sink and model comparison
  // ---------------------------------------------------------------------------
  dsk_nz_t         expect_q[$];
  int unsigned     ready_pct;
  int unsigned     got_count;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  int unsigned     err_seen;
  logic [2:0]      err_seen_mode;
  logic [NNZ_W-1:0] err_seen_nnz;
  int unsigned     req_after_err;

  always @(posedge clk) begin
    if (rst_n && nz_valid && nz_ready) begin
      if (got_count == 0) first_cycle = cycle;
      last_cycle = cycle;
      got_count++;
      if (expect_q.size() == 0) begin
        check(1'b0, $sformatf("unexpected nonzero seq %0d", nz.seq));
      end else begin
        dsk_nz_t e;
        e = expect_q.pop_front();
        check(nz == e, $sformatf("nonzero %0d: got c=%h o=%h v=%h s=%0d l=%0d, expected c=%h o=%h v=%h s=%0d l=%0d",
                                 e.seq, nz.ckey, nz.okey, nz.value, nz.seq, nz.last,
                                 e.ckey, e.okey, e.value, e.seq, e.last));
      end
    end
    if (rst_n && err_valid) begin
      err_seen++;
      err_seen_mode = err_mode;
      err_seen_nnz  = err_nnz;
    end
    if (rst_n && err_seen != 0 && rd_req_valid && rd_req_ready) begin
      req_after_err++;
    end
    nz_ready <= ($urandom_range(99, 0) < ready_pct);
  end

  // ---------------------------------------------------------------------------
  // Job generation and model
  // ---------------------------------------------------------------------------
  longint unsigned next_base;

  bit              cross_all;
  longint unsigned cross_hi;

  function automatic longint unsigned alloc(input longint unsigned bytes);
    longint unsigned base;
    if (cross_all) begin
      cross_hi++;
      return (cross_hi << 32) | 64'hFFFF_FE00;
    end
    base      = next_base;
    next_base = next_base + ((bytes + 64 + 63) & ~64'd63) + 64 * longint'($urandom_range(70, 0));
    return base;
  endfunction

  // Extents: the bits of each key are split among its modes so that the
  // product stays below 2^48.
  task automatic make_job(input int order, input logic [5:0] cmask, input int unsigned nnz,
                          input int fmt, input int bad_mode, input int unsigned bad_nnz);
    int              cset_size;
    int              fset_size;
    int unsigned     ext[6];
    longint unsigned place[6];
    longint unsigned idx_val[6];
    int              bytes_log2;
    logic [31:0]     value;

    cset_size = $countones(cmask);
    fset_size = order - cset_size;
    cfg       = '0;
    cfg.order = 3'(order);
    cfg.cmask = cmask;
    cfg.fmt   = dsk_fmt_e'(fmt);
    cfg.nnz   = nnz;
    cfg.k     = 10'd16;
    bytes_log2 = (fmt == 0) ? 2 : ((fmt <= 2) ? 1 : 0);
    cfg.val_bytes_log2 = 2'(bytes_log2);

    for (int m = 0; m < 6; m++) begin
      int share;
      int bits;
      ext[m] = 0;
      if (m < order) begin
        share = cmask[m] ? (47 / cset_size) : ((fset_size != 0) ? 47 / fset_size : 0);
        if (share > 32) begin
          ext[m] = ($urandom_range(3, 0) == 0) ? 32'hFFFF_FFFF : $urandom_range(32'hFFFF_FFFF, 32'h8000_0000);
        end else begin
          bits   = $urandom_range(share, (share > 4) ? share - 3 : 1);
          ext[m] = $urandom_range((1 << bits) - 1, (bits > 1) ? (1 << (bits - 1)) : 1);
        end
      end
      cfg.extent[m] = ext[m];
    end

    // places: lowest mode of a set is most significant
    for (int m = 0; m < 6; m++) begin
      place[m] = 0;
      if (m < order) begin
        place[m] = 1;
        for (int j = m + 1; j < order; j++) begin
          if (cmask[j] == cmask[m]) place[m] = place[m] * longint'(ext[j]);
        end
      end
      cfg.place[m] = KEY_W'(place[m]);
    end

    for (int m = 0; m < 6; m++) begin
      cfg.idx_base[m] = (m < order) ? alloc(longint'(nnz) * 4) : 64'h0;
    end
    cfg.val_base = alloc(longint'(nnz) << bytes_log2);

    expect_q.delete();
    for (int unsigned n = 0; n < nnz; n++) begin
      dsk_nz_t e;
      longint unsigned ck;
      longint unsigned ok;
      ck = 0;
      ok = 0;
      for (int m = 0; m < order; m++) begin
        idx_val[m] = longint'($urandom_range(ext[m] - 1, 0));
        if (n < 4) idx_val[m] = (n[0]) ? longint'(ext[m] - 1) : 0;
        if (m == bad_mode && n == bad_nnz) begin
          // even modes take the extent itself, odd modes a little above
          idx_val[m] = longint'(ext[m]) + ((m % 2 == 0) ? 0 : longint'($urandom_range(3, 1)));
          if (idx_val[m] > 64'hFFFF_FFFF) idx_val[m] = 64'hFFFF_FFFF;
        end
        mem_write(cfg.idx_base[m] + 4 * longint'(n), 4, idx_val[m][31:0]);
        if (cmask[m]) ck = ck + idx_val[m] * place[m];
        else ok = ok + idx_val[m] * place[m];
      end
      value = $urandom();
      value = (bytes_log2 == 2) ? value : ((bytes_log2 == 1) ? {16'h0, value[15:0]} : {24'h0, value[7:0]});
      mem_write(cfg.val_base + (longint'(n) << bytes_log2), 1 << bytes_log2, value);
      e.ckey  = KEY_W'(ck);
      e.okey  = KEY_W'(ok);
      e.value = value;
      e.seq   = n;
      e.last  = (n == nnz - 1);
      if (bad_mode < 0 || n < bad_nnz) expect_q.push_back(e);
    end
  endtask

  task automatic start_job();
    got_count     = 0;
    err_seen      = 0;
    req_after_err = 0;
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
  endtask

  task automatic wait_done(input int unsigned timeout);
    int unsigned t;
    t = 0;
    while (expect_q.size() != 0 && t < timeout) begin
      @(posedge clk);
      t++;
    end
    check(expect_q.size() == 0, $sformatf("timeout with %0d nonzeros missing", expect_q.size()));
    repeat (20) @(posedge clk);
  endtask

  task automatic wait_error(input int unsigned timeout);
    int unsigned t;
    t = 0;
    while (err_seen == 0 && t < timeout) begin
      @(posedge clk);
      t++;
    end
    check(err_seen != 0, "timeout waiting for the index error");
  endtask

  task automatic drain_responder();
    while (pending.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic do_flush();
    @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    @(posedge clk);
  endtask

  // A job whose count is too large to model in full: the first requests of
  // every array are checked, then the job is stopped and flushed.
  task automatic big_count_case(input int unsigned nnz_value, input int fmt);
    longint unsigned base[3];
    longint unsigned array_bytes[3];
    int unsigned     seen[3];
    int              bytes_log2;
    int unsigned     req_mark;

    bytes_log2         = (fmt == 0) ? 2 : ((fmt <= 2) ? 1 : 0);
    cfg                = '0;
    cfg.order          = 3'd2;
    cfg.cmask          = 6'b000001;
    cfg.fmt            = dsk_fmt_e'(fmt);
    cfg.nnz            = nnz_value;
    cfg.k              = 10'd16;
    cfg.val_bytes_log2 = 2'(bytes_log2);
    cfg.extent[0]      = 32'hFFFF_FFFF;
    cfg.extent[1]      = 32'hFFFF_FFFF;
    cfg.place[0]       = KEY_W'(1);
    cfg.place[1]       = KEY_W'(1);
    for (int a = 0; a < 3; a++) begin
      base[a]        = 64'h0000_0100_0000_0000 * longint'(a + 1) + 64'h1000 * longint'(fmt);
      array_bytes[a] = longint'(nnz_value) << ((a == 2) ? bytes_log2 : 2);
      seen[a]        = 0;
    end
    cfg.idx_base[0] = base[0];
    cfg.idx_base[1] = base[1];
    cfg.val_base    = base[2];

    // nothing is taken at the output, so the read-ahead fills and stops
    ready_pct = 0;
    req_log.delete();
    log_reqs = 1'b1;
    expect_q.delete();
    start_job();
    repeat (3000) @(posedge clk);
    log_reqs = 1'b0;

    foreach (req_log[r]) begin
      int owner;
      owner = -1;
      for (int a = 0; a < 3; a++) begin
        if (req_log[r].addr >= base[a] && req_log[r].addr < base[a] + array_bytes[a]) owner = a;
      end
      check(owner >= 0, $sformatf("count %h: request at %h outside every array", nnz_value,
                                  req_log[r].addr));
      if (owner >= 0) begin
        longint unsigned want_addr;
        longint unsigned beats_left;
        int unsigned     want_len;
        want_addr  = base[owner] + 64 * 8 * longint'(seen[owner]);
        beats_left = (array_bytes[owner] + 63) / 64 - 8 * longint'(seen[owner]);
        want_len   = (beats_left >= 8) ? 7 : int'(beats_left) - 1;
        check(req_log[r].addr == want_addr,
              $sformatf("count %h array %0d request %0d: address %h, expected %h", nnz_value,
                        owner, seen[owner], req_log[r].addr, want_addr));
        check(req_log[r].len == want_len,
              $sformatf("count %h array %0d request %0d: length %0d, expected %0d", nnz_value,
                        owner, seen[owner], req_log[r].len, want_len));
        seen[owner]++;
      end
    end
    for (int a = 0; a < 3; a++) begin
      check(seen[a] >= 2, $sformatf("count %h array %0d: %0d requests, expected at least 2",
                                    nnz_value, a, seen[a]));
    end

    stop <= 1'b1;
    repeat (3) @(posedge clk);
    req_mark = req_count;
    repeat (200) @(posedge clk);
    check(req_count == req_mark, $sformatf("count %h: %0d requests after stop", nnz_value,
                                           req_count - req_mark));
    drain_responder();
    stop <= 1'b0;
    do_flush();
    check(!nz_valid && !rd_req_valid, $sformatf("count %h: idle after flush", nnz_value));
    ready_pct = 80;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  int unsigned jobs;

  initial begin
    rst_n      = 1'b0;
    job_start  = 1'b0;
    stop       = 1'b0;
    flush      = 1'b0;
    cfg        = '0;
    lat_min    = 5;
    lat_max    = 120;
    accept_pct = 70;
    ready_pct  = 80;
    in_order   = 1'b0;
    err_addr   = '1;
    cross_all  = 1'b0;
    log_reqs   = 1'b0;
    next_base  = 64'h0000_0001_0000_0F00;
    checks     = 0;
    failures   = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // every order and every contraction set of one to three modes
    group_begin();
    jobs = 0;
    for (int order = 2; order <= 6; order++) begin
      for (int mask = 1; mask < (1 << order); mask++) begin
        if ($countones(mask) > 3) continue;
        make_job(order, 6'(mask), $urandom_range(260, 40), jobs % 6, -1, 0);
        start_job();
        wait_done(100000);
        check(err_seen == 0, "no error expected");
        jobs++;
      end
    end
    group_end($sformatf("orders 2-6, %0d contraction sets", jobs));

    // each format with a larger job and extents past 2^32 in product
    group_begin();
    for (int fmt = 0; fmt < 6; fmt++) begin
      make_job(4, 6'b0101, 700, fmt, -1, 0);
      check((longint'(cfg.extent[0]) * longint'(cfg.extent[2])) > 64'hFFFF_FFFF,
            "contraction extent product above 2^32");
      start_job();
      wait_done(100000);
    end
    group_end("every value format, products past 2^32");

    // arrays across a 4 GiB boundary, in the first request and in mid-array
    group_begin();
    next_base = 64'h0000_0002_FFFF_FE00;
    make_job(3, 6'b100 & 6'b111, 900, 0, -1, 0);
    check(cfg.idx_base[0] == 64'h0000_0002_FFFF_FE00, "first array starts 512 bytes below 2^33");
    start_job();
    wait_done(100000);
    next_base = 64'h0000_0004_FFFF_F040;
    make_job(6, 6'b010010, 2000, 5, -1, 0);
    start_job();
    wait_done(100000);
    cross_all = 1'b1;
    cross_hi  = 64'h10;
    make_job(5, 6'b00011, 700, 1, -1, 0);
    start_job();
    wait_done(100000);
    cross_all = 1'b0;
    next_base = 64'h0000_0001_0000_0F00;
    group_end("arrays across a 4 GiB boundary");

    // out-of-range index in each mode
    group_begin();
    for (int m = 0; m < 6; m++) begin
      int unsigned bad;
      bad = $urandom_range(150, 1);
      make_job(6, 6'b100010, 300, m % 6, m, bad);
      start_job();
      // The index is caught when its beat arrives, so delivery may stop
      // anywhere before the bad nonzero. Every nonzero delivered is checked
      // in order against the expected queue.
      wait_error(100000);
      repeat (300) @(posedge clk);
      check(err_seen == 1, $sformatf("mode %0d: one error pulse (saw %0d)", m, err_seen));
      check(err_seen_mode == 3'(m), $sformatf("mode %0d: error mode %0d", m, err_seen_mode));
      check(err_seen_nnz == bad, $sformatf("mode %0d: error nonzero %0d, expected %0d", m, err_seen_nnz, bad));
      check(got_count <= bad, $sformatf("mode %0d: %0d delivered, beyond the error at %0d", m, got_count, bad));
      check(req_after_err <= 1, $sformatf("mode %0d: %0d requests after the error", m, req_after_err));
      drain_responder();
      do_flush();
    end
    group_end("out-of-range index in each mode");

    // stop with read-ahead in flight, flush, then a clean job
    group_begin();
    begin
      int unsigned req_mark;
      make_job(5, 6'b00110, 3000, 1, -1, 0);
      start_job();
      repeat (400) @(posedge clk);
      stop <= 1'b1;
      @(posedge clk);
      req_mark = req_count;
      repeat (2) @(posedge clk);
      req_mark = req_count;
      repeat (300) @(posedge clk);
      check(req_count == req_mark, $sformatf("requests after stop: %0d", req_count - req_mark));
      drain_responder();
      stop <= 1'b0;
      do_flush();
      check(!nz_valid, "no nonzero after flush");
      make_job(3, 6'b001, 500, 5, -1, 0);
      start_job();
      wait_done(100000);
    end
    group_end("stop, flush and the next job");

    // read error on one value beat: delivery stops before it, no INDEX
    group_begin();
    begin
      make_job(3, 6'b010, 1000, 0, -1, 0);
      err_addr = cfg.val_base + 5 * 64;
      expect_q = expect_q[0:79];
      start_job();
      wait_done(100000);
      repeat (400) @(posedge clk);
      check(got_count == 80, $sformatf("%0d nonzeros before the failed beat, expected 80", got_count));
      check(err_seen == 0, "no index error on a read error");
      stop <= 1'b1;
      drain_responder();
      stop <= 1'b0;
      err_addr = '1;
      do_flush();
      make_job(2, 6'b01, 300, 3, -1, 0);
      start_job();
      wait_done(100000);
    end
    group_end("read error on a beat");

    // Reset in mid-traffic with the memory reset too, and a job started
    // in the first cycle after reset.
    group_begin();
    begin
      make_job(4, 6'b0011, 3000, 2, -1, 0);
      start_job();
      repeat (500) @(posedge clk);
      check(got_count != 0 && expect_q.size() != 0, "reset lands in mid-job");
      rst_n <= 1'b0;
      @(posedge clk);
      @(posedge clk);
      check(!rd_req_valid && !nz_valid && !err_valid, "outputs low during reset");
      make_job(5, 6'b10100, 400, 4, -1, 0);
      got_count = 0;
      rst_n     <= 1'b1;
      job_start <= 1'b1;
      @(posedge clk);
      job_start <= 1'b0;
      wait_done(100000);
      check(err_seen == 0, "no error after reset");
    end
    group_end("reset in mid-traffic, job right after");

    // Counts of 2^30 and more: the first requests of every array are full
    // eight-beat bursts at consecutive addresses, then stop and flush.
    group_begin();
    big_count_case(32'h4000_0000, 0);
    big_count_case(32'h4000_0003, 2);
    big_count_case(32'hC000_0001, 5);
    make_job(4, 6'b1001, 600, 3, -1, 0);
    start_job();
    wait_done(100000);
    check(err_seen == 0, "no error in the job after the large counts");
    group_end("counts of 2^30 and more, stop and flush");

    // The largest count, 2^32 - 1, in FP32 and INT8.
    group_begin();
    big_count_case(32'hFFFF_FFFF, 0);
    big_count_case(32'hFFFF_FFFF, 5);
    make_job(3, 6'b011, 400, 0, -1, 0);
    start_job();
    wait_done(100000);
    group_end("count 2^32 - 1, stop and flush");

    // rate at 200-cycle latency and 64 bytes per cycle
    group_begin();
    begin
      real rate;
      lat_min    = 200;
      lat_max    = 200;
      accept_pct = 100;
      ready_pct  = 100;
      in_order   = 1'b1;
      repeat (5) @(posedge clk);
      make_job(6, 6'b000111, 20000, 0, -1, 0);
      start_job();
      wait_done(200000);
      rate = real'(got_count - 1) / real'(last_cycle - first_cycle);
      $display("     rate %0.4f nonzeros per cycle over %0d nonzeros, first after %0d cycles",
               rate, got_count, first_cycle);
      check(rate >= 0.999, $sformatf("sustained rate %0.4f below one per cycle", rate));
    end
    group_end("rate, order 6 FP32, 200-cycle memory");

    $display("tb_coord: %0d checks, %0d failures", checks, failures);
    if (failures != 0) $fatal(1, "tb_coord failed");
    $finish;
  end

  initial begin
    #20_000_000;
    $fatal(1, "tb_coord: watchdog timeout");
  end

  /* verilator lint_on BLKSEQ */
  /* verilator lint_on MULTIDRIVENPROC */
  /* verilator lint_on WIDTHEXPAND */

endmodule
