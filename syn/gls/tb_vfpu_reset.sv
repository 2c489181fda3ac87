// Lane floating-point unit netlist leaving reset from an all-X start
`timescale 1ps / 1ps
module tb_vfpu_reset;
  import fm_vector_pkg::*;

  `include "tb_reset.svh"

  logic i_rst_n;

  logic o_valid;
  logic [31:0] o_result;

  fm_vfpu dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (1'b0),
      .i_op    (fpu_op_e'('x)),
      .i_a     ('x),
      .i_b     ('x),
      .i_c     ('x),
      .o_valid (o_valid),
      .o_result(o_result)
  );

  task automatic check_outputs();
    expect_known("o_valid", o_valid);
    expect_known_when(o_valid, "o_result", o_result);
  endtask

  initial begin
    i_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge i_clk);
    i_rst_n = 1'b1;
    finish_check("vfpu", RESET_CYCLES);
  end
endmodule
