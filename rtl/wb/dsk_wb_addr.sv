// =============================================================================
// dsk_wb_addr.sv : pipelined C row address, base plus key x stride
// =============================================================================

module dsk_wb_addr
  import dsk_pkg::*;
#(
    parameter int unsigned ENT_W = 6
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_flush,
    input  logic              i_valid,
    input  logic [ ENT_W-1:0] i_entry,
    input  logic [ KEY_W-1:0] i_okey,
    input  logic [ADDR_W-1:0] i_base,
    input  logic [ADDR_W-1:0] i_stride,
    output logic              o_valid,
    output logic [ ENT_W-1:0] o_entry,
    output logic [ADDR_W-1:0] o_addr
);

  localparam int unsigned DIGIT_W = 16;
  localparam int unsigned KEY_DIGITS = KEY_W / DIGIT_W;
  localparam int unsigned STR_DIGITS = ADDR_W / DIGIT_W;
  localparam int unsigned PROD_W = 2 * DIGIT_W;
  localparam int unsigned STAGES = 5;

  // Only the digit products below bit 64 are formed. Digit pair (i, j)
  // lands at bit 16 x (i + j), and the four columns are summed apart.
  logic [KEY_DIGITS-1:0][STR_DIGITS-1:0][PROD_W-1:0] prod_r;
  logic [      STAGES:1]                             valid_r;
  logic [      STAGES:1][     ENT_W-1:0]             entry_r;
  logic [    PROD_W-1:0]                             col0_r;
  logic [    PROD_W+1:0]                             col1_r;
  logic [    PROD_W+1:0]                             col2_r;
  logic [   DIGIT_W-1:0]                             col3_r;
  logic [    ADDR_W-1:0]                             low_r;
  logic [    ADDR_W-1:0]                             high_r;
  logic [    ADDR_W-1:0]                             offset_r;
  logic [    ADDR_W-1:0]                             addr_r;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r <= {entry_r[STAGES-1:1], i_entry};
  end

  // ---------------------------------------------------------------------------
  // Stage 1: digit products
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < KEY_DIGITS; i++) begin
      for (int j = 0; j < STR_DIGITS; j++) begin
        if (i + j < STR_DIGITS) begin
          prod_r[i][j] <= i_okey[i*DIGIT_W+:DIGIT_W] * i_stride[j*DIGIT_W+:DIGIT_W];
        end else begin
          prod_r[i][j] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: column sums
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    col0_r <= prod_r[0][0];
    col1_r <= (PROD_W + 2)'(prod_r[0][1]) + (PROD_W + 2)'(prod_r[1][0]);
    col2_r <= (PROD_W + 2)'(prod_r[0][2]) + (PROD_W + 2)'(prod_r[1][1])
              + (PROD_W + 2)'(prod_r[2][0]);
    col3_r <= prod_r[0][3][DIGIT_W-1:0] + prod_r[1][2][DIGIT_W-1:0] + prod_r[2][1][DIGIT_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Stages 3 to 5: halves, offset, base
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    low_r    <= ADDR_W'(col0_r) + (ADDR_W'(col1_r) << DIGIT_W);
    high_r   <= (ADDR_W'(col2_r) << (2 * DIGIT_W)) + (ADDR_W'(col3_r) << (3 * DIGIT_W));
    offset_r <= low_r + high_r;
    addr_r   <= i_base + offset_r;
  end

  assign o_valid = valid_r[STAGES];
  assign o_entry = entry_r[STAGES];
  assign o_addr  = addr_r;

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !$isunknown(o_valid));
`endif

endmodule
