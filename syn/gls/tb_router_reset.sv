// Router netlist leaving reset from an all-X start
`timescale 1ps / 1ps
module tb_router_reset;
  import fm_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 32;

  logic i_clk = 1'b0;
  logic i_rst_n;
  flit_t [NUM_PORTS-1:0] i_flit;
  credit_t [NUM_PORTS-1:0] o_credit;
  flit_t [NUM_PORTS-1:0] o_flit;
  credit_t [NUM_PORTS-1:0] i_credit;
  logic o_busy;
  int errors = 0;

  fm_router dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(1'b0),
      .i_x      (2'd0),
      .i_y      (2'd0),
      .i_flit   (i_flit),
      .o_credit (o_credit),
      .o_flit   (o_flit),
      .i_credit (i_credit),
      .o_busy   (o_busy)
  );

  always #1250 i_clk = ~i_clk;

  // Idle links carry unknown payload so that only valid bits decide
  task automatic idle_inputs();
    flit_t idle;
    idle = 'x;
    idle.valid = 1'b0;
    i_flit = {NUM_PORTS{idle}};
    i_credit = '0;
  endtask

  task automatic check_outputs(int cycle);
    flit_t flit;
    logic [NUM_PORTS-1:0] valid;
    // Icarus cannot select a member of a variably indexed packed struct
    for (int p = 0; p < NUM_PORTS; p++) begin
      flit = o_flit[p];
      valid[p] = flit.valid;
    end
    if ($isunknown({valid, o_credit, o_busy})) begin
      errors++;
      $display("cycle %0d: unknown control output valid=%b credit=%b busy=%b", cycle, valid,
               o_credit, o_busy);
    end
  endtask

  initial begin
    i_rst_n = 1'b0;
    idle_inputs();
    repeat (RESET_CYCLES) @(negedge i_clk);
    i_rst_n = 1'b1;

    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge i_clk);
      check_outputs(cycle);
    end

    if (errors == 0) $display("gls router reset: PASS");
    else $display("gls router reset: FAIL %0d cycles with unknown outputs", errors);
    $finish;
  end
endmodule
