// BF16 dot-product path of the lane FP unit, up to the exact signed sum of
// its second step in stage 5
//
// Both 8x8 products are made in stage 1. The first step adds the low product
// and vd in stage 2, normalizes in stage 3 and rounds in stage 4, where the
// rounded value is flushed, checked for overflow and aligned against the high
// product at once. The second step adds in stage 5 and is rounded by the
// shared back end of the unit.
module fm_vfpu_dot2
  import fm_vector_pkg::*;
  import fm_fp_pkg::*;
(
    input logic i_clk,

    // Loads of register sets 1 to 4
    input logic [3:0] i_load,

    input logic [31:0] i_a,
    input logic [31:0] i_b,
    input logic [31:0] i_c,

    output fp_sum_t o_sum
);

  localparam int BF16_SIG_W = 8;
  localparam int PRODUCT_W = 2 * BF16_SIG_W;

  // A step window holds the product at bits 12 to 27 and an addend clamped
  // at bit 30, with one spare bit above for a rounding carry of the first
  // step's result
  localparam int STEP_W = 56;
  localparam int STEP_MAG_W = STEP_W - 1;
  localparam int PRODUCT_LSB = 12;
  localparam int ADDEND_TOP_LSB = 30;
  localparam int DISTANCE_W = 6;
  localparam int MAX_DISTANCE = STEP_MAG_W;
  localparam int BELOW_PRODUCT = PRODUCT_LSB + 2 * (BF16_SIG_W - 1);
  localparam int DISTANCE_OFFSET = ADDEND_TOP_LSB + SIG_W - 1 - BELOW_PRODUCT;

  // Special results of a step
  typedef struct packed {
    logic nan;
    logic infinite;
    logic zero;
    logic sign;
  } special_t;

  typedef struct packed {
    logic [STEP_MAG_W-1:0] aligned;
    logic                  sticky;
  } aligned_t;

  typedef struct packed {
    logic [STEP_MAG_W-1:0] mag;
    logic                  negative;
  } step_sum_t;

  // Set 1
  logic [PRODUCT_W-1:0] low_product_1_r;
  logic [PRODUCT_W-1:0] high_product_1_r;
  logic low_sign_1_r;
  logic high_sign_1_r;
  logic [STEP_MAG_W-1:0] addend_1_r;
  logic sticky_1_r;
  logic negate_1_r;
  fp_exp_t exp_1_r;
  fp_exp_t high_exp_1_r;
  special_t low_special_1_r;
  special_t high_special_1_r;

  // Set 2
  logic [STEP_MAG_W-1:0] mag_2_r;
  logic sign_2_r;
  logic sticky_2_r;
  fp_exp_t exp_2_r;
  logic [PRODUCT_W-1:0] high_product_2_r;
  logic high_sign_2_r;
  fp_exp_t high_exp_2_r;
  special_t low_special_2_r;
  special_t high_special_2_r;

  // Set 3
  logic [SIG_W-1:0] sig_3_r;
  logic guard_3_r;
  logic sticky_3_r;
  logic sign_3_r;
  logic exact_zero_3_r;
  fp_exp_t exp_3_r;
  fp_exp_t distance_3_r;
  logic [PRODUCT_W-1:0] high_product_3_r;
  logic high_sign_3_r;
  fp_exp_t high_exp_3_r;
  special_t low_special_3_r;
  special_t high_special_3_r;

  // Set 4
  logic [PRODUCT_W-1:0] high_product_4_r;
  logic high_sign_4_r;
  logic [STEP_MAG_W-1:0] addend_4_r;
  logic sticky_4_r;
  logic negate_4_r;
  fp_exp_t exp_4_r;
  logic special_4_r;
  logic [31:0] special_value_4_r;

  function automatic logic [DISTANCE_W-1:0] clamp_distance(fp_exp_t distance);
    if (distance <= 0) return '0;
    if (distance >= fp_exp_t'(MAX_DISTANCE)) return DISTANCE_W'(MAX_DISTANCE);
    return DISTANCE_W'(distance);
  endfunction

  // Addend of up to 25 bits, LSB at bit 30 before the shift
  function automatic aligned_t align(logic [SIG_W:0] value, logic [DISTANCE_W-1:0] distance);
    logic [SIG_W+1+ADDEND_TOP_LSB+STEP_MAG_W-1:0] shifted;
    shifted = {value, ADDEND_TOP_LSB'(0), STEP_MAG_W'(0)} >> distance;
    return '{aligned: shifted[STEP_MAG_W+:STEP_MAG_W], sticky: shifted[STEP_MAG_W-1:0] != '0};
  endfunction

  // Product plus or minus the addend, as a magnitude. Without bits below the
  // window a negative difference is the complement of one less.
  function automatic step_sum_t add_step(logic [PRODUCT_W-1:0] product,
                                         logic [STEP_MAG_W-1:0] addend, logic sticky, logic negate);
    logic [STEP_W-1:0] row;
    logic [STEP_MAG_W-1:0] base;
    logic [STEP_W-1:0] total;
    row   = negate ? ~{1'b0, addend} : {1'b0, addend};
    base  = STEP_MAG_W'((STEP_W'(product) << PRODUCT_LSB) + row);
    total = (STEP_W'(product) << PRODUCT_LSB) + row + STEP_W'(negate && !sticky);
    if (!total[STEP_W-1]) return '{mag: total[STEP_MAG_W-1:0], negative: 1'b0};
    if (sticky) return '{mag: ~total[STEP_MAG_W-1:0], negative: 1'b1};
    return '{mag: ~base, negative: 1'b1};
  endfunction

  // Stage 1: products, first-step alignment, special operands
  always_ff @(posedge i_clk) begin
    if (i_load[0]) begin
      fp32_t low_a;
      fp32_t low_b;
      fp32_t high_a;
      fp32_t high_b;
      fp32_t c;
      fp_exp_t low_exp;
      fp_exp_t c_exp;
      fp_exp_t distance;
      logic low_sign;
      logic low_zero;
      logic low_infinite;
      logic negate;
      aligned_t aligned;
      special_t special;

      low_a = bf16_unpack(i_a[15:0]);
      low_b = bf16_unpack(i_b[15:0]);
      high_a = bf16_unpack(i_a[31:16]);
      high_b = bf16_unpack(i_b[31:16]);
      c = fp32_unpack(i_c);
      low_exp = fp32_exponent(low_a.exp) + fp32_exponent(low_b.exp);
      c_exp = fp32_exponent(c.exp);
      low_sign = low_a.sign ^ low_b.sign;
      low_zero = low_a.zero || low_b.zero;
      low_infinite = low_a.infinite || low_b.infinite;
      negate = c.sign ^ low_sign && !c.zero;

      distance = low_exp - c_exp + fp_exp_t'(DISTANCE_OFFSET);
      exp_1_r <= low_exp - fp_exp_t'(BELOW_PRODUCT);
      if (low_zero || (!c.zero && distance <= 0)) begin
        distance = '0;
        exp_1_r <= c_exp - fp_exp_t'(ADDEND_TOP_LSB + SIG_W - 1);
      end
      aligned = align({1'b0, c.sig}, clamp_distance(distance));

      special.nan = low_a.nan || low_b.nan || c.nan || (low_infinite && low_zero) ||
          (low_infinite && c.infinite && (c.sign ^ low_sign));
      special.infinite = low_infinite || c.infinite;
      special.zero = low_zero && c.zero;
      special.sign = low_infinite ? low_sign : c.infinite ? c.sign : low_sign & c.sign;
      low_special_1_r <= special;

      high_special_1_r <= '{
          nan:
          high_a.nan
          ||
          high_b.nan
          || (
          (high_a.infinite || high_b.infinite) && (high_a.zero || high_b.zero)
          ),
          infinite : high_a.infinite || high_b.infinite,
          zero: high_a.zero || high_b.zero,
          sign: high_a.sign ^ high_b.sign
      };

      low_product_1_r <= low_a.sig[SIG_W-1-:BF16_SIG_W] * low_b.sig[SIG_W-1-:BF16_SIG_W];
      high_product_1_r <= high_a.sig[SIG_W-1-:BF16_SIG_W] * high_b.sig[SIG_W-1-:BF16_SIG_W];
      low_sign_1_r <= low_sign;
      high_sign_1_r <= high_a.sign ^ high_b.sign;
      high_exp_1_r <= fp32_exponent(high_a.exp) + fp32_exponent(high_b.exp);
      addend_1_r <= aligned.aligned;
      sticky_1_r <= aligned.sticky;
      negate_1_r <= negate;
    end
  end

  // Stage 2: first-step sum. Only bits 12 to 27 carry a product, the rest
  // of the add is an increment of the addend.
  always_ff @(posedge i_clk) begin
    if (i_load[1]) begin
      step_sum_t sum;
      sum = add_step(low_product_1_r, addend_1_r, sticky_1_r, negate_1_r);
      mag_2_r <= sum.mag;
      sign_2_r <= low_sign_1_r ^ sum.negative;
      sticky_2_r <= sticky_1_r;
      exp_2_r <= exp_1_r;
      high_product_2_r <= high_product_1_r;
      high_sign_2_r <= high_sign_1_r;
      high_exp_2_r <= high_exp_1_r;
      low_special_2_r <= low_special_1_r;
      high_special_2_r <= high_special_1_r;
    end
  end

  // Stage 3: normalize the first step, distance of the second
  always_ff @(posedge i_clk) begin
    if (i_load[2]) begin
      fp_normalized_t normal;
      fp_exp_t top_exp;
      normal  = fp_normalize({mag_2_r, (NORM_W - STEP_MAG_W)'(0)});
      top_exp = exp_2_r + fp_exp_t'(STEP_MAG_W - 1) - fp_exp_t'(normal.shift);
      sig_3_r <= normal.bits[NORM_W-1-:SIG_W];
      guard_3_r <= normal.bits[NORM_W-1-SIG_W];
      sticky_3_r <= normal.bits[NORM_W-2-SIG_W:0] != '0 || sticky_2_r;
      sign_3_r <= sign_2_r;
      exact_zero_3_r <= mag_2_r == '0;
      exp_3_r <= top_exp;
      distance_3_r <= high_exp_2_r - exp_2_r + fp_exp_t'(DISTANCE_OFFSET - STEP_MAG_W + 1) +
          fp_exp_t'(normal.shift);
      high_product_3_r <= high_product_2_r;
      high_sign_3_r <= high_sign_2_r;
      high_exp_3_r <= high_exp_2_r;
      low_special_3_r <= low_special_2_r;
      high_special_3_r <= high_special_2_r;
    end
  end

  // Stage 4: round the first step to FP32 and align it for the second. The
  // rounded significand keeps its carry as a 25th bit, so the distance does
  // not wait for the rounding.
  always_ff @(posedge i_clk) begin
    if (i_load[3]) begin
      logic [SIG_W:0] rounded;
      fp_exp_t rounded_exp;
      special_t first;
      special_t second;
      logic distance_clamped;
      aligned_t aligned;

      rounded = {1'b0, sig_3_r} + (SIG_W + 1)'(guard_3_r && (sticky_3_r || sig_3_r[0]));
      rounded_exp = exp_3_r + fp_exp_t'(rounded[SIG_W]);

      first = low_special_3_r;
      if (!first.nan && !first.infinite && !first.zero) begin
        if (exact_zero_3_r) first = '{nan: 1'b0, infinite : 1'b0, zero: 1'b1, sign: 1'b0};
        else if (rounded_exp < fp_exp_t'(FP32_EMIN)) first.zero = 1'b1;
        else if (rounded_exp > fp_exp_t'(FP32_EMAX)) first.infinite = 1'b1;
        first.sign = exact_zero_3_r ? 1'b0 : sign_3_r;
      end
      second = high_special_3_r;

      distance_clamped = second.zero || (!first.zero && distance_3_r <= 0);
      aligned =
          align(first.zero ? '0 : rounded, distance_clamped ? '0 : clamp_distance(distance_3_r));
      exp_4_r <= distance_clamped ? exp_3_r - fp_exp_t'(ADDEND_TOP_LSB + SIG_W - 1) :
          high_exp_3_r - fp_exp_t'(BELOW_PRODUCT);
      addend_4_r <= aligned.aligned;
      sticky_4_r <= aligned.sticky;
      negate_4_r <= (first.sign ^ second.sign) && !first.zero;
      high_product_4_r <= high_product_3_r;
      high_sign_4_r <= second.sign;

      special_4_r <= 1'b1;
      if (first.nan || second.nan || (first.infinite && second.infinite &&
                                      (first.sign ^ second.sign))) begin
        special_value_4_r <= FP32_NAN;
      end else if (second.infinite) begin
        special_value_4_r <= {second.sign, FP32_INF};
      end else if (first.infinite) begin
        special_value_4_r <= {first.sign, FP32_INF};
      end else if (first.zero && second.zero) begin
        special_value_4_r <= {first.sign & second.sign, 31'h0};
      end else begin
        special_4_r <= 1'b0;
        special_value_4_r <= '0;
      end
    end
  end

  // Stage 5: second-step sum
  always_comb begin
    step_sum_t sum;
    sum = add_step(high_product_4_r, addend_4_r, sticky_4_r, negate_4_r);
    o_sum.bypass = special_4_r;
    o_sum.bypass_value = special_value_4_r;
    o_sum.sign = high_sign_4_r ^ sum.negative;
    o_sum.exp = exp_4_r - fp_exp_t'(MAG_W - STEP_MAG_W);
    o_sum.mag = {sum.mag, (MAG_W - STEP_MAG_W)'(0)};
    o_sum.sticky = sticky_4_r;
  end

`ifndef SYNTHESIS
  // Operand isolation
  property p_stage_held(load, value);
    @(posedge i_clk) !load |=> $stable(
        value
    );
  endproperty

  assert property (p_stage_held(
      i_load[0],
      {
        low_product_1_r,
        high_product_1_r,
        low_sign_1_r,
        high_sign_1_r,
        addend_1_r,
        sticky_1_r,
        negate_1_r,
        exp_1_r,
        high_exp_1_r,
        low_special_1_r,
        high_special_1_r
      }
  ));
  assert property (p_stage_held(
      i_load[1],
      {
        mag_2_r,
        sign_2_r,
        sticky_2_r,
        exp_2_r,
        high_product_2_r,
        high_sign_2_r,
        high_exp_2_r,
        low_special_2_r,
        high_special_2_r
      }
  ));
  assert property (p_stage_held(
      i_load[2],
      {
        sig_3_r,
        guard_3_r,
        sticky_3_r,
        sign_3_r,
        exact_zero_3_r,
        exp_3_r,
        distance_3_r,
        high_product_3_r,
        high_sign_3_r,
        high_exp_3_r,
        low_special_3_r,
        high_special_3_r
      }
  ));
  assert property (p_stage_held(
      i_load[3],
      {
        high_product_4_r,
        high_sign_4_r,
        addend_4_r,
        sticky_4_r,
        negate_4_r,
        exp_4_r,
        special_4_r,
        special_value_4_r
      }
  ));
`endif

endmodule
