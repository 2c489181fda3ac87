// Shared memory: word-interleaved banks behind a round-robin crossbar
module fm_tcdm
  import fm_pkg::*;
#(
    parameter int PORTS = 28,
    parameter int BANKS = LARGE_BANKS,
    parameter int BANK_WORDS = LARGE_BANK_WORDS,
    parameter int HARTS = LARGE_CORES
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic      [PORTS-1:0] i_req_valid,
    input  tcdm_req_t [PORTS-1:0] i_req,
    output logic      [PORTS-1:0] o_req_ready,
    output logic      [PORTS-1:0] o_rsp_valid,
    output tcdm_rsp_t [PORTS-1:0] o_rsp,

    input  logic i_test_en,
    output logic o_busy
);

endmodule
