// Cluster network interface
module fm_ni
  import fm_pkg::*;
#(
    parameter int CORES = LARGE_CORES,
    parameter int MESH_X = LARGE_MESH_X
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cluster_rst_n,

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
    input  logic              i_dma_req_valid,
    input  ni_burst_req_t     i_dma_req,
    output logic              o_dma_req_ready,
    input  logic              i_dma_wdata_valid,
    input  logic [FLIT_W-1:0] i_dma_wdata,
    output logic              o_dma_wdata_ready,
    output logic              o_dma_rsp_valid,
    output ni_burst_rsp_t     o_dma_rsp,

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

endmodule
