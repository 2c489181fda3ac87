// Top-level netlist leaving reset from an all-X start
`timescale 1ps / 1ps
module tb_top_reset;
  import fm_pkg::*;

  // The parameters of fm_top, so that a build's parameter list applies as
  // it is. Only the cluster count shapes the ports.
  parameter bit SMALL = 1'b0;
  parameter int CLUSTERS = SMALL ? SMALL_CLUSTERS : LARGE_CLUSTERS;
  parameter int CORES = SMALL ? SMALL_CORES : LARGE_CORES;
  parameter int LANES = SMALL ? SMALL_LANES : LARGE_LANES;
  parameter int BANKS = SMALL ? SMALL_BANKS : LARGE_BANKS;
  parameter int BANK_WORDS = SMALL ? SMALL_BANK_WORDS : LARGE_BANK_WORDS;
  parameter int L2_BYTES = SMALL ? SMALL_L2_BYTES : LARGE_L2_BYTES;
  parameter int MESH_X = SMALL ? SMALL_MESH_X : LARGE_MESH_X;
  parameter int MESH_Y = SMALL ? SMALL_MESH_Y : LARGE_MESH_Y;
  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES = 256;

  logic i_clk = 1'b0;
  logic i_rst_n;
  int errors = 0;

  // APB
  logic o_pready;
  logic [31:0] o_prdata;
  logic o_pslverr;

  // AXI write
  logic [3:0] o_axi_awid;
  logic [31:0] o_axi_awaddr;
  logic [7:0] o_axi_awlen;
  logic [2:0] o_axi_awsize;
  logic [1:0] o_axi_awburst;
  logic o_axi_awlock;
  logic [3:0] o_axi_awcache;
  logic [2:0] o_axi_awprot;
  logic [3:0] o_axi_awqos;
  logic o_axi_awvalid;
  logic [127:0] o_axi_wdata;
  logic [15:0] o_axi_wstrb;
  logic o_axi_wlast;
  logic o_axi_wvalid;
  logic o_axi_bready;

  // AXI read
  logic [3:0] o_axi_arid;
  logic [31:0] o_axi_araddr;
  logic [7:0] o_axi_arlen;
  logic [2:0] o_axi_arsize;
  logic [1:0] o_axi_arburst;
  logic o_axi_arlock;
  logic [3:0] o_axi_arcache;
  logic [2:0] o_axi_arprot;
  logic [3:0] o_axi_arqos;
  logic o_axi_arvalid;
  logic o_axi_rready;

  // Power and interrupts
  logic [CLUSTERS-1:0] o_qaccept_n;
  logic [CLUSTERS-1:0] o_qdeny;
  logic [CLUSTERS-1:0] o_qactive;
  logic [CLUSTERS-1:0] o_irq;

  // Payload inputs are unknown so that only valid and select lines decide
  fm_top dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (1'b0),
      .i_psel       (1'b0),
      .i_penable    (1'b0),
      .i_pwrite     (1'bx),
      .i_paddr      ('x),
      .i_pwdata     ('x),
      .i_pstrb      ('x),
      .i_pprot      ('x),
      .o_pready     (o_pready),
      .o_prdata     (o_prdata),
      .o_pslverr    (o_pslverr),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awlock (o_axi_awlock),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot (o_axi_awprot),
      .o_axi_awqos  (o_axi_awqos),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(1'b1),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (1'b1),
      .i_axi_bid    ('x),
      .i_axi_bresp  ('x),
      .i_axi_bvalid (1'b0),
      .o_axi_bready (o_axi_bready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arlock (o_axi_arlock),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot (o_axi_arprot),
      .o_axi_arqos  (o_axi_arqos),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(1'b1),
      .i_axi_rid    ('x),
      .i_axi_rdata  ('x),
      .i_axi_rresp  ('x),
      .i_axi_rlast  (1'bx),
      .i_axi_rvalid (1'b0),
      .o_axi_rready (o_axi_rready),
      .i_qreq_n     ({CLUSTERS{1'b1}}),
      .o_qaccept_n  (o_qaccept_n),
      .o_qdeny      (o_qdeny),
      .o_qactive    (o_qactive),
      .o_irq        (o_irq)
  );

  // Icarus 13 can report a concatenation of known bits as unknown in
  // $isunknown, so the check reads whole vectors instead
  logic [5:0] port_controls;
  logic [4*CLUSTERS-1:0] cluster_controls;

  assign port_controls = {
    o_pready, o_axi_awvalid, o_axi_wvalid, o_axi_bready, o_axi_arvalid, o_axi_rready
  };
  assign cluster_controls = {o_qaccept_n, o_qdeny, o_qactive, o_irq};

  always #1250 i_clk = ~i_clk;

  initial begin
    i_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge i_clk);
    i_rst_n = 1'b1;

    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge i_clk);
      if ($isunknown(port_controls) || $isunknown(cluster_controls)) begin
        errors++;
        $display("cycle %0d: unknown control output pready=%b aw=%b w=%b b=%b ar=%b r=%b", cycle,
                 o_pready, o_axi_awvalid, o_axi_wvalid, o_axi_bready, o_axi_arvalid, o_axi_rready);
        $display("cycle %0d: qaccept_n=%b qdeny=%b qactive=%b irq=%b", cycle, o_qaccept_n, o_qdeny,
                 o_qactive, o_irq);
      end
    end

    if (errors == 0) $display("gls top reset: PASS");
    else $display("gls top reset: FAIL %0d cycles with unknown outputs", errors);
    $finish;
  end
endmodule
