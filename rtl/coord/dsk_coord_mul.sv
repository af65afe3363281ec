// =============================================================================
// dsk_coord_mul.sv : pipelined 32 x 48 index by place product
// =============================================================================

module dsk_coord_mul
  import dsk_pkg::*;
(
    input  logic             i_clk,
    input  logic [IDX_W-1:0] i_idx,
    input  logic [KEY_W-1:0] i_place,
    output logic [KEY_W-1:0] o_product
);

  // Only the low 48 bits of the product are kept, so the partial products
  // at weight 2^32 contribute their low halves and those above are dropped.
  localparam int unsigned HALF = 16;

  logic [  HALF-1:0] idx_lo;
  logic [  HALF-1:0] idx_hi;
  logic [  HALF-1:0] place_0;
  logic [  HALF-1:0] place_1;
  logic [  HALF-1:0] place_2;

  logic [2*HALF-1:0] pp_00_r;
  logic [2*HALF-1:0] pp_01_r;
  logic [2*HALF-1:0] pp_10_r;
  logic [  HALF-1:0] pp_02_r;
  logic [  HALF-1:0] pp_11_r;
  logic [ KEY_W-1:0] low_sum_r;
  logic [ KEY_W-1:0] high_sum_r;

  assign idx_lo  = i_idx[HALF-1:0];
  assign idx_hi  = i_idx[2*HALF-1:HALF];
  assign place_0 = i_place[HALF-1:0];
  assign place_1 = i_place[2*HALF-1:HALF];
  assign place_2 = i_place[3*HALF-1:2*HALF];

  // stage 1: 16 x 16 partial products
  always_ff @(posedge i_clk) begin
    pp_00_r <= idx_lo * place_0;
    pp_01_r <= idx_lo * place_1;
    pp_10_r <= idx_hi * place_0;
    pp_02_r <= HALF'(idx_lo * place_2);
    pp_11_r <= HALF'(idx_hi * place_1);
  end

  // stage 2: two partial sums
  always_ff @(posedge i_clk) begin
    low_sum_r  <= KEY_W'(pp_00_r) + (KEY_W'(pp_01_r) << HALF);
    high_sum_r <= (KEY_W'(pp_10_r) << HALF) + (KEY_W'(pp_02_r + pp_11_r) << (2 * HALF));
  end

  // stage 3: product
  always_ff @(posedge i_clk) begin
    o_product <= low_sum_r + high_sum_r;
  end

endmodule
