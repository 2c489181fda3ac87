// Behavioural stand-in with the ports of fm_top, for checking the harness
module fm_standin_top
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

  import "DPI-C" function void fm_standin_init(input bit small_build);

  import "DPI-C" function void fm_standin_edge(
    input bit rst_n,
    input bit psel,
    input bit penable,
    input bit pwrite,
    input int unsigned paddr,
    input int unsigned pwdata,
    input int unsigned pstrb,
    input bit awready,
    input bit wready,
    input int unsigned bid,
    input int unsigned bresp,
    input bit bvalid,
    input bit arready,
    input int unsigned rid,
    input bit [127:0] rdata,
    input int unsigned rresp,
    input bit rlast,
    input bit rvalid,
    input int unsigned qreq_n,
    output bit pready,
    output int unsigned prdata,
    output bit pslverr,
    output int unsigned awid,
    output int unsigned awaddr,
    output int unsigned awlen,
    output int unsigned awsize,
    output bit awvalid,
    output bit [127:0] wdata,
    output int unsigned wstrb,
    output bit wlast,
    output bit wvalid,
    output int unsigned arid,
    output int unsigned araddr,
    output int unsigned arlen,
    output int unsigned arsize,
    output bit arvalid,
    output int unsigned qaccept_n,
    output int unsigned qdeny,
    output int unsigned qactive,
    output int unsigned irq
  );

  // DPI-C hands over whole words, and the ports take their low bits
  /* verilator lint_off UNUSEDSIGNAL */
  bit                  pready_r;
  int unsigned         prdata_r;
  bit                  pslverr_r;
  int unsigned         awid_r;
  int unsigned         awaddr_r;
  int unsigned         awlen_r;
  int unsigned         awsize_r;
  bit                  awvalid_r;
  bit          [127:0] wdata_r;
  int unsigned         wstrb_r;
  bit                  wlast_r;
  bit                  wvalid_r;
  int unsigned         arid_r;
  int unsigned         araddr_r;
  int unsigned         arlen_r;
  int unsigned         arsize_r;
  bit                  arvalid_r;
  int unsigned         qaccept_n_r;
  int unsigned         qdeny_r;
  int unsigned         qactive_r;
  int unsigned         irq_r;
  /* verilator lint_on UNUSEDSIGNAL */

  initial fm_standin_init(SMALL);

  always @(posedge i_clk) begin
    fm_standin_edge(
        i_rst_n, i_psel, i_penable, i_pwrite, {20'b0, i_paddr}, i_pwdata, {28'b0, i_pstrb},
        i_axi_awready, i_axi_wready, {28'b0, i_axi_bid}, {30'b0, i_axi_bresp}, i_axi_bvalid,
        i_axi_arready, {28'b0, i_axi_rid}, i_axi_rdata, {30'b0, i_axi_rresp}, i_axi_rlast,
        i_axi_rvalid, {{(32 - CLUSTERS) {1'b0}}, i_qreq_n}, pready_r, prdata_r, pslverr_r, awid_r,
        awaddr_r, awlen_r, awsize_r, awvalid_r, wdata_r, wstrb_r, wlast_r, wvalid_r, arid_r,
        araddr_r, arlen_r, arsize_r, arvalid_r, qaccept_n_r, qdeny_r, qactive_r, irq_r);
  end

  assign o_pready = pready_r;
  assign o_prdata = prdata_r;
  assign o_pslverr = pslverr_r;

  assign o_axi_awid = awid_r[3:0];
  assign o_axi_awaddr = awaddr_r;
  assign o_axi_awlen = awlen_r[7:0];
  assign o_axi_awsize = awsize_r[2:0];
  assign o_axi_awburst = 2'b01;
  assign o_axi_awlock = 1'b0;
  assign o_axi_awcache = 4'b0011;
  assign o_axi_awprot = 3'b000;
  assign o_axi_awqos = 4'b0000;
  assign o_axi_awvalid = awvalid_r;
  assign o_axi_wdata = wdata_r;
  assign o_axi_wstrb = wstrb_r[15:0];
  assign o_axi_wlast = wlast_r;
  assign o_axi_wvalid = wvalid_r;
  assign o_axi_bready = 1'b1;
  assign o_axi_arid = arid_r[3:0];
  assign o_axi_araddr = araddr_r;
  assign o_axi_arlen = arlen_r[7:0];
  assign o_axi_arsize = arsize_r[2:0];
  assign o_axi_arburst = 2'b01;
  assign o_axi_arlock = 1'b0;
  assign o_axi_arcache = 4'b0011;
  assign o_axi_arprot = 3'b000;
  assign o_axi_arqos = 4'b0000;
  assign o_axi_arvalid = arvalid_r;
  assign o_axi_rready = 1'b1;

  assign o_qaccept_n = qaccept_n_r[CLUSTERS-1:0];
  assign o_qdeny = qdeny_r[CLUSTERS-1:0];
  assign o_qactive = qactive_r[CLUSTERS-1:0];
  assign o_irq = irq_r[CLUSTERS-1:0];

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{i_test_en, i_pprot};
  // verilator lint_on UNUSEDSIGNAL

endmodule
