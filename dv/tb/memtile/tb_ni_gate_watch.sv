// Counts the clock gates of the bench's network interface and their edges

module tb_ni_gate_watch (
    input logic o_clk
);

  function automatic bit under(string path, string prefix);
    if (path.len() < prefix.len()) return 1'b0;
    return path.substr(0, prefix.len() - 1) == prefix;
  endfunction

  string path;
  bit ni_gate;
  bit rx_gate;

  initial begin
    path = $sformatf("%m");
    ni_gate = under(path, "tb_memtile.u_ni.");
    rx_gate = under(path, "tb_memtile.u_ni.u_rx.");
    if (ni_gate) tb_memtile.ni_gates++;
    if (rx_gate) tb_memtile.ni_rx_gates++;
  end

  always @(posedge o_clk) begin
    if (ni_gate) tb_memtile.ni_gate_edges++;
  end

endmodule

bind fm_clock_gate tb_ni_gate_watch u_ni_gate_watch (.o_clk(o_clk));
