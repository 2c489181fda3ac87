// Trace monitors in every core and vector unit, for the top-level harness only

bind fm_core fm_dv_commit_monitor u_dv_commit_monitor (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_hart_id(i_hart_id),
    .i_commit(o_trace_commit),
    .i_store(o_trace_store)
);

bind fm_vector fm_dv_vector_store_monitor #(
    .LANES(LANES)
) u_dv_vector_store_monitor (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_hart_id(i_hart_id),
    .i_store(o_trace_vstore)
);
