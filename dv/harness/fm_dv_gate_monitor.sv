// Rising edges of one gated clock, for the harness's gating figure
module fm_dv_gate_monitor (
    input logic i_gated_clk
);

  import "DPI-C" function int fm_dv_gate_register(input string path);
  import "DPI-C" function void fm_dv_gate_tick(input int handle);

  int handle;

  initial handle = fm_dv_gate_register($sformatf("%m"));

  always @(posedge i_gated_clk) begin
    if (handle >= 0) fm_dv_gate_tick(handle);
  end

endmodule
