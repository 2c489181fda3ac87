// Fumitory-MCC top level
//
// Cluster c sits at mesh position (c mod 2, c div 2) on the local port of
// router c, and the memory tile hangs off the west port of router (0,0).
// Ports at the edge of the mesh are tied off.
module fm_top
  import fm_pkg::*;
#(
    parameter bit SMALL = 1'b0,
    parameter int CLUSTERS = SMALL ? SMALL_CLUSTERS : LARGE_CLUSTERS,
    parameter int CORES = SMALL ? SMALL_CORES : LARGE_CORES,
    parameter int LANES = SMALL ? SMALL_LANES : LARGE_LANES,
    parameter int BANKS = SMALL ? SMALL_BANKS : LARGE_BANKS,
    parameter int BANK_WORDS = SMALL ? SMALL_BANK_WORDS : LARGE_BANK_WORDS,
    parameter int L2_BYTES = SMALL ? SMALL_L2_BYTES : LARGE_L2_BYTES,
    parameter int MESH_X = SMALL ? SMALL_MESH_X : LARGE_MESH_X,
    parameter int MESH_Y = SMALL ? SMALL_MESH_Y : LARGE_MESH_Y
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
    // Protection attributes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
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

  localparam int ROUTERS = MESH_X * MESH_Y;
  localparam int HARTS = CLUSTERS * CORES;
  localparam int VC_DEPTH = 4;

  // Neighbour of router r through port p, or -1 at the edge
  function automatic int neighbor_of(int r, int p);
    int x;
    int y;
    x = r % MESH_X;
    y = r / MESH_X;
    case (p)
      0: return (y > 0) ? r - MESH_X : -1;
      1: return (x < MESH_X - 1) ? r + 1 : -1;
      2: return (y < MESH_Y - 1) ? r + MESH_X : -1;
      3: return (x > 0) ? r - 1 : -1;
      default: return -1;
    endcase
  endfunction

  function automatic int opposite(int p);
    return (p + 2) % 4;
  endfunction

  // Block reset registers
  // Every unit takes i_rst_n from a register of its own, so the reset input
  // drives only these flops, the Q-channel state of each cluster and the
  // output gates at the end.
  logic apb_rst_n_r;
  logic debug_rst_n_r;
  logic memtile_rst_n_r;

  (* keep *)
  always_ff @(posedge i_clk) apb_rst_n_r <= i_rst_n;

  (* keep *)
  always_ff @(posedge i_clk) debug_rst_n_r <= i_rst_n;

  (* keep *)
  always_ff @(posedge i_clk) memtile_rst_n_r <= i_rst_n;

  // Host registers
  logic [31:0] boot_addr;
  logic [CLUSTERS-1:0][CORES-1:0] fetch_enable;
  logic [CLUSTERS-1:0] power_request;
  logic [CLUSTERS-1:0][7:0] doorbell_set;
  logic [CLUSTERS-1:0][31:0] host_irq_set;

  // Debug
  logic dmi_valid;
  logic dmi_write;
  logic [fm_debug_pkg::DMI_ADDR_W-1:0] dmi_addr;
  logic [31:0] dmi_wdata;
  logic dmi_rsp_valid;
  logic [31:0] dmi_rsp_rdata;
  logic ndmreset;
  logic [HARTS-1:0] debug_halt_req;
  logic [HARTS-1:0] debug_resume_req;
  logic [HARTS-1:0] debug_halted;
  logic [HARTS-1:0] debug_unavailable;
  logic [HARTS-1:0] dbg_reg_valid;
  logic dbg_reg_write;
  logic [15:0] dbg_reg_num;
  logic [31:0] dbg_reg_wdata;
  logic [HARTS-1:0] dbg_reg_done;
  logic [HARTS-1:0][31:0] dbg_reg_rdata;
  logic [HARTS-1:0] dbg_reg_err;
  logic sba_valid;
  logic sba_we;
  logic [31:0] sba_addr;
  logic [31:0] sba_wdata;
  logic sba_ready;
  logic sba_rsp_valid;
  logic [31:0] sba_rsp_rdata;
  logic sba_rsp_err;

  // Outputs held at their reset values by i_rst_n itself
  logic apb_pready;
  logic [CLUSTERS-1:0] irq;
  logic [CLUSTERS-1:0] qaccept_n;
  logic [CLUSTERS-1:0] qdeny;
  logic [CLUSTERS-1:0] qactive;
  logic axi_awvalid;
  logic axi_wvalid;
  logic axi_arvalid;

  fm_apb_regs #(
      .CLUSTERS(CLUSTERS),
      .CORES   (CORES),
      .LANES   (LANES),
      .MESH_X  (MESH_X),
      .MESH_Y  (MESH_Y)
  ) u_apb_regs (
      .i_clk          (i_clk),
      .i_rst_n        (apb_rst_n_r),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .o_pready       (apb_pready),
      .o_prdata       (o_prdata),
      .o_pslverr      (o_pslverr),
      .o_boot_addr    (boot_addr),
      .o_fetch_enable (fetch_enable),
      .o_power_request(power_request),
      .o_doorbell_set (doorbell_set),
      .i_host_irq_set (host_irq_set),
      .o_irq          (irq),
      .i_qreq_n       (i_qreq_n),
      .i_qaccept_n    (qaccept_n),
      .i_qdeny        (qdeny),
      .o_dmi_valid    (dmi_valid),
      .o_dmi_write    (dmi_write),
      .o_dmi_addr     (dmi_addr),
      .o_dmi_wdata    (dmi_wdata),
      .i_dmi_rsp_valid(dmi_rsp_valid),
      .i_dmi_rsp_rdata(dmi_rsp_rdata)
  );

  fm_debug #(
      .HARTS(HARTS)
  ) u_debug (
      .i_clk          (i_clk),
      .i_rst_n        (debug_rst_n_r),
      .i_dmi_valid    (dmi_valid),
      .i_dmi_write    (dmi_write),
      .i_dmi_addr     (dmi_addr),
      .i_dmi_wdata    (dmi_wdata),
      .o_dmi_rsp_valid(dmi_rsp_valid),
      .o_dmi_rsp_rdata(dmi_rsp_rdata),
      .o_ndmreset     (ndmreset),
      .o_halt_req     (debug_halt_req),
      .o_resume_req   (debug_resume_req),
      .i_halted       (debug_halted),
      .i_unavailable  (debug_unavailable),
      .o_reg_valid    (dbg_reg_valid),
      .o_reg_write    (dbg_reg_write),
      .o_reg_num      (dbg_reg_num),
      .o_reg_wdata    (dbg_reg_wdata),
      .i_reg_done     (dbg_reg_done),
      .i_reg_rdata    (dbg_reg_rdata),
      .i_reg_err      (dbg_reg_err),
      .o_sba_valid    (sba_valid),
      .o_sba_we       (sba_we),
      .o_sba_addr     (sba_addr),
      .o_sba_wdata    (sba_wdata),
      .i_sba_ready    (sba_ready),
      .i_sba_rsp_valid(sba_rsp_valid),
      .i_sba_rsp_rdata(sba_rsp_rdata),
      .i_sba_rsp_err  (sba_rsp_err)
  );

  // Mesh
  flit_t [ROUTERS-1:0][NUM_PORTS-1:0] router_in;
  flit_t [ROUTERS-1:0][NUM_PORTS-1:0] router_out;
  credit_t [ROUTERS-1:0][NUM_PORTS-1:0] credit_in;
  credit_t [ROUTERS-1:0][NUM_PORTS-1:0] credit_out;
  flit_t memtile_out;
  credit_t memtile_credit;

  // Busy flags feed the power work later
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROUTERS-1:0] router_busy;
  logic memtile_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar r = 0; r < ROUTERS; r++) begin : g_router
    logic router_rst_n_r;

    (* keep *)
    always_ff @(posedge i_clk) router_rst_n_r <= i_rst_n;

    for (genvar p = 0; p < 4; p++) begin : g_port
      localparam int NEIGHBOR = neighbor_of(r, p);
      if (NEIGHBOR >= 0) begin : g_link
        assign router_in[r][p] = router_out[NEIGHBOR][opposite(p)];
        assign credit_in[r][p] = credit_out[NEIGHBOR][opposite(p)];
      end else if (r == 0 && p == PORT_WEST) begin : g_memtile
        assign router_in[r][p] = memtile_out;
        assign credit_in[r][p] = memtile_credit;
      end else begin : g_edge
        assign router_in[r][p] = '0;
        assign credit_in[r][p] = '0;
      end
    end

    fm_router #(
        .MESH_X  (MESH_X),
        .MESH_Y  (MESH_Y),
        .VC_DEPTH(VC_DEPTH)
    ) u_router (
        .i_clk    (i_clk),
        .i_rst_n  (router_rst_n_r),
        .i_test_en(i_test_en),
        .i_x      (2'(r % MESH_X)),
        .i_y      (2'(r / MESH_X)),
        .i_flit   (router_in[r]),
        .o_credit (credit_out[r]),
        .o_flit   (router_out[r]),
        .i_credit (credit_in[r]),
        .o_busy   (router_busy[r])
    );
  end

  // Memory tile
  fm_memtile #(
      .L2_BYTES(L2_BYTES),
      .CLUSTERS(CLUSTERS),
      .VC_DEPTH(VC_DEPTH)
  ) u_memtile (
      .i_clk          (i_clk),
      .i_rst_n        (memtile_rst_n_r),
      .i_flit         (router_out[0][PORT_WEST]),
      .o_credit       (memtile_credit),
      .o_flit         (memtile_out),
      .i_credit       (credit_out[0][PORT_WEST]),
      .i_sba_valid    (sba_valid),
      .i_sba_we       (sba_we),
      .i_sba_addr     (sba_addr),
      .i_sba_wdata    (sba_wdata),
      .o_sba_ready    (sba_ready),
      .o_sba_rsp_valid(sba_rsp_valid),
      .o_sba_rsp_rdata(sba_rsp_rdata),
      .o_sba_rsp_err  (sba_rsp_err),
      .o_axi_awid     (o_axi_awid),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_awsize   (o_axi_awsize),
      .o_axi_awburst  (o_axi_awburst),
      .o_axi_awlock   (o_axi_awlock),
      .o_axi_awcache  (o_axi_awcache),
      .o_axi_awprot   (o_axi_awprot),
      .o_axi_awqos    (o_axi_awqos),
      .o_axi_awvalid  (axi_awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .o_axi_wvalid   (axi_wvalid),
      .i_axi_wready   (i_axi_wready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (o_axi_bready),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .o_axi_arsize   (o_axi_arsize),
      .o_axi_arburst  (o_axi_arburst),
      .o_axi_arlock   (o_axi_arlock),
      .o_axi_arcache  (o_axi_arcache),
      .o_axi_arprot   (o_axi_arprot),
      .o_axi_arqos    (o_axi_arqos),
      .o_axi_arvalid  (axi_arvalid),
      .i_axi_arready  (i_axi_arready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (i_axi_rlast),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (o_axi_rready),
      .o_busy         (memtile_busy)
  );

  // Clusters
  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster
    logic cluster_rst_n_r;

    (* keep *)
    always_ff @(posedge i_clk) cluster_rst_n_r <= i_rst_n;

    fm_cluster #(
        .CLUSTERS  (CLUSTERS),
        .CORES     (CORES),
        .LANES     (LANES),
        .BANKS     (BANKS),
        .BANK_WORDS(BANK_WORDS),
        .L2_BYTES  (L2_BYTES),
        .MESH_X    (MESH_X)
    ) u_cluster (
        .i_clk              (i_clk),
        .i_rst_n            (cluster_rst_n_r),
        .i_qchannel_rst_n   (i_rst_n),
        .i_test_en          (i_test_en),
        .i_cluster_id       (2'(c)),
        .i_x                (2'(c % MESH_X)),
        .i_y                (2'(c / MESH_X)),
        .i_flit             (router_out[c][PORT_LOCAL]),
        .o_credit           (credit_in[c][PORT_LOCAL]),
        .o_flit             (router_in[c][PORT_LOCAL]),
        .i_credit           (credit_out[c][PORT_LOCAL]),
        .i_boot_addr        (boot_addr),
        .i_fetch_enable     (fetch_enable[c]),
        .i_doorbell_set     (doorbell_set[c]),
        .i_power_request    (power_request[c]),
        .o_host_irq_set     (host_irq_set[c]),
        .i_ndmreset         (ndmreset),
        .i_debug_halt_req   (debug_halt_req[c*CORES+:CORES]),
        .i_debug_resume_req (debug_resume_req[c*CORES+:CORES]),
        .o_debug_halted     (debug_halted[c*CORES+:CORES]),
        .o_debug_unavailable(debug_unavailable[c*CORES+:CORES]),
        .i_dbg_reg_valid    (dbg_reg_valid[c*CORES+:CORES]),
        .i_dbg_reg_write    (dbg_reg_write),
        .i_dbg_reg_num      (dbg_reg_num),
        .i_dbg_reg_wdata    (dbg_reg_wdata),
        .o_dbg_reg_done     (dbg_reg_done[c*CORES+:CORES]),
        .o_dbg_reg_rdata    (dbg_reg_rdata[c*CORES+:CORES]),
        .o_dbg_reg_err      (dbg_reg_err[c*CORES+:CORES]),
        .i_qreq_n           (i_qreq_n[c]),
        .o_qaccept_n        (qaccept_n[c]),
        .o_qdeny            (qdeny[c]),
        .o_qactive          (qactive[c])
    );
  end

  // Reset values in every cycle of the block reset, also in the cycles
  // before the units' own reset registers have loaded it
  assign o_pready = apb_pready && i_rst_n;
  assign o_axi_awvalid = axi_awvalid && i_rst_n;
  assign o_axi_wvalid = axi_wvalid && i_rst_n;
  assign o_axi_arvalid = axi_arvalid && i_rst_n;
  assign o_irq = irq & {CLUSTERS{i_rst_n}};
  assign o_qaccept_n = qaccept_n | {CLUSTERS{!i_rst_n}};
  assign o_qdeny = qdeny & {CLUSTERS{i_rst_n}};
  assign o_qactive = qactive & {CLUSTERS{i_rst_n}};

  // Supported configurations
  // The network interface finds cluster c at x = c mod 2, y = c div 2, so a
  // mesh is one router or two columns, with one router per cluster. The
  // debug module needs two harts or more, the vector load-store unit a lane
  // index, and a shared-memory bank or L2 bank below the macro size would be
  // built from flops or miss the macro row select.
  if (!(MESH_X == 1 && MESH_Y == 1) && !(MESH_X == 2 && MESH_Y inside {1, 2})) begin : g_bad_mesh
    $error("fm_top supports a 1x1, 2x1 or 2x2 mesh");
  end
  if (CLUSTERS != ROUTERS) begin : g_bad_clusters
    $error("fm_top needs one router per cluster");
  end
  if (CORES < 1 || CORES > MAX_CORES || HARTS < 2) begin : g_bad_cores
    $error("fm_top needs 1 to 4 cores per cluster and 2 harts or more");
  end
  if (LANES != 2 && LANES != MAX_LANES) begin : g_bad_lanes
    $error("fm_top supports 2 or 4 lanes");
  end
  if (BANKS < 2 || BANKS > 32 || (BANKS & (BANKS - 1)) != 0) begin : g_bad_banks
    $error("fm_top needs a power-of-two bank count from 2 to 32");
  end
  if (BANK_WORDS < 512 || (BANK_WORDS & (BANK_WORDS - 1)) != 0 ||
      BANKS * BANK_WORDS * 4 > int'(TCDM_CLUSTER_STRIDE)) begin : g_bad_bank_words
    $error("fm_top needs power-of-two banks of 512 words or more");
  end
  if (!(L2_BYTES == 16 * 1024 || (L2_BYTES >= 128 * 1024 && L2_BYTES <= 8 * 1024 * 1024 &&
        (L2_BYTES & (L2_BYTES - 1)) == 0))) begin : g_bad_l2
    $error("fm_top supports an L2 of 16 KiB or a power of two from 128 KiB to 8 MiB");
  end

endmodule
