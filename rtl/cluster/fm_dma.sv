// Cluster DMA engine for 1D, 2D and 3D strided transfers
module fm_dma
  import fm_pkg::*;
#(
    parameter int CORES = LARGE_CORES,
    parameter int CLUSTERS = LARGE_CLUSTERS,
    parameter int TCDM_BYTES = LARGE_BANKS * LARGE_BANK_WORDS * 4,
    parameter int L2_BYTES = LARGE_L2_BYTES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_cluster_id,

    // Peripheral registers
    input  logic        i_reg_valid,
    input  periph_req_t i_reg_req,
    output logic        o_reg_ready,
    output logic        o_reg_rsp_valid,
    output dmem_rsp_t   o_reg_rsp,

    // Local shared memory, four word ports
    output logic      [3:0] o_tcdm_req_valid,
    output tcdm_req_t [3:0] o_tcdm_req,
    input  logic      [3:0] i_tcdm_req_ready,
    input  logic      [3:0] i_tcdm_rsp_valid,
    input  tcdm_rsp_t [3:0] i_tcdm_rsp,

    // Bursts through the network interface
    output logic              o_ni_req_valid,
    output ni_burst_req_t     o_ni_req,
    input  logic              i_ni_req_ready,
    output logic              o_ni_wdata_valid,
    output logic [FLIT_W-1:0] o_ni_wdata,
    input  logic              i_ni_wdata_ready,
    input  logic              i_ni_rsp_valid,
    input  ni_burst_rsp_t     i_ni_rsp,

    output logic o_done_event,
    output logic o_queue_nonempty,
    output logic o_busy
);

endmodule
