// Cover points of the test plan, bound into every build that holds their unit

bind fm_nlu fm_dv_cover_nlu u_dv_cover_nlu (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_valid  (i_valid),
    .i_op     (i_op),
    .i_operand(i_operand),
    .i_scalar (i_scalar)
);

bind fm_cluster fm_dv_cover_cluster #(
    .CORES(CORES),
    .LANES(LANES),
    .BANKS(BANKS),
    .PORTS(PORTS),
    .BARRIERS(NUM_BARRIERS)
) u_dv_cover_cluster (
    .i_clk            (i_clk),
    .i_rst_n          (u_ebp.i_cluster_rst_n),
    .i_req_valid      (tcdm_req_valid),
    .i_req            (tcdm_req),
    .i_barrier_release(u_ebp.bar_release),
    .i_dma_done       (dma_done_event),
    .i_qreq_n         (i_qreq_n)
);
