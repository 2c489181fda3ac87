// Fumitory-MCC top level
module fm_top
  import fm_pkg::*;
#(
    parameter bit SMALL = 1'b0,
    localparam int CLUSTERS = SMALL ? SMALL_CLUSTERS : LARGE_CLUSTERS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // APB4 slave
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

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

    // Q-channel, one per cluster
    input  logic [CLUSTERS-1:0] i_qreq_n,
    output logic [CLUSTERS-1:0] o_qaccept_n,
    output logic [CLUSTERS-1:0] o_qdeny,
    output logic [CLUSTERS-1:0] o_qactive,

    // Level interrupts to the host, one per cluster
    output logic [CLUSTERS-1:0] o_irq
);

endmodule
