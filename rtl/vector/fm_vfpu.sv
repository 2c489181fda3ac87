// Lane floating-point unit beside the integer multiplier in the multiply pipe
//
// Three paths form an exact signed sum by stage 5: the fused multiply-add
// path (FP32 arithmetic and vfdot4), the BF16 dot-product path, and the
// conversion path, which also finishes vfmin, vfmax and the narrowing
// conversions. Stage 6 normalizes the sum and stage 7 rounds and packs it
// into the result, like the last stage of fm_vmul. A path's registers load
// only for its own operations, so an integer kernel leaves the unit still.
module fm_vfpu
  import fm_vector_pkg::*;
  import fm_fp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_valid,
    input fpu_op_e        i_op,
    input logic    [31:0] i_a,
    input logic    [31:0] i_b,
    input logic    [31:0] i_c,

    output logic        o_valid,
    output logic [31:0] o_result
);

  // Register sets after stages 1 to 6, the paths own sets 1 to 4
  localparam int SETS = MUL_STAGES - 1;
  localparam int PATH_SETS = 4;

  typedef enum logic [1:0] {
    PATH_FMA,
    PATH_DOT2,
    PATH_CONVERT
  } path_e;

  logic [SETS-1:0] valid_r;
  path_e path_r[PATH_SETS];

  logic [PATH_SETS-1:0] fma_load;
  logic [PATH_SETS-1:0] dot2_load;
  logic [PATH_SETS-1:0] convert_load;
  fp_sum_t fma_sum;
  fp_sum_t dot2_sum;
  fp_sum_t convert_sum;

  fp_sum_t sum_5_r;

  logic [SIG_W-1:0] sig_6_r;
  logic guard_6_r;
  logic sticky_6_r;
  logic sign_6_r;
  logic zero_6_r;
  fp_exp_t exp_6_r;
  logic bypass_6_r;
  logic [31:0] bypass_value_6_r;

  function automatic path_e path_of(fpu_op_e op);
    unique case (op)
      FPU_ADD, FPU_SUB, FPU_MUL, FPU_MACC, FPU_DOT4_E4M3, FPU_DOT4_E5M2: return PATH_FMA;
      FPU_DOT2: return PATH_DOT2;
      default: return PATH_CONVERT;
    endcase
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[SETS-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) path_r[0] <= path_of(i_op);
    for (int set = 1; set < PATH_SETS; set++) begin
      if (valid_r[set-1]) path_r[set] <= path_r[set-1];
    end
  end

  // Loads of each path's sets
  always_comb begin
    fma_load[0] = i_valid && path_of(i_op) == PATH_FMA;
    dot2_load[0] = i_valid && path_of(i_op) == PATH_DOT2;
    convert_load[0] = i_valid && path_of(i_op) == PATH_CONVERT;
    for (int set = 1; set < PATH_SETS; set++) begin
      fma_load[set] = valid_r[set-1] && path_r[set-1] == PATH_FMA;
      dot2_load[set] = valid_r[set-1] && path_r[set-1] == PATH_DOT2;
      convert_load[set] = valid_r[set-1] && path_r[set-1] == PATH_CONVERT;
    end
  end

  // Stages 1 to 5
  fm_vfpu_fma u_fma (
      .i_clk (i_clk),
      .i_load(fma_load),
      .i_op  (i_op),
      .i_a   (i_a),
      .i_b   (i_b),
      .i_c   (i_c),
      .o_sum (fma_sum)
  );

  fm_vfpu_dot2 u_dot2 (
      .i_clk (i_clk),
      .i_load(dot2_load),
      .i_a   (i_a),
      .i_b   (i_b),
      .i_c   (i_c),
      .o_sum (dot2_sum)
  );

  fm_vfpu_convert u_convert (
      .i_clk (i_clk),
      .i_load(convert_load),
      .i_op  (i_op),
      .i_a   (i_a),
      .i_b   (i_b),
      .o_sum (convert_sum)
  );

  always_ff @(posedge i_clk) begin
    if (valid_r[PATH_SETS-1]) begin
      unique case (path_r[PATH_SETS-1])
        PATH_FMA:  sum_5_r <= fma_sum;
        PATH_DOT2: sum_5_r <= dot2_sum;
        default:   sum_5_r <= convert_sum;
      endcase
    end
  end

  // Stage 6: normalize
  always_ff @(posedge i_clk) begin
    if (valid_r[PATH_SETS]) begin
      fp_normalized_t normal;
      normal = fp_normalize({sum_5_r.mag, (NORM_W - MAG_W)'(0)});
      sig_6_r <= normal.bits[NORM_W-1-:SIG_W];
      guard_6_r <= normal.bits[NORM_W-1-SIG_W];
      sticky_6_r <= normal.bits[NORM_W-2-SIG_W:0] != '0 || sum_5_r.sticky;
      sign_6_r <= sum_5_r.sign;
      zero_6_r <= sum_5_r.mag == '0;
      exp_6_r <= sum_5_r.exp + fp_exp_t'(MAG_W - 1) - fp_exp_t'(normal.shift);
      bypass_6_r <= sum_5_r.bypass;
      bypass_value_6_r <= sum_5_r.bypass_value;
    end
  end

  // Stage 7: round and pack. A sum that cancels exactly is +0, the zeros
  // that keep a sign are bypass results.
  always_comb begin
    fp_rounded_t rounded;
    rounded = fp_round_even(sig_6_r, guard_6_r, sticky_6_r);
    if (bypass_6_r) o_result = bypass_value_6_r;
    else if (zero_6_r) o_result = 32'h0000_0000;
    else o_result = fp32_pack(sign_6_r, exp_6_r + fp_exp_t'(rounded.carry), rounded.sig[SIG_W-2:0]);
  end

  assign o_valid = valid_r[SETS-1];

`ifndef SYNTHESIS
  // Operand isolation
  property p_stage_held(load, value);
    @(posedge i_clk) disable iff (!i_rst_n) !load |=> $stable(
        value
    );
  endproperty

  logic [PATH_SETS-1:0][1:0] path_held;
  for (genvar set = 0; set < PATH_SETS; set++) begin : g_path_held
    assign path_held[set] = path_r[set];
    if (set == 0) begin : g_first
      assert property (p_stage_held(i_valid, path_held[set]));
    end else begin : g_later
      assert property (p_stage_held(valid_r[set-1], path_held[set]));
    end
  end

  assert property (p_stage_held(valid_r[PATH_SETS-1], sum_5_r));
  assert property (p_stage_held(
      valid_r[PATH_SETS],
      {
        sig_6_r, guard_6_r, sticky_6_r, sign_6_r, zero_6_r, exp_6_r, bypass_6_r, bypass_value_6_r
      }
  ));

  // At most one path loads a set
  for (genvar set = 0; set < PATH_SETS; set++) begin : g_one_path
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {fma_load[set], dot2_load[set], convert_load[set]}
    ));
  end

  // A result leaves exactly MUL_STAGES - 1 cycles after its operands
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_valid, SETS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##SETS o_valid);
`endif

endmodule
