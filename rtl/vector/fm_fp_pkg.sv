// Floating-point formats, special values and rounding steps of the vector unit
package fm_fp_pkg;

  // Canonical NaN and the magnitude of an infinity
  localparam logic [31:0] FP32_NAN = 32'h7FC0_0000;
  localparam logic [30:0] FP32_INF = 31'h7F80_0000;
  localparam logic [15:0] BF16_NAN = 16'h7FC0;
  localparam logic [7:0] E4M3_NAN = 8'h7F;
  localparam logic [7:0] E5M2_NAN = 8'h7E;

  // Largest finite FP8 magnitudes, 448 and 57344
  localparam logic [6:0] E4M3_MAX = 7'h7E;
  localparam logic [6:0] E5M2_MAX = 7'h7B;

  localparam int FP32_BIAS = 127;
  localparam int FP32_EMIN = -126;
  localparam int FP32_EMAX = 127;
  localparam int SIG_W = 24;

  // Unbiased exponent with room for products, sums and shifts
  localparam int EXP_W = 12;
  typedef logic signed [EXP_W-1:0] fp_exp_t;

  // FP32 operand after the subnormal flush. A zero has exp and sig zero.
  typedef struct packed {
    logic             sign;
    logic [7:0]       exp;
    logic [SIG_W-1:0] sig;
    logic             zero;
    logic infinite;
    logic             nan;
  } fp32_t;

  // FP8 operand as an integer significand and the weight of its LSB
  typedef struct packed {
    logic           sign;
    logic [3:0]     sig;
    logic [5:0]     scale;
    logic           zero;
    logic infinite;
    logic           nan;
  } fp8_t;

  // Significand after rounding, carry set when it reached the next binade
  typedef struct packed {
    logic             carry;
    logic [SIG_W-1:0] sig;
  } fp_rounded_t;

  // Exact sum of the lane unit before its rounding: a signed window whose
  // bit 0 weighs 2^exp, and a sticky bit for addend bits below bit 0. A
  // bypass result skips the rounding.
  localparam int WINDOW_W = 120;
  localparam int MAG_W = WINDOW_W - 1;

  typedef struct packed {
    logic             bypass;
    logic [31:0]      bypass_value;
    logic             sign;
    fp_exp_t          exp;
    logic [MAG_W-1:0] mag;
    logic             sticky;
  } fp_sum_t;

  localparam int NORM_W = 128;
  localparam int SHIFT_W = $clog2(NORM_W);

  typedef struct packed {
    logic [NORM_W-1:0]  bits;
    logic [SHIFT_W-1:0] shift;
  } fp_normalized_t;

  // Unpack and classify
  function automatic fp32_t fp32_unpack(logic [31:0] bits);
    fp32_t value;
    logic  exp_zero;
    logic  exp_ones;
    exp_zero = bits[30:23] == 8'h00;
    exp_ones = bits[30:23] == 8'hFF;
    value.sign = bits[31];
    value.exp = exp_zero ? 8'h00 : bits[30:23];
    value.sig = exp_zero ? '0 : {1'b1, bits[22:0]};
    value.zero = exp_zero;
    value.infinite = exp_ones && bits[22:0] == '0;
    value.nan = exp_ones && bits[22:0] != '0;
    return value;
  endfunction

  function automatic fp32_t bf16_unpack(logic [15:0] bits);
    return fp32_unpack({bits, 16'h0000});
  endfunction

  function automatic fp_exp_t fp32_exponent(logic [7:0] exp);
    return fp_exp_t'(exp) - fp_exp_t'(FP32_BIAS);
  endfunction

  // E4M3 has no infinity and one NaN code per sign, E5M2 follows IEEE.
  // The value is sig * 2^(scale - 32), which is exact for both formats.
  function automatic fp8_t fp8_unpack(logic [7:0] bits, logic e5m2);
    fp8_t       value;
    logic [4:0] exp;
    logic [2:0] mant;
    logic       exp_ones;
    exp = e5m2 ? bits[6:2] : {1'b0, bits[6:3]};
    mant = e5m2 ? {1'b0, bits[1:0]} : bits[2:0];
    exp_ones = e5m2 ? (exp == 5'h1F) : (exp == 5'h0F);
    value.sign = bits[7];
    value.sig = {1'b0, mant} | (exp != '0 ? (e5m2 ? 4'h4 : 4'h8) : 4'h0);
    value.scale = 6'(exp == '0 ? 5'd1 : exp) + (e5m2 ? 6'd15 : 6'd22);
    value.zero = exp == '0 && mant == '0;
    value.infinite = e5m2 && exp_ones && mant == '0;
    value.nan = exp_ones && (e5m2 ? mant != '0 : mant == 3'h7);
    return value;
  endfunction

  // Leading-zero count and left shift in one, a level per bit of the count
  function automatic fp_normalized_t fp_normalize(logic [NORM_W-1:0] value);
    fp_normalized_t result;
    result.bits  = value;
    result.shift = '0;
    for (int level = SHIFT_W - 1; level >= 0; level--) begin
      if ((result.bits >> (NORM_W - (1 << level))) == '0) begin
        result.bits = result.bits << (1 << level);
        result.shift[level] = 1'b1;
      end
    end
    return result;
  endfunction

  // Round to nearest, ties to even
  function automatic fp_rounded_t fp_round_even(logic [SIG_W-1:0] sig, logic guard, logic sticky);
    logic [SIG_W:0] sum;
    sum = {1'b0, sig} + (SIG_W + 1)'(guard && (sticky || sig[0]));
    return '{carry: sum[SIG_W], sig: sum[SIG_W] ? {1'b1, (SIG_W - 1)'(0)} : sum[SIG_W-1:0]};
  endfunction

  // Pack a rounded result of unbounded exponent. Tininess is judged after
  // rounding, so a result below 2^-126 here becomes a zero of its sign.
  function automatic logic [31:0] fp32_pack(logic sign, fp_exp_t exp, logic [SIG_W-2:0] fraction);
    logic [7:0] biased;
    biased = 8'(exp + fp_exp_t'(FP32_BIAS));
    if (exp < fp_exp_t'(FP32_EMIN)) return {sign, 31'h0};
    if (exp > fp_exp_t'(FP32_EMAX)) return {sign, FP32_INF};
    return {sign, biased, fraction};
  endfunction

  // FP8 code to FP32, exact. A subnormal FP8 code is an FP32 normal.
  function automatic logic [31:0] fp8_to_fp32(fp8_t value);
    logic [ 1:0] lead;
    logic [ 7:0] exp;
    logic [22:0] fraction;
    lead = value.sig[3] ? 2'd3 : value.sig[2] ? 2'd2 : value.sig[1] ? 2'd1 : 2'd0;
    exp = 8'(value.scale) + 8'(lead) + 8'(FP32_BIAS - 32);
    fraction = 23'({value.sig, 23'h0} >> lead);
    if (value.nan) return FP32_NAN;
    if (value.infinite) return {value.sign, FP32_INF};
    if (value.zero) return {value.sign, 31'h0};
    return {value.sign, exp, fraction};
  endfunction

endpackage
