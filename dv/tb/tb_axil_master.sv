// =============================================================================
// tb_axil_master.sv : AXI4-Lite master for the CSR port
// =============================================================================

// Testbench state starts at its declared value and clocked monitors update
// it with blocking assignments, so both style warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_axil_master (
    input logic i_clk,

    output logic        o_awvalid,
    input  logic        i_awready,
    output logic [11:0] o_awaddr,
    output logic        o_wvalid,
    input  logic        i_wready,
    output logic [31:0] o_wdata,
    output logic [ 3:0] o_wstrb,
    input  logic        i_bvalid,
    output logic        o_bready,
    input  logic [ 1:0] i_bresp,
    output logic        o_arvalid,
    input  logic        i_arready,
    output logic [11:0] o_araddr,
    input  logic        i_rvalid,
    output logic        o_rready,
    input  logic [31:0] i_rdata,
    input  logic [ 1:0] i_rresp
);
  import tb_pkg::*;

  // Cycles an access may take before it counts as lost
  int unsigned timeout = 1000;

  initial begin
    o_awvalid = 1'b0;
    o_awaddr  = '0;
    o_wvalid  = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_araddr  = '0;
    o_rready  = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Write: address and data are offered together, each held until taken
  // ---------------------------------------------------------------------------
  // Tasks are entered and left just after a falling edge. Inputs are driven
  // there and handshakes are sampled at the rising edge, so an access can
  // start in the first cycle after a reset that ended at the same edge.
  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp, output bit ok);
    bit          aw_done;
    bit          w_done;
    bit          aw_hs;
    bit          w_hs;
    bit          b_hs;
    int unsigned waited;
    o_awvalid = 1'b1;
    o_awaddr  = addr;
    o_wvalid  = 1'b1;
    o_wdata   = data;
    o_wstrb   = strb;
    o_bready  = 1'b1;
    aw_done   = 1'b0;
    w_done    = 1'b0;
    ok        = 1'b0;
    resp      = 2'bxx;
    waited    = 0;
    while (waited < timeout) begin
      @(posedge i_clk);
      aw_hs = o_awvalid && i_awready;
      w_hs  = o_wvalid && i_wready;
      b_hs  = i_bvalid && o_bready;
      if (b_hs) begin
        resp = i_bresp;
        ok   = aw_done && w_done;
      end
      aw_done = aw_done || aw_hs;
      w_done  = w_done || w_hs;
      @(negedge i_clk);
      waited++;
      if (aw_hs) o_awvalid = 1'b0;
      if (w_hs) o_wvalid = 1'b0;
      if (b_hs) break;
    end
    o_awvalid = 1'b0;
    o_wvalid  = 1'b0;
    o_bready  = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                      output bit ok);
    bit          ar_done;
    bit          ar_hs;
    bit          r_hs;
    int unsigned waited;
    o_arvalid = 1'b1;
    o_araddr  = addr;
    o_rready  = 1'b1;
    ar_done   = 1'b0;
    ok        = 1'b0;
    data      = 'x;
    resp      = 2'bxx;
    waited    = 0;
    while (waited < timeout) begin
      @(posedge i_clk);
      ar_hs = o_arvalid && i_arready;
      r_hs  = i_rvalid && o_rready;
      if (r_hs) begin
        data = i_rdata;
        resp = i_rresp;
        ok   = ar_done;
      end
      ar_done = ar_done || ar_hs;
      @(negedge i_clk);
      waited++;
      if (ar_hs) o_arvalid = 1'b0;
      if (r_hs) break;
    end
    o_arvalid = 1'b0;
    o_rready  = 1'b0;
  endtask

endmodule

/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
