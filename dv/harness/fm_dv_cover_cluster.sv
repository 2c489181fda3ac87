// Cross-unit corner cases of one cluster
module fm_dv_cover_cluster
  import fm_pkg::*;
#(
    parameter int CORES = 4,
    parameter int LANES = 4,
    parameter int BANKS = 32,
    parameter int PORTS = CORES * (1 + LANES) + 8,
    parameter int BARRIERS = 8
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic      [   PORTS-1:0]   i_req_valid,
    input tcdm_req_t [   PORTS-1:0]   i_req,
    input logic      [BARRIERS-1:0]   i_barrier_release,
    input logic                       i_dma_done,
    input logic                       i_qreq_n
);

  localparam int CORE_PORTS = 1 + LANES;
  localparam int BANK_W = $clog2(BANKS);

  // Every lane of one core on one bank in the same cycle
  logic [CORES-1:0] lanes_one_bank;

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      lanes_one_bank[core] = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        if (!i_req_valid[core*CORE_PORTS+1+lane] ||
            i_req[core*CORE_PORTS+1+lane].addr[2+:BANK_W] != i_req[core*CORE_PORTS+1].addr[2+:BANK_W]) begin
          lanes_one_bank[core] = 1'b0;
        end
      end
    end
  end

  cluster_lanes_on_one_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lanes_one_bank != '0);

  // Last barrier arrival, DMA completion and the fall of QREQn in one cycle.
  // QREQn is sampled on the ungated clock, so the first cycle it reads low is
  // the cycle of the request.
  logic qreq_n_r;
  logic qreq_fell;

  always_ff @(posedge i_clk) qreq_n_r <= i_qreq_n;
  assign qreq_fell = qreq_n_r && !i_qreq_n;

  cluster_release_with_dma_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_barrier_release != '0 && i_dma_done);
  cluster_release_with_qreq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_barrier_release != '0 && qreq_fell);
  cluster_release_with_dma_done_and_qreq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_barrier_release != '0 && i_dma_done && qreq_fell);

endmodule
