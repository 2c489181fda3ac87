// Lane multiply pipe: vmul, vmulh, vmulhu, vmacc, dot products, requantize
//
// Every operation takes MUL_STAGES stages, so results leave in issue order.
// A stage holds at most one 16x16 multiply (the four 8x8 products of a byte
// operation count as one). A 32-bit product is built from four 16x16 partial
// products in stages 1 to 4 and summed in stages 5 to 7. Stage registers load
// only with a valid operation, so an idle pipe does not toggle.
module fm_vmul
  import fm_vector_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_valid,
    input mul_op_e        i_op,
    input ew_e            i_ew,
    input logic    [31:0] i_a,
    input logic    [31:0] i_b,
    input logic    [31:0] i_c,

    output logic        o_valid,
    output logic [31:0] o_result
);

  // Register sets after stages 1 to 6, stage 7 feeds the write port
  localparam int SETS = MUL_STAGES - 1;

  typedef struct packed {
    mul_op_e     op;
    ew_e         ew;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
  } operands_t;

  logic [SETS-1:0] valid_r;
  operands_t operands_r[SETS];

  logic [3:0][17:0] byte_product_1_r;
  logic [3:0][17:0] byte_product_2_r;
  logic signed [19:0] dot_sum_2_r;
  logic signed [33:0] q0_r[5];
  logic signed [33:0] q1_r[3];
  logic signed [33:0] q2_r[2];
  logic signed [33:0] q3_r[3];
  logic signed [34:0] middle_r[2];
  logic signed [47:0] requant_3_r;
  logic signed [47:0] requant_4_r;
  logic signed [47:0] requant_5_r;
  logic [31:0] low_6_r;
  logic carry_6_r;
  logic [31:0] result_r[4];

  function automatic logic signed [16:0] extend16(logic [15:0] value, logic is_signed);
    return $signed({is_signed & value[15], value});
  endfunction

  function automatic logic signed [8:0] extend8(logic [7:0] value, logic is_signed);
    return $signed({is_signed & value[7], value});
  endfunction

  function automatic logic high_signed(mul_op_e op);
    return (op == MUL_MULH) || (op == MUL_DOT) || (op == MUL_REQUANT);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[SETS-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) operands_r[0] <= '{op: i_op, ew: i_ew, a: i_a, b: i_b, c: i_c};
    for (int set = 1; set < SETS; set++) begin
      if (valid_r[set-1]) operands_r[set] <= operands_r[set-1];
    end
  end

  // Stage 1: byte products, or the low partial product
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      logic is_signed;
      logic signed [16:0] x;
      logic signed [16:0] y;
      is_signed = high_signed(i_op);
      for (int part = 0; part < 4; part++) begin
        byte_product_1_r[part] <=
            18'(extend8(i_a[8*part+:8], is_signed) * extend8(i_b[8*part+:8], is_signed));
      end
      x = extend16(i_a[15:0], is_signed && (i_ew == EW_16));
      y = extend16(i_b[15:0], is_signed && (i_ew == EW_16 || i_op == MUL_REQUANT));
      q0_r[0] <= 34'(x * y);
    end
  end

  // Stage 2: second partial product, dot-product sum
  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      logic signed [16:0] x;
      logic signed [16:0] y;
      if (operands_r[0].ew == EW_16) begin
        x = extend16(operands_r[0].a[31:16], high_signed(operands_r[0].op));
        y = extend16(operands_r[0].b[31:16], high_signed(operands_r[0].op));
      end else if (operands_r[0].op == MUL_REQUANT) begin
        x = extend16(operands_r[0].a[31:16], 1'b1);
        y = extend16(operands_r[0].b[15:0], 1'b1);
      end else begin
        x = extend16(operands_r[0].a[15:0], 1'b0);
        y = extend16(operands_r[0].b[31:16], high_signed(operands_r[0].op));
      end
      q1_r[0] <= 34'(x * y);
      q0_r[1] <= q0_r[0];
      byte_product_2_r <= byte_product_1_r;
      dot_sum_2_r <= 20'($signed(
          byte_product_1_r[0]
      )) + 20'($signed(
          byte_product_1_r[1]
      )) + 20'($signed(
          byte_product_1_r[2]
      )) + 20'($signed(
          byte_product_1_r[3]
      ));
    end
  end

  // Stage 3: third partial product, byte and halfword results, requantize sum
  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      logic [31:0] result;
      q2_r[0] <= 34'(extend16(
          operands_r[1].a[31:16], high_signed(operands_r[1].op)
      ) * extend16(
          operands_r[1].b[15:0], 1'b0
      ));
      q1_r[1] <= q1_r[0];
      q0_r[2] <= q0_r[1];
      requant_3_r <= {32'(q1_r[0]) + 32'(q0_r[1] >>> 16), q0_r[1][15:0]};
      result = '0;
      if (operands_r[1].op == MUL_DOT || operands_r[1].op == MUL_DOTU) begin
        result = operands_r[1].c + 32'(dot_sum_2_r);
      end else if (operands_r[1].ew == EW_8) begin
        for (int part = 0; part < 4; part++) begin
          unique case (operands_r[1].op)
            MUL_MULH, MUL_MULHU: result[8*part+:8] = byte_product_2_r[part][15:8];
            MUL_MACC: result[8*part+:8] = operands_r[1].c[8*part+:8] + byte_product_2_r[part][7:0];
            default: result[8*part+:8] = byte_product_2_r[part][7:0];
          endcase
        end
      end else if (operands_r[1].ew == EW_16) begin
        unique case (operands_r[1].op)
          MUL_MULH, MUL_MULHU: result = {q1_r[0][31:16], q0_r[1][31:16]};
          MUL_MACC:
          result = {operands_r[1].c[31:16] + q1_r[0][15:0], operands_r[1].c[15:0] + q0_r[1][15:0]};
          default: result = {q1_r[0][15:0], q0_r[1][15:0]};
        endcase
      end
      result_r[0] <= result;
    end
  end

  // Stage 4: high partial product, requantize shift
  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      logic [4:0] shift;
      shift = operands_r[2].b[20:16];
      q3_r[0] <= 34'(extend16(
          operands_r[2].a[31:16], high_signed(operands_r[2].op)
      ) * extend16(
          operands_r[2].b[31:16], high_signed(operands_r[2].op)
      ));
      q2_r[1] <= q2_r[0];
      q1_r[2] <= q1_r[1];
      q0_r[3] <= q0_r[2];
      result_r[1] <= result_r[0];
      requant_4_r <= (shift == '0) ? requant_3_r : (requant_3_r >>> (shift - 5'd1));
    end
  end

  // Stage 5: middle partial sum, requantize rounding
  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      middle_r[0] <= 35'(q1_r[2]) + 35'(q2_r[1]);
      q0_r[4] <= q0_r[3];
      q3_r[1] <= q3_r[0];
      result_r[2] <= result_r[1];
      requant_5_r <= (operands_r[3].b[20:16] == '0) ? requant_4_r : ((requant_4_r + 48'sd1) >>> 1);
    end
  end

  // Stage 6: low word, requantize saturation
  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      logic [16:0] upper;
      logic signed [47:0] high_limit;
      logic signed [47:0] low_limit;
      upper = {1'b0, q0_r[4][31:16]} + {1'b0, middle_r[0][15:0]};
      low_6_r <= {upper[15:0], q0_r[4][15:0]};
      carry_6_r <= upper[16];
      middle_r[1] <= middle_r[0];
      q3_r[2] <= q3_r[1];
      high_limit = operands_r[4].b[21] ? 48'sd32767 : 48'sd127;
      low_limit  = operands_r[4].b[21] ? -48'sd32768 : -48'sd128;
      if (operands_r[4].op != MUL_REQUANT) result_r[3] <= result_r[2];
      else if (requant_5_r > high_limit) result_r[3] <= 32'(high_limit);
      else if (requant_5_r < low_limit) result_r[3] <= 32'(low_limit);
      else result_r[3] <= 32'(requant_5_r);
    end
  end

  // Stage 7: high word and accumulate, straight into the register file
  always_comb begin
    logic [31:0] high;
    high = 32'(q3_r[2]) + 32'(middle_r[1] >>> 16) + 32'(carry_6_r);
    o_result = result_r[3];
    if (operands_r[SETS-1].ew == EW_32 && operands_r[SETS-1].op inside {MUL_MUL, MUL_MULH, MUL_MULHU, MUL_MACC}) begin
      unique case (operands_r[SETS-1].op)
        MUL_MULH, MUL_MULHU: o_result = high;
        MUL_MACC: o_result = operands_r[SETS-1].c + low_6_r;
        default: o_result = low_6_r;
      endcase
    end
  end

  assign o_valid = valid_r[SETS-1];

