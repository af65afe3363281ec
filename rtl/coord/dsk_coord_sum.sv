// =============================================================================
// dsk_coord_sum.sv : three-stage sum of six key terms
// =============================================================================

module dsk_coord_sum
  import dsk_pkg::*;
(
    input  logic                            i_clk,
    input  logic [MAX_ORDER-1:0][KEY_W-1:0] i_term,
    output logic [    KEY_W-1:0]            o_sum
);

  localparam int unsigned HALF = KEY_W / 2;

  // 3:2 compressor, carries shifted to their weight
  function automatic logic [1:0][KEY_W-1:0] compress(
      input logic [KEY_W-1:0] a, input logic [KEY_W-1:0] b, input logic [KEY_W-1:0] c);
    logic [1:0][KEY_W-1:0] out;
    out[0] = a ^ b ^ c;
    out[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return out;
  endfunction

  logic [     1:0][KEY_W-1:0] level_a;
  logic [     1:0][KEY_W-1:0] level_b;
  logic [     1:0][KEY_W-1:0] level_c;
  logic [     1:0][KEY_W-1:0] level_d;
  logic [     1:0][KEY_W-1:0] vectors_r;
  logic [HALF-1:0]            low_r;
  logic                       low_carry_r;
  logic [     1:0][ HALF-1:0] high_r;

  // stage 1: six terms to two vectors, no carry propagation
  assign level_a = compress(i_term[0], i_term[1], i_term[2]);
  assign level_b = compress(i_term[3], i_term[4], i_term[5]);
  assign level_c = compress(level_a[0], level_a[1], level_b[0]);
  assign level_d = compress(level_c[0], level_c[1], level_b[1]);

  always_ff @(posedge i_clk) begin
    vectors_r <= level_d;
  end

  // stage 2: low half with its carry out
  always_ff @(posedge i_clk) begin
    {low_carry_r, low_r} <= (HALF + 1)'(vectors_r[0][HALF-1:0])
                            + (HALF + 1)'(vectors_r[1][HALF-1:0]);
    high_r[0] <= vectors_r[0][KEY_W-1:HALF];
    high_r[1] <= vectors_r[1][KEY_W-1:HALF];
  end

  // stage 3: high half
  always_ff @(posedge i_clk) begin
    o_sum <= {high_r[0] + high_r[1] + HALF'(low_carry_r), low_r};
  end

endmodule
