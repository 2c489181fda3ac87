// Barrier releases and wait-load wakes of one event unit
module fm_dv_wake_monitor #(
    parameter int CORES = 4,
    parameter int BARRIERS = 8
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [         1:0] i_cluster_id,
    input logic [BARRIERS-1:0] i_release,
    input logic [   CORES-1:0] i_wake
);

  import "DPI-C" function void fm_dv_release(
    input int unsigned cluster,
    input int unsigned barriers
  );
  import "DPI-C" function void fm_dv_wake(
    input int unsigned cluster,
    input int unsigned cores
  );

  always @(posedge i_clk) begin
    if (i_rst_n && i_release != '0) fm_dv_release({30'b0, i_cluster_id}, 32'(i_release));
    if (i_rst_n && i_wake != '0) fm_dv_wake({30'b0, i_cluster_id}, 32'(i_wake));
  end

endmodule
