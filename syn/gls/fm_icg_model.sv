// ASAP7 clock-gate cell for netlist simulation in Verilator
//
// Yosys imports every other cell the netlist uses from its Liberty function,
// but the clock gate's Liberty view has none, so we model it here.
module ICGx1_ASAP7_75t_R (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);
  reg enable_latched;

  always_latch begin
    if (!CLK) enable_latched = ENA | SE;
  end

  assign GCLK = CLK & enable_latched;
endmodule
