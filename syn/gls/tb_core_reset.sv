// Scalar core netlist leaving reset from an all-X start
`timescale 1ps / 1ps
module tb_core_reset;
  import fm_pkg::*;

  `include "tb_reset.svh"

  logic i_rst_n;

  logic o_fetch_valid;
  logic [31:0] o_fetch_addr;
  logic o_fetch_kill;
  logic o_fence_i;
  logic o_dmem_valid;
  dmem_req_t o_dmem_req;
  logic o_dmem_cancel;
  logic o_vq_valid;
  vinsn_t o_vq;
  logic o_scalar_store_pending;
  logic [3:0][7:0] o_pmp_cfg;
  logic [3:0][31:0] o_pmp_addr;
  logic o_priv_user;
  logic o_debug_halted;
  logic o_dbg_reg_done;
  logic [31:0] o_dbg_reg_rdata;
  logic o_dbg_reg_err;
  logic o_sleeping;
  logic o_busy;
  logic o_quiet;
  commit_trace_t o_trace_commit;
  store_trace_t o_trace_store;

  // Last core of the large build, started with FETCH_EN set. Fetches are
  // accepted and never answered, as on a refill that takes longer than the run.
  fm_core dut (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_hart_id             (32'd15),
      .i_cluster_id          (2'd3),
      .i_core_id             (2'd3),
      .i_boot_addr           (32'h8000_0000),
      .i_fetch_enable        (1'b1),
      .o_fetch_valid         (o_fetch_valid),
      .o_fetch_addr          (o_fetch_addr),
      .i_fetch_ready         (1'b1),
      .i_fetch_rsp_valid     (1'b0),
      .i_fetch_rsp_data      ('x),
      .i_fetch_rsp_err       (1'bx),
      .o_fetch_kill          (o_fetch_kill),
      .o_fence_i             (o_fence_i),
      .o_dmem_valid          (o_dmem_valid),
      .o_dmem_req            (o_dmem_req),
      .i_dmem_ready          (1'b1),
      .i_dmem_rsp_valid      (1'b0),
      .i_dmem_rsp            ('x),
      .o_dmem_cancel         (o_dmem_cancel),
      .i_posted_ack          (1'b0),
      .i_posted_err          (1'b0),
      .i_irq                 (1'b0),
      .o_vq_valid            (o_vq_valid),
      .o_vq                  (o_vq),
      .i_vq_ready            (1'b1),
      .i_vdone_valid         (1'b0),
      .i_vdone               ('x),
      .i_vmem_retire         (1'b0),
      .i_vec_idle            (1'b1),
      .o_scalar_store_pending(o_scalar_store_pending),
      .o_pmp_cfg             (o_pmp_cfg),
      .o_pmp_addr            (o_pmp_addr),
      .o_priv_user           (o_priv_user),
      .i_debug_halt_req      (1'b0),
      .i_debug_resume_req    (1'b0),
      .o_debug_halted        (o_debug_halted),
      .i_dbg_reg_valid       (1'b0),
      .i_dbg_reg_write       (1'bx),
      .i_dbg_reg_num         ('x),
      .i_dbg_reg_wdata       ('x),
      .o_dbg_reg_done        (o_dbg_reg_done),
      .o_dbg_reg_rdata       (o_dbg_reg_rdata),
      .o_dbg_reg_err         (o_dbg_reg_err),
      .i_perf_icache_miss    (1'b0),
      .i_perf_l0_miss        (1'b0),
      .i_perf_vstall         (1'b0),
      .o_sleeping            (o_sleeping),
      .o_busy                (o_busy),
      .o_quiet               (o_quiet),
      .o_trace_commit        (o_trace_commit),
      .o_trace_store         (o_trace_store)
  );

  // The trace outputs serve verification only and are not checked. PMP
  // addresses matter only behind a region's mode, which pmpcfg holds.
  task automatic check_outputs();
    expect_known("o_fetch_valid", o_fetch_valid);
    expect_known_when(o_fetch_valid, "o_fetch_addr", o_fetch_addr);
    expect_known("o_fetch_kill", o_fetch_kill);
    expect_known("o_fence_i", o_fence_i);
    expect_known("o_dmem_valid", o_dmem_valid);
    expect_known_when(o_dmem_valid, "o_dmem_req", o_dmem_req);
    expect_known("o_dmem_cancel", o_dmem_cancel);
    expect_known("o_vq_valid", o_vq_valid);
    expect_known_when(o_vq_valid, "o_vq", o_vq);
    expect_known("o_scalar_store_pending", o_scalar_store_pending);
    expect_known("o_pmp_cfg", o_pmp_cfg);
    expect_known("o_priv_user", o_priv_user);
    expect_known("o_debug_halted", o_debug_halted);
    expect_known("o_dbg_reg_done", o_dbg_reg_done);
    expect_known_when(o_dbg_reg_done, "o_dbg_reg_rdata", o_dbg_reg_rdata);
    expect_known_when(o_dbg_reg_done, "o_dbg_reg_err", o_dbg_reg_err);
    expect_known("o_sleeping", o_sleeping);
    expect_known("o_busy", o_busy);
    expect_known("o_quiet", o_quiet);

    // The boot fetch is offered from the second reset cycle on, so that it
    // goes out in the first cycle after the release
    if (current_cycle() <= RESET_CYCLES) begin
      expect_value("o_fetch_valid", o_fetch_valid, 1'b1);
      expect_value("o_fetch_addr", o_fetch_addr, 32'h8000_0000);
      expect_value("o_fetch_kill", o_fetch_kill, 1'b0);
    end
  endtask

  initial begin
    i_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge i_clk);
    i_rst_n = 1'b1;
    finish_check("core", RESET_CYCLES);
  end
endmodule
