// =============================================================================
// dsk_pe_lane.sv : multi-format multiply-accumulate lane
// =============================================================================

module dsk_pe_lane
  import dsk_pkg::*;
  import dsk_pe_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_advance,
    input  dsk_fmt_e                i_fmt,
    input  logic     [   VAL_W-1:0] i_a,
    input  logic     [  WORD_W-1:0] i_b,
    input  logic     [MAX_PROD-1:0] i_valid,
    input  logic     [  WORD_W-1:0] i_acc,
    input  logic     [FWD_TAPS-1:0] i_fwd,
    output logic     [  WORD_W-1:0] o_result
);

  typedef struct packed {
    logic        sign;
    logic [23:0] sig;
    exp_t        etop;
    logic        zero;
    logic        infinity;
    logic        nan;
  } operand_t;

  typedef struct packed {
    logic sign;
    exp_t exp;
    logic zero;
    logic infinity;
    logic nan;
  } prod_info_t;

  logic fp32_mode;
  logic int8_mode;
  logic byte_mode;

  assign fp32_mode = (i_fmt == FMT_FP32);
  assign int8_mode = (i_fmt == FMT_INT8);
  assign byte_mode = (i_fmt == FMT_E4M3) || (i_fmt == FMT_E5M2) || int8_mode;

  // ===========================================================================
  // Operand decode
  // ===========================================================================
  // Significands come out normalized: bit 23 for FP32, bit 10 for the others.
  function automatic operand_t decode_fp32(input logic [31:0] code);
    operand_t op;
    logic [7:0] exp_field;
    logic [6:0] shift;
    exp_field   = code[30:23];
    op.sign     = code[31];
    op.sig      = {exp_field != '0, code[22:0]};
    op.zero     = (op.sig == '0);
    op.infinity = (exp_field == 8'hFF) && (code[22:0] == '0);
    op.nan      = (exp_field == 8'hFF) && (code[22:0] != '0);
    shift       = lzc64({op.sig, 40'd0});
    if (op.zero) begin
      shift = '0;
    end
    op.sig  = op.sig << shift;
    op.etop = ((exp_field == '0) ? exp_t'(1) : exp_t'(exp_field)) - exp_t'(127) - exp_t'(shift);
    return op;
  endfunction

  function automatic operand_t decode_small(input dsk_fmt_e fmt, input logic [15:0] code);
    operand_t        op;
    logic     [10:0] sig;
    logic     [ 7:0] exp_field;
    logic            exp_zero;
    logic     [ 6:0] bias;
    logic     [ 6:0] shift;
    op = '0;
    unique case (fmt)
      FMT_BF16: begin
        exp_field   = code[14:7];
        exp_zero    = (exp_field == '0);
        sig         = {!exp_zero, code[6:0], 3'd0};
        bias        = 7'd127;
        op.sign     = code[15];
        op.infinity = (exp_field == 8'hFF) && (code[6:0] == '0);
        op.nan      = (exp_field == 8'hFF) && (code[6:0] != '0);
      end
      FMT_FP16: begin
        exp_field   = {3'd0, code[14:10]};
        exp_zero    = (exp_field == '0);
        sig         = {!exp_zero, code[9:0]};
        bias        = 7'd15;
        op.sign     = code[15];
        op.infinity = (code[14:10] == 5'h1F) && (code[9:0] == '0);
        op.nan      = (code[14:10] == 5'h1F) && (code[9:0] != '0);
      end
      FMT_E4M3: begin
        exp_field   = {4'd0, code[6:3]};
        exp_zero    = (exp_field == '0);
        sig         = {!exp_zero, code[2:0], 7'd0};
        bias        = 7'd7;
        op.sign     = code[7];
        op.infinity = 1'b0;
        op.nan      = (code[6:0] == 7'h7F);
      end
      default: begin
        exp_field   = {3'd0, code[6:2]};
        exp_zero    = (exp_field == '0);
        sig         = {!exp_zero, code[1:0], 8'd0};
        bias        = 7'd15;
        op.sign     = code[7];
        op.infinity = (code[6:2] == 5'h1F) && (code[1:0] == '0);
        op.nan      = (code[6:2] == 5'h1F) && (code[1:0] != '0);
      end
    endcase
    op.zero = (sig == '0);
    shift   = lzc64({sig, 53'd0});
    if (op.zero) begin
      shift = '0;
    end
    op.sig  = {13'd0, sig << shift};
    op.etop = (exp_zero ? exp_t'(1) : exp_t'(exp_field)) - exp_t'(bias) - exp_t'(shift);
    return op;
  endfunction

  // Significands go to the multiplier blocks, only the flags are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic prod_info_t product_info(input operand_t a, input operand_t b,
                                              input logic valid);
    prod_info_t info;
    info.sign = a.sign ^ b.sign;
    info.exp = a.etop + b.etop;
    info.zero = a.zero || b.zero;
    info.nan = a.nan || b.nan || (a.infinity && b.zero) || (a.zero && b.infinity);
    info.infinity = (a.infinity || b.infinity) && !info.nan;
    if (!valid) begin
      info = '{sign: 1'b0, exp: '0, zero: 1'b1, infinity: 1'b0, nan: 1'b0};
    end
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // r1 : decode and multiplier operand select
  // ===========================================================================
  operand_t                             a_fp32;
  operand_t                             b_fp32;
  operand_t   [ FP_PROD-1:0]            a_small;
  operand_t   [ FP_PROD-1:0]            b_small;
  logic       [N_BLOCKS-1:0][MUL_W-1:0] mul_x;
  logic       [N_BLOCKS-1:0][MUL_W-1:0] mul_y;
  prod_info_t [ FP_PROD-1:0]            info_nxt;
  logic       [MAX_PROD-1:0]            int_sign_nxt;

  logic       [N_BLOCKS-1:0][MUL_W-1:0] r1_mul_x;
  logic       [N_BLOCKS-1:0][MUL_W-1:0] r1_mul_y;
  prod_info_t [ FP_PROD-1:0]            r1_info;
  logic       [MAX_PROD-1:0]            r1_int_sign;

  always_comb begin
    logic [7:0] a_byte;
    logic [7:0] b_byte;
    logic [7:0] a_mag;
    logic [7:0] b_mag;

    a_byte = '0;
    b_byte = '0;
    a_mag  = '0;
    b_mag  = '0;
    a_fp32 = decode_fp32(i_a);
    b_fp32 = decode_fp32(i_b);
    for (int p = 0; p < FP_PROD; p++) begin
      if (byte_mode) begin
        a_small[p] = decode_small(i_fmt, {8'd0, i_a[8*p+:8]});
        b_small[p] = decode_small(i_fmt, {8'd0, i_b[8*p+:8]});
      end else begin
        a_small[p] = decode_small(i_fmt, i_a[16*p+:16]);
        b_small[p] = decode_small(i_fmt, i_b[16*p+:16]);
      end
    end

    mul_x        = '0;
    mul_y        = '0;
    info_nxt     = '0;
    int_sign_nxt = '0;
    if (fp32_mode) begin
      info_nxt[0] = product_info(a_fp32, b_fp32, i_valid[0]);
      info_nxt[1] = product_info(a_fp32, b_fp32, 1'b0);
      if (i_valid[0]) begin
        mul_x[BLK_LL] = a_fp32.sig[11:0];
        mul_y[BLK_LL] = b_fp32.sig[11:0];
        mul_x[BLK_LH] = a_fp32.sig[11:0];
        mul_y[BLK_LH] = b_fp32.sig[23:12];
        mul_x[BLK_HL] = a_fp32.sig[23:12];
        mul_y[BLK_HL] = b_fp32.sig[11:0];
        mul_x[BLK_HH] = a_fp32.sig[23:12];
        mul_y[BLK_HH] = b_fp32.sig[23:12];
      end
    end else if (int8_mode) begin
      // Magnitudes of at most 128 keep every block unsigned.
      for (int p = 0; p < MAX_PROD; p++) begin
        a_byte          = i_a[8*p+:8];
        b_byte          = i_b[8*p+:8];
        a_mag           = a_byte[7] ? 8'(-a_byte) : a_byte;
        b_mag           = b_byte[7] ? 8'(-b_byte) : b_byte;
        int_sign_nxt[p] = a_byte[7] ^ b_byte[7];
        if (i_valid[p]) begin
          mul_x[p] = {4'd0, a_mag};
          mul_y[p] = {4'd0, b_mag};
        end
      end
    end else begin
      for (int p = 0; p < FP_PROD; p++) begin
        info_nxt[p] = product_info(a_small[p], b_small[p], i_valid[p]);
      end
      if (i_valid[0]) begin
        mul_x[BLK_LL] = a_small[0].sig[11:0];
        mul_y[BLK_LL] = b_small[0].sig[11:0];
      end
      if (i_valid[1]) begin
        mul_x[BLK_HH] = a_small[1].sig[11:0];
        mul_y[BLK_HH] = b_small[1].sig[11:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      r1_mul_x    <= mul_x;
      r1_mul_y    <= mul_y;
      r1_info     <= info_nxt;
      r1_int_sign <= int_sign_nxt;
    end
  end

  // ===========================================================================
  // r2 : multiplier blocks
  // ===========================================================================
  logic       [N_BLOCKS-1:0][2*MUL_W-1:0] r2_mul;
  prod_info_t [ FP_PROD-1:0]              r2_info;
  logic       [MAX_PROD-1:0]              r2_int_sign;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int q = 0; q < N_BLOCKS; q++) begin
        r2_mul[q] <= r1_mul_x[q] * r1_mul_y[q];
      end
      r2_info     <= r1_info;
      r2_int_sign <= r1_int_sign;
    end
  end

  // ===========================================================================
  // r3 : combine blocks
  // ===========================================================================
  // FP32 holds the 48-bit product, dot2 the two 22-bit products normalized to
  // bit 21 side by side, INT8 the signed sum of four products.
  logic       [       47:0] combine_nxt;
  prod_info_t [FP_PROD-1:0] combine_info;
  logic       [       47:0] r3_value;
  prod_info_t [FP_PROD-1:0] r3_info;

  always_comb begin
    logic        [21:0] product;
    logic signed [31:0] int_sum;

    product      = '0;
    combine_nxt  = '0;
    combine_info = r2_info;
    int_sum      = '0;
    if (fp32_mode) begin
      combine_nxt = 48'(r2_mul[BLK_LL]) + (48'(r2_mul[BLK_LH]) << 12) +
                    (48'(r2_mul[BLK_HL]) << 12) + (48'(r2_mul[BLK_HH]) << 24);
    end else if (int8_mode) begin
      for (int p = 0; p < MAX_PROD; p++) begin
        if (r2_int_sign[p]) begin
          int_sum = int_sum - 32'(r2_mul[p]);
        end else begin
          int_sum = int_sum + 32'(r2_mul[p]);
        end
      end
      combine_nxt = {16'd0, int_sum};
    end else begin
      for (int p = 0; p < FP_PROD; p++) begin
        product = (p == 0) ? r2_mul[BLK_LL][21:0] : r2_mul[BLK_HH][21:0];
        if (product[21]) begin
          combine_info[p].exp = r2_info[p].exp + exp_t'(1);
        end else begin
          product = product << 1;
        end
        combine_nxt[22*p+:22] = product;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      r3_value <= combine_nxt;
      r3_info  <= combine_info;
    end
  end

  // ===========================================================================
  // r4 : dot2 alignment, FP32 product normalization
  // ===========================================================================
  logic     [2*PRE_W-1:0] align_nxt;
  logic                   align_sign;
  logic                   align_sub;
  logic                   align_zero;
  exp_t                   align_exp;
  special_t               align_special;

  logic     [2*PRE_W-1:0] r4_value;
  logic                   r4_sign;
  logic                   r4_sub;
  logic                   r4_zero;
  exp_t                   r4_exp;
  special_t               r4_special;

  always_comb begin
    logic               swap;
    logic               lesser_zero;
    exp_t               diff;
    logic [        5:0] shift;
    logic [       21:0] greater_sig;
    logic [       21:0] lesser_sig;
    logic [2*PRE_W-1:0] shifted;

    // A zero product never takes the greater side.
    swap        = r3_info[0].zero || (!r3_info[1].zero && (r3_info[1].exp > r3_info[0].exp));
    lesser_zero = swap ? r3_info[0].zero : r3_info[1].zero;
    greater_sig = swap ? r3_value[43:22] : r3_value[21:0];
    lesser_sig  = swap ? r3_value[21:0] : r3_value[43:22];
    diff        = swap ? (r3_info[1].exp - r3_info[0].exp) : (r3_info[0].exp - r3_info[1].exp);
    if (lesser_zero || (diff > exp_t'(PRE_W))) begin
      shift = 6'(PRE_W);
    end else begin
      shift = 6'(diff);
    end
    shifted = {lesser_sig, 6'd0, 28'd0} >> shift;

    if (fp32_mode || int8_mode) begin
      align_sign = r3_info[0].sign;
      align_sub = 1'b0;
      align_zero = r3_info[0].zero;
      align_exp = r3_info[0].exp;
      align_special = '{
          nan: r3_info[0].nan,
          infinity: r3_info[0].infinity,
          infinity_sign: r3_info[0].sign
      };
      if (int8_mode || r3_value[47]) begin
        align_nxt = 56'(r3_value);
        align_exp = r3_info[0].exp + exp_t'(1);
      end else begin
        align_nxt = 56'(r3_value << 1);
      end
    end else begin
      align_nxt = {
        greater_sig, 6'd0, shifted[2*PRE_W-1:PRE_W+1], shifted[PRE_W] | (|shifted[PRE_W-1:0])
      };
      align_sign = swap ? r3_info[1].sign : r3_info[0].sign;
      align_sub = r3_info[0].sign ^ r3_info[1].sign;
      align_zero = swap ? r3_info[1].zero : r3_info[0].zero;
      align_exp = swap ? r3_info[1].exp : r3_info[0].exp;
      align_special.nan = r3_info[0].nan || r3_info[1].nan ||
                          (r3_info[0].infinity && r3_info[1].infinity &&
                           (r3_info[0].sign != r3_info[1].sign));
      align_special.infinity = (r3_info[0].infinity || r3_info[1].infinity) && !align_special.nan;
      align_special.infinity_sign = r3_info[0].infinity ? r3_info[0].sign : r3_info[1].sign;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      r4_value   <= align_nxt;
      r4_sign    <= align_sign;
      r4_sub     <= align_sub;
      r4_zero    <= align_zero;
      r4_exp     <= align_exp;
      r4_special <= align_special;
    end
  end

  // ===========================================================================
  // r5 : dot2 add
  // ===========================================================================
  logic     [47:0] pre_sum_nxt;
  logic            pre_sign_nxt;

  logic     [47:0] r5_value;
  logic            r5_sign;
  logic            r5_sub;
  logic            r5_zero;
  exp_t            r5_exp;
  special_t        r5_special;

  always_comb begin
    logic [PRE_W:0] greater;
    logic [PRE_W:0] lesser;
    logic [PRE_W:0] diff;

    greater      = {1'b0, r4_value[2*PRE_W-1:PRE_W]};
    lesser       = {1'b0, r4_value[PRE_W-1:0]};
    diff         = greater - lesser;
    pre_sum_nxt  = r4_value[47:0];
    pre_sign_nxt = r4_sign;
    if (!fp32_mode && !int8_mode) begin
      if (!r4_sub) begin
        pre_sum_nxt = 48'(greater + lesser);
      end else if (diff[PRE_W]) begin
        pre_sum_nxt  = 48'(lesser - greater);
        pre_sign_nxt = !r4_sign;
      end else begin
        pre_sum_nxt = 48'(diff);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      r5_value   <= pre_sum_nxt;
      r5_sign    <= pre_sign_nxt;
      r5_sub     <= r4_sub;
      r5_zero    <= r4_zero;
      r5_exp     <= r4_exp;
      r5_special <= r4_special;
    end
  end

  // ===========================================================================
  // r6 : dot2 normalize (free running from here on)
  // ===========================================================================
  logic     [47:0] norm_nxt;
  exp_t            norm_exp;
  logic            norm_zero;
  logic            norm_sign;

  logic     [47:0] r6_value;
  logic            r6_sign;
  logic            r6_zero;
  exp_t            r6_exp;
  special_t        r6_special;

  always_comb begin
    logic [PRE_W:0] sum;
    logic [    6:0] shift;

    norm_nxt  = r5_value;
    norm_exp  = r5_exp;
    norm_zero = r5_zero;
    norm_sign = r5_sign;
    sum       = r5_value[PRE_W:0];
    shift     = lzc64({sum, 35'd0});
    if (!fp32_mode && !int8_mode) begin
      norm_nxt  = 48'(sum << shift[4:0]);
      norm_exp  = r5_exp + exp_t'(1) - exp_t'(shift);
      norm_zero = (sum == '0);
      // Exact cancellation gives +0, two zeros keep their common sign.
      if (norm_zero && r5_sub) begin
        norm_sign = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    r6_value   <= norm_nxt;
    r6_sign    <= norm_sign;
    r6_zero    <= norm_zero;
    r6_exp     <= norm_exp;
    r6_special <= r5_special;
  end

  // ===========================================================================
  // r7 : dot2 round to 24 bits, unbounded exponent
  // ===========================================================================
  logic     [47:0] x_nxt;
  exp_t            x_exp_nxt;

  logic     [47:0] r7_x;
  logic            r7_sign;
  logic            r7_zero;
  exp_t            r7_exp;
  special_t        r7_special;

  always_comb begin
    logic [24:0] rounded;
    logic        guard;
    logic        sticky;
    logic        round_up;

    x_nxt     = r6_value;
    x_exp_nxt = r6_exp;
    guard     = r6_value[4];
    sticky    = |r6_value[3:0];
    round_up  = guard && (sticky || r6_value[5]);
    rounded   = {1'b0, r6_value[PRE_W:5]} + 25'(round_up);
    if (!fp32_mode && !int8_mode) begin
      if (rounded[24]) begin
        x_nxt     = {rounded[24:1], 24'd0};
        x_exp_nxt = r6_exp + exp_t'(1);
      end else begin
        x_nxt = {rounded[23:0], 24'd0};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    r7_x       <= x_nxt;
    r7_sign    <= r6_sign;
    r7_zero    <= r6_zero;
    r7_exp     <= x_exp_nxt;
    r7_special <= r6_special;
  end

  // ===========================================================================
  // r8 to r12 : accumulate
  // ===========================================================================
  dsk_pe_lane_add u_add (
      .i_clk    (i_clk),
      .i_int8   (int8_mode),
      .i_x      (r7_x),
      .i_sign   (r7_sign),
      .i_zero   (r7_zero),
      .i_exp    (r7_exp),
      .i_special(r7_special),
      .i_acc    (i_acc),
      .i_fwd    (i_fwd),
      .o_result (o_result)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Both adders keep their sticky bit below the guard bit of every result.
  initial begin
    a_pre_window : assert (PRE_W >= 22 + 6);
    a_sum_window : assert (SUM_W >= 48 + 4);
  end
`endif

endmodule
