// Conversion, minimum and maximum path of the lane FP unit
//
// vfmin, vfmax and the exact conversions to FP32 finish in stage 1. The
// narrowing conversions shift in stage 2, round in stage 3 and saturate or
// negate in stage 4. An int32 source only takes its magnitude in stage 1 and
// is rounded by the shared back end of the unit.
module fm_vfpu_convert
  import fm_vector_pkg::*;
  import fm_fp_pkg::*;
(
    input logic i_clk,

    // Loads of register sets 1 to 4
    input logic [3:0] i_load,

    input fpu_op_e        i_op,
    input logic    [31:0] i_a,
    input logic    [31:0] i_b,

    output fp_sum_t o_sum
);

  localparam int RIGHT_SHIFT_W = 5;
  localparam int MAX_SHIFT = 26;
  localparam int SHIFTED_W = SIG_W + MAX_SHIFT;
  localparam int INT_W = 32;

  // A narrow result is one of these once its operand is classified
  typedef enum logic [1:0] {
    RESULT_DONE,
    RESULT_ROUND,
    RESULT_SATURATE
  } result_e;

  typedef struct packed {
    fpu_op_e     op;
    result_e     kind;
    logic        sign;
    logic [31:0] value;
  } control_t;

  control_t control_r[4];

  // Set 1: exponent and shift of the narrowing conversions
  logic [SIG_W-1:0] sig_1_r;
  logic [RIGHT_SHIFT_W-1:0] right_shift_1_r;
  logic [2:0] left_shift_1_r;
  logic [8:0] code_base_1_r;

  // Set 2: kept bits, guard and sticky
  logic [SIG_W+7-1:0] kept_2_r;
  logic guard_2_r;
  logic sticky_2_r;
  logic [8:0] code_base_2_r;

  // Set 3: rounded magnitude
  logic [INT_W-1:0] rounded_3_r;
  logic [8:0] code_base_3_r;

  logic [31:0] result_4_r;

  function automatic logic less_than(logic [31:0] x, logic [31:0] y);
    if (x[31] != y[31]) return x[31];
    return x[31] ? (x[30:0] > y[30:0]) : (x[30:0] < y[30:0]);
  endfunction

  function automatic logic [31:0] flushed(logic zero, logic [31:0] bits);
    return zero ? {bits[31], 31'h0} : bits;
  endfunction

  // Stage 1: classify, compare, exact conversions, shift amounts
  always_ff @(posedge i_clk) begin
    if (i_load[0]) begin
      fp32_t a;
      logic b_nan;
      logic narrow_nan;
      logic narrow_zero;
      fp_exp_t exp;
      fp_exp_t min_exp;
      logic [2:0] mant_w;
      logic [31:0] a_flushed;
      logic [31:0] b_flushed;
      logic [31:0] magnitude;
      control_t control;

      a = fp32_unpack(i_a);
      b_nan = fp32_unpack(i_b).nan;
      narrow_nan = bf16_unpack(i_a[15:0]).nan;
      narrow_zero = bf16_unpack(i_a[15:0]).zero;
      exp = fp32_exponent(a.exp);
      a_flushed = flushed(a.zero, i_a);
      b_flushed = flushed(fp32_unpack(i_b).zero, i_b);
      magnitude = i_a[31] ? -i_a : i_a;
      min_exp = (i_op == FPU_F32_TO_E5M2) ? -fp_exp_t'(14) : -fp_exp_t'(6);
      mant_w = (i_op == FPU_F32_TO_E5M2) ? 3'd2 : 3'd3;

      control.op = i_op;
      control.kind = RESULT_DONE;
      control.sign = a.sign;
      control.value = '0;
      unique case (i_op)
        FPU_MIN, FPU_MAX: begin
          logic a_first;
          a_first = less_than(a_flushed, b_flushed) ^ (i_op == FPU_MAX);
          if (a.nan && b_nan) control.value = FP32_NAN;
          else if (a.nan) control.value = b_flushed;
          else if (b_nan || a_first) control.value = a_flushed;
          else control.value = b_flushed;
        end
        FPU_BF16_TO_F32: begin
          control.value = narrow_nan ? FP32_NAN : flushed(narrow_zero, {i_a[15:0], 16'h0000});
        end
        FPU_E4M3_TO_F32, FPU_E5M2_TO_F32: begin
          control.value = fp8_to_fp32(fp8_unpack(i_a[7:0], i_op == FPU_E5M2_TO_F32));
        end
        FPU_I32_TO_F32: begin
          control.sign  = i_a[31];
          control.value = magnitude;
        end
        FPU_F32_TO_BF16: begin
          control.kind = RESULT_ROUND;
          if (a.nan) begin
            control.kind  = RESULT_DONE;
            control.value = {16'h0000, BF16_NAN};
          end else if (a.infinite || a.zero) begin
            control.kind  = RESULT_DONE;
            control.value = {16'h0000, a.sign, a.infinite ? FP32_INF[30:16] : 15'h0000};
          end
        end
        FPU_F32_TO_E4M3, FPU_F32_TO_E5M2: begin
          control.kind = RESULT_ROUND;
          if (a.nan) begin
            control.kind  = RESULT_DONE;
            control.value = {24'h0, (i_op == FPU_F32_TO_E5M2) ? E5M2_NAN : E4M3_NAN};
          end else if (a.zero) begin
            control.kind  = RESULT_DONE;
            control.value = {24'h0, a.sign, 7'h00};
          end else if (a.infinite || exp > fp_exp_t'(16)) begin
            control.kind = RESULT_SATURATE;
          end
        end
        FPU_F32_TO_I32: begin
          control.kind = RESULT_ROUND;
          if (a.nan) begin
            control.kind  = RESULT_DONE;
            control.value = 32'h7FFF_FFFF;
          end else if (a.infinite || exp >= fp_exp_t'(31)) begin
            control.kind = RESULT_SATURATE;
          end else if (a.zero) begin
            control.kind = RESULT_DONE;
          end
        end
        default: ;
      endcase
      control_r[0] <= control;

      if (control.kind == RESULT_ROUND) begin
        fp_exp_t right;
        sig_1_r <= a.sig;
        left_shift_1_r <= '0;
        code_base_1_r <= '0;
        unique case (i_op)
          FPU_F32_TO_BF16: begin
            right = fp_exp_t'(SIG_W - 8);
            code_base_1_r <= 9'(a.exp) - 9'd1;
          end
          FPU_F32_TO_I32: begin
            right = fp_exp_t'(SIG_W - 1) - exp;
            if (right < 0) begin
              left_shift_1_r <= 3'(-right);
              right = '0;
            end
          end
          default: begin
            right = fp_exp_t'(SIG_W - 1) - fp_exp_t'(mant_w);
            if (exp < min_exp) right += min_exp - exp;
            code_base_1_r <= 9'((exp < min_exp ? min_exp : exp) - min_exp);
          end
        endcase
        right_shift_1_r <= (right > fp_exp_t'(MAX_SHIFT)) ? RIGHT_SHIFT_W'(MAX_SHIFT) : RIGHT_SHIFT_W'(right);
      end
    end
  end

  // Stage 2: keep the bits above the rounding point
  always_ff @(posedge i_clk) begin
    if (i_load[1]) begin
      control_r[1] <= control_r[0];
      if (control_r[0].kind == RESULT_ROUND) begin
        logic [SHIFTED_W-1:0] shifted;
        shifted = {sig_1_r, MAX_SHIFT'(0)} >> right_shift_1_r;
        kept_2_r <= (SIG_W + 7)'(shifted[SHIFTED_W-1:MAX_SHIFT]) << left_shift_1_r;
        guard_2_r <= shifted[MAX_SHIFT-1];
        sticky_2_r <= shifted[MAX_SHIFT-2:0] != '0;
        code_base_2_r <= code_base_1_r;
      end
    end
  end

  // Stage 3: round to nearest even
  always_ff @(posedge i_clk) begin
    if (i_load[2]) begin
      control_r[2] <= control_r[1];
      if (control_r[1].kind == RESULT_ROUND) begin
        rounded_3_r   <= INT_W'(kept_2_r) + INT_W'(guard_2_r && (sticky_2_r || kept_2_r[0]));
        code_base_3_r <= code_base_2_r;
      end
    end
  end

  // Stage 4: encode, saturate and sign. A narrow code counts its exponent
  // from the minimum, so a rounding carry into the next binade, and a
  // subnormal that rounds up to the smallest normal, move the exponent
  // field with the add.
  always_ff @(posedge i_clk) begin
    if (i_load[3]) begin
      control_t control;
      logic [8:0] code;
      logic [6:0] largest;
      control = control_r[2];
      control_r[3] <= control;
      largest = (control.op == FPU_F32_TO_E5M2) ? E5M2_MAX : E4M3_MAX;
      code = (control.op == FPU_F32_TO_E5M2) ? (code_base_3_r << 2) + 9'(rounded_3_r) :
          (code_base_3_r << 3) + 9'(rounded_3_r);
      result_4_r <= control.value;
      unique case (control.op)
        FPU_F32_TO_BF16: begin
          if (control.kind == RESULT_ROUND) begin
            result_4_r <= {16'h0000, control.sign, (15'(code_base_3_r) << 7) + 15'(rounded_3_r)};
          end
        end
        FPU_F32_TO_E4M3, FPU_F32_TO_E5M2: begin
          if (control.kind == RESULT_SATURATE || (control.kind == RESULT_ROUND &&
                                                   (code > 9'(largest)))) begin
            result_4_r <= {24'h0, control.sign, largest};
          end else if (control.kind == RESULT_ROUND) begin
            result_4_r <= {24'h0, control.sign, code[6:0]};
          end
        end
        FPU_F32_TO_I32: begin
          if (control.kind == RESULT_SATURATE) begin
            result_4_r <= control.sign ? 32'h8000_0000 : 32'h7FFF_FFFF;
          end else if (control.kind == RESULT_ROUND) begin
            result_4_r <= control.sign ? -rounded_3_r : rounded_3_r;
          end
        end
        default: ;
      endcase
    end
  end

  // Stage 5: an int32 magnitude goes to the shared rounding with its LSB at
  // window bit MAG_W - 32, every other result is final
  always_comb begin
    o_sum.bypass = control_r[3].op != FPU_I32_TO_F32;
    o_sum.bypass_value = result_4_r;
    o_sum.sign = control_r[3].sign;
    o_sum.exp = -fp_exp_t'(MAG_W - INT_W);
    o_sum.mag = {result_4_r, (MAG_W - INT_W)'(0)};
    o_sum.sticky = 1'b0;
  end

`ifndef SYNTHESIS
  // Operand isolation
  property p_stage_held(load, value);
    @(posedge i_clk) !load |=> $stable(
        value
    );
  endproperty

  logic [3:0][$bits(control_t)-1:0] control_held;
  for (genvar set = 0; set < 4; set++) begin : g_control_held
    assign control_held[set] = control_r[set];
    assert property (p_stage_held(i_load[set], control_held[set]));
  end

  assert property (p_stage_held(
      i_load[0], {sig_1_r, right_shift_1_r, left_shift_1_r, code_base_1_r}
  ));
  assert property (p_stage_held(i_load[1], {kept_2_r, guard_2_r, sticky_2_r, code_base_2_r}));
  assert property (p_stage_held(i_load[2], {rounded_3_r, code_base_3_r}));
  assert property (p_stage_held(i_load[3], result_4_r));
`endif

endmodule
