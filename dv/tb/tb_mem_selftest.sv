// =============================================================================
// tb_mem_selftest.sv : random traffic self-test of the memory model
// =============================================================================

// Testbench state starts at its declared value and clocked monitors update
// it with blocking assignments, so both style warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_mem_selftest;
  import tb_pkg::*;

  typedef logic [57:0] line_addr_t;
  typedef logic [511:0] line_t;

  typedef struct packed {
    logic        active;
    logic        issued;
    logic [63:0] addr;
    logic [8:0]  beats;
    logic [8:0]  got;
    logic [1:0]  resp;
    logic [63:0] issue_cycle;
    logic [63:0] seq;
  } rd_track_t;

  typedef struct packed {
    logic [5:0]  id;
    logic [63:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
  } addr_item_t;

  typedef struct packed {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
    logic [31:0]  burst;
  } w_item_t;

  typedef struct packed {
    logic [5:0]  id;
    logic [1:0]  resp;
    logic [63:0] addr;
    logic [8:0]  beats;
  } b_item_t;

  typedef struct packed {
    logic [63:0] lo;
    logic [63:0] hi;
    logic [1:0]  resp;
  } range_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and AXI signals
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic         awvalid;
  logic         awvalid_r = 1'b0;
  logic         awready;
  logic [  5:0] awid = '0;
  logic [ 63:0] awaddr = '0;
  logic [  7:0] awlen = '0;
  logic [  2:0] awsize = '0;
  logic [  1:0] awburst = '0;
  logic         wvalid;
  logic         wvalid_r = 1'b0;
  logic         wready;
  logic [511:0] wdata = '0;
  logic [ 63:0] wstrb = '0;
  logic         wlast = 1'b0;
  logic         bvalid;
  logic         bready;
  logic [  5:0] bid;
  logic [  1:0] bresp;
  logic         arvalid;
  logic         arvalid_r = 1'b0;
  logic         arready;
  logic [  5:0] arid = '0;
  logic [ 63:0] araddr = '0;
  logic [  7:0] arlen = '0;
  logic [  2:0] arsize = '0;
  logic [  1:0] arburst = '0;
  logic         rvalid;
  logic         rready;
  logic [  5:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;

  bit           valid_in_reset = 1'b0;
  logic         rready_gap = 1'b0;

  // Master outputs drop in reset, except when a test forces ARVALID there
  assign arvalid = rst_n ? arvalid_r : valid_in_reset;
  assign awvalid = rst_n & awvalid_r;
  assign wvalid  = rst_n & wvalid_r;
  assign rready  = rst_n & !rready_gap;
  assign bready  = rst_n;

  tb_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .o_rvalid (rvalid),
      .i_rready (rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast)
  );

  tb_axi_check u_check (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .i_awready(awready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_wvalid (wvalid),
      .i_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .i_bvalid (bvalid),
      .i_bready (bready),
      .i_bid    (bid),
      .i_bresp  (bresp),
      .i_arvalid(arvalid),
      .i_arready(arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .i_rvalid (rvalid),
      .i_rready (rready),
      .i_rid    (rid),
      .i_rdata  (rdata),
      .i_rresp  (rresp),
      .i_rlast  (rlast)
  );

  // ---------------------------------------------------------------------------
  // Check accounting
  // ---------------------------------------------------------------------------
  int unsigned checks = 0;
  int unsigned group_fails = 0;

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      group_fails++;
      tb_fail(message);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic settings and expectations
  // ---------------------------------------------------------------------------
  bit                     traffic = 1'b0;
  bit                     negative = 1'b0;
  bit                     w_before_aw = 1'b1;
  int unsigned            max_reads = 1;
  int unsigned            max_writes = 4;
  int unsigned            reads_left = 0;
  int unsigned            writes_left = 0;
  int unsigned            max_beats = 16;
  logic            [63:0] region_base = 64'h0001_0000;
  int unsigned            region_lines = 256;
  int unsigned            cfg_lat_min = 1;
  int unsigned            cfg_lat_max = 1;
  range_t                 exp_rd_err                  [          $];
  range_t                 exp_wr_err                  [          $];

  // Reference image and line locks
  line_t                  ref_mem                     [line_addr_t];
  int unsigned            rd_lock                     [line_addr_t];
  int unsigned            wr_lock                     [line_addr_t];

  // Outstanding transactions
  rd_track_t              rd_track                    [         64];
  int unsigned            reads_open = 0;
  int unsigned            writes_open = 0;
  longint unsigned        rd_seq = 0;
  addr_item_t             aw_pend                     [          $];
  w_item_t                w_pend                      [          $];
  line_t                  negative_data               [          $];
  b_item_t                b_expect                    [          $];
  addr_item_t             ar_force                    [          $];
  int unsigned            aw_sent = 0;
  int unsigned            w_bursts = 0;
  bit                     drop_ar_once = 1'b0;
  bit                     rready_gap_once = 1'b0;

  // Measurements
  longint unsigned        cycle = 0;
  longint unsigned        lat_seen_min = '1;
  longint unsigned        lat_seen_max = 0;
  int unsigned            out_of_order = 0;
  int unsigned            interleaved = 0;
  int unsigned            rd_done = 0;
  int unsigned            wr_done = 0;
  int unsigned            rd_err_seen = 0;
  int unsigned            wr_err_seen = 0;
  int unsigned            ar_wait_cycles = 0;
  int unsigned            ar_valid_cycles = 0;
  int unsigned            w_wait_cycles = 0;
  int unsigned            w_valid_cycles = 0;
  logic            [ 5:0] last_rid = '0;

  // ---------------------------------------------------------------------------
  // Checking functions
  // ---------------------------------------------------------------------------
  function automatic line_t ref_line(input logic [63:0] addr);
    return ref_mem.exists(addr[63:6]) ? ref_mem[addr[63:6]] : '0;
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int i = 0; i < 16; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [1:0] expected_resp(ref range_t ranges[$], input logic [63:0] addr,
                                               input int unsigned beats);
    foreach (ranges[i]) begin
      if (addr < ranges[i].hi && addr + 64'(beats) * 64 > ranges[i].lo) return ranges[i].resp;
    end
    return RESP_OKAY;
  endfunction

  function automatic bit lines_free(input logic [63:0] addr, input int unsigned beats,
                                    input bit for_write);
    for (int unsigned i = 0; i < beats; i++) begin
      line_addr_t line = addr[63:6] + 58'(i);
      if (wr_lock.exists(line) && wr_lock[line] != 0) return 1'b0;
      if (for_write && rd_lock.exists(line) && rd_lock[line] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void lock_lines(input logic [63:0] addr, input int unsigned beats,
                                     input bit for_write, input bit release_lines);
    for (int unsigned i = 0; i < beats; i++) begin
      line_addr_t line = addr[63:6] + 58'(i);
      if (for_write) begin
        if (!wr_lock.exists(line)) wr_lock[line] = 0;
        wr_lock[line] = release_lines ? wr_lock[line] - 1 : wr_lock[line] + 1;
      end else begin
        if (!rd_lock.exists(line)) rd_lock[line] = 0;
        rd_lock[line] = release_lines ? rd_lock[line] - 1 : rd_lock[line] + 1;
      end
    end
  endfunction

  // Random burst inside the region that does not cross 4 KiB
  function automatic void random_burst(output logic [63:0] addr, output int unsigned beats);
    int unsigned line;
    int unsigned room;
    beats = rand_range(1, max_beats);
    if (beats > region_lines) beats = region_lines;
    line = rand_range(0, region_lines - beats);
    addr = region_base + 64'(line) * 64;
    room = (4096 - int'(addr[11:0])) / 64;
    if (beats > room) beats = room;
  endfunction

  function automatic void clear_master();
    foreach (rd_track[i]) rd_track[i] = '0;
    reads_open  = 0;
    writes_open = 0;
    aw_pend.delete();
    w_pend.delete();
    b_expect.delete();
    ar_force.delete();
    rd_lock.delete();
    wr_lock.delete();
    aw_sent  = 0;
    w_bursts = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Response handling
  // ---------------------------------------------------------------------------
  function automatic void take_read_beat();
    rd_track_t              t;
    longint unsigned        latency;
    logic            [63:0] addr;
    t = rd_track[rid];
    if (negative) begin
      negative_data.push_back(rdata);
      return;
    end
    check(t.active && t.issued, $sformatf("R beat for ID %0d with no read issued", rid));
    if (!(t.active && t.issued)) return;
    if (t.got == 0) begin
      latency = cycle - t.issue_cycle;
      if (latency < lat_seen_min) lat_seen_min = latency;
      if (latency > lat_seen_max) lat_seen_max = latency;
      check(latency >= longint'(cfg_lat_min), $sformatf(
            "first beat %0d cycles after AR, minimum %0d", latency, cfg_lat_min));
    end
    if (rid != last_rid && rd_track[last_rid].active && rd_track[last_rid].got != 0) interleaved++;
    last_rid = rid;
    addr = t.addr + 64'(t.got) * 64;
    check(rresp == t.resp, $sformatf("read %h response %0d, expected %0d", addr, rresp, t.resp));
    if (t.resp == RESP_OKAY)
      check(rdata == ref_line(addr), $sformatf("read data mismatch at %h", addr));
    check(rlast == (t.got + 9'd1 == t.beats), $sformatf("RLAST wrong at %h", addr));
    t.got = t.got + 9'd1;
    if (t.got == t.beats) begin
      foreach (rd_track[i]) if (rd_track[i].active && rd_track[i].seq < t.seq) out_of_order++;
      if (t.resp != RESP_OKAY) rd_err_seen++;
      lock_lines(t.addr, 32'(t.beats), 1'b0, 1'b1);
      t.active = 1'b0;
      reads_open--;
      rd_done++;
    end
    rd_track[rid] = t;
  endfunction

  function automatic void take_write_response();
    int index = -1;
    if (negative) return;
    foreach (b_expect[i]) begin
      if (index < 0 && b_expect[i].id == bid) index = i;
    end
    check(index >= 0, $sformatf("B for ID %0d with no write issued", bid));
    if (index < 0) return;
    check(bresp == b_expect[index].resp, $sformatf(
          "write %h response %0d, expected %0d", b_expect[index].addr, bresp, b_expect[index].resp
          ));
    if (b_expect[index].resp != RESP_OKAY) wr_err_seen++;
    lock_lines(b_expect[index].addr, 32'(b_expect[index].beats), 1'b1, 1'b1);
    b_expect.delete(index);
    writes_open--;
    wr_done++;
  endfunction

  // ---------------------------------------------------------------------------
  // Request generation
  // ---------------------------------------------------------------------------
  function automatic bit new_read(output addr_item_t item);
    logic        [63:0] addr;
    int unsigned        beats;
    int                 id;
    int                 start;
    id    = -1;
    start = $urandom % 64;
    for (int i = 0; i < 64; i++) begin
      if (id < 0 && !rd_track[(start+i)%64].active) id = (start + i) % 64;
    end
    if (id < 0) return 1'b0;
    for (int attempt = 0; attempt < 8; attempt++) begin
      random_burst(addr, beats);
      if (lines_free(addr, beats, 1'b0)) begin
        lock_lines(addr, beats, 1'b0, 1'b0);
        rd_track[id] = '0;
        rd_track[id].active = 1'b1;
        rd_track[id].addr = addr;
        rd_track[id].beats = 9'(beats);
        rd_track[id].resp = expected_resp(exp_rd_err, addr, beats);
        rd_track[id].seq = rd_seq++;
        item.id    = 6'(id);
        item.addr  = addr;
        item.len   = 8'(beats - 1);
        item.size  = SIZE_LINE;
        item.burst = BURST_INCR;
        reads_open++;
        reads_left--;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void new_write();
    logic        [63:0] addr;
    int unsigned        beats;
    addr_item_t         item;
    w_item_t            beat;
    b_item_t            response;
    line_t              line;
    for (int attempt = 0; attempt < 8; attempt++) begin
      random_burst(addr, beats);
      if (lines_free(addr, beats, 1'b1)) begin
        lock_lines(addr, beats, 1'b1, 1'b0);
        item.id        = 6'($urandom % 64);
        item.addr      = addr;
        item.len       = 8'(beats - 1);
        item.size      = SIZE_LINE;
        item.burst     = BURST_INCR;
        response.id    = item.id;
        response.addr  = addr;
        response.beats = 9'(beats);
        response.resp  = expected_resp(exp_wr_err, addr, beats);
        for (int unsigned b = 0; b < beats; b++) begin
          beat.data  = random_line();
          beat.strb  = chance(60) ? '1 : (chance(70) ? {$urandom, $urandom} : '0);
          beat.last  = (b == beats - 1);
          beat.burst = w_bursts;
          w_pend.push_back(beat);
          if (response.resp == RESP_OKAY) begin
            line = ref_line(addr + 64'(b) * 64);
            for (int k = 0; k < 64; k++) if (beat.strb[k]) line[8*k+:8] = beat.data[8*k+:8];
            ref_mem[addr[63:6]+58'(b)] = line;
          end
        end
        w_bursts++;
        aw_pend.push_back(item);
        b_expect.push_back(response);
        writes_open++;
        writes_left--;
        return;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Master
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    addr_item_t item;
    w_item_t    beat;
    cycle++;
    if (!rst_n) begin
      arvalid_r <= 1'b0;
      awvalid_r <= 1'b0;
      wvalid_r  <= 1'b0;
      clear_master();
    end else begin
      rready_gap <= rready_gap_once;
      rready_gap_once = 1'b0;

      if (rvalid && rready) take_read_beat();
      if (bvalid && bready) take_write_response();

      // Read address
      if (arvalid) begin
        ar_valid_cycles++;
        if (!arready) ar_wait_cycles++;
      end
      if (arvalid && arready && !negative) begin
        rd_track[arid].issued = 1'b1;
        rd_track[arid].issue_cycle = cycle;
      end
      if (!arvalid || arready || drop_ar_once) begin
        arvalid_r <= 1'b0;
        if (drop_ar_once && arvalid) begin
          drop_ar_once = 1'b0;
        end else if (ar_force.size() > 0) begin
          item = ar_force.pop_front();
          arvalid_r <= 1'b1;
          {arid, araddr, arlen, arsize, arburst} <= item;
        end else if (traffic && reads_left > 0 && reads_open < max_reads && new_read(item)) begin
          arvalid_r <= 1'b1;
          {arid, araddr, arlen, arsize, arburst} <= item;
        end
      end

      // Write address and data
      if (traffic && writes_left > 0 && writes_open < max_writes && chance(40)) new_write();
      if (awvalid && awready) aw_sent++;
      if (!awvalid || awready) begin
        awvalid_r <= 1'b0;
        if (aw_pend.size() > 0) begin
          item = aw_pend.pop_front();
          awvalid_r <= 1'b1;
          {awid, awaddr, awlen, awsize, awburst} <= item;
        end
      end
      if (wvalid) begin
        w_valid_cycles++;
        if (!wready) w_wait_cycles++;
      end
      if (!wvalid || wready) begin
        wvalid_r <= 1'b0;
        if (w_pend.size() > 0 && (w_before_aw || w_pend[0].burst < aw_sent)) begin
          beat = w_pend.pop_front();
          wvalid_r <= 1'b1;
          wdata <= beat.data;
          wstrb <= beat.strb;
          wlast <= beat.last;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase tasks
  // ---------------------------------------------------------------------------
  task automatic configure(input int unsigned lat_lo, input int unsigned lat_hi,
                           input int unsigned bp, input bit out_of_order_en);
    check(u_mem.configure(lat_lo, lat_hi, 1, bp, out_of_order_en), "memory settings refused");
    cfg_lat_min = lat_lo;
    cfg_lat_max = lat_hi;
  endtask

  task automatic run_traffic(input int unsigned reads, input int unsigned writes,
                             input int unsigned read_depth, input int unsigned write_depth);
    longint unsigned start = cycle;
    reads_left  = reads;
    writes_left = writes;
    max_reads   = read_depth;
    max_writes  = write_depth;
    traffic     = 1'b1;
    while (reads_left > 0 || writes_left > 0 || reads_open > 0 || writes_open > 0) begin
      @(posedge clk);
      if (cycle - start > 400_000) begin
        tb_fail($sformatf("traffic stalled: %0d reads and %0d writes open", reads_open, writes_open
                ));
        break;
      end
    end
    traffic = 1'b0;
    repeat (4) @(posedge clk);
  endtask

  task automatic fill_region(input logic [63:0] base, input int unsigned lines);
    line_t value;
    for (int unsigned i = 0; i < lines; i++) begin
      value = random_line();
      u_mem.poke(base + 64'(i) * 64, value);
      ref_mem[base[63:6]+58'(i)] = value;
    end
  endtask

  task automatic group(input string name, input int unsigned first_check);
    $display("GROUP %-28s %0d checks %s", name, checks - first_check,
             (group_fails == 0) ? "pass" : "FAIL");
    group_fails = 0;
  endtask

  task automatic expect_violation(input string name, input string keyword,
                                  input int unsigned prior);
    repeat (80) @(posedge clk);
    check(u_check.violations > prior, $sformatf("checker missed %s", name));
    check(u_check.logged(keyword, prior), $sformatf(
          "checker message for %s lacks '%s'", name, keyword));
    if (u_check.violations > prior)
      $display(
          "  %s caught (%0d messages): %s", name, u_check.violations - prior, u_check.last_violation
      );
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  initial begin
    string       dir;
    string       path;
    string       text;
    int          fd;
    int          loaded;
    int unsigned first;
    int unsigned prior;
    line_t       value  [3];

    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // mem.hex load and dump
    first = checks;
    path  = {dir, "/selftest_mem.hex"};
    fd    = $fopen(path, "w");
    check(fd != 0, "cannot write the load file");
    for (int i = 0; i < 3; i++) begin
      value[i] = random_line();
      $fdisplay(fd, "%h %h", 64'h0000_1234_5678_0000 + 64'(i) * 128, value[i]);
    end
    $fclose(fd);
    loaded = u_mem.load(path);
    check(loaded == 3, $sformatf("load returned %0d lines", loaded));
    for (int i = 0; i < 3; i++)
    check(u_mem.peek(64'h0000_1234_5678_0000 + 64'(i) * 128) == value[i], "loaded line differs");
    check(u_mem.peek(64'h0000_1234_5678_0040) == '0, "unlisted line not zero");
    path = {dir, "/selftest_dump.hex"};
    check(u_mem.dump(64'h0000_1234_5678_0010, 64'h131, path), "dump failed");
    fd = $fopen(path, "r");
    for (int i = 0; i < 6; i++) begin
      logic  [63:0] addr;
      line_t        data;
      text = "";
      check($fgets(text, fd) != 0, "dump file short");
      check($sscanf(text, "%h %h", addr, data) == 2, "dump line unreadable");
      check(addr == 64'h0000_1234_5678_0000 + 64'(i) * 64, $sformatf("dump line %0d address", i));
      check(data == ((i % 2 == 0) ? value[i/2] : '0), $sformatf("dump line %0d data", i));
    end
    check($fgets(text, fd) == 0, "dump file long");
    $fclose(fd);
    group("load and dump", first);

    fill_region(64'h0001_0000, 1024);

    // Fixed latency, one read at a time
    first = checks;
    configure(12, 12, 0, 0);
    max_beats = 8;
    run_traffic(40, 0, 1, 0);
    check(lat_seen_min == 12 && lat_seen_max == 12, $sformatf(
          "fixed latency 12 seen as %0d to %0d", lat_seen_min, lat_seen_max));
    group("fixed latency", first);

    // Latency range
    first = checks;
    lat_seen_min = '1;
    lat_seen_max = 0;
    configure(5, 40, 0, 0);
    run_traffic(300, 0, 1, 0);
    check(lat_seen_min >= 5 && lat_seen_max <= 40, $sformatf(
          "latency %0d to %0d outside 5 to 40", lat_seen_min, lat_seen_max));
    check(lat_seen_min <= 8 && lat_seen_max >= 37, $sformatf(
          "latency %0d to %0d does not span 5 to 40", lat_seen_min, lat_seen_max));
    group("latency range", first);

    // In order with backpressure
    first = checks;
    out_of_order = 0;
    interleaved  = 0;
    max_beats    = 64;
    w_before_aw  = 1'b0;
    configure(5, 40, 20, 0);
    run_traffic(400, 200, 16, 4);
    check(out_of_order == 0, $sformatf("%0d reads completed out of order", out_of_order));
    check(interleaved == 0, $sformatf("%0d interleaved beats in order mode", interleaved));
    check(rd_done == 740 && wr_done == 200, $sformatf("%0d reads, %0d writes done", rd_done, wr_done
          ));
    group("in-order traffic", first);

    // Reordered and interleaved with write data ahead of its address
    first       = checks;
    w_before_aw = 1'b1;
    configure(5, 60, 20, 1);
    run_traffic(600, 300, 48, 8);
    check(out_of_order > 50, $sformatf("only %0d reads completed out of order", out_of_order));
    check(interleaved > 50, $sformatf("only %0d interleaved beats", interleaved));
    check(u_mem.stat_rd_max_out > 16, $sformatf(
          "at most %0d reads outstanding", u_mem.stat_rd_max_out));
    group("reordered traffic", first);

    // Backpressure percentage
    first           = checks;
    ar_wait_cycles  = 0;
    ar_valid_cycles = 0;
    w_wait_cycles   = 0;
    w_valid_cycles  = 0;
    configure(1, 4, 50, 1);
    run_traffic(600, 300, 8, 4);
    check(
        ar_valid_cycles > 400 && ar_wait_cycles * 100 > ar_valid_cycles * 35 &&
          ar_wait_cycles * 100 < ar_valid_cycles * 65,
        $sformatf("AR withheld %0d of %0d cycles at 50%%", ar_wait_cycles, ar_valid_cycles));
    check(
        w_valid_cycles > 400 && w_wait_cycles * 100 > w_valid_cycles * 35 &&
          w_wait_cycles * 100 < w_valid_cycles * 65,
        $sformatf("W withheld %0d of %0d cycles at 50%%", w_wait_cycles, w_valid_cycles));
    group("backpressure", first);

    // Error injection by address range
    first       = checks;
    rd_err_seen = 0;
    wr_err_seen = 0;
    exp_rd_err.push_back('{lo: 64'h0001_0400, hi: 64'h0001_0800, resp: RESP_SLVERR});
    exp_rd_err.push_back('{lo: 64'h0001_2000, hi: 64'h0001_2040, resp: RESP_DECERR});
    exp_wr_err.push_back('{lo: 64'h0001_1000, hi: 64'h0001_1400, resp: RESP_DECERR});
    exp_wr_err.push_back('{lo: 64'h0001_3000, hi: 64'h0001_3100, resp: RESP_SLVERR});
    foreach (exp_rd_err[i])
    u_mem.add_error(1'b0, exp_rd_err[i].lo, exp_rd_err[i].hi, exp_rd_err[i].resp);
    foreach (exp_wr_err[i])
    u_mem.add_error(1'b1, exp_wr_err[i].lo, exp_wr_err[i].hi, exp_wr_err[i].resp);
    configure(3, 30, 10, 1);
    run_traffic(600, 400, 16, 8);
    check(rd_err_seen > 10, $sformatf("only %0d read bursts with errors", rd_err_seen));
    check(wr_err_seen > 10, $sformatf("only %0d write bursts with errors", wr_err_seen));
    u_mem.clear_errors();
    exp_rd_err.delete();
    exp_wr_err.delete();
    rd_err_seen = 0;
    wr_err_seen = 0;
    run_traffic(300, 200, 16, 8);
    check(rd_err_seen == 0 && wr_err_seen == 0, "errors after err_clear");
    group("error injection", first);

    // Reset with traffic outstanding, then the same IDs in a new region
    first = checks;
    configure(30, 80, 10, 1);
    reads_left  = 100000;
    writes_left = 100000;
    max_reads   = 48;
    max_writes  = 8;
    traffic     = 1'b1;
    while (reads_open < 40 || writes_open < 4) @(posedge clk);
    prior = u_mem.outstanding_reads();
    rst_n <= 1'b0;
    traffic = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    check(prior >= 30, $sformatf("only %0d reads outstanding at reset", prior));
    ref_mem.delete();
    region_base = 64'h0002_0000;
    fill_region(region_base, 1024);
    configure(1, 10, 10, 1);
    run_traffic(800, 300, 64, 8);
    check(u_mem.stat_rd_dropped >= 30, $sformatf(
          "only %0d reads dropped by the isolator", u_mem.stat_rd_dropped));
    check(u_mem.outstanding_reads() == 0, "reads left in the model");
    group("reset isolation", first);

    // Every checker rule must be able to fail
    first = checks;
    configure(50, 50, 0, 0);
    negative = 1'b1;
    u_check.count_only = 1'b1;

    prior = u_check.violations;
    ar_force.push_back('{id: 1, addr: 64'h0001_0FC0, len: 1, size: SIZE_LINE, burst: BURST_INCR
                       });
    expect_violation("4 KiB crossing", "crosses", prior);

    prior = u_check.violations;
    ar_force.push_back('{id: 2, addr: 64'h0001_0000, len: 0, size: 3'd5, burst: BURST_INCR});
    expect_violation("AxSIZE 5", "size", prior);

    prior = u_check.violations;
    ar_force.push_back('{id: 3, addr: 64'h0001_0000, len: 0, size: SIZE_LINE, burst: 2'd0});
    expect_violation("FIXED burst", "INCR", prior);

    prior = u_check.violations;
    ar_force.push_back('{id: 4, addr: 64'h0001_0000, len: 8'd64, size: SIZE_LINE,
                       burst: BURST_INCR});
    expect_violation("65-beat burst", "exceeds", prior);

    prior = u_check.violations;
    ar_force.push_back('{id: 5, addr: 64'h0001_0000, len: 0, size: SIZE_LINE, burst: BURST_INCR
                       });
    ar_force.push_back('{id: 5, addr: 64'h0001_0040, len: 0, size: SIZE_LINE, burst: BURST_INCR
                       });
    expect_violation("reused read ID", "reused", prior);

    prior = u_check.violations;
    aw_pend.push_back('{id: 6, addr: 64'h0001_0000, len: 3, size: SIZE_LINE, burst: BURST_INCR
                      });
    w_pend.push_back('{data: '0, strb: '0, last: 1'b0, burst: 0});
    w_pend.push_back('{data: '0, strb: '0, last: 1'b1, burst: 0});
    expect_violation("early WLAST", "WLAST", prior);

    prior = u_check.violations;
    aw_pend.push_back('{id: 8, addr: 64'h0001_0000, len: 1, size: SIZE_LINE, burst: BURST_INCR
                      });
    w_pend.push_back('{data: '0, strb: '0, last: 1'b0, burst: 0});
    repeat (20) @(posedge clk);
    w_pend.push_back('{data: '0, strb: '0, last: 1'b1, burst: 0});
    expect_violation("WVALID gap", "gap", prior);

    prior = u_check.violations;
    rready_gap_once = 1'b1;
    expect_violation("RREADY low", "RREADY", prior);

    rst_n <= 1'b0;
    repeat (100) @(posedge clk);
    rst_n <= 1'b1;
    configure(1, 1, 95, 0);
    prior = u_check.violations;
    for (int i = 0; i < 20 && u_check.violations == prior; i++) begin
      ar_force.push_back('{id: 7, addr: 64'h0001_0000, len: 0, size: SIZE_LINE,
                         burst: BURST_INCR});
      @(posedge clk);
      drop_ar_once = 1'b1;
      repeat (3) @(posedge clk);
    end
    expect_violation("ARVALID dropped", "dropped", prior);

    prior = u_check.violations;
    valid_in_reset = 1'b1;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    valid_in_reset = 1'b0;
    expect_violation("ARVALID in reset", "reset", prior);
    rst_n <= 1'b1;
    repeat (100) @(posedge clk);
    u_check.count_only = 1'b0;
    negative = 1'b0;
    group("checker rules", first);

    // Bursts that share an ID return in order even when reordering is on
    first = checks;
    configure(1, 60, 0, 1);
    negative = 1'b1;
    u_check.count_only = 1'b1;
    negative_data.delete();
    for (int i = 0; i < 12; i++) begin
      ar_force.push_back('{id: 9, addr: 64'h0002_0000 + 64'(11 - i) * 64, len: 0,
                         size: SIZE_LINE, burst: BURST_INCR});
    end
    repeat (200) @(posedge clk);
    check(negative_data.size() == 12, $sformatf("%0d of 12 same-ID beats", negative_data.size()));
    for (int i = 0; i < 12 && i < negative_data.size(); i++)
    check(negative_data[i] == ref_line(64'h0002_0000 + 64'(11 - i) * 64), $sformatf(
          "same-ID burst %0d returned out of order", i));
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    u_check.count_only = 1'b0;
    negative = 1'b0;
    group("same-ID order", first);

    // Summary
    u_mem.report();
    $display("selftest: %0d checks", checks);
    if (tb_pkg::failed) begin
      $display("TB FAIL %s", tb_pkg::fail_reason);
      $fflush();
      $fatal(1, "memory model self-test failed");
    end
    $display("TB PASS");
    $finish;
  end

  // Hard stop
  initial begin
    #20_000_000;
    $display("TB FAIL self-test time limit");
    $fatal(1, "memory model self-test time limit");
  end

endmodule

/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
