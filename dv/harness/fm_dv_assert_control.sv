// Concurrent assertions of the whole block held off until every reset register is in reset
module fm_dv_assert_control #(
    parameter int CLUSTERS = 4,
    parameter int ROUTERS  = 4
) (
    input logic i_clk
);

  // Before every unit's reset register holds a reset, a unit may still run
  // from its random power-up state, and its assertions would check that
  // state. Control types 4 and 3 are off and on, and type 1 selects
  // concurrent assertions, so the units' immediate parameter checks still run.
  logic [ ROUTERS-1:0] router_reset_held;
  logic [CLUSTERS-1:0] cluster_reset_held;

  for (genvar r = 0; r < ROUTERS; r++) begin : g_router_reset_held
    assign router_reset_held[r] = !fm_top.g_router[r].router_rst_n_r;
  end

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster_reset_held
    assign cluster_reset_held[c] = !fm_top.g_cluster[c].cluster_rst_n_r &&
        !fm_top.g_cluster[c].u_cluster.ni_rst_n_r && !fm_top.g_cluster[c].u_cluster.ebp_rst_n_r &&
        !fm_top.g_cluster[c].u_cluster.cluster_rst_n_r &&
        !fm_top.g_cluster[c].u_cluster.ni_cluster_rst_n_r &&
        (fm_top.g_cluster[c].u_cluster.unit_rst_n_r == '0);
  end

  initial $assertcontrol(4, 1);

  always @(posedge i_clk) begin
    if (!fm_top.apb_rst_n_r && !fm_top.debug_rst_n_r && !fm_top.memtile_rst_n_r &&
        (router_reset_held == '1) && (cluster_reset_held == '1)) begin
      $assertcontrol(3, 1);
    end
  end

endmodule

bind fm_top fm_dv_assert_control #(
    .CLUSTERS(CLUSTERS),
    .ROUTERS (ROUTERS)
) u_dv_assert_control (
    .i_clk(i_clk)
);
