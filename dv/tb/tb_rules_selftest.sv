// =============================================================================
// tb_rules_selftest.sv : planted port traffic against tb_mem_rules
// =============================================================================

// Testbench state starts at its declared value and clocked monitors update
// it with blocking assignments, so both style warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_rules_selftest;
  import tb_pkg::*;

  localparam logic [63:0] RING = 64'h0001_0000;
  localparam logic [63:0] C_BASE = 64'h0020_0000;
  localparam logic [63:0] C_STRIDE = 64'd192;
  localparam logic [63:0] B_BASE = 64'h0030_0000;
  localparam logic [63:0] VAL_BASE = 64'h0010_4000;
  localparam logic [63:0] STATUS_STRB = 64'h0000_0000_0000_F000;
  localparam logic [63:0] LAST_STRB = 64'h0000_0000_0000_FFFF;

  // ---------------------------------------------------------------------------
  // Clock, reset and port signals
  // ---------------------------------------------------------------------------
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;

  always #1 clk = ~clk;

  logic         csr_awvalid = 1'b0;
  logic         csr_awready = 1'b0;
  logic [ 11:0] csr_awaddr = '0;
  logic         csr_wvalid = 1'b0;
  logic         csr_wready = 1'b0;
  logic [ 31:0] csr_wdata = '0;
  logic [  3:0] csr_wstrb = '0;
  logic         csr_bvalid = 1'b0;
  logic         csr_bready = 1'b0;
  logic [  1:0] csr_bresp = '0;

  logic         awvalid = 1'b0;
  logic         awready = 1'b0;
  logic [  5:0] awid = '0;
  logic [ 63:0] awaddr = '0;
  logic [  7:0] awlen = '0;
  logic         wvalid = 1'b0;
  logic         wready = 1'b0;
  logic [ 63:0] wstrb = '0;
  logic         bvalid = 1'b0;
  logic         bready = 1'b0;
  logic [  5:0] bid = '0;
  logic [  1:0] bresp = '0;
  logic         arvalid = 1'b0;
  logic         arready = 1'b0;
  logic [  5:0] arid = '0;
  logic [ 63:0] araddr = '0;
  logic [  7:0] arlen = '0;
  logic         rvalid = 1'b0;
  logic         rready = 1'b0;
  logic [  5:0] rid = '0;
  logic [  1:0] rresp = '0;
  logic         rlast = 1'b0;

  // ---------------------------------------------------------------------------
  // Backdoor memory and the checker
  // ---------------------------------------------------------------------------
  // The memory model only holds the descriptors and index arrays that the
  // checker reads by backdoor; its channels stay idle.
  logic         mem_awready;
  logic         mem_wready;
  logic         mem_bvalid;
  logic [  5:0] mem_bid;
  logic [  1:0] mem_bresp;
  logic         mem_arready;
  logic         mem_rvalid;
  logic [  5:0] mem_rid;
  logic [511:0] mem_rdata;
  logic [  1:0] mem_rresp;
  logic         mem_rlast;

  tb_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(1'b0),
      .o_awready(mem_awready),
      .i_awid   (6'd0),
      .i_awaddr (64'd0),
      .i_awlen  (8'd0),
      .i_awsize (3'd6),
      .i_awburst(2'd1),
      .i_wvalid (1'b0),
      .o_wready (mem_wready),
      .i_wdata  (512'd0),
      .i_wstrb  (64'd0),
      .i_wlast  (1'b0),
      .o_bvalid (mem_bvalid),
      .i_bready (1'b0),
      .o_bid    (mem_bid),
      .o_bresp  (mem_bresp),
      .i_arvalid(1'b0),
      .o_arready(mem_arready),
      .i_arid   (6'd0),
      .i_araddr (64'd0),
      .i_arlen  (8'd0),
      .i_arsize (3'd6),
      .i_arburst(2'd1),
      .o_rvalid (mem_rvalid),
      .i_rready (1'b0),
      .o_rid    (mem_rid),
      .o_rdata  (mem_rdata),
      .o_rresp  (mem_rresp),
      .o_rlast  (mem_rlast)
  );

  tb_mem_rules u_rules (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_csr_awvalid(csr_awvalid),
      .i_csr_awready(csr_awready),
      .i_csr_awaddr (csr_awaddr),
      .i_csr_wvalid (csr_wvalid),
      .i_csr_wready (csr_wready),
      .i_csr_wdata  (csr_wdata),
      .i_csr_wstrb  (csr_wstrb),
      .i_csr_bvalid (csr_bvalid),
      .i_csr_bready (csr_bready),
      .i_csr_bresp  (csr_bresp),
      .i_awvalid    (awvalid),
      .i_awready    (awready),
      .i_awid       (awid),
      .i_awaddr     (awaddr),
      .i_awlen      (awlen),
      .i_wvalid     (wvalid),
      .i_wready     (wready),
      .i_wstrb      (wstrb),
      .i_bvalid     (bvalid),
      .i_bready     (bready),
      .i_bid        (bid),
      .i_bresp      (bresp),
      .i_arvalid    (arvalid),
      .i_arready    (arready),
      .i_arid       (arid),
      .i_araddr     (araddr),
      .i_arlen      (arlen),
      .i_rvalid     (rvalid),
      .i_rready     (rready),
      .i_rid        (rid),
      .i_rresp      (rresp),
      .i_rlast      (rlast)
  );

  // ---------------------------------------------------------------------------
  // Job image
  // ---------------------------------------------------------------------------
  // Order 3, mode 1 contracted, extents 4, 5 and 6, FP32, k = 20, four
  // nonzeros. Rows 9, 0 and 23 and keys 2, 0 and 4 are reached, and the
  // fourth nonzero has index 9 in mode 1, so its row 13 is not. Entry 2
  // holds the first three nonzeros only, so its job has no index error,
  // and B rows of 192 bytes, so line 2 of each row is padding.
  function automatic logic [1023:0] descriptor(input logic [15:0] k, input logic [31:0] nnz,
                                               input logic [63:0] b_stride);
    logic [1023:0] raw = '0;
    raw[7:0]              = 8'd3;
    raw[15:8]             = 8'd0;
    raw[23:16]            = 8'b010;
    raw[8*'h04+:16]       = k;
    raw[8*'h08+:32]       = nnz;
    raw[8*'h0C+:32]       = 32'h5A5A5A5A;
    raw[8*'h10+:32]       = 32'd4;
    raw[8*'h14+:32]       = 32'd5;
    raw[8*'h18+:32]       = 32'd6;
    raw[8*'h28+:64]       = 64'h0010_4000;
    raw[8*'h30+:64]       = 64'h0030_0000;
    raw[8*'h38+:64]       = b_stride;
    raw[8*'h40+:64]       = C_BASE;
    raw[8*'h48+:64]       = C_STRIDE;
    raw[8*'h50+:64]       = 64'h0010_1000;
    raw[8*'h58+:64]       = 64'h0010_2000;
    raw[8*'h60+:64]       = 64'h0010_3000;
    return raw;
  endfunction

  function automatic void load_image();
    logic [1023:0] raw;
    logic [ 511:0] line;
    raw = descriptor(16'd20, 32'd4, 64'd128);
    u_mem.poke(RING, raw[511:0]);
    u_mem.poke(RING + 64'd64, raw[1023:512]);
    raw = descriptor(16'd513, 32'd4, 64'd128);
    u_mem.poke(RING + 64'd128, raw[511:0]);
    u_mem.poke(RING + 64'd192, raw[1023:512]);
    raw = descriptor(16'd20, 32'd3, 64'd192);
    u_mem.poke(RING + 64'd256, raw[511:0]);
    u_mem.poke(RING + 64'd320, raw[1023:512]);
    line = '0;
    line[127:0] = {32'd2, 32'd3, 32'd0, 32'd1};
    u_mem.poke(64'h0010_1000, line);
    line[127:0] = {32'd9, 32'd4, 32'd0, 32'd2};
    u_mem.poke(64'h0010_2000, line);
    line[127:0] = {32'd1, 32'd5, 32'd0, 32'd3};
    u_mem.poke(64'h0010_3000, line);
  endfunction

  function automatic logic [63:0] row_addr(input int unsigned row);
    return C_BASE + 64'(row) * C_STRIDE;
  endfunction

  function automatic logic [63:0] b_row_addr(input int unsigned key, input int unsigned stride);
    return B_BASE + 64'(key) * 64'(stride);
  endfunction

  // ---------------------------------------------------------------------------
  // Port transfers, one cycle each
  // ---------------------------------------------------------------------------
  task automatic tick();
    @(negedge clk);
    csr_awvalid = 1'b0;
    csr_awready = 1'b0;
    csr_wvalid  = 1'b0;
    csr_wready  = 1'b0;
    csr_bvalid  = 1'b0;
    csr_bready  = 1'b0;
    awvalid     = 1'b0;
    awready     = 1'b0;
    wvalid      = 1'b0;
    wready      = 1'b0;
    bvalid      = 1'b0;
    bready      = 1'b0;
    arvalid     = 1'b0;
    arready     = 1'b0;
    rvalid      = 1'b0;
    rready      = 1'b0;
  endtask

  task automatic csr_write(input logic [11:0] offset, input logic [31:0] data);
    csr_awvalid = 1'b1;
    csr_awready = 1'b1;
    csr_awaddr  = offset;
    csr_wvalid  = 1'b1;
    csr_wready  = 1'b1;
    csr_wdata   = data;
    csr_wstrb   = 4'hF;
    tick();
    csr_bvalid = 1'b1;
    csr_bready = 1'b1;
    csr_bresp  = RESP_OKAY;
    tick();
  endtask

  task automatic write_addr(input logic [5:0] id, input logic [63:0] addr, input int beats);
    awvalid = 1'b1;
    awready = 1'b1;
    awid    = id;
    awaddr  = addr;
    awlen   = 8'(beats - 1);
    tick();
  endtask

  task automatic write_beat(input logic [63:0] strb);
    wvalid = 1'b1;
    wready = 1'b1;
    wstrb  = strb;
    tick();
  endtask

  task automatic write_resp(input logic [5:0] id);
    bvalid = 1'b1;
    bready = 1'b1;
    bid    = id;
    tick();
  endtask

  task automatic read_addr(input logic [5:0] id, input logic [63:0] addr, input int beats);
    arvalid = 1'b1;
    arready = 1'b1;
    arid    = id;
    araddr  = addr;
    arlen   = 8'(beats - 1);
    tick();
  endtask

  task automatic read_beat(input logic [5:0] id, input logic [1:0] resp, input bit last);
    rvalid = 1'b1;
    rready = 1'b1;
    rid    = id;
    rresp  = resp;
    rlast  = last;
    tick();
  endtask

  // A whole C row of k = 20: two beats, the second with four words
  task automatic write_row(input logic [5:0] id, input int unsigned row);
    write_addr(id, row_addr(row), 2);
    write_beat('1);
    write_beat(LAST_STRB);
  endtask

  task automatic write_status(input logic [5:0] id, input logic [63:0] desc);
    write_addr(id, desc, 1);
    write_beat(STATUS_STRB);
  endtask

  // A whole read burst with OKAY beats
  task automatic read_burst(input logic [5:0] id, input logic [63:0] addr, input int beats);
    read_addr(id, addr, beats);
    for (int i = 0; i < beats; i++) read_beat(id, RESP_OKAY, i == beats - 1);
  endtask

  task automatic wait_ticks(input int unsigned count);
    for (int unsigned i = 0; i < count; i++) tick();
  endtask

  // Reset, ring base, and the descriptor read of ring entry `slot`
  task automatic start_job(input int unsigned slot);
    rst_n = 1'b0;
    tick();
    tick();
    rst_n = 1'b1;
    csr_write(12'h010, RING[31:0]);
    csr_write(12'h014, RING[63:32]);
    read_addr(6'd1, RING + 64'(128 * slot), 2);
    read_beat(6'd1, RESP_OKAY, 1'b0);
    read_beat(6'd1, RESP_OKAY, 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  int unsigned scenarios = 0;
  int unsigned start_count = 0;

  task automatic begin_scenario();
    start_count = u_rules.violations;
    u_rules.last_rule = "";
  endtask

  // An empty rule means the traffic is legal and nothing may fire
  task automatic expect_rule(input string name, input string rule);
    int unsigned seen = u_rules.violations - start_count;
    scenarios++;
    if (rule == "" && seen != 0)
      tb_fail($sformatf("%s: legal traffic, rule %s fired", name, u_rules.last_rule));
    else if (rule != "" && seen == 0) tb_fail($sformatf("%s: rule %s did not fire", name, rule));
    else if (rule != "" && u_rules.last_rule != rule)
      tb_fail($sformatf("%s: rule %s fired, expected %s", name, u_rules.last_rule, rule));
    else $display("SELFTEST %s: %s", name, (rule == "") ? "no violation" : {"rule ", rule});
  endtask

  initial begin
    u_rules.count_only = 1'b1;
    load_image();
    tick();

    // Legal job: rows, a read after the response, a response in the cycle
    // of the next write to the line, and the status write
    begin_scenario();
    start_job(0);
    write_row(6'd2, 9);
    write_resp(6'd2);
    read_addr(6'd3, row_addr(9), 2);
    read_beat(6'd3, RESP_OKAY, 1'b0);
    read_beat(6'd3, RESP_OKAY, 1'b1);
    write_row(6'd2, 0);
    bvalid  = 1'b1;
    bready  = 1'b1;
    bid     = 6'd2;
    awvalid = 1'b1;
    awready = 1'b1;
    awid    = 6'd4;
    awaddr  = row_addr(0);
    awlen   = 8'd1;
    tick();
    write_beat('1);
    write_beat(LAST_STRB);
    write_resp(6'd4);
    write_row(6'd5, 23);
    write_resp(6'd5);
    write_status(6'd6, RING);
    write_resp(6'd6);
    expect_rule("legal job", "");

    // Order: a second write, and a read, while a write to the line is open
    begin_scenario();
    start_job(0);
    write_row(6'd2, 9);
    write_row(6'd3, 9);
    expect_rule("second write before the response", "order");
    begin_scenario();
    start_job(0);
    write_row(6'd2, 23);
    read_addr(6'd3, row_addr(23) + 64'd64, 1);
    expect_rule("read before the response", "order");

    begin_scenario();
    start_job(0);
    read_addr(6'd2, row_addr(9), 2);
    read_beat(6'd2, RESP_OKAY, 1'b0);
    read_beat(6'd2, RESP_OKAY, 1'b1);
    read_addr(6'd3, row_addr(9), 2);
    expect_rule("second merge read before the first write", "order");
    begin_scenario();
    start_job(0);
    read_addr(6'd2, row_addr(9), 2);
    read_beat(6'd2, RESP_SLVERR, 1'b0);
    read_beat(6'd2, RESP_SLVERR, 1'b1);
    read_addr(6'd3, row_addr(9), 2);
    read_beat(6'd3, RESP_OKAY, 1'b0);
    read_beat(6'd3, RESP_OKAY, 1'b1);
    write_row(6'd4, 9);
    write_resp(6'd4);
    read_addr(6'd5, row_addr(9), 2);
    expect_rule("merge read after a dropped merge and a response", "");

    // Response: the status write while a C write is open
    begin_scenario();
    start_job(0);
    write_row(6'd2, 0);
    write_status(6'd3, RING);
    expect_rule("status write before a C response", "response");

    // Address
    begin_scenario();
    start_job(0);
    write_row(6'd2, 13);
    expect_rule("row of an out-of-range nonzero", "address");
    begin_scenario();
    start_job(0);
    write_addr(6'd2, row_addr(9), 2);
    write_beat('1);
    write_beat(64'h0000_0000_000F_FFFF);
    expect_rule("strobe of word k", "address");
    begin_scenario();
    start_job(0);
    write_addr(6'd2, row_addr(9), 3);
    write_beat('1);
    write_beat(LAST_STRB);
    write_beat('1);
    expect_rule("padding line of a row", "address");
    begin_scenario();
    start_job(0);
    write_status(6'd2, RING);
    write_resp(6'd2);
    write_row(6'd3, 9);
    expect_rule("C write after the status write", "address");
    begin_scenario();
    start_job(0);
    write_addr(6'd2, RING, 1);
    write_beat(64'h0000_0000_000F_F000);
    expect_rule("status strobes", "address");
    begin_scenario();
    start_job(1);
    write_row(6'd2, 9);
    expect_rule("C write of a job with K = 513", "address");
    begin_scenario();
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    csr_write(12'h010, RING[31:0]);
    read_addr(6'd1, RING, 2);
    read_beat(6'd1, RESP_SLVERR, 1'b0);
    read_beat(6'd1, RESP_SLVERR, 1'b1);
    write_row(6'd2, 9);
    expect_rule("C write after a descriptor read error", "address");
    begin_scenario();
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    csr_write(12'h010, RING[31:0]);
    read_addr(6'd1, RING, 2);
    read_beat(6'd1, RESP_OKAY, 1'b0);
    csr_write(12'h008, 32'h3);
    read_beat(6'd1, RESP_OKAY, 1'b1);
    write_row(6'd2, 9);
    expect_rule("C write after an abort in the descriptor read", "address");

    // Read: the job's footprint only
    begin_scenario();
    start_job(0);
    read_burst(6'd2, 64'h0010_1000, 1);
    read_burst(6'd3, 64'h0010_2000, 1);
    read_burst(6'd4, 64'h0010_3000, 1);
    read_burst(6'd5, VAL_BASE, 1);
    read_burst(6'd6, b_row_addr(2, 128), 2);
    read_burst(6'd7, b_row_addr(0, 128), 2);
    read_burst(6'd8, row_addr(23), 2);
    write_row(6'd2, 23);
    write_resp(6'd2);
    write_status(6'd3, RING);
    write_resp(6'd3);
    start_job(2);
    read_burst(6'd2, b_row_addr(4, 192), 2);
    expect_rule("reads of arrays, B rows of reached keys and a reached C row", "");
    begin_scenario();
    start_job(0);
    read_addr(6'd2, b_row_addr(1, 128), 2);
    expect_rule("B row of a key no nonzero reaches", "read");
    begin_scenario();
    start_job(2);
    read_addr(6'd2, b_row_addr(2, 192), 3);
    expect_rule("padding line of a B row", "read");
    begin_scenario();
    start_job(0);
    read_addr(6'd2, 64'h0010_1040, 1);
    expect_rule("index line past the last nonzero", "read");
    begin_scenario();
    start_job(0);
    read_addr(6'd2, VAL_BASE, 2);
    expect_rule("value burst past the last nonzero", "read");
    begin_scenario();
    start_job(0);
    read_addr(6'd2, row_addr(13), 2);
    expect_rule("C read of a row no nonzero reaches", "read");
    begin_scenario();
    start_job(0);
    write_status(6'd2, RING);
    write_resp(6'd2);
    read_addr(6'd3, 64'h0010_1000, 1);
    expect_rule("read after the status write", "read");
    begin_scenario();
    start_job(1);
    read_addr(6'd2, 64'h0010_1000, 1);
    expect_rule("index read of a job with K = 513", "read");
    begin_scenario();
    start_job(0);
    read_addr(6'd2, RING, 3);
    expect_rule("descriptor read past its entry", "read");
    begin_scenario();
    start_job(0);
    read_addr(6'd2, 64'h0010_1000, 65);
    expect_rule("read burst of 65 beats", "read");
    begin_scenario();
    start_job(0);
    wait_ticks(100);
    csr_write(12'h008, 32'h3);
    read_addr(6'd2, 64'h0010_1000, 1);
    expect_rule("read after an abort in the descriptor checks", "read");
    begin_scenario();
    start_job(0);
    wait_ticks(360);
    csr_write(12'h008, 32'h3);
    read_addr(6'd2, 64'h0010_1000, 1);
    write_status(6'd3, RING);
    write_resp(6'd3);
    expect_rule("read after an abort past the descriptor checks", "");

    // Merge: every merge read of a job without a cause is written
    begin_scenario();
    start_job(2);
    read_burst(6'd2, row_addr(9), 2);
    write_row(6'd3, 9);
    write_resp(6'd3);
    write_status(6'd4, RING + 64'd256);
    write_resp(6'd4);
    expect_rule("merge read and its write", "");
    begin_scenario();
    start_job(2);
    read_burst(6'd2, row_addr(9), 2);
    write_status(6'd4, RING + 64'd256);
    expect_rule("merge read without a write", "merge");
    begin_scenario();
    start_job(2);
    read_burst(6'd2, row_addr(9), 2);
    wait_ticks(400);
    csr_write(12'h008, 32'h3);
    write_status(6'd4, RING + 64'd256);
    write_resp(6'd4);
    expect_rule("merge read ended by an abort", "");
    begin_scenario();
    start_job(2);
    read_burst(6'd2, row_addr(9), 2);
    write_row(6'd3, 0);
    bresp = RESP_SLVERR;
    write_resp(6'd3);
    bresp = RESP_OKAY;
    write_status(6'd4, RING + 64'd256);
    write_resp(6'd4);
    expect_rule("merge read ended by a write error", "");
    begin_scenario();
    start_job(0);
    read_burst(6'd2, row_addr(9), 2);
    write_status(6'd4, RING);
    write_resp(6'd4);
    expect_rule("merge read in a job with an index error", "");

    // Reset completes the open writes
    begin_scenario();
    start_job(0);
    write_row(6'd2, 9);
    start_job(0);
    write_row(6'd3, 9);
    write_resp(6'd3);
    expect_rule("write after a reset with a write open", "");

    if (!tb_pkg::failed) begin
      $display("TB PASS %0d scenarios", scenarios);
      $finish;
    end else begin
      $display("TB FAIL %s", tb_pkg::fail_reason);
      $fatal(1, "rules self-test failure");
    end
  end

endmodule

/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