`ifndef SYNTHESIS
  // Operand isolation: a stage's registers hold while no group passes
  property p_stage_held(load, value);
    @(posedge i_clk) disable iff (!i_rst_n) !load |=> $stable(
        value
    );
  endproperty

  // Packed copies, because Verilator cannot take $stable of an unpacked element
  logic [SETS-1:0][$bits(operands_t)-1:0] operands_held;
  logic [3:0][31:0] result_held;
  logic [1:0][33:0] q0_held;
  logic [33:0] q1_held;
  logic [1:0][34:0] middle_held;
  logic [33:0] q3_held;

  for (genvar set = 0; set < SETS; set++) begin : g_operands_held
    assign operands_held[set] = operands_r[set];
    if (set == 0) begin : g_first
      assert property (p_stage_held(i_valid, operands_held[set]));
    end else begin : g_later
      assert property (p_stage_held(valid_r[set-1], operands_held[set]));
    end
  end

  for (genvar stage = 0; stage < 4; stage++) begin : g_result_held
    assign result_held[stage] = result_r[stage];
    assert property (p_stage_held(valid_r[stage+1], result_held[stage]));
  end

  assign q0_held = {q0_r[1], q0_r[0]};
  assign q1_held = q1_r[0];
  assign middle_held = {middle_r[1], middle_r[0]};
  assign q3_held = q3_r[2];

  assert property (p_stage_held(i_valid, {byte_product_1_r, q0_held[0]}));
  assert property (p_stage_held(valid_r[0], {q1_held, q0_held[1], byte_product_2_r, dot_sum_2_r}));
  assert property (p_stage_held(valid_r[3], {middle_held[0], requant_5_r}));
  assert property (p_stage_held(valid_r[4], {low_6_r, carry_6_r, middle_held[1], q3_held}));
`endif

endmodule
