// =============================================================================
// tb_top.sv : top-level testbench and script interpreter
// =============================================================================

// Testbench state starts at its declared value and clocked monitors update
// it with blocking assignments, so both style warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_top #(
    parameter int unsigned N_CLUSTERS = 8,
    parameter int unsigned WINDOW_NNZ = 2048
);
  import dsk_pkg::*;
  import tb_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 200_000;
  localparam longint unsigned QUIET_CYCLES = 10_000;
  localparam int unsigned POWER_ON_RESET = 16;
  localparam int unsigned POLL_GAP = 32;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Ports of the block
  // ---------------------------------------------------------------------------
  logic                csr_awvalid;
  logic                csr_awready;
  logic [        11:0] csr_awaddr;
  logic                csr_wvalid;
  logic                csr_wready;
  logic [        31:0] csr_wdata;
  logic [         3:0] csr_wstrb;
  logic                csr_bvalid;
  logic                csr_bready;
  logic [         1:0] csr_bresp;
  logic                csr_arvalid;
  logic                csr_arready;
  logic [        11:0] csr_araddr;
  logic                csr_rvalid;
  logic                csr_rready;
  logic [        31:0] csr_rdata;
  logic [         1:0] csr_rresp;

  logic                mem_awvalid;
  logic                mem_awready;
  logic [AXI_ID_W-1:0] mem_awid;
  logic [  ADDR_W-1:0] mem_awaddr;
  logic [         7:0] mem_awlen;
  logic [         2:0] mem_awsize;
  logic [         1:0] mem_awburst;
  logic                mem_wvalid;
  logic                mem_wready;
  logic [  LINE_W-1:0] mem_wdata;
  logic [  STRB_W-1:0] mem_wstrb;
  logic                mem_wlast;
  logic                mem_bvalid;
  logic                mem_bready;
  logic [AXI_ID_W-1:0] mem_bid;
  logic [         1:0] mem_bresp;
  logic                mem_arvalid;
  logic                mem_arready;
  logic [AXI_ID_W-1:0] mem_arid;
  logic [  ADDR_W-1:0] mem_araddr;
  logic [         7:0] mem_arlen;
  logic [         2:0] mem_arsize;
  logic [         1:0] mem_arburst;
  logic                mem_rvalid;
  logic                mem_rready;
  logic [AXI_ID_W-1:0] mem_rid;
  logic [  LINE_W-1:0] mem_rdata;
  logic [         1:0] mem_rresp;
  logic                mem_rlast;

  logic                irq;

  // ---------------------------------------------------------------------------
  // Block under test
  // ---------------------------------------------------------------------------
  dsk_top #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_csr_awvalid(csr_awvalid),
      .o_csr_awready(csr_awready),
      .i_csr_awaddr (csr_awaddr),
      .i_csr_wvalid (csr_wvalid),
      .o_csr_wready (csr_wready),
      .i_csr_wdata  (csr_wdata),
      .i_csr_wstrb  (csr_wstrb),
      .o_csr_bvalid (csr_bvalid),
      .i_csr_bready (csr_bready),
      .o_csr_bresp  (csr_bresp),
      .i_csr_arvalid(csr_arvalid),
      .o_csr_arready(csr_arready),
      .i_csr_araddr (csr_araddr),
      .o_csr_rvalid (csr_rvalid),
      .i_csr_rready (csr_rready),
      .o_csr_rdata  (csr_rdata),
      .o_csr_rresp  (csr_rresp),
      .o_mem_awvalid(mem_awvalid),
      .i_mem_awready(mem_awready),
      .o_mem_awid   (mem_awid),
      .o_mem_awaddr (mem_awaddr),
      .o_mem_awlen  (mem_awlen),
      .o_mem_awsize (mem_awsize),
      .o_mem_awburst(mem_awburst),
      .o_mem_wvalid (mem_wvalid),
      .i_mem_wready (mem_wready),
      .o_mem_wdata  (mem_wdata),
      .o_mem_wstrb  (mem_wstrb),
      .o_mem_wlast  (mem_wlast),
      .i_mem_bvalid (mem_bvalid),
      .o_mem_bready (mem_bready),
      .i_mem_bid    (mem_bid),
      .i_mem_bresp  (mem_bresp),
      .o_mem_arvalid(mem_arvalid),
      .i_mem_arready(mem_arready),
      .o_mem_arid   (mem_arid),
      .o_mem_araddr (mem_araddr),
      .o_mem_arlen  (mem_arlen),
      .o_mem_arsize (mem_arsize),
      .o_mem_arburst(mem_arburst),
      .i_mem_rvalid (mem_rvalid),
      .o_mem_rready (mem_rready),
      .i_mem_rid    (mem_rid),
      .i_mem_rdata  (mem_rdata),
      .i_mem_rresp  (mem_rresp),
      .i_mem_rlast  (mem_rlast),
      .o_irq        (irq)
  );

  // ---------------------------------------------------------------------------
  // Memory, CSR master and checkers
  // ---------------------------------------------------------------------------
  tb_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(mem_awvalid),
      .o_awready(mem_awready),
      .i_awid   (mem_awid),
      .i_awaddr (mem_awaddr),
      .i_awlen  (mem_awlen),
      .i_awsize (mem_awsize),
      .i_awburst(mem_awburst),
      .i_wvalid (mem_wvalid),
      .o_wready (mem_wready),
      .i_wdata  (mem_wdata),
      .i_wstrb  (mem_wstrb),
      .i_wlast  (mem_wlast),
      .o_bvalid (mem_bvalid),
      .i_bready (mem_bready),
      .o_bid    (mem_bid),
      .o_bresp  (mem_bresp),
      .i_arvalid(mem_arvalid),
      .o_arready(mem_arready),
      .i_arid   (mem_arid),
      .i_araddr (mem_araddr),
      .i_arlen  (mem_arlen),
      .i_arsize (mem_arsize),
      .i_arburst(mem_arburst),
      .o_rvalid (mem_rvalid),
      .i_rready (mem_rready),
      .o_rid    (mem_rid),
      .o_rdata  (mem_rdata),
      .o_rresp  (mem_rresp),
      .o_rlast  (mem_rlast)
  );

  tb_axi_check u_mem_check (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(mem_awvalid),
      .i_awready(mem_awready),
      .i_awid   (mem_awid),
      .i_awaddr (mem_awaddr),
      .i_awlen  (mem_awlen),
      .i_awsize (mem_awsize),
      .i_awburst(mem_awburst),
      .i_wvalid (mem_wvalid),
      .i_wready (mem_wready),
      .i_wdata  (mem_wdata),
      .i_wstrb  (mem_wstrb),
      .i_wlast  (mem_wlast),
      .i_bvalid (mem_bvalid),
      .i_bready (mem_bready),
      .i_bid    (mem_bid),
      .i_bresp  (mem_bresp),
      .i_arvalid(mem_arvalid),
      .i_arready(mem_arready),
      .i_arid   (mem_arid),
      .i_araddr (mem_araddr),
      .i_arlen  (mem_arlen),
      .i_arsize (mem_arsize),
      .i_arburst(mem_arburst),
      .i_rvalid (mem_rvalid),
      .i_rready (mem_rready),
      .i_rid    (mem_rid),
      .i_rdata  (mem_rdata),
      .i_rresp  (mem_rresp),
      .i_rlast  (mem_rlast)
  );

  // Write order, response and address rules of the interface. The checker
  // reads descriptors and index arrays through u_mem's backdoor.
  tb_mem_rules u_mem_rules (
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
      .i_awvalid    (mem_awvalid),
      .i_awready    (mem_awready),
      .i_awid       (mem_awid),
      .i_awaddr     (mem_awaddr),
      .i_awlen      (mem_awlen),
      .i_wvalid     (mem_wvalid),
      .i_wready     (mem_wready),
      .i_wstrb      (mem_wstrb),
      .i_bvalid     (mem_bvalid),
      .i_bready     (mem_bready),
      .i_bid        (mem_bid),
      .i_bresp      (mem_bresp),
      .i_arvalid    (mem_arvalid),
      .i_arready    (mem_arready),
      .i_arid       (mem_arid),
      .i_araddr     (mem_araddr),
      .i_arlen      (mem_arlen),
      .i_rvalid     (mem_rvalid),
      .i_rready     (mem_rready),
      .i_rid        (mem_rid),
      .i_rresp      (mem_rresp),
      .i_rlast      (mem_rlast)
  );

  tb_axil_master u_csr (
      .i_clk    (clk),
      .o_awvalid(csr_awvalid),
      .i_awready(csr_awready),
      .o_awaddr (csr_awaddr),
      .o_wvalid (csr_wvalid),
      .i_wready (csr_wready),
      .o_wdata  (csr_wdata),
      .o_wstrb  (csr_wstrb),
      .i_bvalid (csr_bvalid),
      .o_bready (csr_bready),
      .i_bresp  (csr_bresp),
      .o_arvalid(csr_arvalid),
      .i_arready(csr_arready),
      .o_araddr (csr_araddr),
      .i_rvalid (csr_rvalid),
      .o_rready (csr_rready),
      .i_rdata  (csr_rdata),
      .i_rresp  (csr_rresp)
  );

  tb_axil_check u_csr_check (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(csr_awvalid),
      .i_awready(csr_awready),
      .i_awaddr (csr_awaddr),
      .i_wvalid (csr_wvalid),
      .i_wready (csr_wready),
      .i_wdata  (csr_wdata),
      .i_wstrb  (csr_wstrb),
      .i_bvalid (csr_bvalid),
      .i_bready (csr_bready),
      .i_bresp  (csr_bresp),
      .i_arvalid(csr_arvalid),
      .i_arready(csr_arready),
      .i_araddr (csr_araddr),
      .i_rvalid (csr_rvalid),
      .i_rready (csr_rready),
      .i_rdata  (csr_rdata),
      .i_rresp  (csr_rresp)
  );

  tb_cover #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_cover (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Bound checkers of the proved properties
  // ---------------------------------------------------------------------------
  bind dsk_top tb_axi_sva u_axi_sva (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_awvalid(o_mem_awvalid),
      .i_awready(i_mem_awready),
      .i_awid   (o_mem_awid),
      .i_awsize (o_mem_awsize),
      .i_awburst(o_mem_awburst),
      .i_wvalid (o_mem_wvalid),
      .i_wready (i_mem_wready),
      .i_wlast  (o_mem_wlast),
      .i_bready (o_mem_bready),
      .i_arvalid(o_mem_arvalid),
      .i_arready(i_mem_arready),
      .i_arid   (o_mem_arid),
      .i_arlen  (o_mem_arlen),
      .i_arsize (o_mem_arsize),
      .i_arburst(o_mem_arburst),
      .i_rvalid (i_mem_rvalid),
      .i_rready (o_mem_rready),
      .i_rid    (i_mem_rid)
  );

  // The issue checker reads slot waits inside dsk_sched's clusters, which
  // the gate-level build of dsk_sched does not have, so it leaves it out.
