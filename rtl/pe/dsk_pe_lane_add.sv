// =============================================================================
// dsk_pe_lane_add.sv : lane accumulate adder, FP32 and INT32
// =============================================================================

module dsk_pe_lane_add
  import dsk_pkg::*;
  import dsk_pe_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_int8,
    input  logic     [        47:0] i_x,
    input  logic                    i_sign,
    input  logic                    i_zero,
    input  exp_t                    i_exp,
    input  special_t                i_special,
    input  logic     [  WORD_W-1:0] i_acc,
    input  logic     [FWD_TAPS-1:0] i_fwd,
    output logic     [  WORD_W-1:0] o_result
);

  // ===========================================================================
  // Addend select
  // ===========================================================================
  // Tap t holds the result written t cycles ago. A beat whose line was
  // updated SAME_LINE_DIST + t reads earlier takes that tap instead of the
  // stale accumulator data, and the nearest tap wins.
  logic [FWD_TAPS-1:0][WORD_W-1:0] recent;
  logic [  WORD_W-1:0]             addend;
  logic [  WORD_W-1:0]             r12_result;

  always_comb begin
    addend = i_acc;
    for (int t = FWD_TAPS - 1; t >= 0; t--) begin
      if (i_fwd[t]) begin
        addend = recent[t];
      end
    end
  end

  // ===========================================================================
  // r8 : accumulator decode, exponent compare, INT32 add
  // ===========================================================================
  // The accumulator takes the greater side on equal exponents and whenever the
  // partial result is zero, so the greater exponent never drops below -126.
  logic     [      23:0] acc_sig;
  exp_t                  acc_exp;
  logic                  x_big;
  logic     [       5:0] align_shift;
  special_t              final_special;
  logic     [WORD_W-1:0] int_result;

  logic     [      23:0] r8_acc_sig;
  logic                  r8_acc_sign;
  logic     [      47:0] r8_x;
  logic                  r8_x_sign;
  logic                  r8_x_big;
  exp_t                  r8_big_exp;
  logic     [       5:0] r8_shift;
  special_t              r8_special;
  logic     [WORD_W-1:0] r8_int;

  always_comb begin
    logic [7:0] exp_field;
    logic       acc_inf;
    logic       acc_nan;
    exp_t       diff;

    exp_field = addend[30:23];
    acc_sig   = {exp_field != '0, addend[22:0]};
    acc_exp   = ((exp_field == '0) ? exp_t'(1) : exp_t'(exp_field)) - exp_t'(127);
    acc_inf   = (exp_field == 8'hFF) && (addend[22:0] == '0);
    acc_nan   = (exp_field == 8'hFF) && (addend[22:0] != '0);
    x_big     = !i_zero && (i_exp > acc_exp);
    diff      = x_big ? (i_exp - acc_exp) : (acc_exp - i_exp);
    if (i_zero || (diff > exp_t'(63))) begin
      align_shift = 6'd63;
    end else begin
      align_shift = 6'(diff);
    end
    final_special.nan = i_special.nan || acc_nan ||
                        (i_special.infinity && acc_inf && (i_special.infinity_sign != addend[31]));
    final_special.infinity = (i_special.infinity || acc_inf) && !final_special.nan;
    final_special.infinity_sign = i_special.infinity ? i_special.infinity_sign : addend[31];
    int_result = addend + i_x[31:0];
  end

  always_ff @(posedge i_clk) begin
    r8_acc_sig  <= acc_sig;
    r8_acc_sign <= addend[31];
    r8_x        <= i_x;
    r8_x_sign   <= i_sign;
    r8_x_big    <= x_big;
    r8_big_exp  <= x_big ? i_exp : acc_exp;
    r8_shift    <= align_shift;
    r8_special  <= final_special;
    r8_int      <= int_result;
  end

  // ===========================================================================
  // r9 : final alignment
  // ===========================================================================
  logic     [ SUM_W-1:0] r9_big;
  logic     [ SUM_W-1:0] r9_small;
  logic                  r9_sign;
  logic                  r9_sub;
  exp_t                  r9_exp;
  special_t              r9_special;
  logic     [WORD_W-1:0] r9_int;

  logic     [ SUM_W-1:0] final_big;
  logic     [ SUM_W-1:0] final_small;

  always_comb begin
    logic [       47:0] greater;
    logic [       47:0] lesser;
    logic [2*SUM_W-1:0] shifted;

    greater     = r8_x_big ? r8_x : {r8_acc_sig, 24'd0};
    lesser      = r8_x_big ? {r8_acc_sig, 24'd0} : r8_x;
    shifted     = {lesser, 4'd0, 52'd0} >> r8_shift;
    final_big   = {greater, 4'd0};
    final_small = {shifted[2*SUM_W-1:SUM_W+1], shifted[SUM_W] | (|shifted[SUM_W-1:0])};
  end

  always_ff @(posedge i_clk) begin
    r9_big     <= final_big;
    r9_small   <= final_small;
    r9_sign    <= r8_x_big ? r8_x_sign : r8_acc_sign;
    r9_sub     <= r8_x_sign ^ r8_acc_sign;
    r9_exp     <= r8_big_exp;
    r9_special <= r8_special;
    r9_int     <= r8_int;
  end

  // ===========================================================================
  // r10 : final add, both differences in parallel
  // ===========================================================================
  logic     [   SUM_W:0] r10_sum;
  logic                  r10_sign;
  logic                  r10_sub;
  exp_t                  r10_exp;
  special_t              r10_special;
  logic     [WORD_W-1:0] r10_int;

  logic     [   SUM_W:0] final_sum;
  logic                  final_sign;

  always_comb begin
    logic [SUM_W:0] diff;

    diff       = {1'b0, r9_big} - {1'b0, r9_small};
    final_sign = r9_sign;
    if (!r9_sub) begin
      final_sum = {1'b0, r9_big} + {1'b0, r9_small};
    end else if (diff[SUM_W]) begin
      final_sum  = {1'b0, r9_small} - {1'b0, r9_big};
      final_sign = !r9_sign;
    end else begin
      final_sum = diff;
    end
  end

  always_ff @(posedge i_clk) begin
    r10_sum     <= final_sum;
    r10_sign    <= final_sign;
    r10_sub     <= r9_sub;
    r10_exp     <= r9_exp;
    r10_special <= r9_special;
    r10_int     <= r9_int;
  end

  // ===========================================================================
  // r11 : normalize, limited to the subnormal grid
  // ===========================================================================
  logic     [   SUM_W:0] r11_sum;
  logic                  r11_sign;
  logic                  r11_zero;
  exp_t                  r11_exp;
  special_t              r11_special;
  logic     [WORD_W-1:0] r11_int;

  logic     [   SUM_W:0] norm_sum;
  exp_t                  norm_field;
  logic                  sum_zero;

  always_comb begin
    logic [6:0] lead;
    exp_t       limit;
    exp_t       shift;

    lead     = lzc64({r10_sum, 11'd0});
    sum_zero = (r10_sum == '0);
    // Bit 52 then weighs 2^-126 at the largest shift allowed.
    limit    = r10_exp + exp_t'(127);
    shift    = (exp_t'(lead) < limit) ? exp_t'(lead) : limit;
    if (sum_zero) begin
      shift = '0;
    end
    norm_sum = r10_sum << shift[5:0];
    if (norm_sum[SUM_W]) begin
      norm_field = r10_exp + exp_t'(1) - shift + exp_t'(127);
    end else begin
      norm_field = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    r11_sum     <= norm_sum;
    r11_sign    <= (sum_zero && r10_sub) ? 1'b0 : r10_sign;
    r11_zero    <= sum_zero;
    r11_exp     <= norm_field;
    r11_special <= r10_special;
    r11_int     <= r10_int;
  end

  // ===========================================================================
  // r12 : round, pack and select
  // ===========================================================================
  logic [WORD_W-1:0] result_nxt;

  always_comb begin
    logic [30:0] packed_mag;
    logic        guard;
    logic        sticky;
    logic        round_up;

    guard      = r11_sum[SUM_W-24];
    sticky     = |r11_sum[SUM_W-25:0];
    round_up   = guard && (sticky || r11_sum[SUM_W-23]);
    packed_mag = {r11_exp[7:0], r11_sum[SUM_W-1:SUM_W-23]} + 31'(round_up);
    if (i_int8) begin
      result_nxt = r11_int;
    end else if (r11_special.nan) begin
      result_nxt = QNAN;
    end else if (r11_special.infinity) begin
      result_nxt = {r11_special.infinity_sign, INF_MAG};
    end else if (r11_exp >= exp_t'(255)) begin
      result_nxt = {r11_sign, INF_MAG};
    end else if (r11_zero) begin
      result_nxt = {r11_sign, 31'd0};
    end else begin
      result_nxt = {r11_sign, packed_mag};
    end
  end

  always_ff @(posedge i_clk) begin
    r12_result <= result_nxt;
  end

  assign o_result  = r12_result;

  // ===========================================================================
  // Forwarding taps
  // ===========================================================================
  assign recent[0] = r12_result;

  for (genvar t = 1; t < FWD_TAPS; t++) begin : g_tap
    logic [WORD_W-1:0] tap_r;

    always_ff @(posedge i_clk) begin
      tap_r <= recent[t-1];
    end

    assign recent[t] = tap_r;
  end

endmodule
