// Cluster instruction cache with a four-line L0 per core
module fm_icache
  import fm_pkg::*;
#(
    parameter int CORES = LARGE_CORES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fetch ports, one per core
    input  logic [CORES-1:0]       i_fetch_valid,
    input  logic [CORES-1:0][31:0] i_fetch_addr,
    output logic [CORES-1:0]       o_fetch_ready,
    output logic [CORES-1:0]       o_fetch_rsp_valid,
    output logic [CORES-1:0][31:0] o_fetch_rsp_data,
    output logic [CORES-1:0]       o_fetch_rsp_err,
    input  logic [CORES-1:0]       i_fetch_kill,
    input  logic [CORES-1:0]       i_fence_i,

    // Line refills through the network interface
    output logic          o_refill_valid,
    output ni_burst_req_t o_refill_req,
    input  logic          i_refill_ready,
    input  logic          i_refill_rsp_valid,
    input  ni_burst_rsp_t i_refill_rsp,

    // Control register (invalidate all)
    input logic i_flush,

    output logic [CORES-1:0] o_perf_icache_miss,
    output logic [CORES-1:0] o_perf_l0_miss,
    output logic             o_busy
);

endmodule
