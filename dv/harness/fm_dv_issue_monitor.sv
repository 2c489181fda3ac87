// Instructions leaving decode in one core, on the core's own clock
module fm_dv_issue_monitor (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [31:0] i_hart_id,
    input logic        i_issue
);

  import "DPI-C" function void fm_dv_issue(input int unsigned hart);

  always @(posedge i_clk) begin
    if (i_rst_n && i_issue) fm_dv_issue(i_hart_id);
  end

endmodule
