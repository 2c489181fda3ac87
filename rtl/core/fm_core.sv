// RV32IMC scalar core
module fm_core
  import fm_pkg::*;
#(
    parameter int CLUSTERS = LARGE_CLUSTERS,
    parameter int TCDM_BYTES = LARGE_BANKS * LARGE_BANK_WORDS * 4,
    parameter int L2_BYTES = LARGE_L2_BYTES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration, stable while out of reset
    input logic [31:0] i_hart_id,
    input logic [ 1:0] i_cluster_id,
    input logic [ 1:0] i_core_id,
    input logic [31:0] i_boot_addr,
    input logic        i_fetch_enable,

    // Instruction fetch, one response per accepted request, in order
    output logic        o_fetch_valid,
    output logic [31:0] o_fetch_addr,
    input  logic        i_fetch_ready,
    input  logic        i_fetch_rsp_valid,
    input  logic [31:0] i_fetch_rsp_data,
    input  logic        i_fetch_rsp_err,
    output logic        o_fetch_kill,
    output logic        o_fence_i,

    // Data port
    output logic      o_dmem_valid,
    output dmem_req_t o_dmem_req,
    input  logic      i_dmem_ready,
    input  logic      i_dmem_rsp_valid,
    input  dmem_rsp_t i_dmem_rsp,
    output logic      o_dmem_cancel,
    input  logic      i_posted_ack,
    input  logic      i_posted_err,

    // Interrupts
    input logic i_irq,

    // Vector issue queue and completions
    output logic   o_vq_valid,
    output vinsn_t o_vq,
    input  logic   i_vq_ready,
    input  logic   i_vdone_valid,
    input  vdone_t i_vdone,
    input  logic   i_vmem_retire,
    input  logic   i_vec_idle,
    output logic   o_scalar_store_pending,

    // Protection state for the vector unit's element checks
    output logic [3:0][ 7:0] o_pmp_cfg,
    output logic [3:0][31:0] o_pmp_addr,
    output logic             o_priv_user,

    // Debug
    input  logic        i_debug_halt_req,
    input  logic        i_debug_resume_req,
    output logic        o_debug_halted,
    input  logic        i_dbg_reg_valid,
    input  logic        i_dbg_reg_write,
    input  logic [15:0] i_dbg_reg_num,
    input  logic [31:0] i_dbg_reg_wdata,
    output logic        o_dbg_reg_done,
    output logic [31:0] o_dbg_reg_rdata,
    output logic        o_dbg_reg_err,

    // Events for the performance counters
    input logic i_perf_icache_miss,
    input logic i_perf_l0_miss,

    // Power
    output logic o_sleeping,
    output logic o_busy
);

endmodule
