// Rounding corners seen by the pipelined FP32 adder
module fm_dv_cover_vfadd
  import tb_vfpu_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_valid,
    input logic [31:0] i_a,
    input logic [31:0] i_b
);

  logic finite;
  real  sum;
  logic sum_exact;
  logic valid_r;

  always_comb begin
    finite = f32_class(i_a) inside {CLASS_ZERO, CLASS_SUBNORMAL, CLASS_NORMAL} &&
        f32_class(i_b) inside {CLASS_ZERO, CLASS_SUBNORMAL, CLASS_NORMAL};
    sum_exact = exact_sum(f32_real(i_a), f32_real(i_b), sum);
  end

  always_ff @(posedge i_clk) valid_r <= i_valid;

  vfadd_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && valid_r);
  vfadd_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && (f32_class(
      i_a
  ) == CLASS_SUBNORMAL || f32_class(
      i_b
  ) == CLASS_SUBNORMAL));
  vfadd_negative_zeros :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_a == 32'h8000_0000 && i_b == 32'h8000_0000);
  vfadd_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && (f32_class(
      i_a
  ) == CLASS_NAN || f32_class(
      i_b
  ) == CLASS_NAN));
  vfadd_infinity_difference :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && f32_class(
      i_a
  ) == CLASS_INFINITY && f32_class(
      i_b
  ) == CLASS_INFINITY && i_a[31] != i_b[31]);
  vfadd_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && finite && sum_exact && f32_tie(
      sum
  ));
  vfadd_cancel_to_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && finite && f32_class(
      i_a
  ) == CLASS_NORMAL && sum_exact && sum == 0.0);
  vfadd_flushed_below_smallest_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && finite && sum_exact && sum != 0.0 && abs_real(
      sum
  ) < F32_SMALLEST_NORMAL);
  vfadd_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && finite && abs_real(
      sum
  ) >= F32_ROUNDS_TO_INFINITY);

endmodule
