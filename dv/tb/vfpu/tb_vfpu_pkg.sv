// Operand classes and exact arithmetic for the floating-point benches and their covers
package tb_vfpu_pkg;

  typedef enum int {
    CLASS_ZERO,
    CLASS_SUBNORMAL,
    CLASS_NORMAL,
    CLASS_INFINITY,
    CLASS_NAN
  } fp_class_e;

  localparam int CLASSES = 5;

  // Fixed-point sums of four FP8 products, in units of the smallest product
  localparam int DOT4_SUM_W = 72;
  localparam int E4M3_PRODUCT_UNIT = -18;
  localparam int E5M2_PRODUCT_UNIT = -32;

  // Rounding limits of the largest finite FP8 values, and the smallest normals
  localparam real E4M3_SATURATES_ABOVE = 464.0;
  localparam real E5M2_SATURATES_FROM = 61440.0;
  localparam real E4M3_SMALLEST_NORMAL = 2.0 ** -6;
  localparam real E5M2_SMALLEST_NORMAL = 2.0 ** -14;

  // FP32 rounding limits under the numeric rules
  localparam real F32_SMALLEST_NORMAL = 2.0 ** -126;
  localparam real F32_ROUNDS_TO_SMALLEST_NORMAL = 2.0 ** -126 - 2.0 ** -151;
  localparam real F32_ROUNDS_TO_INFINITY = 2.0 ** 128 - 2.0 ** 103;

  function automatic fp_class_e f32_class(logic [31:0] value);
    if (value[30:23] == 8'hFF) return value[22:0] == '0 ? CLASS_INFINITY : CLASS_NAN;
    if (value[30:23] == 8'h00) return value[22:0] == '0 ? CLASS_ZERO : CLASS_SUBNORMAL;
    return CLASS_NORMAL;
  endfunction

  function automatic fp_class_e bf16_class(logic [15:0] value);
    return f32_class({value, 16'h0000});
  endfunction

  function automatic fp_class_e e4m3_class(logic [7:0] value);
    if (value[6:0] == 7'h7F) return CLASS_NAN;
    if (value[6:3] == 4'h0) return value[2:0] == '0 ? CLASS_ZERO : CLASS_SUBNORMAL;
    return CLASS_NORMAL;
  endfunction

  function automatic fp_class_e e5m2_class(logic [7:0] value);
    if (value[6:2] == 5'h1F) return value[1:0] == '0 ? CLASS_INFINITY : CLASS_NAN;
    if (value[6:2] == 5'h00) return value[1:0] == '0 ? CLASS_ZERO : CLASS_SUBNORMAL;
    return CLASS_NORMAL;
  endfunction

  // Value of a finite FP32 code, subnormals read as zero of their sign
  function automatic real f32_real(logic [31:0] value);
    logic [10:0] exponent;
    if (value[30:23] == 8'h00) return value[31] ? -0.0 : 0.0;
    exponent = 11'(value[30:23]) + 11'd896;
    return $bitstoreal({value[31], exponent, value[22:0], 29'd0});
  endfunction

  // FP32 code of a real that FP32 holds exactly as a normal number
  function automatic logic [31:0] real_f32(real value);
    logic [63:0] bits;
    bits = $realtobits(value);
    if (bits[62:0] == '0) return {bits[63], 31'd0};
    return {bits[63], 8'(bits[62:52] - 11'd896), bits[51:29]};
  endfunction

  function automatic real power_of_two(int exponent);
    return $bitstoreal({1'b0, 11'(1023 + exponent), 52'd0});
  endfunction

  function automatic real e4m3_real(logic [7:0] value);
    real magnitude;
    if (value[6:3] == 4'h0) magnitude = real'(value[2:0]) * 2.0 ** -9;
    else magnitude = real'(8 + value[2:0]) * power_of_two(int'(value[6:3]) - 10);
    return value[7] ? -magnitude : magnitude;
  endfunction

  function automatic real e5m2_real(logic [7:0] value);
    real magnitude;
    if (value[6:2] == 5'h00) magnitude = real'(value[1:0]) * 2.0 ** -16;
    else magnitude = real'(4 + value[1:0]) * power_of_two(int'(value[6:2]) - 17);
    return value[7] ? -magnitude : magnitude;
  endfunction

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Sum of two doubles when the double holds it exactly (two-sum error of zero)
  function automatic bit exact_sum(real x, real y, output real sum);
    real y_part;
    real x_part;
    sum = x + y;
    y_part = sum - x;
    x_part = sum - y_part;
    return (x - x_part) + (y - y_part) == 0.0;
  endfunction

  // An exact nonzero value lies halfway between two 24-bit significands
  function automatic bit f32_tie(real value);
    logic [63:0] bits;
    bits = $realtobits(value);
    return value != 0.0 && bits[28:0] == 29'h1000_0000;
  endfunction

  // FP8 code as a signed multiple of its format's smallest subnormal
  function automatic logic signed [DOT4_SUM_W-1:0] fp8_units(logic [7:0] value, bit e5m2);
    logic signed [DOT4_SUM_W-1:0] magnitude;
    if (e5m2) begin
      if (value[6:2] == 5'h00) magnitude = DOT4_SUM_W'(value[1:0]);
      else magnitude = DOT4_SUM_W'(3'd4 + 3'(value[1:0])) <<< (int'(value[6:2]) - 1);
    end else begin
      if (value[6:3] == 4'h0) magnitude = DOT4_SUM_W'(value[2:0]);
      else magnitude = DOT4_SUM_W'(4'd8 + 4'(value[2:0])) <<< (int'(value[6:3]) - 1);
    end
    return value[7] ? -magnitude : magnitude;
  endfunction

  // Exact sum of the four byte products of a and b, in product units
  function automatic logic signed [DOT4_SUM_W-1:0] dot4_sum(logic [31:0] a, logic [31:0] b,
                                                            bit e5m2);
    logic signed [DOT4_SUM_W-1:0] sum;
    sum = '0;
    for (int k = 0; k < 4; k++) sum += fp8_units(a[8*k+:8], e5m2) * fp8_units(b[8*k+:8], e5m2);
    return sum;
  endfunction

  // A finite FP32 value in product units, when it is a whole number of them
  function automatic bit f32_units(logic [31:0] value, int unit,
                                   output logic signed [DOT4_SUM_W-1:0] scaled);
    logic signed [DOT4_SUM_W-1:0] significand;
    int shift;
    scaled = '0;
    if (value[30:23] == 8'h00) return 1'b1;
    significand = DOT4_SUM_W'({1'b1, value[22:0]});
    shift = int'(value[30:23]) - 150 - unit;
    if (shift >= DOT4_SUM_W - 25) return 1'b0;
    if (shift >= 0) begin
      scaled = significand <<< shift;
    end else begin
      if (shift <= -24) return 1'b0;
      if ((significand & ((DOT4_SUM_W'(1) <<< -shift) - 1)) != 0) return 1'b0;
      scaled = significand >>> -shift;
    end
    if (value[31]) scaled = -scaled;
    return 1'b1;
  endfunction

endpackage
