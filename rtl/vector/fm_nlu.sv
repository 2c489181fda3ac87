// Division-free non-linear unit, one element per cycle
module fm_nlu
  import fm_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_valid,
    input nlu_op_e          i_op,
    input logic      [31:0] i_operand,
    input logic      [31:0] i_scalar,
    input logic [TAG_W-1:0] i_tag,

    // Result NLU_LATENCY cycles after the operand
    output logic             o_valid,
    output logic      [31:0] o_result,
    output logic [TAG_W-1:0] o_tag
);

endmodule
