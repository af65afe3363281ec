// =============================================================================
// tb_axil_check.sv : AXI4-Lite protocol checker for the CSR port
// =============================================================================

// Testbench state starts at its declared value and clocked monitors update
// it with blocking assignments, so both style warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_axil_check (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_awvalid,
    input logic        i_awready,
    input logic [11:0] i_awaddr,
    input logic        i_wvalid,
    input logic        i_wready,
    input logic [31:0] i_wdata,
    input logic [ 3:0] i_wstrb,
    input logic        i_bvalid,
    input logic        i_bready,
    input logic [ 1:0] i_bresp,
    input logic        i_arvalid,
    input logic        i_arready,
    input logic [11:0] i_araddr,
    input logic        i_rvalid,
    input logic        i_rready,
    input logic [31:0] i_rdata,
    input logic [ 1:0] i_rresp
);
  import tb_pkg::*;


  // Accepted requests still owed a response
  int unsigned        aw_owed = 0;
  int unsigned        w_owed = 0;
  int unsigned        ar_owed = 0;

  logic               aw_hold = 1'b0;
  logic               w_hold = 1'b0;
  logic               b_hold = 1'b0;
  logic               ar_hold = 1'b0;
  logic               r_hold = 1'b0;
  logic        [11:0] aw_saved;
  logic        [35:0] w_saved;
  logic        [ 1:0] b_saved;
  logic        [11:0] ar_saved;
  logic        [33:0] r_saved;

  function automatic void violation(input string message);
    tb_fail($sformatf("CSR %s", message));
  endfunction

  // Synchronous reset: outputs are defined from the first edge in reset.
  bit rst_held = 1'b0;
  always @(posedge i_clk) rst_held <= !i_rst_n;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (rst_held && (i_awready || i_wready || i_bvalid || i_arready || i_rvalid))
        violation($sformatf(
                  "slave VALID or READY high in reset (AWREADY %b WREADY %b BVALID %b ARREADY %b RVALID %b)",
                  i_awready,
                  i_wready,
                  i_bvalid,
                  i_arready,
                  i_rvalid
                  ));
      aw_owed = 0;
      w_owed  = 0;
      ar_owed = 0;
      aw_hold = 1'b0;
      w_hold  = 1'b0;
      b_hold  = 1'b0;
      ar_hold = 1'b0;
      r_hold  = 1'b0;
    end else begin

      // Valid held with stable payload until ready
      if (aw_hold && (!i_awvalid || aw_saved != i_awaddr)) violation("AW changed before AWREADY");
      if (w_hold && (!i_wvalid || w_saved != {i_wdata, i_wstrb}))
        violation("W changed before WREADY");
      if (ar_hold && (!i_arvalid || ar_saved != i_araddr)) violation("AR changed before ARREADY");
      if (b_hold && (!i_bvalid || b_saved != i_bresp))
        violation("B dropped or changed before BREADY");
      if (r_hold && (!i_rvalid || r_saved != {i_rdata, i_rresp}))
        violation("R dropped or changed before RREADY");

      // A response must follow an accepted request in an earlier cycle
      if (i_bvalid && (aw_owed == 0 || w_owed == 0)) violation("BVALID with no accepted write");
      if (i_rvalid && ar_owed == 0) violation("RVALID with no accepted read");
      if (i_bvalid && i_bready) begin
        if (aw_owed > 0) aw_owed--;
        if (w_owed > 0) w_owed--;
      end
      if (i_rvalid && i_rready && ar_owed > 0) ar_owed--;
      if (i_awvalid && i_awready) aw_owed++;
      if (i_wvalid && i_wready) w_owed++;
      if (i_arvalid && i_arready) ar_owed++;

      aw_hold  = i_awvalid && !i_awready;
      w_hold   = i_wvalid && !i_wready;
      b_hold   = i_bvalid && !i_bready;
      ar_hold  = i_arvalid && !i_arready;
      r_hold   = i_rvalid && !i_rready;
      aw_saved = i_awaddr;
      w_saved  = {i_wdata, i_wstrb};
      b_saved  = i_bresp;
      ar_saved = i_araddr;
      r_saved  = {i_rdata, i_rresp};
    end
  end

endmodule

/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
