// Operand classes and rounding corners seen by the floating-point datapath
module fm_dv_cover_vfpu
  import fm_vector_pkg::*;
  import tb_vfpu_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_valid,
    input fpu_op_e        i_op,
    input logic    [31:0] i_a,
    input logic    [31:0] i_b,
    input logic    [31:0] i_c
);

  // Classes of every operand in its format
  logic [CLASSES-1:0] f32_seen;
  logic [CLASSES-1:0] bf16_seen;
  logic [CLASSES-1:0] e4m3_seen;
  logic [CLASSES-1:0] e5m2_seen;
  logic zero_times_infinity;

  always_comb begin
    f32_seen = '0;
    f32_seen[f32_class(i_a)] = 1'b1;
    f32_seen[f32_class(i_b)] = 1'b1;
    if (i_op == FPU_MACC) f32_seen[f32_class(i_c)] = 1'b1;
    bf16_seen = '0;
    e4m3_seen = '0;
    e5m2_seen = '0;
    for (int k = 0; k < 2; k++) begin
      bf16_seen[bf16_class(i_a[16*k+:16])] = 1'b1;
      bf16_seen[bf16_class(i_b[16*k+:16])] = 1'b1;
    end
    for (int k = 0; k < 4; k++) begin
      e4m3_seen[e4m3_class(i_a[8*k+:8])] = 1'b1;
      e4m3_seen[e4m3_class(i_b[8*k+:8])] = 1'b1;
      e5m2_seen[e5m2_class(i_a[8*k+:8])] = 1'b1;
      e5m2_seen[e5m2_class(i_b[8*k+:8])] = 1'b1;
    end
    zero_times_infinity =
        f32_class(i_a) inside {CLASS_ZERO, CLASS_SUBNORMAL} && f32_class(i_b) == CLASS_INFINITY ||
        f32_class(i_b) inside {CLASS_ZERO, CLASS_SUBNORMAL} && f32_class(i_a) == CLASS_INFINITY;
  end

  // Exact results of the FP32 operations where a double holds them
  logic finite_ab;
  logic finite_abc;
  real  sum;
  real  difference;
  real  product;
  real  fused;
  logic sum_exact;
  logic difference_exact;
  logic fused_exact;

  always_comb begin
    finite_ab = f32_class(i_a) inside {CLASS_ZERO, CLASS_SUBNORMAL, CLASS_NORMAL} &&
        f32_class(i_b) inside {CLASS_ZERO, CLASS_SUBNORMAL, CLASS_NORMAL};
    finite_abc = finite_ab && f32_class(i_c) inside {CLASS_ZERO, CLASS_SUBNORMAL, CLASS_NORMAL};
    sum_exact = exact_sum(f32_real(i_a), f32_real(i_b), sum);
    difference_exact = exact_sum(f32_real(i_a), -f32_real(i_b), difference);
    product = f32_real(i_a) * f32_real(i_b);
    fused_exact = exact_sum(product, f32_real(i_c), fused);
  end

  logic add_valid;
  logic sub_valid;
  logic mul_valid;
  logic macc_valid;

  assign add_valid  = i_valid && i_op == FPU_ADD && finite_ab;
  assign sub_valid  = i_valid && i_op == FPU_SUB && finite_ab;
  assign mul_valid  = i_valid && i_op == FPU_MUL && finite_ab;
  assign macc_valid = i_valid && i_op == FPU_MACC && finite_abc;

  // Exact FP8 dot-product sums with vd, when vd is a whole number of product units
  logic e4m3_finite;
  logic e5m2_finite;
  logic signed [DOT4_SUM_W-1:0] e4m3_total;
  logic signed [DOT4_SUM_W-1:0] e5m2_total;
  logic signed [DOT4_SUM_W-1:0] e4m3_addend;
  logic signed [DOT4_SUM_W-1:0] e5m2_addend;
  logic e4m3_addend_exact;
  logic e5m2_addend_exact;
  logic dot4_any_nonzero;
  logic dot4_zero_products;
  logic dot4_negative_zeros;
  logic dot4_one_positive_zero;
  logic [3:0] dot4_positive_zero_products;

  always_comb begin
    e4m3_finite = e4m3_seen[CLASS_NAN] == 1'b0 &&
        f32_class(i_c) inside {CLASS_ZERO, CLASS_SUBNORMAL, CLASS_NORMAL};
    e5m2_finite = e5m2_seen[CLASS_NAN] == 1'b0 && e5m2_seen[CLASS_INFINITY] == 1'b0 &&
        f32_class(i_c) inside {CLASS_ZERO, CLASS_SUBNORMAL, CLASS_NORMAL};
    e4m3_addend_exact = f32_units(i_c, E4M3_PRODUCT_UNIT, e4m3_addend);
    e5m2_addend_exact = f32_units(i_c, E5M2_PRODUCT_UNIT, e5m2_addend);
    e4m3_total = dot4_sum(i_a, i_b, 1'b0) + e4m3_addend;
    e5m2_total = dot4_sum(i_a, i_b, 1'b1) + e5m2_addend;
    dot4_any_nonzero = f32_class(i_c) == CLASS_NORMAL;
    dot4_zero_products = 1'b1;
    dot4_positive_zero_products = '0;
    for (int k = 0; k < 4; k++) begin
      logic zero_product;
      zero_product = i_a[8*k+:7] == '0 && i_b[8*k+:7] < 7'h78 ||
          i_b[8*k+:7] == '0 && i_a[8*k+:7] < 7'h78;
      if (i_a[8*k+:7] != '0 && i_b[8*k+:7] != '0) dot4_any_nonzero = 1'b1;
      if (!zero_product) dot4_zero_products = 1'b0;
      dot4_positive_zero_products[k] = zero_product && i_a[8*k+7] == i_b[8*k+7];
    end
    dot4_negative_zeros = dot4_zero_products && dot4_positive_zero_products == '0 &&
        i_c == 32'h8000_0000;
    dot4_one_positive_zero = dot4_zero_products && $onehot(dot4_positive_zero_products) &&
        i_c == 32'h8000_0000;
  end

  logic e4m3_valid;
  logic e5m2_valid;
  logic dot2_valid;

  assign e4m3_valid = i_valid && i_op == FPU_DOT4_E4M3;
  assign e5m2_valid = i_valid && i_op == FPU_DOT4_E5M2;
  assign dot2_valid = i_valid && i_op == FPU_DOT2;

  // First step of vfdot2 rounds when its exact result is a BF16 product plus vd
  // that FP32 does not hold
  real  dot2_step;
  logic dot2_step_exact;
  logic dot2_first_rounds;

  always_comb begin
    dot2_step_exact = exact_sum(f32_real({i_a[15:0], 16'h0000}) * f32_real({i_b[15:0], 16'h0000}),
                                f32_real(i_c), dot2_step);
    dot2_first_rounds = !(bf16_class(i_a[15:0]) inside {CLASS_INFINITY, CLASS_NAN}) &&
        !(bf16_class(i_b[15:0]) inside {CLASS_INFINITY, CLASS_NAN}) &&
        !(f32_class(i_c) inside {CLASS_INFINITY, CLASS_NAN}) &&
        (!dot2_step_exact || ($realtobits(dot2_step) & 64'h1FFF_FFFF) != 0);
  end

  // Conversion sources
  logic cvt_valid;
  real  source;
  logic source_finite;

  assign cvt_valid = i_valid && i_op inside {FPU_F32_TO_BF16, FPU_F32_TO_E4M3, FPU_F32_TO_E5M2,
                                             FPU_F32_TO_I32};
  assign source = f32_real(i_a);
  assign source_finite = f32_class(i_a) inside {CLASS_ZERO, CLASS_SUBNORMAL, CLASS_NORMAL};

  logic to_e4m3;
  logic to_e5m2;
  logic to_i32;
  logic to_bf16;

  assign to_e4m3 = cvt_valid && i_op == FPU_F32_TO_E4M3;
  assign to_e5m2 = cvt_valid && i_op == FPU_F32_TO_E5M2;
  assign to_i32  = cvt_valid && i_op == FPU_F32_TO_I32;
  assign to_bf16 = cvt_valid && i_op == FPU_F32_TO_BF16;

  logic i32_tie;
  logic i32_from_tie;

  // A fraction of exactly one half, and an integer whose dropped bits are one half
  always_comb begin
    int exponent;
    logic [23:0] significand;
    logic [23:0] below_point;
    exponent = int'(i_a[30:23]) - 127;
    significand = {1'b1, i_a[22:0]};
    below_point = '0;
    if (exponent >= -1 && exponent <= 22)
      below_point = significand & ((24'd1 << (23 - exponent)) - 1);
    i32_tie = f32_class(i_a) == CLASS_NORMAL && exponent >= -1 && exponent <= 22 &&
        below_point == 24'd1 << (22 - exponent);
    i32_from_tie = f32_tie(real'($signed(i_a)));
  end

  logic valid_r;
  logic gap_r;

  always_ff @(posedge i_clk) begin
    valid_r <= i_valid;
    gap_r   <= valid_r && !i_valid;
  end

  // Stream shapes
  vfpu_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && valid_r);
  vfpu_one_cycle_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && gap_r);

  // FP32 operand classes per operation
  vfpu_add_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_ADD && f32_seen[CLASS_ZERO]);
  vfpu_add_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_ADD && f32_seen[CLASS_SUBNORMAL]);
  vfpu_add_infinity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_ADD && f32_seen[CLASS_INFINITY]);
  vfpu_add_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_ADD && f32_seen[CLASS_NAN]);
  vfpu_sub_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_SUB && f32_seen[CLASS_ZERO]);
  vfpu_sub_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_SUB && f32_seen[CLASS_SUBNORMAL]);
  vfpu_sub_infinity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_SUB && f32_seen[CLASS_INFINITY]);
  vfpu_sub_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_SUB && f32_seen[CLASS_NAN]);
  vfpu_mul_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MUL && f32_seen[CLASS_ZERO]);
  vfpu_mul_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MUL && f32_seen[CLASS_SUBNORMAL]);
  vfpu_mul_infinity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MUL && f32_seen[CLASS_INFINITY]);
  vfpu_mul_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MUL && f32_seen[CLASS_NAN]);
  vfpu_min_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MIN && f32_seen[CLASS_ZERO]);
  vfpu_min_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MIN && f32_seen[CLASS_SUBNORMAL]);
  vfpu_min_infinity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MIN && f32_seen[CLASS_INFINITY]);
  vfpu_min_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MIN && f32_seen[CLASS_NAN]);
  vfpu_max_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MAX && f32_seen[CLASS_ZERO]);
  vfpu_max_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MAX && f32_seen[CLASS_SUBNORMAL]);
  vfpu_max_infinity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MAX && f32_seen[CLASS_INFINITY]);
  vfpu_max_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MAX && f32_seen[CLASS_NAN]);
  vfpu_min_two_nans :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_op == FPU_MIN && f32_class(
      i_a
  ) == CLASS_NAN && f32_class(
      i_b
  ) == CLASS_NAN);
  vfpu_max_opposite_zeros :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_op == FPU_MAX && f32_class(
      i_a
  ) == CLASS_ZERO && f32_class(
      i_b
  ) == CLASS_ZERO && i_a[31] != i_b[31]);
  vfpu_macc_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MACC && f32_seen[CLASS_ZERO]);
  vfpu_macc_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MACC && f32_seen[CLASS_SUBNORMAL]);
  vfpu_macc_infinity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MACC && f32_seen[CLASS_INFINITY]);
  vfpu_macc_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MACC && f32_seen[CLASS_NAN]);
  vfpu_macc_zero_times_infinity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_MACC && zero_times_infinity);

  // BF16 and FP8 operand classes
  vfpu_dot2_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dot2_valid && bf16_seen[CLASS_ZERO]);
  vfpu_dot2_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dot2_valid && bf16_seen[CLASS_SUBNORMAL]);
  vfpu_dot2_infinity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dot2_valid && bf16_seen[CLASS_INFINITY]);
  vfpu_dot2_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dot2_valid && bf16_seen[CLASS_NAN]);
  vfpu_dot2_first_step_rounds :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dot2_valid && dot2_first_rounds);
  vfpu_dot4_e4m3_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) e4m3_valid && e4m3_seen[CLASS_ZERO]);
  vfpu_dot4_e4m3_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) e4m3_valid && e4m3_seen[CLASS_SUBNORMAL]);
  vfpu_dot4_e4m3_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) e4m3_valid && e4m3_seen[CLASS_NAN]);
  vfpu_dot4_e5m2_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) e5m2_valid && e5m2_seen[CLASS_ZERO]);
  vfpu_dot4_e5m2_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) e5m2_valid && e5m2_seen[CLASS_SUBNORMAL]);
  vfpu_dot4_e5m2_infinity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) e5m2_valid && e5m2_seen[CLASS_INFINITY]);
  vfpu_dot4_e5m2_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) e5m2_valid && e5m2_seen[CLASS_NAN]);
  vfpu_dot4_e5m2_largest_sum :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      e5m2_valid && (i_a & 32'h7F7F_7F7F) == 32'h7B7B_7B7B && (i_b & 32'h7F7F_7F7F) == 32'h7B7B_7B7B);
  vfpu_dot4_all_negative_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (e4m3_valid || e5m2_valid) && dot4_negative_zeros);
  vfpu_dot4_one_positive_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (e4m3_valid || e5m2_valid) && dot4_one_positive_zero);

  // Ties of the exact result
  vfpu_add_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) add_valid && sum_exact && f32_tie(sum));
  vfpu_sub_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sub_valid && difference_exact && f32_tie(
      difference
  ));
  vfpu_mul_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mul_valid && f32_tie(product));
  vfpu_macc_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) macc_valid && fused_exact && f32_tie(
      fused
  ));

  // Tininess after rounding and overflow
  vfpu_mul_rounds_up_to_smallest_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mul_valid && abs_real(
      product
  ) >= F32_ROUNDS_TO_SMALLEST_NORMAL && abs_real(
      product
  ) < F32_SMALLEST_NORMAL);
  vfpu_mul_flushed_below_smallest_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mul_valid && product != 0.0 && abs_real(
      product
  ) < F32_ROUNDS_TO_SMALLEST_NORMAL);
  vfpu_macc_flushed_below_smallest_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      macc_valid && fused_exact && fused != 0.0 && abs_real(
      fused
  ) < F32_ROUNDS_TO_SMALLEST_NORMAL);
  vfpu_add_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) add_valid && abs_real(
      sum
  ) >= F32_ROUNDS_TO_INFINITY);
  vfpu_mul_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mul_valid && abs_real(
      product
  ) >= F32_ROUNDS_TO_INFINITY);

  // Exact cancellation of nonzero terms
  vfpu_add_cancel_to_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) add_valid && f32_class(
      i_a
  ) == CLASS_NORMAL && sum_exact && sum == 0.0);
  vfpu_sub_cancel_to_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sub_valid && f32_class(
      i_a
  ) == CLASS_NORMAL && difference_exact && difference == 0.0);
  vfpu_macc_cancel_to_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) macc_valid && f32_class(
      i_c
  ) == CLASS_NORMAL && fused_exact && fused == 0.0);
  vfpu_dot4_e4m3_cancel_to_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      e4m3_valid && e4m3_finite && e4m3_addend_exact && dot4_any_nonzero && e4m3_total == 0);
  vfpu_dot4_e5m2_cancel_to_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      e5m2_valid && e5m2_finite && e5m2_addend_exact && dot4_any_nonzero && e5m2_total == 0);

  // Conversions
  vfpu_f32_to_bf16_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) to_bf16 && f32_class(
      i_a
  ) == CLASS_NORMAL && i_a[15:0] == 16'h8000);
  vfpu_f32_to_bf16_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      to_bf16 && i_a[30:0] > 31'h7F7F_7FFF && f32_class(
      i_a
  ) == CLASS_NORMAL);
  vfpu_f32_to_e4m3_saturates :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) to_e4m3 && source_finite && abs_real(
      source
  ) > E4M3_SATURATES_ABOVE);
  vfpu_f32_to_e4m3_infinity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) to_e4m3 && f32_class(
      i_a
  ) == CLASS_INFINITY);
  vfpu_f32_to_e4m3_largest_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) to_e4m3 && source_finite && abs_real(
      source
  ) == E4M3_SATURATES_ABOVE);
  vfpu_f32_to_e4m3_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) to_e4m3 && f32_class(
      i_a
  ) == CLASS_NORMAL && abs_real(
      source
  ) < E4M3_SMALLEST_NORMAL);
  vfpu_f32_to_e4m3_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) to_e4m3 && f32_class(i_a) == CLASS_NAN);
  vfpu_f32_to_e5m2_saturates :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) to_e5m2 && source_finite && abs_real(
      source
  ) >= E5M2_SATURATES_FROM);
  vfpu_f32_to_e5m2_infinity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) to_e5m2 && f32_class(
      i_a
  ) == CLASS_INFINITY);
  vfpu_f32_to_e5m2_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) to_e5m2 && f32_class(
      i_a
  ) == CLASS_NORMAL && abs_real(
      source
  ) < E5M2_SMALLEST_NORMAL);
  vfpu_f32_to_e5m2_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) to_e5m2 && f32_class(i_a) == CLASS_NAN);
  vfpu_f32_to_i32_saturates_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      to_i32 && !i_a[31] && i_a[30:0] >= 31'h4F00_0000 && i_a[30:0] <= 31'h7F80_0000);
  vfpu_f32_to_i32_saturates_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      to_i32 && i_a[31] && i_a[30:0] > 31'h4F00_0000 && i_a[30:0] <= 31'h7F80_0000);
  vfpu_f32_to_i32_most_negative :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) to_i32 && i_a == 32'hCF00_0000);
  vfpu_f32_to_i32_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) to_i32 && f32_class(i_a) == CLASS_NAN);
  vfpu_f32_to_i32_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) to_i32 && i32_tie);
  vfpu_i32_to_f32_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_I32_TO_F32 && i32_from_tie);
  vfpu_bf16_to_f32_upper_bits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_BF16_TO_F32 && i_a[31:16] != '0);
  vfpu_e4m3_to_f32_upper_bits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_E4M3_TO_F32 && i_a[31:8] != '0);
  vfpu_e5m2_to_f32_upper_bits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == FPU_E5M2_TO_F32 && i_a[31:8] != '0);

endmodule
