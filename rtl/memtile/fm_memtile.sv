// Memory tile: L2 scratchpad and the AXI4 bridge to DRAM
module fm_memtile
  import fm_pkg::*;
#(
    parameter int L2_BYTES = LARGE_L2_BYTES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Link to the west port of router (0,0)
    input  flit_t   i_flit,
    output credit_t o_credit,
    output flit_t   o_flit,
    input  credit_t i_credit,

    // System bus access from the debug module
    input  logic        i_sba_valid,
    input  logic        i_sba_we,
    input  logic [31:0] i_sba_addr,
    input  logic [31:0] i_sba_wdata,
    output logic        o_sba_ready,
    output logic        o_sba_rsp_valid,
    output logic [31:0] o_sba_rsp_rdata,
    output logic        o_sba_rsp_err,

    // AXI4 manager
    output logic [  3:0] o_axi_awid,
    output logic [ 31:0] o_axi_awaddr,
    output logic [  7:0] o_axi_awlen,
    output logic [  2:0] o_axi_awsize,
    output logic [  1:0] o_axi_awburst,
    output logic         o_axi_awlock,
    output logic [  3:0] o_axi_awcache,
    output logic [  2:0] o_axi_awprot,
    output logic [  3:0] o_axi_awqos,
    output logic         o_axi_awvalid,
    input  logic         i_axi_awready,
    output logic [127:0] o_axi_wdata,
    output logic [ 15:0] o_axi_wstrb,
    output logic         o_axi_wlast,
    output logic         o_axi_wvalid,
    input  logic         i_axi_wready,
    input  logic [  3:0] i_axi_bid,
    input  logic [  1:0] i_axi_bresp,
    input  logic         i_axi_bvalid,
    output logic         o_axi_bready,
    output logic [  3:0] o_axi_arid,
    output logic [ 31:0] o_axi_araddr,
    output logic [  7:0] o_axi_arlen,
    output logic [  2:0] o_axi_arsize,
    output logic [  1:0] o_axi_arburst,
    output logic         o_axi_arlock,
    output logic [  3:0] o_axi_arcache,
    output logic [  2:0] o_axi_arprot,
    output logic [  3:0] o_axi_arqos,
    output logic         o_axi_arvalid,
    input  logic         i_axi_arready,
    input  logic [  3:0] i_axi_rid,
    input  logic [127:0] i_axi_rdata,
    input  logic [  1:0] i_axi_rresp,
    input  logic         i_axi_rlast,
    input  logic         i_axi_rvalid,
    output logic         o_axi_rready,

    output logic o_busy
);

endmodule
