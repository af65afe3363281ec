// =============================================================================
// tb_acc.sv : dsk_acc testbench with lane, drain and merge models
// =============================================================================

`timescale 1ns / 1ps

module tb_acc;
  import dsk_pkg::*;

  localparam int unsigned N_CLUSTERS = 8;
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_LINES = 128;
  localparam int unsigned LINES = BANKS * BANK_LINES;
  localparam longint TIMEOUT = 200000;
  // lanes forward across their adder, so a line is read again after this
  localparam int unsigned SAME_LINE_DIST = 5;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                                        clk;
  logic                                        rst_n;
  dsk_job_cfg_t                                cfg;
  logic                                        flush;
  logic           [N_CLUSTERS-1:0]             rd_valid;
  logic           [N_CLUSTERS-1:0][SLOT_W-1:0] rd_line;
  logic           [N_CLUSTERS-1:0][LINE_W-1:0] rd_data;
  logic           [N_CLUSTERS-1:0]             wr_valid;
  dsk_acc_wr_t    [N_CLUSTERS-1:0]             wr;
  logic           [N_CLUSTERS-1:0]             hold;
  logic           [N_CLUSTERS-1:0]             drain_valid;
  logic           [N_CLUSTERS-1:0]             drain_ready;
  dsk_drain_req_t [N_CLUSTERS-1:0]             drain;
  logic           [N_CLUSTERS-1:0]             slot_free_valid;
  logic           [N_CLUSTERS-1:0][SLOT_W-1:0] slot_free;
  logic                                        wb_valid;
  logic                                        wb_ready;
  dsk_drain_t                                  wb;
  logic                                        perf_stall_drain;

  initial clk = 1'b0;
  always #1 clk = !clk;

  dsk_acc #(
      .N_CLUSTERS(N_CLUSTERS),
      .BANKS     (BANKS),
      .BANK_LINES(BANK_LINES)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_flush           (flush),
      .i_rd_valid        (rd_valid),
      .i_rd_line         (rd_line),
      .o_rd_data         (rd_data),
      .i_wr_valid        (wr_valid),
      .i_wr              (wr),
      .o_hold            (hold),
      .i_drain_valid     (drain_valid),
      .o_drain_ready     (drain_ready),
      .i_drain           (drain),
      .o_slot_free_valid (slot_free_valid),
      .o_slot_free       (slot_free),
      .o_wb_valid        (wb_valid),
      .i_wb_ready        (wb_ready),
      .o_wb              (wb),
      .o_perf_stall_drain(perf_stall_drain)
  );

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------
  int errors;
  int checks;
  int group_errors;
  int group_checks;

  task automatic check(input bit ok, input string msg);
    checks++;
    group_checks++;
    if (!ok) begin
      errors++;
      group_errors++;
      if (errors <= 20) begin
        $display("ERROR %0t: %s", $time, msg);
      end
    end
  endtask

  task automatic group_begin();
    group_errors = 0;
    group_checks = 0;
  endtask

  task automatic group_end(input string name);
    $display("%s %-52s %0d checks, %0d errors", (group_errors == 0) ? "PASS" : "FAIL", name,
             group_checks, group_errors);
  endtask

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  typedef struct {
    int                line;
    logic [LINE_W-1:0] data;
    longint            due;
  } pend_t;

  typedef struct {
    bit                mark;
    logic [KEY_W-1:0]  okey;
    int                window;
    int                first;
    int                line;
    bit                last;
    logic [LINE_W-1:0] data;
  } item_t;

  typedef struct {
    int               slot;
    logic [KEY_W-1:0] okey;
    int               first;
  } row_t;

  typedef enum int {
    RUN,
    QUIET,
    CONTROL,
    DONE
  } mode_e;

  logic           [LINE_W-1:0] model           [N_CLUSTERS] [LINES];
  int                          wr_pending      [N_CLUSTERS] [LINES];
  pend_t                       pipe            [N_CLUSTERS] [    $];
  pend_t                       expect_rd       [N_CLUSTERS] [    $];
  item_t                       expect_out      [N_CLUSTERS] [    $];
  int                          expect_free     [N_CLUSTERS] [    $];
  int                          free_slots      [N_CLUSTERS] [    $];
  row_t                        open_rows       [N_CLUSTERS] [    $];
  dsk_drain_req_t              control         [N_CLUSTERS] [    $];
  mode_e                       mode            [N_CLUSTERS];
  int                          l_add           [N_CLUSTERS];
  int                          window          [N_CLUSTERS];
  int                          ops_left        [N_CLUSTERS];
  int                          op_row          [N_CLUSTERS];
  int                          op_line         [N_CLUSTERS];
  bit                          op_active       [N_CLUSTERS];
  int                          marks_out       [N_CLUSTERS];
  int                          since_start     [N_CLUSTERS];
  int                          gap_max         [N_CLUSTERS];
  int                          mid_cluster;
  int                          mid_line;
  bit                          mid_row;
  longint                      cyc;
  int                          hold_cycles;
  longint                      last_write      [N_CLUSTERS] [LINES];
  longint                      last_read       [N_CLUSTERS] [LINES];
  bit                          slot_held       [N_CLUSTERS] [LINES];
  int                          same_line_seen  [        9];
  int                          evictions;
  int                          distance_seen   [        17];
  int                          busy_cycles;
  longint                      held_due        [N_CLUSTERS] [    $];
  logic           [LINE_W-1:0] prev_rd_data    [N_CLUSTERS];
  int                          held_offers;

  // stimulus settings
  int                          c_lines;
  int                          windows;
  int                          ops_per_window;
  int                          rows_per_window;
  int                          wb_ready_pct;
  int                          read_pct;
  int                          carry_pct;
  int                          evict_pct;
  bit                          one_bank;
  bit                          traffic;

  function automatic logic [LINE_W-1:0] rand_line();
    logic [LINE_W-1:0] v;
    for (int i = 0; i < LINE_W / 32; i++) begin
      v[i*32+:32] = $urandom();
    end
    return v;
  endfunction

  function automatic int min_marks_out();
    int lowest;
    lowest = marks_out[0];
    for (int c = 1; c < N_CLUSTERS; c++) begin
      if (marks_out[c] < lowest) begin
        lowest = marks_out[c];
      end
    end
    return lowest;
  endfunction

  // a line is read again only after the lane's same-line distance
  function automatic bit read_allowed(input int c, input int line);
    return (wr_pending[c][line] == 0) ||
           ((l_add[c] >= SAME_LINE_DIST) && (cyc - last_read[c][line] >= SAME_LINE_DIST));
  endfunction

  task automatic reset_model();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      for (int l = 0; l < LINES; l++) begin
        model[c][l]      = '0;
        wr_pending[c][l] = 0;
        last_write[c][l] = -100;
        last_read[c][l]  = -100;
        slot_held[c][l]  = 1'b0;
      end
      pipe[c].delete();
      expect_rd[c].delete();
      held_due[c].delete();
      expect_out[c].delete();
      expect_free[c].delete();
      free_slots[c].delete();
      open_rows[c].delete();
      control[c].delete();
      mode[c]        = DONE;
      window[c]      = 0;
      op_active[c]   = 1'b0;
      marks_out[c]   = 0;
      since_start[c] = 0;
      gap_max[c]     = 0;
    end
    mid_row = 1'b0;
  endtask

  // Slots start at multiples of c_lines, or of c_lines x BANKS to put every
  // row in bank 0.
  task automatic start_phase();
    int step;
    step        = one_bank ? c_lines * BANKS : c_lines;
    cfg         = '0;
    cfg.c_lines = LPR_W'(c_lines);
    cfg.k       = K_W'(c_lines * 16);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      free_slots[c].delete();
      for (int s = 0; s + c_lines <= LINES; s += step) begin
        free_slots[c].push_back(s);
      end
      free_slots[c].shuffle();
      l_add[c]       = 2 + ((c * 3) % 7);
      window[c]      = 0;
      mode[c]        = RUN;
      ops_left[c]    = ops_per_window;
      marks_out[c]   = 0;
      gap_max[c]     = 0;
      since_start[c] = 0;
    end
  endtask

  task automatic open_window(input int c);
    for (int i = 0; i < rows_per_window; i++) begin
      row_t row;
      if (free_slots[c].size() == 0) begin
        break;
      end
      row.slot  = free_slots[c].pop_front();
      row.okey  = {$urandom(), $urandom()};
      row.first = window[c];
      open_rows[c].push_back(row);
    end
  endtask

  // Window end: rows not carried drain, then the mark.
  task automatic close_window(input int c);
    row_t keep[$];
    bit final_window;
    final_window = (window[c] == windows - 1);
    foreach (open_rows[c][i]) begin
      if (!final_window && ($urandom_range(99) < carry_pct)) begin
        keep.push_back(open_rows[c][i]);
      end else begin
        dsk_drain_req_t d;
        d              = '0;
        d.slot         = SLOT_W'(open_rows[c][i].slot);
        d.okey         = open_rows[c][i].okey;
        d.window       = WIN_W'(window[c]);
        d.first_window = WIN_W'(open_rows[c][i].first);
        control[c].push_back(d);
      end
    end
    open_rows[c] = keep;
    begin
      dsk_drain_req_t m;
      m        = '0;
      m.mark   = 1'b1;
      m.window = WIN_W'(window[c]);
      m.last   = final_window;
      control[c].push_back(m);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lane, drain and merge models, one step per cycle
  // ---------------------------------------------------------------------------
  task automatic step_cluster(input int c);
    drain_valid[c] = 1'b0;

    // read data of two cycles back
    if ((expect_rd[c].size() > 0) && (expect_rd[c][0].due == cyc)) begin
      pend_t e;
      e = expect_rd[c].pop_front();
      check(rd_data[c] == e.data, $sformatf("cluster %0d line %0d read data mismatch", c, e.line));
    end

    // a read offered under hold is not performed, so the read data stays
    if ((held_due[c].size() > 0) && (held_due[c][0] == cyc)) begin
      void'(held_due[c].pop_front());
      check(rd_data[c] == prev_rd_data[c], $sformatf(
            "cluster %0d read offered under hold returned data", c));
    end
    prev_rd_data[c] = rd_data[c];

    // slot return
    if (slot_free_valid[c]) begin
      check(expect_free[c].size() > 0, $sformatf("cluster %0d unexpected slot free", c));
      if (expect_free[c].size() > 0) begin
        int s;
        s = expect_free[c].pop_front();
        check(int'(slot_free[c]) == s, $sformatf(
              "cluster %0d freed slot %0d, expected %0d", c, slot_free[c], s));
        // an evicted slot already belongs to its next row
        if (slot_held[c][s]) begin
          slot_held[c][s] = 1'b0;
        end else begin
          free_slots[c].push_back(s);
        end
      end
    end

    // write of a read issued l_add cycles back
    wr_valid[c] = 1'b0;
    if ((pipe[c].size() > 0) && (pipe[c][0].due == cyc)) begin
      pend_t p;
      p                = pipe[c].pop_front();
      wr_valid[c]      = 1'b1;
      wr[c].line       = SLOT_W'(p.line);
      wr[c].data       = p.data;
      model[c][p.line] = p.data;
      wr_pending[c][p.line]--;
      last_write[c][p.line] = cyc;
    end

    // reads
    rd_valid[c] = 1'b0;
    if (hold[c]) begin
      hold_cycles++;
    end
    if ((mode[c] == RUN) && traffic) begin
      if (!op_active[c] && (ops_left[c] > 0) && (open_rows[c].size() > 0)) begin
        op_active[c] = 1'b1;
        op_row[c]    = $urandom_range(open_rows[c].size() - 1);
        op_line[c]   = 0;
        // A victim drains in mid-window and its slot opens the next row at
        // once. The lane holds that row until the slot comes back.
        if ((control[c].size() == 0) && ($urandom_range(99) < evict_pct)) begin
          dsk_drain_req_t d;
          row_t row;
          row            = open_rows[c][op_row[c]];
          d              = '0;
          d.slot         = SLOT_W'(row.slot);
          d.okey         = row.okey;
          d.window       = WIN_W'(window[c]);
          d.first_window = WIN_W'(row.first);
          control[c].push_back(d);
          slot_held[c][row.slot] = 1'b1;
          row.okey = {$urandom(), $urandom()};
          row.first = window[c];
          open_rows[c][op_row[c]] = row;
          evictions++;
        end
      end
      // Like the lanes, the model offers its next read under hold as well.
      // The read is not performed and is offered again once hold is low.
      if (op_active[c] && hold[c] && !slot_held[c][open_rows[c][op_row[c]].slot]) begin
        int line;
        line = open_rows[c][op_row[c]].slot + op_line[c];
        if (read_allowed(c, line)) begin
          rd_valid[c] = 1'b1;
          rd_line[c]  = SLOT_W'(line);
          held_due[c].push_back(cyc + 2);
          held_offers++;
        end
      end
      if (op_active[c] && !hold[c] && ($urandom_range(99) < read_pct) &&
          !slot_held[c][open_rows[c][op_row[c]].slot]) begin
        int line;
        line = open_rows[c][op_row[c]].slot + op_line[c];
        if (read_allowed(c, line)) begin
          pend_t p;
          pend_t e;
          rd_valid[c] = 1'b1;
          rd_line[c]  = SLOT_W'(line);
          if ((last_write[c][line] >= 0) && (cyc - last_write[c][line] <= 16)) begin
            distance_seen[cyc-last_write[c][line]]++;
          end
          if (cyc - last_read[c][line] <= 8) begin
            same_line_seen[cyc-last_read[c][line]]++;
          end
          last_read[c][line] = cyc;
          e.line = line;
          e.data = model[c][line];
          e.due  = cyc + 2;
          expect_rd[c].push_back(e);
          p.line = line;
          p.data = rand_line();
          p.due  = cyc + l_add[c];
          pipe[c].push_back(p);
          wr_pending[c][line]++;
          busy_cycles++;
          op_line[c]++;
          if (op_line[c] == c_lines) begin
            op_active[c] = 1'b0;
            ops_left[c]--;
          end
        end
      end
      if ((ops_left[c] == 0) && !op_active[c]) begin
        close_window(c);
        mode[c] = QUIET;
      end
    end

    // An eviction goes during the window once its slot has no write owed.
    // Window-end items wait for an empty adder pipeline.
    if ((mode[c] == RUN) && (control[c].size() > 0) && !control[c][0].mark) begin
      bit owed;
      owed = 1'b0;
      for (int j = 0; j < c_lines; j++) begin
        if (wr_pending[c][int'(control[c][0].slot)+j] != 0) begin
          owed = 1'b1;
        end
      end
      if (!owed) begin
        drain_valid[c] = 1'b1;
        drain[c]       = control[c][0];
      end
    end
    if ((mode[c] == QUIET) && (pipe[c].size() == 0)) begin
      mode[c] = CONTROL;
    end
    if (mode[c] == CONTROL) begin
      if (control[c].size() > 0) begin
        drain_valid[c] = 1'b1;
        drain[c]       = control[c][0];
      end else if (window[c] == windows - 1) begin
        mode[c] = DONE;
      end else begin
        window[c]++;
        ops_left[c] = ops_per_window;
        open_window(c);
        mode[c] = RUN;
      end
    end
    // drain request taken at the end of this cycle
    if (drain_valid[c] && drain_ready[c]) begin
      dsk_drain_req_t d;
      d = control[c].pop_front();
      if (d.mark) begin
        item_t it;
        it.mark   = 1'b1;
        it.okey   = '0;
        it.window = int'(d.window);
        it.first  = 0;
        it.line   = 0;
        it.last   = d.last;
        it.data   = '0;
        expect_out[c].push_back(it);
      end else begin
        for (int j = 0; j < c_lines; j++) begin
          item_t it;
          it.mark   = 1'b0;
          it.okey   = d.okey;
          it.window = int'(d.window);
          it.first  = int'(d.first_window);
          it.line   = j;
          it.last   = (j == c_lines - 1);
          it.data   = model[c][int'(d.slot)+j];
          expect_out[c].push_back(it);
          model[c][int'(d.slot)+j] = '0;
        end
        expect_free[c].push_back(int'(d.slot));
      end
    end
  endtask

  // merge side checks
  task automatic step_output();
    wb_ready = ($urandom_range(99) < wb_ready_pct);
    if (wb_valid && wb_ready) begin
      int    c;
      item_t e;
      c = int'(wb.cluster);
      check(expect_out[c].size() > 0, $sformatf("cluster %0d sent an unexpected item", c));
      if (expect_out[c].size() > 0) begin
        e = expect_out[c].pop_front();
        check((wb.mark == e.mark) && (int'(wb.window) == e.window) && (wb.last == e.last),
              $sformatf("cluster %0d item kind, window or last wrong", c));
        if (!e.mark) begin
          check((wb.okey == e.okey) && (int'(wb.line) == e.line) && (wb.data == e.data) &&
                (int'(wb.first_window) == e.first), $sformatf(
                "cluster %0d drained line %0d wrong", c, e.line));
        end
      end
      if (mid_row) begin
        check((c == mid_cluster) && !wb.mark && (int'(wb.line) == mid_line + 1),
              "lines of one row not consecutive");
      end else begin
        // a row starts: every cluster has passed MARK(first window - 1)
        if (!wb.mark && (wb.line == '0)) begin
          check(int'(wb.first_window) <= min_marks_out(), $sformatf(
                "row with first window %0d before every MARK(%0d)", wb.first_window,
                int'(wb.first_window) - 1));
        end
      end
      mid_row     = !wb.mark && !wb.last;
      mid_cluster = c;
      mid_line    = int'(wb.line);
      if (wb.mark) begin
        marks_out[c]++;
      end
    end
  endtask

  // Round robin, seen at the arbiter: while a cluster offers a row or mark
  // that may go, at most N_CLUSTERS - 1 others start before it.
  always @(negedge clk) begin
    if (rst_n && traffic && u_dut.take && !u_dut.lock_r) begin
      for (int o = 0; o < N_CLUSTERS; o++) begin
        if ((o != int'(u_dut.pick_idx)) && u_dut.head_eligible[o]) begin
          since_start[o]++;
        end
      end
      if (since_start[u_dut.pick_idx] > gap_max[u_dut.pick_idx]) begin
        gap_max[u_dut.pick_idx] = since_start[u_dut.pick_idx];
      end
      since_start[u_dut.pick_idx] = 0;
    end
  end

  int reset_bad;

  // ---------------------------------------------------------------------------
  // First-window rule, directed
  // ---------------------------------------------------------------------------
  typedef struct {
    int  cluster;
    bit  mark;
    int  first;
  } seen_t;

  bit    gate_test;
  seen_t gate_seen[$];

  always @(posedge clk) begin
    if (gate_test && wb_valid && wb_ready) begin
      seen_t item;
      item.cluster = int'(wb.cluster);
      item.mark    = wb.mark;
      item.first   = int'(wb.first_window);
      gate_seen.push_back(item);
    end
  end

  function automatic bit gate_has(input int cluster, input bit mark, input int first);
    foreach (gate_seen[i]) begin
      if ((gate_seen[i].cluster == cluster) && (gate_seen[i].mark == mark) &&
          (mark || (gate_seen[i].first == first))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic send_req(input int c, input bit mark, input int slot, input int win,
                          input int first, input bit last);
    dsk_drain_req_t d;
    d              = '0;
    d.mark         = mark;
    d.slot         = SLOT_W'(slot);
    d.okey         = KEY_W'(slot + 1);
    d.window       = WIN_W'(win);
    d.first_window = WIN_W'(first);
    d.last         = last;
    #0.2;
    drain_valid[c] = 1'b1;
    drain[c]       = d;
    #0.5;
    while (!drain_ready[c]) begin
      @(posedge clk);
      #0.5;
    end
    @(posedge clk);
    #0.2;
    drain_valid[c] = 1'b0;
  endtask

  // A row whose partial opened in window 1 waits until every cluster has
  // passed MARK(0), and a row of window 0 goes at once.
  task automatic first_window_gate();
    group_begin();
    flush = 1'b1;
    @(posedge clk);
    #0.2;
    flush = 1'b0;
    reset_model();
    cfg         = '0;
    cfg.c_lines = LPR_W'(1);
    wb_ready    = 1'b1;
    gate_seen.delete();
    gate_test = 1'b1;
    send_req(0, 1'b1, 0, 0, 0, 1'b0);
    send_req(0, 1'b0, 8, 1, 1, 1'b0);
    send_req(2, 1'b0, 4, 0, 0, 1'b0);
    repeat (30) @(posedge clk);
    check(gate_has(0, 1'b1, 0), "MARK(0) of cluster 0 did not pass");
    check(gate_has(2, 1'b0, 0), "row with first window 0 was held");
    check(!gate_has(0, 1'b0, 1), "row with first window 1 went before any other MARK(0)");
    for (int c = 2; c < N_CLUSTERS; c++) begin
      send_req(c, 1'b1, 0, 0, 0, 1'b0);
    end
    repeat (30) @(posedge clk);
    check(!gate_has(0, 1'b0, 1), "row with first window 1 went before MARK(0) of cluster 1");
    send_req(1, 1'b1, 0, 0, 0, 1'b0);
    repeat (20) @(posedge clk);
    check(gate_has(0, 1'b0, 1), "row with first window 1 held after every MARK(0)");
    check(gate_seen.size() == N_CLUSTERS + 2, $sformatf("%0d items at the output, expected %0d",
          gate_seen.size(), N_CLUSTERS + 2));

    for (int c = 0; c < N_CLUSTERS; c++) begin
      send_req(c, 1'b1, 0, 1, 0, 1'b1);
    end
    repeat (20) @(posedge clk);
    gate_test = 1'b0;
    wb_ready  = 1'b0;
    check(!wb_valid, "output valid after the last mark");
    group_end("first-window rule, directed");
  endtask

  // The stall event leaves the unit a cycle after the stall.
  logic stall_event;

  initial begin
    stall_event = 1'b0;
    forever begin
      @(posedge clk);
      #0.1;
      cyc++;
      if (!rst_n) begin
        if ((|hold) || (|drain_ready) || (|slot_free_valid) || wb_valid) begin
          reset_bad++;
        end
        stall_event = 1'b0;
      end else if (traffic) begin
        for (int c = 0; c < N_CLUSTERS; c++) begin
          step_cluster(c);
        end
        step_output();
        #0.1;
        check(perf_stall_drain == stall_event, "stall counter event wrong");
        stall_event = wb_valid && !wb_ready;
      end else begin
        stall_event = wb_valid && !wb_ready;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  function automatic bit phase_done();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if ((mode[c] != DONE) || (expect_out[c].size() > 0) || (expect_free[c].size() > 0)
          || (pipe[c].size() > 0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic run_phase(input string name);
    longint start;
    group_begin();
    hold_cycles = 0;
    busy_cycles = 0;
    start_phase();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      open_window(c);
    end
    traffic = 1'b1;
    start   = cyc;
    while (!phase_done() && (cyc - start < TIMEOUT)) begin
      @(posedge clk);
    end
    check(phase_done(), $sformatf("%s: traffic did not finish", name));
    repeat (4) @(posedge clk);
    traffic = 1'b0;
    check(!wb_valid, "output valid after the last item");
    begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        check(gap_max[c] <= N_CLUSTERS - 1, $sformatf("cluster %0d waited %0d turns", c, gap_max[c]
              ));
      end
    end
    group_end($sformatf("%s (%0d cycles, hold %0d)", name, cyc - start, hold_cycles));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 23;
    end
    void'($urandom(seed));
    errors      = 0;
    checks      = 0;
    reset_bad   = 0;
    cyc         = 0;
    traffic     = 1'b0;
    rst_n       = 1'b0;
    flush       = 1'b0;
    cfg         = '0;
    cfg.c_lines = LPR_W'(1);
    rd_valid    = '0;
    rd_line     = '0;
    wr_valid    = '0;
    wr          = '0;
    drain_valid = '0;
    drain       = '0;
    wb_ready    = 1'b0;
    one_bank    = 1'b0;
    reset_model();
    for (int d = 0; d <= 16; d++) begin
      distance_seen[d] = 0;
    end
    for (int d = 0; d <= 8; d++) begin
      same_line_seen[d] = 0;
    end
    evictions = 0;
    evict_pct = 0;
    gate_test = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // random traffic at several row sizes
    windows         = 6;
    ops_per_window  = 60;
    rows_per_window = 10;
    wb_ready_pct    = 60;
    read_pct        = 80;
    carry_pct       = 20;
    evict_pct       = 4;
    c_lines         = 8;
    run_phase("random, k=128, drains in traffic");
    c_lines = 1;
    run_phase("random, k=16");
    c_lines         = 3;
    rows_per_window = 6;
    run_phase("random, k=48");
    c_lines         = 32;
    rows_per_window = 2;
    ops_per_window  = 8;
    run_phase("random, k=512");

    // every row in bank 0, reads every cycle: buffer full, hold, stolen cycles
    c_lines         = 1;
    one_bank        = 1'b1;
    rows_per_window = 16;
    ops_per_window  = 200;
    read_pct        = 100;
    wb_ready_pct    = 30;
    held_offers     = 0;
    run_phase("bank conflicts, hold and drain steals");
    check(held_offers > 0, "no read was offered under hold");
    $display("%0d reads offered under hold and not performed", held_offers);
    rows_per_window = 9;
    read_pct        = 75;
    wb_ready_pct    = 80;
    run_phase("bank conflicts, short reuse distance");
    one_bank        = 1'b0;

    // all clusters backlogged with one-line rows, output always ready
    c_lines         = 1;
    windows         = 1;
    rows_per_window = 40;
    ops_per_window  = 40;
    read_pct        = 100;
    wb_ready_pct    = 100;
    carry_pct       = 0;
    run_phase("round-robin between clusters");

    // flush in mid-traffic, then every slot must read as zero
    group_begin();
    windows         = 4;
    ops_per_window  = 60;
    rows_per_window = 10;
    read_pct        = 80;
    wb_ready_pct    = 60;
    carry_pct       = 20;
    c_lines         = 2;
    start_phase();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      open_window(c);
    end
    traffic = 1'b1;
    repeat (300) @(posedge clk);
    traffic = 1'b0;
    #0.2;
    rd_valid    = '0;
    wr_valid    = '0;
    drain_valid = '0;
    flush       = 1'b1;
    @(posedge clk);
    #0.2;
    flush = 1'b0;
    reset_model();
    check(!wb_valid, "output valid after flush");
    group_end("flush in mid-traffic");
    run_phase("traffic after flush, zero starts");

    // reset in mid-traffic, read and drain in the first cycle after it
    group_begin();
    start_phase();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      open_window(c);
    end
    traffic = 1'b1;
    repeat (300) @(posedge clk);
    traffic = 1'b0;
    #0.2;
    rd_valid    = '0;
    wr_valid    = '0;
    drain_valid = '0;
    rst_n       = 1'b0;
    repeat (4) @(posedge clk);
    #0.2;
    reset_model();
    check(reset_bad == 0, $sformatf("%0d reset cycles with a valid or ready output", reset_bad));
    rst_n          = 1'b1;
    rd_valid[0]    = 1'b1;
    rd_line[0]     = SLOT_W'(5);
    drain_valid[1] = 1'b1;
    drain[1]       = '0;
    drain[1].mark  = 1'b1;
    drain[1].last  = 1'b1;
    #0.5;
    check(drain_ready[1], "drain request not taken in the first cycle after reset");
    @(posedge clk);
    #0.2;
    rd_valid    = '0;
    drain_valid = '0;
    @(posedge clk);
    #0.2;
    check(rd_data[0] == '0, "line read in the first cycle after reset is not zero");
    wb_ready = 1'b1;
    repeat (8) @(posedge clk);
    #0.2;
    wb_ready = 1'b0;
    group_end("reset in mid-traffic, first-cycle access");
    for (int c = 0; c < N_CLUSTERS; c++) begin
      marks_out[c] = 0;
    end
    run_phase("traffic after reset");

    first_window_gate();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      marks_out[c] = 0;
    end
    run_phase("traffic after the first-window test");

    // same-line reads at the forwarding distance
    group_begin();
    for (int d = SAME_LINE_DIST; d <= 8; d++) begin
      check(same_line_seen[d] > 0, $sformatf("no line read again %0d cycles after its read", d));
    end
    check(evictions > 0, "no slot was drained and reused inside a window");
    begin
      string counts;
      counts = "";
      for (int d = 1; d <= 8; d++) begin
        counts = {counts, $sformatf(" %0d", same_line_seen[d])};
      end
      $display("same-line read distance counts 1 to 8:%s, %0d slots reused after a drain", counts,
               evictions);
    end
    group_end("back-to-back reads of one line, slot reuse");

    // read-after-write distances, 0 meaning a read in the cycle of the write
    group_begin();
    for (int d = 0; d <= 8; d++) begin
      check(distance_seen[d] > 0, $sformatf("no read %0d cycles after a write to its line", d));
    end
    begin
      string counts;
      counts = "";
      for (int d = 0; d <= 16; d++) begin
        counts = {counts, $sformatf(" %0d", distance_seen[d])};
      end
      $display("read-after-write distance counts 0 to 16:%s", counts);
    end
    group_end("reads at write distances 0 to 8");

    $display("tb_acc: %0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $fatal(1, "tb_acc failed");
    end
    $finish;
  end

  // Cycle watchdog: a hang fails the test rather than running into the
  // wall-clock limit of the caller.
  longint watchdog_cycles = 0;
  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles > longint'(200000)) $fatal(1, "tb_acc: cycle watchdog expired");
  end

endmodule
