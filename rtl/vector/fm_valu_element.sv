// One element slice of the lane ALU
module fm_valu_element
  import fm_vector_pkg::*;
#(
    parameter int W = 8
) (
    input  alu_op_e         i_op,
    input  logic    [W-1:0] i_a,
    input  logic    [W-1:0] i_b,
    input  logic            i_merge_b,
    output logic    [W-1:0] o_result,
    output logic            o_compare
);

  localparam int SHIFT_W = $clog2(W);

  logic [W:0] difference;
  logic less_unsigned;
  logic less_signed;
  logic equal;
  logic [SHIFT_W-1:0] amount;

  // a - b with a borrow bit gives both orderings
  assign difference = {1'b0, i_a} - {1'b0, i_b};
  assign less_unsigned = difference[W];
  assign less_signed = (i_a[W-1] != i_b[W-1]) ? i_a[W-1] : difference[W];
  assign equal = (i_a == i_b);
  assign amount = i_b[SHIFT_W-1:0];

  always_comb begin
    o_result  = i_a;
    o_compare = 1'b0;
    unique case (i_op)
      ALU_ADD: o_result = i_a + i_b;
      ALU_SUB: o_result = difference[W-1:0];
      ALU_RSUB: o_result = i_b - i_a;
      ALU_AND, ALU_MAND: o_result = i_a & i_b;
      ALU_OR, ALU_MOR: o_result = i_a | i_b;
      ALU_XOR, ALU_MXOR: o_result = i_a ^ i_b;
      ALU_MNAND: o_result = ~(i_a & i_b);
      ALU_MANDN: o_result = i_a & ~i_b;
      ALU_MNOR: o_result = ~(i_a | i_b);
      ALU_MORN: o_result = i_a | ~i_b;
      ALU_MXNOR: o_result = ~(i_a ^ i_b);
      ALU_SLL: o_result = i_a << amount;
      ALU_SRL: o_result = i_a >> amount;
      ALU_SRA: o_result = W'($signed(i_a) >>> amount);
      ALU_MINU: o_result = less_unsigned ? i_a : i_b;
      ALU_MIN: o_result = less_signed ? i_a : i_b;
      ALU_MAXU: o_result = less_unsigned ? i_b : i_a;
      ALU_MAX: o_result = less_signed ? i_b : i_a;
      ALU_MERGE: o_result = i_merge_b ? i_b : i_a;
      ALU_MOVE: o_result = i_b;
      ALU_MSEQ: o_compare = equal;
      ALU_MSNE: o_compare = !equal;
      ALU_MSLTU: o_compare = less_unsigned;
      ALU_MSLT: o_compare = less_signed;
      ALU_MSLEU: o_compare = less_unsigned || equal;
      ALU_MSLE: o_compare = less_signed || equal;
      ALU_MSGTU: o_compare = !less_unsigned && !equal;
      ALU_MSGT: o_compare = !less_signed && !equal;
      default: o_result = i_a;
    endcase
  end

endmodule
