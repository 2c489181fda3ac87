// Floating-point datapath and pipelined adder testbench, checked bit for bit against the C++ model
module tb_vfpu;
  import fm_pkg::*;
  import fm_vector_pkg::*;
  import tb_vfpu_pkg::*;

  import "DPI-C" function int unsigned fm_fp_element(
    input int unsigned funct6,
    input int unsigned cvt,
    input int unsigned vs2,
    input int unsigned op1,
    input int unsigned vd
  );
  import "DPI-C" function int unsigned fm_fp_add(
    input int unsigned a,
    input int unsigned b
  );

  localparam int VFPU_LATENCY = MUL_STAGES - 1;
  localparam int OPS = int'(FPU_I32_TO_F32) + 1;
  localparam int WATCHDOG_CYCLES = 20_000_000;
  localparam int RANDOM_ELEMENTS = 400_000;
  localparam int RANDOM_SUMS = 200_000;
  localparam int RESET_ROUNDS = 40;
  localparam int FAILURES_SHOWN = 60;
  localparam int FAILURES_SHOWN_PER_OP = 8;

  // Operands of every class, FP32 and BF16
  localparam logic [31:0] F32_VALUES[28] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h0000_0001,
      32'h8000_0001,
      32'h0040_0000,
      32'h807F_FFFF,
      32'h0080_0000,
      32'h8080_0000,
      32'h0080_0001,
      32'h0100_0000,
      32'h3F80_0000,
      32'hBF80_0000,
      32'h3FC0_0000,
      32'hC049_0FDB,
      32'h3380_0000,
      32'h4B80_0001,
      32'h7F00_0000,
      32'h7F7F_FFFF,
      32'hFF7F_FFFF,
      32'h7F7F_FFFE,
      32'h7F80_0000,
      32'hFF80_0000,
      32'h7FC0_0000,
      32'hFFC0_0000,
      32'h7F80_0001,
      32'h7FBF_FFFF,
      32'hFFFF_FFFF,
      32'h7FC0_0001
  };
  localparam logic [15:0] BF16_VALUES[18] = '{
      16'h0000,
      16'h8000,
      16'h0001,
      16'h807F,
      16'h0080,
      16'h8080,
      16'h0081,
      16'h3F80,
      16'hBF80,
      16'h3FC0,
      16'hC049,
      16'h7F7F,
      16'hFF7F,
      16'h7F80,
      16'hFF80,
      16'h7FC0,
      16'hFFC0,
      16'h7F81
  };

  // Addends of the FP8 dot products
  localparam logic [31:0] DOT4_ADDENDS[8] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h3F80_0000,
      32'hBF80_0000,
      32'h3580_0000,
      32'h4B80_0000,
      32'hCF80_0000,
      32'h0080_0000
  };

  // FP8 formats by their E5M2 flag
  localparam bit FORMATS[2] = '{1'b0, 1'b1};

  // Sums at the top of the FP32 range
  localparam logic [31:0] TOP_ADDENDS[5] = '{
      32'h7300_0000,
      32'h72FF_FFFF,
      32'h7300_0001,
      32'h7F7F_FFFF,
      32'h7F00_0000
  };

  // Conversions to and from int32 at their limits
  localparam logic [31:0] I32_LIMITS[19] = '{
      32'h0000_0000,
      32'h0000_0001,
      32'h3F00_0000,
      32'h3FC0_0000,
      32'h4020_0000,
      32'h4060_0000,
      32'h3EFF_FFFF,
      32'h3F00_0001,
      32'h4EFF_FFFF,
      32'h4F00_0000,
      32'h4F00_0001,
      32'h7F7F_FFFF,
      32'h7F80_0000,
      32'h7FC0_0000,
      32'h7F80_0001,
      32'h4B00_0001,
      32'h4AFF_FFFF,
      32'h4B7F_FFFF,
      32'h3F7F_FFFF
  };
  localparam logic [31:0] INTEGER_LIMITS[16] = '{
      32'h0000_0000,
      32'h0000_0001,
      32'hFFFF_FFFF,
      32'h7FFF_FFFF,
      32'h8000_0000,
      32'h8000_0001,
      32'h00FF_FFFF,
      32'h0100_0000,
      32'h0100_0001,
      32'h0100_0003,
      32'h0100_0002,
      32'hFEFF_FFFF,
      32'hFEFF_FFFD,
      32'h7FFF_FF80,
      32'h7FFF_FFC0,
      32'h7FFF_FF40
  };

  typedef struct {
    fpu_op_e op;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
  } element_t;

  typedef struct {
    string name;
    element_t element;
    logic [31:0] want;
  } example_t;

  typedef struct {
    longint due;
    fpu_op_e op;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] result;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_n_q = 1'b0;

  logic fpu_valid = 1'b0;
  fpu_op_e fpu_op = FPU_ADD;
  logic [31:0] fpu_a = '0;
  logic [31:0] fpu_b = '0;
  logic [31:0] fpu_c = '0;
  logic fpu_out_valid;
  logic [31:0] fpu_result;

  logic add_valid = 1'b0;
  logic [31:0] add_a = '0;
  logic [31:0] add_b = '0;
  logic add_out_valid;
  logic [31:0] add_sum;

  longint cycle = 0;
  int unsigned seed = 1;
  int unsigned failures_shown = FAILURES_SHOWN;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned failed_of_op[OPS];
  int unsigned sent_of_op[OPS];
  int unsigned operand_classes[OPS][CLASSES];
  int unsigned addend_classes[OPS][CLASSES];
  int unsigned sums_sent = 0;
  int unsigned sum_classes[CLASSES];
  example_t examples[$];
  element_t pending[$];
  element_t pending_sums[$];
  expect_t fpu_expected[$];
  expect_t add_expected[$];
  bit bubbles = 1'b0;
  logic [31:0] fpu_last;
  bit fpu_last_known = 1'b0;
  logic [31:0] add_last;
  bit add_last_known = 1'b0;

  always #1 clk = ~clk;

  fm_vfpu dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (fpu_valid),
      .i_op    (fpu_op),
      .i_a     (fpu_a),
      .i_b     (fpu_b),
      .i_c     (fpu_c),
      .o_valid (fpu_out_valid),
      .o_result(fpu_result)
  );

  fm_vfadd adder (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(add_valid),
      .i_a    (add_a),
      .i_b    (add_b),
      .o_valid(add_out_valid),
      .o_sum  (add_sum)
  );

  // Model
  function automatic int unsigned funct6_of(fpu_op_e op);
    case (op)
      FPU_ADD: return 32'(C0_VFADD);
      FPU_SUB: return 32'(C0_VFSUB);
      FPU_MUL: return 32'(C0_VFMUL);
      FPU_MIN: return 32'(C0_VFMIN);
      FPU_MAX: return 32'(C0_VFMAX);
      FPU_MACC: return 32'(C0_VFMACC);
      FPU_DOT2: return 32'(C0_VFDOT2);
      FPU_DOT4_E4M3: return 32'(C0_VFDOT4_E4M3);
      FPU_DOT4_E5M2: return 32'(C0_VFDOT4_E5M2);
      default: return 32'(C0_VFCVT);
    endcase
  endfunction

  function automatic int unsigned cvt_of(fpu_op_e op);
    case (op)
      FPU_F32_TO_BF16: return 32'(CVT_F32_TO_BF16);
      FPU_BF16_TO_F32: return 32'(CVT_BF16_TO_F32);
      FPU_F32_TO_E4M3: return 32'(CVT_F32_TO_E4M3);
      FPU_E4M3_TO_F32: return 32'(CVT_E4M3_TO_F32);
      FPU_F32_TO_E5M2: return 32'(CVT_F32_TO_E5M2);
      FPU_E5M2_TO_F32: return 32'(CVT_E5M2_TO_F32);
      FPU_F32_TO_I32: return 32'(CVT_F32_TO_I32);
      FPU_I32_TO_F32: return 32'(CVT_I32_TO_F32);
      default: return 0;
    endcase
  endfunction

  function automatic logic [31:0] model(fpu_op_e op, logic [31:0] a, logic [31:0] b,
                                        logic [31:0] c);
    return fm_fp_element(funct6_of(op), cvt_of(op), a, b, c);
  endfunction

  function automatic void fail(string message);
    failed++;
    if (failed <= failures_shown) $display("[%0d] FAIL %s (seed %0d)", cycle, message, seed);
  endfunction

  function automatic void fail_element(expect_t head, logic [31:0] result, string what);
    int op;
    op = int'(head.op);
    failed_of_op[op]++;
    failed++;
    if (failed <= failures_shown || failed_of_op[op] <= FAILURES_SHOWN_PER_OP) begin
      $display(
          "[%0d] FAIL vfpu %s a %08x b %08x c %08x: %s %08x, model %08x, issued at %0d (seed %0d)",
          cycle, head.op.name(), head.a, head.b, head.c, what, result, head.result,
          head.due - longint'(VFPU_LATENCY), seed);
    end
  endfunction

  // Datapath monitor and scoreboard
  always @(posedge clk) begin
    cycle   <= cycle + 1;
    rst_n_q <= rst_n;
    if (!rst_n) begin
      // A result due in the first cycle of a reset may still leave, since the
      // reset is synchronous. The first cycle of the run shows the random
      // initial state.
      if (fpu_out_valid && cycle != 0) begin
        if (rst_n_q && fpu_expected.size() != 0 && fpu_expected[0].due == cycle) begin
          expect_t head;
          head = fpu_expected.pop_front();
          if (head.result != fpu_result) fail_element(head, fpu_result, "got");
          else passed++;
        end else begin
          fail($sformatf("vfpu result %08x during reset", fpu_result));
        end
      end
      fpu_expected.delete();
      fpu_last_known = 1'b0;
    end else begin
      if (fpu_out_valid) begin
        if (fpu_expected.size() == 0) begin
          fail($sformatf("vfpu result %08x with no element in flight", fpu_result));
        end else begin
          expect_t head;
          head = fpu_expected.pop_front();
          if (head.due != cycle) begin
            fail_element(head, fpu_result, $sformatf(
                         "result %0d cycles after issue,", cycle - head.due + longint'(VFPU_LATENCY)
                         ));
          end else if (head.result != fpu_result) begin
            fail_element(head, fpu_result, "got");
          end else begin
            passed++;
          end
        end
        fpu_last = fpu_result;
        fpu_last_known = 1'b1;
      end else if (fpu_last_known && fpu_result != fpu_last) begin
        fail($sformatf(
             "vfpu o_result changed from %08x to %08x with no result valid", fpu_last, fpu_result));
        fpu_last = fpu_result;
      end
      if (fpu_expected.size() != 0 && fpu_expected[0].due < cycle) begin
        fail_element(fpu_expected[0], 32'h0, "no result, o_valid missing");
        void'(fpu_expected.pop_front());
      end
      if (fpu_valid) begin
        fpu_expected.push_back('{cycle + longint'(VFPU_LATENCY), fpu_op, fpu_a, fpu_b, fpu_c,
                               model(fpu_op, fpu_a, fpu_b, fpu_c)});
      end
    end
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $display("vfpu: watchdog expired");
      $fatal(1, "vfpu: %0d passed, %0d failed", passed, failed + 1);
    end
  end

  // Adder monitor and scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      if (add_out_valid && cycle != 0) begin
        if (rst_n_q && add_expected.size() != 0 && add_expected[0].due == cycle) begin
          expect_t head;
          head = add_expected.pop_front();
          if (head.result != add_sum) begin
            fail($sformatf(
                 "vfadd a %08x b %08x: got %08x, model %08x", head.a, head.b, add_sum, head.result
                 ));
          end else begin
            passed++;
          end
        end else begin
          fail($sformatf("vfadd sum %08x during reset", add_sum));
        end
      end
      add_expected.delete();
      add_last_known = 1'b0;
    end else begin
      if (add_out_valid) begin
        if (add_expected.size() == 0) begin
          fail($sformatf("vfadd sum %08x with no addition in flight", add_sum));
        end else begin
          expect_t head;
          head = add_expected.pop_front();
          if (head.due != cycle || head.result != add_sum) begin
            fail($sformatf(
                 "vfadd a %08x b %08x: got %08x at %0d, model %08x at %0d",
                 head.a,
                 head.b,
                 add_sum,
                 cycle,
                 head.result,
                 head.due
                 ));
          end else begin
            passed++;
          end
        end
        add_last = add_sum;
        add_last_known = 1'b1;
      end else if (add_last_known && add_sum != add_last) begin
        fail($sformatf("vfadd o_sum changed from %08x to %08x with no sum valid", add_last, add_sum
             ));
        add_last = add_sum;
      end
      if (add_expected.size() != 0 && add_expected[0].due < cycle) begin
        fail($sformatf(
             "vfadd a %08x b %08x: no sum, model %08x at %0d",
             add_expected[0].a,
             add_expected[0].b,
             add_expected[0].result,
             add_expected[0].due
             ));
        void'(add_expected.pop_front());
      end
      if (add_valid) begin
        logic [31:0] sum;
        sum = fm_fp_add(add_a, add_b);
        if (sum != model(FPU_ADD, add_a, add_b, 32'h0)) begin
          fail($sformatf(
               "model fm_fp_add(%08x, %08x) = %08x, vfadd element gives %08x",
               add_a,
               add_b,
               sum,
               model(
                   FPU_ADD, add_a, add_b, 32'h0
               )
               ));
        end
        add_expected.push_back('{cycle + longint'(FADD_LATENCY), FPU_ADD, add_a, add_b, 32'h0, sum
                               });
      end
    end
  end

  // Operand classes sent, for the log
  function automatic void count(fpu_op_e op, logic [31:0] a, logic [31:0] b, logic [31:0] c);
    int index;
    index = int'(op);
    sent_of_op[index]++;
    case (op)
      FPU_ADD, FPU_SUB, FPU_MUL, FPU_MIN, FPU_MAX: begin
        operand_classes[index][f32_class(a)]++;
        operand_classes[index][f32_class(b)]++;
      end
      FPU_MACC: begin
        operand_classes[index][f32_class(a)]++;
        operand_classes[index][f32_class(b)]++;
        addend_classes[index][f32_class(c)]++;
      end
      FPU_DOT2: begin
        for (int k = 0; k < 2; k++) begin
          operand_classes[index][bf16_class(a[16*k+:16])]++;
          operand_classes[index][bf16_class(b[16*k+:16])]++;
        end
        addend_classes[index][f32_class(c)]++;
      end
      FPU_DOT4_E4M3, FPU_DOT4_E5M2: begin
        for (int k = 0; k < 4; k++) begin
          if (op == FPU_DOT4_E4M3) begin
            operand_classes[index][e4m3_class(a[8*k+:8])]++;
            operand_classes[index][e4m3_class(b[8*k+:8])]++;
          end else begin
            operand_classes[index][e5m2_class(a[8*k+:8])]++;
            operand_classes[index][e5m2_class(b[8*k+:8])]++;
          end
        end
        addend_classes[index][f32_class(c)]++;
      end
      FPU_BF16_TO_F32: operand_classes[index][bf16_class(a[15:0])]++;
      FPU_E4M3_TO_F32: operand_classes[index][e4m3_class(a[7:0])]++;
      FPU_E5M2_TO_F32: operand_classes[index][e5m2_class(a[7:0])]++;
      FPU_I32_TO_F32: operand_classes[index][a==0?CLASS_ZERO : CLASS_NORMAL]++;
      default: operand_classes[index][f32_class(a)]++;
    endcase
  endfunction

  // Drivers. Idle inputs carry random values, which the units must not take.
  // A stream ends with an idle call, and an input gets at most one nonblocking
  // assignment per time step. Where an idle assignment after an edge met the
  // next element's in the same step, Verilator kept the idle values.
  task automatic idle_fpu();
    fpu_valid <= 1'b0;
    fpu_op <= fpu_op_e'($urandom_range(OPS - 1));
    fpu_a <= $urandom();
    fpu_b <= $urandom();
    fpu_c <= $urandom();
  endtask

  task automatic idle_add();
    add_valid <= 1'b0;
    add_a <= $urandom();
    add_b <= $urandom();
  endtask

  task automatic send(fpu_op_e op, logic [31:0] a, logic [31:0] b, logic [31:0] c);
    if (bubbles) begin
      while (($urandom() & 3) == 0) begin
        idle_fpu();
        @(posedge clk);
      end
    end
    fpu_valid <= 1'b1;
    fpu_op <= op;
    fpu_a <= a;
    fpu_b <= b;
    fpu_c <= c;
    count(op, a, b, c);
    @(posedge clk);
  endtask

  task automatic send_add(logic [31:0] a, logic [31:0] b);
    if (bubbles) begin
      while (($urandom() & 3) == 0) begin
        idle_add();
        @(posedge clk);
      end
    end
    add_valid <= 1'b1;
    add_a <= a;
    add_b <= b;
    sums_sent++;
    sum_classes[f32_class(a)]++;
    sum_classes[f32_class(b)]++;
    @(posedge clk);
  endtask

  task automatic drain();
    repeat (VFPU_LATENCY + FADD_LATENCY + 2) @(posedge clk);
  endtask

  // Directed cases wait in a queue, so that each driver is expanded once
  function automatic void queue_element(fpu_op_e op, logic [31:0] a, logic [31:0] b,
                                        logic [31:0] c);
    pending.push_back('{op, a, b, c});
  endfunction

  function automatic void queue_sum(logic [31:0] a, logic [31:0] b);
    pending_sums.push_back('{FPU_ADD, a, b, 32'h0});
  endfunction

  task automatic send_pending();
    while (pending.size() != 0) begin
      element_t element;
      element = pending.pop_front();
      send(element.op, element.a, element.b, element.c);
    end
    idle_fpu();
  endtask

  task automatic send_pending_sums();
    while (pending_sums.size() != 0) begin
      element_t element;
      element = pending_sums.pop_front();
      send_add(element.a, element.b);
    end
    idle_add();
  endtask

  // Random operands
  function automatic logic [31:0] random_f32();
    logic sign;
    sign = 1'($urandom());
    case ($urandom_range(
        99
    )) inside
      [0 : 3]:   return {sign, 31'd0};
      [4 : 7]:   return {sign, 8'h00, 23'($urandom_range(1, 32'h7F_FFFF))};
      [8 : 10]:  return {sign, 8'hFF, 23'd0};
      [11 : 14]: return {sign, 8'hFF, 23'($urandom_range(1, 32'h7F_FFFF))};
      [15 : 19]: return {sign, 8'($urandom_range(1, 3)), 23'($urandom())};
      [20 : 24]: return {sign, 8'($urandom_range(252, 254)), 23'($urandom())};
      [25 : 34]: return {sign, 8'($urandom_range(124, 130)), 23'($urandom()) & 23'h7F_0000};
      [35 : 69]: return {sign, 8'($urandom_range(100, 154)), 23'($urandom())};
      default:   return {sign, 8'($urandom_range(1, 254)), 23'($urandom())};
    endcase
  endfunction

  // A finite value within about 30 binades of another, or its negation
  function automatic logic [31:0] random_near(logic [31:0] value);
    int exponent;
    case ($urandom_range(
        9
    ))
      0: return value ^ 32'h8000_0000;
      1: return value;
      2: return (value ^ 32'h8000_0000) + 32'($urandom_range(2)) - 1;
      default: begin
        exponent = int'(value[30:23]) + $urandom_range(60) - 30;
        if (exponent < 1) exponent = 1;
        if (exponent > 254) exponent = 254;
        return {1'($urandom()), 8'(exponent), 23'($urandom())};
      end
    endcase
  endfunction

  function automatic logic [15:0] random_bf16();
    return 16'(random_f32() >> 16);
  endfunction

  // FP32 value of an FP8 code, which FP32 holds exactly
  function automatic logic [31:0] fp8_f32(logic [7:0] code, bit e5m2);
    return real_f32(e5m2 ? e5m2_real(code) : e4m3_real(code));
  endfunction

  function automatic bit fp8_finite(logic [7:0] code, bit e5m2);
    return e5m2 ? code[6:2] != 5'h1F : code[6:0] != 7'h7F;
  endfunction

  // The model against the numeric rules on a few worked examples, then the unit
  function automatic void rule_example(string name, fpu_op_e op, logic [31:0] a, logic [31:0] b,
                                       logic [31:0] c, logic [31:0] want);
    examples.push_back('{name, '{op, a, b, c}, want});
  endfunction

  function automatic void check_examples();
    while (examples.size() != 0) begin
      example_t example;
      logic [31:0] got;
      example = examples.pop_front();
      got = model(example.element.op, example.element.a, example.element.b, example.element.c);
      if (got != example.want) begin
        fail($sformatf(
             "model %s: %s a %08x b %08x c %08x gives %08x, the rules give %08x",
             example.name,
             example.element.op.name(),
             example.element.a,
             example.element.b,
             example.element.c,
             got,
             example.want
             ));
      end else begin
        passed++;
      end
      pending.push_back(example.element);
    end
  endfunction

  function automatic void rule_examples();
    rule_example("tie to even below", FPU_ADD, 32'h3F80_0000, 32'h3380_0000, '0, 32'h3F80_0000);
    rule_example("tie to even above", FPU_ADD, 32'h3F80_0000, 32'h3440_0000, '0, 32'h3F80_0002);
    rule_example("tiny product rounds up to 2^-126", FPU_MUL, 32'h3F00_03E8, 32'h00FF_F830, '0,
                 32'h0080_0000);
    rule_example("tiny product rounds below 2^-126", FPU_MUL, 32'h3F00_05DC, 32'h00FF_F448, '0,
                 32'h0000_0000);
    rule_example("negative tiny product", FPU_MUL, 32'hBF00_05DC, 32'h00FF_F448, '0, 32'h8000_0000);
    rule_example("rounds up to infinity", FPU_ADD, 32'h7F7F_FFFF, 32'h7300_0000, '0, 32'h7F80_0000);
    rule_example("stays at the largest", FPU_ADD, 32'h7F7F_FFFF, 32'h72FF_FFFF, '0, 32'h7F7F_FFFF);
    rule_example("cancellation", FPU_ADD, 32'h3FC0_0000, 32'hBFC0_0000, '0, 32'h0000_0000);
    rule_example("negative zeros", FPU_ADD, 32'h8000_0000, 32'h8000_0000, '0, 32'h8000_0000);
    rule_example("-0 minus +0", FPU_SUB, 32'h8000_0000, 32'h0000_0000, '0, 32'h8000_0000);
    rule_example("subnormal read as zero", FPU_ADD, 32'h807F_FFFF, 32'h8000_0000, '0,
                 32'h8000_0000);
    rule_example("NaN is canonical", FPU_MUL, 32'hFF80_0001, 32'h3F80_0000, '0, 32'h7FC0_0000);
    rule_example("infinity minus infinity", FPU_SUB, 32'h7F80_0000, 32'h7F80_0000, '0,
                 32'h7FC0_0000);
    rule_example("fma of 0 x inf", FPU_MACC, 32'h0000_0000, 32'h7F80_0000, 32'h3F80_0000,
                 32'h7FC0_0000);
    rule_example("fma of subnormal x inf", FPU_MACC, 32'h7F80_0000, 32'h8000_0001, 32'h3F80_0000,
                 32'h7FC0_0000);
    rule_example("fma rounds once", FPU_MACC, 32'h3F80_0800, 32'h3F80_0800, 32'hBF80_1000,
                 32'h3380_0000);
    rule_example("fmin of one NaN", FPU_MIN, 32'h7FC0_0000, 32'hBF80_0000, '0, 32'hBF80_0000);
    rule_example("fmax of two NaNs", FPU_MAX, 32'hFF80_0001, 32'h7FC0_0001, '0, 32'h7FC0_0000);
    rule_example("fmin of zeros", FPU_MIN, 32'h0000_0000, 32'h8000_0000, '0, 32'h8000_0000);
    rule_example("fmax of zeros", FPU_MAX, 32'h8000_0000, 32'h0000_0000, '0, 32'h0000_0000);
    rule_example("fmin of a flushed subnormal", FPU_MIN, 32'h0000_0000, 32'h8000_0001, '0,
                 32'h8000_0000);
    rule_example("vfdot2 first step rounds", FPU_DOT2, 32'hCB80_3F80, 32'h3F80_3F81, 32'h4B80_0000,
                 32'h4000_0000);
    rule_example("vfdot4 all negative zeros", FPU_DOT4_E4M3, 32'h8080_8080, 32'h0000_0000,
                 32'h8000_0000, 32'h8000_0000);
    rule_example("vfdot4 one positive zero", FPU_DOT4_E4M3, 32'h8080_8000, 32'h0000_0000,
                 32'h8000_0000, 32'h0000_0000);
    rule_example("vfdot4 E5M2 negative zeros", FPU_DOT4_E5M2, 32'h0000_0000, 32'h8080_8080,
                 32'h8000_0000, 32'h8000_0000);
    rule_example("vfdot4 E5M2 largest sum", FPU_DOT4_E5M2, 32'h7B7B_7B7B, 32'h7B7B_7B7B, '0,
                 32'h5044_0000);
    rule_example("vfdot4 E5M2 inf minus inf", FPU_DOT4_E5M2, 32'h0000_FC7C, 32'h0000_3C3C, '0,
                 32'h7FC0_0000);
    rule_example("vfdot4 E4M3 tie", FPU_DOT4_E4M3, 32'h0000_0038, 32'h0000_0038, 32'h4B80_0000,
                 32'h4B80_0000);
    rule_example("vfdot4 E4M3 NaN code", FPU_DOT4_E4M3, 32'h7F00_0000, 32'h0000_0000, '0,
                 32'h7FC0_0000);
    rule_example("F32 to I32 2.5", FPU_F32_TO_I32, 32'h4020_0000, '0, '0, 32'h0000_0002);
    rule_example("F32 to I32 3.5", FPU_F32_TO_I32, 32'h4060_0000, '0, '0, 32'h0000_0004);
    rule_example("F32 to I32 -2.5", FPU_F32_TO_I32, 32'hC020_0000, '0, '0, 32'hFFFF_FFFE);
    rule_example("F32 to I32 2^31", FPU_F32_TO_I32, 32'h4F00_0000, '0, '0, 32'h7FFF_FFFF);
    rule_example("F32 to I32 -2^31", FPU_F32_TO_I32, 32'hCF00_0000, '0, '0, 32'h8000_0000);
    rule_example("F32 to I32 below -2^31", FPU_F32_TO_I32, 32'hCF00_0001, '0, '0, 32'h8000_0000);
    rule_example("F32 to I32 NaN", FPU_F32_TO_I32, 32'hFFC0_0000, '0, '0, 32'h7FFF_FFFF);
    rule_example("I32 to F32 tie to even", FPU_I32_TO_F32, 32'h0100_0001, '0, '0, 32'h4B80_0000);
    rule_example("I32 to F32 tie up", FPU_I32_TO_F32, 32'h0100_0003, '0, '0, 32'h4B80_0002);
    rule_example("I32 to F32 largest", FPU_I32_TO_F32, 32'h7FFF_FFFF, '0, '0, 32'h4F00_0000);
    rule_example("F32 to E4M3 largest", FPU_F32_TO_E4M3, 32'h43E0_0000, '0, '0, 32'h0000_007E);
    rule_example("F32 to E4M3 tie at 464", FPU_F32_TO_E4M3, 32'h43E8_0000, '0, '0, 32'h0000_007E);
    rule_example("F32 to E4M3 -inf", FPU_F32_TO_E4M3, 32'hFF80_0000, '0, '0, 32'h0000_00FE);
    rule_example("F32 to E4M3 NaN", FPU_F32_TO_E4M3, 32'h7F80_0001, '0, '0, 32'h0000_007F);
    rule_example("F32 to E4M3 half of smallest", FPU_F32_TO_E4M3, 32'hBA80_0000, '0, '0,
                 32'h0000_0080);
    rule_example("F32 to E4M3 subnormal tie", FPU_F32_TO_E4M3, 32'h3B40_0000, '0, '0,
                 32'h0000_0002);
    rule_example("F32 to E5M2 +inf", FPU_F32_TO_E5M2, 32'h7F80_0000, '0, '0, 32'h0000_007B);
    rule_example("F32 to E5M2 NaN", FPU_F32_TO_E5M2, 32'hFFC0_0000, '0, '0, 32'h0000_007E);
    rule_example("E4M3 to F32 upper bits", FPU_E4M3_TO_F32, 32'hABCD_EF7E, '0, '0, 32'h43E0_0000);
    rule_example("E4M3 NaN to F32", FPU_E4M3_TO_F32, 32'h0000_00FF, '0, '0, 32'h7FC0_0000);
    rule_example("E5M2 inf to F32", FPU_E5M2_TO_F32, 32'h1234_56FC, '0, '0, 32'hFF80_0000);
    rule_example("BF16 to F32 upper bits", FPU_BF16_TO_F32, 32'hFFFF_3F80, '0, '0, 32'h3F80_0000);
    rule_example("BF16 subnormal to F32", FPU_BF16_TO_F32, 32'h0000_8001, '0, '0, 32'h8000_0000);
    rule_example("F32 to BF16 tie", FPU_F32_TO_BF16, 32'h3F80_8000, '0, '0, 32'h0000_3F80);
    rule_example("F32 to BF16 tie up", FPU_F32_TO_BF16, 32'h3F81_8000, '0, '0, 32'h0000_3F82);
    rule_example("F32 to BF16 overflow", FPU_F32_TO_BF16, 32'h7F7F_FFFF, '0, '0, 32'h0000_7F80);
    rule_example("F32 to BF16 NaN", FPU_F32_TO_BF16, 32'h7F80_0001, '0, '0, 32'h0000_7FC0);
  endfunction

  // Every operand-class pair, and every triple for vfmacc
  function automatic void class_pairs();
    fpu_op_e binary_ops[5];
    binary_ops = '{FPU_ADD, FPU_SUB, FPU_MUL, FPU_MIN, FPU_MAX};
    foreach (binary_ops[op]) begin
      foreach (F32_VALUES[i]) begin
        foreach (F32_VALUES[j])
        queue_element(binary_ops[op], F32_VALUES[i], F32_VALUES[j], $urandom());
      end
    end
    foreach (F32_VALUES[i]) begin
      foreach (F32_VALUES[j]) begin
        foreach (F32_VALUES[k])
        queue_element(FPU_MACC, F32_VALUES[i], F32_VALUES[j], F32_VALUES[k]);
      end
    end

    // vfdot2: low halves against vd, then high halves against low halves
    foreach (BF16_VALUES[i]) begin
      foreach (BF16_VALUES[j]) begin
        foreach (F32_VALUES[k]) begin
          queue_element(FPU_DOT2, {16'h0000, BF16_VALUES[i]}, {16'h0000, BF16_VALUES[j]},
                        F32_VALUES[k]);
          queue_element(FPU_DOT2, {16'h8000, BF16_VALUES[i]}, {random_bf16(), BF16_VALUES[j]},
                        F32_VALUES[k]);
        end
      end
    end
    foreach (BF16_VALUES[i]) begin
      foreach (BF16_VALUES[j]) begin
        foreach (BF16_VALUES[k]) begin
          foreach (BF16_VALUES[l]) begin
            queue_element(FPU_DOT2, {BF16_VALUES[i], BF16_VALUES[k]}, {
                          BF16_VALUES[j], BF16_VALUES[l]}, DOT4_ADDENDS[(i+k+l)%4]);
          end
        end
      end
    end
  endfunction

  // Every FP8 code pair as one product term, for both formats
  function automatic void dot4_code_pairs();
    foreach (FORMATS[format]) begin
      bit e5m2;
      fpu_op_e op;
      e5m2 = FORMATS[format];
      op   = e5m2 ? FPU_DOT4_E5M2 : FPU_DOT4_E4M3;
      for (int x = 0; x < 256; x++) begin
        for (int y = 0; y < 256; y++) begin
          int position;
          position = (x ^ y) & 3;
          queue_element(op, 32'(x) << (8 * position), 32'(y) << (8 * position),
                        DOT4_ADDENDS[(x+3*y)%8]);
        end
      end

      // Each code times one, in every position, beside signed zeros
      for (int x = 0; x < 256; x++) begin
        logic [7:0] one;
        one = e5m2 ? 8'h3C : 8'h38;
        for (int position = 0; position < 4; position++) begin
          queue_element(op, 32'(x) << (8 * position), 32'(one) << (8 * position), 32'h0000_0000);
          queue_element(op,
                        (32'(x) << (8 * position)) | (32'h8080_8080 & ~(32'hFF << (8 * position))),
                        32'(one) << (8 * position), 32'h8000_0000);
        end
      end
    end
  endfunction

  // Extreme FP8 dot products, signed zeros and exact cancellation
  function automatic void dot4_extremes();
    // Four largest E5M2 products with every sign
    for (int signs = 0; signs < 16; signs++) begin
      logic [31:0] a;
      a = 32'h7B7B_7B7B;
      for (int k = 0; k < 4; k++) if (signs[k]) a[8*k+7] = 1'b1;
      for (int c = 0; c < 8; c++) begin
        queue_element(FPU_DOT4_E5M2, a, 32'h7B7B_7B7B, DOT4_ADDENDS[c]);
        queue_element(FPU_DOT4_E5M2, a, 32'hFBFB_FBFB, DOT4_ADDENDS[c]);
        queue_element(FPU_DOT4_E4M3, a ^ 32'h0505_0505, 32'h7E7E_7E7E, DOT4_ADDENDS[c]);
      end
    end
    foreach (DOT4_ADDENDS[c]) begin
      queue_element(FPU_DOT4_E5M2, 32'h7B7B_7B7B, 32'h7B7B_7B7B, DOT4_ADDENDS[c] ^ 32'h8000_0000);
      queue_element(FPU_DOT4_E5M2, 32'h0101_0101, 32'h0101_0101, DOT4_ADDENDS[c]);
      queue_element(FPU_DOT4_E5M2, 32'h8101_8101, 32'h0101_0101, DOT4_ADDENDS[c]);
      queue_element(FPU_DOT4_E4M3, 32'h0101_0101, 32'h0101_0101, DOT4_ADDENDS[c]);
    end

    // The largest and smallest E5M2 sums against vd
    queue_element(FPU_DOT4_E5M2, 32'h7B7B_7B7B, 32'h7B7B_7B7B, 32'hD044_0000);
    queue_element(FPU_DOT4_E5M2, 32'hFBFB_FBFB, 32'h7B7B_7B7B, 32'h5044_0000);
    queue_element(FPU_DOT4_E5M2, 32'h7B7B_7B7B, 32'h7B7B_7B7B, 32'hD044_0001);
    queue_element(FPU_DOT4_E5M2, 32'h7B7B_7B7B, 32'h7B7B_7B7B, 32'h7F7F_FFFF);
    queue_element(FPU_DOT4_E5M2, 32'h7B7B_7B7B, 32'h7B7B_7B7B, 32'hFF7F_FFFF);
    queue_element(FPU_DOT4_E5M2, 32'h0101_0101, 32'h0101_0101, 32'h2F80_0000);
    queue_element(FPU_DOT4_E5M2, 32'h0101_0101, 32'h8101_0101, 32'hAF80_0000);

    // A tiny product beside a huge one
    for (int tiny = 1; tiny < 8; tiny++) begin
      queue_element(FPU_DOT4_E5M2, {24'h0000_00, 8'h7B} | 32'(tiny) << 8, 32'h0000_017B,
                    32'h0000_0000);
      queue_element(FPU_DOT4_E5M2, {24'h0000_00, 8'h7B} | 32'(tiny) << 8, 32'h0000_017B,
                    32'hCF44_0000);
      queue_element(FPU_DOT4_E5M2, {24'h0000_00, 8'h7B} | 32'(tiny) << 8, 32'h0000_81FB,
                    32'h4F44_0000);
      queue_element(FPU_DOT4_E5M2, 32'h017B_0000 | 32'(tiny), 32'h7B01_0001, 32'hCF44_0000);
      queue_element(FPU_DOT4_E4M3, {24'h0000_00, 8'h7E} | 32'(tiny) << 8, 32'h0000_017E,
                    32'h0000_0000);
      queue_element(FPU_DOT4_E4M3, {24'h0000_00, 8'h7E} | 32'(tiny) << 8, 32'h0000_017E,
                    32'hC844_0000);
    end

    // Infinities and NaNs among the terms
    queue_element(FPU_DOT4_E5M2, 32'h0000_007C, 32'h0000_003C, 32'h0000_0000);
    queue_element(FPU_DOT4_E5M2, 32'h0000_007C, 32'h0000_0000, 32'h0000_0000);
    queue_element(FPU_DOT4_E5M2, 32'h0000_007C, 32'h0000_003C, 32'hFF80_0000);
    queue_element(FPU_DOT4_E5M2, 32'h0000_007C, 32'h0000_003C, 32'h7F80_0000);
    queue_element(FPU_DOT4_E5M2, 32'h7C7C_7C7C, 32'h3C3C_3C3C, 32'h0000_0000);
    queue_element(FPU_DOT4_E5M2, 32'h7C7C_7C7C, 32'hBCBC_3C3C, 32'h0000_0000);
    queue_element(FPU_DOT4_E5M2, 32'h0000_7D3C, 32'h0000_0000, 32'h0000_0000);
    queue_element(FPU_DOT4_E5M2, 32'h0000_0000, 32'h0000_0000, 32'h7FC0_0000);
    queue_element(FPU_DOT4_E4M3, 32'h0000_0000, 32'h0000_0000, 32'h7F80_0000);
    queue_element(FPU_DOT4_E4M3, 32'h0000_0000, 32'h0000_0000, 32'hFF80_0001);
    queue_element(FPU_DOT4_E4M3, 32'h00FF_0000, 32'h0000_0000, 32'h7F80_0000);

    // Signed zeros with vd = -0 and +0
    for (int signs = 0; signs < 256; signs++) begin
      logic [31:0] a;
      logic [31:0] b;
      a = '0;
      b = '0;
      for (int k = 0; k < 4; k++) begin
        a[8*k+7] = signs[k];
        b[8*k+7] = signs[k+4];
      end
      queue_element(FPU_DOT4_E4M3, a, b, 32'h8000_0000);
      queue_element(FPU_DOT4_E5M2, a, b, 32'h8000_0000);
      queue_element(FPU_DOT4_E4M3, a, b, 32'h0000_0000);
      queue_element(FPU_DOT4_E5M2, a | 32'h0000_0038, b, 32'h8000_0000);
    end

    // Exact cancellation of the products, and of vd
    for (int round = 0; round < 4000; round++) begin
      bit e5m2;
      logic [31:0] a;
      logic [31:0] b;
      logic signed [DOT4_SUM_W-1:0] sum;
      real total;
      logic [63:0] bits;
      e5m2 = 1'($urandom());
      a = $urandom();
      b = $urandom();
      for (int k = 0; k < 4; k++) begin
        while (!fp8_finite(a[8*k+:8], e5m2)) a[8*k+:8] = 8'($urandom());
        while (!fp8_finite(b[8*k+:8], e5m2)) b[8*k+:8] = 8'($urandom());
      end
      if (round % 2 == 0) begin
        a[31:16] = a[15:0] ^ 16'h0080;
        b[31:16] = b[15:0];
      end
      sum   = dot4_sum(a, b, e5m2);
      total = real'(sum) * power_of_two(e5m2 ? E5M2_PRODUCT_UNIT : E4M3_PRODUCT_UNIT);
      bits  = $realtobits(total);
      if (bits[28:0] == 0) begin
        queue_element(e5m2 ? FPU_DOT4_E5M2 : FPU_DOT4_E4M3, a, b, real_f32(-total));
        queue_element(e5m2 ? FPU_DOT4_E5M2 : FPU_DOT4_E4M3, a, b, real_f32(total));
      end else begin
        queue_element(e5m2 ? FPU_DOT4_E5M2 : FPU_DOT4_E4M3, a, b, random_f32());
      end
    end
  endfunction

  // Halfway cases of every rounding operation
  function automatic void rounding_ties();
    for (int round = 0; round < 2000; round++) begin
      logic [31:0] a;
      logic [31:0] half;
      logic [31:0] above;
      logic [31:0] below;
      logic [31:0] one_and_half;
      logic [7:0] exponent;
      logic [31:0] addends[4];
      exponent = 8'($urandom_range(30, 220));
      a = {1'($urandom()), exponent, 23'($urandom())};
      half = {1'($urandom()), exponent - 8'd24, 23'd0};
      above = half | 32'd1;
      below = {half[31], exponent - 8'd25, 23'h7F_FFFF};
      one_and_half = {half[31], exponent - 8'd23, 23'h40_0000};
      addends = '{half, above, below, one_and_half};
      foreach (addends[index]) begin
        logic [31:0] b;
        b = addends[index];
        queue_element(FPU_ADD, a, b, $urandom());
        queue_element(FPU_SUB, a, b ^ 32'h8000_0000, $urandom());
        queue_element(FPU_MACC, 32'h3F80_0000, b, a);
        queue_element(FPU_MACC, b, 32'hBF80_0000, a);
      end

      // Products whose exact significand ends one bit past the 24th
      queue_element(FPU_MUL, a | 32'd1, {1'($urandom()), 8'($urandom_range(100, 150)), 23'h40_0000},
                    '0);
      queue_element(FPU_MUL, a | 32'd1, {1'($urandom()), 8'($urandom_range(100, 150)), 23'h20_0000},
                    '0);
      queue_element(FPU_MUL, a | 32'd3, {1'($urandom()), 8'($urandom_range(100, 150)), 23'h60_0000},
                    '0);
      queue_element(FPU_MUL, {a[31:1], 1'b1}, {
                    1'($urandom()), 8'($urandom_range(100, 150)), 23'h00_0001}, '0);

      // Fused steps whose sum lands halfway
      queue_element(FPU_MACC, {1'b0, exponent, 23'h00_0001}, {1'b0, 8'd127, 23'h00_0001},
                    {1'b1, exponent - 8'd23, 23'd0} | 32'($urandom_range(1)));
      queue_element(FPU_DOT2, {16'h0000, 1'($urandom()), 8'(exponent - 8'd24), 7'h00},
                    32'h0000_3F80, {1'b0, exponent, 23'($urandom())});
      queue_element(FPU_DOT2, {1'($urandom()), 8'(exponent - 8'd24), 7'h00, 16'h0000},
                    32'h3F80_0000, {1'b0, exponent, 23'($urandom())});
      queue_element(FPU_DOT2, {16'h3F80, 1'($urandom()), 8'(exponent - 8'd24), 7'h40},
                    32'h3F80_3F80, {1'b1, exponent, 23'($urandom())});
    end

    // vd of 2^k and an FP8 sum of 2^(k-24) or 3 * 2^(k-24)
    for (int shift = 0; shift < 9; shift++) begin
      logic [7:0] code;
      code = 8'(8'h38 + 8'(shift << 3));
      for (int sign = 0; sign < 2; sign++) begin
        queue_element(FPU_DOT4_E4M3, {24'h0, code}, 32'h0000_0038, {sign[0], 8'(150 + shift), 23'd0
                      });
        queue_element(FPU_DOT4_E4M3, {16'h0, code, code}, 32'h0000_4038, {
                      sign[0], 8'(150 + shift), 23'd0});
        queue_element(FPU_DOT4_E4M3, {24'h0, code}, 32'h0000_00B8, {sign[0], 8'(150 + shift), 23'd1
                      });
        queue_element(FPU_DOT4_E5M2, {24'h0, 8'(8'h3C + 8'(shift << 2))}, 32'h0000_003C, {
                      sign[0], 8'(150 + shift), 23'd0});
        queue_element(FPU_DOT4_E5M2, {24'h0, 8'(8'h3C + 8'(shift << 2))}, 32'h0000_00BC, {
                      sign[0], 8'(150 + shift), 23'd3});
      end
    end
  endfunction

  // Results near 2^-126 and near 2^128
  function automatic void range_edges();
    // Products just below 2^-126 that round up to it, or stay below and flush
    for (int k = 1; k <= 3000; k++) begin
      for (int signs = 0; signs < 4; signs++) begin
        queue_element(FPU_MUL, {signs[0], 31'h3F00_0000 + 31'(k)}, {
                      signs[1], 31'h0100_0000 - 31'(2 * k)}, '0);
      end
      queue_element(FPU_MACC, 32'h3F00_0000 + 32'(k), 32'h0100_0000 - 32'(2 * k), 32'h8000_0000);
      queue_element(FPU_MACC, 32'h3F00_0000 + 32'(k), 32'h0100_0000 - 32'(2 * k), 32'h0000_0000);
    end

    // Fused products minus their own rounding, near the smallest normal
    for (int round = 0; round < 3000; round++) begin
      logic [31:0] a;
      logic [31:0] b;
      logic [31:0] product;
      a = {1'($urandom()), 8'($urandom_range(74, 76)), 23'($urandom())};
      b = {1'($urandom()), 8'($urandom_range(74, 76)), 23'($urandom())};
      product = model(FPU_MUL, a, b, '0);
      queue_element(FPU_MACC, a, b, (product ^ 32'h8000_0000) + 32'($urandom_range(4)) - 2);
    end

    // Differences near the smallest normal, exact and flushed
    for (int step = 0; step < 40; step++) begin
      queue_element(FPU_ADD, 32'h0100_0000, 32'h8100_0000 - 32'(step), '0);
      queue_element(FPU_SUB, 32'h8080_0000 + 32'(step), 32'h8080_0000, '0);
      queue_element(FPU_SUB, 32'h0080_0000 + 32'(step), 32'h0080_0000 + 32'(2 * step), '0);
    end

    // Sums and products at the top of the range
    foreach (TOP_ADDENDS[index]) begin
      logic [31:0] b;
      b = TOP_ADDENDS[index];
      for (int sign = 0; sign < 2; sign++) begin
        queue_element(FPU_ADD, 32'h7F7F_FFFF ^ (sign << 31), b ^ (sign << 31), '0);
        queue_element(FPU_SUB, 32'h7F7F_FFFF ^ (sign << 31), b ^ (~sign << 31), '0);
        queue_element(FPU_MACC, 32'h3F80_0000, b ^ (sign << 31), 32'h7F7F_FFFF ^ (sign << 31));
      end
    end
    for (int k = 0; k < 4; k++) begin
      for (int j = 0; j < 4; j++) begin
        for (int signs = 0; signs < 4; signs++) begin
          queue_element(FPU_MUL, {signs[0], 31'h7F7F_FFFF - 31'(k)}, {
                        signs[1], 31'h3F80_0000 + 31'(j)}, '0);
          queue_element(FPU_MUL, {signs[0], 31'h5F80_0000 - 31'(k)}, {
                        signs[1], 31'h5F80_0000 - 31'(j)}, '0);
        end
      end
    end
    queue_element(FPU_MACC, 32'h5980_0000, 32'h5900_0000, 32'h7F7F_FFFF);
    queue_element(FPU_MACC, 32'h5980_0000, 32'h58FF_FFFF, 32'h7F7F_FFFF);
    queue_element(FPU_MACC, 32'hD980_0000, 32'h5900_0000, 32'hFF7F_FFFF);
    queue_element(FPU_DOT2, 32'h0000_5980, 32'h0000_5900, 32'h7F7F_FFFF);
    queue_element(FPU_DOT2, 32'h5980_0000, 32'h5900_0000, 32'h7F7F_FFFF);
    queue_element(FPU_DOT2, 32'h7F00_7F00, 32'h4000_4000, 32'h0000_0000);
    queue_element(FPU_DOT2, 32'h7F00_FF00, 32'h4000_4000, 32'h0000_0000);
  endfunction

  // Sums of nonzero terms that cancel exactly
  function automatic void cancellations();
    for (int round = 0; round < 2000; round++) begin
      logic [31:0] a;
      logic [31:0] b;
      logic [31:0] product;
      a = random_f32();
      if (f32_class(a) != CLASS_NORMAL) a = 32'h3F80_0000;
      queue_element(FPU_ADD, a, a ^ 32'h8000_0000, $urandom());
      queue_element(FPU_SUB, a, a, $urandom());

      // Products with few significant bits, so vd can hold their negation
      a = {1'($urandom()), 8'($urandom_range(64, 190)), 23'($urandom()) & 23'h7F_F000};
      b = {1'($urandom()), 8'($urandom_range(64, 190)), 23'($urandom()) & 23'h7F_F000};
      product = model(FPU_MUL, a, b, '0);
      queue_element(FPU_MACC, a, b, product ^ 32'h8000_0000);
      queue_element(FPU_DOT2, {16'h0000, a[31:16]}, {16'h0000, b[31:16]}, model(
                    FPU_MUL, {a[31:16], 16'h0}, {b[31:16], 16'h0}, '0) ^ 32'h8000_0000);
      queue_element(FPU_DOT2, {a[31:16], a[31:16] ^ 16'h8000}, {b[31:16], b[31:16]}, 32'h8000_0000);
    end
  endfunction

  // vfdot2 whose first step rounds, with a second step that shows the rounding
  function automatic void dot2_first_step();
    for (int round = 0; round < 4000; round++) begin
      logic [31:0] c;
      logic [15:0] low_a;
      logic [15:0] low_b;
      int exponent;
      exponent = $urandom_range(100, 180);
      c = {1'($urandom()), 8'(exponent), 23'($urandom())};
      low_a = {1'($urandom()), 8'(exponent - $urandom_range(5, 20)), 7'($urandom())};
      low_b = {1'($urandom()), 8'd127, 7'($urandom())};
      queue_element(FPU_DOT2, {c[31:16] ^ 16'h8000, low_a}, {16'h3F80, low_b}, c);
      queue_element(FPU_DOT2, {c[31:16], low_a}, {16'hBF80, low_b}, c);
    end

    // First steps that cancel exactly or give a signed zero, before every
    // class pair of the second step
    foreach (BF16_VALUES[i]) begin
      foreach (BF16_VALUES[j]) begin
        queue_element(FPU_DOT2, {BF16_VALUES[i], 16'h3F80}, {BF16_VALUES[j], 16'h3F80},
                      32'hBF80_0000);
        queue_element(FPU_DOT2, {BF16_VALUES[i], 16'h4040}, {BF16_VALUES[j], 16'hBFC0},
                      32'h4090_0000);
        queue_element(FPU_DOT2, {BF16_VALUES[i], 16'h8000}, {BF16_VALUES[j], 16'h3F80},
                      32'h8000_0000);
        queue_element(FPU_DOT2, {BF16_VALUES[i], 16'h0000}, {BF16_VALUES[j], 16'h3F80},
                      32'h0000_0000);
      end
    end

    // Second-step products near 2^-126 after a zero or a small first step
    for (int round = 0; round < 4000; round++) begin
      logic [15:0] high_a;
      logic [15:0] high_b;
      logic [31:0] c;
      high_a = {1'($urandom()), 8'($urandom_range(57, 71)), 7'($urandom())};
      high_b = {1'($urandom()), 8'($urandom_range(57, 71)), 7'($urandom())};
      case (round % 4)
        0: c = 32'hBF80_0000;
        1: c = {1'($urandom()), 8'($urandom_range(1, 3)), 23'($urandom())};
        2: c = {1'($urandom()), 8'h00, 23'($urandom())};
        default: c = {1'($urandom()), 31'd0};
      endcase
      queue_element(FPU_DOT2, {high_a, round % 4 == 0 ? 16'h3F80 : 16'h0000}, {high_b, 16'h3F80},
                    c);
    end
  endfunction

  // Conversions, every narrow code both ways
  function automatic void conversions();
    logic [15:0] bf16_lows[4];
    bf16_lows = '{16'h0000, 16'h8000, 16'h8001, 16'h7FFF};

    for (int code = 0; code < 65536; code++) begin
      queue_element(FPU_BF16_TO_F32, {16'h0000, 16'(code)}, $urandom(), $urandom());
      queue_element(FPU_BF16_TO_F32, {16'($urandom_range(1, 16'hFFFF)), 16'(code)}, $urandom(),
                    $urandom());
      foreach (bf16_lows[index]) begin
        queue_element(FPU_F32_TO_BF16, {16'(code), bf16_lows[index]}, $urandom(), $urandom());
      end
    end

    foreach (FORMATS[format]) begin
      bit e5m2;
      fpu_op_e to_f32;
      fpu_op_e from_f32;
      logic [31:0] limits[];
      e5m2 = FORMATS[format];
      to_f32 = e5m2 ? FPU_E5M2_TO_F32 : FPU_E4M3_TO_F32;
      from_f32 = e5m2 ? FPU_F32_TO_E5M2 : FPU_F32_TO_E4M3;

      for (int code = 0; code < 256; code++) begin
        queue_element(to_f32, 32'(code), $urandom(), $urandom());
        for (int upper = 0; upper < 3; upper++) begin
          queue_element(to_f32, {24'($urandom_range(1, 24'hFF_FFFF)), 8'(code)}, $urandom(),
                        $urandom());
        end
      end

      // Each code's value, its midpoint to the next code, and their FP32 neighbours
      for (int code = 0; code < 256; code++) begin
        logic [31:0] value;
        if (!fp8_finite(8'(code), e5m2)) continue;
        value = fp8_f32(8'(code), e5m2);
        for (int offset = -1; offset <= 1; offset++) begin
          queue_element(from_f32, value + 32'(offset), $urandom(), $urandom());
        end
        if (code[6:0] != 7'h7F && fp8_finite(8'(code + 1), e5m2)) begin
          logic [31:0] midpoint;
          midpoint = real_f32(
              (e5m2 ? e5m2_real(
                  8'(code)
              ) + e5m2_real(
                  8'(code + 1)
              ) : e4m3_real(
                  8'(code)
              ) + e4m3_real(
                  8'(code + 1))) / 2.0
          );
          for (int offset = -1; offset <= 1; offset++) begin
            queue_element(from_f32, midpoint + 32'(offset), $urandom(), $urandom());
          end
        end
      end

      // Saturation and underflow limits
      if (e5m2) begin
        limits = '{
            32'h4760_0000,
            32'h4770_0000,
            32'h4770_0001,
            32'h476F_FFFF,
            32'h4780_0000,
            32'h5000_0000,
            32'h7F7F_FFFF,
            32'h7F80_0000,
            32'h3700_0000,
            32'h3700_0001,
            32'h36FF_FFFF,
            32'h3740_0000,
            32'h2000_0000,
            32'h0080_0000,
            32'h0000_0001,
            32'h387F_FFFF,
            32'h3880_0000,
            32'h3860_0000,
            32'h7FC0_0000,
            32'h7F80_0001
        };
      end else begin
        limits = '{
            32'h43E0_0000,
            32'h43E8_0000,
            32'h43E8_0001,
            32'h43E7_FFFF,
            32'h43F0_0000,
            32'h4400_0000,
            32'h7F7F_FFFF,
            32'h7F80_0000,
            32'h3A80_0000,
            32'h3A80_0001,
            32'h3A7F_FFFF,
            32'h3A00_0000,
            32'h2000_0000,
            32'h0080_0000,
            32'h0000_0001,
            32'h3C7F_FFFF,
            32'h3C80_0000,
            32'h3C70_0000,
            32'h7FC0_0000,
            32'h7F80_0001
        };
      end
      foreach (limits[index]) begin
        queue_element(from_f32, limits[index], $urandom(), $urandom());
        queue_element(from_f32, limits[index] ^ 32'h8000_0000, $urandom(), $urandom());
      end
    end

    // F32 to I32 at its limits and ties
    foreach (I32_LIMITS[index]) begin
      queue_element(FPU_F32_TO_I32, I32_LIMITS[index], $urandom(), $urandom());
      queue_element(FPU_F32_TO_I32, I32_LIMITS[index] ^ 32'h8000_0000, $urandom(), $urandom());
    end
    for (int exponent = -3; exponent <= 33; exponent++) begin
      for (int round = 0; round < 40; round++) begin
        queue_element(FPU_F32_TO_I32, {1'($urandom()), 8'(127 + exponent), 23'($urandom())},
                      $urandom(), $urandom());
      end
      if (exponent >= 0 && exponent < 23) begin
        for (int round = 0; round < 20; round++) begin
          real tie;
          tie = real'($urandom_range(0, (1 << exponent) - 1) + (1 << exponent)) + 0.5;
          queue_element(FPU_F32_TO_I32, real_f32(($urandom() & 1) != 0 ? -tie : tie), $urandom(),
                        $urandom());
        end
      end
    end

    // I32 to F32 halfway between neighbours
    foreach (INTEGER_LIMITS[index]) begin
      queue_element(FPU_I32_TO_F32, INTEGER_LIMITS[index], $urandom(), $urandom());
    end
    for (int position = 24; position < 31; position++) begin
      logic [31:0] half;
      half = 32'd1 << (position - 24);
      for (int round = 0; round < 20; round++) begin
        logic [31:0] value;
        logic [31:0] lows  [4];
        value = (32'd1 << position) | ($urandom() & ((32'd1 << position) - 1)) & ~((half << 1) - 1);
        lows = '{half, half * 3, half + 1, half - 1};
        foreach (lows[index]) begin
          logic [31:0] low;
          low = lows[index];
          queue_element(FPU_I32_TO_F32, value + low, $urandom(), $urandom());
          queue_element(FPU_I32_TO_F32, -(value + low), $urandom(), $urandom());
        end
      end
    end
  endfunction

  // Random elements of random operations
  task automatic random_mix(int count);
    for (int index = 0; index < count; index++) begin
      fpu_op_e op;
      logic [31:0] a;
      logic [31:0] b;
      logic [31:0] c;
      op = fpu_op_e'($urandom_range(OPS - 1));
      a  = random_f32();
      b  = ($urandom_range(1) == 0) ? random_near(a) : random_f32();
      c  = ($urandom_range(1) == 0) ? random_near(a) : random_f32();
      case (op)
        FPU_DOT2: begin
          a = {random_bf16(), random_bf16()};
          b = {random_bf16(), random_bf16()};
          if ($urandom_range(3) == 0) b[31:16] = a[15:0] ^ 16'h8000;
          if ($urandom_range(3) == 0) begin
            c = model(FPU_MUL, {a[15:0], 16'h0000}, {b[15:0], 16'h0000}, '0) ^ 32'h8000_0000;
          end
        end
        FPU_MACC: begin
          if ($urandom_range(7) == 0) c = model(FPU_MUL, a, b, '0) ^ 32'h8000_0000;
        end
        FPU_DOT4_E4M3, FPU_DOT4_E5M2: begin
          a = $urandom();
          b = $urandom();
          if ($urandom_range(3) == 0) c = $urandom_range(1) != 0 ? 32'h8000_0000 : 32'h0000_0000;
        end
        FPU_F32_TO_E4M3: begin
          if ($urandom_range(1) != 0)
            a = {1'($urandom()), 8'($urandom_range(112, 137)), 23'($urandom())};
        end
        FPU_F32_TO_E5M2: begin
          if ($urandom_range(1) != 0)
            a = {1'($urandom()), 8'($urandom_range(105, 143)), 23'($urandom())};
        end
        FPU_F32_TO_I32: begin
          if ($urandom_range(1) != 0)
            a = {1'($urandom()), 8'($urandom_range(120, 160)), 23'($urandom())};
        end
        FPU_BF16_TO_F32, FPU_E4M3_TO_F32, FPU_E5M2_TO_F32: a = $urandom();
        FPU_I32_TO_F32: a = $urandom() >> $urandom_range(31);
        default: ;
      endcase
      send(op, a, b, c);
    end
    idle_fpu();
  endtask

  // Adder cases
  function automatic void adder_cases();
    foreach (F32_VALUES[i]) begin
      foreach (F32_VALUES[j]) queue_sum(F32_VALUES[i], F32_VALUES[j]);
    end
    for (int round = 0; round < 2000; round++) begin
      logic [31:0] a;
      logic [ 7:0] exponent;
      exponent = 8'($urandom_range(30, 220));
      a = {1'($urandom()), exponent, 23'($urandom())};
      queue_sum(a, {1'($urandom()), exponent - 8'd24, 23'd0});
      queue_sum({1'($urandom()), exponent - 8'd23, 23'h40_0000}, a);
      queue_sum(a, {1'($urandom()), exponent - 8'd24, 23'd1});
      queue_sum(a, a ^ 32'h8000_0000);
      queue_sum(a ^ 32'h8000_0000, a + 32'($urandom_range(2)) - 1);
    end
    for (int step = 0; step < 40; step++) begin
      queue_sum(32'h0100_0000, 32'h8100_0000 - 32'(step));
      queue_sum(32'h8080_0000 + 32'(step), 32'h0080_0000);
    end
    foreach (TOP_ADDENDS[index]) begin
      logic [31:0] b;
      b = TOP_ADDENDS[index];
      queue_sum(32'h7F7F_FFFF, b);
      queue_sum(b ^ 32'h8000_0000, 32'hFF7F_FFFF);
    end
  endfunction

  task automatic adder_random(int count);
    for (int index = 0; index < count; index++) begin
      logic [31:0] a;
      a = random_f32();
      send_add(a, ($urandom_range(1) == 0) ? random_near(a) : random_f32());
    end
    idle_add();
  endtask

  // Reset with operations in flight, then an operation in the first cycle after it
  task automatic reset_in_flight(int rounds);
    for (int round = 0; round < rounds; round++) begin
      bubbles = 1'b0;
      fork
        random_mix($urandom_range(1, 2 * VFPU_LATENCY));
        adder_random($urandom_range(1, 2 * FADD_LATENCY));
      join
      rst_n <= 1'b0;
      repeat ($urandom_range(1, 3)) @(posedge clk);
      rst_n <= 1'b1;
      fork
        random_mix($urandom_range(1, 3));
        adder_random($urandom_range(1, 3));
      join
      drain();
    end
  endtask

  function automatic void report_counts();
    string line;
    $display("vfpu: elements sent per operation, and operand codes per class");
    $display("  %-16s %8s  %10s %10s %10s %10s %10s", "operation", "elements", "zero", "subnormal",
             "normal", "infinity", "nan");
    for (int op = 0; op < OPS; op++) begin
      fpu_op_e name;
      name = fpu_op_e'(op);
      line = $sformatf("  %-16s %8d ", name.name(), sent_of_op[op]);
      for (int k = 0; k < CLASSES; k++) line = {line, $sformatf(" %10d", operand_classes[op][k])};
      $display("%s", line);
      if (fpu_op_e'(op) inside {FPU_MACC, FPU_DOT2, FPU_DOT4_E4M3, FPU_DOT4_E5M2}) begin
        line = $sformatf("  %-16s %8s ", "  vd", "");
        for (int k = 0; k < CLASSES; k++) line = {line, $sformatf(" %10d", addend_classes[op][k])};
        $display("%s", line);
      end
    end
    line = $sformatf("  %-16s %8d ", "vfadd", sums_sent);
    for (int k = 0; k < CLASSES; k++) line = {line, $sformatf(" %10d", sum_classes[k])};
    $display("%s", line);
    for (int op = 0; op < OPS; op++) begin
      fpu_op_e name;
      name = fpu_op_e'(op);
      if (failed_of_op[op] != 0)
        $display("vfpu: %0d mismatches of %s", failed_of_op[op], name.name());
    end
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("failures_shown=%d", failures_shown));
    void'($urandom(seed));
    idle_fpu();
    idle_add();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Directed cases back to back, the adder alongside
    rule_examples();
    check_examples();
    class_pairs();
    adder_cases();
    fork
      send_pending();
      send_pending_sums();
    join
    dot4_code_pairs();
    dot4_extremes();
    send_pending();
    rounding_ties();
    range_edges();
    cancellations();
    dot2_first_step();
    send_pending();
    conversions();
    send_pending();
    drain();

    // Random streams, first with gaps and then back to back
    bubbles = 1'b1;
    fork
      random_mix(RANDOM_ELEMENTS / 2);
      adder_random(RANDOM_SUMS / 2);
    join
    bubbles = 1'b0;
    fork
      random_mix(RANDOM_ELEMENTS / 2);
      adder_random(RANDOM_SUMS / 2);
    join
    drain();
    reset_in_flight(RESET_ROUNDS);
    drain();

    if (fpu_expected.size() != 0)
      fail($sformatf("%0d vfpu results never came", fpu_expected.size()));
    if (add_expected.size() != 0) fail($sformatf("%0d vfadd sums never came", add_expected.size()));
    report_counts();
    $display("vfpu: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "vfpu: failures");
    $finish;
  end

endmodule

bind fm_vfpu fm_dv_cover_vfpu u_dv_cover_vfpu (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_op   (i_op),
    .i_a    (i_a),
    .i_b    (i_b),
    .i_c    (i_c)
);

bind fm_vfadd fm_dv_cover_vfadd u_dv_cover_vfadd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_a    (i_a),
    .i_b    (i_b)
);
