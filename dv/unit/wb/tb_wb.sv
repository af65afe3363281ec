// =============================================================================
// tb_wb.sv : dsk_wb testbench with C memory responder and model
// =============================================================================

`timescale 1ns / 1ps

module tb_wb;
  import dsk_pkg::*;

  localparam int unsigned N_CLUSTERS = 8;
  localparam int unsigned MERGE_LINES = 512;
  localparam logic [31:0] GUARD = 32'hDEAD_BEEF;
  localparam logic [31:0] QNAN = 32'h7FC0_0000;
  localparam longint TIMEOUT = 400000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic         clk;
  logic         rst_n;
  dsk_job_cfg_t cfg;
  logic         job_start;
  logic         stop;
  logic         flush;
  logic         drain_valid;
  logic         drain_ready;
  dsk_drain_t   drain;
  logic         rd_req_valid;
  logic         rd_req_ready;
  dsk_mreq_t    rd_req;
  logic         rd_rsp_valid;
  dsk_rrsp_t    rd_rsp;
  logic         wr_req_valid;
  logic         wr_req_ready;
  dsk_mreq_t    wr_req;
  logic         wr_dat_valid;
  logic         wr_dat_ready;
  dsk_wdat_t    wr_dat;
  logic         wr_rsp_valid;
  dsk_wrsp_t    wr_rsp;
  logic         job_done;
  logic         perf_merge_write;

  initial clk = 1'b0;
  always #1 clk = !clk;

  dsk_wb #(
      .N_CLUSTERS (N_CLUSTERS),
      .MERGE_LINES(MERGE_LINES)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_job_start       (job_start),
      .i_stop            (stop),
      .i_flush           (flush),
      .i_drain_valid     (drain_valid),
      .o_drain_ready     (drain_ready),
      .i_drain           (drain),
      .o_rd_req_valid    (rd_req_valid),
      .i_rd_req_ready    (rd_req_ready),
      .o_rd_req          (rd_req),
      .i_rd_rsp_valid    (rd_rsp_valid),
      .i_rd_rsp          (rd_rsp),
      .o_wr_req_valid    (wr_req_valid),
      .i_wr_req_ready    (wr_req_ready),
      .o_wr_req          (wr_req),
      .o_wr_dat_valid    (wr_dat_valid),
      .i_wr_dat_ready    (wr_dat_ready),
      .o_wr_dat          (wr_dat),
      .i_wr_rsp_valid    (wr_rsp_valid),
      .i_wr_rsp          (wr_rsp),
      .o_job_done        (job_done),
      .o_perf_merge_write(perf_merge_write)
  );

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------
  int errors;
  int checks;
  int group_errors;
  int group_checks;

  task automatic fail(input string msg);
    errors++;
    group_errors++;
    if (errors <= 20) begin
      $display("ERROR %0t: %s", $time, msg);
    end
  endtask

  task automatic check(input bit ok, input string msg);
    checks++;
    group_checks++;
    if (!ok) begin
      fail(msg);
    end
  endtask

  task automatic group_begin();
    group_errors = 0;
    group_checks = 0;
  endtask

  task automatic group_end(input string name);
    $display("%s %-44s %0d checks, %0d errors", (group_errors == 0) ? "PASS" : "FAIL", name,
             group_checks, group_errors);
  endtask

  // ---------------------------------------------------------------------------
  // FP32 and INT32 reference
  // ---------------------------------------------------------------------------
  // Sums are formed in double, which holds any two-term FP32 sum closely
  // enough that the second rounding to FP32 is the correctly rounded result.
  function automatic real pow2(input int n);
    return $bitstoreal({1'b0, 11'(n + 1023), 52'd0});
  endfunction

  function automatic real f32_to_real(input logic [31:0] f);
    real m;
    if (f[30:23] == 8'd0) begin
      m = real'(f[22:0]) * pow2(-149);
    end else begin
      m = (real'(f[22:0]) + 8388608.0) * pow2(int'(f[30:23]) - 150);
    end
    return f[31] ? -m : m;
  endfunction

  function automatic logic [31:0] real_to_f32(input real x);
    logic            [63:0] d;
    logic                   s;
    int                     e;
    int                     shift;
    longint unsigned        m;
    longint unsigned        q;
    longint unsigned        rem;
    longint unsigned        half;
    d = $realtobits(x);
    s = d[63];
    if (d[62:52] == 11'd0) begin
      return {s, 31'd0};
    end
    e = int'(d[62:52]) - 1023;
    m = {11'd0, 1'b1, d[51:0]};
    if (e > 127) begin
      return {s, 8'hFF, 23'd0};
    end
    shift = (e >= -126) ? 29 : 29 + (-126 - e);
    if (shift > 54) begin
      return {s, 31'd0};
    end
    q    = m >> shift;
    rem  = m & ((64'd1 << shift) - 64'd1);
    half = 64'd1 << (shift - 1);
    if ((rem > half) || ((rem == half) && q[0])) begin
      q++;
    end
    if (e >= -126) begin
      if (q == (64'd1 << 24)) begin
        q = q >> 1;
        e++;
      end
      if (e > 127) begin
        return {s, 8'hFF, 23'd0};
      end
      return {s, 8'(e + 127), q[22:0]};
    end
    return {s, q[30:0]};
  endfunction

  function automatic bit is_nan(input logic [31:0] f);
    return (f[30:23] == 8'hFF) && (f[22:0] != 23'd0);
  endfunction

  function automatic bit is_inf(input logic [31:0] f);
    return (f[30:23] == 8'hFF) && (f[22:0] == 23'd0);
  endfunction

  function automatic logic [31:0] fp32_add(input logic [31:0] a, input logic [31:0] b);
    real x;
    if (is_nan(a) || is_nan(b)) begin
      return QNAN;
    end
    if (is_inf(a) && is_inf(b)) begin
      return (a[31] == b[31]) ? a : QNAN;
    end
    if (is_inf(a)) begin
      return a;
    end
    if (is_inf(b)) begin
      return b;
    end
    x = f32_to_real(a) + f32_to_real(b);
    if (x == 0.0) begin
      return {a[31] & b[31], 31'd0};
    end
    return real_to_f32(x);
  endfunction

  function automatic logic [31:0] model_add(input bit int_mode, input logic [31:0] a,
                                            input logic [31:0] b);
    return int_mode ? (a + b) : fp32_add(a, b);
  endfunction

  function automatic bit same_value(input bit int_mode, input logic [31:0] expect_v,
                                    input logic [31:0] got);
    if (!int_mode && is_nan(expect_v)) begin
      return is_nan(got);
    end
    return expect_v == got;
  endfunction

  function automatic logic [31:0] rand_f32();
    int unsigned sel;
    logic [31:0] v;
    sel = $urandom_range(99);
    v   = $urandom();
    if (sel < 60) begin
      v[30:23] = 8'(110 + $urandom_range(40));
    end else if (sel < 70) begin
      v[30:23] = 8'd0;
    end else if (sel < 74) begin
      v[30:23] = 8'(1 + $urandom_range(2));
    end else if (sel < 78) begin
      v[30:0] = 31'd0;
    end else if (sel < 81) begin
      v[30:0] = {8'hFF, 23'd0};
    end else if (sel < 83) begin
      v[30:23] = 8'hFF;
      v[22]    = 1'b1;
    end else if (sel < 90) begin
      v[30:23] = 8'(250 + $urandom_range(4));
    end
    return v;
  endfunction

  // ---------------------------------------------------------------------------
  // Adder lane against the model
  // ---------------------------------------------------------------------------
  logic        lane_int;
  logic [31:0] lane_a;
  logic [31:0] lane_b;
  logic [31:0] lane_sum;

  dsk_wb_fadd u_lane (
      .i_clk(clk),
      .i_en (1'b1),
      .i_int(lane_int),
      .i_a  (lane_a),
      .i_b  (lane_b),
      .o_sum(lane_sum)
  );

  task automatic lane_case(input bit int_mode, input logic [31:0] a, input logic [31:0] b);
    logic [31:0] expect_v;
    @(posedge clk);
    lane_int <= int_mode;
    lane_a   <= a;
    lane_b   <= b;
    expect_v = model_add(int_mode, a, b);
    repeat (4) @(posedge clk);
    #0.1;
    check(same_value(int_mode, expect_v, lane_sum), $sformatf(
          "lane %h + %h: got %h expected %h", a, b, lane_sum, expect_v));
  endtask

  task automatic test_lane();
    logic [31:0] a;
    logic [31:0] b;
    int          pairs;
    group_begin();
    lane_case(0, 32'h3F80_0000, 32'hBF80_0000);
    lane_case(0, 32'h8000_0000, 32'h8000_0000);
    lane_case(0, 32'h0000_0000, 32'h8000_0000);
    lane_case(0, 32'h7F80_0000, 32'hFF80_0000);
    lane_case(0, 32'h7F80_0000, 32'h7F80_0000);
    lane_case(0, 32'hFF80_0000, 32'h3F80_0000);
    lane_case(0, 32'h7FC0_0001, 32'h3F80_0000);
    lane_case(0, 32'h7F7F_FFFF, 32'h7F7F_FFFF);
    lane_case(0, 32'h7F7F_FFFF, 32'h7380_0000);
    lane_case(0, 32'h0000_0001, 32'h0000_0001);
    lane_case(0, 32'h007F_FFFF, 32'h0000_0001);
    lane_case(0, 32'h0080_0000, 32'h8000_0001);
    lane_case(0, 32'h3F80_0000, 32'h3380_0000);
    lane_case(0, 32'h3F80_0000, 32'h3380_0001);
    lane_case(0, 32'h3F80_0001, 32'h3380_0000);
    lane_case(0, 32'h3F80_0000, 32'hB300_0000);
    lane_case(0, 32'h4B80_0000, 32'hBF80_0000);
    lane_case(1, 32'h7FFF_FFFF, 32'h0000_0001);
    lane_case(1, 32'h8000_0000, 32'hFFFF_FFFF);
    if (!$value$plusargs("lane_pairs=%d", pairs)) begin
      pairs = 20000;
    end
    for (int i = 0; i < pairs; i++) begin
      a = rand_f32();
      b = rand_f32();
      if ((i % 4) == 1) begin
        b = {!a[31], a[30:23], a[22:0] ^ 23'($urandom_range(7))};
      end else if ((i % 4) == 2) begin
        b[30:23] = a[30:23] - 8'($urandom_range(30));
      end
      lane_case((i % 16) == 3, a, b);
    end
    group_end($sformatf("adder lane: specials and %0d random pairs", pairs));
  endtask

  // ---------------------------------------------------------------------------
  // Row address unit against the model
  // ---------------------------------------------------------------------------
  logic              addr_in_valid;
  logic [       5:0] addr_in_entry;
  logic [ KEY_W-1:0] addr_in_okey;
  logic [ADDR_W-1:0] addr_in_base;
  logic [ADDR_W-1:0] addr_in_stride;
  logic              addr_out_valid;
  logic [       5:0] addr_out_entry;
  logic [ADDR_W-1:0] addr_out;

  dsk_wb_addr #(
      .ENT_W(6)
  ) u_addr (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_flush (1'b0),
      .i_valid (addr_in_valid),
      .i_entry (addr_in_entry),
      .i_okey  (addr_in_okey),
      .i_base  (addr_in_base),
      .i_stride(addr_in_stride),
      .o_valid (addr_out_valid),
      .o_entry (addr_out_entry),
      .o_addr  (addr_out)
  );

  task automatic test_addr();
    logic [ADDR_W-1:0] expect_q[$];
    logic [       5:0] entry_q [$];
    int                issued;
    group_begin();
    issued = 0;
    addr_in_base = {$urandom(), $urandom()};
    while ((issued < 5000) || (expect_q.size() > 0)) begin
      @(posedge clk);
      #0.1;
      if (addr_out_valid) begin
        check((expect_q.size() > 0) && (addr_out == expect_q[0]) && (addr_out_entry == entry_q[0]),
              $sformatf("address %h, expected %h", addr_out, expect_q[0]));
        void'(expect_q.pop_front());
        void'(entry_q.pop_front());
      end
      addr_in_valid = (issued < 5000) && ($urandom_range(3) != 0);
      if (addr_in_valid) begin
        addr_in_entry  = 6'($urandom());
        addr_in_okey   = {$urandom(), $urandom()};
        addr_in_stride = {$urandom(), $urandom()};
        if ((issued % 3) == 0) begin
          addr_in_okey   = addr_in_okey >> $urandom_range(47);
          addr_in_stride = addr_in_stride >> $urandom_range(63);
        end
        expect_q.push_back(addr_in_base + ADDR_W'(addr_in_okey) * addr_in_stride);
        entry_q.push_back(addr_in_entry);
        issued++;
      end
    end
    addr_in_valid = 1'b0;
    group_end("row address: base + key x stride, 5000 cases");
  endtask

  // ---------------------------------------------------------------------------
  // Job description and C memory
  // ---------------------------------------------------------------------------
  class merge_c;
    int          row;
    int          first;
    int          window;
    int          cluster;
    logic [31:0] data    [];
  endclass

  logic            [31:0] cmem                [longint unsigned];
  merge_c                 merges              [         $];
  int                     row_merges          [int]              [ $];
  int                     cl_items            [N_CLUSTERS]       [ $];
  logic            [31:0] c_model             [int]              [];
  int                     job_k;
  int                     job_lines;
  int                     job_rows;
  bit                     job_int;
  longint unsigned        job_base;
  longint unsigned        job_stride;

  // memory behaviour
  int                     rd_latency;
  int                     rd_jitter;
  int                     b_latency;
  int                     ready_pct;
  int                     rsp_gap_pct;
  bit                     out_of_order;
  int                     drain_gap_pct;
  int                     skew                [N_CLUSTERS];

  // per-row progress
  int                     row_reads           [int];
  int                     row_writes          [int];
  int                     row_bresp           [int];
  int                     total_bresp;
  int                     total_perf;
  int                     err_pct;
  int                     n_dropped;
  int                     total_lines_written;

  function automatic longint unsigned word_addr(input int row, input int word);
    return (job_base + longint'(row) * job_stride) / 4 + longint'(word);
  endfunction

  // ---------------------------------------------------------------------------
  // Read responder
  // ---------------------------------------------------------------------------
  class rd_burst_c;
    int                  row;
    int                  tag;
    longint              ready_at;
    int                  order    [ $];
    int                  err_beat;
    logic   [LINE_W-1:0] beats    [];
  endclass

  rd_burst_c rd_q[$];
  longint    cycle;

  function automatic int addr_row(input longint unsigned addr);
    longint unsigned offset;
    if (addr < job_base) begin
      return -1;
    end
    offset = addr - job_base;
    if ((offset % job_stride) != 0) begin
      return -1;
    end
    if ((offset / job_stride) >= longint'(job_rows)) begin
      return -1;
    end
    return int'(offset / job_stride);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_q.delete();
      rd_rsp_valid <= 1'b0;
      rd_req_ready <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        automatic rd_burst_c burst;
        automatic int row;
        row = addr_row(rd_req.addr);
        check(row >= 0, $sformatf("read address %h is not a C row", rd_req.addr));
        check(int'(rd_req.len) == job_lines - 1, "read length is not the row length");
        if (row >= 0) begin
          // the row's earlier merge must have its write response
          check(row_reads[row] == row_bresp[row], $sformatf(
                "row %0d read before the write response of its earlier merge", row));
          row_reads[row]++;
          burst          = new();
          burst.row      = row;
          burst.tag      = int'(rd_req.tag);
          burst.ready_at = cycle + rd_latency + $urandom_range(rd_jitter);
          burst.beats    = new[job_lines];
          for (int j = 0; j < job_lines; j++) begin
            for (int w = 0; w < LANES; w++) begin
              burst.beats[j][w*32+:32] = cmem.exists(word_addr(row, j * LANES + w)) ?
                  cmem[word_addr(row, j*LANES+w)] : 32'd0;
            end
            burst.order.push_back(j);
          end
          if (out_of_order) begin
            burst.order.shuffle();
          end
          // a read error drops the merge, so the model skips it
          burst.err_beat = -1;
          if ($urandom_range(99) < err_pct) begin
            burst.err_beat = $urandom_range(job_lines - 1);
            n_dropped++;
          end
          rd_q.push_back(burst);
        end
      end
      rd_req_ready <= ($urandom_range(99) < ready_pct);

      rd_rsp_valid <= 1'b0;
      if ($urandom_range(99) >= rsp_gap_pct) begin
        automatic int ready_idx[$];
        for (int i = 0; i < rd_q.size(); i++) begin
          if (rd_q[i].ready_at <= cycle) begin
            ready_idx.push_back(i);
            if (!out_of_order) begin
              break;
            end
          end
        end
        if (ready_idx.size() > 0) begin
          automatic int pick;
          automatic int beat;
          automatic dsk_rrsp_t rsp_out;
          pick         = ready_idx[$urandom_range(ready_idx.size()-1)];
          beat         = rd_q[pick].order.pop_front();
          rsp_out      = '0;
          rsp_out.tag  = TAG_W'(rd_q[pick].tag);
          rsp_out.beat = LEN_W'(beat);
          rsp_out.last = (rd_q[pick].order.size() == 0);
          rsp_out.err  = (beat == rd_q[pick].err_beat);
          if (rsp_out.last && (rd_q[pick].err_beat >= 0)) begin
            row_writes[rd_q[pick].row]++;
            row_bresp[rd_q[pick].row]++;
          end
          rsp_out.data = rd_q[pick].beats[beat];
          rd_rsp_valid <= 1'b1;
          rd_rsp       <= rsp_out;
          if (rd_q[pick].order.size() == 0) begin
            rd_q.delete(pick);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write responder
  // ---------------------------------------------------------------------------
  class wr_burst_c;
    int row;
    int tag;
    int beats;
  endclass

  class b_rsp_c;
    int     row;
    int     tag;
    longint ready_at;
  endclass

  wr_burst_c aw_q[$];
  dsk_wdat_t w_q[$];
  b_rsp_c    b_q[$];

  task automatic apply_write(input wr_burst_c burst);
    int            idx;
    merge_c        m;
    logic   [31:0] word;
    int            row;
    row = burst.row;
    check(row_writes[row] < row_merges[row].size(), $sformatf("extra write to row %0d", row));
    if (row_writes[row] >= row_merges[row].size()) begin
      return;
    end
    idx = row_merges[row][row_writes[row]];
    m   = merges[idx];
    for (int w = 0; w < job_k; w++) begin
      c_model[row][w] = model_add(job_int, c_model[row][w], m.data[w]);
    end
    for (int j = 0; j < burst.beats; j++) begin
      dsk_wdat_t beat;
      logic [STRB_W-1:0] strb_expect;
      beat = w_q.pop_front();
      strb_expect = '0;
      for (int w = 0; w < LANES; w++) begin
        if (j * LANES + w < job_k) begin
          strb_expect[w*4+:4] = 4'hF;
        end
      end
      check(beat.strb == strb_expect, $sformatf(
            "row %0d beat %0d strobes %h expected %h", row, j, beat.strb, strb_expect));
      check(beat.last == (j == burst.beats - 1), "write last flag misplaced");
      for (int w = 0; w < LANES; w++) begin
        if (beat.strb[w*4+:4] != 4'h0) begin
          cmem[word_addr(row, j*LANES+w)] = beat.data[w*32+:32];
        end
      end
      total_lines_written++;
    end
    // each write must carry the sum of C_in and the merges up to this window
    for (int w = 0; w < job_k; w++) begin
      word = cmem[word_addr(row, w)];
      if (!same_value(job_int, c_model[row][w], word)) begin
        check(0, $sformatf(
              "row %0d window %0d word %0d: got %h expected %h",
              row,
              m.window,
              w,
              word,
              c_model[row][w]
              ));
        break;
      end
    end
    check(1, "row write");
    row_writes[row]++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      wr_req_ready <= 1'b0;
      wr_dat_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        automatic wr_burst_c burst;
        burst       = new();
        burst.row   = addr_row(wr_req.addr);
        burst.tag   = int'(wr_req.tag);
        burst.beats = int'(wr_req.len) + 1;
        check(burst.row >= 0, $sformatf("write address %h is not a C row", wr_req.addr));
        check(burst.beats == job_lines, "write length is not the row length");
        if (burst.row >= 0) begin
          aw_q.push_back(burst);
        end
      end
      if (wr_dat_valid && wr_dat_ready) begin
        w_q.push_back(wr_dat);
      end
      while ((aw_q.size() > 0) && (w_q.size() >= aw_q[0].beats)) begin
        automatic wr_burst_c burst;
        automatic b_rsp_c    rsp;
        burst = aw_q.pop_front();
        apply_write(burst);
        rsp          = new();
        rsp.row      = burst.row;
        rsp.tag      = burst.tag;
        rsp.ready_at = cycle + 1 + $urandom_range(b_latency);
        b_q.push_back(rsp);
      end
      wr_req_ready <= ($urandom_range(99) < ready_pct);
      wr_dat_ready <= ($urandom_range(99) < ready_pct);

      wr_rsp_valid <= 1'b0;
      begin
        automatic int ready_idx[$];
        for (int i = 0; i < b_q.size(); i++) begin
          if (b_q[i].ready_at <= cycle) begin
            ready_idx.push_back(i);
          end
        end
        if (ready_idx.size() > 0) begin
          automatic int pick;
          automatic dsk_wrsp_t rsp_out;
          pick        = out_of_order ? ready_idx[$urandom_range(ready_idx.size()-1)] : ready_idx[0];
          rsp_out     = '0;
          rsp_out.tag = TAG_W'(b_q[pick].tag);
          wr_rsp_valid <= 1'b1;
          wr_rsp       <= rsp_out;
          row_bresp[b_q[pick].row]++;
          total_bresp++;
          b_q.delete(pick);
        end
      end
      if (perf_merge_write) begin
        total_perf++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drain source
  // ---------------------------------------------------------------------------
  // Plays the accumulators: per-cluster item lists, a row with first window
  // f only after every cluster has sent MARK(f - 1), lines of a row back to
  // back.
  int marks_sent[N_CLUSTERS];
  bit src_enable;
  bit src_mid_row;
  int src_cluster;
  int src_item;
  int src_line;
  int rows_accepted;
  int items_left;
  int overlaps;
  int row_accepts[int];

  function automatic int min_marks();
    int lowest;
    lowest = marks_sent[0];
    for (int c = 1; c < N_CLUSTERS; c++) begin
      if (marks_sent[c] < lowest) begin
        lowest = marks_sent[c];
      end
    end
    return lowest;
  endfunction

  function automatic dsk_drain_t make_item(input int cluster, input int item, input int line);
    dsk_drain_t d;
    d         = '0;
    d.cluster = CL_W'(cluster);
    if (item < 0) begin
      d.mark   = 1'b1;
      d.window = WIN_W'(-item - 1);
      d.last   = (cl_items[cluster].size() == 1);
    end else begin
      d.okey         = KEY_W'(merges[item].row);
      d.window       = WIN_W'(merges[item].window);
      d.first_window = WIN_W'(merges[item].first);
      d.line   = LINE_IDX_W'(line);
      d.last   = (line == job_lines - 1);
      for (int w = 0; w < LANES; w++) begin
        d.data[w*32+:32] = merges[item].data[line*LANES+w];
      end
    end
    return d;
  endfunction

  bit src_early;

  always @(posedge clk) begin
    if ((!rst_n && !src_early) || !src_enable) begin
      drain_valid <= 1'b0;
      src_mid_row = 1'b0;
    end else begin
      automatic bit busy;
      busy = drain_valid;
      if (drain_valid && drain_ready) begin
        busy = 1'b0;
        if (src_item < 0) begin
          marks_sent[src_cluster]++;
          void'(cl_items[src_cluster].pop_front());
          items_left--;
        end else begin
          if (src_line == 0) begin
            rows_accepted++;
            // an earlier partial of this row still waits for its response
            if (row_accepts[merges[src_item].row] > row_bresp[merges[src_item].row]) begin
              overlaps++;
            end
            row_accepts[merges[src_item].row]++;
          end
          if (src_line == job_lines - 1) begin
            void'(cl_items[src_cluster].pop_front());
            items_left--;
            src_mid_row = 1'b0;
          end else begin
            src_mid_row = 1'b1;
            src_line++;
          end
        end
      end
      if (!busy) begin
        drain_valid <= 1'b0;
        if ($urandom_range(99) >= drain_gap_pct) begin
          if (src_mid_row) begin
            drain_valid <= 1'b1;
            drain       <= make_item(src_cluster, src_item, src_line);
          end else begin
            automatic int candidates[$];
            for (int c = 0; c < N_CLUSTERS; c++) begin
              if (cl_items[c].size() > 0) begin
                automatic int head;
                head = cl_items[c][0];
                if ((head < 0) || (merges[head].first <= min_marks())) begin
                  for (int r = 0; r < skew[c]; r++) begin
                    candidates.push_back(c);
                  end
                end
              end
            end
            if (candidates.size() > 0) begin
              src_cluster = candidates[$urandom_range(candidates.size() - 1)];
              src_item    = cl_items[src_cluster][0];
              src_line    = 0;
              drain_valid <= 1'b1;
              drain       <= make_item(src_cluster, src_item, 0);
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset outputs
  // ---------------------------------------------------------------------------
  int reset_cycles;
  int reset_bad;

  always @(posedge clk) begin
    #0.1;
    if (!rst_n) begin
      reset_cycles++;
      if (drain_ready || rd_req_valid || wr_req_valid || wr_dat_valid || job_done
          || perf_merge_write) begin
        reset_bad++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job set-up
  // ---------------------------------------------------------------------------
  // Partials follow the schedule's rules. A cluster's list holds, for each
  // window s, the drains placed before MARK(s) and then MARK(s). A row kept
  // on its cluster extends its partial. A moved row drains its old partial
  // before MARK(w - 1) on the old cluster and opens one with first window w
  // elsewhere. A row idle for two windows may be evicted during window w,
  // draining before MARK(w), and its next partial opens in w + 1 or later.
  int move_pct;
  int evict_pct;
  int hot_rows;
  bit want_overlap;

  class open_c;
    int idx;
    int cluster;
  endclass

  task automatic new_merge(input int row, input int first, input int cluster,
                           output int idx);
    merge_c m;
    m         = new();
    m.row     = row;
    m.first   = first;
    m.window  = first;
    m.cluster = cluster;
    m.data    = new[job_lines * LANES];
    for (int j = 0; j < job_lines * LANES; j++) begin
      m.data[j] = job_int ? $urandom() : rand_f32();
    end
    merges.push_back(m);
    row_merges[row].push_back(merges.size() - 1);
    idx = merges.size() - 1;
  endtask

  task automatic build_job(input int k, input bit int_mode, input int rows, input int windows,
                           input int per_cluster, input int recur_pct);
    open_c open_rows[int];
    int    segment  [N_CLUSTERS][][$];
    int    last_used[int];
    job_k      = k;
    job_lines  = (k + 15) / 16;
    job_rows   = rows;
    job_int    = int_mode;
    job_base   = 64'h0000_0100_0000_0000 + 64'(($urandom_range(255)) * 4096);
    job_stride = 64'(((4 * k + 63) / 64) * 64 + 64 * $urandom_range(1));
    merges.delete();
    row_merges.delete();
    c_model.delete();
    row_reads.delete();
    row_writes.delete();
    row_bresp.delete();
    row_accepts.delete();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      cl_items[c].delete();
      marks_sent[c] = 0;
      segment[c] = new[windows];
    end
    items_left = 0;
    total_bresp = 0;
    total_perf = 0;
    n_dropped = 0;
    rows_accepted = 0;
    overlaps = 0;
    total_lines_written = 0;
    hot_rows = rows / 6 + 1;

    for (int w = 0; w < windows; w++) begin
      bit used[int];
      int want;
      want = 0;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        want += $urandom_range(per_cluster);
      end
      for (int i = 0; i < want; i++) begin
        int row;
        row = -1;
        for (int tries = 0; (row < 0) && (tries < 20); tries++) begin
          if (($urandom_range(99) < recur_pct) && (hot_rows > 0)) begin
            row = $urandom_range(((hot_rows < rows) ? hot_rows : rows) - 1);
          end else begin
            row = $urandom_range(rows - 1);
          end
          if (used.exists(row)) begin
            row = -1;
          end
        end
        if (row < 0) begin
          continue;
        end
        used[row] = 1'b1;
        last_used[row] = w;
        if (open_rows.exists(row)) begin
          if ((w > 0) && ($urandom_range(99) < move_pct)) begin
            // moved: the old partial leaves before MARK(w - 1)
            int     old_cl;
            int     idx;
            open_c  o;
            old_cl = open_rows[row].cluster;
            segment[old_cl][w-1].push_back(open_rows[row].idx);
            o         = new();
            o.cluster = (old_cl + 1 + $urandom_range(N_CLUSTERS - 2)) % N_CLUSTERS;
            new_merge(row, w, o.cluster, idx);
            o.idx          = idx;
            open_rows[row] = o;
          end else begin
            merges[open_rows[row].idx].window = w;
          end
        end else begin
          int    idx;
          open_c o;
          o         = new();
          o.cluster = $urandom_range(N_CLUSTERS - 1);
          new_merge(row, w, o.cluster, idx);
          o.idx          = idx;
          open_rows[row] = o;
        end
      end
      // victims: rows idle in w and w - 1, drained before MARK(w)
      begin
        int victims[$];
        foreach (open_rows[row]) begin
          if ((last_used[row] <= w - 2) && ($urandom_range(99) < evict_pct)) begin
            victims.push_back(row);
          end
        end
        foreach (victims[i]) begin
          segment[open_rows[victims[i]].cluster][w].push_back(open_rows[victims[i]].idx);
          open_rows.delete(victims[i]);
        end
      end
    end
    // end of job: every resident row drains before the final mark
    foreach (open_rows[row]) begin
      segment[open_rows[row].cluster][windows-1].push_back(open_rows[row].idx);
    end
    for (int c = 0; c < N_CLUSTERS; c++) begin
      for (int w = 0; w < windows; w++) begin
        segment[c][w].shuffle();
        foreach (segment[c][w][i]) begin
          cl_items[c].push_back(segment[c][w][i]);
          items_left++;
        end
        cl_items[c].push_back(-w - 1);
        items_left++;
      end
    end

    // C_in from memory, guard values in the padding
    for (int r = 0; r < rows; r++) begin
      c_model[r] = new[k];
      row_reads[r] = 0;
      row_writes[r] = 0;
      row_bresp[r] = 0;
      row_accepts[r] = 0;
      for (int w = 0; w < int'(job_stride / 4); w++) begin
        if (w < k) begin
          cmem[word_addr(r, w)] = int_mode ? $urandom() : rand_f32();
          c_model[r][w] = cmem[word_addr(r, w)];
        end else begin
          cmem[word_addr(r, w)] = GUARD;
        end
      end
      if (!row_merges.exists(r)) begin
        row_merges[r] = {};
      end
    end

    cfg          = '0;
    cfg.k        = K_W'(k);
    cfg.fmt      = int_mode ? FMT_INT8 : FMT_FP32;
    cfg.c_lines  = LPR_W'(job_lines);
    cfg.c_base   = job_base;
    cfg.c_stride = job_stride;
  endtask

  task automatic start_job();
    @(posedge clk);
    job_start <= 1'b1;
    src_enable = 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
  endtask

  // Runs until job_done and checks every row, its padding and the counts.
  task automatic finish_job(input string name, output longint cycles_used);
    longint start;
    int     done_count;
    bit     done_seen;
    start      = cycle;
    done_count = 0;
    done_seen  = 1'b0;
    while (!done_seen && (cycle - start < TIMEOUT)) begin
      @(posedge clk);
      #0.1;
      if (job_done) begin
        done_seen = 1'b1;
        // job_done follows the last write response
        check((b_q.size() == 0) && (aw_q.size() == 0) && (items_left == 0),
              "job_done before the last write response");
        check(total_bresp == merges.size() - n_dropped, $sformatf(
              "job_done after %0d of %0d responses", total_bresp, merges.size() - n_dropped));
      end
    end
    check(done_seen, $sformatf("%s: no job_done within %0d cycles", name, TIMEOUT));
    cycles_used = cycle - start;
    repeat (20) begin
      @(posedge clk);
      #0.1;
      check(!job_done, "job_done pulsed twice");
    end
    src_enable = 1'b0;
    for (int r = 0; r < job_rows; r++) begin
      bit row_ok;
      row_ok = (row_writes[r] == row_merges[r].size());
      for (int w = 0; w < int'(job_stride / 4); w++) begin
        if (w < job_k) begin
          row_ok &= same_value(job_int, c_model[r][w], cmem[word_addr(r, w)]);
        end else begin
          row_ok &= (cmem[word_addr(r, w)] == GUARD);
        end
      end
      check(row_ok, $sformatf("%s: row %0d final contents or padding wrong", name, r));
    end
    check(total_perf == merges.size() - n_dropped, $sformatf(
          "%s: %0d merge-write pulses for %0d merges", name, total_perf, merges.size() - n_dropped
          ));
  endtask

  task automatic set_memory(input int latency, input int jitter, input int ready, input int gap,
                            input bit ooo, input int bl);
    rd_latency   = latency;
    rd_jitter    = jitter;
    ready_pct    = ready;
    rsp_gap_pct  = gap;
    out_of_order = ooo;
    b_latency    = bl;
  endtask

  task automatic run_job(input string name, input int k, input bit int_mode, input int rows,
                         input int windows, input int per_cluster, input int recur_pct);
    longint cycles_used;
    group_begin();
    build_job(k, int_mode, rows, windows, per_cluster, recur_pct);
    start_job();
    finish_job(name, cycles_used);
    if (want_overlap) begin
      check(overlaps > 0, $sformatf("%s: no row taken while its earlier merge was in flight",
                                    name));
    end
    group_end($sformatf("%s (%0d merges, %0d overlapping, %0d dropped, %0d cycles)", name,
                        merges.size(), overlaps, n_dropped, cycles_used));
  endtask

  // ---------------------------------------------------------------------------
  // Throughput at k = 128 and 200 cycles of latency
  // ---------------------------------------------------------------------------
  longint in_flight_sum;
  longint in_flight_samples;
  int     in_flight_max;
  bit     measuring;

  always @(posedge clk) begin
    if (measuring) begin
      automatic int now;
      now = rows_accepted - total_bresp;
      in_flight_sum += now;
      in_flight_samples++;
      if (now > in_flight_max) begin
        in_flight_max = now;
      end
    end
  end

  task automatic test_throughput();
    longint cycles_used;
    real    rate;
    real    average;
    group_begin();
    set_memory(200, 0, 100, 0, 1, 20);
    drain_gap_pct = 0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      skew[c] = 1;
    end
    move_pct  = 20;
    evict_pct = 60;
    build_job(128, 0, 2048, 12, 40, 30);
    in_flight_sum     = 0;
    in_flight_samples = 0;
    in_flight_max     = 0;
    measuring         = 1'b1;
    start_job();
    finish_job("throughput", cycles_used);
    measuring = 1'b0;
    rate    = real'(merges.size()) / real'(cycles_used);
    average = real'(in_flight_sum) / real'(in_flight_samples);
    $display("MEASURE k=128 latency=200: %0d merges in %0d cycles, %0.4f merges per cycle",
             merges.size(), cycles_used, rate);
    $display("MEASURE rows in flight: mean %0.1f, max %0d", average, in_flight_max);
    check(in_flight_max >= 32, $sformatf("only %0d rows in flight at k = 128", in_flight_max));
    check(rate >= 0.09, $sformatf("%0.4f merges per cycle is below 0.09", rate));
    group_end("throughput at k = 128, 200-cycle latency");
  endtask

  // ---------------------------------------------------------------------------
  // Stop, flush and reset in mid-traffic
  // ---------------------------------------------------------------------------
  task automatic test_stop_flush();
    longint cycles_used;
    int     late_requests;
    group_begin();
    set_memory(60, 40, 70, 10, 1, 30);
    build_job(64, 0, 300, 10, 12, 30);
    start_job();
    repeat (1500) @(posedge clk);
    stop <= 1'b1;
    @(posedge clk);
    src_enable = 1'b0;
    repeat (2) @(posedge clk);
    // requests already offered may complete, nothing new is raised
    late_requests = 0;
    for (int i = 0; i < 600; i++) begin
      logic rd_before;
      logic wr_before;
      rd_before = rd_req_valid && !rd_req_ready;
      wr_before = wr_req_valid && !wr_req_ready;
      @(posedge clk);
      #0.1;
      if ((rd_req_valid && !rd_before) || (wr_req_valid && !wr_before)) begin
        late_requests++;
      end
    end
    check(late_requests == 0, $sformatf("%0d new requests after stop", late_requests));
    check((rd_q.size() == 0) && (aw_q.size() == 0) && (b_q.size() == 0),
          "AXI traffic still outstanding after stop");
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    stop  <= 1'b0;
    @(posedge clk);
    group_end("stop: no new request, outstanding traffic ends");

    group_begin();
    set_memory(30, 100, 80, 10, 1, 40);
    build_job(40, 0, 200, 8, 10, 40);
    start_job();
    finish_job("after flush", cycles_used);
    group_end("job after stop and flush");

    group_begin();
    build_job(128, 0, 300, 10, 12, 30);
    start_job();
    repeat (1200) @(posedge clk);
    rst_n <= 1'b0;
    src_enable = 1'b0;
    repeat (5) @(posedge clk);
    check(reset_bad == 0, $sformatf("%0d reset cycles with a valid or ready output", reset_bad));
    set_memory(40, 60, 80, 10, 1, 40);
    build_job(20, 1, 200, 8, 10, 40);
    // the first drain line waits through reset and is taken in the first
    // cycle after it, together with job_start
    src_early  = 1'b1;
    src_enable = 1'b1;
    repeat (2) @(posedge clk);
    rst_n     <= 1'b1;
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    #0.1;
    check(drain_valid && drain_ready, "first drain line not taken in the first cycle after reset");
    src_early = 1'b0;
    finish_job("after reset", cycles_used);
    group_end("reset in mid-traffic, job from the first cycle");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 17;
    end
    void'($urandom(seed));
    errors         = 0;
    checks         = 0;
    reset_cycles   = 0;
    reset_bad      = 0;
    cycle          = 0;
    rst_n          = 1'b0;
    job_start      = 1'b0;
    stop           = 1'b0;
    flush          = 1'b0;
    cfg            = '0;
    cfg.c_lines    = LPR_W'(1);
    cfg.k          = K_W'(1);
    src_enable     = 1'b0;
    src_early      = 1'b0;
    measuring      = 1'b0;
    err_pct        = 0;
    move_pct       = 20;
    evict_pct      = 40;
    want_overlap   = 1'b0;
    lane_int       = 1'b0;
    lane_a         = '0;
    lane_b         = '0;
    addr_in_valid  = 1'b0;
    addr_in_entry  = '0;
    addr_in_okey   = '0;
    addr_in_base   = '0;
    addr_in_stride = '0;
    drain          = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      skew[c] = 1;
    end
    repeat (6) @(posedge clk);
    check(reset_bad == 0, "valid or ready output high during reset");
    rst_n <= 1'b1;
    @(posedge clk);

    test_lane();
    test_addr();

    // Two partials of one row in flight at once: moved rows (first windows
    // f and f + 1 on different clusters) and rows evicted and touched again
    // in the next window, with four fast clusters and four slow ones.
    set_memory(200, 50, 75, 15, 1, 60);
    drain_gap_pct = 10;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      skew[c] = (c < 4) ? 12 : 1;
    end
    want_overlap = 1'b1;
    move_pct     = 60;
    evict_pct    = 20;
    run_job("moved rows, skewed clusters, 200-cycle memory", 128, 0, 120, 16, 4, 70);
    move_pct  = 10;
    evict_pct = 90;
    run_job("evicted rows recurring, 200-cycle memory", 128, 0, 120, 16, 4, 70);
    set_memory(200, 0, 100, 0, 1, 200);
    move_pct  = 40;
    evict_pct = 50;
    run_job("one line, slow write responses", 16, 0, 60, 20, 6, 80);
    run_job("INT32 one line, slow write responses", 16, 1, 60, 20, 6, 80);
    want_overlap = 1'b0;
    move_pct     = 20;
    evict_pct    = 40;

    for (int c = 0; c < N_CLUSTERS; c++) begin
      skew[c] = 1 + $urandom_range(6);
    end
    set_memory(20, 300, 60, 20, 1, 100);
    run_job("FP32 k=1, guard words", 1, 0, 300, 14, 20, 50);
    run_job("FP32 k=20, guard words", 20, 0, 300, 12, 14, 50);
    run_job("INT32 k=20, guard words", 20, 1, 300, 12, 14, 50);
    run_job("INT32 k=1", 1, 1, 200, 10, 16, 50);
    run_job("FP32 k=512", 512, 0, 120, 8, 3, 50);
    run_job("FP32 k=17", 17, 0, 200, 10, 10, 50);
    err_pct = 4;
    run_job("read errors drop their rows", 48, 0, 200, 10, 10, 50);
    err_pct = 0;

    test_throughput();
    test_stop_flush();

    $display("tb_wb: %0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $fatal(1, "tb_wb failed");
    end
    $finish;
  end

endmodule
