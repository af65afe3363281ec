// =============================================================================
// tb_cmd.sv : dsk_cmd testbench with descriptor memory and job model
// =============================================================================

`timescale 1ns / 1ps

module tb_cmd;
  import dsk_pkg::*;

  localparam int RC_LINES = 4096;
  localparam int ACC_LINES = 512;
  localparam int N_CLUSTERS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                       awvalid = 0;
  logic                       awready;
  logic           [     11:0] awaddr = 0;
  logic                       wvalid = 0;
  logic                       wready;
  logic           [     31:0] wdata = 0;
  logic           [      3:0] wstrb = 0;
  logic                       bvalid;
  logic                       bready = 0;
  logic           [      1:0] bresp;
  logic                       arvalid = 0;
  logic                       arready;
  logic           [     11:0] araddr = 0;
  logic                       rvalid;
  logic                       rready = 0;
  logic           [     31:0] rdata;
  logic           [      1:0] rresp;

  logic                       desc_req_valid;
  logic                       desc_req_ready;
  dsk_mreq_t                  desc_req;
  logic                       desc_rsp_valid;
  dsk_rrsp_t                  desc_rsp;
  logic                       stat_req_valid;
  logic                       stat_req_ready;
  dsk_mreq_t                  stat_req;
  logic                       stat_dat_valid;
  logic                       stat_dat_ready;
  dsk_wdat_t                  stat_dat;
  logic                       stat_rsp_valid;
  dsk_wrsp_t                  stat_rsp;

  dsk_job_cfg_t               cfg;
  logic                       job_start;
  logic                       job_active;
  logic           [GEN_W-1:0] job_gen;
  logic                       stop;
  logic                       flush;
  logic                       init_done;
  logic                       job_done;
  logic                       axi_idle;
  logic                       coord_err_valid;
  logic           [      2:0] coord_err_mode;
  logic           [NNZ_W-1:0] coord_err_nnz;
  logic                       axi_err_valid;
  dsk_axi_err_t               axi_err;
  logic                       stat_report_valid;
  dsk_axi_err_t               stat_report;
  dsk_part_regs_t             part_regs;
  dsk_perf_t                  perf;
  logic                       irq;

  dsk_cmd #(
      .N_CLUSTERS(N_CLUSTERS),
      .RC_LINES  (RC_LINES),
      .ACC_LINES (ACC_LINES)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_csr_awvalid    (awvalid),
      .o_csr_awready    (awready),
      .i_csr_awaddr     (awaddr),
      .i_csr_wvalid     (wvalid),
      .o_csr_wready     (wready),
      .i_csr_wdata      (wdata),
      .i_csr_wstrb      (wstrb),
      .o_csr_bvalid     (bvalid),
      .i_csr_bready     (bready),
      .o_csr_bresp      (bresp),
      .i_csr_arvalid    (arvalid),
      .o_csr_arready    (arready),
      .i_csr_araddr     (araddr),
      .o_csr_rvalid     (rvalid),
      .i_csr_rready     (rready),
      .o_csr_rdata      (rdata),
      .o_csr_rresp      (rresp),
      .o_desc_req_valid (desc_req_valid),
      .i_desc_req_ready (desc_req_ready),
      .o_desc_req       (desc_req),
      .i_desc_rsp_valid (desc_rsp_valid),
      .i_desc_rsp       (desc_rsp),
      .o_stat_req_valid (stat_req_valid),
      .i_stat_req_ready (stat_req_ready),
      .o_stat_req       (stat_req),
      .o_stat_dat_valid (stat_dat_valid),
      .i_stat_dat_ready (stat_dat_ready),
      .o_stat_dat       (stat_dat),
      .i_stat_rsp_valid (stat_rsp_valid),
      .i_stat_rsp       (stat_rsp),
      .o_cfg            (cfg),
      .o_job_start      (job_start),
      .o_job_active     (job_active),
      .o_job_gen        (job_gen),
      .o_stop           (stop),
      .o_flush          (flush),
      .i_init_done      (init_done),
      .i_job_done       (job_done),
      .i_axi_idle       (axi_idle),
      .i_coord_err_valid(coord_err_valid),
      .i_coord_err_mode (coord_err_mode),
      .i_coord_err_nnz  (coord_err_nnz),
      .i_axi_err_valid  (axi_err_valid || stat_report_valid),
      .i_axi_err        (stat_report_valid ? stat_report : axi_err),
      .o_part_regs      (part_regs),
      .i_perf           (perf),
      .o_irq            (irq)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int checks = 0;
  int errors = 0;
  int group_errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR [%0d] check failed: %s", cycle, what);
      if (errors > 30) $fatal(1, "tb_cmd: too many failures");
    end
  endtask

  task automatic group(input string name);
    $display("%-52s %s (%0d checks so far)", name, (errors == group_errors) ? "ok" : "FAILED",
             checks);
    group_errors = errors;
  endtask

  // ---------------------------------------------------------------------------
  // Descriptor model
  // ---------------------------------------------------------------------------
  typedef struct {
    int              order;
    int              fmt;
    int              cmask;
    int              k;
    longint unsigned nnz;
    longint unsigned extent[6];
    longint unsigned val_base;
    longint unsigned b_base;
    longint unsigned b_stride;
    longint unsigned c_base;
    longint unsigned c_stride;
    longint unsigned idx_base[6];
  } desc_t;

  typedef struct {
    int              field;
    longint unsigned place[6];
    int              vbl2;
    int              prod_log2;
    int              b_lines;
    int              c_lines;
    int              b_cap;
    int              c_cap;
  } expect_t;

  function automatic logic [1023:0] pack_desc(input desc_t d);
    logic [1023:0] v = '0;
    v[8*'h00+:8]  = 8'(d.order);
    v[8*'h01+:8]  = 8'(d.fmt);
    v[8*'h02+:8]  = 8'(d.cmask);
    v[8*'h04+:16] = 16'(d.k);
    v[8*'h08+:32] = 32'(d.nnz);
    v[8*'h0C+:32] = 32'hDEAD_BEEF;
    for (int m = 0; m < 6; m++) v[8*'h10+32*m+:32] = 32'(d.extent[m]);
    v[8*'h28+:64] = d.val_base;
    v[8*'h30+:64] = d.b_base;
    v[8*'h38+:64] = d.b_stride;
    v[8*'h40+:64] = d.c_base;
    v[8*'h48+:64] = d.c_stride;
    for (int m = 0; m < 6; m++) v[8*'h50+64*m+:64] = d.idx_base[m];
    return v;
  endfunction

  // checks in the order of the interface specification, section 4.2
  function automatic expect_t model(input desc_t d);
    expect_t         e;
    logic    [255:0] pc = 1;
    logic    [255:0] pf = 1;
    logic    [255:0] top = 256'd1 << 64;
    logic    [255:0] b_end;
    logic    [255:0] c_end;
    int              bits = 0;
    int              bytes;
    bit              bad;
    e.field = 0;
    for (int m = 0; m < 6; m++) e.place[m] = 0;
    case (d.fmt)
      0: e.vbl2 = 2;
      1, 2: e.vbl2 = 1;
      default: e.vbl2 = 0;
    endcase
    case (d.fmt)
      0: e.prod_log2 = 0;
      5: e.prod_log2 = 2;
      default: e.prod_log2 = 1;
    endcase
    bytes = 1 << e.vbl2;
    e.b_lines = (d.k * bytes + 63) / 64;
    e.c_lines = (d.k + 15) / 16;
    if (e.b_lines > 0) e.b_cap = RC_LINES / e.b_lines;
    if (e.c_lines > 0) e.c_cap = ACC_LINES / e.c_lines;

    if (d.order < 2 || d.order > 6) begin
      e.field = 1;
      return e;
    end
    for (int m = 0; m < 8; m++) if (d.cmask[m]) bits++;
    if (bits < 1 || bits > 3 || (d.cmask >> d.order) != 0) begin
      e.field = 2;
      return e;
    end
    for (int m = 0; m < d.order; m++) begin
      if (d.extent[m] == 0) begin
        e.field = 3;
        return e;
      end
    end
    for (int m = d.order - 1; m >= 0; m--) begin
      if (d.cmask[m]) begin
        e.place[m] = 64'(pc);
        pc = pc * d.extent[m];
      end else begin
        e.place[m] = 64'(pf);
        pf = pf * d.extent[m];
      end
    end
    if (pc >= (256'd1 << 48) || pf >= (256'd1 << 48)) begin
      e.field = 4;
      return e;
    end
    if (d.k == 0 || d.k > 512) begin
      e.field = 5;
      return e;
    end
    if (d.fmt > 5) begin
      e.field = 6;
      return e;
    end
    bad = (d.val_base % 64 != 0) || (d.b_base % 64 != 0) || (d.c_base % 64 != 0);
    for (int m = 0; m < d.order; m++) if (d.idx_base[m] % 64 != 0) bad = 1;
    if (bad) begin
      e.field = 7;
      return e;
    end
    if ((d.b_stride % 64 != 0) || (d.c_stride % 64 != 0) || (d.b_stride < d.k * bytes)
        || (d.c_stride < 4 * d.k)) begin
      e.field = 8;
      return e;
    end
    bad = 0;
    if (d.nnz > 0) begin
      if (256'(d.val_base) + 256'(d.nnz) * bytes - 1 >= top) bad = 1;
      for (int m = 0; m < d.order; m++)
      if (256'(d.idx_base[m]) + 256'(d.nnz) * 4 - 1 >= top) bad = 1;
    end
    b_end = 256'(d.b_base) + (pc - 1) * 256'(d.b_stride) + 256'(d.k * bytes) - 1;
    c_end = 256'(d.c_base) + (pf - 1) * 256'(d.c_stride) + 256'(4 * d.k) - 1;
    if (bad || b_end >= top || c_end >= top) begin
      e.field = 9;
      return e;
    end
    if (256'(d.b_base) <= c_end && 256'(d.c_base) <= b_end) begin
      e.field = 10;
      return e;
    end
    return e;
  endfunction

  function automatic longint unsigned contraction_rows(input desc_t d);
    longint unsigned pc = 1;
    for (int m = 0; m < d.order; m++) if (d.cmask[m]) pc *= d.extent[m];
    return pc;
  endfunction

  // a descriptor that passes every check
  function automatic desc_t good_desc();
    desc_t d;
    int    cbits = 0;
    int    fbits = 0;
    longint unsigned pc = 1;
    longint unsigned pf = 1;
    d.order = $urandom_range(2, 6);
    do begin
      d.cmask = $urandom_range(1, (1 << d.order) - 1);
      cbits   = $countones(d.cmask);
    end while (cbits > 3);
    for (int m = 0; m < 6; m++) begin
      d.extent[m]   = (m < d.order) ? 64'($urandom_range(1, 1 << $urandom_range(1, 9))) : 0;
      d.idx_base[m] = 64'h0000_0100_0000_0000 + 64'(m) * 64'h10_0000_0000;
    end
    // one wide extent now and then, below the key width limit
    if ($urandom_range(3) == 0) d.extent[$urandom_range(0, d.order-1)] = 64'($urandom);
    for (int m = 0; m < d.order; m++) begin
      if (d.cmask[m]) pc *= d.extent[m];
      else pf *= d.extent[m];
    end
    if (pc >= (64'd1 << 48) || pf >= (64'd1 << 48)) begin
      for (int m = 0; m < d.order; m++) d.extent[m] = 64'($urandom_range(1, 300));
      pc = 1;
      pf = 1;
      for (int m = 0; m < d.order; m++) begin
        if (d.cmask[m]) pc *= d.extent[m];
        else pf *= d.extent[m];
      end
    end
    d.fmt      = $urandom_range(0, 5);
    d.k        = $urandom_range(1, 512);
    d.nnz      = 64'($urandom_range(1, 1000000));
    d.val_base = 64'h0000_0200_0000_0000;
    d.b_stride = 64'(((d.k * 4 + 63) / 64 + $urandom_range(0, 2)) * 64);
    d.c_stride = 64'(((d.k * 4 + 63) / 64 + $urandom_range(0, 2)) * 64);
    d.b_base   = 64'h0000_1000_0000_0000;
    d.c_base   = d.b_base + pc * d.b_stride + 64'h1_0000;
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // CSR master
  // ---------------------------------------------------------------------------
  task automatic csr_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    int gap = $urandom_range(0, 2);
    bit aw_done = 0;
    bit w_done = 0;
    int n = 0;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    wdata   = data;
    wstrb   = strb;
    // the data channel starts up to two cycles after the address
    while (!(aw_done && w_done)) begin
      if (n == gap) wvalid = !w_done;
      @(posedge clk);
      if (awvalid && awready) aw_done = 1;
      if (wvalid && wready) w_done = 1;
      @(negedge clk);
      if (aw_done) awvalid = 1'b0;
      if (w_done) wvalid = 1'b0;
      n++;
    end
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    resp = bresp;
    @(posedge clk);
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic csr_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    repeat ($urandom_range(0, 2)) @(negedge clk);
    rready = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    resp = rresp;
    @(posedge clk);
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    csr_write(addr, data, 4'hF, resp);
    check(resp == 2'b00, $sformatf("write to %h answered OKAY", addr));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    csr_read(addr, data, resp);
    check(resp == 2'b00, $sformatf("read of %h answered OKAY", addr));
  endtask

  // ---------------------------------------------------------------------------
  // Descriptor memory and status writes
  // ---------------------------------------------------------------------------
  logic            [1023:0] ring_mem          [longint unsigned];
  bit                       desc_err_addr     [longint unsigned];
  int                       desc_reads = 0;
  int                       stat_writes = 0;
  longint unsigned          last_desc_addr;
  longint unsigned          last_stat_addr;
  logic            [  31:0] last_stat_word;
  logic            [  63:0] last_stat_strb;
  bit                       stat_fail = 0;
  logic            [   1:0] stat_fail_resp = 2'b10;
  bit                       stat_report_on = 1;
  int                       mem_lat = 10;
  int                       pending_beats     [$];
  longint unsigned          pending_addr;
  int                       beat_due          [2];
  bit                       beats_open = 0;
  bit                       beat_sent         [2];
  bit                       swap_beats = 0;
  int                       stat_due = -1;
  bit                       stat_have_req = 0;
  bit                       stat_have_dat = 0;
  bit                       stat_err_now = 0;
  int                       extra_busy = 0;
  int                       busy_until = 0;
  bit                       desc_block = 0;
  bit                       stat_block = 0;
  int                       stat_extra = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_req_ready <= 1'b0;
      desc_rsp_valid <= 1'b0;
      stat_req_ready <= 1'b0;
      stat_dat_ready <= 1'b0;
      stat_rsp_valid <= 1'b0;
      stat_report_valid <= 1'b0;
      beats_open    = 0;
      stat_due      = -1;
      stat_have_req = 0;
      stat_have_dat = 0;
    end else begin
      desc_req_ready <= !desc_block && ($urandom_range(99) < 70);
      stat_req_ready <= !stat_block && ($urandom_range(99) < 70);
      stat_dat_ready <= !stat_block && ($urandom_range(99) < 70);
      desc_rsp_valid <= 1'b0;
      stat_rsp_valid <= 1'b0;

      // master's error report, one cycle after a failed status response
      stat_report_valid <= stat_report_on && stat_rsp_valid && stat_rsp.err;
      stat_report       <= '{
          write: 1'b1,
          stream: 2'(WR_STATUS),
          resp: stat_fail_resp,
          addr: 64'(last_stat_addr)
      };

      if (desc_req_valid && desc_req_ready) begin
        check(!beats_open, "one descriptor read at a time");
        check(desc_req.len == 6'd1, "descriptor read is two beats");
        desc_reads++;
        last_desc_addr = desc_req.addr;
        beats_open     = 1;
        beat_sent      = '{0, 0};
        beat_due[0]    = cycle + mem_lat + (swap_beats ? 3 : 0);
        beat_due[1]    = cycle + mem_lat + (swap_beats ? 0 : 3);
        pending_addr   = desc_req.addr;
      end
      if (beats_open) begin
        for (int b = 0; b < 2; b++) begin
          if (!beat_sent[b] && cycle >= beat_due[b] && !desc_rsp_valid) begin
            automatic
            logic [1023:0]
            line = ring_mem.exists(
                pending_addr
            ) ? ring_mem[pending_addr] : '0;
            desc_rsp_valid <= 1'b1;
            desc_rsp.tag   <= '0;
            desc_rsp.beat  <= LEN_W'(b);
            desc_rsp.data  <= line[512*b+:512];
            desc_rsp.err   <= desc_err_addr.exists(pending_addr);
            beat_sent[b] = 1;
            desc_rsp.last <= beat_sent[0] && beat_sent[1];
            if (beat_sent[0] && beat_sent[1]) beats_open = 0;
            break;
          end
        end
      end

      if (stat_req_valid && stat_req_ready) begin
        check(!stat_have_req, "one status request at a time");
        check(stat_req.len == 0, "status write is one beat");
        stat_have_req  = 1;
        last_stat_addr = stat_req.addr;
      end
      if (stat_dat_valid && stat_dat_ready) begin
        check(!stat_have_dat, "one status beat at a time");
        check(stat_dat.last, "status beat carries last");
        stat_have_dat  = 1;
        last_stat_word = stat_dat.data[96+:32];
        last_stat_strb = stat_dat.strb;
      end
      if (stat_have_req && stat_have_dat && stat_due < 0) begin
        stat_due = cycle + mem_lat + stat_extra;
      end
      if (stat_due >= 0 && cycle >= stat_due) begin
        stat_rsp_valid <= 1'b1;
        stat_rsp.tag   <= '0;
        stat_rsp.err   <= stat_fail;
        stat_writes++;
        stat_due      = -1;
        stat_have_req = 0;
        stat_have_dat = 0;
      end
    end
  end

  // idle when no memory transaction is open and no modeled traffic remains
  assign axi_idle = rst_n && !beats_open && !stat_have_req && !stat_have_dat && (stat_due < 0)
                    && (cycle >= busy_until) && !desc_req_valid;

  // ---------------------------------------------------------------------------
  // Job side model: job_done after job_start, perf events
  // ---------------------------------------------------------------------------
  int done_delay = 50;
  bit hold_done = 0;
  int done_at = -1;
  int starts = 0;
  bit perf_on = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_done <= 1'b0;
      done_at = -1;
    end else begin
      job_done <= 1'b0;
      if (job_start) begin
        starts++;
        done_at = cycle + done_delay;
      end
      if (!hold_done && done_at >= 0 && cycle >= done_at && job_active) begin
        job_done <= 1'b1;
        done_at = -1;
      end
    end
  end

  int              desc_reads_seen_state = 0;

  // counter model, counting from the descriptor request to the status handshake
  longint unsigned exp_cnt                   [N_COUNTERS];
  bit              cnt_window = 0;
  bit              cnt_started = 0;
  longint unsigned cnt_elapsed = 0;
  bit              req_done_seen = 0;
  bit              dat_done_seen = 0;
  longint unsigned span_run                  [6];
  longint unsigned busy_run = 0;
  longint unsigned exp_busy = 0;
  int              all_empty_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      perf <= '0;
      cnt_window = 0;
    end else begin
      if (desc_req_valid && !cnt_window && desc_reads_seen_state == 0) begin
        foreach (exp_cnt[i]) exp_cnt[i] = 0;
        cnt_window = 1;
        cnt_started = 0;
        cnt_elapsed = 0;
        req_done_seen = 0;
        dat_done_seen = 0;
        desc_reads_seen_state = 1;
      end
      if (cnt_window) begin
        exp_cnt[CNT_CYCLES]++;
        exp_cnt[CNT_LANE_BUSY] += perf.lane_busy;
        exp_cnt[CNT_B_ROWS] += perf.row_fetch;
        if (perf.row_fetch) exp_cnt[CNT_B_LINES] += perf.line_fetch;
        if (perf.win_close) begin
          exp_cnt[CNT_WIN_KEYS] += perf.win_keys;
          exp_cnt[CNT_WINDOWS]++;
          case (perf.close_cause)
            CLOSE_NNZ: exp_cnt[CNT_CLOSE_NNZ]++;
            CLOSE_BCAP: exp_cnt[CNT_CLOSE_BCAP]++;
            CLOSE_CCAP: exp_cnt[CNT_CLOSE_CCAP]++;
            CLOSE_HASH: exp_cnt[CNT_CLOSE_HASH]++;
            default: ;
          endcase
        end
        exp_cnt[CNT_STALL_COORD] += perf.stall_coord;
        exp_cnt[CNT_STALL_QUEUE] += perf.stall_queue;
        exp_cnt[CNT_STALL_SLOT] += perf.stall_slot;
        exp_cnt[CNT_STALL_ROW] += perf.stall_row;
        exp_cnt[CNT_STALL_DRAIN] += perf.stall_drain;
        exp_cnt[CNT_MERGES] += perf.merge_write;
        exp_cnt[CNT_RD_BEATS] += perf.rd_beat;
        exp_cnt[CNT_C_EVICT] += perf.c_evict;
        exp_cnt[CNT_C_MOVE] += perf.c_move;
        if (cnt_started || perf.issue) begin
          automatic int empty = 0;
          automatic int other[6] = '{0, 0, 0, 0, 0, 0};
          if (!cnt_started) begin
            foreach (span_run[i]) span_run[i] = 0;
            busy_run = 0;
          end
          for (int c = 0; c < N_CLUSTERS; c++) begin
            case (perf.cl_state[c])
              CL_EMPTY: empty++;
              CL_WAITB: other[2]++;
              CL_HOLD:  other[3]++;
              CL_DRAIN: other[4]++;
              CL_SLOT:  other[5]++;
              default:  busy_run++;
            endcase
          end
          if (empty == N_CLUSTERS) begin
            span_run[0] += empty;
            all_empty_cycles++;
          end else begin
            span_run[1] += empty;
          end
          for (int i = 2; i < 6; i++) span_run[i] += other[i];
        end
        if (cnt_started) begin
          cnt_elapsed++;
          if (perf.merge_write) begin
            exp_cnt[CNT_ACTIVE] = cnt_elapsed;
            for (int i = 0; i < 5; i++) exp_cnt[int'(CNT_IDLE_WINDOW)+i] = span_run[i];
            exp_cnt[CNT_IDLE_SLOT] = span_run[5];
            exp_busy = busy_run;
          end
        end else if (perf.issue) begin
          cnt_started = 1;
          cnt_elapsed = 1;
        end
        if (stat_req_valid && stat_req_ready) req_done_seen = 1;
        if (stat_dat_valid && stat_dat_ready) dat_done_seen = 1;
        if (req_done_seen && dat_done_seen) begin
          cnt_window = 0;
          desc_reads_seen_state = 0;
        end
      end
      if (perf_on) begin
        automatic dsk_perf_t p = '0;
        p.issue       = ($urandom_range(9) == 0);
        p.lane_busy   = 8'($urandom_range(0, 128));
        p.row_fetch   = ($urandom_range(3) == 0);
        p.line_fetch  = LPR_W'($urandom_range(1, 32));
        p.win_close   = ($urandom_range(15) == 0);
        p.close_cause = dsk_close_e'($urandom_range(0, 4));
        p.win_keys    = CNT_W'($urandom_range(0, 2048));
        p.stall_coord = $urandom_range(1);
        p.stall_queue = $urandom_range(1);
        p.stall_slot  = $urandom_range(1);
        p.stall_row   = $urandom_range(1);
        p.stall_drain = $urandom_range(1);
        p.merge_write = ($urandom_range(7) == 0);
        p.rd_beat     = $urandom_range(1);
        p.c_evict     = ($urandom_range(5) == 0);
        p.c_move      = ($urandom_range(9) == 0);
        // every cluster empty in about a quarter of the cycles
        if ($urandom_range(3) == 0) begin
          for (int c = 0; c < MAX_CLUSTERS; c++) p.cl_state[c] = CL_EMPTY;
        end else begin
          for (int c = 0; c < MAX_CLUSTERS; c++) p.cl_state[c] = dsk_cl_state_e'($urandom_range(0, 5));
        end
        perf <= p;
      end else begin
        perf <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Protocol monitors
  // ---------------------------------------------------------------------------
  int flushes = 0;
  int stop_rise = -1;
  int last_flush = -1;
  bit stop_q = 0;
  int starts_seen_active = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (flush) begin
        flushes++;
        last_flush = cycle;
        check(stop_q && axi_idle, "flush follows stop with the memory side idle");
      end
      if (stop && !stop_q) stop_rise = cycle;
      check(!(stop_q && !stop && !flush && !$past(flush)), "stop falls only with the flush");
      if (job_start) check(job_active, "job_active high with job_start");
      stop_q = stop;
    end else begin
      stop_q = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Tasks
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  longint unsigned ring_base = 64'h0000_00AB_CDE0_0000;

  task automatic set_ring_base(input longint unsigned base);
    ring_base = base;
    wr(CSR_RING_LO, base[31:0]);
    wr(CSR_RING_HI, base[63:32]);
  endtask

  // place a descriptor at the ring head and advance the head
  task automatic push_job(input desc_t d, output longint unsigned addr);
    logic [31:0] head;
    rd(CSR_RING_HEAD, head);
    addr = ring_base + 128 * head[5:0];
    ring_mem[addr] = pack_desc(d);
    wr(CSR_RING_HEAD, (head + 1) % 64);
  endtask

  task automatic wait_end(input int limit, output bit ended);
    int n = 0;
    int prior = stat_writes;
    while (stat_writes == prior && n < limit) begin
      @(posedge clk);
      n++;
    end
    wait_cycles(4);
    ended = (stat_writes != prior);
  endtask

  task automatic clear_irq_resume();
    wr(CSR_IRQ_STATUS, 32'h3);
    wr(CSR_CTRL, 32'h5);
  endtask

  // state of the sequencer in the cycle an abort write is done
  int abort_state = -1;
  always @(posedge clk) begin
    if (rst_n && dut.abort_req) abort_state = int'(dut.state_r);
  end

  task automatic abort_write();
    abort_state = -1;
    wr(CSR_CTRL, 32'h3);
  endtask

  task automatic read_err(output logic [31:0] cause, output logic [63:0] eaddr,
                          output logic [31:0] enz);
    logic [31:0] v;
    rd(CSR_ERR_CAUSE, cause);
    rd(CSR_ERR_ADDR_LO, v);
    eaddr[31:0] = v;
    rd(CSR_ERR_ADDR_HI, v);
    eaddr[63:32] = v;
    rd(CSR_ERR_NNZ, enz);
  endtask

  // a job that completed and was then halted by an abort during its status write
  task automatic expect_late_abort(input string name, input logic [5:0] tail_before,
                                   input int flushes_before);
    logic [31:0] v;
    check(last_stat_word == 32'h1, {name, ": status word DONE as issued"});
    check(flushes == flushes_before, {name, ": no stop or flush"});
    rd(CSR_STATUS, v);
    check(v[1] == 1'b1 && v[7:4] == 4'(CAUSE_ABORT), $sformatf(
          "%s: STATUS %h halted with cause ABORT", name, v));
    rd(CSR_ERR_CAUSE, v);
    check(v == 32'(CAUSE_ABORT), $sformatf("%s: ERR_CAUSE %h is ABORT", name, v));
    rd(CSR_IRQ_STATUS, v);
    check(v[1:0] == 2'b11, $sformatf("%s: IRQ_STATUS %h has DONE and ERROR", name, v));
    rd(CSR_RING_TAIL, v);
    check(v[5:0] == tail_before + 6'd1, {name, ": RING_TAIL advanced"});
  endtask

  // a job expected to fail with a cause and detail
  task automatic expect_error(input string name, input int cause, input int detail,
                              input longint unsigned eaddr, input longint unsigned enz,
                              input int starts_before);
    logic [31:0] v;
    rd(CSR_STATUS, v);
    check(v[1] == 1'b1, {name, ": HALTED"});
    check(v[7:4] == 4'(cause), {name, ": STATUS cause"});
    rd(CSR_ERR_CAUSE, v);
    check(v[3:0] == 4'(cause) && v[15:8] == 8'(detail), $sformatf(
          "%s: ERR_CAUSE %h for cause %0d detail %0d", name, v, cause, detail));
    rd(CSR_ERR_ADDR_LO, v);
    check(v == eaddr[31:0], {name, ": ERR_ADDR_LO"});
    rd(CSR_ERR_ADDR_HI, v);
    check(v == eaddr[63:32], {name, ": ERR_ADDR_HI"});
    rd(CSR_ERR_NNZ, v);
    check(v == enz[31:0], {name, ": ERR_NNZ"});
    rd(CSR_IRQ_STATUS, v);
    check(v[1:0] == 2'b10, {name, ": IRQ_STATUS.ERROR only"});
    if (cause != CAUSE_WRERR || detail != 5) begin
      check(last_stat_word == {16'b0, 8'(detail), 4'(cause), 4'b0010}, $sformatf(
            "%s: status word %h", name, last_stat_word));
      check(last_stat_strb == 64'h0000_0000_0000_F000, {name, ": status strobes on bytes 12 to 15"
            });
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset_value;
    logic [31:0] rw_mask;
  } reg_t;

  int sweep_fmt[3] = '{0, 1, 3};

  logic [11:0] unmapped[8] = '{
      12'h028,
      12'h02C,
      12'h060,
      12'h0FC,
      12'h1D0,
      12'h001,
      12'h102,
      12'hFFC
  };

  reg_t regs[$] = '{
      '{CSR_ID, 32'h4453_4B54, 32'h0},
      '{CSR_VERSION, 32'h0001_0000, 32'h0},
      '{CSR_CTRL, 32'h0, 32'h1},
      '{CSR_STATUS, 32'h0, 32'h0},
      '{CSR_RING_LO, 32'h0, 32'hFFFF_FF80},
      '{CSR_RING_HI, 32'h0, 32'hFFFF_FFFF},
      '{CSR_RING_HEAD, 32'h0, 32'h3F},
      '{CSR_RING_TAIL, 32'h0, 32'h0},
      '{CSR_IRQ_STATUS, 32'h0, 32'h0},
      '{CSR_IRQ_ENABLE, 32'h0, 32'h3},
      '{CSR_ERR_CAUSE, 32'h0, 32'h0},
      '{CSR_ERR_ADDR_LO, 32'h0, 32'h0},
      '{CSR_ERR_ADDR_HI, 32'h0, 32'h0},
      '{CSR_ERR_NNZ, 32'h0, 32'h0},
      '{CSR_PART_ALPHA, 32'h0100, 32'hFFFF},
      '{CSR_PART_LCUT, 32'h0100, 32'hFFFF},
      '{CSR_PART_LBAL, 32'h0004, 32'hFFFF},
      '{CSR_PART_BUDGET, 32'h2000, 32'hFFFF},
      '{CSR_PART_CAP, 32'h0126, 32'hFFFF},
      '{CSR_PART_CTRL, 32'h0, 32'h1},
      '{CSR_PART_MOVE, 32'h0400, 32'hFFFF},
      '{CSR_WIN_CTRL, 32'h4, 32'hF}
  };

  initial begin
    logic            [31:0] v;
    logic            [ 1:0] resp;
    bit                     ended;
    desc_t                  d;
    expect_t                e;
    longint unsigned        addr;
    int                     s0;
    bit                     quiet;
    int                     level_set;
    bit                     levels_seen[int];

    void'($urandom(7));
    init_done       = 1'b0;
    coord_err_valid = 1'b0;
    coord_err_mode  = '0;
    coord_err_nnz   = '0;
    axi_err_valid   = 1'b0;
    axi_err         = '0;

    // outputs during reset
    quiet           = 1;
    repeat (4) begin
      @(negedge clk);
      quiet &= !awready && !wready && !arready && !bvalid && !rvalid && !desc_req_valid
               && !stat_req_valid && !stat_dat_valid && !job_start && !stop && !flush && !irq;
      awvalid = 1'b1;
      wvalid  = 1'b1;
      arvalid = 1'b1;
    end
    awvalid = 1'b0;
    wvalid  = 1'b0;
    check(quiet, "no handshake or valid output in reset");

    // access in the first cycle after reset: the read is already waiting
    araddr = CSR_ID;
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    check(arready, "read accepted in the first cycle after reset");
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    @(posedge clk);
    check(rvalid && rdata == ID_VALUE && rresp == 2'b00, "first-cycle read returns ID");
    @(negedge clk);
    rready = 1'b0;
    group("reset and first-cycle access");

    // reset values
    foreach (regs[i]) begin
      rd(regs[i].addr, v);
      check(v == regs[i].reset_value, $sformatf("reset value of %h is %h", regs[i].addr, v));
    end
    for (int i = 0; i < N_COUNTERS; i++) begin
      rd(CSR_CNT_BASE + 12'(8 * i), v);
      check(v == 0, "counter low reset value");
      rd(CSR_CNT_BASE + 12'(8 * i + 4), v);
      check(v == 0, "counter high reset value");
    end
    check(
        part_regs.alpha == 16'h0100 && part_regs.lambda_cut == 16'h0100
          && part_regs.lambda_bal == 16'h0004 && part_regs.budget == 16'h2000
          && part_regs.cap == 16'h0126 && !part_regs.yield_en
          && part_regs.move_cost == 16'h0400,
        "partition outputs at reset values");
    group("register reset values");

    // read/write with byte strobes
    foreach (regs[i]) begin
      automatic logic [31:0] prior;
      if (regs[i].addr == CSR_CTRL || regs[i].addr == CSR_IRQ_STATUS) continue;
      rd(regs[i].addr, prior);
      for (int t = 0; t < 4; t++) begin
        automatic logic [31:0] pattern = $urandom;
        automatic logic [ 3:0] strb = 4'($urandom_range(0, 15));
        automatic logic [31:0] mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        automatic logic [31:0] expect_value;
        // the head register takes its write in whole with byte 0
        csr_write(regs[i].addr, pattern, strb, resp);
        check(resp == 2'b00, $sformatf("write %h OKAY", regs[i].addr));
        if (regs[i].addr == CSR_RING_HEAD || regs[i].addr == CSR_IRQ_ENABLE
            || regs[i].addr == CSR_PART_CTRL || regs[i].addr == CSR_WIN_CTRL) begin
          expect_value = strb[0] ? (pattern & regs[i].rw_mask) : prior;
        end else begin
          expect_value = (prior & ~(mask & regs[i].rw_mask)) | (pattern & mask & regs[i].rw_mask);
        end
        rd(regs[i].addr, v);
        check(v == expect_value, $sformatf(
              "register %h after strobed write: %h expected %h", regs[i].addr, v, expect_value));
        prior = v;
      end
    end
    wr(CSR_PART_ALPHA, 32'h1234);
    wr(CSR_PART_CTRL, 32'h1);
    wr(CSR_PART_MOVE, 32'h0987);
    check(part_regs.alpha == 16'h1234 && part_regs.yield_en && part_regs.move_cost == 16'h0987,
          "partition outputs follow the registers");
    wr(CSR_WIN_CTRL, 32'h4);
    wr(CSR_CTRL, 32'h0);
    rd(CSR_CTRL, v);
    check(v == 0, "CTRL reads ENABLE only");
    wr(CSR_CTRL, 32'h6);
    rd(CSR_CTRL, v);
    check(v == 0, "ABORT and RESUME read as zero");
    wr(CSR_RING_HEAD, 32'h0);
    group("read/write with byte strobes");

    // unmapped offsets
    foreach (unmapped[i]) begin
      automatic logic [11:0] a = unmapped[i];
      csr_read(a, v, resp);
      check(resp == 2'b10, $sformatf("read of unmapped %h answers SLVERR", a));
      csr_write(a, 32'hFFFF_FFFF, 4'hF, resp);
      check(resp == 2'b10, $sformatf("write of unmapped %h answers SLVERR", a));
    end
    csr_write(CSR_ID, 32'h0, 4'hF, resp);
    rd(CSR_ID, v);
    check(resp == 2'b00 && v == ID_VALUE, "write to a read-only register is OKAY and ignored");
    foreach (regs[i]) begin
      if (regs[i].addr == CSR_CTRL) continue;
      rd(regs[i].addr, v);
      check(regs[i].rw_mask != 0 || v == regs[i].reset_value, "unmapped writes changed nothing");
    end
    group("SLVERR on unmapped offsets");

    // a read and a write accepted in the same cycle: the read sees the old value
    wr(CSR_PART_BUDGET, 32'h0055);
    @(negedge clk);
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = CSR_PART_BUDGET;
    wdata   = 32'h0077;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = CSR_PART_BUDGET;
    @(posedge clk);
    check(awready && arready, "write and read accepted together");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    @(posedge clk);
    check(rvalid && rdata == 32'h0055, "read in the cycle of a write returns the old value");
    @(negedge clk);
    rready = 1'b0;
    while (!bvalid) @(negedge clk);
    @(negedge clk);
    bready = 1'b0;
    rd(CSR_PART_BUDGET, v);
    check(v == 32'h0077, "the write took effect");
    group("same-cycle read and write");

    // init gating and a good job
    set_ring_base(64'h0000_00AB_CDE0_0000);
    wr(CSR_IRQ_ENABLE, 32'h3);
    wr(CSR_CTRL, 32'h1);
    d = good_desc();
    push_job(d, addr);
    wait_cycles(50);
    check(desc_reads == 0, "no fetch prior STATUS.INIT");
    rd(CSR_STATUS, v);
    check(v[2] == 1'b0, "STATUS.INIT low prior init_done");
    init_done = 1'b1;
    perf_on = 1'b1;
    s0 = starts;
    wait_end(5000, ended);
    perf_on = 1'b0;
    check(ended, "good job ends");
    check(desc_reads == 1 && last_desc_addr == addr,
          "descriptor read at RING_BASE + 128 x RING_TAIL");
    check(starts == s0 + 1, "one job_start for the job");
    check(
        last_stat_addr == addr && last_stat_word == 32'h1
          && last_stat_strb == 64'h0000_0000_0000_F000,
        "status DONE written to bytes 12 to 15");
    rd(CSR_RING_TAIL, v);
    check(v == 1, "RING_TAIL advanced");
    rd(CSR_IRQ_STATUS, v);
    check(v == 1, "IRQ_STATUS.DONE set");
    wait_cycles(2);
    check(irq, "o_irq follows the enabled status");
    rd(CSR_STATUS, v);
    check(v[2:0] == 3'b100, "STATUS idle, not halted, INIT set");
    check(job_gen == 8'd1, "job generation advanced");
    check(!job_active, "job_active low after the status write");
    for (int i = 0; i < N_COUNTERS; i++) begin
      automatic logic [31:0] lo;
      automatic logic [31:0] hi;
      rd(CSR_CNT_BASE + 12'(8 * i), lo);
      rd(CSR_CNT_BASE + 12'(8 * i + 4), hi);
      check({hi, lo} == exp_cnt[i], $sformatf(
            "counter %0d is %0d, model %0d", i, {hi, lo}, exp_cnt[i]));
    end
    begin
      automatic longint unsigned idle_sum = 0;
      for (int i = int'(CNT_IDLE_WINDOW); i <= int'(CNT_IDLE_DRAIN); i++) begin
        idle_sum += dut.u_count.count_r[i];
      end
      idle_sum += dut.u_count.count_r[CNT_IDLE_SLOT];
      check(dut.u_count.count_r[CNT_ACTIVE] > 0 && all_empty_cycles > 0
            && dut.u_count.count_r[CNT_IDLE_WINDOW] > 0 && dut.u_count.count_r[CNT_IDLE_TAIL] > 0,
            "ACTIVE span and both kinds of empty cluster seen");
      check(idle_sum + exp_busy == dut.u_count.count_r[CNT_ACTIVE] * N_CLUSTERS, $sformatf(
            "idle %0d plus busy %0d cluster-cycles is ACTIVE x N_CLUSTERS (%0d)", idle_sum,
            exp_busy, dut.u_count.count_r[CNT_ACTIVE] * N_CLUSTERS));
    end
    wr(CSR_IRQ_STATUS, 32'h1);
    rd(CSR_IRQ_STATUS, v);
    check(v == 0, "W1C clears DONE");
    wait_cycles(2);
    check(!irq, "o_irq low after the clear");
    group("good job: ring fetch, status write, counters");

    // configuration for many random descriptors, half of them malformed
    begin
      int passes = 0;
      int fails = 0;
      int faults;
      int fault;
      int fault_mode;
      for (int n = 0; n < 240; n++) begin
        d = good_desc();
        // up to three faults at once, so the order of the checks matters
        faults = $urandom_range(0, 1) ? $urandom_range(1, 3) : 0;
        repeat (faults) begin
          fault = $urandom_range(0, 14);
          fault_mode = $urandom_range(0, d.order - 1);
          case (fault)
            0: d.order = $urandom_range(0, 1) ? $urandom_range(7, 255) : $urandom_range(0, 1);
            1: d.cmask = $urandom_range(0, 255);
            2: d.extent[fault_mode] = 0;
            3: for (int m = 0; m < d.order; m++) d.extent[m] = 64'($urandom) | 64'h1000;
            4: d.k = $urandom_range(0, 1) ? 0 : $urandom_range(513, 65535);
            5: d.fmt = $urandom_range(6, 255);
            6: d.b_base += 64'($urandom_range(1, 63));
            7: d.idx_base[fault_mode] += 64'($urandom_range(1, 63));
            8: d.c_stride = d.c_stride - 64;
            9: d.b_stride += 64'($urandom_range(1, 63));
            10: d.c_base = 64'hFFFF_FFFF_FFFF_0000;
            11: d.c_base = d.b_base + 64'($urandom_range(0, 64)) * 64;
            12: d.val_base = 64'hFFFF_FFFF_FFFF_FFC0;
            13: d.idx_base[fault_mode] = 64'hFFFF_FFFF_FFF0_0000;
            // arrays of modes at and above the order are not checked
            default: for (int m = d.order; m < 6; m++) d.idx_base[m] = 64'hFFFF_FFFF_FFFF_FFC1;
          endcase
        end
        e  = model(d);
        s0 = starts;
        level_set = $urandom_range(0, 15);
        wr(CSR_WIN_CTRL, level_set);
        push_job(d, addr);
        // a write after the job has started is not seen by that job
        while (dut.state_r == dut.J_IDLE) @(posedge clk);
        wr(CSR_WIN_CTRL, $urandom_range(0, 15));
        wait_end(5000, ended);
        check(ended, "random descriptor ends");
        if (e.field == 0) begin
          passes++;
          check(starts == s0 + 1, "passing descriptor starts a job");
          check(last_stat_word == 32'h1, "passing descriptor completes with DONE");
          check(
              cfg.order == 3'(d.order) && cfg.cmask == 6'(d.cmask) && cfg.k == 10'(d.k)
                && cfg.fmt == dsk_fmt_e'(d.fmt) && cfg.nnz == 32'(d.nnz)
                && cfg.desc_addr == addr && cfg.b_base == d.b_base && cfg.c_stride == d.c_stride,
              "cfg copies the descriptor fields");
          for (int m = 0; m < 6; m++) begin
            check(cfg.place[m] == 48'(e.place[m]), $sformatf(
                  "place[%0d] = %0d, model %0d", m, cfg.place[m], e.place[m]));
          end
          check(cfg.val_bytes_log2 == 2'(e.vbl2) && cfg.prod_log2 == 2'(e.prod_log2),
                "format-derived fields");
          check(cfg.b_lines == 6'(e.b_lines) && cfg.c_lines == 6'(e.c_lines), $sformatf(
                "line counts %0d %0d, model %0d %0d", cfg.b_lines, cfg.c_lines, e.b_lines, e.c_lines
                ));
          check(cfg.b_rows_cap == 13'(e.b_cap) && cfg.c_rows_cap == 10'(e.c_cap), $sformatf(
                "row capacities %0d %0d, model %0d %0d",
                cfg.b_rows_cap,
                cfg.c_rows_cap,
                e.b_cap,
                e.c_cap
                ));
          begin
            automatic int level = (level_set == 0 || level_set > 8) ? 8 : level_set;
            check(cfg.c_rows_level == 10'(e.c_cap * level / 8), $sformatf(
                  "C-row level %0d at C_LEVEL %0d and capacity %0d, model %0d",
                  cfg.c_rows_level, level_set, e.c_cap, e.c_cap * level / 8));
            levels_seen[level] = 1;
          end
          wr(CSR_IRQ_STATUS, 32'h3);
        end else begin
          fails++;
          check(starts == s0, "malformed descriptor starts no job");
          expect_error($sformatf("random descriptor, field %0d", e.field), CAUSE_DESC, e.field,
                       addr, 0, s0);
          clear_irq_resume();
        end
      end
      check(passes > 40 && fails > 40, $sformatf(
            "both outcomes seen (%0d pass, %0d fail)", passes, fails));
      check(levels_seen.num() == 8, "every C level from 1 to 8 seen");
    end
    group("derived cfg fields and checks, random descriptors");

    // every line count of B and C for 4-, 2- and 1-byte formats
    foreach (sweep_fmt[i]) begin
      automatic int bytes = (sweep_fmt[i] == 0) ? 4 : ((sweep_fmt[i] == 1) ? 2 : 1);
      for (int lines = 1; lines <= 32; lines++) begin
        if (lines * 64 / bytes > 512) break;
        d = good_desc();
        d.fmt = sweep_fmt[i];
        d.k = lines * 64 / bytes - $urandom_range(0, 1);
        d.b_stride = 64'(lines * 64);
        d.c_stride = 64'(((4 * d.k + 63) / 64) * 64);
        d.c_base = d.b_base + contraction_rows(d) * d.b_stride + 64'h1_0000;
        e = model(d);
        check(e.field == 0, "sweep descriptor passes the model");
        level_set = $urandom_range(1, 8);
        wr(CSR_WIN_CTRL, level_set);
        push_job(d, addr);
        wait_end(5000, ended);
        check(ended && last_stat_word == 32'h1, "sweep job completes");
        check(
            cfg.b_lines == 6'(e.b_lines) && cfg.c_lines == 6'(e.c_lines)
              && cfg.b_rows_cap == 13'(e.b_cap) && cfg.c_rows_cap == 10'(e.c_cap)
              && cfg.c_rows_level == 10'(e.c_cap * level_set / 8),
            $sformatf(
            "format %0d k %0d: lines %0d %0d caps %0d %0d, model %0d %0d %0d %0d",
            d.fmt,
            d.k,
            cfg.b_lines,
            cfg.c_lines,
            cfg.b_rows_cap,
            cfg.c_rows_cap,
            e.b_lines,
            e.c_lines,
            e.b_cap,
            e.c_cap
            ));
        wr(CSR_IRQ_STATUS, 32'h3);
      end
    end
    group("row capacities for every line count");

    // one directed test per malformed field
    for (int f = 1; f <= 10; f++) begin
      automatic int reads0;
      automatic int writes0;
      d = good_desc();
      case (f)
        1: d.order = 7;
        2: d.cmask = 8'b0000_0000;
        3: d.extent[d.order-1] = 0;
        4: begin
          d.cmask = 8'b1;
          d.extent[0] = 64'h0001_0000;
          d.order = 4;
          d.extent[1] = 64'hFFFF_FFFF;
          d.extent[2] = 64'hFFFF;
          d.extent[3] = 64'h2;
        end
        5: d.k = 513;
        6: d.fmt = 6;
        7: d.val_base += 64'h20;
        8: d.b_stride = 64'(d.k * 4 / 64 * 64) - ((d.fmt == 0) ? 64 : 0) + ((d.fmt == 0) ? 0 : 32);
        9: d.idx_base[0] = 64'hFFFF_FFFF_FFFF_FF00;
        default: d.c_base = d.b_base;
      endcase
      if (f == 8 && model(d).field != 8) d.c_stride = 64;
      if (f == 8 && model(d).field != 8) d.c_stride = 32;
      e = model(d);
      check(e.field == f, $sformatf("directed descriptor for field %0d models as %0d", f, e.field));
      s0 = starts;
      reads0 = desc_reads;
      writes0 = stat_writes;
      push_job(d, addr);
      wait_end(5000, ended);
      check(ended && starts == s0, $sformatf("field %0d: job ends without job_start", f));
      check(desc_reads == reads0 + 1 && stat_writes == writes0 + 1, $sformatf(
            "field %0d: only the descriptor read and the status write", f));
      expect_error($sformatf("field %0d", f), CAUSE_DESC, f, addr, 0, s0);
      wait_cycles(20);
      check(desc_reads == reads0 + 1, "halted ring fetches nothing");
      rd(CSR_RING_TAIL, v);
      clear_irq_resume();
      rd(CSR_STATUS, v);
      check(v[1] == 0, "RESUME clears HALTED");
    end
    group("one test per malformed field");

    // NNZ = 0
    d = good_desc();
    d.nnz = 0;
    s0 = starts;
    push_job(d, addr);
    wait_end(5000, ended);
    check(ended && starts == s0 && last_stat_word == 32'h1,
          "NNZ = 0 completes DONE without job_start");
    rd(CSR_IRQ_STATUS, v);
    check(v == 1, "NNZ = 0 raises DONE");
    wr(CSR_IRQ_STATUS, 32'h1);
    group("NNZ = 0 job");

    // abort while running, with memory traffic still draining
    hold_done = 1;
    d = good_desc();
    s0 = flushes;
    push_job(d, addr);
    while (!job_active) @(posedge clk);
    wait_cycles(20);
    busy_until = cycle + 300;
    wr(CSR_CTRL, 32'h3);
    wait_cycles(100);
    check(stop && flushes == s0, "stop held while the memory side is busy");
    wait_end(5000, ended);
    check(ended && flushes == s0 + 1, "abort: one flush after idle, then the status write");
    expect_error("abort", CAUSE_ABORT, 0, 0, 0, 0);
    clear_irq_resume();
    hold_done = 0;
    wr(CSR_CTRL, 32'h3);
    wait_cycles(10);
    rd(CSR_STATUS, v);
    check(v[1:0] == 2'b00, "abort with no job has no effect");
    wr(CSR_CTRL, 32'h1);
    group("abort");

    // coordinate error, then an AXI error during stop that must not replace it
    hold_done = 1;
    d = good_desc();
    push_job(d, addr);
    while (!job_active) @(posedge clk);
    wait_cycles(10);
    busy_until = cycle + 50;
    @(negedge clk);
    coord_err_valid = 1'b1;
    coord_err_mode  = 3'd4;
    coord_err_nnz   = 32'd123456;
    @(negedge clk);
    coord_err_valid = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    axi_err_valid = 1'b1;
    axi_err       = '{write: 1'b0, stream: 2'd2, resp: 2'b10, addr: 64'h1234_5678_9ABC_DEC0};
    @(negedge clk);
    axi_err_valid = 1'b0;
    wait_end(5000, ended);
    check(ended, "coordinate error job ends");
    expect_error("coordinate error", CAUSE_INDEX, 4, 0, 123456, 0);
    clear_irq_resume();
    group("coordinate error path, first error wins");

    // AXI read error while running
    d = good_desc();
    push_job(d, addr);
    while (!job_active) @(posedge clk);
    wait_cycles(10);
    @(negedge clk);
    axi_err_valid = 1'b1;
    axi_err       = '{write: 1'b0, stream: 2'd3, resp: 2'b11, addr: 64'h0000_7777_0000_1000};
    @(negedge clk);
    axi_err_valid = 1'b0;
    wait_end(5000, ended);
    expect_error("merge read error", CAUSE_RDERR, 3, 64'h0000_7777_0000_1000, 0, 0);
    rd(CSR_ERR_CAUSE, v);
    check(v[17:16] == 2'b11, "ERR_CAUSE holds the AXI response");
    clear_irq_resume();

    // AXI write error
    d = good_desc();
    push_job(d, addr);
    while (!job_active) @(posedge clk);
    @(negedge clk);
    axi_err_valid = 1'b1;
    axi_err       = '{write: 1'b1, stream: 2'd0, resp: 2'b10, addr: 64'h0000_8888_0000_0040};
    @(negedge clk);
    axi_err_valid = 1'b0;
    wait_end(5000, ended);
    expect_error("merge write error", CAUSE_WRERR, 4, 64'h0000_8888_0000_0040, 0, 0);
    clear_irq_resume();

    // descriptor fetch error, reported by the master after the beats
    d = good_desc();
    push_job(d, addr);
    desc_err_addr[addr] = 1;
    s0 = starts;
    while (!beats_open) @(posedge clk);
    while (beats_open) @(posedge clk);
    wait_cycles(1);
    @(negedge clk);
    axi_err_valid = 1'b1;
    axi_err       = '{write: 1'b0, stream: 2'd0, resp: 2'b10, addr: addr};
    @(negedge clk);
    axi_err_valid = 1'b0;
    wait_end(5000, ended);
    check(starts == s0, "failed fetch starts no job");
    expect_error("descriptor read error", CAUSE_RDERR, 0, addr, 0, 0);
    desc_err_addr.delete(addr);
    clear_irq_resume();

    // descriptor fetch error with no report from the master by the flush
    d = good_desc();
    push_job(d, addr);
    desc_err_addr[addr] = 1;
    s0 = starts;
    wait_end(5000, ended);
    check(ended, "failed fetch without a report ends the job");
    check(starts == s0, "failed fetch without a report starts no job");
    expect_error("descriptor read error without a report", CAUSE_RDERR, 0, addr, 0, 0);
    rd(CSR_ERR_CAUSE, v);
    check(v[17:16] == 2'b10, "fetch without a report records SLVERR");
    desc_err_addr.delete(addr);
    clear_irq_resume();

    // status write failure
    d = good_desc();
    d.nnz = 0;
    stat_fail = 1;
    push_job(d, addr);
    wait_end(5000, ended);
    stat_fail = 0;
    wait_cycles(30);
    expect_error("status write error", CAUSE_WRERR, 5, addr, 0, 0);
    rd(CSR_ERR_CAUSE, v);
    check(v[17:16] == 2'b10, "status write SLVERR in ERR_CAUSE");
    clear_irq_resume();

    // status write DECERR: the code comes from the master's report
    d = good_desc();
    d.nnz = 0;
    stat_fail = 1;
    stat_fail_resp = 2'b11;
    push_job(d, addr);
    wait_end(5000, ended);
    stat_fail = 0;
    stat_fail_resp = 2'b10;
    wait_cycles(30);
    expect_error("status write DECERR", CAUSE_WRERR, 5, addr, 0, 0);
    rd(CSR_ERR_CAUSE, v);
    check(v == {14'b0, 2'b11, 8'd5, 4'b0, 4'(CAUSE_WRERR)}, $sformatf(
          "status write DECERR: ERR_CAUSE %h", v));
    clear_irq_resume();

    // failed status write with no report: SLVERR stays
    d = good_desc();
    d.nnz = 0;
    stat_fail = 1;
    stat_report_on = 0;
    push_job(d, addr);
    wait_end(5000, ended);
    stat_fail = 0;
    stat_report_on = 1;
    wait_cycles(30);
    expect_error("status write error without a report", CAUSE_WRERR, 5, addr, 0, 0);
    rd(CSR_ERR_CAUSE, v);
    check(v[17:16] == 2'b10, "status write error without a report records SLVERR");
    clear_irq_resume();
    hold_done = 0;

    // a good job after the error paths
    d = good_desc();
    push_job(d, addr);
    wait_end(5000, ended);
    check(ended && last_stat_word == 32'h1, "good job after the error paths");
    rd(CSR_STATUS, v);
    check(v[1] == 0, "not halted after a good job");
    wr(CSR_IRQ_STATUS, 32'h3);
    group("AXI error paths through stop, idle, flush, status, halt, resume");

    // abort at every point of a job
    begin
      automatic logic [ 5:0] tail0;
      automatic int          f0;
      automatic int          r0;
      automatic longint unsigned addr2;
      logic [31:0] cause;
      logic [63:0] eaddr;
      logic [31:0] enz;

      // descriptor request not yet accepted
      desc_block = 1;
      d = good_desc();
      s0 = starts;
      f0 = flushes;
      r0 = desc_reads;
      push_job(d, addr);
      while (dut.state_r != dut.J_FETCH_REQ) @(posedge clk);
      abort_write();
      check(abort_state == int'(dut.J_FETCH_REQ), "abort done before the descriptor request");
      desc_block = 0;
      wait_end(5000, ended);
      check(ended && starts == s0 && desc_reads == r0 + 1 && flushes == f0 + 1,
            "abort before the fetch: the read completes, no job_start, one flush");
      expect_error("abort before the fetch", CAUSE_ABORT, 0, 0, 0, 0);
      clear_irq_resume();

      // descriptor beats outstanding
      mem_lat = 200;
      d = good_desc();
      s0 = starts;
      push_job(d, addr);
      while (!beats_open) @(posedge clk);
      abort_write();
      check(abort_state == int'(dut.J_FETCH_WAIT), "abort done while the beats are outstanding");
      wait_end(5000, ended);
      mem_lat = 10;
      check(ended && starts == s0 && !beats_open, "abort during the fetch: no job_start");
      expect_error("abort during the fetch", CAUSE_ABORT, 0, 0, 0, 0);
      clear_irq_resume();

      // descriptor checks
      d = good_desc();
      s0 = starts;
      push_job(d, addr);
      while (dut.state_r != dut.J_DECODE) @(posedge clk);
      abort_write();
      check(abort_state == int'(dut.J_DECODE), "abort done during the checks");
      wait_end(5000, ended);
      check(ended && starts == s0, "abort during the checks: no job_start");
      expect_error("abort during the checks", CAUSE_ABORT, 0, 0, 0, 0);
      clear_irq_resume();

      // status request held by the memory side; a second job waits in the ring
      stat_block = 1;
      d = good_desc();
      rd(CSR_RING_TAIL, v);
      tail0 = v[5:0];
      f0 = flushes;
      push_job(d, addr);
      d = good_desc();
      push_job(d, addr2);
      while (dut.state_r != dut.J_STATUS_REQ) @(posedge clk);
      abort_write();
      check(abort_state == int'(dut.J_STATUS_REQ), "abort done while the status request waits");
      stat_block = 0;
      wait_end(5000, ended);
      check(ended && last_stat_addr == addr, "status write of the first job");
      r0 = desc_reads;
      expect_late_abort("abort during the status request", tail0, f0);
      wait_cycles(50);
      check(desc_reads == r0, "the ring halts before the waiting job");
      clear_irq_resume();
      wait_end(5000, ended);
      check(ended && last_stat_addr == addr2 && last_stat_word == 32'h1,
            "the waiting job runs after RESUME");
      read_err(cause, eaddr, enz);
      check(cause == 0 && eaddr == 0 && enz == 0, "error registers cleared by the next job");
      rd(CSR_STATUS, v);
      check(v[7:4] == 4'(CAUSE_ABORT), "STATUS keeps the cause of the last error");
      wr(CSR_IRQ_STATUS, 32'h3);

      // write response outstanding
      stat_extra = 100;
      d = good_desc();
      rd(CSR_RING_TAIL, v);
      tail0 = v[5:0];
      f0 = flushes;
      push_job(d, addr);
      while (dut.state_r != dut.J_STATUS_WAIT) @(posedge clk);
      abort_write();
      check(abort_state == int'(dut.J_STATUS_WAIT), "abort done while the status response waits");
      wait_end(5000, ended);
      stat_extra = 0;
      expect_late_abort("abort during the status response", tail0, f0);
      clear_irq_resume();

      // last cycle of the job, the one that advances RING_TAIL
      d = good_desc();
      d.nnz = 0;
      rd(CSR_RING_TAIL, v);
      tail0 = v[5:0];
      f0 = flushes;
      push_job(d, addr);
      do @(negedge clk); while (!stat_rsp_valid);
      abort_state = -1;
      awvalid = 1'b1;
      wvalid  = 1'b1;
      awaddr  = CSR_CTRL;
      wdata   = 32'h3;
      wstrb   = 4'hF;
      @(posedge clk);
      check(awready && wready, "abort write accepted");
      @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;
      bready  = 1'b1;
      while (!bvalid) @(negedge clk);
      @(negedge clk);
      bready = 1'b0;
      check(abort_state == int'(dut.J_END), "abort done in the cycle RING_TAIL advances");
      wait_cycles(4);
      expect_late_abort("abort as the job ends", tail0, f0);
      clear_irq_resume();

      // after the job: no job in progress, no effect
      d = good_desc();
      push_job(d, addr);
      wait_end(5000, ended);
      abort_write();
      check(abort_state == int'(dut.J_IDLE), "abort done with no job in progress");
      wait_cycles(10);
      rd(CSR_STATUS, v);
      check(v[1:0] == 2'b00, "abort after the job has no effect");
      rd(CSR_IRQ_STATUS, v);
      check(v == 32'h1, "only DONE after an abort that follows the job");
      wr(CSR_IRQ_STATUS, 32'h3);

      // abort during the stop of another cause, then during its status write
      hold_done = 1;
      d = good_desc();
      push_job(d, addr);
      while (!job_active) @(posedge clk);
      busy_until = cycle + 200;
      @(negedge clk);
      coord_err_valid = 1'b1;
      coord_err_mode  = 3'd1;
      coord_err_nnz   = 32'd777;
      @(negedge clk);
      coord_err_valid = 1'b0;
      while (!stop) @(posedge clk);
      abort_write();
      check(abort_state == int'(dut.J_STOP), "abort done during the stop of an index error");
      stat_extra = 100;
      while (dut.state_r != dut.J_STATUS_WAIT) @(posedge clk);
      abort_write();
      wait_end(5000, ended);
      stat_extra = 0;
      expect_error("index error with aborts during its stop and status", CAUSE_INDEX, 1, 0, 777,
                   0);
      clear_irq_resume();

      // a later abort, then a failed status write: the failure wins
      hold_done = 0;
      stat_extra = 100;
      stat_fail = 1;
      d = good_desc();
      push_job(d, addr);
      while (dut.state_r != dut.J_STATUS_WAIT) @(posedge clk);
      abort_write();
      wait_end(5000, ended);
      stat_fail = 0;
      stat_extra = 0;
      wait_cycles(30);
      expect_error("abort, then a failed status write", CAUSE_WRERR, 5, addr, 0, 0);
      clear_irq_resume();
    end
    group("abort at each point of a job");

    // two failing jobs in a row: the registers describe the last job only
    begin
      logic [31:0] cause;
      logic [63:0] eaddr;
      logic [31:0] enz;
      hold_done = 1;
      d = good_desc();
      push_job(d, addr);
      while (!job_active) @(posedge clk);
      @(negedge clk);
      coord_err_valid = 1'b1;
      coord_err_mode  = 3'd3;
      coord_err_nnz   = 32'hABCD_0123;
      @(negedge clk);
      coord_err_valid = 1'b0;
      wait_end(5000, ended);
      expect_error("first failing job", CAUSE_INDEX, 3, 0, 64'hABCD_0123, 0);
      wait_cycles(20);
      read_err(cause, eaddr, enz);
      check(cause[3:0] == 4'(CAUSE_INDEX) && enz == 32'hABCD_0123,
            "first error held while the ring is halted");
      clear_irq_resume();
      read_err(cause, eaddr, enz);
      check(cause[3:0] == 4'(CAUSE_INDEX) && enz == 32'hABCD_0123,
            "first error held through RESUME");

      d = good_desc();
      push_job(d, addr);
      while (!job_active) @(posedge clk);
      read_err(cause, eaddr, enz);
      check(cause == 0 && eaddr == 0 && enz == 0, "error registers cleared at the next job start");
      @(negedge clk);
      axi_err_valid = 1'b1;
      axi_err       = '{write: 1'b0, stream: 2'd1, resp: 2'b10, addr: 64'h0000_4444_0000_0080};
      @(negedge clk);
      axi_err_valid = 1'b0;
      wait_end(5000, ended);
      expect_error("second failing job", CAUSE_RDERR, 1, 64'h0000_4444_0000_0080, 0, 0);
      clear_irq_resume();
      hold_done = 0;

      d = good_desc();
      push_job(d, addr);
      wait_end(5000, ended);
      check(ended && last_stat_word == 32'h1, "good job after two failing jobs");
      read_err(cause, eaddr, enz);
      check(cause == 0 && eaddr == 0 && enz == 0, "error registers zero after a good job");
      rd(CSR_STATUS, v);
      check(v[7:4] == 4'(CAUSE_RDERR), "STATUS cause of the last error kept");
      wr(CSR_IRQ_STATUS, 32'h3);
    end
    group("error registers across two failing jobs");

    // set and clear of IRQ_STATUS.DONE in one cycle
    d = good_desc();
    d.nnz = 0;
    push_job(d, addr);
    // The block takes the response at the next edge and sets DONE at the one
    // after, and a write accepted at an edge is done at the next one.
    do @(negedge clk); while (!stat_rsp_valid);
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = CSR_IRQ_STATUS;
    wdata   = 32'h1;
    wstrb   = 4'hF;
    @(posedge clk);
    check(awready && wready, "clearing write accepted");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    @(posedge clk);
    check(dut.wr_do && dut.state_r == dut.J_END, "clearing write done in the cycle DONE is set");
    @(negedge clk);
    bready = 1'b1;
    @(negedge clk);
    bready = 1'b0;
    rd(CSR_IRQ_STATUS, v);
    check(v[0] == 1'b1, "DONE stays set when set and cleared in one cycle");
    wr(CSR_IRQ_STATUS, 32'h1);
    rd(CSR_IRQ_STATUS, v);
    check(v[0] == 1'b0, "DONE clears afterwards");
    group("W1C of IRQ_STATUS with set and clear in one cycle");

    // ENABLE low: no fetch; clearing ENABLE mid-job lets the job finish
    wr(CSR_CTRL, 32'h0);
    s0 = desc_reads;
    d  = good_desc();
    push_job(d, addr);
    wait_cycles(100);
    check(desc_reads == s0, "no fetch while ENABLE is low");
    wr(CSR_CTRL, 32'h1);
    while (!job_active) @(posedge clk);
    wr(CSR_CTRL, 32'h0);
    wait_end(5000, ended);
    check(ended && last_stat_word == 32'h1, "job finishes after ENABLE clears");
    d  = good_desc();
    s0 = desc_reads;
    push_job(d, addr);
    wait_cycles(100);
    check(desc_reads == s0, "no further fetch");
    wr(CSR_CTRL, 32'h1);
    wait_end(5000, ended);
    wr(CSR_IRQ_STATUS, 32'h3);
    group("ENABLE gating");

    // reset during a CSR write
    @(negedge clk);
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = CSR_PART_CAP;
    wdata   = 32'h0000_5555;
    wstrb   = 4'hF;
    rst_n   = 1'b0;
    @(negedge clk);
    check(!awready && !wready, "no write accepted in reset");
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    bready = 1'b0;
    ring_base = 64'h0;
    rd(CSR_PART_CAP, v);
    check(v == 32'h0126, "register at reset value after reset during a write");
    rd(CSR_RING_TAIL, v);
    check(v == 0, "ring tail reset");
    // a write waiting as reset ends is taken in the first cycle after it
    @(negedge clk);
    rst_n   = 1'b0;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = CSR_PART_CAP;
    wdata   = 32'h0000_0077;
    wstrb   = 4'hF;
    wait_cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    check(awready && wready, "write accepted in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    while (!bvalid) @(negedge clk);
    check(bresp == 2'b00, "first-cycle write answered OKAY");
    @(negedge clk);
    bready = 1'b0;
    rd(CSR_PART_CAP, v);
    check(v == 32'h0077, "first-cycle write took effect");
    group("reset during a CSR write");

    // reset during a descriptor fetch; the memory side is reset with the block
    set_ring_base(64'h0000_0055_0000_0000);
    wr(CSR_CTRL, 32'h1);
    mem_lat = 200;
    d = good_desc();
    push_job(d, addr);
    while (!beats_open) @(posedge clk);
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    check(!desc_req_valid && !stat_req_valid && !job_start && !stop, "quiet in reset mid-fetch");
    wait_cycles(3);
    @(negedge clk);
    rst_n   = 1'b1;
    mem_lat = 10;
    // access in the first cycle after this reset
    arvalid = 1'b1;
    araddr  = CSR_STATUS;
    @(posedge clk);
    check(arready, "read accepted in the first cycle after a reset mid-fetch");
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    @(posedge clk);
    check(rvalid && rdata[1:0] == 2'b00, "STATUS idle after reset");
    @(negedge clk);
    rready = 1'b0;
    rd(CSR_RING_HEAD, v);
    check(v == 0, "head reset");
    set_ring_base(64'h0000_0055_0000_0000);
    wr(CSR_CTRL, 32'h1);
    d = good_desc();
    push_job(d, addr);
    wait_end(5000, ended);
    check(ended && last_stat_word == 32'h1 && last_desc_addr == addr,
          "job runs after reset mid-fetch");
    group("reset during a descriptor fetch");

    $display("tb_cmd: %0d checks, %0d failed", checks, errors);
    if (errors != 0) $fatal(1, "tb_cmd failed");
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "tb_cmd timed out");
  end

endmodule
