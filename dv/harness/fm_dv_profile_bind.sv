// Cycle profile monitors in every core and vector unit, for the top-level harness only

bind fm_core fm_dv_core_monitor u_dv_core_profile (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_hart_id           (i_hart_id),
    .i_issue             (id_advance),
    .i_backend_advance   (backend_advance),
    .i_fetch_valid       (f_valid),
    .i_operand_wait      (id_hazard),
    .i_vector_stall      (wb_vector_stall),
    .i_vector_result_wait(u_writeback.vwait_r || u_writeback.vpushed_r),
    .i_memory_stall      (lsu_stall || order_stall),
    .i_writeback_wait    (wb_valid_r && !wb_ready),
    .i_mcycle_read       (wb_fire && wb_csr_access && (wb_r.insn[31:20] == 12'hB00))
);

bind fm_vector fm_dv_vector_monitor #(
    .LANES(LANES)
) u_dv_vector_profile (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_hart_id      (i_hart_id),
    .i_decode_valid (u_seq.decode_valid_r),
    .i_dispatch     (u_seq.dispatch),
    .i_decode_pipe  (u_seq.uop.pipe),
    .i_pipe_ready   (uop_ready),
    .i_alloc_ready  (u_seq.alloc_ready),
    .i_store_pending(i_scalar_store_pending),
    .i_query        (query),
    .i_sb_hazard    (sb_hazard),
    .i_hazard       (hazard),
    .i_issue        ({|(o_tcdm_req_valid & i_tcdm_req_ready), nlu_issue.valid, mul_issue.valid, alu_issue.valid}),
    .i_sb_valid     (u_seq.u_scoreboard.valid_r),
    .i_sb_done      (u_seq.u_scoreboard.done_r),
    .i_sb_older     (u_seq.u_scoreboard.older_r),
    .i_sb_mask      (u_seq.u_scoreboard.mask_pending_r),
    .i_sb_write     (u_seq.u_scoreboard.pending_write_r),
    .i_sb_read_a    (u_seq.u_scoreboard.pending_a_r),
    .i_sb_read_b    (u_seq.u_scoreboard.pending_b_r),
    .i_lsu_busy     (lsu_pending_r != '0),
    .i_tcdm_valid   (o_tcdm_req_valid),
    .i_tcdm_ready   (i_tcdm_req_ready)
);

bind fm_vector fm_dv_lane_monitor #(
    .LANES(LANES)
) u_dv_lane_requests (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_hart_id    (i_hart_id),
    .i_accept     (i_vq_valid && o_vq_ready),
    .i_accept_insn(i_vq.insn),
    .i_accept_rs1 (i_vq.rs1),
    .i_valid      (o_tcdm_req_valid),
    .i_request    (o_tcdm_req),
    .i_ready      (i_tcdm_req_ready)
);
