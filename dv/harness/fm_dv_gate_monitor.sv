// Rising edges of one gated clock, for the harness's gating figure
module fm_dv_gate_monitor (
    input logic i_gated_clk
);

  import "DPI-C" function int fm_dv_gate_register(input string path);
  import "DPI-C" function void fm_dv_gate_tick(input int handle);

  int handle;
  longint unsigned ticks = 0;

  initial handle = fm_dv_gate_register($sformatf("%m"));

  always @(posedge i_gated_clk) begin
    ticks <= ticks + 1;
    if (handle >= 0) fm_dv_gate_tick(handle);
  end

  // With +gate_ticks every gate reports its rising edges at the end of a run,
  // which shows how often each domain ran in a kernel
  final begin
    if ($test$plusargs("gate_ticks")) $display("gate ticks %m %0d", ticks);
  end

endmodule
