// Cluster network interface
module fm_ni
  import fm_pkg::*;
#(
    parameter int CORES = LARGE_CORES,
    parameter int MESH_X = LARGE_MESH_X,
    parameter int CLUSTERS = LARGE_CLUSTERS,
    parameter int BANKS = LARGE_BANKS,
    parameter int BANK_WORDS = LARGE_BANK_WORDS,
    parameter int VC_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cluster_rst_n,
    input logic i_test_en,

    input logic [1:0] i_x,
    input logic [1:0] i_y,

    // Router local port
    input  flit_t   i_flit,
    output credit_t o_credit,
    output flit_t   o_flit,
    input  credit_t i_credit,

    // Instruction cache refills
    input  logic          i_refill_valid,
    input  ni_burst_req_t i_refill_req,
    output logic          o_refill_ready,
    output logic          o_refill_rsp_valid,
    output ni_burst_rsp_t o_refill_rsp,

    // DMA bursts
    input  logic                       i_dma_req_valid,
    input  ni_burst_req_t              i_dma_req,
    output logic                       o_dma_req_ready,
    input  logic                       i_dma_wdata_valid,
    input  logic          [FLIT_W-1:0] i_dma_wdata,
    output logic                       o_dma_wdata_ready,
    output logic                       o_dma_rsp_valid,
    output ni_burst_rsp_t              o_dma_rsp,

    // Scalar remote accesses, one port per core
    input  logic         [CORES-1:0] i_core_req_valid,
    input  ni_word_req_t [CORES-1:0] i_core_req,
    output logic         [CORES-1:0] o_core_req_ready,
    output logic         [CORES-1:0] o_core_rsp_valid,
    output ni_word_rsp_t [CORES-1:0] o_core_rsp,

    // Vector remote elements, one port per core
    input  logic         [CORES-1:0] i_vlsu_req_valid,
    input  ni_word_req_t [CORES-1:0] i_vlsu_req,
    output logic         [CORES-1:0] o_vlsu_req_ready,
    output logic         [CORES-1:0] o_vlsu_rsp_valid,
    output ni_word_rsp_t [CORES-1:0] o_vlsu_rsp,

    // Incoming requests served on the local shared memory
    output logic      [3:0] o_tcdm_req_valid,
    output tcdm_req_t [3:0] o_tcdm_req,
    input  logic      [3:0] i_tcdm_req_ready,
    input  logic      [3:0] i_tcdm_rsp_valid,
    input  tcdm_rsp_t [3:0] i_tcdm_rsp,

    // Power and reset
    output logic o_busy,
    output logic o_outstanding,
    output logic o_wake_request,
    output logic o_reset_hold
);

  logic [NUM_VCS-1:0] rx_valid;
  flit_t [NUM_VCS-1:0] rx_flit;
  logic [NUM_VCS-1:0] rx_pop;
  logic [NUM_VCS-1:0] tx_valid;
  flit_t [NUM_VCS-1:0] tx_flit;
  logic [NUM_VCS-1:0] tx_ready;
  logic rx_busy;
  logic tx_busy;
  logic requester_busy;
  logic server_busy;

  localparam int REQ_BULK = 2 * VNET_REQ + VC_BULK;
  localparam int REQ_WORD = 2 * VNET_REQ + VC_WORD;
  localparam int RSP_BULK = 2 * VNET_RSP + VC_BULK;
  localparam int RSP_WORD = 2 * VNET_RSP + VC_WORD;

  // The receive buffers gate each entry, because 16 flits of payload would
  // otherwise be clocked in every cycle of an idle cluster
  fm_link_rx #(
      .VC_DEPTH   (VC_DEPTH),
      .ENTRY_GATES(1'b1)
  ) u_rx (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_flit   (i_flit),
      .o_credit (o_credit),
      .o_valid  (rx_valid),
      .o_flit   (rx_flit),
      .i_pop    (rx_pop),
      .o_busy   (rx_busy)
  );

  fm_link_tx #(
      .VC_DEPTH(VC_DEPTH)
  ) u_tx (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (tx_valid),
      .i_flit  (tx_flit),
      .o_ready (tx_ready),
      .o_flit  (o_flit),
      .i_credit(i_credit),
      .o_busy  (tx_busy)
  );

  fm_ni_requester #(
      .CORES   (CORES),
      .CLUSTERS(CLUSTERS)
  ) u_requester (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cluster_rst_n   (i_cluster_rst_n),
      .i_x               (i_x),
      .i_y               (i_y),
      .o_word_valid      (tx_valid[REQ_WORD]),
      .o_word_flit       (tx_flit[REQ_WORD]),
      .i_word_ready      (tx_ready[REQ_WORD]),
      .o_bulk_valid      (tx_valid[REQ_BULK]),
      .o_bulk_flit       (tx_flit[REQ_BULK]),
      .i_bulk_ready      (tx_ready[REQ_BULK]),
      .i_word_rsp_valid  (rx_valid[RSP_WORD]),
      .i_word_rsp_flit   (rx_flit[RSP_WORD]),
      .o_word_rsp_pop    (rx_pop[RSP_WORD]),
      .i_bulk_rsp_valid  (rx_valid[RSP_BULK]),
      .i_bulk_rsp_flit   (rx_flit[RSP_BULK]),
      .o_bulk_rsp_pop    (rx_pop[RSP_BULK]),
      .i_refill_valid    (i_refill_valid),
      .i_refill_req      (i_refill_req),
      .o_refill_ready    (o_refill_ready),
      .o_refill_rsp_valid(o_refill_rsp_valid),
      .o_refill_rsp      (o_refill_rsp),
      .i_dma_req_valid   (i_dma_req_valid),
      .i_dma_req         (i_dma_req),
      .o_dma_req_ready   (o_dma_req_ready),
      .i_dma_wdata_valid (i_dma_wdata_valid),
      .i_dma_wdata       (i_dma_wdata),
      .o_dma_wdata_ready (o_dma_wdata_ready),
      .o_dma_rsp_valid   (o_dma_rsp_valid),
      .o_dma_rsp         (o_dma_rsp),
      .i_core_req_valid  (i_core_req_valid),
      .i_core_req        (i_core_req),
      .o_core_req_ready  (o_core_req_ready),
      .o_core_rsp_valid  (o_core_rsp_valid),
      .o_core_rsp        (o_core_rsp),
      .i_vlsu_req_valid  (i_vlsu_req_valid),
      .i_vlsu_req        (i_vlsu_req),
      .o_vlsu_req_ready  (o_vlsu_req_ready),
      .o_vlsu_rsp_valid  (o_vlsu_rsp_valid),
      .o_vlsu_rsp        (o_vlsu_rsp),
      .o_outstanding     (o_outstanding),
      .o_reset_hold      (o_reset_hold),
      .o_busy            (requester_busy)
  );

  fm_ni_server #(
      .TCDM_BYTES(BANKS * BANK_WORDS * 4)
  ) u_server (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cluster_rst_n (i_cluster_rst_n),
      .i_test_en       (i_test_en),
      .i_x             (i_x),
      .i_y             (i_y),
      .i_word_valid    (rx_valid[REQ_WORD]),
      .i_word_flit     (rx_flit[REQ_WORD]),
      .o_word_pop      (rx_pop[REQ_WORD]),
      .i_bulk_valid    (rx_valid[REQ_BULK]),
      .i_bulk_flit     (rx_flit[REQ_BULK]),
      .o_bulk_pop      (rx_pop[REQ_BULK]),
      .o_word_rsp_valid(tx_valid[RSP_WORD]),
      .o_word_rsp_flit (tx_flit[RSP_WORD]),
      .i_word_rsp_ready(tx_ready[RSP_WORD]),
      .o_bulk_rsp_valid(tx_valid[RSP_BULK]),
      .o_bulk_rsp_flit (tx_flit[RSP_BULK]),
      .i_bulk_rsp_ready(tx_ready[RSP_BULK]),
      .o_tcdm_req_valid(o_tcdm_req_valid),
      .o_tcdm_req      (o_tcdm_req),
      .i_tcdm_req_ready(i_tcdm_req_ready),
      .i_tcdm_rsp_valid(i_tcdm_rsp_valid),
      .i_tcdm_rsp      (i_tcdm_rsp),
      .o_wake_request  (o_wake_request),
      .o_busy          (server_busy)
  );

  assign o_busy = rx_busy || tx_busy || requester_busy || server_busy;

`ifndef SYNTHESIS
  // Cluster c sits at x = c mod 2, which the address decode relies on
  initial begin
    assert (MESH_X == 2)
    else $fatal(1, "fm_ni expects two mesh columns");
  end
`endif

endmodule
