// Cluster peripheral bus
//
// Cores take turns on one bus to the event unit, the DMA registers and the
// instruction-cache control registers. Each core has at most one peripheral
// access in flight, because its data port blocks on peripheral loads and
// the router in front of it switches targets only when idle. The event unit
// answers each core on its own line, so a wait load of one core never holds
// up another core's access.
module fm_cluster_periph
  import fm_pkg::*;
#(
    parameter int CORES = LARGE_CORES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Cores
    input  logic        [CORES-1:0] i_req_valid,
    input  periph_req_t [CORES-1:0] i_req,
    output logic        [CORES-1:0] o_req_ready,
    output logic        [CORES-1:0] o_rsp_valid,
    output dmem_rsp_t   [CORES-1:0] o_rsp,

    // Event and barrier unit
    output logic                    o_ebp_valid,
    output periph_req_t             o_ebp_req,
    input  logic                    i_ebp_ready,
    input  logic        [CORES-1:0] i_ebp_rsp_valid,
    input  dmem_rsp_t   [CORES-1:0] i_ebp_rsp,

    // DMA registers
    output logic        o_dma_valid,
    output periph_req_t o_dma_req,
    input  logic        i_dma_ready,
    input  logic        i_dma_rsp_valid,
    input  dmem_rsp_t   i_dma_rsp,

    // Instruction cache control
    output logic             o_icache_flush,
    input  logic [CORES-1:0] i_icache_miss,

    output logic o_busy
);

  localparam int CORE_W = (CORES > 1) ? $clog2(CORES) : 1;

  typedef enum logic [1:0] {
    SLAVE_EBP,
    SLAVE_DMA,
    SLAVE_ICACHE,
    SLAVE_NONE
  } slave_e;

  logic [CORES-1:0] request;
  logic [CORES-1:0] grant;
  logic [CORE_W-1:0] grant_index;
  periph_req_t selected;
  slave_e slave;
  logic slave_ready;
  logic accept;
  logic local_rsp_valid_r;
  logic [CORE_W-1:0] local_core_r;
  dmem_rsp_t local_rsp_r;
  logic [31:0] misses_r;
  logic dma_core_valid;
  logic [CORE_W-1:0] dma_core;
  logic dma_cores_ready;
  logic [$clog2(CORES+1)-1:0] dma_cores_count;

  assign request = i_req_valid;

  fm_rr_arbiter #(
      .N(CORES)
  ) u_arbiter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (request),
      .i_advance  (accept),
      .o_gnt      (grant),
      .o_gnt_index(grant_index)
  );

  assign selected = i_req[grant_index];

  always_comb begin
    unique case (selected.addr[15:12])
      PERIPH_EBP_OFFSET[15:12]:    slave = SLAVE_EBP;
      PERIPH_DMA_OFFSET[15:12]:    slave = SLAVE_DMA;
      PERIPH_ICACHE_OFFSET[15:12]: slave = SLAVE_ICACHE;
      default:                     slave = SLAVE_NONE;
    endcase
  end

  always_comb begin
    unique case (slave)
      SLAVE_EBP: slave_ready = i_ebp_ready;
      SLAVE_DMA: slave_ready = i_dma_ready;
      default:   slave_ready = !local_rsp_valid_r;
    endcase
  end

  assign accept = (request != '0) && slave_ready;
  assign o_req_ready = accept ? grant : '0;

  assign o_ebp_valid = (request != '0) && (slave == SLAVE_EBP);
  assign o_ebp_req = selected;
  assign o_dma_valid = (request != '0) && (slave == SLAVE_DMA);
  assign o_dma_req = selected;

  // Instruction cache control registers and unmapped offsets
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      local_rsp_valid_r <= 1'b0;
      local_core_r <= '0;
      local_rsp_r <= '0;
      o_icache_flush <= 1'b0;
      misses_r <= '0;
    end else begin
      local_rsp_valid_r <= accept && (slave == SLAVE_ICACHE || slave == SLAVE_NONE);
      local_core_r <= grant_index;
      local_rsp_r <= '0;
      o_icache_flush <= 1'b0;
      // A read of FLUSH returns zero and a write of MISSES is dropped
      if (accept && slave == SLAVE_ICACHE) begin
        unique case (selected.addr[11:0])
          12'h000: if (selected.we) o_icache_flush <= 1'b1;
          12'h004: if (!selected.we) local_rsp_r.rdata <= misses_r;
          default: local_rsp_r.err <= 1'b1;
        endcase
      end else if (accept && slave == SLAVE_NONE) begin
        local_rsp_r.err <= 1'b1;
      end
      misses_r <= misses_r + 32'($countones(i_icache_miss));
    end
  end

  // The DMA answers in order, so its requesters queue up here
  fm_fifo #(
      .T    (logic [CORE_W-1:0]),
      .DEPTH(CORES)
  ) u_dma_cores (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_dma_valid && i_dma_ready),
      .o_ready(dma_cores_ready),
      .i_data (grant_index),
      .o_valid(dma_core_valid),
      .i_ready(i_dma_rsp_valid),
      .o_data (dma_core),
      .o_count(dma_cores_count)
  );

  logic unused_dma_cores;
  assign unused_dma_cores = ^{dma_cores_ready, dma_cores_count};

  assign o_busy = local_rsp_valid_r || o_icache_flush || dma_core_valid;

  // Responses
  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      o_rsp_valid[core] = i_ebp_rsp_valid[core];
      o_rsp[core] = i_ebp_rsp[core];
      if (i_dma_rsp_valid && dma_core == CORE_W'(core)) begin
        o_rsp_valid[core] = 1'b1;
        o_rsp[core] = i_dma_rsp;
      end
      if (local_rsp_valid_r && local_core_r == CORE_W'(core)) begin
        o_rsp_valid[core] = 1'b1;
        o_rsp[core] = local_rsp_r;
      end
    end
  end

`ifndef SYNTHESIS
  property p_dma_response_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_dma_rsp_valid |-> dma_core_valid;
  endproperty
  assert property (p_dma_response_expected);

  for (genvar core = 0; core < CORES; core++) begin : g_core_checks
    property p_one_response;
      @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
          {
            i_ebp_rsp_valid[core],
            i_dma_rsp_valid && dma_core == CORE_W'(core),
            local_rsp_valid_r && local_core_r == CORE_W'(core)
          }
      );
    endproperty
    assert property (p_one_response);
  end
`endif

endmodule
