// Corner cases of the non-linear unit's inputs
module fm_dv_cover_nlu
  import fm_pkg::*;
  import fm_nlu_tables_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_valid,
    input nlu_op_e       i_op,
    input logic   [31:0] i_operand,
    input logic   [31:0] i_scalar
);

  logic exp_valid;
  logic rsqrt_valid;
  logic rsqrtmul_valid;
  logic gelu_valid;
  logic signed [15:0] element;

  assign exp_valid = i_valid && i_op == NLU_EXP;
  assign rsqrt_valid = i_valid && i_op == NLU_RSQRT;
  assign rsqrtmul_valid = i_valid && i_op == NLU_RSQRTMUL;
  assign gelu_valid = i_valid && i_op == NLU_GELU;
  assign element = i_operand[15:0];

  // Softmax element equal to the row maximum
  nlu_exp_at_maximum :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exp_valid && element == i_scalar[15:0]);

  // LayerNorm variance of zero and with its leading one in bit 31
  nlu_rsqrt_zero_variance :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rsqrt_valid && i_operand == '0);
  nlu_rsqrtmul_zero_variance :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rsqrtmul_valid && i_scalar == '0);
  nlu_rsqrt_top_bit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rsqrt_valid && i_operand[31]);
  nlu_rsqrtmul_top_bit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rsqrtmul_valid && i_scalar[31]);

  // GELU at each breakpoint and at both ends of the input range
  nlu_gelu_at_minus_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gelu_valid && element == NLU_GELU_BREAK[0]);
  nlu_gelu_at_minus_2_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gelu_valid && element == NLU_GELU_BREAK[1]);
  nlu_gelu_at_minus_0_75 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gelu_valid && element == NLU_GELU_BREAK[2]);
  nlu_gelu_at_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gelu_valid && element == NLU_GELU_BREAK[3]);
  nlu_gelu_at_0_5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gelu_valid && element == NLU_GELU_BREAK[4]);
  nlu_gelu_at_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gelu_valid && element == NLU_GELU_BREAK[5]);
  nlu_gelu_most_negative :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gelu_valid && element == 16'sh8000);
  nlu_gelu_most_positive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gelu_valid && element == 16'sh7FFF);

endmodule
