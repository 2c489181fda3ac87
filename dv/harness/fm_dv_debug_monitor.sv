// DMI requests and register accesses at the debug module's ports
module fm_dv_debug_monitor (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_dmi_valid,
    input logic       i_dmi_write,
    input logic [6:0] i_dmi_addr,
    input logic       i_reg_valid,
    input logic       i_reg_done
);

  import "DPI-C" function void fm_dv_dmi_request(
    input int unsigned write,
    input int unsigned address
  );
  import "DPI-C" function void fm_dv_register_request();
  import "DPI-C" function void fm_dv_register_done();

  always @(posedge i_clk) begin
    if (i_rst_n && i_dmi_valid) fm_dv_dmi_request(32'(i_dmi_write), 32'(i_dmi_addr));
    if (i_rst_n && i_reg_valid) fm_dv_register_request();
    if (i_rst_n && i_reg_done) fm_dv_register_done();
  end

endmodule
