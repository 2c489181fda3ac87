// Barrier releases, DMA completions and QREQn falls of one cluster
module fm_dv_sync_monitor #(
    parameter int BARRIERS = 8
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [         1:0] i_cluster_id,
    input logic [BARRIERS-1:0] i_release,
    input logic                i_dma_done,
    input logic                i_qreq_n
);

  import "DPI-C" function void fm_dv_sync(
    input int unsigned cluster,
    input int unsigned barriers,
    input bit          dma_done,
    input bit          qreq_fell
  );

  // Sampled as the cluster's cover points sample them
  logic qreq_n_r;
  logic qreq_fell;

  always_ff @(posedge i_clk) qreq_n_r <= i_qreq_n;
  assign qreq_fell = qreq_n_r && !i_qreq_n;

  always @(posedge i_clk) begin
    if (i_rst_n && (i_release != '0 || i_dma_done || qreq_fell)) begin
      fm_dv_sync({30'b0, i_cluster_id}, 32'(i_release), i_dma_done, qreq_fell);
    end
  end

endmodule
