// Network interface netlist leaving reset from an all-X start
`timescale 1ps / 1ps
module tb_ni_reset;
  import fm_pkg::*;

  parameter int CORES = LARGE_CORES;

  `include "tb_reset.svh"

  logic i_rst_n;
  logic i_cluster_rst_n;
  flit_t idle_flit;

  credit_t o_credit;
  flit_t o_flit;
  logic o_refill_ready;
  logic o_refill_rsp_valid;
  ni_burst_rsp_t o_refill_rsp;
  logic o_dma_req_ready;
  logic o_dma_wdata_ready;
  logic o_dma_rsp_valid;
  ni_burst_rsp_t o_dma_rsp;
  logic [CORES-1:0] o_core_req_ready;
  logic [CORES-1:0] o_core_rsp_valid;
  ni_word_rsp_t [CORES-1:0] o_core_rsp;
  logic [CORES-1:0] o_vlsu_req_ready;
  logic [CORES-1:0] o_vlsu_rsp_valid;
  ni_word_rsp_t [CORES-1:0] o_vlsu_rsp;
  logic [3:0] o_tcdm_req_valid;
  tcdm_req_t [3:0] o_tcdm_req;
  logic o_busy;
  logic o_outstanding;
  logic o_wake_request;
  logic o_reset_hold;

  // Idle link with unknown payload
  // Cluster 3 of the large build, at (1,1)
  fm_ni dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cluster_rst_n   (i_cluster_rst_n),
      .i_test_en         (1'b0),
      .i_x               (2'd1),
      .i_y               (2'd1),
      .i_flit            (idle_flit),
      .o_credit          (o_credit),
      .o_flit            (o_flit),
      .i_credit          ('0),
      .i_refill_valid    (1'b0),
      .i_refill_req      ('x),
      .o_refill_ready    (o_refill_ready),
      .o_refill_rsp_valid(o_refill_rsp_valid),
      .o_refill_rsp      (o_refill_rsp),
      .i_dma_req_valid   (1'b0),
      .i_dma_req         ('x),
      .o_dma_req_ready   (o_dma_req_ready),
      .i_dma_wdata_valid (1'b0),
      .i_dma_wdata       ('x),
      .o_dma_wdata_ready (o_dma_wdata_ready),
      .o_dma_rsp_valid   (o_dma_rsp_valid),
      .o_dma_rsp         (o_dma_rsp),
      .i_core_req_valid  ('0),
      .i_core_req        ('x),
      .o_core_req_ready  (o_core_req_ready),
      .o_core_rsp_valid  (o_core_rsp_valid),
      .o_core_rsp        (o_core_rsp),
      .i_vlsu_req_valid  ('0),
      .i_vlsu_req        ('x),
      .o_vlsu_req_ready  (o_vlsu_req_ready),
      .o_vlsu_rsp_valid  (o_vlsu_rsp_valid),
      .o_vlsu_rsp        (o_vlsu_rsp),
      .o_tcdm_req_valid  (o_tcdm_req_valid),
      .o_tcdm_req        (o_tcdm_req),
      .i_tcdm_req_ready  ('1),
      .i_tcdm_rsp_valid  ('0),
      .i_tcdm_rsp        ('x),
      .o_busy            (o_busy),
      .o_outstanding     (o_outstanding),
      .o_wake_request    (o_wake_request),
      .o_reset_hold      (o_reset_hold)
  );

  task automatic check_outputs();
    flit_t flit;
    flit = o_flit;
    expect_known("o_credit", o_credit);
    expect_known("o_flit.valid", flit.valid);
    expect_known_when(flit.valid, "o_flit", flit);
    expect_known("o_refill_ready", o_refill_ready);
    expect_known("o_refill_rsp_valid", o_refill_rsp_valid);
    expect_known_when(o_refill_rsp_valid, "o_refill_rsp", o_refill_rsp);
    expect_known("o_dma_req_ready", o_dma_req_ready);
    expect_known("o_dma_wdata_ready", o_dma_wdata_ready);
    expect_known("o_dma_rsp_valid", o_dma_rsp_valid);
    expect_known_when(o_dma_rsp_valid, "o_dma_rsp", o_dma_rsp);
    expect_known("o_core_req_ready", o_core_req_ready);
    expect_known("o_core_rsp_valid", o_core_rsp_valid);
    expect_known("o_vlsu_req_ready", o_vlsu_req_ready);
    expect_known("o_vlsu_rsp_valid", o_vlsu_rsp_valid);
    for (int core = 0; core < CORES; core++) begin
      expect_known_when(o_core_rsp_valid[core], $sformatf("o_core_rsp[%0d]", core),
                        o_core_rsp[core]);
      expect_known_when(o_vlsu_rsp_valid[core], $sformatf("o_vlsu_rsp[%0d]", core),
                        o_vlsu_rsp[core]);
    end
    expect_known("o_tcdm_req_valid", o_tcdm_req_valid);
    for (int port = 0; port < 4; port++) begin
      expect_known_when(o_tcdm_req_valid[port], $sformatf("o_tcdm_req[%0d]", port),
                        o_tcdm_req[port]);
    end
    expect_known("o_busy", o_busy);
    expect_known("o_outstanding", o_outstanding);
    expect_known("o_wake_request", o_wake_request);
    expect_known("o_reset_hold", o_reset_hold);
  endtask

  // Block reset first, the cluster reset one cycle later
  initial begin
    idle_flit = 'x;
    idle_flit.valid = 1'b0;
    i_rst_n = 1'b0;
    i_cluster_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge i_clk);
    i_rst_n = 1'b1;
    @(negedge i_clk);
    i_cluster_rst_n = 1'b1;
    finish_check("ni", RESET_CYCLES);
  end
endmodule
