// Power monitors in every clock gate, event unit and core, for the top-level harness only

bind fm_clock_gate fm_dv_gate_monitor u_dv_gate (.i_gated_clk(o_clk));

bind fm_ebp fm_dv_wake_monitor #(
    .CORES   (CORES),
    .BARRIERS(NUM_BARRIERS)
) u_dv_wake (
    .i_clk       (i_clk),
    .i_rst_n     (i_cluster_rst_n),
    .i_cluster_id(i_cluster_id),
    .i_release   (bar_release),
    .i_wake      (wake)
);

bind fm_core fm_dv_issue_monitor u_dv_issue (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_hart_id(i_hart_id),
    .i_issue  (id_advance)
);

bind fm_cluster fm_dv_sync_monitor #(
    .BARRIERS(NUM_BARRIERS)
) u_dv_sync (
    .i_clk       (i_clk),
    .i_rst_n     (u_ebp.i_cluster_rst_n),
    .i_cluster_id(u_ebp.i_cluster_id),
    .i_release   (u_ebp.bar_release),
    .i_dma_done  (dma_done_event),
    .i_qreq_n    (i_qreq_n)
);
