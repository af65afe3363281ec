// =============================================================================
// fakeram7_128x64.sv : simulation model of the ASAP7 128x64 fakeram
// =============================================================================

// The read data holds between reads and through a write, as in a compiled
// SRAM with an output latch. The RAM wrappers rely on it.
module fakeram7_128x64 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 6:0] addr_in,
  input  logic [63:0] wd_in,
  output logic [63:0] rd_out
);

  logic [63:0] mem_r[128];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_r[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_r[addr_in];
      end
    end
  end

endmodule
