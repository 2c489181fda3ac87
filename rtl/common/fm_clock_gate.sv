// Clock gate wrapper
module fm_clock_gate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_clk
);

`ifdef FM_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_en),
      .SE  (i_test_en),
      .GCLK(o_clk)
  );
`else
  logic enable_latched;

  // Latch is transparent while the clock is low, so the enable cannot glitch o_clk
  always_latch begin
    if (!i_clk) enable_latched = i_en | i_test_en;
  end

  assign o_clk = i_clk & enable_latched;
`endif

endmodule
