// One cluster: cores with their vector units, shared memory, instruction
// cache, DMA, event unit and network interface
module fm_cluster
  import fm_pkg::*;
#(
    parameter int CLUSTERS = LARGE_CLUSTERS,
    parameter int CORES = LARGE_CORES,
    parameter int LANES = LARGE_LANES,
    parameter int BANKS = LARGE_BANKS,
    parameter int BANK_WORDS = LARGE_BANK_WORDS,
    parameter int L2_BYTES = LARGE_L2_BYTES,
    parameter int MESH_X = LARGE_MESH_X
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input logic [1:0] i_cluster_id,
    input logic [1:0] i_x,
    input logic [1:0] i_y,

    // Router local port
    input  flit_t   i_flit,
    output credit_t o_credit,
    output flit_t   o_flit,
    input  credit_t i_credit,

    // Host control
    input  logic [31:0]      i_boot_addr,
    input  logic [CORES-1:0] i_fetch_enable,
    input  logic [7:0]       i_doorbell_set,
    input  logic             i_power_request,
    output logic [31:0]      o_host_irq_set,
    input  logic             i_ndmreset,

    // Debug, one hart per core
    input  logic [CORES-1:0]       i_debug_halt_req,
    input  logic [CORES-1:0]       i_debug_resume_req,
    output logic [CORES-1:0]       o_debug_halted,
    output logic [CORES-1:0]       o_debug_unavailable,
    input  logic [CORES-1:0]       i_dbg_reg_valid,
    input  logic                   i_dbg_reg_write,
    input  logic [15:0]            i_dbg_reg_num,
    input  logic [31:0]            i_dbg_reg_wdata,
    output logic [CORES-1:0]       o_dbg_reg_done,
    output logic [CORES-1:0][31:0] o_dbg_reg_rdata,
    output logic [CORES-1:0]       o_dbg_reg_err,

    // Q-channel to the power controller
    input  logic i_qreq_n,
    output logic o_qaccept_n,
    output logic o_qdeny,
    output logic o_qactive
);

endmodule
