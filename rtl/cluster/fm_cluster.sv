// One cluster: cores with their vector units, shared memory, instruction
// cache, DMA, event unit, power controller and network interface
//
// The shared-memory ports are numbered per core (scalar port, then one per
// lane), then the four DMA ports, then the four network-interface ports.
// Everything except the network interface, the event unit and the power
// controller runs on a gated clock. Each unit takes the cluster reset from a
// register of its own, one cycle behind the cluster reset register, which the
// network interface holds until every response to a request from before a
// reset has come back, and which a pending Q-channel stop holds too.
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
    input logic i_qchannel_rst_n,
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
    input  logic [     31:0] i_boot_addr,
    input  logic [CORES-1:0] i_fetch_enable,
    input  logic [      7:0] i_doorbell_set,
    input  logic             i_power_request,
    output logic [     31:0] o_host_irq_set,
    input  logic             i_ndmreset,

    // Debug, one hart per core
    input  logic [CORES-1:0]       i_debug_halt_req,
    input  logic [CORES-1:0]       i_debug_resume_req,
    output logic [CORES-1:0]       o_debug_halted,
    output logic [CORES-1:0]       o_debug_unavailable,
    input  logic [CORES-1:0]       i_dbg_reg_valid,
    input  logic                   i_dbg_reg_write,
    input  logic [     15:0]       i_dbg_reg_num,
    input  logic [     31:0]       i_dbg_reg_wdata,
    output logic [CORES-1:0]       o_dbg_reg_done,
    output logic [CORES-1:0][31:0] o_dbg_reg_rdata,
    output logic [CORES-1:0]       o_dbg_reg_err,

    // Q-channel to the power controller
    input  logic i_qreq_n,
    output logic o_qaccept_n,
    output logic o_qdeny,
    output logic o_qactive
);

  localparam int TCDM_BYTES = BANKS * BANK_WORDS * 4;
  localparam int CORE_PORTS = 1 + LANES;
  localparam int DMA_PORT = CORES * CORE_PORTS;
  localparam int NI_PORT = DMA_PORT + 4;
  localparam int PORTS = NI_PORT + 4;

  // Unit reset registers
  localparam int RESET_CORE = 0;
  localparam int RESET_DEMUX = CORES;
  localparam int RESET_VECTOR = 2 * CORES;
  localparam int RESET_TCDM = 3 * CORES;
  localparam int RESET_ICACHE = RESET_TCDM + 1;
  localparam int RESET_DMA = RESET_TCDM + 2;
  localparam int RESET_PERIPH = RESET_TCDM + 3;
  localparam int RESET_EBP = RESET_TCDM + 4;
  localparam int RESET_UNITS = RESET_TCDM + 5;

  // Cluster reset
  logic                   cluster_rst_req;
  logic                   stop_pending;
  logic                   reset_hold;
  logic                   ni_rst_n_r;
  logic                   ebp_rst_n_r;
  logic                   cluster_rst_n_r;
  logic                   ni_cluster_rst_n_r;
  logic [RESET_UNITS-1:0] unit_rst_n_r;
  logic                   units_rst_n;

  // The block reset input is already a register of the top, and it reaches
  // nothing here but the reset registers. Every reset register is kept apart
  // in synthesis, or the copies would be merged back into one net.
  (* keep *)
  always_ff @(posedge i_clk) ni_rst_n_r <= i_rst_n;

  (* keep *)
  always_ff @(posedge i_clk) ebp_rst_n_r <= i_rst_n;

  // A stop that is pending while the cluster is in reset keeps it there, so
  // that its own reset follows without a release in between. The network
  // interface gets a copy of the cluster reset register itself, because its
  // reset hold must reach the register in the cycle after the reset starts.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cluster_rst_n_r <= 1'b0;
    else
      cluster_rst_n_r <= !(i_ndmreset || cluster_rst_req || reset_hold ||
                           (stop_pending && !cluster_rst_n_r));
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ni_cluster_rst_n_r <= 1'b0;
    else
      ni_cluster_rst_n_r <= !(i_ndmreset || cluster_rst_req || reset_hold ||
                              (stop_pending && !ni_cluster_rst_n_r));
  end

  // Each unit is released one cycle after the cluster reset register, from a
  // register on the ungated clock. A copy on its unit's gated clock could
  // miss the end of the reset once the enables are no longer forced.
  for (genvar unit = 0; unit < RESET_UNITS; unit++) begin : g_unit_reset
    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) unit_rst_n_r[unit] <= 1'b0;
      else unit_rst_n_r[unit] <= cluster_rst_n_r;
    end
  end

  // The power controller forces the enables while any unit is in reset
  assign units_rst_n = (unit_rst_n_r == '1);

  assign o_debug_unavailable = ~unit_rst_n_r[RESET_CORE+:CORES];

  // Cluster number
  // The number is a tie-off at the top, but it reaches every core and the
  // network interface, so we take it from a register to keep it off the
  // port's input budget. The block reset is longer than this one cycle.
  logic [1:0] cluster_id_r;

  always_ff @(posedge i_clk) cluster_id_r <= i_cluster_id;

  // Shared-memory ports
  logic         [PORTS-1:0]       tcdm_req_valid;
  tcdm_req_t    [PORTS-1:0]       tcdm_req;
  logic         [PORTS-1:0]       tcdm_req_ready;
  logic         [PORTS-1:0]       tcdm_rsp_valid;
  tcdm_rsp_t    [PORTS-1:0]       tcdm_rsp;
  logic                           tcdm_busy;

  // Per-core wiring
  logic         [CORES-1:0]       fetch_valid;
  logic         [CORES-1:0]       fetch_offer;
  logic         [CORES-1:0][31:0] fetch_addr;
  logic         [CORES-1:0]       fetch_ready;
  logic         [CORES-1:0]       fetch_rsp_valid;
  logic         [CORES-1:0][31:0] fetch_rsp_data;
  logic         [CORES-1:0]       fetch_rsp_err;
  logic         [CORES-1:0]       fetch_kill;
  logic         [CORES-1:0]       fence_i;
  logic         [CORES-1:0]       perf_icache_miss;
  logic         [CORES-1:0]       perf_l0_miss;

  logic         [CORES-1:0]       periph_req_valid;
  periph_req_t  [CORES-1:0]       periph_req;
  logic         [CORES-1:0]       periph_req_ready;
  logic         [CORES-1:0]       periph_rsp_valid;
  dmem_rsp_t    [CORES-1:0]       periph_rsp;

  logic         [CORES-1:0]       core_ni_req_valid;
  ni_word_req_t [CORES-1:0]       core_ni_req;
  logic         [CORES-1:0]       core_ni_req_ready;
  logic         [CORES-1:0]       core_ni_rsp_valid;
  ni_word_rsp_t [CORES-1:0]       core_ni_rsp;

  logic         [CORES-1:0]       vlsu_ni_req_valid;
  ni_word_req_t [CORES-1:0]       vlsu_ni_req;
  logic         [CORES-1:0]       vlsu_ni_req_ready;
  logic         [CORES-1:0]       vlsu_ni_rsp_valid;
  ni_word_rsp_t [CORES-1:0]       vlsu_ni_rsp;

  logic         [CORES-1:0]       wait_cancel;
  logic         [CORES-1:0]       posted_err;
  logic         [CORES-1:0]       core_irq;
  logic         [CORES-1:0]       core_sleeping;
  logic         [CORES-1:0]       core_busy;
  logic         [CORES-1:0]       core_quiet;
  logic         [CORES-1:0]       core_halted;
  logic         [CORES-1:0]       core_event;
  logic         [CORES-1:0]       vector_idle;
  logic         [CORES-1:0]       vector_vq_valid;
  logic         [CORES-1:0]       demux_busy;
  logic         [CORES-1:0]       demux_posted_idle;

  // Clock enables and gated clocks
  logic         [CORES-1:0]       core_clk_en;
  logic         [CORES-1:0]       vector_clk_en;
  logic                           dma_clk_en;
  logic                           icache_clk_en;
  logic                           tcdm_clk_en;
  logic                           periph_clk_en;
  logic         [CORES-1:0]       core_clk;
  logic         [CORES-1:0]       vector_clk;
  logic                           dma_clk;
  logic                           icache_clk;
  logic                           tcdm_clk;
  logic                           periph_clk;

  for (genvar core = 0; core < CORES; core++) begin : g_core
    localparam int SCALAR_PORT = core * CORE_PORTS;
    localparam int LANE_PORT = SCALAR_PORT + 1;

    logic                            dmem_valid;
    dmem_req_t                       dmem_req;
    logic                            dmem_ready;
    logic                            dmem_rsp_valid;
    dmem_rsp_t                       dmem_rsp;
    logic                            posted_ack;
    logic                            vq_valid;
    vinsn_t                          vq;
    logic                            vq_ready;
    logic                            vdone_valid;
    vdone_t                          vdone;
    logic                            vmem_retire;
    logic                            scalar_store_pending;
    logic          [      3:0][ 7:0] pmp_cfg;
    logic          [      3:0][31:0] pmp_addr;
    logic                            priv_user;
    commit_trace_t                   trace_commit;
    store_trace_t                    trace_store;
    store_trace_t  [LANES-1:0]       trace_vstore;
    logic                            perf_vstall;
    logic                            quiet;
    logic                            busy;
    logic                            demux_quiet;

    fm_clock_gate u_core_gate (
        .i_clk    (i_clk),
        .i_en     (core_clk_en[core]),
        .i_test_en(i_test_en),
        .o_clk    (core_clk[core])
    );

    fm_clock_gate u_vector_gate (
        .i_clk    (i_clk),
        .i_en     (vector_clk_en[core]),
        .i_test_en(i_test_en),
        .o_clk    (vector_clk[core])
    );

    fm_core #(
        .CLUSTERS  (CLUSTERS),
        .TCDM_BYTES(TCDM_BYTES),
        .L2_BYTES  (L2_BYTES),
        .LANES     (LANES)
    ) u_core (
        .i_clk                 (core_clk[core]),
        .i_rst_n               (unit_rst_n_r[RESET_CORE+core]),
        .i_hart_id             (32'(cluster_id_r) * 32'(CORES) + 32'(core)),
        .i_cluster_id          (cluster_id_r),
        .i_core_id             (2'(core)),
        .i_boot_addr           (i_boot_addr),
        .i_fetch_enable        (i_fetch_enable[core]),
        .o_fetch_valid         (fetch_valid[core]),
        .o_fetch_addr          (fetch_addr[core]),
        .i_fetch_ready         (fetch_ready[core]),
        .i_fetch_rsp_valid     (fetch_rsp_valid[core]),
        .i_fetch_rsp_data      (fetch_rsp_data[core]),
        .i_fetch_rsp_err       (fetch_rsp_err[core]),
        .o_fetch_kill          (fetch_kill[core]),
        .o_fence_i             (fence_i[core]),
        .o_dmem_valid          (dmem_valid),
        .o_dmem_req            (dmem_req),
        .i_dmem_ready          (dmem_ready),
        .i_dmem_rsp_valid      (dmem_rsp_valid),
        .i_dmem_rsp            (dmem_rsp),
        .o_dmem_cancel         (wait_cancel[core]),
        .i_posted_ack          (posted_ack),
        .i_posted_err          (posted_err[core]),
        .i_irq                 (core_irq[core]),
        .o_vq_valid            (vq_valid),
        .o_vq                  (vq),
        .i_vq_ready            (vq_ready),
        .i_vdone_valid         (vdone_valid),
        .i_vdone               (vdone),
        .i_vmem_retire         (vmem_retire),
        .i_vec_idle            (vector_idle[core]),
        .o_scalar_store_pending(scalar_store_pending),
        .o_pmp_cfg             (pmp_cfg),
        .o_pmp_addr            (pmp_addr),
        .o_priv_user           (priv_user),
        .i_debug_halt_req      (i_debug_halt_req[core]),
        .i_debug_resume_req    (i_debug_resume_req[core]),
        .o_debug_halted        (o_debug_halted[core]),
        .i_dbg_reg_valid       (i_dbg_reg_valid[core]),
        .i_dbg_reg_write       (i_dbg_reg_write),
        .i_dbg_reg_num         (i_dbg_reg_num),
        .i_dbg_reg_wdata       (i_dbg_reg_wdata),
        .o_dbg_reg_done        (o_dbg_reg_done[core]),
        .o_dbg_reg_rdata       (o_dbg_reg_rdata[core]),
        .o_dbg_reg_err         (o_dbg_reg_err[core]),
        .i_perf_icache_miss    (perf_icache_miss[core]),
        .i_perf_l0_miss        (perf_l0_miss[core]),
        .i_perf_vstall         (perf_vstall),
        .o_sleeping            (core_sleeping[core]),
        .o_busy                (busy),
        .o_quiet               (quiet),
        .o_trace_commit        (trace_commit),
        .o_trace_store         (trace_store)
    );

    fm_cluster_demux #(
        .CLUSTERS  (CLUSTERS),
        .TCDM_BYTES(TCDM_BYTES),
        .L2_BYTES  (L2_BYTES)
    ) u_demux (
        .i_clk             (core_clk[core]),
        .i_rst_n           (unit_rst_n_r[RESET_DEMUX+core]),
        .i_cluster_id      (cluster_id_r),
        .i_core_id         (2'(core)),
        .i_req_valid       (dmem_valid),
        .i_req             (dmem_req),
        .o_req_ready       (dmem_ready),
        .o_rsp_valid       (dmem_rsp_valid),
        .o_rsp             (dmem_rsp),
        .o_posted_ack      (posted_ack),
        .o_posted_err      (posted_err[core]),
        .o_tcdm_req_valid  (tcdm_req_valid[SCALAR_PORT]),
        .o_tcdm_req        (tcdm_req[SCALAR_PORT]),
        .i_tcdm_req_ready  (tcdm_req_ready[SCALAR_PORT]),
        .i_tcdm_rsp_valid  (tcdm_rsp_valid[SCALAR_PORT]),
        .i_tcdm_rsp        (tcdm_rsp[SCALAR_PORT]),
        .o_periph_req_valid(periph_req_valid[core]),
        .o_periph_req      (periph_req[core]),
        .i_periph_req_ready(periph_req_ready[core]),
        .i_periph_rsp_valid(periph_rsp_valid[core]),
        .i_periph_rsp      (periph_rsp[core]),
        .o_ni_req_valid    (core_ni_req_valid[core]),
        .o_ni_req          (core_ni_req[core]),
        .i_ni_req_ready    (core_ni_req_ready[core]),
        .i_ni_rsp_valid    (core_ni_rsp_valid[core]),
        .i_ni_rsp          (core_ni_rsp[core]),
        .o_busy            (demux_busy[core]),
        .o_posted_idle     (demux_posted_idle[core])
    );

    fm_vector #(
        .LANES     (LANES),
        .CLUSTERS  (CLUSTERS),
        .TCDM_BYTES(TCDM_BYTES),
        .L2_BYTES  (L2_BYTES)
    ) u_vector (
        .i_clk                 (vector_clk[core]),
        .i_rst_n               (unit_rst_n_r[RESET_VECTOR+core]),
        .i_test_en             (i_test_en),
        .i_cluster_id          (cluster_id_r),
        .i_core_id             (2'(core)),
        .i_hart_id             (4'(32'(cluster_id_r) * 32'(CORES) + 32'(core))),
        .i_vq_valid            (vq_valid),
        .i_vq                  (vq),
        .o_vq_ready            (vq_ready),
        .o_vdone_valid         (vdone_valid),
        .o_vdone               (vdone),
        .o_vmem_retire         (vmem_retire),
        .o_idle                (vector_idle[core]),
        .i_scalar_store_pending(scalar_store_pending),
        .i_pmp_cfg             (pmp_cfg),
        .i_pmp_addr            (pmp_addr),
        .i_priv_user           (priv_user),
        .o_tcdm_req_valid      (tcdm_req_valid[LANE_PORT+:LANES]),
        .o_tcdm_req            (tcdm_req[LANE_PORT+:LANES]),
        .i_tcdm_req_ready      (tcdm_req_ready[LANE_PORT+:LANES]),
        .i_tcdm_rsp_valid      (tcdm_rsp_valid[LANE_PORT+:LANES]),
        .i_tcdm_rsp            (tcdm_rsp[LANE_PORT+:LANES]),
        .o_ni_req_valid        (vlsu_ni_req_valid[core]),
        .o_ni_req              (vlsu_ni_req[core]),
        .i_ni_req_ready        (vlsu_ni_req_ready[core]),
        .i_ni_rsp_valid        (vlsu_ni_rsp_valid[core]),
        .i_ni_rsp              (vlsu_ni_rsp[core]),
        .o_perf_vstall         (perf_vstall),
        .o_trace_vstore        (trace_vstore)
    );

    // Power state seen by the controller. A request the core offers counts as
    // work, because its target may take it in any cycle. The boot fetch that
    // a core offers in its unit reset does not, because a core in reset
    // counts as not started and the cache takes nothing before the reset
    // ends.
    assign fetch_offer[core] = fetch_valid[core] && unit_rst_n_r[RESET_CORE+core];
    assign core_busy[core] = busy || demux_busy[core] || fetch_offer[core] || dmem_valid || vq_valid;
    assign demux_quiet = demux_posted_idle[core];
    assign core_quiet[core] = quiet && demux_quiet && vector_idle[core];
    assign core_halted[core] = o_debug_halted[core];
    assign vector_vq_valid[core] = vq_valid;

    // Anything that arrives at the core without a handshake opens its gate
    assign core_event[core] = dmem_rsp_valid || fetch_rsp_valid[core] || posted_ack ||
        vdone_valid || vmem_retire || perf_icache_miss[core] || perf_l0_miss[core] ||
        perf_vstall || i_dbg_reg_valid[core] || i_debug_resume_req[core];

    // Verification traces stay inside the cluster
    logic unused_core;
    assign unused_core = ^{trace_commit, trace_store, trace_vstore};

`ifndef SYNTHESIS
    // A gated core or vector unit has nothing arriving and nothing offered
    property p_core_gated_idle;
      @(posedge i_clk) disable iff (!units_rst_n)
          !core_clk_en[core] |-> !core_event[core] && !fetch_valid[core] && !dmem_valid &&
          !vq_valid && !fetch_kill[core] && !fence_i[core];
    endproperty
    assert property (p_core_gated_idle);

    // The boot fetch offered in reset waits for the cache's own reset to end
    property p_reset_fetch_refused;
      @(posedge i_clk) !unit_rst_n_r[RESET_CORE+core] |-> !fetch_ready[core];
    endproperty
    assert property (p_reset_fetch_refused);

    property p_vector_gated_idle;
      @(posedge i_clk) disable iff (!units_rst_n)
          !vector_clk_en[core] |-> vector_idle[core] && !vq_valid &&
          (tcdm_rsp_valid[LANE_PORT+:LANES] == '0) && !vlsu_ni_rsp_valid[core];
    endproperty
    assert property (p_vector_gated_idle);
`endif
  end

  // Shared memory
  fm_tcdm #(
      .PORTS     (PORTS),
      .BANKS     (BANKS),
      .BANK_WORDS(BANK_WORDS),
      .HARTS     (CORES)
  ) u_tcdm (
      .i_clk      (tcdm_clk),
      .i_rst_n    (unit_rst_n_r[RESET_TCDM]),
      .i_req_valid(tcdm_req_valid),
      .i_req      (tcdm_req),
      .o_req_ready(tcdm_req_ready),
      .o_rsp_valid(tcdm_rsp_valid),
      .o_rsp      (tcdm_rsp),
      .i_test_en  (i_test_en),
      .o_busy     (tcdm_busy)
  );

  // Instruction cache
  logic          refill_valid;
  ni_burst_req_t refill_req;
  logic          refill_ready;
  logic          refill_rsp_valid;
  ni_burst_rsp_t refill_rsp;
  logic          icache_flush;
  logic          icache_busy;

  fm_icache #(
      .CORES   (CORES),
      .L2_BYTES(L2_BYTES)
  ) u_icache (
      .i_clk             (icache_clk),
      .i_rst_n           (unit_rst_n_r[RESET_ICACHE]),
      .i_fetch_valid     (fetch_valid),
      .i_fetch_addr      (fetch_addr),
      .o_fetch_ready     (fetch_ready),
      .o_fetch_rsp_valid (fetch_rsp_valid),
      .o_fetch_rsp_data  (fetch_rsp_data),
      .o_fetch_rsp_err   (fetch_rsp_err),
      .i_fetch_kill      (fetch_kill),
      .i_fence_i         (fence_i),
      .o_refill_valid    (refill_valid),
      .o_refill_req      (refill_req),
      .i_refill_ready    (refill_ready),
      .i_refill_rsp_valid(refill_rsp_valid),
      .i_refill_rsp      (refill_rsp),
      .i_flush           (icache_flush),
      .o_perf_icache_miss(perf_icache_miss),
      .o_perf_l0_miss    (perf_l0_miss),
      .o_busy            (icache_busy)
  );

  // Peripheral bus
  logic                    ebp_valid;
  periph_req_t             ebp_req;
  logic                    ebp_ready;
  logic        [CORES-1:0] ebp_rsp_valid;
  dmem_rsp_t   [CORES-1:0] ebp_rsp;
  logic                    dma_reg_valid;
  periph_req_t             dma_reg_req;
  logic                    dma_reg_ready;
  logic                    dma_reg_rsp_valid;
  dmem_rsp_t               dma_reg_rsp;
  logic                    periph_busy;

  fm_cluster_periph #(
      .CORES(CORES)
  ) u_periph (
      .i_clk          (periph_clk),
      .i_rst_n        (unit_rst_n_r[RESET_PERIPH]),
      .i_req_valid    (periph_req_valid),
      .i_req          (periph_req),
      .o_req_ready    (periph_req_ready),
      .o_rsp_valid    (periph_rsp_valid),
      .o_rsp          (periph_rsp),
      .o_ebp_valid    (ebp_valid),
      .o_ebp_req      (ebp_req),
      .i_ebp_ready    (ebp_ready),
      .i_ebp_rsp_valid(ebp_rsp_valid),
      .i_ebp_rsp      (ebp_rsp),
      .o_dma_valid    (dma_reg_valid),
      .o_dma_req      (dma_reg_req),
      .i_dma_ready    (dma_reg_ready),
      .i_dma_rsp_valid(dma_reg_rsp_valid),
      .i_dma_rsp      (dma_reg_rsp),
      .o_icache_flush (icache_flush),
      .i_icache_miss  (perf_icache_miss),
      .o_busy         (periph_busy)
  );

  // DMA
  logic                       dma_ni_req_valid;
  ni_burst_req_t              dma_ni_req;
  logic                       dma_ni_req_ready;
  logic                       dma_ni_wdata_valid;
  logic          [FLIT_W-1:0] dma_ni_wdata;
  logic                       dma_ni_wdata_ready;
  logic                       dma_ni_rsp_valid;
  ni_burst_rsp_t              dma_ni_rsp;
  logic                       dma_done_event;
  logic                       dma_queue_nonempty;
  logic                       dma_busy;

  fm_dma #(
      .CORES     (CORES),
      .CLUSTERS  (CLUSTERS),
      .TCDM_BYTES(TCDM_BYTES),
      .L2_BYTES  (L2_BYTES)
  ) u_dma (
      .i_clk           (dma_clk),
      .i_rst_n         (unit_rst_n_r[RESET_DMA]),
      .i_cluster_id    (cluster_id_r),
      .i_reg_valid     (dma_reg_valid),
      .i_reg_req       (dma_reg_req),
      .o_reg_ready     (dma_reg_ready),
      .o_reg_rsp_valid (dma_reg_rsp_valid),
      .o_reg_rsp       (dma_reg_rsp),
      .o_tcdm_req_valid(tcdm_req_valid[DMA_PORT+:4]),
      .o_tcdm_req      (tcdm_req[DMA_PORT+:4]),
      .i_tcdm_req_ready(tcdm_req_ready[DMA_PORT+:4]),
      .i_tcdm_rsp_valid(tcdm_rsp_valid[DMA_PORT+:4]),
      .i_tcdm_rsp      (tcdm_rsp[DMA_PORT+:4]),
      .o_ni_req_valid  (dma_ni_req_valid),
      .o_ni_req        (dma_ni_req),
      .i_ni_req_ready  (dma_ni_req_ready),
      .o_ni_wdata_valid(dma_ni_wdata_valid),
      .o_ni_wdata      (dma_ni_wdata),
      .i_ni_wdata_ready(dma_ni_wdata_ready),
      .i_ni_rsp_valid  (dma_ni_rsp_valid),
      .i_ni_rsp        (dma_ni_rsp),
      .o_done_event    (dma_done_event),
      .o_queue_nonempty(dma_queue_nonempty),
      .o_busy          (dma_busy)
  );

  // Network interface, always on
  logic ni_busy;
  logic ni_outstanding;
  logic ni_wake;

  fm_ni #(
      .CORES     (CORES),
      .MESH_X    (MESH_X),
      .CLUSTERS  (CLUSTERS),
      .BANKS     (BANKS),
      .BANK_WORDS(BANK_WORDS)
  ) u_ni (
      .i_clk             (i_clk),
      .i_rst_n           (ni_rst_n_r),
      .i_cluster_rst_n   (ni_cluster_rst_n_r),
      .i_test_en         (i_test_en),
      .i_x               (i_x),
      .i_y               (i_y),
      .i_flit            (i_flit),
      .o_credit          (o_credit),
      .o_flit            (o_flit),
      .i_credit          (i_credit),
      .i_refill_valid    (refill_valid),
      .i_refill_req      (refill_req),
      .o_refill_ready    (refill_ready),
      .o_refill_rsp_valid(refill_rsp_valid),
      .o_refill_rsp      (refill_rsp),
      .i_dma_req_valid   (dma_ni_req_valid),
      .i_dma_req         (dma_ni_req),
      .o_dma_req_ready   (dma_ni_req_ready),
      .i_dma_wdata_valid (dma_ni_wdata_valid),
      .i_dma_wdata       (dma_ni_wdata),
      .o_dma_wdata_ready (dma_ni_wdata_ready),
      .o_dma_rsp_valid   (dma_ni_rsp_valid),
      .o_dma_rsp         (dma_ni_rsp),
      .i_core_req_valid  (core_ni_req_valid),
      .i_core_req        (core_ni_req),
      .o_core_req_ready  (core_ni_req_ready),
      .o_core_rsp_valid  (core_ni_rsp_valid),
      .o_core_rsp        (core_ni_rsp),
      .i_vlsu_req_valid  (vlsu_ni_req_valid),
      .i_vlsu_req        (vlsu_ni_req),
      .o_vlsu_req_ready  (vlsu_ni_req_ready),
      .o_vlsu_rsp_valid  (vlsu_ni_rsp_valid),
      .o_vlsu_rsp        (vlsu_ni_rsp),
      .o_tcdm_req_valid  (tcdm_req_valid[NI_PORT+:4]),
      .o_tcdm_req        (tcdm_req[NI_PORT+:4]),
      .i_tcdm_req_ready  (tcdm_req_ready[NI_PORT+:4]),
      .i_tcdm_rsp_valid  (tcdm_rsp_valid[NI_PORT+:4]),
      .i_tcdm_rsp        (tcdm_rsp[NI_PORT+:4]),
      .o_busy            (ni_busy),
      .o_outstanding     (ni_outstanding),
      .o_wake_request    (ni_wake),
      .o_reset_hold      (reset_hold)
  );

  // Event, barrier and power unit, on the ungated clock. QACTIVE and the
  // doorbells take the block reset from a register of their own.
  logic [CORES-1:0] wait_pending;
  logic [CORES-1:0] wake_cause;

  fm_ebp #(
      .CORES(CORES)
  ) u_ebp (
      .i_clk          (i_clk),
      .i_rst_n        (ebp_rst_n_r),
      .i_cluster_rst_n(unit_rst_n_r[RESET_EBP]),
      .i_test_en      (i_test_en),
      .i_cluster_id   (cluster_id_r),
      .i_reg_valid    (ebp_valid),
      .i_reg_req      (ebp_req),
      .o_reg_ready    (ebp_ready),
      .o_reg_rsp_valid(ebp_rsp_valid),
      .o_reg_rsp      (ebp_rsp),
      .i_wait_cancel  (wait_cancel),
      .i_dma_event    (dma_done_event),
      .i_doorbell_set (i_doorbell_set),
      .i_bus_error    (posted_err),
      .i_ni_wake      (ni_wake),
      .o_core_irq     (core_irq),
      .o_host_irq_set (o_host_irq_set),
      .o_wait_pending (wait_pending),
      .o_wake_cause   (wake_cause),
      .i_power_request(i_power_request),
      .o_qactive      (o_qactive),
      .i_core_clk_en  (core_clk_en),
      .i_vector_clk_en(vector_clk_en),
      .i_dma_clk_en   (dma_clk_en),
      .i_icache_clk_en(icache_clk_en),
      .i_tcdm_clk_en  (tcdm_clk_en)
  );

  // Work waiting at the inputs of the shared units. These terms reach the
  // clock-gate enables without a register, so they share the cycle with the
  // requesters' own valid logic and must settle before the next rising edge.
  logic dma_request;
  logic icache_request;
  logic tcdm_request;
  logic periph_request;

  assign dma_request = dma_reg_valid || dma_ni_rsp_valid || dma_done_event ||
      (tcdm_rsp_valid[DMA_PORT+:4] != '0);
  assign icache_request = (fetch_offer != '0) || (fetch_kill != '0) || (fence_i != '0) ||
      icache_flush || refill_rsp_valid || (perf_icache_miss != '0) || (perf_l0_miss != '0);
  assign tcdm_request = (tcdm_req_valid != '0);
  assign periph_request = (periph_req_valid != '0) || (perf_icache_miss != '0) || dma_reg_rsp_valid;

  // Power controller: Q-channel, cluster reset and clock enables. It sees
  // the cluster reset as the units see it, so the enables stay forced until
  // the last unit register has been released, and a stop counts its reset
  // cycles from the unit registers. Each core's own unit reset register
  // marks the core as not started. The Q-channel state takes the block reset
  // directly, so that it enters reset in the same cycle as the SoC's
  // controller, which may withdraw QREQn from then on.
  logic clocks_stopped;

  fm_power #(
      .CORES(CORES)
  ) u_power (
      .i_clk               (i_clk),
      .i_rst_n             (i_qchannel_rst_n),
      .i_cluster_rst_n     (units_rst_n),
      .i_core_rst_n        (unit_rst_n_r[RESET_CORE+:CORES]),
      .i_core_busy         (core_busy),
      .i_core_sleeping     (core_sleeping),
      .i_core_waiting      (wait_pending),
      .i_core_quiet        (core_quiet),
      .i_core_halted       (core_halted),
      .i_core_irq          (core_irq),
      .i_core_rsp_valid    (core_event),
      .i_event_pending     (wake_cause),
      .i_wait_cancel       (wait_cancel),
      .i_posted_err        (posted_err),
      .i_fetch_enable      (i_fetch_enable),
      .i_debug_halt_req    (i_debug_halt_req),
      .i_debug_resume_req  (i_debug_resume_req),
      .i_dbg_reg_valid     (i_dbg_reg_valid),
      .i_vector_idle       (vector_idle),
      .i_vq_valid          (vector_vq_valid),
      .i_dma_busy          (dma_busy),
      .i_dma_queue_nonempty(dma_queue_nonempty),
      .i_dma_request       (dma_request),
      .i_icache_busy       (icache_busy),
      .i_icache_request    (icache_request),
      .i_tcdm_busy         (tcdm_busy),
      .i_tcdm_request      (tcdm_request),
      .i_periph_busy       (periph_busy),
      .i_periph_request    (periph_request),
      .i_ni_busy           (ni_busy || ni_outstanding),
      .i_power_request     (i_power_request),
      .o_core_clk_en       (core_clk_en),
      .o_vector_clk_en     (vector_clk_en),
      .o_dma_clk_en        (dma_clk_en),
      .o_icache_clk_en     (icache_clk_en),
      .o_tcdm_clk_en       (tcdm_clk_en),
      .o_periph_clk_en     (periph_clk_en),
      .i_qreq_n            (i_qreq_n),
      .o_qaccept_n         (o_qaccept_n),
      .o_qdeny             (o_qdeny),
      .o_cluster_rst_req   (cluster_rst_req),
      .o_stop_pending      (stop_pending),
      .o_clocks_stopped    (clocks_stopped)
  );

  // Shared-unit clock gates
  fm_clock_gate u_dma_gate (
      .i_clk    (i_clk),
      .i_en     (dma_clk_en),
      .i_test_en(i_test_en),
      .o_clk    (dma_clk)
  );

  fm_clock_gate u_icache_gate (
      .i_clk    (i_clk),
      .i_en     (icache_clk_en),
      .i_test_en(i_test_en),
      .o_clk    (icache_clk)
  );

  fm_clock_gate u_tcdm_gate (
      .i_clk    (i_clk),
      .i_en     (tcdm_clk_en),
      .i_test_en(i_test_en),
      .o_clk    (tcdm_clk)
  );

  fm_clock_gate u_periph_gate (
      .i_clk    (i_clk),
      .i_en     (periph_clk_en),
      .i_test_en(i_test_en),
      .o_clk    (periph_clk)
  );

  logic unused_power;
  assign unused_power = clocks_stopped;

`ifndef SYNTHESIS
  // A gated shared unit has no work and nothing waiting at its inputs
  property p_dma_gated_idle;
    @(posedge i_clk) disable iff (!units_rst_n) !dma_clk_en |-> !dma_busy && !dma_request;
  endproperty
  assert property (p_dma_gated_idle);

  property p_icache_gated_idle;
    @(posedge i_clk) disable iff (!units_rst_n) !icache_clk_en |-> !icache_busy && !icache_request;
  endproperty
  assert property (p_icache_gated_idle);

  property p_tcdm_gated_idle;
    @(posedge i_clk) disable iff (!units_rst_n) !tcdm_clk_en |-> !tcdm_busy && !tcdm_request;
  endproperty
  assert property (p_tcdm_gated_idle);

  property p_periph_gated_idle;
    @(posedge i_clk) disable iff (!units_rst_n) !periph_clk_en |-> !periph_busy && !periph_request;
  endproperty
  assert property (p_periph_gated_idle);

  // Enables are forced on through a unit reset until the clocks stop
  property p_reset_clocked;
    @(posedge i_clk) disable iff (!i_rst_n)
        !units_rst_n && !clocks_stopped |-> (core_clk_en == '1) && (vector_clk_en == '1) &&
        dma_clk_en && icache_clk_en && tcdm_clk_en && periph_clk_en;
  endproperty
  assert property (p_reset_clocked);

  // Every unit register trails the cluster reset register by one cycle, and
  // the network interface's copy never leaves it
  for (genvar unit = 0; unit < RESET_UNITS; unit++) begin : g_unit_reset_check
    property p_unit_reset_trails;
      @(posedge i_clk) disable iff (!i_rst_n) unit_rst_n_r[unit] == $past(
          cluster_rst_n_r
      );
    endproperty
    assert property (p_unit_reset_trails);

    // No unit leaves reset while a response from before the reset is due
    property p_unit_release_drained;
      @(posedge i_clk) disable iff (!i_rst_n) $rose(
          unit_rst_n_r[unit]
      ) |-> !reset_hold;
    endproperty
    assert property (p_unit_release_drained);
  end

  property p_ni_reset_copy;
    @(posedge i_clk) disable iff (!i_rst_n) ni_cluster_rst_n_r == cluster_rst_n_r;
  endproperty
  assert property (p_ni_reset_copy);

  // A Q-channel stop never cuts a release short. A unit register that falls
  // within two cycles of its rise was pulled down by ndmreset or the network
  // interface's hold, which the host can time against any release.
  for (genvar unit = 0; unit < RESET_UNITS; unit++) begin : g_release_check
    property p_unit_release_held;
      @(posedge i_clk) disable iff (!i_rst_n) $fell(
          unit_rst_n_r[unit]
      ) && !($past(
          unit_rst_n_r[unit], 2
      ) && $past(
          unit_rst_n_r[unit], 3
      )) |-> $past(
          i_ndmreset || reset_hold, 2
      );
    endproperty
    assert property (p_unit_release_held);
  end
`endif

endmodule
