// =============================================================================
// tb_axi_check.sv : AXI4 protocol checker for the memory port
// =============================================================================

// Testbench state starts at its declared value and clocked monitors update
// it with blocking assignments, so both style warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_axi_check (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_awvalid,
    input logic        i_awready,
    input logic [ 5:0] i_awid,
    input logic [63:0] i_awaddr,
    input logic [ 7:0] i_awlen,
    input logic [ 2:0] i_awsize,
    input logic [ 1:0] i_awburst,

    input logic         i_wvalid,
    input logic         i_wready,
    input logic [511:0] i_wdata,
    input logic [ 63:0] i_wstrb,
    input logic         i_wlast,

    input logic       i_bvalid,
    input logic       i_bready,
    input logic [5:0] i_bid,
    input logic [1:0] i_bresp,

    input logic        i_arvalid,
    input logic        i_arready,
    input logic [ 5:0] i_arid,
    input logic [63:0] i_araddr,
    input logic [ 7:0] i_arlen,
    input logic [ 2:0] i_arsize,
    input logic [ 1:0] i_arburst,

    input logic         i_rvalid,
    input logic         i_rready,
    input logic [  5:0] i_rid,
    input logic [511:0] i_rdata,
    input logic [  1:0] i_rresp,
    input logic         i_rlast
);
  import tb_pkg::*;

  typedef struct packed {
    logic [5:0] id;
    logic [8:0] beats;
  } aw_info_t;

  // ---------------------------------------------------------------------------
  // Controls and results
  // ---------------------------------------------------------------------------
  // count_only records violations without failing the run (checker self-test)
  bit                  count_only = 1'b0;
  bit                  ready_rule = 1'b1;
  int unsigned         violations = 0;
  string               last_violation = "";
  string               violation_log       [ $];

  // ---------------------------------------------------------------------------
  // Tracking state
  // ---------------------------------------------------------------------------
  int unsigned         rd_left             [64];
  int unsigned         b_owed              [64];
  int unsigned         rd_open = 0;
  int unsigned         wr_open = 0;
  aw_info_t            aw_wait             [ $];
  int unsigned         w_done              [ $];
  int unsigned         w_count = 0;

  logic                ar_hold = 1'b0;
  logic                aw_hold = 1'b0;
  logic                w_hold = 1'b0;
  logic                r_hold = 1'b0;
  logic                b_hold = 1'b0;
  logic        [ 82:0] ar_saved;
  logic        [ 82:0] aw_saved;
  logic        [576:0] w_saved;
  logic        [520:0] r_saved;
  logic        [  7:0] b_saved;

  function automatic void violation(input string message);
    violations++;
    last_violation = message;
    violation_log.push_back(message);
    if (!count_only) tb_fail($sformatf("AXI %s", message));
  endfunction

  // True when a message logged after the first `skip` violations holds `part`
  function automatic bit logged(input string part, input int unsigned skip);
    for (int i = int'(skip); i < violation_log.size(); i++) begin
      for (int c = 0; c + part.len() <= violation_log[i].len(); c++) begin
        if (violation_log[i].substr(c, c + part.len() - 1) == part) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Outstanding bursts, including write data whose address has not arrived
  function automatic int unsigned outstanding();
    return rd_open + wr_open + w_done.size() + ((w_count > 0) ? 1 : 0);
  endfunction

  function automatic void clear_state();
    foreach (rd_left[i]) begin
      rd_left[i] = 0;
      b_owed[i]  = 0;
    end
    rd_open = 0;
    wr_open = 0;
    aw_wait.delete();
    w_done.delete();
    w_count = 0;
    ar_hold = 1'b0;
    aw_hold = 1'b0;
    w_hold  = 1'b0;
    r_hold  = 1'b0;
    b_hold  = 1'b0;
  endfunction

  function automatic void check_address(input string channel, input logic [63:0] addr,
                                        input logic [7:0] len, input logic [2:0] size,
                                        input logic [1:0] burst);
    if (burst != BURST_INCR) violation($sformatf("%s burst type %0d is not INCR", channel, burst));
    if (size != SIZE_LINE) violation($sformatf("%s size %0d is not 6", channel, size));
    if (len > 8'd63) violation($sformatf("%s length %0d beats exceeds 64", channel, len + 1));
    if (addr[5:0] != 6'd0) violation($sformatf("%s address %h is not line aligned", channel, addr));
    if (13'(addr[11:0]) + 13'(len + 1) * 13'd64 > 13'd4096)
      violation($sformatf("%s burst at %h of %0d beats crosses 4 KiB", channel, addr, len + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  // Synchronous reset: outputs are defined from the first edge in reset.
  bit rst_held = 1'b0;
  always @(posedge i_clk) rst_held <= !i_rst_n;

  always @(posedge i_clk) begin
    aw_info_t aw;
    int unsigned beats;

    if (!i_rst_n) begin
      if (rst_held && (i_arvalid || i_awvalid || i_wvalid || i_rready || i_bready))
        violation($sformatf(
                  "master VALID or READY high in reset (ARVALID %b AWVALID %b WVALID %b RREADY %b BREADY %b)",
                  i_arvalid,
                  i_awvalid,
                  i_wvalid,
                  i_rready,
                  i_bready
                  ));
      if (rst_held && (i_arready || i_awready || i_wready || i_rvalid || i_bvalid))
        violation($sformatf(
                  "memory VALID or READY high in reset (ARREADY %b AWREADY %b WREADY %b RVALID %b BVALID %b)",
                  i_arready,
                  i_awready,
                  i_wready,
                  i_rvalid,
                  i_bvalid
                  ));
      clear_state();
    end else begin

      // Valid held with stable payload until ready
      if (ar_hold && (!i_arvalid || ar_saved != {i_arid, i_araddr, i_arlen, i_arsize, i_arburst}))
        violation("AR dropped or changed before ARREADY");
      if (aw_hold && (!i_awvalid || aw_saved != {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}))
        violation("AW dropped or changed before AWREADY");
      if (w_hold && (!i_wvalid || w_saved != {i_wdata, i_wstrb, i_wlast}))
        violation("W dropped or changed before WREADY");
      if (r_hold && (!i_rvalid || r_saved != {i_rid, i_rdata, i_rresp, i_rlast}))
        violation("R dropped or changed before RREADY");
      if (b_hold && (!i_bvalid || b_saved != {i_bid, i_bresp}))
        violation("B dropped or changed before BREADY");

      // Responses are always taken outside reset
      if (ready_rule && (!i_rready || !i_bready))
        violation($sformatf(
                  "RREADY or BREADY low outside reset (RREADY %b BREADY %b)", i_rready, i_bready));

      // Beats of a write burst follow without gaps
      if (w_count > 0 && !i_wvalid) violation("WVALID gap inside a write burst");

      // Read address
      if (i_arvalid && i_arready) begin
        check_address("AR", i_araddr, i_arlen, i_arsize, i_arburst);
        if (rd_left[i_arid] != 0) begin
          violation($sformatf("read ID %0d reused while outstanding", i_arid));
        end else begin
          rd_left[i_arid] = int'(i_arlen) + 1;
          rd_open++;
        end
      end

      // Read data
      if (i_rvalid && i_rready) begin
        if (rd_left[i_rid] == 0) begin
          violation($sformatf("R beat for ID %0d with no read outstanding", i_rid));
        end else begin
          rd_left[i_rid]--;
          if ((rd_left[i_rid] == 0) != i_rlast)
            violation($sformatf("RLAST wrong on ID %0d", i_rid));
          if (rd_left[i_rid] == 0) rd_open--;
        end
      end

      // Write address, matched to write data in order
      if (i_awvalid && i_awready) begin
        check_address("AW", i_awaddr, i_awlen, i_awsize, i_awburst);
        wr_open++;
        aw.id    = i_awid;
        aw.beats = {1'b0, i_awlen} + 9'd1;
        if (w_done.size() > 0) begin
          beats = w_done.pop_front();
          if (beats != int'(aw.beats))
            violation($sformatf("write burst of %0d beats for AWLEN %0d", beats, i_awlen));
          b_owed[aw.id]++;
        end else begin
          if (aw_wait.size() == 0 && w_count > int'(aw.beats))
            violation($sformatf("write burst longer than AWLEN %0d", i_awlen));
          aw_wait.push_back(aw);
        end
      end

      // Write data
      if (i_wvalid && i_wready) begin
        w_count++;
        if (aw_wait.size() > 0) begin
          if (i_wlast != (w_count == int'(aw_wait[0].beats)))
            violation($sformatf("WLAST wrong on beat %0d of %0d", w_count, aw_wait[0].beats));
          if (i_wlast || w_count >= int'(aw_wait[0].beats)) begin
            b_owed[aw_wait[0].id]++;
            void'(aw_wait.pop_front());
            w_count = 0;
          end
        end else begin
          if (w_count > 64) violation("write burst longer than 64 beats");
          if (i_wlast) begin
            w_done.push_back(w_count);
            w_count = 0;
          end
        end
      end

      // Write response
      if (i_bvalid && i_bready) begin
        if (b_owed[i_bid] == 0) begin
          violation($sformatf("B for ID %0d with no complete write outstanding", i_bid));
        end else begin
          b_owed[i_bid]--;
          wr_open--;
        end
      end

      ar_hold  = i_arvalid && !i_arready;
      aw_hold  = i_awvalid && !i_awready;
      w_hold   = i_wvalid && !i_wready;
      r_hold   = i_rvalid && !i_rready;
      b_hold   = i_bvalid && !i_bready;
      ar_saved = {i_arid, i_araddr, i_arlen, i_arsize, i_arburst};
      aw_saved = {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst};
      w_saved  = {i_wdata, i_wstrb, i_wlast};
      r_saved  = {i_rid, i_rdata, i_rresp, i_rlast};
      b_saved  = {i_bid, i_bresp};
    end
  end

endmodule

/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
