// Port monitor on the debug module, for the top-level harness only

bind fm_debug fm_dv_debug_monitor u_dv_debug (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_dmi_valid(i_dmi_valid),
    .i_dmi_write(i_dmi_write),
    .i_dmi_addr (i_dmi_addr),
    .i_reg_valid(|o_reg_valid),
    .i_reg_done (|i_reg_done)
);