`ifndef GLS_NETLIST_dsk_sched
  bind dsk_sched tb_sched_check #(
      .N_CLUSTERS(N_CLUSTERS)
  ) u_sched_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_start  (i_job_start),
      .i_stop       (i_stop),
      .i_flush      (i_flush),
      .i_part_valid (i_part_valid),
      .i_part_ready (o_part_ready),
      .i_part       (i_part),
      .i_op_valid   (o_op_valid),
      .i_op_ready   (i_op_ready),
      .i_op         (o_op),
      .i_key_valid  (o_key_valid),
      .i_key_ready  (i_key_ready),
      .i_wend_valid (i_wend_valid),
      .i_stall_queue(o_perf_stall_queue),
      .i_stall_slot (o_perf_stall_slot)
  );
`endif

  // Head-of-line slot waits, reported at the end of the run. The gate-level
  // build of dsk_pe_cluster has no internal names to read, so it leaves
  // this report out.
`ifndef GLS_NETLIST_dsk_pe_cluster
  bind dsk_pe_cluster tb_hol_check #(
      .ENTRY_W   (ISSUE_OP_W),
      .OPQ_DEPTH (OPQ_DEPTH),
      .PEND_DEPTH(PEND_DEPTH)
  ) u_hol_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_stop      (i_stop),
      .i_slot_stall(slot_stall),
      .i_stall_slot(ctl_slot_r[READ_STAGE]),
      .i_opq_mem   (u_opq.mem_r),
      .i_opq_rd_ptr(u_opq.rd_ptr_r),
      .i_opq_count (opq_count),
      .i_pend_valid(pend_valid_r),
      .i_pend_slot (pend_slot_r)
  );
`endif

  // ---------------------------------------------------------------------------
  // Partition record and per-cluster idle counts
  // ---------------------------------------------------------------------------
  bind dsk_part tb_part_record #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_part_record (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_job_start     (i_job_start),
      .i_regs          (i_regs),
      .i_flush         (i_flush),
      .i_stop          (i_stop),
      .i_phase         (o_phase),
      .i_win_valid     (i_win_valid),
      .i_win_ready     (o_win_ready),
      .i_win           (i_win),
      .i_tap_valid     (i_tap_valid),
      .i_tap           (i_tap),
      .i_res_rd_en     (o_res_rd_en),
      .i_res_rd_okey   (o_res_rd_okey),
      .i_res_rd_hit    (i_res_rd_hit),
      .i_res_rd_cluster(i_res_rd_cluster),
      .i_out_valid     (o_out_valid),
      .i_out_ready     (i_out_ready),
      .i_out           (o_out),
      .i_stat          (o_stat),
      .i_list_rd_en    (i_list_rd_en),
      .i_list_rd       (i_list_rd),
      .i_list_rd_data  (o_list_rd_data)
  );

  bind dsk_cmd tb_idle_record #(
      .N_CLUSTERS(N_CLUSTERS)
  ) u_idle_record (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_job_start(o_job_start),
      .i_perf     (i_perf)
  );

  bind dsk_coord tb_coord_check u_coord_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_job_start(i_job_start),
      .i_flush    (i_flush),
      .i_nz_valid (o_nz_valid)
  );

  // ---------------------------------------------------------------------------
  // Partition deadline against the clusters' need
  // ---------------------------------------------------------------------------
  bind dsk_part tb_deadline_check #(
      .N_CLUSTERS(N_CLUSTERS)
  ) u_deadline_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_job_start(i_job_start),
      .i_flush    (i_flush),
      .i_stop     (i_stop),
      .i_win_valid(i_win_valid),
      .i_win_ready(o_win_ready),
      .i_win      (i_win),
      .i_out_valid(o_out_valid),
      .i_out_ready(i_out_ready),
      .i_out      (o_out),
      .i_stat     (o_stat)
  );

  bind dsk_pe tb_need_record #(
      .N_CLUSTERS(N_CLUSTERS)
  ) u_need_record (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_op_valid  (i_op_valid),
      .i_op_ready  (o_op_ready),
      .i_op        (i_op),
      .i_wend_valid(o_wend_valid)
  );

  // ---------------------------------------------------------------------------
  // Cycle count, activity and watchdog
  // ---------------------------------------------------------------------------
  longint unsigned cycle = 0;
  longint unsigned last_activity = 0;
  longint unsigned last_issue = 0;
  bit              wait_pending = 1'b0;
  bit              polling = 1'b0;
  bit              rst_held = 1'b0;
  bit              script_done = 1'b0;
  bit              finishing = 1'b0;
  longint unsigned watchdog_cycles = WATCHDOG_CYCLES;

  // CSR reads made by wait_done polling do not count as activity
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if ((mem_arvalid && mem_arready) || (mem_awvalid && mem_awready)) begin
        last_issue    = cycle;
        last_activity = cycle;
      end
      if ((mem_wvalid && mem_wready) || (mem_rvalid && mem_rready) || (mem_bvalid && mem_bready))
        last_activity = cycle;
      if (!polling && ((csr_awvalid && csr_awready) || (csr_wvalid && csr_wready) ||
                       (csr_arvalid && csr_arready) || (csr_bvalid && csr_bready) ||
                       (csr_rvalid && csr_rready)))
        last_activity = cycle;
    end
    if (!wait_pending) last_activity = cycle;
    if (cycle - last_activity >= watchdog_cycles)
      tb_fail($sformatf("watchdog: no AXI or CSR activity for %0d cycles", watchdog_cycles));
    if (!rst_n && rst_held && irq) tb_fail("o_irq high in reset");
    rst_held <= !rst_n;
  end

  // ---------------------------------------------------------------------------
  // Phase points and error stop
  // ---------------------------------------------------------------------------
  typedef enum int {
    TRIG_NONE,
    TRIG_ERROR,
    TRIG_LINE,
    TRIG_ABORT
  } trigger_e;

  logic            [63:0] phase_lo = '0;
  logic            [63:0] phase_hi = '0;
  longint unsigned        phase_rd = 0;
  longint unsigned        phase_wr = 0;
  longint unsigned        phase_beat = 0;
  trigger_e               trig_kind = TRIG_NONE;
  logic            [63:0] trig_line = '0;
  logic            [63:0] quiet_lo = '0;
  logic            [63:0] quiet_hi = '0;
  bit                     trig_fired = 1'b0;
  longint unsigned        trig_cycle = 0;
  longint unsigned        last_issue_out = 0;
  logic            [63:0] last_issue_addr = '0;
  bit                     last_issue_write = 1'b0;
  logic            [31:0] snap_value [logic [11:0]];

  function automatic bit in_range(input logic [63:0] addr, input logic [63:0] lo,
                                  input logic [63:0] hi);
    return addr >= lo && addr < hi;
  endfunction

  // Handshakes are sampled at the falling edge, where both sides are stable,
  // and belong to the rising edge that follows.
  always @(negedge clk) begin
    if (rst_n) begin
      if (mem_arvalid && mem_arready) begin
        if (in_range(mem_araddr, phase_lo, phase_hi)) phase_rd += 64'(mem_arlen) + 1;
        if (!in_range(mem_araddr, quiet_lo, quiet_hi)) begin
          last_issue_out   = cycle + 1;
          last_issue_addr  = mem_araddr;
          last_issue_write = 1'b0;
        end
      end
      if (mem_awvalid && mem_awready) begin
        if (in_range(mem_awaddr, phase_lo, phase_hi)) phase_wr += 64'(mem_awlen) + 1;
        if (!in_range(mem_awaddr, quiet_lo, quiet_hi)) begin
          last_issue_out   = cycle + 1;
          last_issue_addr  = mem_awaddr;
          last_issue_write = 1'b1;
        end
      end
      if (mem_rvalid && mem_rready && in_range(u_mem.rbeat_addr, phase_lo, phase_hi)) phase_beat++;
      if (!trig_fired) begin
        if (trig_kind == TRIG_ERROR && ((mem_rvalid && mem_rready && mem_rresp != RESP_OKAY) ||
                                        (mem_bvalid && mem_bready && mem_bresp != RESP_OKAY))) begin
          trig_fired = 1'b1;
          trig_cycle = cycle + 1;
        end
        if (trig_kind == TRIG_LINE && mem_rvalid && mem_rready &&
            u_mem.rbeat_addr == trig_line) begin
          trig_fired = 1'b1;
          trig_cycle = cycle + 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // End of run
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!finishing && (tb_pkg::failed || script_done)) begin
      finishing = 1'b1;
      u_mem.report();
      $display("MEMSTAT cycles %0d", cycle);
      if (tb_pkg::failed) begin
        $display("TB FAIL %s", tb_pkg::fail_reason);
        $fflush();
        $fatal(1, "testbench failure");
      end else begin
        $display("TB PASS");
        $fflush();
        $finish;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Script parsing functions
  // ---------------------------------------------------------------------------
  string             case_dir;
  int unsigned       line_no = 0;
  logic        [5:0] ring_head = '0;

  function automatic void split(input string text, ref string fields[$]);
    int start = 0;
    fields.delete();
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == " ") begin
        fields.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  function automatic bit parse_hex(input string text, output logic [63:0] value);
    value = '0;
    if (text.len() == 0 || text.len() > 16) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      byte c = text[i];
      if (c >= "0" && c <= "9") value = {value[59:0], 4'(c - 8'd48)};
      else if (c >= "a" && c <= "f") value = {value[59:0], 4'(c - 8'd87)};
      else if (c >= "A" && c <= "F") value = {value[59:0], 4'(c - 8'd55)};
      else return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit parse_dec(input string text, output longint unsigned value);
    value = 0;
    if (text.len() == 0 || text.len() > 18) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      byte c = text[i];
      if (c < "0" || c > "9") return 1'b0;
      value = value * 10 + 64'(c - 8'd48);
    end
    return 1'b1;
  endfunction

  function automatic void script_error(input string message);
    tb_fail($sformatf("script line %0d: %s", line_no, message));
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  task automatic csr_write(input logic [63:0] offset, input logic [63:0] data,
                           input logic [1:0] expect_resp, input string name);
    logic [1:0] resp;
    bit         ok;
    if (offset > 64'hFFF) begin
      script_error($sformatf("%s offset %0h outside the CSR region", name, offset));
      return;
    end
    u_csr.write(offset[11:0], data[31:0], 4'hF, resp, ok);
    if (!ok) script_error($sformatf("%s %03h: no response", name, offset));
    else if (resp != expect_resp)
      script_error($sformatf("%s %03h: response %0d, expected %0d", name, offset, resp, expect_resp
                   ));
    else if (offset[11:0] == CSR_RING_HEAD) ring_head = data[5:0];
  endtask

  task automatic csr_read(input logic [63:0] offset, input logic [1:0] expect_resp,
                          input string name, output logic [31:0] data, output bit ok);
    logic [1:0] resp;
    ok   = 1'b0;
    data = '0;
    if (offset > 64'hFFF) begin
      script_error($sformatf("%s offset %0h outside the CSR region", name, offset));
      return;
    end
    u_csr.read(offset[11:0], data, resp, ok);
    if (!ok) script_error($sformatf("%s %03h: no response", name, offset));
    else if (resp != expect_resp)
      script_error($sformatf("%s %03h: response %0d, expected %0d", name, offset, resp, expect_resp
                   ));
    ok = ok && (resp == expect_resp);
  endtask

  task automatic do_wait_irq(input longint unsigned limit);
    longint unsigned start = cycle;
    wait_pending = 1'b1;
    while (!irq && !tb_pkg::failed) begin
      if (cycle - start >= limit) begin
        script_error($sformatf("wait_irq: no interrupt within %0d cycles", limit));
        break;
      end
      @(negedge clk);
    end
    wait_pending = 1'b0;
  endtask

  task automatic do_wait_done(input longint unsigned limit);
    longint unsigned        start = cycle;
    logic            [31:0] tail;
    logic            [31:0] status;
    bit                     ok;
    wait_pending = 1'b1;
    polling      = 1'b1;
    while (!tb_pkg::failed) begin
      csr_read({52'd0, CSR_RING_TAIL}, RESP_OKAY, "wait_done", tail, ok);
      if (!ok) break;
      csr_read({52'd0, CSR_STATUS}, RESP_OKAY, "wait_done", status, ok);
      if (!ok) break;
      if (tail[5:0] == ring_head && !status[0]) break;
      if (cycle - start >= limit) begin
        script_error($sformatf(
                     "wait_done: RING_TAIL %0h RING_HEAD %0h STATUS %08h after %0d cycles",
                     tail[5:0],
                     ring_head,
                     status,
                     limit
                     ));
        break;
      end
      repeat (POLL_GAP) @(negedge clk);
    end
    polling      = 1'b0;
    wait_pending = 1'b0;
  endtask

  // A window held behind the lanes while they refine, at dsk_part's ports
  task automatic do_wait_part_held(input longint unsigned limit);
    longint unsigned start = cycle;
    wait_pending = 1'b1;
    while (!tb_pkg::failed) begin
      if (u_dut.u_part.u_part_record.held && u_dut.u_part.u_part_record.refining) break;
      if (cycle - start >= limit) begin
        script_error($sformatf("wait_part_held: no window held while the lanes refine within %0d cycles",
                               limit));
        break;
      end
      @(negedge clk);
    end
    wait_pending = 1'b0;
    $display("PHASE wait_part_held at cycle %0d", cycle);
  endtask

  task automatic do_expect_quiet(input longint unsigned limit);
    longint unsigned start = cycle;
    longint unsigned stop_after;
    for (longint unsigned i = 0; i < limit + QUIET_CYCLES; i++) begin
      @(negedge clk);
      if (tb_pkg::failed) return;
    end
    stop_after = (last_issue > start) ? last_issue - start : 0;
    $display("QUIET issue_stop %0d outstanding %0d", stop_after, u_mem_check.outstanding());
    if (stop_after > limit)
      script_error(
          $sformatf(
          "expect_quiet: AR or AW issued %0d cycles after the start, limit %0d", stop_after, limit
          ));
    else if (u_mem_check.outstanding() != 0)
      script_error($sformatf(
                   "expect_quiet: %0d AXI transactions still outstanding", u_mem_check.outstanding()
                   ));
  endtask

  // Counts beats in [lo, hi): requested on AR or AW, or taken on R
  task automatic do_wait_phase(input string name, input logic [63:0] lo, input logic [63:0] hi,
                               input longint unsigned count, input longint unsigned limit);
    longint unsigned start = cycle;
    longint unsigned seen = 0;
    phase_lo     = lo;
    phase_hi     = hi;
    phase_rd     = 0;
    phase_wr     = 0;
    phase_beat   = 0;
    wait_pending = 1'b1;
    while (!tb_pkg::failed) begin
      seen = (name == "wait_wr") ? phase_wr : (name == "wait_rd") ? phase_rd : phase_beat;
      if (seen >= count) break;
      if (cycle - start >= limit) begin
        script_error($sformatf("%s: %0d of %0d beats in [%0h, %0h) after %0d cycles%s", name,
                               seen, count, lo, hi, limit,
                               trig_fired ? $sformatf(", trigger fired at cycle %0d", trig_cycle)
                               : ""));
        break;
      end
      @(negedge clk);
    end
    wait_pending = 1'b0;
    phase_lo     = '0;
    phase_hi     = '0;
    $display("PHASE %s %0d beats at cycle %0d", name, count, cycle);
  endtask

  task automatic do_wait_trigger(input longint unsigned offset, input longint unsigned limit);
    longint unsigned start = cycle;
    wait_pending = 1'b1;
    while (!tb_pkg::failed && !(trig_fired && cycle >= trig_cycle + offset)) begin
      if (!trig_fired && cycle - last_activity >= QUIET_CYCLES) begin
        script_error($sformatf("wait_trigger: no trigger, port quiet for %0d cycles", QUIET_CYCLES));
        break;
      end
      if (cycle - start >= limit) begin
        script_error(trig_fired ? "wait_trigger: offset not reached" :
                                  $sformatf("wait_trigger: no trigger within %0d cycles", limit));
        break;
      end
      @(negedge clk);
    end
    wait_pending = 1'b0;
  endtask

  // Issue must stop within `limit` cycles of the trigger, the port must then
  // stay quiet outside the excluded range, and nothing may stay outstanding.
  task automatic do_expect_stop(input longint unsigned limit, input longint unsigned wait_max);
    longint unsigned start = cycle;
    longint unsigned stop_after;
    wait_pending = 1'b1;
    while (!tb_pkg::failed) begin
      if (trig_fired && cycle >= trig_cycle + limit && cycle - last_issue_out >= QUIET_CYCLES &&
          u_mem_check.outstanding() == 0)
        break;
      if (cycle - start >= wait_max) break;
      @(negedge clk);
    end
    wait_pending = 1'b0;
    if (tb_pkg::failed) return;
    if (!trig_fired) begin
      script_error($sformatf("expect_stop: trigger never fired within %0d cycles", wait_max));
      return;
    end
    stop_after = (last_issue_out > trig_cycle) ? last_issue_out - trig_cycle : 0;
    $display("STOP trigger %0d issue_stop %0d last %s %016h outstanding %0d", trig_cycle,
             stop_after, last_issue_write ? "AW" : "AR", last_issue_addr,
             u_mem_check.outstanding());
    if (stop_after > limit)
      script_error($sformatf(
                   "expect_stop: AR or AW issued %0d cycles after the trigger, limit %0d",
                   stop_after,
                   limit
                   ));
    else if (u_mem_check.outstanding() != 0)
      script_error($sformatf(
                   "expect_stop: %0d AXI transactions still outstanding", u_mem_check.outstanding()
                   ));
    else if (cycle - last_issue_out < QUIET_CYCLES)
      script_error($sformatf("expect_stop: port not quiet after %0d cycles", wait_max));
  endtask

  task automatic wait_cycles(input longint unsigned count);
    for (longint unsigned i = 0; i < count; i++) @(negedge clk);
  endtask

  // Reset covers exactly `length` rising edges and ends at a falling edge,
  // so the next command drives the first cycle after reset.
  task automatic do_reset(input longint unsigned length);
    rst_n = 1'b0;
    for (longint unsigned i = 0; i < length; i++) @(negedge clk);
    rst_n     = 1'b1;
    ring_head = '0;
  endtask

  task automatic run_command(input string text);
    string                  fields[$];
    string                  cmd;
    logic            [63:0] hex   [3];
    longint unsigned        dec   [5];
    logic            [31:0] data;
    bit                     ok;
    int                     count;

    split(text, fields);
    cmd = fields[0];
    $display("[%0d] %s", cycle, text);
    case (cmd)
      "mem": begin
        if (fields.size() != 2) script_error("mem takes FILE");
        else void'(u_mem.load({case_dir, "/", fields[1]}));
      end
      "csr_wr", "csr_wr_err": begin
        if (fields.size() != 3 || !parse_hex(fields[1], hex[0]) || !parse_hex(fields[2], hex[1]))
          script_error($sformatf("%s takes OFS DATA in hex", cmd));
        else csr_write(hex[0], hex[1], (cmd == "csr_wr") ? RESP_OKAY : RESP_SLVERR, cmd);
      end
      "csr_rd": begin
        if (fields.size() != 4 || !parse_hex(
                fields[1], hex[0]
            ) || !parse_hex(
                fields[2], hex[1]
            ) || !parse_hex(
                fields[3], hex[2]
            )) begin
          script_error("csr_rd takes OFS EXPECT MASK in hex");
        end else begin
          csr_read(hex[0], RESP_OKAY, cmd, data, ok);
          if (ok && hex[2][31:0] == 32'd0) $display("CSR %0h %08h", hex[0], data);
          if (ok && ((data ^ hex[1][31:0]) & hex[2][31:0]) != 32'd0)
            script_error($sformatf(
                         "csr_rd %03h: read %08h, expected %08h under mask %08h",
                         hex[0],
                         data,
                         hex[1][31:0],
                         hex[2][31:0]
                         ));
        end
      end
      "csr_rd_err": begin
        if (fields.size() != 2 || !parse_hex(fields[1], hex[0]))
          script_error("csr_rd_err takes OFS in hex");
        else csr_read(hex[0], RESP_SLVERR, cmd, data, ok);
      end
      "wait_irq", "wait_done", "wait", "reset", "expect_quiet", "watchdog": begin
        if (fields.size() != 2 || !parse_dec(fields[1], dec[0]))
          script_error($sformatf("%s takes a decimal cycle count", cmd));
        else if (cmd == "watchdog" && dec[0] == 0) script_error("watchdog needs at least one cycle");
        else if (cmd == "watchdog") watchdog_cycles = dec[0];
        else if (cmd == "wait_irq") do_wait_irq(dec[0]);
        else if (cmd == "wait_done") do_wait_done(dec[0]);
        else if (cmd == "wait") wait_cycles(dec[0]);
        else if (cmd == "expect_quiet") do_expect_quiet(dec[0]);
        else if (dec[0] == 0) script_error("reset needs at least one cycle");
        else do_reset(dec[0]);
      end
      "dump": begin
        if (fields.size() != 4 || !parse_hex(fields[1], hex[0]) || !parse_hex(fields[2], hex[1]))
          script_error("dump takes ADDR BYTES in hex and FILE");
        else void'(u_mem.dump(hex[0], hex[1], {case_dir, "/", fields[3]}));
      end
      "mem_cfg": begin
        count = 0;
        for (int i = 0; i < 5 && i + 1 < fields.size(); i++)
        if (parse_dec(fields[i+1], dec[i])) count++;
        if (fields.size() != 6 || count != 5 || dec[4] > 1)
          script_error("mem_cfg takes LAT_MIN LAT_MAX RD_BEATS_PER_CYCLE BP_PERCENT REORDER");
        else if (!u_mem.configure(32'(dec[0]), 32'(dec[1]), 32'(dec[2]), 32'(dec[3]), dec[4][0]))
          script_error("mem_cfg values out of range");
      end
      "wr_cfg": begin
        count = 0;
        for (int i = 0; i < 5 && i + 1 < fields.size(); i++)
        if (parse_dec(fields[i+1], dec[i])) count++;
        if (fields.size() != 6 || count != 5 || dec[4] > 1)
          script_error("wr_cfg takes LAT_MIN LAT_MAX HOLD HOLD_MAX REORDER");
        else if (!u_mem.configure_writes(32'(dec[0]), 32'(dec[1]), 32'(dec[2]), 32'(dec[3]),
                                         dec[4][0]))
          script_error("wr_cfg values out of range");
      end
      "err_rd", "err_wr": begin
        if (fields.size() != 4 || !parse_hex(
                fields[1], hex[0]
            ) || !parse_hex(
                fields[2], hex[1]
            ) || !parse_hex(
                fields[3], hex[2]
            ) || (hex[2] != 64'd2 && hex[2] != 64'd3))
          script_error($sformatf("%s takes LO HI in hex and RESP 2 or 3", cmd));
        else u_mem.add_error(cmd == "err_wr", hex[0], hex[1], hex[2][1:0]);
      end
      "wr_delay": begin
        if (fields.size() != 4 || !parse_hex(fields[1], hex[0]) || !parse_hex(fields[2], hex[1]) ||
            !parse_dec(fields[3], dec[0]))
          script_error("wr_delay takes LO HI in hex and CYC in decimal");
        else u_mem.set_write_delay(hex[0], hex[1], 32'(dec[0]));
      end
      "trace_wr": begin
        if (fields.size() != 3 || !parse_hex(fields[1], hex[0]) || !parse_hex(fields[2], hex[1]))
          script_error("trace_wr takes LO HI in hex");
        else u_mem.set_trace(hex[0], hex[1]);
      end
      "err_clear": begin
        if (fields.size() != 1) script_error("err_clear takes no argument");
        else u_mem.clear_errors();
      end
      "abort": begin
        if (fields.size() != 1) script_error("abort takes no argument");
        else csr_write({52'd0, CSR_CTRL}, 64'h3, RESP_OKAY, cmd);
        if (trig_kind == TRIG_ABORT && !trig_fired) begin
          trig_fired = 1'b1;
          trig_cycle = cycle;
        end
      end
      "wait_part_held": begin
        if (fields.size() != 2 || !parse_dec(fields[1], dec[0]))
          script_error("wait_part_held takes MAXCYC in decimal");
        else do_wait_part_held(dec[0]);
      end
      "wait_rd", "wait_wr", "wait_beat": begin
        if (fields.size() != 5 || !parse_hex(fields[1], hex[0]) || !parse_hex(fields[2], hex[1]) ||
            !parse_dec(fields[3], dec[0]) || !parse_dec(fields[4], dec[1]))
          script_error($sformatf("%s takes LO HI in hex and COUNT MAXCYC in decimal", cmd));
        else do_wait_phase(cmd, hex[0], hex[1], dec[0], dec[1]);
      end
      "arm": begin
        if (fields.size() < 4 || !parse_hex(fields[2], hex[0]) || !parse_hex(fields[3], hex[1]) ||
            (fields[1] == "line") != (fields.size() == 5) ||
            (fields.size() == 5 && !parse_hex(fields[4], hex[2])))
          script_error("arm takes error|abort LO HI, or line LO HI ADDR, in hex");
        else if (fields[1] != "error" && fields[1] != "abort" && fields[1] != "line")
          script_error($sformatf("arm: unknown trigger '%s'", fields[1]));
        else begin
          trig_kind  = (fields[1] == "error") ? TRIG_ERROR :
                       (fields[1] == "abort") ? TRIG_ABORT : TRIG_LINE;
          trig_line  = {hex[2][63:6], 6'd0};
          quiet_lo   = hex[0];
          quiet_hi   = hex[1];
          trig_fired = 1'b0;
        end
      end
      "expect_armed": begin
        if (fields.size() != 1) script_error("expect_armed takes no argument");
        else if (trig_kind == TRIG_NONE) script_error("expect_armed before arm");
        else if (trig_fired)
          script_error($sformatf("expect_armed: trigger fired at cycle %0d, before this point",
                                 trig_cycle));
      end
      "wait_trigger", "expect_stop": begin
        if (fields.size() != 3 || !parse_dec(fields[1], dec[0]) || !parse_dec(fields[2], dec[1]))
          script_error($sformatf("%s takes two decimal cycle counts", cmd));
        else if (trig_kind == TRIG_NONE) script_error($sformatf("%s before arm", cmd));
        else if (cmd == "wait_trigger") do_wait_trigger(dec[0], dec[1]);
        else do_expect_stop(dec[0], dec[1]);
      end
      "snap", "snap_same": begin
        if (fields.size() != 2 || !parse_hex(fields[1], hex[0]))
          script_error($sformatf("%s takes OFS in hex", cmd));
        else begin
          csr_read(hex[0], RESP_OKAY, cmd, data, ok);
          if (ok) $display("SNAP %0h %08h", hex[0], data);
          if (ok && cmd == "snap") snap_value[hex[0][11:0]] = data;
          else if (ok && !snap_value.exists(hex[0][11:0]))
            script_error($sformatf("snap_same %03h without snap", hex[0]));
          else if (ok && snap_value[hex[0][11:0]] != data)
            script_error($sformatf("snap_same %03h: read %08h, %08h at the snapshot", hex[0],
                                   data, snap_value[hex[0][11:0]]));
        end
      end
      "end": begin
        if (fields.size() != 1) script_error("end takes no argument");
        else script_done = 1'b1;
      end
      default: script_error($sformatf("unknown command '%s'", cmd));
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------
  initial begin
    int    fd;
    int    seed;
    string text;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("case=%s", case_dir)) begin
      tb_fail("no +case=DIR given");
    end else begin
      fd = $fopen({case_dir, "/script.txt"}, "r");
      if (fd == 0) tb_fail($sformatf("cannot open %s/script.txt", case_dir));

      // The initial image is part of every case, even when it is empty
      void'(u_mem.load({case_dir, "/mem.hex"}));
    end

    // Power-on reset, then commands run from falling edges
    @(negedge clk);
    do_reset(64'(POWER_ON_RESET));

    while (!tb_pkg::failed && !script_done) begin
      if ($fgets(text, fd) == 0) begin
        tb_fail("script ended without 'end'");
        break;
      end
      line_no++;
      while (text.len() > 0 && (text[text.len()-1] == "\n" || text[text.len()-1] == 8'd13))
      text = text.substr(0, text.len() - 2);
      if (text.len() == 0 || text[0] == "#") continue;
      run_command(text);
    end
    if (fd != 0) $fclose(fd);
  end

endmodule

/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
