// =============================================================================
// fakeram7_256x256.sv : simulation model of the ASAP7 256x256 fakeram
// =============================================================================

// The read data holds between reads and through a write, as in a compiled
// SRAM with an output latch. The RAM wrappers rely on it.
module fakeram7_256x256 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [  7:0] addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);

  logic [255:0] mem_r[256];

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
