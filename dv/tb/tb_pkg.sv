// =============================================================================
// tb_pkg.sv : testbench failure record and shared functions
// =============================================================================

package tb_pkg;

  // ---------------------------------------------------------------------------
  // First failure
  // ---------------------------------------------------------------------------
  bit failed = 1'b0;
  string fail_reason = "";
  int fail_count = 0;

  function automatic void tb_fail(input string reason);
    fail_count++;
    if (!failed) begin
      failed      = 1'b1;
      fail_reason = reason;
    end
    if (fail_count <= 20) $display("ERROR at %0t: %s", $time, reason);
  endfunction

  // ---------------------------------------------------------------------------
  // AXI constants
  // ---------------------------------------------------------------------------
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_EXOKAY = 2'd1;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [2:0] SIZE_LINE = 3'd6;

  // Random number in [lo, hi]
  function automatic int unsigned rand_range(input int unsigned lo, input int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // True with the given percent probability
  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

endpackage
