// Non-linear unit testbench, checked bit for bit against the C++ model
module tb_nlu;
  import fm_pkg::*;
  import fm_nlu_tables_pkg::*;

  import "DPI-C" function int unsigned fm_nlu_op(
    input int unsigned funct6,
    input int unsigned vs2_elem,
    input int unsigned scalar
  );

  localparam int TAG_W = 8;
  localparam int WATCHDOG_CYCLES = 8_000_000;
  localparam int RANDOM_ELEMENTS = 200_000;
  localparam int RSQRT_SWEEP = 1_000_000;
  localparam int FLOAT_RANDOM = 400_000;

  localparam logic [31:0] F32_ONE = 32'h3F80_0000;
  localparam logic [31:0] F32_NAN = 32'h7FC0_0000;
  localparam logic [31:0] F32_INFINITY = 32'h7F80_0000;
  localparam logic [31:0] F32_MINUS_INFINITY = 32'hFF80_0000;
  localparam logic [31:0] F32_MINUS_ZERO = 32'h8000_0000;

  localparam nlu_op_e FLOAT_OPS[5] = '{NLU_FEXP, NLU_FRECMUL, NLU_FRSQRT, NLU_FRSQRTMUL, NLU_FGELU};
  localparam nlu_op_e ALL_OPS[10] = '{
      NLU_EXP,
      NLU_RECMUL,
      NLU_RSQRT,
      NLU_RSQRTMUL,
      NLU_GELU,
      NLU_FEXP,
      NLU_FRECMUL,
      NLU_FRSQRT,
      NLU_FRSQRTMUL,
      NLU_FGELU
  };

  // Operand classes of the special results, and values near the steps' edges
  localparam logic [31:0] FLOAT_CORNERS[26] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h0000_0001,
      32'h807F_FFFF,
      32'h0080_0000,
      32'h8080_0000,
      32'h3F80_0000,
      32'hBF80_0000,
      32'h7F7F_FFFF,
      32'hFF7F_FFFF,
      32'h7F7F_8000,
      32'h7F80_0000,
      32'hFF80_0000,
      32'h7FC0_0000,
      32'hFFC0_0001,
      32'h7F80_0001,
      32'h4040_0000,
      32'hC040_0000,
      32'hC040_0001,
      32'h4080_0000,
      32'hC080_0000,
      32'h42C8_0000,
      32'h447A_2000,
      32'h447A_0000,
      32'h42B1_7200,
      32'hC2AE_AE00
  };

  typedef struct {
    longint due;
    logic [TAG_W-1:0] tag;
    logic [31:0] result;
    nlu_op_e op;
    logic [31:0] operand;
    logic [31:0] scalar;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  nlu_op_e in_op = NLU_EXP;
  logic [31:0] in_operand = '0;
  logic [31:0] in_scalar = '0;
  logic [TAG_W-1:0] in_tag = '0;
  logic out_valid;
  logic [31:0] out_result;
  logic [TAG_W-1:0] out_tag;

  longint cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  expect_t expected[$];
  bit bubbles = 1'b0;

  always #1 clk = ~clk;

  fm_nlu #(
      .TAG_W(TAG_W)
  ) dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (in_valid),
      .i_op     (in_op),
      .i_operand(in_operand),
      .i_scalar (in_scalar),
      .i_tag    (in_tag),
      .o_valid  (out_valid),
      .o_result (out_result),
      .o_tag    (out_tag)
  );

  function automatic int unsigned funct6_of(nlu_op_e op);
    case (op)
      NLU_EXP: return 32'(C0_VEXP);
      NLU_RECMUL: return 32'(C0_VRECMUL);
      NLU_RSQRT: return 32'(C0_VRSQRT);
      NLU_RSQRTMUL: return 32'(C0_VRSQRTMUL);
      NLU_GELU: return 32'(C0_VGELU);
      NLU_FEXP: return 32'(C0_VFEXP);
      NLU_FRECMUL: return 32'(C0_VFRECMUL);
      NLU_FRSQRT: return 32'(C0_VFRSQRT);
      NLU_FRSQRTMUL: return 32'(C0_VFRSQRTMUL);
      default: return 32'(C0_VFGELU);
    endcase
  endfunction

  function automatic logic [31:0] model(nlu_op_e op, logic [31:0] operand, logic [31:0] scalar);
    return fm_nlu_op(funct6_of(op), operand, scalar);
  endfunction

  function automatic void fail(string message);
    failed++;
    if (failed <= 20) $display("[%0d] FAIL %s", cycle, message);
  endfunction

  // Monitor and scoreboard
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (out_valid) fail("result during reset");
      expected.delete();
    end else begin
      if (out_valid) begin
        if (expected.size() == 0) begin
          fail($sformatf("unexpected result %08x", out_result));
        end else begin
          expect_t head;
          head = expected.pop_front();
          if (head.due != cycle || head.tag != out_tag || head.result != out_result) begin
            fail($sformatf(
                 "%s operand %08x scalar %08x: got %08x tag %0d at %0d, want %08x tag %0d at %0d",
                 head.op.name(),
                 head.operand,
                 head.scalar,
                 out_result,
                 out_tag,
                 cycle,
                 head.result,
                 head.tag,
                 head.due
                 ));
          end else begin
            passed++;
          end
        end
      end
      if (expected.size() != 0 && expected[0].due < cycle) begin
        fail($sformatf(
             "missing result for %s operand %08x", expected[0].op.name(), expected[0].operand));
        void'(expected.pop_front());
      end
      if (in_valid) begin
        expected.push_back('{cycle + NLU_LATENCY, in_tag, model(in_op, in_operand, in_scalar),
                           in_op, in_operand, in_scalar});
      end
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $display("nlu: watchdog expired");
      $fatal(1, "nlu: %0d passed, %0d failed", passed, failed + 1);
    end
  end

  // Drivers
  task automatic send(nlu_op_e op, logic [31:0] operand, logic [31:0] scalar);
    if (bubbles) begin
      while (($urandom() & 3) == 0) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
    end
    in_valid <= 1'b1;
    in_op <= op;
    in_operand <= operand;
    in_scalar <= scalar;
    in_tag <= in_tag + 1'b1;
    @(posedge clk);
    in_valid <= 1'b0;
  endtask

  task automatic drain();
    in_valid <= 1'b0;
    repeat (NLU_LATENCY + 2) @(posedge clk);
  endtask

  function automatic logic [31:0] sign_extend(logic [15:0] value);
    return {{16{value[15]}}, value};
  endfunction

  // Spec examples, checked against the model and the unit
  task automatic spec_example(string name, nlu_op_e op, logic [31:0] operand, logic [31:0] scalar,
                              logic [31:0] want);
    logic [31:0] got;
    got = model(op, operand, scalar);
    if (got != want) fail($sformatf("model %s: %08x, specification says %08x", name, got, want));
    else passed++;
    send(op, operand, scalar);
  endtask

  // Every 16-bit code of every 16-bit operation, all operations interleaved
  task automatic sweep_16bit();
    logic [31:0] exp_max[8];
    logic [31:0] sums[8];
    logic [31:0] variances[8];
    exp_max = '{
        32'h0,
        32'h7FFF,
        32'h8000,
        32'h0100,
        32'hFFFF_FF00,
        $urandom(),
        $urandom(),
        $urandom()
    };
    sums = '{
        32'h0,
        32'h1,
        32'h8000,
        32'h0080_0000,
        32'hFFFF_FFFF,
        32'h8000_0000,
        $urandom(),
        $urandom() >> 12
    };
    variances = '{
        32'h0,
        32'h1,
        32'h0004_0000,
        32'h8000_0000,
        32'hFFFF_FFFF,
        32'h0001_0000,
        $urandom(),
        $urandom() >> 16
    };
    for (int code = 0; code < 65536; code++) begin
      logic [15:0] value;
      value = 16'(code);
      for (int index = 0; index < 8; index++) begin
        send(NLU_EXP, sign_extend(value), exp_max[index]);
        send(NLU_RECMUL, {16'd0, value}, sums[index]);
        send(NLU_RSQRTMUL, sign_extend(value), variances[index]);
      end
      send(NLU_GELU, sign_extend(value), $urandom());
    end
  endtask

  // Dense 32-bit sample of the inverse square root
  task automatic sweep_rsqrt();
    send(NLU_RSQRT, 32'h0, 32'h0);
    send(NLU_RSQRT, 32'hFFFF_FFFF, 32'h0);
    for (int position = 0; position < 32; position++) begin
      logic [31:0] power;
      power = 32'h1 << position;
      send(NLU_RSQRT, power, $urandom());
      send(NLU_RSQRT, power - 1, $urandom());
      send(NLU_RSQRT, power + 1, $urandom());
    end
    for (int index = 0; index < RSQRT_SWEEP; index++) begin
      logic [31:0] value;
      value = 32'(index) * 32'd4295 + 32'($urandom_range(4294));
      send(NLU_RSQRT, value, 32'h0);
      if (index % 16 == 0) send(NLU_RSQRT, 32'h8000_0000 | $urandom(), 32'h0);
    end
  endtask

  // Corner cases of the specification
  task automatic corner_cases();
    logic [15:0] maximum [3];
    logic [31:0] row_sum;

    // Softmax row whose elements all equal the maximum
    maximum = '{16'h0A00, 16'h7FFF, 16'h8000};
    for (int row = 0; row < 3; row++) begin
      row_sum = 0;
      for (int element = 0; element < 256; element++) begin
        row_sum += model(NLU_EXP, sign_extend(maximum[row]), sign_extend(maximum[row]));
        spec_example("exp of the row maximum", NLU_EXP, sign_extend(maximum[row]), sign_extend(
                     maximum[row]), 32'h8000);
      end
      for (int element = 0; element < 256; element++) begin
        spec_example("all-equal softmax probability", NLU_RECMUL, 32'h8000, row_sum, 32'd128);
      end
    end

    // LayerNorm with zero variance
    spec_example("rsqrt of zero", NLU_RSQRT, 32'h0, 32'h0, 32'hFFFF_FFFF);
    spec_example("zero variance, positive", NLU_RSQRTMUL, 32'h0000_0100, 32'h0, 32'h7FFF);
    spec_example("zero variance, largest", NLU_RSQRTMUL, 32'h0000_7FFF, 32'h0, 32'h7FFF);
    spec_example("zero variance, negative", NLU_RSQRTMUL, sign_extend(16'hFFFB), 32'h0, 32'h8000);
    spec_example("zero variance, smallest", NLU_RSQRTMUL, sign_extend(16'h8000), 32'h0, 32'h8000);
    spec_example("zero variance, zero", NLU_RSQRTMUL, 32'h0, 32'h0, 32'h0);

    // Leading one in the top bit
    spec_example("rsqrt 0x80000000", NLU_RSQRT, 32'h8000_0000, 32'h0, 32'h0001_6A04);
    spec_example("rsqrt of 1.0", NLU_RSQRT, 32'h0001_0000, 32'h0, 32'h00FF_FD00);
    spec_example("rsqrt of 2^-16", NLU_RSQRT, 32'h0000_0001, 32'h0, 32'hFFFD_0000);
    spec_example("rsqrtmul 1.0 by var 4.0", NLU_RSQRTMUL, 32'h0000_0100, 32'h0004_0000, 32'h0200);
    for (int index = 0; index < 64; index++) begin
      logic [31:0] variance;
      variance = 32'h8000_0000 | $urandom();
      send(NLU_RSQRT, variance, 32'h0);
      send(NLU_RSQRTMUL, sign_extend(16'($urandom())), variance);
    end

    // GELU at each breakpoint and at the saturating ends
    for (int index = 0; index < NLU_GELU_SEGMENTS - 1; index++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        send(NLU_GELU, 32'(32'(NLU_GELU_BREAK[index]) + offset), 32'h0);
      end
    end
    spec_example("GELU of -8.0", NLU_GELU, sign_extend(16'h8000), 32'h0, 32'd6);
    spec_example("GELU of the largest code", NLU_GELU, 32'h0000_7FFF, 32'h0, 32'h7FFF);
    spec_example("GELU just below 0", NLU_GELU, sign_extend(16'hFFFF), 32'h0, 32'h0000_FF9E);
    spec_example("GELU of 0", NLU_GELU, 32'h0, 32'h0, 32'h0000_FFD1);

    // Exponential examples
    spec_example("exp of 0", NLU_EXP, 32'h0, 32'h0, 32'h8000);
    spec_example("exp of -1", NLU_EXP, sign_extend(16'hFF00), 32'h0, 32'd12055);
    spec_example("exp of 178 codes", NLU_EXP, 32'd178, 32'h0, 32'hFFFF);
    spec_example("exp underflow edge", NLU_EXP, sign_extend(16'(-2840)), 32'h0, 32'h0);
    spec_example("exp difference saturates low", NLU_EXP, sign_extend(16'h8000), 32'h7FFF, 32'h0);
    spec_example("exp difference saturates high", NLU_EXP, 32'h7FFF, sign_extend(16'h8000),
                 32'hFFFF);
    if (model(NLU_EXP, sign_extend(16'(-2839)), 32'h0) == 0) fail("model exp(-2839 codes) is 0");
    else passed++;

    // Reciprocal examples
    spec_example("recmul by zero", NLU_RECMUL, 32'h0, 32'h0, 32'hFFFF);
    spec_example("recmul v over v", NLU_RECMUL, 32'h4000, 32'h4000, 32'h7FFF);
  endtask

  // Every BF16 code of every floating-point operation, with a few scalars each
  task automatic sweep_bf16();
    logic [31:0] maximums[5];
    logic [31:0] sums[5];
    logic [31:0] variances[5];
    maximums = '{32'h0000_0000, 32'h40A0_0000, 32'hC040_0000, 32'h447A_2000, $urandom()};
    sums = '{F32_ONE, 32'h4040_0000, 32'h4380_0000, 32'h0080_0000, $urandom()};
    variances = '{32'h4080_0000, 32'h3E99_999A, 32'h1E3C_E508, 32'h7F00_0000, $urandom() >> 1};
    for (int code = 0; code < 65536; code++) begin
      logic [31:0] value;
      value = {16'(code), 16'd0};
      for (int index = 0; index < 5; index++) begin
        send(NLU_FEXP, value, maximums[index]);
        send(NLU_FRECMUL, value, sums[index]);
        send(NLU_FRSQRTMUL, value, variances[index]);
      end
      send(NLU_FRSQRT, value, $urandom());
      send(NLU_FGELU, value, $urandom());
    end
  endtask

  // Random FP32 operands, with x and max often close for vfexp
  task automatic random_float(int count);
    for (int index = 0; index < count; index++) begin
      nlu_op_e op;
      logic [31:0] operand;
      logic [31:0] scalar;
      op = FLOAT_OPS[$urandom_range(4)];
      operand = $urandom();
      scalar = $urandom();
      unique case ($urandom_range(
          3
      ))
        0: scalar = {operand[31:23], scalar[22:0]};
        1: operand = {operand[31], 8'($urandom_range(110, 140)), operand[22:0]};
        2: scalar = FLOAT_CORNERS[$urandom_range(25)];
        default: ;
      endcase
      send(op, operand, scalar);
    end
  endtask

  // Special results: every pair of corner operands
  task automatic float_corners();
    for (int first = 0; first < 26; first++) begin
      for (int second = 0; second < 26; second++) begin
        send(NLU_FEXP, FLOAT_CORNERS[first], FLOAT_CORNERS[second]);
        send(NLU_FRECMUL, FLOAT_CORNERS[first], FLOAT_CORNERS[second]);
        send(NLU_FRSQRTMUL, FLOAT_CORNERS[first], FLOAT_CORNERS[second]);
      end
      send(NLU_FRSQRT, FLOAT_CORNERS[first], 32'h0);
      send(NLU_FGELU, FLOAT_CORNERS[first], 32'h0);
    end

    // Softmax with a row maximum, zero variance, and the listed special results
    spec_example("vfexp of the row maximum", NLU_FEXP, 32'h4120_0000, 32'h4120_0000, F32_ONE);
    spec_example("vfexp of -1", NLU_FEXP, 32'hBF80_0000, 32'h0, 32'h3EBC_0000);
    spec_example("vfexp cuts before it rounds", NLU_FEXP, 32'h0, 32'h3B00_1000, F32_ONE);
    spec_example("vfexp cut of a large pair", NLU_FEXP, 32'h4380_0040, 32'h4348_0001, 32'h67DE_0000);
    spec_example("vfexp overflow edge", NLU_FEXP, 32'h42B1_7200, 32'h0, F32_INFINITY);
    spec_example("vfexp smallest normal", NLU_FEXP, 32'hC2AE_AC00, 32'h0, 32'h0080_0000);
    spec_example("vfexp underflow edge", NLU_FEXP, 32'hC2AE_AE00, 32'h0, 32'h0);
    spec_example("vfexp inf - inf", NLU_FEXP, F32_INFINITY, F32_INFINITY, F32_NAN);
    spec_example("vfexp -inf - -inf", NLU_FEXP, F32_MINUS_INFINITY, F32_MINUS_INFINITY, F32_NAN);
    spec_example("vfexp of +inf", NLU_FEXP, F32_INFINITY, 32'h4120_0000, F32_INFINITY);
    spec_example("vfexp max -inf", NLU_FEXP, 32'h4120_0000, F32_MINUS_INFINITY, F32_INFINITY);
    spec_example("vfexp of -inf", NLU_FEXP, F32_MINUS_INFINITY, 32'h4120_0000, 32'h0);
    spec_example("vfexp max +inf", NLU_FEXP, 32'h4120_0000, F32_INFINITY, 32'h0);
    spec_example("vfexp NaN max", NLU_FEXP, 32'h0, 32'hFFC0_0001, F32_NAN);
    spec_example("vfrecmul 1 / 256", NLU_FRECMUL, F32_ONE, 32'h4380_0000, 32'h3B80_0000);
    spec_example("vfrecmul v / v", NLU_FRECMUL, 32'h4040_0000, 32'h4040_0000, F32_ONE);
    spec_example("vfrecmul 0 / 0", NLU_FRECMUL, F32_MINUS_ZERO, 32'h0, F32_NAN);
    spec_example("vfrecmul inf / inf", NLU_FRECMUL, F32_INFINITY, F32_MINUS_INFINITY, F32_NAN);
    spec_example("vfrecmul by -0", NLU_FRECMUL, F32_ONE, F32_MINUS_ZERO, F32_MINUS_INFINITY);
    spec_example("vfrecmul by subnormal", NLU_FRECMUL, 32'hBF80_0000, 32'h0000_0001,
                 F32_MINUS_INFINITY);
    spec_example("vfrecmul by -inf", NLU_FRECMUL, F32_ONE, F32_MINUS_INFINITY, F32_MINUS_ZERO);
    spec_example("vfrecmul of -0", NLU_FRECMUL, F32_MINUS_ZERO, F32_ONE, F32_MINUS_ZERO);
    spec_example("vfrecmul overflow", NLU_FRECMUL, 32'h7F00_0000, 32'h0080_0000, F32_INFINITY);
    spec_example("vfrecmul underflow", NLU_FRECMUL, 32'h0080_0000, 32'h4000_0000, 32'h0);
    spec_example("vfrsqrt of 1", NLU_FRSQRT, F32_ONE, 32'h0, F32_ONE);
    spec_example("vfrsqrt of 4", NLU_FRSQRT, 32'h4080_0000, 32'h0, 32'h3F00_0000);
    spec_example("vfrsqrt of 0.25", NLU_FRSQRT, 32'h3E80_0000, 32'h0, 32'h4000_0000);
    spec_example("vfrsqrt of 2", NLU_FRSQRT, 32'h4000_0000, 32'h0, 32'h3F35_0000);
    spec_example("vfrsqrt of +0", NLU_FRSQRT, 32'h0, 32'h0, F32_INFINITY);
    spec_example("vfrsqrt of -0", NLU_FRSQRT, F32_MINUS_ZERO, 32'h0, F32_MINUS_INFINITY);
    spec_example("vfrsqrt of -1", NLU_FRSQRT, 32'hBF80_0000, 32'h0, F32_NAN);
    spec_example("vfrsqrt of -inf", NLU_FRSQRT, F32_MINUS_INFINITY, 32'h0, F32_NAN);
    spec_example("vfrsqrt of +inf", NLU_FRSQRT, F32_INFINITY, 32'h0, 32'h0);
    spec_example("vfrsqrtmul 1 by var 4", NLU_FRSQRTMUL, F32_ONE, 32'h4080_0000, 32'h3F00_0000);
    spec_example("vfrsqrtmul -2 by var 0.5", NLU_FRSQRTMUL, 32'hC000_0000, 32'h3F00_0000,
                 32'hC035_0000);
    spec_example("vfrsqrtmul zero variance", NLU_FRSQRTMUL, 32'hBF80_0000, 32'h0,
                 F32_MINUS_INFINITY);
    spec_example("vfrsqrtmul zero by zero variance", NLU_FRSQRTMUL, 32'h0, 32'h0, F32_NAN);
    spec_example("vfrsqrtmul negative variance", NLU_FRSQRTMUL, F32_ONE, 32'hBF80_0000, F32_NAN);
    spec_example("vfrsqrtmul inf by inf", NLU_FRSQRTMUL, F32_MINUS_INFINITY, F32_INFINITY, F32_NAN);
    spec_example("vfrsqrtmul by +inf", NLU_FRSQRTMUL, 32'hBF80_0000, F32_INFINITY, F32_MINUS_ZERO);
    spec_example("vfrsqrtmul of -inf", NLU_FRSQRTMUL, F32_MINUS_INFINITY, F32_ONE,
                 F32_MINUS_INFINITY);
    spec_example("vfgelu of 0", NLU_FGELU, 32'h0, 32'h0, 32'hBC3E_0000);
    spec_example("vfgelu of a subnormal", NLU_FGELU, 32'h807F_FFFF, 32'h0, 32'hBC3E_0000);
    spec_example("vfgelu of 1", NLU_FGELU, F32_ONE, 32'h0, 32'h3F5D_0000);
    spec_example("vfgelu of -3", NLU_FGELU, 32'hC040_0000, 32'h0, 32'hBA01_0000);
    spec_example("vfgelu below -3", NLU_FGELU, 32'hC040_0001, 32'h0, 32'h0);
    spec_example("vfgelu of 3", NLU_FGELU, 32'h4040_0000, 32'h0, 32'h4040_0000);
    spec_example("vfgelu rounds to inf", NLU_FGELU, 32'h7F7F_8000, 32'h0, F32_INFINITY);
    spec_example("vfgelu of +inf", NLU_FGELU, F32_INFINITY, 32'h0, F32_INFINITY);
    spec_example("vfgelu of -inf", NLU_FGELU, F32_MINUS_INFINITY, 32'h0, 32'h0);
    spec_example("vfgelu of NaN", NLU_FGELU, 32'hFF80_0001, 32'h0, F32_NAN);

    // GELU on both sides of each breakpoint, in FP32 steps
    foreach (NLU_GELU_BREAK[index]) begin
      shortreal breakpoint;
      logic [31:0] bits;
      breakpoint = shortreal'(NLU_GELU_BREAK[index]) / 4096.0;
      bits = $shortrealtobits(breakpoint);
      for (int offset = -2; offset <= 2; offset++) send(NLU_FGELU, bits + 32'(offset), 32'h0);
    end
  endtask

  // Random elements of random operations
  task automatic random_mix(int count);
    for (int index = 0; index < count; index++) begin
      nlu_op_e op;
      logic [31:0] operand;
      logic [31:0] scalar;
      op = ALL_OPS[$urandom_range(9)];
      operand = $urandom();
      scalar = $urandom();
      if ($urandom_range(3) == 0) scalar = scalar >> $urandom_range(31);
      if ($urandom_range(7) == 0) scalar = 0;
      send(op, operand, scalar);
    end
  endtask

  // Reset with elements in flight, then an element in the first cycle after it
  task automatic reset_in_flight(int rounds);
    for (int round = 0; round < rounds; round++) begin
      bubbles = 1'b0;
      random_mix($urandom_range(1, 2 * NLU_LATENCY));
      rst_n <= 1'b0;
      in_valid <= 1'b0;
      repeat ($urandom_range(1, 3)) @(posedge clk);
      rst_n <= 1'b1;
      random_mix($urandom_range(1, 3));
      drain();
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    corner_cases();
    drain();
    sweep_16bit();
    drain();
    sweep_rsqrt();
    drain();
    float_corners();
    drain();
    sweep_bf16();
    drain();
    random_float(FLOAT_RANDOM);
    drain();
    bubbles = 1'b1;
    random_mix(RANDOM_ELEMENTS);
    drain();
    reset_in_flight(40);
    drain();

    if (expected.size() != 0) fail($sformatf("%0d results never came", expected.size()));
    $display("nlu: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "nlu: failures");
    $finish;
  end

endmodule
