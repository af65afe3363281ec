// =============================================================================
// dsk_wb_fadd.sv : three-stage FP32 or INT32 adder lane
// =============================================================================

module dsk_wb_fadd (
    input  logic        i_clk,
    input  logic        i_en,
    input  logic        i_int,
    input  logic [31:0] i_a,
    input  logic [31:0] i_b,
    output logic [31:0] o_sum
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned MANT_W = 27;  // hidden bit, fraction, guard, round, sticky
  localparam int unsigned SUM_W = 28;
  localparam int unsigned LZC_W = 5;

  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  // ---------------------------------------------------------------------------
  // Stage 1: unpack, order by magnitude, align
  // ---------------------------------------------------------------------------
  logic              a_nan;
  logic              b_nan;
  logic              a_inf;
  logic              b_inf;
  logic              swap;
  logic [      31:0] big;
  logic [      30:0] little;
  logic [ EXP_W-1:0] big_exp;
  logic [ EXP_W-1:0] little_exp;
  logic [ EXP_W-1:0] shift;
  logic [MANT_W-1:0] big_mant;
  logic [MANT_W-1:0] little_mant;
  logic [MANT_W-1:0] little_aligned;
  logic              little_sticky;

  assign a_nan       = (i_a[30:23] == 8'hFF) && (i_a[22:0] != '0);
  assign b_nan       = (i_b[30:23] == 8'hFF) && (i_b[22:0] != '0);
  assign a_inf       = (i_a[30:23] == 8'hFF) && (i_a[22:0] == '0);
  assign b_inf       = (i_b[30:23] == 8'hFF) && (i_b[22:0] == '0);
  assign swap        = (i_b[30:0] > i_a[30:0]);
  assign big         = swap ? i_b : i_a;
  assign little      = swap ? i_a[30:0] : i_b[30:0];

  // subnormals use exponent 1 without the hidden bit
  assign big_exp     = (big[30:23] == '0) ? EXP_W'(1) : big[30:23];
  assign little_exp  = (little[30:23] == '0) ? EXP_W'(1) : little[30:23];
  assign big_mant    = {(big[30:23] != '0), big[22:0], 3'b000};
  assign little_mant = {(little[30:23] != '0), little[22:0], 3'b000};
  assign shift       = big_exp - little_exp;

  always_comb begin
    if (shift >= EXP_W'(MANT_W)) begin
      little_aligned = '0;
      little_sticky  = (little_mant != '0);
    end else begin
      little_aligned = little_mant >> shift;
      little_sticky  = ((little_mant & ((MANT_W'(1) << shift) - MANT_W'(1))) != '0);
    end
  end

  logic              s1_int_r;
  logic [      31:0] s1_int_sum_r;
  logic              s1_nan_r;
  logic              s1_inf_r;
  logic              s1_inf_sign_r;
  logic              s1_sign_r;
  logic              s1_sub_r;
  logic [ EXP_W-1:0] s1_exp_r;
  logic [MANT_W-1:0] s1_big_r;
  logic [MANT_W-1:0] s1_little_r;
  logic              s1_zero_sign_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s1_int_r       <= i_int;
      s1_int_sum_r   <= i_a + i_b;
      s1_nan_r       <= a_nan || b_nan || (a_inf && b_inf && (i_a[31] != i_b[31]));
      s1_inf_r       <= a_inf || b_inf;
      s1_inf_sign_r  <= a_inf ? i_a[31] : i_b[31];
      s1_sign_r      <= big[31];
      s1_sub_r       <= (i_a[31] != i_b[31]);
      s1_exp_r       <= big_exp;
      s1_big_r       <= big_mant;
      s1_little_r    <= little_aligned | MANT_W'(little_sticky);
      s1_zero_sign_r <= i_a[31] && i_b[31];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: add or subtract, count leading zeros
  // ---------------------------------------------------------------------------
  logic [SUM_W-1:0] sum;
  logic [LZC_W-1:0] lzc;

  assign sum = s1_sub_r ? (SUM_W'(s1_big_r) - SUM_W'(s1_little_r))
                        : (SUM_W'(s1_big_r) + SUM_W'(s1_little_r));

  always_comb begin
    lzc = LZC_W'(MANT_W);
    for (int i = 0; i < MANT_W; i++) begin
      if (sum[i]) begin
        lzc = LZC_W'(MANT_W - 1 - i);
      end
    end
  end

  logic             s2_int_r;
  logic [     31:0] s2_int_sum_r;
  logic             s2_nan_r;
  logic             s2_inf_r;
  logic             s2_inf_sign_r;
  logic             s2_sign_r;
  logic             s2_zero_sign_r;
  logic [EXP_W-1:0] s2_exp_r;
  logic [SUM_W-1:0] s2_sum_r;
  logic [LZC_W-1:0] s2_lzc_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s2_int_r       <= s1_int_r;
      s2_int_sum_r   <= s1_int_sum_r;
      s2_nan_r       <= s1_nan_r;
      s2_inf_r       <= s1_inf_r;
      s2_inf_sign_r  <= s1_inf_sign_r;
      s2_sign_r      <= s1_sign_r;
      s2_zero_sign_r <= s1_zero_sign_r;
      s2_exp_r       <= s1_exp_r;
      s2_sum_r       <= sum;
      s2_lzc_r       <= lzc;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: normalize, round to nearest even, pack
  // ---------------------------------------------------------------------------
  logic [ EXP_W+1:0] norm_exp;
  logic [MANT_W-1:0] norm;
  logic [ EXP_W-1:0] left;
  logic              round_up;
  logic [      24:0] rounded;
  logic [ EXP_W+1:0] final_exp;
  logic [      23:0] final_mant;
  logic [      31:0] fp_result;

  always_comb begin
    // left shift stops at exponent 1, where the result is subnormal
    left = (EXP_W'(s2_lzc_r) < s2_exp_r) ? EXP_W'(s2_lzc_r) : s2_exp_r - EXP_W'(1);
    if (s2_sum_r[SUM_W-1]) begin
      norm     = {s2_sum_r[SUM_W-1:2], s2_sum_r[1] | s2_sum_r[0]};
      norm_exp = (EXP_W + 2)'(s2_exp_r) + (EXP_W + 2)'(1);
    end else begin
      norm     = s2_sum_r[MANT_W-1:0] << left;
      norm_exp = (EXP_W + 2)'(s2_exp_r) - (EXP_W + 2)'(left);
    end

    round_up = norm[2] && (norm[1] || norm[0] || norm[3]);
    rounded  = {1'b0, norm[MANT_W-1:3]} + 25'(round_up);
    if (rounded[24]) begin
      final_mant = rounded[24:1];
      final_exp  = norm_exp + (EXP_W + 2)'(1);
    end else begin
      final_mant = rounded[23:0];
      final_exp  = norm_exp;
    end

    if (s2_nan_r) begin
      fp_result = QNAN;
    end else if (s2_inf_r) begin
      fp_result = {s2_inf_sign_r, 8'hFF, 23'd0};
    end else if (s2_sum_r == '0) begin
      fp_result = {s2_zero_sign_r, 31'd0};
    end else if (final_exp >= (EXP_W + 2)'(255)) begin
      fp_result = {s2_sign_r, 8'hFF, 23'd0};
    end else if (!final_mant[23]) begin
      fp_result = {s2_sign_r, 8'd0, final_mant[22:0]};
    end else begin
      fp_result = {s2_sign_r, final_exp[EXP_W-1:0], final_mant[22:0]};
    end
  end

  logic [31:0] s3_sum_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s3_sum_r <= s2_int_r ? s2_int_sum_r : fp_result;
    end
  end

  assign o_sum = s3_sum_r;

`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_int, i_a, i_b}));
`endif

endmodule
