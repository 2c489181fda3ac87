// Fused multiply-add path of the lane FP unit: vfadd, vfsub, vfmul, vfmacc
// and both vfdot4 formats, up to the exact signed sum of stage 5
//
// An FP32 operation multiplies two 24-bit significands as four 12x12 partial
// products over stages 1 and 2. A vfdot4 places its four exact FP8 products
// in fixed point (LSB 2^-32 at window bit 26) and reduces them to two rows
// in stage 2. Either way the addend is aligned against a fixed window in
// stage 2, three rows are added in stages 3 to 5 in 40-bit pieces, and the
// magnitude of the signed sum leaves in stage 5.
module fm_vfpu_fma
  import fm_vector_pkg::*;
  import fm_fp_pkg::*;
(
    input logic i_clk,

    // Loads of register sets 1 to 4
    input logic [3:0] i_load,

    input fpu_op_e        i_op,
    input logic    [31:0] i_a,
    input logic    [31:0] i_b,
    input logic    [31:0] i_c,

    output fp_sum_t o_sum
);

  localparam int HALF_W = SIG_W / 2;
  localparam int PIECE_W = WINDOW_W / 3;
  localparam int DISTANCE_W = 7;
  localparam int BYTES = 4;

  // An FP32 product has its LSB at window bit 44, so a normal product
  // reaches bit 90 or 91. An addend that would sit at or above bit 95 is
  // clamped there and the product only adds a sticky part.
  localparam int PRODUCT_LSB = 44;
  localparam int MIDDLE_LSB = PRODUCT_LSB + HALF_W;
  localparam int ADDEND_TOP_LSB = 95;
  localparam int FIXED_LSB = 26;
  localparam int MAX_DISTANCE = MAG_W;

  localparam logic [31:0] FP32_ONE = 32'h3F80_0000;
  localparam logic [31:0] FP32_MINUS_ZERO = 32'h8000_0000;

  typedef struct packed {
    logic        special;
    logic [31:0] special_value;
    logic        zero_sum_gives_addend;
    logic        flip;
    logic        negate;
    fp_exp_t     exp;
  } control_t;

  typedef struct packed {
    logic       sign;
    logic [7:0] sig;
    logic [6:0] position;
  } fixed_product_t;

  control_t control_r[4];

  // Set 1
  logic dot4_1_r;
  logic [2*HALF_W-1:0] low_1_r;
  logic [2*HALF_W-1:0] high_1_r;
  logic [SIG_W-1:0] x_1_r;
  logic [SIG_W-1:0] y_1_r;
  fixed_product_t [BYTES-1:0] products_1_r;
  logic [SIG_W-1:0] addend_1_r;
  logic [DISTANCE_W-1:0] distance_1_r;

  // Set 2
  logic [WINDOW_W-1:0] row_0_2_r;
  logic [WINDOW_W-1:0] row_1_2_r;
  logic [WINDOW_W-1:0] row_2_2_r;
  logic sticky_2_r;
  logic increment_2_r;

  // Sets 3 and 4: sum rows above the pieces done, pieces for carry-in 0 and 1
  logic [WINDOW_W-PIECE_W-1:0] sum_row_3_r;
  logic [WINDOW_W-PIECE_W-1:0] carry_row_3_r;
  logic [PIECE_W-1:0] base_3_r;
  logic [PIECE_W-1:0] incremented_3_r;
  logic base_carry_3_r;
  logic incremented_carry_3_r;
  logic sticky_3_r;
  logic increment_3_r;

  logic [PIECE_W-1:0] sum_row_4_r;
  logic [PIECE_W-1:0] carry_row_4_r;
  logic [2*PIECE_W-1:0] base_4_r;
  logic [2*PIECE_W-1:0] incremented_4_r;
  logic base_carry_4_r;
  logic incremented_carry_4_r;
  logic sticky_4_r;
  logic increment_4_r;

  // Stage 1: operands, special results, low and high partial products,
  // addend distance
  always_ff @(posedge i_clk) begin
    if (i_load[0]) begin
      logic dot4;
      logic e5m2;
      logic [31:0] x_bits;
      logic [31:0] y_bits;
      logic [31:0] c_bits;
      fp32_t x;
      fp32_t y;
      fp32_t c;
      fp_exp_t c_exp;
      fp_exp_t distance;
      control_t control;

      dot4 = i_op inside {FPU_DOT4_E4M3, FPU_DOT4_E5M2};
      e5m2 = i_op == FPU_DOT4_E5M2;
      unique case (i_op)
        FPU_ADD: begin
          x_bits = i_a;
          y_bits = FP32_ONE;
          c_bits = i_b;
        end
        FPU_SUB: begin
          x_bits = i_a;
          y_bits = FP32_ONE;
          c_bits = {~i_b[31], i_b[30:0]};
        end
        FPU_MUL: begin
          x_bits = i_a;
          y_bits = i_b;
          c_bits = FP32_MINUS_ZERO;
        end
        default: begin
          x_bits = i_b;
          y_bits = i_a;
          c_bits = i_c;
        end
      endcase
      x = fp32_unpack(x_bits);
      y = fp32_unpack(y_bits);
      c = fp32_unpack(c_bits);
      c_exp = fp32_exponent(c.exp);

      control.special = 1'b0;
      control.special_value = c_bits;
      control.zero_sum_gives_addend = 1'b0;

      if (!dot4) begin
        logic product_sign;
        logic product_zero;
        logic product_infinite;
        product_sign = x.sign ^ y.sign;
        product_zero = x.zero || y.zero;
        product_infinite = x.infinite || y.infinite;
        control.flip = product_sign;
        control.negate = c.sign ^ product_sign;
        distance = fp32_exponent(x.exp) + fp32_exponent(y.exp) - c_exp +
            fp_exp_t'(ADDEND_TOP_LSB - PRODUCT_LSB - (SIG_W - 1));
        control.exp = fp32_exponent(x.exp) + fp32_exponent(y.exp) -
            fp_exp_t'(PRODUCT_LSB + 2 * (SIG_W - 1));
        if (product_zero || (!c.zero && distance <= 0)) begin
          distance = '0;
          control.exp = c_exp - fp_exp_t'(ADDEND_TOP_LSB + SIG_W - 1);
        end

        if (x.nan || y.nan || c.nan || (product_infinite && product_zero) ||
            (product_infinite && c.infinite && control.negate)) begin
          control.special = 1'b1;
          control.special_value = FP32_NAN;
        end else if (product_infinite) begin
          control.special = 1'b1;
          control.special_value = {product_sign, FP32_INF};
        end else if (c.infinite) begin
          control.special = 1'b1;
        end else if (product_zero && c.zero) begin
          control.special = 1'b1;
          control.special_value = {product_sign & c.sign, 31'h0};
        end
      end else begin
        fp8_t [BYTES-1:0] a_bytes;
        fp8_t [BYTES-1:0] b_bytes;
        logic any_nan;
        logic any_positive_infinity;
        logic any_negative_infinity;
        logic all_zero;
        logic all_minus_zero;
        any_nan = c.nan;
        any_positive_infinity = c.infinite && !c.sign;
        any_negative_infinity = c.infinite && c.sign;
        all_zero = c.zero;
        all_minus_zero = c.zero && c.sign;
        for (int k = 0; k < BYTES; k++) begin
          logic sign;
          a_bytes[k] = fp8_unpack(i_a[8*k+:8], e5m2);
          b_bytes[k] = fp8_unpack(i_b[8*k+:8], e5m2);
          sign = a_bytes[k].sign ^ b_bytes[k].sign;
          any_nan |= a_bytes[k].nan || b_bytes[k].nan ||
              (a_bytes[k].infinite && b_bytes[k].zero) || (a_bytes[k].zero && b_bytes[k].infinite);
          if (a_bytes[k].infinite || b_bytes[k].infinite) begin
            any_positive_infinity |= !sign;
            any_negative_infinity |= sign;
          end
          all_zero &= a_bytes[k].zero || b_bytes[k].zero;
          all_minus_zero &= (a_bytes[k].zero || b_bytes[k].zero) && sign;
        end
        control.flip = 1'b0;
        control.negate = c.sign;
        distance = fp_exp_t'(ADDEND_TOP_LSB + SIG_W - 1 - FIXED_LSB - 32) - c_exp;
        control.exp = -fp_exp_t'(FIXED_LSB + 32);
        if (distance <= 0) begin
          distance = '0;
          control.exp = c_exp - fp_exp_t'(ADDEND_TOP_LSB + SIG_W - 1);
        end

        if (any_nan || (any_positive_infinity && any_negative_infinity)) begin
          control.special = 1'b1;
          control.special_value = FP32_NAN;
        end else if (any_positive_infinity || any_negative_infinity) begin
          control.special = 1'b1;
          control.special_value = {any_negative_infinity, FP32_INF};
        end else if (all_zero) begin
          control.special = 1'b1;
          control.special_value = {all_minus_zero, 31'h0};
        end else begin
          // An exactly cancelling product sum leaves the addend, which may
          // lie far below the window
          control.zero_sum_gives_addend = !c.zero;
        end

        for (int k = 0; k < BYTES; k++) begin
          products_1_r[k] <= '{
              sign: a_bytes[k].sign ^ b_bytes[k].sign,
              sig: a_bytes[k].sig * b_bytes[k].sig,
              position: 7'(a_bytes[k].scale) + 7'(b_bytes[k].scale) + 7'(FIXED_LSB - 32)
          };
        end
      end

      if (!dot4) begin
        low_1_r <= x.sig[HALF_W-1:0] * y.sig[HALF_W-1:0];
        high_1_r <= x.sig[SIG_W-1:HALF_W] * y.sig[SIG_W-1:HALF_W];
        x_1_r <= x.sig;
        y_1_r <= y.sig;
      end
      control_r[0] <= control;
      dot4_1_r <= dot4;
      addend_1_r <= c.sig;
      distance_1_r <= (distance >= fp_exp_t'(MAX_DISTANCE)) ? DISTANCE_W'(MAX_DISTANCE) :
          DISTANCE_W'(distance);
    end
  end

  // Stage 2: middle partial products or the FP8 product rows, aligned addend
  always_ff @(posedge i_clk) begin
    if (i_load[1]) begin
      logic [SIG_W+ADDEND_TOP_LSB+SIG_W-1:0] shifted;
      logic [MAG_W-1:0] aligned;
      logic sticky;
      logic increment;

      shifted = {addend_1_r, ADDEND_TOP_LSB'(0), SIG_W'(0)} >> distance_1_r;
      aligned = shifted[SIG_W+:MAG_W];
      sticky = shifted[SIG_W-1:0] != '0;
      increment = control_r[0].negate && !sticky;

      if (dot4_1_r) begin
        logic [BYTES-1:0][WINDOW_W-1:0] terms;
        logic [WINDOW_W-1:0] correction;
        logic [WINDOW_W-1:0] sum;
        logic [WINDOW_W-1:0] carry;
        correction = WINDOW_W'(increment) - WINDOW_W'(1);
        for (int k = 0; k < BYTES; k++) begin
          terms[k] = WINDOW_W'(products_1_r[k].sig) << products_1_r[k].position;
          if (products_1_r[k].sign) terms[k] = ~terms[k];
          correction += WINDOW_W'(products_1_r[k].sign);
        end

        // Carry-save reduction of the four products and the complement
        // corrections. The rows of a vfdot4 add to one less than the sum,
        // because a negative sum needs that value as well.
        sum = terms[0] ^ terms[1] ^ terms[2];
        carry = ((terms[0] & terms[1]) | (terms[0] & terms[2]) | (terms[1] & terms[2])) << 1;
        {sum, carry} = {
          sum ^ carry ^ terms[3], ((sum & carry) | (sum & terms[3]) | (carry & terms[3])) << 1
        };
        {sum, carry} = {
          sum ^ carry ^ correction, ((sum & carry) | (sum & correction) | (carry & correction)) << 1
        };
        row_0_2_r <= sum;
        row_1_2_r <= carry;
        increment_2_r <= 1'b1;
      end else begin
        logic [2*HALF_W:0] middle;
        middle = (2 * HALF_W + 1)'(x_1_r[HALF_W-1:0] * y_1_r[SIG_W-1:HALF_W]) +
            (2 * HALF_W + 1)'(x_1_r[SIG_W-1:HALF_W] * y_1_r[HALF_W-1:0]);
        row_0_2_r <= WINDOW_W'({high_1_r, low_1_r}) << PRODUCT_LSB;
        row_1_2_r <= WINDOW_W'(middle) << MIDDLE_LSB;
        increment_2_r <= increment;
      end

      row_2_2_r <= control_r[0].negate ? ~{1'b0, aligned} : {1'b0, aligned};
      sticky_2_r <= sticky;
      control_r[1] <= control_r[0];
    end
  end

  // Stage 3: zero test of the product rows, three rows to two, low piece
  always_ff @(posedge i_clk) begin
    if (i_load[2]) begin
      logic [WINDOW_W-1:0] sum;
      logic [WINDOW_W-1:0] carry;
      logic [PIECE_W:0] base;
      logic [PIECE_W:0] incremented;
      logic rows_cancel;
      control_t control;

      // The product rows carry the correction of the addend increment less
      // one. Two rows add to zero exactly when their XOR equals their OR
      // moved up, and to -1 when one is the complement of the other.
      if (control_r[1].negate && !sticky_2_r)
        rows_cancel = (row_0_2_r ^ row_1_2_r) == ((row_0_2_r | row_1_2_r) << 1);
      else rows_cancel = (row_0_2_r ^ row_1_2_r) == '1;

      sum = row_0_2_r ^ row_1_2_r ^ row_2_2_r;
      carry = ((row_0_2_r & row_1_2_r) | (row_0_2_r & row_2_2_r) | (row_1_2_r & row_2_2_r)) << 1;
      base = (PIECE_W + 1)'(sum[PIECE_W-1:0]) + (PIECE_W + 1)'(carry[PIECE_W-1:0]);
      incremented = (PIECE_W + 1)'(sum[PIECE_W-1:0]) + (PIECE_W + 1)'(carry[PIECE_W-1:0]) +
          (PIECE_W + 1)'(1);

      control = control_r[1];
      if (control.zero_sum_gives_addend && rows_cancel) control.special = 1'b1;
      control_r[2] <= control;
      sum_row_3_r <= sum[WINDOW_W-1:PIECE_W];
      carry_row_3_r <= carry[WINDOW_W-1:PIECE_W];
      base_3_r <= base[PIECE_W-1:0];
      incremented_3_r <= incremented[PIECE_W-1:0];
      base_carry_3_r <= base[PIECE_W];
      incremented_carry_3_r <= incremented[PIECE_W];
      sticky_3_r <= sticky_2_r;
      increment_3_r <= increment_2_r;
    end
  end

  // Stage 4: middle piece, selected by the carries of the low piece
  always_ff @(posedge i_clk) begin
    if (i_load[3]) begin
      logic [PIECE_W:0] without_carry;
      logic [PIECE_W:0] with_carry;
      without_carry = (PIECE_W + 1)'(sum_row_3_r[PIECE_W-1:0]) +
          (PIECE_W + 1)'(carry_row_3_r[PIECE_W-1:0]);
      with_carry = (PIECE_W + 1)'(sum_row_3_r[PIECE_W-1:0]) +
          (PIECE_W + 1)'(carry_row_3_r[PIECE_W-1:0]) + (PIECE_W + 1)'(1);
      {base_carry_4_r, base_4_r} <= {base_carry_3_r ? with_carry : without_carry, base_3_r};
      {incremented_carry_4_r, incremented_4_r} <= {
        incremented_carry_3_r ? with_carry : without_carry, incremented_3_r
      };
      sum_row_4_r <= sum_row_3_r[WINDOW_W-PIECE_W-1:PIECE_W];
      carry_row_4_r <= carry_row_3_r[WINDOW_W-PIECE_W-1:PIECE_W];
      sticky_4_r <= sticky_3_r;
      increment_4_r <= increment_3_r;
      control_r[3] <= control_r[2];
    end
  end

  // Stage 5: high piece and magnitude. The sum is the floor of the exact
  // value when addend bits fell below the window. A negative sum is then
  // the complement of that floor, otherwise the complement of one less.
  // Only a sum that takes the increment can be negative without them.
  always_comb begin
    logic [ PIECE_W-1:0] without_carry;
    logic [ PIECE_W-1:0] with_carry;
    logic [WINDOW_W-1:0] base;
    logic [WINDOW_W-1:0] incremented;
    logic [WINDOW_W-1:0] total;
    without_carry = sum_row_4_r + carry_row_4_r;
    with_carry = sum_row_4_r + carry_row_4_r + PIECE_W'(1);
    base = {base_carry_4_r ? with_carry : without_carry, base_4_r};
    incremented = {incremented_carry_4_r ? with_carry : without_carry, incremented_4_r};
    total = increment_4_r ? incremented : base;

    o_sum.bypass = control_r[3].special;
    o_sum.bypass_value = control_r[3].special_value;
    o_sum.sign = control_r[3].flip ^ total[WINDOW_W-1];
    o_sum.exp = control_r[3].exp;
    o_sum.sticky = sticky_4_r;
    if (!total[WINDOW_W-1]) o_sum.mag = total[MAG_W-1:0];
    else if (sticky_4_r) o_sum.mag = ~total[MAG_W-1:0];
    else o_sum.mag = ~base[MAG_W-1:0];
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
      i_load[0], {dot4_1_r, low_1_r, high_1_r, x_1_r, y_1_r, products_1_r, addend_1_r, distance_1_r}
  ));
  assert property (p_stage_held(
      i_load[1], {row_0_2_r, row_1_2_r, row_2_2_r, sticky_2_r, increment_2_r}
  ));
  assert property (p_stage_held(
      i_load[2],
      {
        sum_row_3_r,
        carry_row_3_r,
        base_3_r,
        incremented_3_r,
        base_carry_3_r,
        incremented_carry_3_r,
        sticky_3_r,
        increment_3_r
      }
  ));
  assert property (p_stage_held(
      i_load[3],
      {
        sum_row_4_r,
        carry_row_4_r,
        base_4_r,
        incremented_4_r,
        base_carry_4_r,
        incremented_carry_4_r,
        sticky_4_r,
        increment_4_r
      }
  ));
`endif

endmodule
