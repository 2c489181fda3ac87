// Event, barrier and power unit
module fm_ebp
  import fm_pkg::*;
#(
    parameter int CORES = LARGE_CORES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cluster_rst_n,

    input logic [1:0] i_cluster_id,

    // Peripheral registers, including the wait register
    input  logic        i_reg_valid,
    input  periph_req_t i_reg_req,
    output logic        o_reg_ready,
    output logic        o_reg_rsp_valid,
    output dmem_rsp_t   o_reg_rsp,
    input  logic [CORES-1:0] i_wait_cancel,

    // Event sources
    input logic       i_dma_event,
    input logic [7:0] i_doorbell_set,
    input logic [CORES-1:0] i_bus_error,

    // Interrupts
    output logic [CORES-1:0] o_core_irq,
    output logic [31:0]      o_host_irq_set,

    // Power state of the units
    input logic [CORES-1:0] i_core_sleeping,
    input logic [CORES-1:0] i_core_busy,
    input logic [CORES-1:0] i_vector_busy,
    input logic             i_dma_busy,
    input logic             i_dma_queue_nonempty,
    input logic             i_ni_busy,
    input logic             i_icache_busy,
    input logic             i_tcdm_busy,
    input logic             i_power_request,

    // Clock enables
    output logic [CORES-1:0] o_core_clk_en,
    output logic [CORES-1:0] o_vector_clk_en,
    output logic             o_dma_clk_en,
    output logic             o_icache_clk_en,
    output logic             o_tcdm_clk_en,

    // Q-channel and cluster reset
    input  logic i_qreq_n,
    output logic o_qaccept_n,
    output logic o_qdeny,
    output logic o_qactive,
    output logic o_cluster_rst_req
);

endmodule
