// =============================================================================
// tb_pe_cluster.sv : two clusters with queue, row-cache and accumulator models
// =============================================================================

module tb_pe_cluster;
  import dsk_pkg::*;

  localparam int unsigned N_CL = 2;
  localparam int unsigned ACC_LINES = 512;
  localparam int unsigned TIMEOUT = 400000;
  localparam int unsigned SAME_LINE_DIST = 5;

  typedef struct {
    dsk_op_t op;
  } op_rec_t;

  typedef struct {
    logic                  wpar;
    logic [ID_W-1:0]       key_id;
    logic [LINE_IDX_W-1:0] line;
    logic                  last_use;
  } req_rec_t;

  typedef struct {
    longint       due;
    logic [511:0] data;
  } rsp_rec_t;

  typedef struct {
    longint due;
    int     slot;
  } free_rec_t;

  typedef int int_queue_t[$];

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                  clk;
  logic                                  rst_n;
  dsk_job_cfg_t                          cfg;
  logic                                  stop;
  logic                                  flush;
  logic           [N_CL-1:0]             op_valid;
  logic           [N_CL-1:0]             op_ready;
  dsk_op_t        [N_CL-1:0]             op;
  logic           [N_CL-1:0]             wend_valid;
  logic           [N_CL-1:0]             rc_req_valid;
  logic           [N_CL-1:0]             rc_req_ready;
  dsk_rc_req_t    [N_CL-1:0]             rc_req;
  logic           [N_CL-1:0]             rc_rsp_valid;
  logic           [N_CL-1:0][LINE_W-1:0] rc_rsp_data;
  logic           [N_CL-1:0]             acc_rd_valid;
  logic           [N_CL-1:0][SLOT_W-1:0] acc_rd_line;
  logic           [N_CL-1:0][LINE_W-1:0] acc_rd_data;
  logic           [N_CL-1:0]             acc_wr_valid;
  dsk_acc_wr_t    [N_CL-1:0]             acc_wr;
  logic           [N_CL-1:0]             acc_hold;
  logic           [N_CL-1:0]             drain_valid;
  logic           [N_CL-1:0]             drain_ready;
  dsk_drain_req_t [N_CL-1:0]             drain;
  logic           [N_CL-1:0]             slot_free_valid;
  logic           [N_CL-1:0][SLOT_W-1:0] slot_free;
  logic                                  perf_issue;
  logic           [     7:0]             perf_lane_busy;
  logic                                  perf_stall_row;
  dsk_cl_state_e  [N_CL-1:0]             cl_state;

  dsk_pe #(
      .N_CLUSTERS(N_CL)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_stop          (stop),
      .i_flush         (flush),
      .i_op_valid      (op_valid),
      .o_op_ready      (op_ready),
      .i_op            (op),
      .o_wend_valid    (wend_valid),
      .o_rc_req_valid  (rc_req_valid),
      .i_rc_req_ready  (rc_req_ready),
      .o_rc_req        (rc_req),
      .i_rc_rsp_valid  (rc_rsp_valid),
      .i_rc_rsp_data   (rc_rsp_data),
      .o_acc_rd_valid  (acc_rd_valid),
      .o_acc_rd_line   (acc_rd_line),
      .i_acc_rd_data   (acc_rd_data),
      .o_acc_wr_valid  (acc_wr_valid),
      .o_acc_wr        (acc_wr),
      .i_acc_hold      (acc_hold),
      .o_drain_valid   (drain_valid),
      .i_drain_ready   (drain_ready),
      .o_drain          (drain),
      .i_slot_free_valid(slot_free_valid),
      .i_slot_free      (slot_free),
      .o_perf_issue     (perf_issue),
      .o_perf_lane_busy (perf_lane_busy),
      .o_perf_stall_row (perf_stall_row),
      .o_cl_state       (cl_state)
  );

  // ---------------------------------------------------------------------------
  // Models and expectations
  // ---------------------------------------------------------------------------
  logic     [511:0] rows          [int];
  op_rec_t          ops_q         [N_CL] [        $];
  op_rec_t          drains_q      [N_CL] [        $];
  logic     [511:0] lines_q       [N_CL] [        $];
  req_rec_t         reqs_q        [N_CL] [        $];
  int               group_len     [N_CL] [        $];
  bit               group_reused  [N_CL] [        $];
  bit               group_taken   [N_CL] [        $];
  bit               drained       [N_CL] [ACC_LINES];
  int               candidates    [N_CL] [        $];
  int               open_pos      [N_CL];
  rsp_rec_t         rsp_q         [N_CL] [        $];
  logic     [511:0] acc_mem       [N_CL] [ACC_LINES];
  int               inflight      [N_CL] [ACC_LINES];
  longint           last_rd       [N_CL] [ACC_LINES];
  bit               draining      [N_CL] [ACC_LINES];
  free_rec_t        free_q        [N_CL] [        $];
  int               state_count   [N_CL] [6];
  int               distance_seen [8];
  bit               offer_block;
  bit               rsp_block;
  bit               hold_force;
  bit               drain_block;
  bit               free_block;
  logic     [511:0] rd_stage      [N_CL];
  longint           last_due      [N_CL];
  int               wends_seen    [N_CL];
  bit               drain_seen    [N_CL];
  longint           cycle;
  longint           lane_cycles;
  longint           stall_cycles;
  int               stop_age;
  int               errors;
  int               checks;
  int               job_checks;
  bit               running;
  int               mode;
  longint           first_read    [N_CL];
  longint           last_read     [N_CL];
  int               held_line     [N_CL];
  int               held_reads;
  int               reset_checks;
  int               ideal_latency;
  bit               rst_prev;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  localparam string mode_name[6] = '{"random", "ideal ", "reset ", "flush ", "states", "sweep "};

  // jobs without random delays
  function automatic bit ideal_mode();
    return (mode == 1) || (mode >= 4);
  endfunction

  // row requests of a MAC operation
  function automatic int request_count(input dsk_op_t mac);
    return $countones(mac.valid & ((1 << (1 << int'(cfg.prod_log2))) - 1)) * int'(cfg.b_lines);
  endfunction

  // first request of group g in the cluster's request list
  function automatic int group_start(input int c, input int g);
    int start;
    start = 0;
    for (int i = 0; i < g; i++) begin
      start += group_len[c][i];
    end
    return start;
  endfunction

  function automatic bit same_request(input req_rec_t want, input dsk_rc_req_t got);
    return want.wpar === got.wpar && want.key_id === got.key_id && want.line === got.line &&
        want.last_use === got.last_use;
  endfunction

  // pending operations whose next request is this one
  function automatic int_queue_t fitting(input int c, input dsk_rc_req_t got);
    int fits[$];
    if (candidates[c].size() == 0) begin
      bit strict_seen;
      open_pos[c] = 0;
      strict_seen = 1'b0;
      for (int g = 0; g < group_len[c].size(); g++) begin
        if (((group_reused[c][g] && group_taken[c][g]) || !strict_seen) &&
            same_request(reqs_q[c][group_start(c, g)], got)) begin
          fits.push_back(g);
        end
        strict_seen = strict_seen || !group_reused[c][g];
      end
    end else begin
      foreach (candidates[c][i]) begin
        int g;
        g = candidates[c][i];
        if (group_len[c][g] > open_pos[c] &&
            same_request(reqs_q[c][group_start(c, g)+open_pos[c]], got)) begin
          fits.push_back(g);
        end
      end
    end
    return fits;
  endfunction

  // Retire a candidate whose requests have all been seen. One in queue
  // order goes first, because a reused-slot operation with the same
  // requests stays a candidate for later requests and the other does not.
  function automatic bit take_complete(input int c);
    int done;
    done = -1;
    foreach (candidates[c][i]) begin
      int g;
      g = candidates[c][i];
      if (group_len[c][g] == open_pos[c] &&
          (done < 0 || (group_reused[c][done] && !group_reused[c][g]))) begin
        done = g;
      end
    end
    if (done >= 0) begin
      int start;
      start = group_start(c, done);
      for (int n = 0; n < open_pos[c]; n++) begin
        reqs_q[c].delete(start);
      end
      group_len[c].delete(done);
      group_reused[c].delete(done);
      group_taken[c].delete(done);
    end
    candidates[c].delete();
    open_pos[c] = 0;
    return done >= 0;
  endfunction

  function automatic int row_index(input logic wpar, input int key, input int line);
    return (int'(wpar) << 16) | (key << 5) | line;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Per-cycle behaviour of the queue, row cache, accumulator and drain sink
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_prev <= rst_n;
    if (running && rst_n && !rst_prev) begin
      // the first cycle after a reset takes an operation
      reset_checks++;
      for (int c = 0; c < N_CL; c++) begin
        if (op_valid[c] && !op_ready[c]) begin
          fail($sformatf("cluster %0d refused an operation in the first cycle after reset", c));
        end
      end
    end
    if (running && !rst_n) begin
      // nothing is offered or accepted while the clusters are in reset
      reset_checks++;
      if ((op_valid & op_ready) != '0 || rc_req_valid != '0 || acc_rd_valid != '0 ||
          acc_wr_valid != '0 || drain_valid != '0 || wend_valid != '0 || perf_issue) begin
        fail("transfer or valid output during reset");
      end
      rc_rsp_valid <= '0;
      rc_req_ready <= '1;
      acc_hold     <= '0;
      held_line    = '{default: -1};
      drain_ready  <= '1;
      slot_free_valid <= '0;
      for (int c = 0; c < N_CL; c++) begin
        op_valid[c] <= (ops_q[c].size() > 0);
        if (ops_q[c].size() > 0) begin
          op[c] <= ops_q[c][0].op;
        end
      end
    end else if (!rst_n || flush) begin
      op_valid     <= '0;
      rc_rsp_valid <= '0;
      rc_req_ready <= '0;
      acc_hold     <= '0;
      held_line    = '{default: -1};
      drain_ready  <= '0;
      slot_free_valid <= '0;
    end else if (running) begin
      if (stop) begin
        stop_age++;
      end else begin
        stop_age = 0;
      end
      // beats already in the lanes finish under stop, new ones never start
      if (stop_age > 3 && perf_issue) begin
        fail("MAC issue under stop");
      end
      lane_cycles += longint'(perf_lane_busy);
      stall_cycles += longint'(perf_stall_row);
      for (int c = 0; c < N_CL; c++) begin
        logic [511:0] captured;
        bit           rd_now;
        bit           taken;

        // operation queue
        taken = 1'b0;
        if (op_valid[c] && op_ready[c]) begin
          if (stop_age > 2) begin
            fail($sformatf("cluster %0d took an operation under stop", c));
          end
          void'(ops_q[c].pop_front());
          if (op[c].kind == OP_MAC && request_count(op[c]) > 0) begin
            foreach (group_taken[c][g]) begin
              if (!group_taken[c][g]) begin
                group_taken[c][g] = 1'b1;
                break;
              end
            end
          end
          op_valid[c] <= 1'b0;
          taken = 1'b1;
        end
        state_count[c][int'(cl_state[c])]++;
        if ((!op_valid[c] || taken) && ops_q[c].size() > 0 && !offer_block &&
            (ideal_mode() || $urandom_range(99) < 80)) begin
          op_valid[c] <= 1'b1;
          op[c]       <= ops_q[c][0].op;
        end

        // row cache: in-order responses after a random latency
        if (rc_req_valid[c] && rc_req_ready[c]) begin
          rsp_rec_t rsp;
          checks++;
          // Only a MAC operation on a slot that was drained earlier in the
          // job can be parked, and once taken it may form its requests after
          // the ones behind it. The other operations request in queue order. The
          // requests of one operation come together and in order, so the
          // operations that fit the requests so far stay candidates, and a
          // complete one is taken once no longer one fits.
          begin
            int fits[$];
            fits = fitting(c, rc_req[c]);
            if (fits.size() == 0 && candidates[c].size() != 0) begin
              if (!take_complete(c)) begin
                fail($sformatf("cluster %0d requests of one operation interrupted", c));
              end
              fits = fitting(c, rc_req[c]);
            end
            if (fits.size() == 0) begin
              string pending;
              pending = "";
              for (int g = 0; g < group_len[c].size(); g++) begin
                req_rec_t first;
                first = reqs_q[c][group_start(c, g)];
                if (g < 4 || same_request(first, rc_req[c])) begin
                  pending = {pending, $sformatf(" %0d:%0d/%0h/%0d/%0d x%0d%s%s", g, first.wpar,
                                                first.key_id, first.line, first.last_use,
                                                group_len[c][g], group_reused[c][g] ? "r" : "",
                                                group_taken[c][g] ? "t" : "")};
                end
              end
              fail($sformatf(
                   "cluster %0d request %0d/%0h/%0d/%0d fits no pending operation at its line %0d, pending%s",
                   c, rc_req[c].wpar, rc_req[c].key_id, rc_req[c].line, rc_req[c].last_use,
                   open_pos[c], pending));
            end else begin
              bit longer;
              candidates[c] = fits;
              open_pos[c]++;
              longer = 1'b0;
              foreach (fits[i]) begin
                if (group_len[c][fits[i]] > open_pos[c]) begin
                  longer = 1'b1;
                end
              end
              if (!longer) begin
                void'(take_complete(c));
              end
            end
          end
          rsp.due = cycle + (ideal_mode() ? longint'(ideal_latency) : longint'($urandom_range(6, 1)));
          if (rsp.due <= last_due[c]) begin
            rsp.due = last_due[c] + 1;
          end
          last_due[c] = rsp.due;
          rsp.data = rows[row_index(rc_req[c].wpar, int'(rc_req[c].key_id), int'(rc_req[c].line))];
          rsp_q[c].push_back(rsp);
        end
        rc_req_ready[c] <= ideal_mode() || ($urandom_range(99) < 85);
        if (rsp_q[c].size() > 0 && rsp_q[c][0].due <= cycle && !rsp_block) begin
          rsp_rec_t rsp;
          rsp = rsp_q[c].pop_front();
          rc_rsp_valid[c] <= 1'b1;
          rc_rsp_data[c]  <= rsp.data;
        end else begin
          rc_rsp_valid[c] <= 1'b0;
          rc_rsp_data[c]  <= {16{32'hDEAD_BEEF}};
        end

        // Accumulator: the write first, then the read of the same cycle. A
        // read of a line whose write is still owed returns the old data, so
        // only forwarding in the lanes gives the right sum.
        if (acc_wr_valid[c]) begin
          if (inflight[c][acc_wr[c].line] == 0) begin
            fail($sformatf("cluster %0d write of line %0d without a read", c, acc_wr[c].line));
          end
          if (draining[c][acc_wr[c].line]) begin
            fail($sformatf("cluster %0d write of line %0d before its drain was read out", c,
                           acc_wr[c].line));
          end
          inflight[c][acc_wr[c].line]--;
          acc_mem[c][acc_wr[c].line] = acc_wr[c].data;
        end
        // A read offered under hold is not performed, and the cluster
        // offers the same line again before any other.
        rd_now   = acc_rd_valid[c] && !acc_hold[c];
        captured = {16{32'hBAD0_0BAD}};
        if (acc_rd_valid[c]) begin
          if (held_line[c] >= 0) begin
            checks++;
          end
          if ((held_line[c] >= 0) && (int'(acc_rd_line[c]) != held_line[c])) begin
            fail($sformatf("cluster %0d read of line %0d offered while line %0d waits under hold",
                           c, acc_rd_line[c], held_line[c]));
          end
          if (acc_hold[c]) begin
            held_line[c] = int'(acc_rd_line[c]);
            held_reads++;
          end else begin
            held_line[c] = -1;
          end
        end
        if (rd_now) begin
          int line;
          line = int'(acc_rd_line[c]);
          if (draining[c][line]) begin
            fail($sformatf("cluster %0d read of line %0d before its drain was read out", c, line));
          end
          // Distances below L_ADD read data whose write is still owed.
          if (cycle - last_rd[c][line] < longint'(SAME_LINE_DIST)) begin
            fail($sformatf("cluster %0d read of line %0d %0d cycles after the previous one", c,
                           line, cycle - last_rd[c][line]));
          end else if (cycle - last_rd[c][line] < 8) begin
            distance_seen[int'(cycle - last_rd[c][line])]++;
          end
          inflight[c][line]++;
          last_rd[c][line] = cycle;
          if (first_read[c] < 0) begin
            first_read[c] = cycle;
          end
          last_read[c] = cycle;
          captured = acc_mem[c][line];
        end
        acc_rd_data[c] <= rd_stage[c];
        rd_stage[c] = captured;
        acc_hold[c] <= hold_force || (!ideal_mode() && ($urandom_range(99) < 8));

        // slot return once the drain has been read out
        slot_free_valid[c] <= 1'b0;
        if (free_q[c].size() > 0 && free_q[c][0].due <= cycle && !free_block) begin
          free_rec_t rec;
          rec = free_q[c].pop_front();
          for (int l = 0; l < int'(cfg.c_lines); l++) begin
            draining[c][rec.slot+l] = 1'b0;
          end
          slot_free_valid[c] <= 1'b1;
          slot_free[c]       <= SLOT_W'(rec.slot);
        end

        // drain sink: a DRAIN is offered only after every write to its slot
        if (drain_valid[c] && !drain_seen[c]) begin
          drain_seen[c] = 1'b1;
          checks++;
          if (drains_q[c].size() == 0) begin
            fail($sformatf("cluster %0d unexpected drain", c));
          end else if (!drain[c].mark) begin
            for (int l = 0; l < int'(cfg.c_lines); l++) begin
              if (inflight[c][int'(drain[c].slot)+l] != 0) begin
                fail($sformatf("cluster %0d drain of slot %0d with a write still owed", c,
                               drain[c].slot));
              end
            end
          end
        end
        if (drain_valid[c] && drain_ready[c]) begin
          op_rec_t want;
          drain_seen[c] = 1'b0;
          if (drains_q[c].size() != 0) begin
            want = drains_q[c].pop_front();
            if (drain[c].mark !== (want.op.kind == OP_MARK) || drain[c].window !== want.op.window ||
                drain[c].last !== want.op.last ||
                (!drain[c].mark && (drain[c].slot !== want.op.slot || drain[c].okey !== want.op.okey ||
                 drain[c].first_window !== want.op.first_window))) begin
              fail($sformatf(
                   "cluster %0d drain fields differ (mark %0d slot %0d window %0d)",
                   c,
                   drain[c].mark,
                   drain[c].slot,
                   drain[c].window
                   ));
            end
            if (!drain[c].mark) begin
              for (int l = 0; l < int'(cfg.c_lines); l++) begin
                logic [511:0] want_line;
                int           line;
                line = int'(want.op.slot) + l;
                want_line = lines_q[c].pop_front();
                checks++;
                if (acc_mem[c][line] !== want_line) begin
                  fail($sformatf(
                       "cluster %0d slot %0d line %0d:\n  got  %0128h\n  want %0128h",
                       c,
                       want.op.slot,
                       l,
                       acc_mem[c][line],
                       want_line
                       ));
                end
                acc_mem[c][line] = '0;
                draining[c][line] = 1'b1;
              end
              begin
                free_rec_t rec;
                rec.slot = int'(want.op.slot);
                rec.due  = cycle + (ideal_mode() ? 3 : longint'($urandom_range(14, 2)));
                free_q[c].push_back(rec);
              end
            end
          end
        end
        drain_ready[c] <= !drain_block && (ideal_mode() || ($urandom_range(99) < 70));
        if (wend_valid[c]) begin
          wends_seen[c]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Directed cluster states
  // ---------------------------------------------------------------------------
  // Each step holds one condition for 30 cycles and expects the last 15
  // reports of cluster 0 (both clusters while nothing is offered) to name it.
  task automatic expect_state(input string name, input int cluster, input dsk_cl_state_e want);
    int seen;
    repeat (15) @(posedge clk);
    seen = 0;
    for (int i = 0; i < 15; i++) begin
      @(posedge clk);
      if (cl_state[cluster] == want) begin
        seen++;
      end
    end
    checks++;
    if (seen != 15) begin
      fail($sformatf("cluster %0d %s: state %s in %0d of 15 cycles", cluster, name, want.name(),
                     seen));
    end
  endtask

  task automatic directed_states();
    offer_block = 1'b1;
    expect_state("nothing offered", 0, CL_EMPTY);
    offer_block = 1'b0;
    rsp_block   = 1'b1;
    expect_state("row-cache data withheld", 0, CL_WAITB);
    rsp_block  = 1'b0;
    hold_force = 1'b1;
    expect_state("accumulator hold", 0, CL_HOLD);
    hold_force = 1'b0;
    free_block = 1'b1;
    // The operation on the reused slot parks, and the window's WEND and
    // final drains park behind it.
    repeat (15) @(posedge clk);
    expect_state("operation on a slot still draining", 0, CL_SLOT);
    drain_block = 1'b1;
    free_block  = 1'b0;
    expect_state("drain refused", 0, CL_DRAIN);
    drain_block = 1'b0;
    checks++;
    if (state_count[1][int'(CL_EMPTY)] < 100) begin
      fail($sformatf("idle cluster 1 reported EMPTY in only %0d cycles",
                     state_count[1][int'(CL_EMPTY)]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Job file
  // ---------------------------------------------------------------------------
  int fd;

  task automatic load_job(output bit found, output longint want_lanes, output int want_wend[N_CL],
                          output int want_span[N_CL], output int want_busy[N_CL]);
    string text;
    string tag;
    int    cl;
    int a0, a1, a2, a3, a4, a5, a6, a7, a8, a9, a10, a11, a12;
    logic [511:0] data;
    logic [31:0] value;
    logic [63:0] okey;
    op_rec_t rec;
    req_rec_t req;
    found = 1'b0;
    want_lanes = 0;
    for (int c = 0; c < N_CL; c++) begin
      for (int l = 0; l < ACC_LINES; l++) begin
        drained[c][l] = 1'b0;
      end
      reqs_q[c].delete();
      group_len[c].delete();
      group_reused[c].delete();
      group_taken[c].delete();
      candidates[c].delete();
    end
    while (!$feof(
        fd
    )) begin
      void'($fgets(text, fd));
      if (text.len() < 1) begin
        continue;
      end
      tag = text.substr(0, 0);
      if (tag == "C") begin
        if ($sscanf(text, "C %d %d %d %d %d %d", a0, a1, a2, a3, a4, a5) != 6) begin
          $fatal(1, "unparsed line: %s", text);
        end
        cfg           = '0;
        cfg.fmt       = dsk_fmt_e'(a0);
        cfg.k         = K_W'(a1);
        cfg.c_lines   = LPR_W'(a2);
        cfg.b_lines   = LPR_W'(a3);
        cfg.prod_log2 = 2'(a4);
        mode          = a5;
        found         = 1'b1;
      end else if (tag == "R") begin
        if ($sscanf(text, "R %d %h %h %h", a0, a1, a2, data) != 4) begin
          $fatal(1, "unparsed line: %s", text);
        end
        rows[row_index(a0[0], a1, a2)] = data;
      end else if (tag == "O") begin
        if ($sscanf(
                text,
                "O %d %d %d %h %h %h %h %h %h %h %h %h %d %h",
                cl,
                a0,
                a1,
                a2,
                a3,
                a4,
                value,
                a5,
                a6,
                a7,
                a8,
                okey,
                a9,
                a10
            ) != 14) begin
          $fatal(1, "unparsed line: %s", text);
        end
        rec.op        = '0;
        rec.op.kind   = dsk_op_kind_e'(a0);
        rec.op.wpar   = a1[0];
        rec.op.window = WIN_W'(a2);
        rec.op.slot   = SLOT_W'(a3);
        rec.op.valid  = MAX_PROD'(a4);
        rec.op.value  = value;
        rec.op.key_id = {ID_W'(a8), ID_W'(a7), ID_W'(a6), ID_W'(a5)};
        rec.op.okey   = KEY_W'(okey);
        rec.op.last   = a9[0];
        rec.op.first_window = WIN_W'(a10);
        ops_q[cl].push_back(rec);
        if (rec.op.kind == OP_DRAIN) begin
          drained[cl][rec.op.slot] = 1'b1;
        end
        if (rec.op.kind == OP_MAC) begin
          int n_req;
          n_req = request_count(rec.op);
          if (n_req > 0) begin
            group_len[cl].push_back(n_req);
            group_reused[cl].push_back(drained[cl][rec.op.slot]);
            group_taken[cl].push_back(1'b0);
          end
        end
        if (rec.op.kind == OP_DRAIN || rec.op.kind == OP_MARK) begin
          drains_q[cl].push_back(rec);
        end
      end else if (tag == "L") begin
        if ($sscanf(text, "L %d %h", cl, data) != 2) begin
          $fatal(1, "unparsed line: %s", text);
        end
        lines_q[cl].push_back(data);
      end else if (tag == "Q") begin
        if ($sscanf(text, "Q %d %d %h %h %d", cl, a0, a1, a2, a3) != 5) begin
          $fatal(1, "unparsed line: %s", text);
        end
        req.wpar     = a0[0];
        req.key_id   = ID_W'(a1);
        req.line     = LINE_IDX_W'(a2);
        req.last_use = a3[0];
        reqs_q[cl].push_back(req);
      end else if (tag == "P") begin
        if ($sscanf(text, "P %h %h %h %h %h %h %h", a11, a0, a1, a2, a3, a4, a5) != 7) begin
          $fatal(1, "unparsed line: %s", text);
        end
        want_busy[0] = a4;
        want_busy[1] = a5;
        want_lanes   = longint'(a11);
        want_wend[0] = a0;
        want_wend[1] = a1;
        want_span[0] = a2;
        want_span[1] = a3;
      end else if (tag == "E") begin
        return;
      end else begin
        $fatal(1, "unparsed line: %s", text);
      end
    end
  endtask

  function automatic bit idle();
    for (int c = 0; c < N_CL; c++) begin
      if (ops_q[c].size() != 0 || drains_q[c].size() != 0 || rsp_q[c].size() != 0 ||
          free_q[c].size() != 0 || op_valid[c]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial begin
    string  path;
    bit     found;
    longint want_lanes;
    int     want_wend   [N_CL];
    int     want_span   [N_CL];
    int     want_busy   [N_CL];
    bit     after_reset;
    int     jobs;
    longint start;

    if (!$value$plusargs("ideal_latency=%d", ideal_latency)) begin
      ideal_latency = 4;
    end
    if (!$value$plusargs("jobs=%s", path)) begin
      $fatal(1, "no +jobs file");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    cycle        = 0;
    offer_block  = 1'b0;
    rsp_block    = 1'b0;
    hold_force   = 1'b0;
    drain_block  = 1'b0;
    free_block   = 1'b0;
    foreach (distance_seen[d]) distance_seen[d] = 0;
    reset_checks = 0;
    held_line    = '{default: -1};
    held_reads   = 0;
    mode         = 0;
    errors       = 0;
    checks       = 0;
    running      = 1'b0;
    rst_n        = 1'b0;
    stop         = 1'b0;
    flush        = 1'b0;
    cfg          = '0;
    op           = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    jobs = 0;
    after_reset = 1'b0;
    forever begin
      load_job(found, want_lanes, want_wend, want_span, want_busy);
      if (!found) begin
        break;
      end
      for (int c = 0; c < N_CL; c++) begin
        for (int l = 0; l < ACC_LINES; l++) begin
          acc_mem[c][l]  = '0;
          inflight[c][l] = 0;
          last_rd[c][l]  = -100;
          draining[c][l] = 1'b0;
        end
        for (int st = 0; st < 6; st++) begin
          state_count[c][st] = 0;
        end
        free_q[c].delete();
        candidates[c].delete();
        wends_seen[c]  = 0;
        drain_seen[c]  = 1'b0;
        last_due[c]    = 0;
        first_read[c]  = -1;
        last_read[c]   = -1;
        rsp_q[c].delete();
      end
      lane_cycles  = 0;
      stall_cycles = 0;
      job_checks   = checks;
      if (after_reset) begin
        // the first operation is offered while reset is still low
        @(posedge clk);
        rst_n <= 1'b1;
        start       = cycle;
        after_reset = 1'b0;
      end else begin
        repeat (3) @(posedge clk);
        running = 1'b1;
        start   = cycle;
      end

      // stop for a while in the middle of a random job
      if (mode == 0) begin
        fork
          begin
            repeat ($urandom_range(400, 50)) @(posedge clk);
            if (running && mode == 0) begin
              stop <= 1'b1;
              repeat (40) @(posedge clk);
              stop <= 1'b0;
            end
          end
        join_none
      end

      // stop and flush in mid-traffic, then check that the clusters stay idle
      if (mode == 3) begin
        repeat ($urandom_range(300, 60)) @(posedge clk);
        stop <= 1'b1;
        repeat (40) @(posedge clk);
        flush <= 1'b1;
        @(posedge clk);
        flush <= 1'b0;
        stop  <= 1'b0;
        running = 1'b0;
        for (int c = 0; c < N_CL; c++) begin
          ops_q[c].delete();
          drains_q[c].delete();
          lines_q[c].delete();
          reqs_q[c].delete();
          group_len[c].delete();
          group_reused[c].delete();
          group_taken[c].delete();
          candidates[c].delete();
          rsp_q[c].delete();
          free_q[c].delete();
        end
        repeat (2) @(posedge clk);
        for (int i = 0; i < 10; i++) begin
          @(posedge clk);
          checks++;
          if (rc_req_valid != '0 || acc_rd_valid != '0 || acc_wr_valid != '0 ||
              drain_valid != '0 || wend_valid != '0 || perf_issue) begin
            fail("valid output after a flush");
          end
        end
        $display(
            "job %2d fmt %0d k %3d : stop and flush in mid-traffic after %0d cycles, errors so far %0d",
            jobs, cfg.fmt, cfg.k, cycle - start, errors);
        jobs++;
        continue;
      end

      // reset in mid-traffic, then drop what the job still expected
      if (mode == 2) begin
        repeat ($urandom_range(300, 60)) @(posedge clk);
        rst_n <= 1'b0;
        repeat (4) @(posedge clk);
        for (int c = 0; c < N_CL; c++) begin
          ops_q[c].delete();
          drains_q[c].delete();
          lines_q[c].delete();
          reqs_q[c].delete();
          group_len[c].delete();
          group_reused[c].delete();
          group_taken[c].delete();
          candidates[c].delete();
          rsp_q[c].delete();
          free_q[c].delete();
        end
        $display("job %2d fmt %0d k %3d : reset in mid-traffic after %0d cycles, errors so far %0d",
                 jobs, cfg.fmt, cfg.k, cycle - start, errors);
        jobs++;
        after_reset = 1'b1;
        continue;
      end

      if (mode == 4) begin
        directed_states();
      end

      while (!idle() && (cycle - start) < longint'(TIMEOUT)) begin
        @(posedge clk);
      end
      repeat (40) @(posedge clk);
      running = 1'b0;
      stop <= 1'b0;
      if ((cycle - start) >= longint'(TIMEOUT)) begin
        fail($sformatf("job %0d timed out", jobs));
      end
      for (int c = 0; c < N_CL; c++) begin
        checks += 3;
        if (candidates[c].size() != 0 && !take_complete(c)) begin
          fail($sformatf("cluster %0d left an operation with part of its requests", c));
        end
        if (reqs_q[c].size() != 0) begin
          fail($sformatf("cluster %0d left %0d row requests unsent", c, reqs_q[c].size()));
        end
        if (wends_seen[c] != want_wend[c]) begin
          fail($sformatf(
               "cluster %0d pulsed %0d window ends, expected %0d", c, wends_seen[c], want_wend[c]));
        end
        for (int l = 0; l < ACC_LINES; l++) begin
          if (acc_mem[c][l] != '0) begin
            fail($sformatf("cluster %0d line %0d written but never drained", c, l));
            break;
          end
        end
        // an ideal job reads without a bubble once the first read is out
        checks++;
        if (state_count[c][int'(CL_BUSY)] != want_busy[c]) begin
          fail($sformatf("cluster %0d reported BUSY in %0d cycles, expected %0d", c,
                         state_count[c][int'(CL_BUSY)], want_busy[c]));
        end
        // same-line sweep: exactly the span of the stated distance
        if (mode == 5) begin
          checks++;
          if (last_read[c] - first_read[c] + 1 != longint'(want_span[c])) begin
            fail($sformatf("cluster %0d read span %0d cycles, expected %0d", c,
                           last_read[c] - first_read[c] + 1, want_span[c]));
          end
          if (c == 0) begin
            $display("  distance sweep fmt %0d: %0d operations in %0d cycles, issue rate %0.3f",
                     cfg.fmt, want_busy[c], last_read[c] - first_read[c] + 1,
                     real'(want_busy[c]) / real'(last_read[c] - first_read[c] + 1));
          end
        end
        if (mode == 1) begin
          checks++;
          if (last_read[c] - first_read[c] + 1 > longint'(want_span[c])) begin
            fail($sformatf(
                 "cluster %0d read span %0d cycles, ideal %0d",
                 c,
                 last_read[c] - first_read[c] + 1,
                 want_span[c]
                 ));
          end
        end
      end
      checks++;
      if (lane_cycles != want_lanes) begin
        fail($sformatf("lane-busy total %0d, expected %0d", lane_cycles, want_lanes));
      end
      $display(
          "job %2d fmt %0d k %3d %s: %5d checks, %6d cycles, %5d row-stall cycles, errors so far %0d",
          jobs, cfg.fmt, cfg.k, mode_name[mode], checks - job_checks,
          cycle - start, stall_cycles, errors);
      jobs++;

      // flush between jobs
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      repeat (2) @(posedge clk);
    end
    $display("reset: %0d cycles checked in and just after reset", reset_checks);
    $display("reads offered under hold and offered again: %0d", held_reads);
    checks++;
    if (held_reads == 0) begin
      fail("no read was offered under hold");
    end
    begin
      string counts;
      counts = "";
      for (int d = SAME_LINE_DIST; d < 8; d++) begin
        counts = {counts, $sformatf(" %0d:%0d", d, distance_seen[d])};
      end
      $display("reads of a line within L_ADD of its previous read, by distance:%s", counts);
      for (int d = SAME_LINE_DIST; d < 8; d++) begin
        checks++;
        if (distance_seen[d] == 0) begin
          fail($sformatf("no read at distance %0d from the previous read of its line", d));
        end
      end
    end
    if (jobs == 0) begin
      $fatal(1, "no jobs ran");
    end
    if (errors != 0) begin
      $fatal(1, "cluster test FAILED: %0d errors in %0d checks", errors, checks);
    end
    $display("cluster test passed: %0d checks in %0d jobs", checks, jobs);
    $finish;
  end

endmodule
