// Vector unit of one core: sequencer, lanes with their NLUs, load-store unit
module fm_vector
  import fm_pkg::*;
#(
    parameter int LANES = LARGE_LANES,
    parameter int CLUSTERS = LARGE_CLUSTERS,
    parameter int TCDM_BYTES = LARGE_BANKS * LARGE_BANK_WORDS * 4,
    parameter int L2_BYTES = LARGE_L2_BYTES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_cluster_id,
    input logic [1:0] i_core_id,

    // Issue queue and completions, to and from the core
    input  logic   i_vq_valid,
    input  vinsn_t i_vq,
    output logic   o_vq_ready,
    output logic   o_vdone_valid,
    output vdone_t o_vdone,
    output logic   o_vmem_retire,
    output logic   o_idle,
    input  logic   i_scalar_store_pending,

    input logic [3:0][ 7:0] i_pmp_cfg,
    input logic [3:0][31:0] i_pmp_addr,
    input logic             i_priv_user,

    // One shared-memory port per lane
    output logic      [LANES-1:0] o_tcdm_req_valid,
    output tcdm_req_t [LANES-1:0] o_tcdm_req,
    input  logic      [LANES-1:0] i_tcdm_req_ready,
    input  logic      [LANES-1:0] i_tcdm_rsp_valid,
    input  tcdm_rsp_t [LANES-1:0] i_tcdm_rsp,

    // Remote elements through the network interface
    output logic         o_ni_req_valid,
    output ni_word_req_t o_ni_req,
    input  logic         i_ni_req_ready,
    input  logic         i_ni_rsp_valid,
    input  ni_word_rsp_t i_ni_rsp,

    output logic o_perf_vstall
);

endmodule
