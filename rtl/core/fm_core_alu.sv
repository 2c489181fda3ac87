// Integer ALU and branch comparator
module fm_core_alu
  import fm_core_pkg::*;
(
    input  alu_op_e        i_op,
    input  logic    [31:0] i_a,
    input  logic    [31:0] i_b,
    output logic    [31:0] o_result,

    input  logic [ 2:0] i_branch_funct3,
    input  logic [31:0] i_rs1,
    input  logic [31:0] i_rs2,
    output logic        o_branch_taken
);

  logic [32:0] difference;
  logic less_signed;
  logic less_unsigned;
  logic [4:0] shift;

  assign difference = {1'b0, i_a} - {1'b0, i_b};
  assign less_unsigned = difference[32];
  assign less_signed = (i_a[31] != i_b[31]) ? i_a[31] : difference[32];
  assign shift = i_b[4:0];

  always_comb begin
    unique case (i_op)
      ALU_ADD:  o_result = i_a + i_b;
      ALU_SUB:  o_result = difference[31:0];
      ALU_SLL:  o_result = i_a << shift;
      ALU_SLT:  o_result = {31'b0, less_signed};
      ALU_SLTU: o_result = {31'b0, less_unsigned};
      ALU_XOR:  o_result = i_a ^ i_b;
      ALU_SRL:  o_result = i_a >> shift;
      ALU_SRA:  o_result = 32'($signed(i_a) >>> shift);
      ALU_OR:   o_result = i_a | i_b;
      default:  o_result = i_a & i_b;
    endcase
  end

  // Branch condition
  logic branch_equal;
  logic branch_below;
  logic branch_less;

  assign branch_equal = (i_rs1 == i_rs2);
  assign branch_below = (i_rs1 < i_rs2);
  assign branch_less = i_branch_funct3[1] ? branch_below : ((i_rs1[31] != i_rs2[31]) ? i_rs1[31] : branch_below);

  always_comb begin
    unique case (i_branch_funct3[2:1])
      2'b00:   o_branch_taken = branch_equal ^ i_branch_funct3[0];
      default: o_branch_taken = branch_less ^ i_branch_funct3[0];
    endcase
  end

endmodule
