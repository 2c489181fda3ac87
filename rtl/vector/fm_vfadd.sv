// Pipelined FP32 adder of the reduction accumulators and the sum tree
//
// Stage 1 orders the operands by magnitude, stage 2 aligns the smaller one,
// stage 3 adds and counts leading zeros, and stage 4 normalizes, rounds and
// registers the sum. Because the larger magnitude comes first, the sum is
// never negative and needs no complement.
module fm_vfadd
  import fm_vector_pkg::*;
  import fm_fp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_valid,
    input logic [31:0] i_a,
    input logic [31:0] i_b,

    output logic        o_valid,
    output logic [31:0] o_sum
);

  // Significand with three bits below it for guard, round and sticky
  localparam int ALIGNED_W = SIG_W + 3;
  localparam int SUM_W = ALIGNED_W + 1;
  localparam int MAX_SHIFT = 31;

  typedef struct packed {
    logic        special;
    logic [31:0] special_value;
    logic        sign;
    logic        subtract;
    logic [7:0]  exp;
  } control_t;

  logic [FADD_LATENCY-1:0] valid_r;
  control_t control_r[FADD_LATENCY-1];

  logic [SIG_W-1:0] large_1_r;
  logic [SIG_W-1:0] small_1_r;
  logic [4:0] shift_1_r;

  logic [ALIGNED_W-1:0] large_2_r;
  logic [ALIGNED_W-1:0] small_2_r;
  logic sticky_2_r;

  logic [SUM_W-1:0] sum_3_r;
  logic [SHIFT_W-1:0] zeros_3_r;
  logic sticky_3_r;

  logic [31:0] sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[FADD_LATENCY-2:0], i_valid};
    end
  end

  // Stage 1: classify, order by magnitude
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      fp32_t a;
      fp32_t b;
      logic swap;
      logic [7:0] a_ahead;
      logic [7:0] b_ahead;
      logic [7:0] distance;
      control_t control;
      a = fp32_unpack(i_a);
      b = fp32_unpack(i_b);
      swap = {b.exp, b.sig[SIG_W-2:0]} > {a.exp, a.sig[SIG_W-2:0]};
      a_ahead = a.exp - b.exp;
      b_ahead = b.exp - a.exp;
      distance = swap ? b_ahead : a_ahead;

      control.special = 1'b1;
      control.sign = swap ? b.sign : a.sign;
      control.subtract = a.sign ^ b.sign;
      control.exp = swap ? b.exp : a.exp;
      if (a.nan || b.nan || (a.infinite && b.infinite && control.subtract)) begin
        control.special_value = FP32_NAN;
      end else if (a.infinite || b.infinite) begin
        control.special_value = {a.infinite ? a.sign : b.sign, FP32_INF};
      end else if (a.zero && b.zero) begin
        control.special_value = {a.sign & b.sign, 31'h0};
      end else begin
        control.special = 1'b0;
        control.special_value = '0;
      end
      control_r[0] <= control;

      large_1_r <= swap ? b.sig : a.sig;
      small_1_r <= swap ? a.sig : b.sig;
      shift_1_r <= (distance > 8'(MAX_SHIFT)) ? 5'(MAX_SHIFT) : distance[4:0];
    end
  end

  // Stage 2: align the smaller operand, bits shifted out leave a sticky bit
  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      logic [ALIGNED_W+SIG_W-1:0] aligned;
      logic sticky;
      aligned = {small_1_r, ALIGNED_W'(0)} >> shift_1_r;
      sticky  = aligned[SIG_W-1:0] != '0;
      control_r[1] <= control_r[0];
      large_2_r <= {large_1_r, 3'b000};
      small_2_r <= aligned[ALIGNED_W+SIG_W-1:SIG_W];
      sticky_2_r <= sticky;
    end
  end

  // Stage 3: add, or subtract the floor of the smaller operand, and count
  // the leading zeros
  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      logic [SUM_W-1:0] addend;
      logic [SUM_W-1:0] sum;
      addend = control_r[1].subtract ? ~{1'b0, small_2_r} : {1'b0, small_2_r};
      sum = {1'b0, large_2_r} + addend + SUM_W'(control_r[1].subtract && !sticky_2_r);
      control_r[2] <= control_r[1];
      sum_3_r <= sum;
      zeros_3_r <= fp_normalize({sum, (NORM_W - SUM_W)'(0)}).shift;
      sticky_3_r <= sticky_2_r;
    end
  end

  // Stage 4: normalize, round and pack. The window's MSB weighs twice the
  // larger operand's leading one.
  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      logic [SUM_W-1:0] normal;
      fp_rounded_t rounded;
      fp_exp_t exp;
      normal = sum_3_r << zeros_3_r;
      rounded = fp_round_even(normal[SUM_W-1-:SIG_W], normal[SUM_W-1-SIG_W],
                              normal[SUM_W-2-SIG_W:0] != '0 || sticky_3_r);
      exp = fp32_exponent(control_r[2].exp) + fp_exp_t'(1) - fp_exp_t'(zeros_3_r) +
          fp_exp_t'(rounded.carry);
      if (control_r[2].special) sum_r <= control_r[2].special_value;
      else if (sum_3_r == '0) sum_r <= 32'h0000_0000;
      else sum_r <= fp32_pack(control_r[2].sign, exp, rounded.sig[SIG_W-2:0]);
    end
  end

  assign o_valid = valid_r[FADD_LATENCY-1];
  assign o_sum   = sum_r;

`ifndef SYNTHESIS
  property p_stage_held(load, value);
    @(posedge i_clk) disable iff (!i_rst_n) !load |=> $stable(
        value
    );
  endproperty

  logic [FADD_LATENCY-2:0][$bits(control_t)-1:0] control_held;
  for (genvar set = 0; set < FADD_LATENCY - 1; set++) begin : g_control_held
    assign control_held[set] = control_r[set];
  end

  assert property (p_stage_held(i_valid, {control_held[0], large_1_r, small_1_r, shift_1_r}));
  assert property (p_stage_held(valid_r[0], {control_held[1], large_2_r, small_2_r, sticky_2_r}));
  assert property (p_stage_held(valid_r[1], {control_held[2], sum_3_r, zeros_3_r, sticky_3_r}));
  assert property (p_stage_held(valid_r[2], sum_r));

  // A sum leaves exactly FADD_LATENCY cycles after its operands
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
      i_valid, FADD_LATENCY
  ));
`endif

endmodule
