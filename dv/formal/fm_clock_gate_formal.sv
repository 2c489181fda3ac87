// Ungated stand-in for the clock gate in single-clock proofs
//
// Every unit proof that reads this model also proves that its state holds
// while the enable is low, which makes the gated and the ungated design step
// through the same states.
module fm_clock_gate (
    input  logic i_clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic i_en,
    input  logic i_test_en,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_clk
);

  assign o_clk = i_clk;

endmodule
