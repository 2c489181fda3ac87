// Floating-point front end of the non-linear unit, NLU stage 1
//
// We unpack the FP32 operands and bring them to the fixed-point operands of
// the shared table and multiplier steps: the rounded difference x - max for the
// exponential, the table bits and the upper significand for the reciprocal and
// inverse square root, and the Q2.13 input and segment for GELU. Every special
// result is decided here and travels to stage 8 as a BF16 code.
module fm_nlu_fp_front
  import fm_pkg::*;
  import fm_nlu_tables_pkg::*;
(
    input nlu_op_e        i_op,
    input logic    [31:0] i_operand,
    input logic    [31:0] i_scalar,

    output logic signed [26:0] o_exp_sum,
    output logic signed [ 5:0] o_exp_shift,
    output logic        [31:0] o_table_source,
    output logic               o_table_parity,
    output logic        [15:0] o_element,
    output logic        [ 2:0] o_gelu_segment,
    output logic               o_gelu_negate,
    output logic signed [ 9:0] o_scale,
    output logic               o_special,
    output logic        [15:0] o_special_code
);

  localparam logic [7:0] EXP_WINDOW_FLOOR = 8'd134;
  localparam logic [7:0] EXP_Q78_EXPONENT = 8'd142;
  localparam int EXP_LEFT_LIMIT = 16;
  localparam logic [7:0] GELU_SATURATE_EXPONENT = 8'd129;
  localparam logic [7:0] GELU_POINT_EXPONENT = 8'd137;
  localparam logic signed [15:0] GELU_LINE4_LAST_NEGATIVE = 16'sd137;
  localparam logic [15:0] BF16_NAN = 16'h7FC0;
  localparam logic [14:0] BF16_INFINITY = 15'h7F80;

  typedef struct packed {
    logic        sign;
    logic [7:0]  exponent;
    logic [22:0] fraction;
    logic [23:0] significand;
    logic        zero;
    logic        infinity;
    logic        nan;
  } unpacked_t;

  function automatic unpacked_t unpack(logic [31:0] value);
    unpack.sign = value[31];
    unpack.exponent = value[30:23];
    unpack.fraction = value[22:0];
    unpack.zero = (value[30:23] == '0);
    unpack.significand = unpack.zero ? '0 : {1'b1, value[22:0]};
    unpack.infinity = (value[30:23] == '1) && (value[22:0] == '0);
    unpack.nan = (value[30:23] == '1) && (value[22:0] != '0);
  endfunction

  function automatic logic [15:0] signed_code(logic sign, logic [14:0] magnitude);
    return {sign, magnitude};
  endfunction

  unpacked_t operand;
  unpacked_t scalar;

  assign operand = unpack(i_operand);
  assign scalar  = unpack(i_scalar);

  // Exponential: x - max aligned to W, rounded to Q7.8 in stage 2
  logic [7:0] exp_window;
  logic [7:0] exp_operand_shift;
  logic [7:0] exp_scalar_shift;
  logic [23:0] exp_operand_aligned;
  logic [23:0] exp_scalar_aligned;
  logic signed [26:0] exp_operand_term;
  logic signed [26:0] exp_scalar_term;
  logic signed [26:0] exp_round;

  always_comb begin
    exp_window = EXP_WINDOW_FLOOR;
    if (operand.exponent > exp_window) exp_window = operand.exponent;
    if (scalar.exponent > exp_window) exp_window = scalar.exponent;
  end

  assign exp_operand_shift = exp_window - operand.exponent;
  assign exp_scalar_shift = exp_window - scalar.exponent;
  assign exp_operand_aligned = (exp_operand_shift >= 8'd24) ? '0 :
                               operand.significand >> exp_operand_shift;
  assign exp_scalar_aligned = (exp_scalar_shift >= 8'd24) ? '0 :
                              scalar.significand >> exp_scalar_shift;

  // The negations become inversions and carry-ins of one multi-operand sum
  assign exp_operand_term = operand.sign ? ~27'(exp_operand_aligned) : 27'(exp_operand_aligned);
  assign exp_scalar_term = scalar.sign ? 27'(exp_scalar_aligned) : ~27'(exp_scalar_aligned);

  always_comb begin
    exp_round = '0;
    if (exp_window < EXP_Q78_EXPONENT) begin
      exp_round = 27'sd1 <<< (EXP_Q78_EXPONENT - 8'd1 - exp_window);
    end
  end

  assign o_exp_sum = exp_operand_term + exp_scalar_term + exp_round +
                     27'(operand.sign) + 27'(!scalar.sign);

  always_comb begin
    if (exp_window < EXP_Q78_EXPONENT) begin
      o_exp_shift = 6'(exp_window) - 6'(EXP_Q78_EXPONENT);
    end else if (exp_window - EXP_Q78_EXPONENT > 8'(EXP_LEFT_LIMIT)) begin
      o_exp_shift = 6'(EXP_LEFT_LIMIT);
    end else begin
      o_exp_shift = 6'(exp_window - EXP_Q78_EXPONENT);
    end
  end

  // Table operand: the sum or variance, or the vfrsqrt element
  logic [22:0] table_fraction;
  logic table_exponent_odd;

  assign table_fraction = (i_op == NLU_FRSQRT) ? operand.fraction : scalar.fraction;
  assign table_exponent_odd = (i_op == NLU_FRSQRT) ? operand.exponent[0] : scalar.exponent[0];
  assign o_table_source = {1'b1, table_fraction, 8'd0};
  assign o_table_parity = ~table_exponent_odd;

  // GELU input in Q2.13, rounded toward minus infinity
  logic [7:0] gelu_shift;
  logic [15:0] gelu_truncated;
  logic gelu_sticky;
  logic signed [15:0] gelu_point;
  logic [2:0] gelu_segment;

  assign gelu_shift = GELU_POINT_EXPONENT - operand.exponent;
  assign gelu_truncated = (gelu_shift >= 8'd24) ? '0 : 16'(operand.significand >> gelu_shift);
  assign gelu_sticky = (gelu_shift >= 8'd24) ? (operand.significand != '0) :
                       ((operand.significand & ~('1 << gelu_shift)) != '0);

  always_comb begin
    if (operand.exponent >= GELU_SATURATE_EXPONENT) begin
      gelu_point = operand.sign ? 16'sh8000 : 16'sh7FFF;
    end else if (operand.sign) begin
      gelu_point = ~gelu_truncated + 16'(!gelu_sticky);
    end else begin
      gelu_point = gelu_truncated;
    end
  end

  always_comb begin
    gelu_segment = '0;
    for (int index = 0; index < NLU_GELU_SEGMENTS - 1; index++) begin
      if (gelu_point >= (NLU_GELU_BREAK[index] <<< 1)) gelu_segment = 3'(index + 1);
    end
  end

  assign o_gelu_segment = gelu_segment;
  assign o_gelu_negate = (gelu_segment <= 3'd3) ||
                         (gelu_segment == 3'd4 && gelu_point <= GELU_LINE4_LAST_NEGATIVE);

  // Element: upper significand, or the GELU input
  assign o_element = (i_op == NLU_FGELU) ? gelu_point : operand.significand[23:8];

  // Scale of the result, and the special results
  logic signed [9:0] operand_exponent;
  logic signed [9:0] scalar_exponent;
  logic signed [9:0] operand_half;
  logic signed [9:0] scalar_half;
  logic product_sign;
  logic gelu_round_up;
  logic [15:0] gelu_rounded;

  assign operand_exponent = 10'(operand.exponent);
  assign scalar_exponent = 10'(scalar.exponent);
  assign operand_half = (operand_exponent - 10'sd127) >>> 1;
  assign scalar_half = (scalar_exponent - 10'sd127) >>> 1;
  assign product_sign = operand.sign ^ scalar.sign;
  assign gelu_round_up = i_operand[15] && (i_operand[14:0] != '0 || i_operand[16]);
  assign gelu_rounded = i_operand[31:16] + 16'(gelu_round_up);

  always_comb begin
    o_scale = '0;
    o_special = 1'b0;
    o_special_code = '0;
    unique case (i_op)
      NLU_FEXP: begin
        if (operand.nan || scalar.nan ||
            (operand.infinity && scalar.infinity && operand.sign == scalar.sign)) begin
          o_special = 1'b1;
          o_special_code = BF16_NAN;
        end else if ((operand.infinity && !operand.sign) || (scalar.infinity && scalar.sign)) begin
          o_special = 1'b1;
          o_special_code = signed_code(1'b0, BF16_INFINITY);
        end else if (operand.infinity || scalar.infinity) begin
          o_special = 1'b1;
        end
      end
      NLU_FRECMUL: begin
        o_scale = operand_exponent - scalar_exponent - 10'sd31;
        if (operand.nan || scalar.nan || (operand.zero && scalar.zero) ||
            (operand.infinity && scalar.infinity)) begin
          o_special = 1'b1;
          o_special_code = BF16_NAN;
        end else if (scalar.zero || operand.infinity) begin
          o_special = 1'b1;
          o_special_code = signed_code(product_sign, BF16_INFINITY);
        end else if (scalar.infinity || operand.zero) begin
          o_special = 1'b1;
          o_special_code = signed_code(product_sign, '0);
        end
      end
      NLU_FRSQRT: begin
        o_scale = -10'sd16 - operand_half;
        if (operand.nan || (operand.sign && !operand.zero)) begin
          o_special = 1'b1;
          o_special_code = BF16_NAN;
        end else if (operand.zero) begin
          o_special = 1'b1;
          o_special_code = signed_code(operand.sign, BF16_INFINITY);
        end else if (operand.infinity) begin
          o_special = 1'b1;
        end
      end
      NLU_FRSQRTMUL: begin
        o_scale = operand_exponent - 10'sd158 - scalar_half;
        if (operand.nan || scalar.nan || (scalar.sign && !scalar.zero) ||
            (operand.zero && scalar.zero) || (operand.infinity && scalar.infinity)) begin
          o_special = 1'b1;
          o_special_code = BF16_NAN;
        end else if (scalar.zero || operand.infinity) begin
          o_special = 1'b1;
          o_special_code = signed_code(product_sign, BF16_INFINITY);
        end else if (scalar.infinity || operand.zero) begin
          o_special = 1'b1;
          o_special_code = signed_code(product_sign, '0);
        end
      end
      NLU_FGELU: begin
        o_scale = -10'sd27;
        if (operand.nan) begin
          o_special = 1'b1;
          o_special_code = BF16_NAN;
        end else if (gelu_segment == 3'd0) begin
          o_special = 1'b1;
        end else if (gelu_segment == 3'(NLU_GELU_SEGMENTS - 1)) begin
          // x itself, rounded to BF16; a carry out of the fraction reaches +inf
          o_special = 1'b1;
          o_special_code = gelu_rounded;
        end
      end
      default: ;
    endcase
  end

endmodule
