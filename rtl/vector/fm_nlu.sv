// Division-free non-linear unit, one element per cycle
//
// Every operation runs through the same eight stages, so results leave in
// issue order. Stages 1 to 4 reduce the exponent argument (vexp) or normalize
// the divisor or variance by its leading one (the other table operations),
// stage 5 reads the reciprocal or inverse square root table, stage 6
// interpolates, stage 7 holds the shared product multiplier and stage 8
// rounds and saturates. GELU only picks its segment early and uses the stage 7
// multiplier for slope * x + intercept. The floating-point operations enter
// through an FP32 front end in stage 1, share every later step, and leave
// through a BF16 rounding back end in stage 8.
module fm_nlu
  import fm_pkg::*;
  import fm_nlu_tables_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_valid,
    input nlu_op_e             i_op,
    input logic    [     31:0] i_operand,
    input logic    [     31:0] i_scalar,
    input logic    [TAG_W-1:0] i_tag,

    // Result NLU_LATENCY cycles after the operand
    output logic             o_valid,
    output logic [     31:0] o_result,
    output logic [TAG_W-1:0] o_tag
);

  localparam int STAGES = NLU_LATENCY;
  localparam int K_W = 10;
  localparam int PRODUCT_W = 35;
  localparam int SHIFT_W = 6;
  localparam logic [20:0] PADE_TWELVE = 21'd786432;
  localparam int GELU_SHIFT = 14;
  localparam int RSQRTMUL_SHIFT = 5;

  localparam int FP_SCALE_W = 10;
  localparam logic signed [FP_SCALE_W-1:0] FEXP_EXPONENT_BASE = 10'sd97;
  localparam logic signed [FP_SCALE_W-1:0] FGELU_EXPONENT_BASE = 10'sd100;
  localparam logic signed [FP_SCALE_W-1:0] FP_BIAS = 10'sd127;

  typedef enum logic [1:0] {
    CLAMP_UNSIGNED,
    CLAMP_SIGNED,
    CLAMP_NONE,
    CLAMP_BF16
  } clamp_e;

  // Stage control
  logic [STAGES:1] valid_r;
  nlu_op_e op_r[STAGES:1];
  logic [TAG_W-1:0] tag_r[STAGES:1];

  // Exponent argument (vexp), and x - max before its Q7.8 rounding shift (vfexp)
  logic [15:0] exp_diff_r;
  logic signed [26:0] fexp_sum_r;
  logic signed [5:0] fexp_shift_r;
  logic [25:0] exp_scaled_r;
  // y[5:0] never reaches u
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [31:0] exp_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] exp_frac_r;
  logic signed [K_W-1:0] exp_k3_r;
  logic [15:0] exp_square_r;
  logic [20:0] exp_numerator_base_r;
  logic [20:0] exp_denominator_base_r;
  logic [18:0] exp_six_frac;
  logic signed [K_W-1:0] exp_k4_r;

  // Leading-one normalization (vrecmul, vrsqrt, vrsqrtmul)
  logic [31:0] norm_source_r;
  logic [4:0] norm_lead1_r;
  logic norm_zero1_r;
  logic [21:0] norm_mantissa_r[4:2];
  logic [4:0] norm_lead_r[4:2];
  logic norm_zero_r[4:2];

  // Element operand and GELU segment
  logic [15:0] element_r[4:1];
  logic [2:0] gelu_segment_r[5:1];

  // Table read, interpolation and product
  logic [5:0] table_index;
  logic [15:0] table_position;
  logic [15:0] table_value_r;
  logic [15:0] table_slope_r;
  logic [15:0] table_position_r;
  logic [15:0] factor_r[6:5];
  logic signed [K_W-1:0] scale_k_r[6:5];
  logic [4:0] scale_lead_r[6:5];
  logic scale_zero_r[6:5];

  // Floating-point scale, sign and special result
  logic signed [FP_SCALE_W-1:0] fp_scale_r[6:1];
  logic fp_sign_r[6:1];
  logic fp_special_r[6:1];
  logic [15:0] fp_special_code_r[6:1];

  logic [15:0] mantissa_r;
  logic signed [31:0] addend_r;

  logic signed [PRODUCT_W-1:0] product_r;
  logic [SHIFT_W-1:0] shift_r;
  clamp_e clamp_r;
  logic special_r;
  logic [31:0] special_value_r;
  logic signed [FP_SCALE_W-1:0] fp_exponent_r;
  logic fp_result_sign_r;

  logic [31:0] result_r;

  // Per-stage use of each datapath group, for operand isolation
  function automatic logic is_float(nlu_op_e op);
    return op inside {NLU_FEXP, NLU_FRECMUL, NLU_FRSQRT, NLU_FRSQRTMUL, NLU_FGELU};
  endfunction

  function automatic logic uses_exp(nlu_op_e op);
    return op == NLU_EXP || op == NLU_FEXP;
  endfunction

  function automatic logic uses_norm(nlu_op_e op);
    return op == NLU_RECMUL || op == NLU_RSQRT || op == NLU_RSQRTMUL ||
           op == NLU_FRECMUL || op == NLU_FRSQRT || op == NLU_FRSQRTMUL;
  endfunction

  function automatic logic uses_element(nlu_op_e op);
    return op == NLU_RECMUL || op == NLU_RSQRTMUL || op == NLU_GELU ||
           op == NLU_FRECMUL || op == NLU_FRSQRTMUL || op == NLU_FGELU;
  endfunction

  function automatic logic uses_gelu(nlu_op_e op);
    return op == NLU_GELU || op == NLU_FGELU;
  endfunction

  function automatic logic uses_fp_scale(nlu_op_e op);
    return op == NLU_FRECMUL || op == NLU_FRSQRT || op == NLU_FRSQRTMUL;
  endfunction

  function automatic logic uses_rsqrt_table(nlu_op_e op);
    return op == NLU_RSQRT || op == NLU_RSQRTMUL || op == NLU_FRSQRT || op == NLU_FRSQRTMUL;
  endfunction

  // Valid, op and tag pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      op_r[1]  <= i_op;
      tag_r[1] <= i_tag;
    end
    for (int stage = 2; stage <= STAGES; stage++) begin
      if (valid_r[stage-1]) begin
        op_r[stage]  <= op_r[stage-1];
        tag_r[stage] <= tag_r[stage-1];
      end
    end
  end

  // Stage 1: saturating difference, leading one, GELU segment
  logic [16:0] input_diff;
  logic [15:0] input_diff_sat;
  logic [31:0] input_norm_source;
  logic [ 2:0] input_segment;

  assign input_diff = {i_operand[15], i_operand[15:0]} - {i_scalar[15], i_scalar[15:0]};
  assign input_diff_sat = (input_diff[16] == input_diff[15]) ? input_diff[15:0] :
                          input_diff[16] ? 16'h8000 : 16'h7FFF;
  assign input_norm_source = (i_op == NLU_RSQRT) ? i_operand : i_scalar;

  always_comb begin
    input_segment = '0;
    for (int index = 0; index < NLU_GELU_SEGMENTS - 1; index++) begin
      if ($signed(i_operand[15:0]) >= NLU_GELU_BREAK[index]) input_segment = 3'(index + 1);
    end
  end

  // Stage 1: floating-point front end
  logic signed [26:0] front_exp_sum;
  logic signed [5:0] front_exp_shift;
  logic [31:0] front_table_source;
  logic front_table_parity;
  logic [15:0] front_element;
  logic [2:0] front_gelu_segment;
  logic front_gelu_negate;
  logic signed [FP_SCALE_W-1:0] front_scale;
  logic front_special;
  logic [15:0] front_special_code;
  logic front_sign;

  fm_nlu_fp_front u_fp_front (
      .i_op          (i_op),
      .i_operand     (i_operand),
      .i_scalar      (i_scalar),
      .o_exp_sum     (front_exp_sum),
      .o_exp_shift   (front_exp_shift),
      .o_table_source(front_table_source),
      .o_table_parity(front_table_parity),
      .o_element     (front_element),
      .o_gelu_segment(front_gelu_segment),
      .o_gelu_negate (front_gelu_negate),
      .o_scale       (front_scale),
      .o_special     (front_special),
      .o_special_code(front_special_code)
  );

  // Result sign: the GELU line's, or the operands' for the products
  assign front_sign = (i_op == NLU_FGELU) ? front_gelu_negate :
                      ((i_op == NLU_FRECMUL) || (i_op == NLU_FRSQRTMUL)) &&
                      (i_operand[31] ^ i_scalar[31]);

  always_ff @(posedge i_clk) begin
    if (i_valid && i_op == NLU_EXP) exp_diff_r <= input_diff_sat;
    if (i_valid && i_op == NLU_FEXP) begin
      fexp_sum_r   <= front_exp_sum;
      fexp_shift_r <= front_exp_shift;
    end
    if (i_valid && uses_norm(i_op)) begin
      norm_source_r <= is_float(i_op) ? front_table_source : input_norm_source;
      norm_lead1_r  <= is_float(i_op) ? {4'd0, front_table_parity} : leading_one(input_norm_source);
      norm_zero1_r  <= !is_float(i_op) && (input_norm_source == '0);
    end
    if (i_valid && uses_element(i_op)) begin
      element_r[1] <= is_float(i_op) ? front_element : i_operand[15:0];
    end
    if (i_valid && uses_gelu(i_op)) begin
      gelu_segment_r[1] <= is_float(i_op) ? front_gelu_segment : input_segment;
    end
    if (i_valid && uses_fp_scale(i_op)) fp_scale_r[1] <= front_scale;
    if (i_valid && is_float(i_op)) begin
      fp_sign_r[1] <= front_sign;
      fp_special_r[1] <= front_special;
      fp_special_code_r[1] <= front_special_code;
    end
  end

  // Stage 2: y = d * log2(e), divisor shifted to its leading one
  //
  // The vfexp difference still has its rounding constant added, so the right
  // shift here completes the round half up to Q7.8.
  logic signed [42:0] fexp_shifted;
  logic [15:0] fexp_diff;
  logic [15:0] exp_argument;
  logic [21:0] norm_shifted;

  assign fexp_shifted = (fexp_shift_r < 0) ? 43'(fexp_sum_r >>> (-fexp_shift_r)) :
                                             43'(fexp_sum_r) <<< fexp_shift_r;
  assign fexp_diff = (fexp_shifted > 43'sd32767) ? 16'h7FFF :
                     (fexp_shifted < -43'sd32768) ? 16'h8000 : fexp_shifted[15:0];
  assign exp_argument = (op_r[1] == NLU_FEXP) ? fexp_diff : exp_diff_r;
  assign norm_shifted = 22'((norm_source_r << ~norm_lead1_r) >> 9);
  assign exp_product = $signed(exp_argument) * $signed({1'b0, NLU_EXP_LOG2E});

  always_ff @(posedge i_clk) begin
    if (valid_r[1] && uses_exp(op_r[1])) begin
      exp_scaled_r <= exp_product[31:6];
    end
    if (valid_r[1] && uses_norm(op_r[1])) begin
      norm_mantissa_r[2] <= is_float(op_r[1]) ? norm_source_r[30:9] : norm_shifted;
      norm_lead_r[2] <= norm_lead1_r;
      norm_zero_r[2] <= norm_zero1_r;
    end
    if (valid_r[1] && uses_element(op_r[1])) element_r[2] <= element_r[1];
    if (valid_r[1] && uses_gelu(op_r[1])) gelu_segment_r[2] <= gelu_segment_r[1];
    if (valid_r[1] && uses_fp_scale(op_r[1])) fp_scale_r[2] <= fp_scale_r[1];
    if (valid_r[1] && is_float(op_r[1])) begin
      fp_sign_r[2] <= fp_sign_r[1];
      fp_special_r[2] <= fp_special_r[1];
      fp_special_code_r[2] <= fp_special_code_r[1];
    end
  end

  // Stage 3: r = u * ln(2), k split off
  always_ff @(posedge i_clk) begin
    if (valid_r[2] && uses_exp(op_r[2])) begin
      exp_frac_r <= 16'((32'(exp_scaled_r[15:0]) * 32'(NLU_EXP_LN2)) >> 16);
      exp_k3_r   <= exp_scaled_r[25:16];
    end
    if (valid_r[2] && uses_norm(op_r[2])) begin
      norm_mantissa_r[3] <= norm_mantissa_r[2];
      norm_lead_r[3] <= norm_lead_r[2];
      norm_zero_r[3] <= norm_zero_r[2];
    end
    if (valid_r[2] && uses_element(op_r[2])) element_r[3] <= element_r[2];
    if (valid_r[2] && uses_gelu(op_r[2])) gelu_segment_r[3] <= gelu_segment_r[2];
    if (valid_r[2] && uses_fp_scale(op_r[2])) fp_scale_r[3] <= fp_scale_r[2];
    if (valid_r[2] && is_float(op_r[2])) begin
      fp_sign_r[3] <= fp_sign_r[2];
      fp_special_r[3] <= fp_special_r[2];
      fp_special_code_r[3] <= fp_special_code_r[2];
    end
  end

  // Stage 4: r squared, 12 + 6r and 12 - 6r
  assign exp_six_frac = 19'({exp_frac_r, 2'b00}) + 19'({exp_frac_r, 1'b0});

  always_ff @(posedge i_clk) begin
    if (valid_r[3] && uses_exp(op_r[3])) begin
      exp_square_r <= 16'((32'(exp_frac_r) * 32'(exp_frac_r)) >> 16);
      exp_numerator_base_r <= PADE_TWELVE + 21'(exp_six_frac);
      exp_denominator_base_r <= PADE_TWELVE - 21'(exp_six_frac);
      exp_k4_r <= exp_k3_r;
    end
    if (valid_r[3] && uses_norm(op_r[3])) begin
      norm_mantissa_r[4] <= norm_mantissa_r[3];
      norm_lead_r[4] <= norm_lead_r[3];
      norm_zero_r[4] <= norm_zero_r[3];
    end
    if (valid_r[3] && uses_element(op_r[3])) element_r[4] <= element_r[3];
    if (valid_r[3] && uses_gelu(op_r[3])) gelu_segment_r[4] <= gelu_segment_r[3];
    if (valid_r[3] && uses_fp_scale(op_r[3])) fp_scale_r[4] <= fp_scale_r[3];
    if (valid_r[3] && is_float(op_r[3])) begin
      fp_sign_r[4] <= fp_sign_r[3];
      fp_special_r[4] <= fp_special_r[3];
      fp_special_code_r[4] <= fp_special_code_r[3];
    end
  end

  // Stage 5: Pade numerator and denominator, table read
  //
  // The denominator always has its leading one in bit 19, so its table
  // index comes from fixed bits and needs no leading-one search.
  // Only n >> 5 goes on
  /* verilator lint_off UNUSEDSIGNAL */
  logic [20:0] pade_numerator;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [20:0] pade_denominator;
  logic reads_rsqrt_table;

  assign pade_numerator = exp_numerator_base_r + 21'(exp_square_r);
  assign pade_denominator = exp_denominator_base_r + 21'(exp_square_r);
  assign reads_rsqrt_table = uses_rsqrt_table(op_r[4]);

  always_comb begin
    unique case (op_r[4])
      NLU_EXP, NLU_FEXP: begin
        table_index = pade_denominator[18:13];
        table_position = {pade_denominator[12:0], 3'b000};
      end
      NLU_RECMUL, NLU_FRECMUL: begin
        table_index = norm_mantissa_r[4][21:16];
        table_position = norm_mantissa_r[4][15:0];
      end
      default: begin
        table_index = {norm_lead_r[4][0], norm_mantissa_r[4][21:17]};
        table_position = norm_mantissa_r[4][16:1];
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[4] && (uses_exp(op_r[4]) || uses_norm(op_r[4]))) begin
      table_value_r <= reads_rsqrt_table ? NLU_RSQRT_VALUE[table_index] :
                                           NLU_RECIP_VALUE[table_index];
      table_slope_r <= reads_rsqrt_table ? NLU_RSQRT_SLOPE[table_index] :
                                           NLU_RECIP_SLOPE[table_index];
      table_position_r <= table_position;
    end
    if (valid_r[4] && uses_exp(op_r[4])) begin
      factor_r[5]  <= pade_numerator[20:5];
      scale_k_r[5] <= exp_k4_r;
    end
    if (valid_r[4] && uses_norm(op_r[4])) begin
      scale_lead_r[5] <= norm_lead_r[4];
      scale_zero_r[5] <= norm_zero_r[4];
    end
    if (valid_r[4] && uses_element(op_r[4])) factor_r[5] <= element_r[4];
    if (valid_r[4] && uses_gelu(op_r[4])) gelu_segment_r[5] <= gelu_segment_r[4];
    if (valid_r[4] && uses_fp_scale(op_r[4])) fp_scale_r[5] <= fp_scale_r[4];
    if (valid_r[4] && is_float(op_r[4])) begin
      fp_sign_r[5] <= fp_sign_r[4];
      fp_special_r[5] <= fp_special_r[4];
      fp_special_code_r[5] <= fp_special_code_r[4];
    end
  end

  // Stage 6: interpolation, GELU coefficients
  //
  // value - floor(slope * t / 2^22) equals
  // floor((value * 2^22 + 2^22 - 1 - slope * t) / 2^22), so we hand the
  // subtract to the multiplier as one multiply-add and keep this stage short.
  // The low 22 bits are the dropped fraction
  /* verilator lint_off UNUSEDSIGNAL */
  logic [37:0] interpolation;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] interpolated;

  assign interpolation = {table_value_r, 22'h3F_FFFF} -
                         38'(32'(table_slope_r) * 32'(table_position_r));
  assign interpolated = interpolation[37:22];

  // vfgelu evaluates its negative lines negated, so the product is the magnitude
  logic signed [15:0] fgelu_slope;
  logic signed [31:0] fgelu_intercept;
  logic signed [31:0] fgelu_intercept_doubled;

  assign fgelu_intercept_doubled = NLU_GELU_INTERCEPT[gelu_segment_r[5]] <<< 1;
  assign fgelu_slope = fp_sign_r[5] ? -NLU_GELU_SLOPE[gelu_segment_r[5]] :
                                      NLU_GELU_SLOPE[gelu_segment_r[5]];
  assign fgelu_intercept = fp_sign_r[5] ? -fgelu_intercept_doubled : fgelu_intercept_doubled;

  always_ff @(posedge i_clk) begin
    if (valid_r[5] && (uses_exp(op_r[5]) || uses_norm(op_r[5]))) begin
      mantissa_r <= (op_r[5] == NLU_RSQRTMUL) ? {1'b0, interpolated[15:1]} : interpolated;
      addend_r   <= '0;
    end
    if (valid_r[5] && op_r[5] == NLU_GELU) begin
      mantissa_r <= NLU_GELU_SLOPE[gelu_segment_r[5]];
      addend_r   <= NLU_GELU_INTERCEPT[gelu_segment_r[5]];
    end
    if (valid_r[5] && op_r[5] == NLU_FGELU) begin
      mantissa_r <= fgelu_slope;
      addend_r   <= fgelu_intercept;
    end
    if (valid_r[5] && (uses_exp(op_r[5]) || uses_element(op_r[5]))) begin
      factor_r[6] <= factor_r[5];
    end
    if (valid_r[5] && uses_exp(op_r[5])) scale_k_r[6] <= scale_k_r[5];
    if (valid_r[5] && uses_norm(op_r[5])) begin
      scale_lead_r[6] <= scale_lead_r[5];
      scale_zero_r[6] <= scale_zero_r[5];
    end
    if (valid_r[5] && uses_fp_scale(op_r[5])) fp_scale_r[6] <= fp_scale_r[5];
    if (valid_r[5] && is_float(op_r[5])) begin
      fp_sign_r[6] <= fp_sign_r[5];
      fp_special_r[6] <= fp_special_r[5];
      fp_special_code_r[6] <= fp_special_code_r[5];
    end
  end

  // Stage 7: product, shift amount and special results
  logic factor_signed;
  logic mantissa_signed;
  logic signed [16:0] product_factor;
  logic signed [16:0] product_mantissa;
  logic signed [PRODUCT_W-1:0] product;
  logic [31:0] rsqrt_shifted;
  logic [SHIFT_W-1:0] shift;
  clamp_e clamp;
  logic special;
  logic [31:0] special_value;
  logic [SHIFT_W-1:0] exp_shift;
  logic signed [FP_SCALE_W-1:0] fp_exponent;

  assign factor_signed = (op_r[6] == NLU_RSQRTMUL) || uses_gelu(op_r[6]);
  assign mantissa_signed = uses_gelu(op_r[6]);
  assign product_factor = {factor_signed && factor_r[6][15], factor_r[6]};
  assign product_mantissa = {mantissa_signed && mantissa_r[15], mantissa_r};
  assign product = PRODUCT_W'(product_factor * product_mantissa) + PRODUCT_W'(addend_r);
  assign rsqrt_shifted = 32'(mantissa_r) << (5'd16 - 5'(scale_lead_r[6][4:1]));
  assign exp_shift = SHIFT_W'(15 - 32'(scale_k_r[6]));

  always_comb begin
    shift = '0;
    clamp = CLAMP_UNSIGNED;
    special = 1'b0;
    special_value = '0;
    fp_exponent = fp_scale_r[6] + FP_BIAS;
    if (op_r[6] == NLU_FEXP) fp_exponent = FEXP_EXPONENT_BASE + scale_k_r[6];
    if (op_r[6] == NLU_FGELU) fp_exponent = FGELU_EXPONENT_BASE;
    unique case (op_r[6])
      NLU_EXP: begin
        shift = exp_shift;
        special = (scale_k_r[6] >= 1) || (scale_k_r[6] < -17);
        special_value = (scale_k_r[6] >= 1) ? 32'h0000_FFFF : '0;
      end
      NLU_RECMUL: begin
        shift = SHIFT_W'(scale_lead_r[6]) + 1'b1;
        special = scale_zero_r[6];
        special_value = 32'h0000_FFFF;
      end
      NLU_RSQRT: begin
        clamp = CLAMP_NONE;
        special = scale_zero_r[6];
        special_value = 32'hFFFF_FFFF;
      end
      NLU_RSQRTMUL: begin
        shift   = SHIFT_W'(RSQRTMUL_SHIFT) + SHIFT_W'(scale_lead_r[6][4:1]);
        clamp   = CLAMP_SIGNED;
        special = scale_zero_r[6];
        if (factor_r[6][15]) special_value = 32'h0000_8000;
        else if (factor_r[6] != '0) special_value = 32'h0000_7FFF;
      end
      NLU_GELU: begin
        shift = SHIFT_W'(GELU_SHIFT);
        clamp = CLAMP_SIGNED;
      end
      NLU_FEXP, NLU_FRECMUL, NLU_FRSQRT, NLU_FRSQRTMUL, NLU_FGELU: begin
        clamp = CLAMP_BF16;
        special = fp_special_r[6];
        special_value = {fp_special_code_r[6], 16'd0};
      end
      default: begin
        special = 1'b1;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      product_r <= (op_r[6] == NLU_RSQRT) ? PRODUCT_W'(rsqrt_shifted) :
                   (op_r[6] == NLU_FRSQRT) ? PRODUCT_W'(mantissa_r) : product;
      shift_r <= shift;
      clamp_r <= clamp;
      special_r <= special;
      special_value_r <= special_value;
    end
    if (valid_r[6] && is_float(op_r[6])) begin
      fp_exponent_r <= fp_exponent;
      fp_result_sign_r <= fp_sign_r[6];
    end
  end

  // Stage 8: round half up, shift, saturate
  //
  // (p + 2^(s-1)) >>> s equals ((p >>> (s-1)) + 1) >>> 1, so we shift first
  // and round with an incrementer instead of a full-width adder.
  logic signed [PRODUCT_W-1:0] truncated;
  logic signed [PRODUCT_W-1:0] shifted;
  logic [31:0] bf16_result;
  logic [31:0] result;

  fm_nlu_bf16_round u_bf16_round (
      .i_sign     (fp_result_sign_r),
      .i_magnitude(product_r[31:0]),
      .i_exponent (fp_exponent_r),
      .o_result   (bf16_result)
  );

  assign truncated = product_r >>> (shift_r - 1'b1);
  assign shifted   = (truncated + 1) >>> 1;

  always_comb begin
    unique case (clamp_r)
      CLAMP_UNSIGNED: begin
        result = (shifted > 35'sd65535) ? 32'h0000_FFFF : {16'd0, shifted[15:0]};
      end
      CLAMP_SIGNED: begin
        if (shifted > 35'sd32767) result = 32'h0000_7FFF;
        else if (shifted < -35'sd32768) result = 32'h0000_8000;
        else result = {16'd0, shifted[15:0]};
      end
      CLAMP_BF16: result = bf16_result;
      default: result = product_r[31:0];
    endcase
    if (special_r) result = special_value_r;
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[STAGES-1]) result_r <= result;
  end

  assign o_valid = valid_r[STAGES] && i_rst_n;
  assign o_result = result_r;
  assign o_tag = tag_r[STAGES];

`ifndef SYNTHESIS
  property p_known_op;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_op inside {NLU_EXP, NLU_RECMUL, NLU_RSQRT,
                                                                     NLU_RSQRTMUL, NLU_GELU,
                                                                     NLU_FEXP, NLU_FRECMUL,
                                                                     NLU_FRSQRT, NLU_FRSQRTMUL,
                                                                     NLU_FGELU};
  endproperty
  assert property (p_known_op);

  property p_fixed_latency;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##(STAGES) o_valid;
  endproperty
  assert property (p_fixed_latency);

  property p_tag_kept;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##(STAGES) o_tag == $past(
        i_tag, STAGES
    );
  endproperty
  assert property (p_tag_kept);

  // The exponential's denominator must keep its leading one in bit 19
  property p_pade_denominator_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      valid_r[4] && op_r[4] inside {NLU_EXP, NLU_FEXP} |-> pade_denominator[20:19] == 2'b01;
  endproperty
  assert property (p_pade_denominator_range);

  property p_exp_shift_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      valid_r[6] && op_r[6] == NLU_EXP && !special |-> shift inside {[15 : 32]};
  endproperty
  assert property (p_exp_shift_range);

  // The BF16 back end takes a 32-bit magnitude, and a GELU line's is never zero
  property p_bf16_magnitude;
    @(posedge i_clk) disable iff (!i_rst_n)
      valid_r[7] && clamp_r == CLAMP_BF16 |-> product_r[PRODUCT_W-1:32] == '0;
  endproperty
  assert property (p_bf16_magnitude);

  property p_fgelu_magnitude;
    @(posedge i_clk) disable iff (!i_rst_n)
      valid_r[7] && op_r[7] == NLU_FGELU && !special_r |-> product_r != '0;
  endproperty
  assert property (p_fgelu_magnitude);

  // Operand isolation: a stage's registers hold unless an element that uses them passes
  property p_stage_held(load, value);
    @(posedge i_clk) disable iff (!i_rst_n) !load |=> $stable(
        value
    );
  endproperty

  // Packed copies, because Verilator cannot take $stable of an unpacked element
  logic [STAGES:1][$bits(nlu_op_e)+TAG_W-1:0] control_held;
  logic [4:1][15:0] element_held;
  logic [5:1][2:0] gelu_segment_held;
  logic [4:2][27:0] norm_held;
  logic [6:5][15:0] factor_held;
  logic [6:5][K_W-1:0] scale_k_held;
  logic [6:5][5:0] scale_norm_held;
  logic [6:1][FP_SCALE_W-1:0] fp_scale_held;
  logic [6:1][17:0] fp_result_held;

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_control_held
    assign control_held[stage] = {op_r[stage], tag_r[stage]};
  end
  for (genvar stage = 1; stage <= 4; stage++) begin : g_element_held
    assign element_held[stage] = element_r[stage];
  end
  for (genvar stage = 1; stage <= 5; stage++) begin : g_segment_held
    assign gelu_segment_held[stage] = gelu_segment_r[stage];
  end
  for (genvar stage = 2; stage <= 4; stage++) begin : g_norm_held
    assign norm_held[stage] = {norm_mantissa_r[stage], norm_lead_r[stage], norm_zero_r[stage]};
  end
  for (genvar stage = 1; stage <= 6; stage++) begin : g_fp_held
    assign fp_scale_held[stage] = fp_scale_r[stage];
    assign fp_result_held[stage] = {
      fp_sign_r[stage], fp_special_r[stage], fp_special_code_r[stage]
    };
  end
  for (genvar stage = 5; stage <= 6; stage++) begin : g_scale_held
    assign factor_held[stage] = factor_r[stage];
    assign scale_k_held[stage] = scale_k_r[stage];
    assign scale_norm_held[stage] = {scale_lead_r[stage], scale_zero_r[stage]};
  end

  // Stage 1
  assert property (p_stage_held(i_valid, control_held[1]));
  assert property (p_stage_held(i_valid && i_op == NLU_EXP, exp_diff_r));
  assert property (p_stage_held(i_valid && i_op == NLU_FEXP, {fexp_sum_r, fexp_shift_r}));
  assert property (p_stage_held(
      i_valid && uses_norm(i_op), {norm_source_r, norm_lead1_r, norm_zero1_r}
  ));
  assert property (p_stage_held(i_valid && uses_element(i_op), element_held[1]));
  assert property (p_stage_held(i_valid && uses_gelu(i_op), gelu_segment_held[1]));

  // Floating-point scale, sign and special result
  assert property (p_stage_held(i_valid && uses_fp_scale(i_op), fp_scale_held[1]));
  assert property (p_stage_held(i_valid && is_float(i_op), fp_result_held[1]));
  for (genvar stage = 2; stage <= 6; stage++) begin : g_fp_stage_held
    assert property (p_stage_held(
        valid_r[stage-1] && uses_fp_scale(op_r[stage-1]), fp_scale_held[stage]
    ));
    assert property (p_stage_held(
        valid_r[stage-1] && is_float(op_r[stage-1]), fp_result_held[stage]
    ));
  end

  // Stages 2 to 4
  for (genvar stage = 2; stage <= 4; stage++) begin : g_middle_held
    assert property (p_stage_held(valid_r[stage-1], control_held[stage]));
    assert property (p_stage_held(valid_r[stage-1] && uses_norm(op_r[stage-1]), norm_held[stage]));
    assert property (p_stage_held(
        valid_r[stage-1] && uses_element(op_r[stage-1]), element_held[stage]
    ));
    assert property (p_stage_held(
        valid_r[stage-1] && uses_gelu(op_r[stage-1]), gelu_segment_held[stage]
    ));
  end
  assert property (p_stage_held(valid_r[1] && uses_exp(op_r[1]), exp_scaled_r));
  assert property (p_stage_held(valid_r[2] && uses_exp(op_r[2]), {exp_frac_r, exp_k3_r}));
  assert property (p_stage_held(
      valid_r[3] && uses_exp(
          op_r[3]
      ),
      {
        exp_square_r, exp_numerator_base_r, exp_denominator_base_r, exp_k4_r
      }
  ));

  // Stage 5
  assert property (p_stage_held(valid_r[4], control_held[5]));
  assert property (p_stage_held(
      valid_r[4] && (uses_exp(
          op_r[4]
      ) || uses_norm(
          op_r[4]
      )),
      {
        table_value_r, table_slope_r, table_position_r
      }
  ));
  assert property (p_stage_held(
      valid_r[4] && (uses_exp(op_r[4]) || uses_element(op_r[4])), factor_held[5]
  ));
  assert property (p_stage_held(valid_r[4] && uses_exp(op_r[4]), scale_k_held[5]));
  assert property (p_stage_held(valid_r[4] && uses_norm(op_r[4]), scale_norm_held[5]));
  assert property (p_stage_held(valid_r[4] && uses_gelu(op_r[4]), gelu_segment_held[5]));

  // Stage 6
  assert property (p_stage_held(valid_r[5], control_held[6]));
  assert property (p_stage_held(
      valid_r[5] && (uses_exp(
          op_r[5]
      ) || uses_norm(
          op_r[5]
      ) || uses_gelu(
          op_r[5]
      )),
      {
        mantissa_r, addend_r
      }
  ));
  assert property (p_stage_held(
      valid_r[5] && (uses_exp(op_r[5]) || uses_element(op_r[5])), factor_held[6]
  ));
  assert property (p_stage_held(valid_r[5] && uses_exp(op_r[5]), scale_k_held[6]));
  assert property (p_stage_held(valid_r[5] && uses_norm(op_r[5]), scale_norm_held[6]));

  // Stages 7 and 8
  assert property (p_stage_held(
      valid_r[6], {control_held[7], product_r, shift_r, clamp_r, special_r, special_value_r}
  ));
  assert property (p_stage_held(
      valid_r[6] && is_float(op_r[6]), {fp_exponent_r, fp_result_sign_r}
  ));
  assert property (p_stage_held(valid_r[7], {control_held[8], result_r}));
`endif

endmodule
