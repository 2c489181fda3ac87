// Barrier checks for simulation, bound into the event unit
module fm_ebp_sva
  import fm_pkg::*;
#(
    parameter int CORES = LARGE_CORES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cluster_rst_n,
    input logic i_reg_valid,
    input periph_req_t i_reg_req,
    input logic o_reg_ready,
    input logic [CORES-1:0] o_reg_rsp_valid,
    input dmem_rsp_t [CORES-1:0] o_reg_rsp,
    input logic [NUM_BARRIERS-1:0] bar_release,
    input logic [CORES-1:0][EVT_W-1:0] status_r,
    input logic [CORES-1:0][EVT_W-1:0] mask_r,
    input logic [CORES-1:0][EVT_W-1:0] event_set,
    input logic [CORES-1:0] waiting
);

  localparam logic [11:0] BAR_MASK_OFFSET = 12'h040;
  localparam logic [11:0] BAR_ARRIVE_OFFSET = 12'h060;

  // Masks and arrivals as the bus wrote them
  logic access;
  logic [11:0] offset;
  logic [2:0] index;
  logic [CORES-1:0] writer;
  logic [NUM_BARRIERS-1:0][CORES-1:0] bar_mask_r;
  logic [NUM_BARRIERS-1:0][CORES-1:0] arrived_r;
  logic [NUM_BARRIERS-1:0][CORES-1:0] arrived_now;
  logic [NUM_BARRIERS-1:0] arrive_write;
  logic [NUM_BARRIERS-1:0] complete;
  logic [CORES-1:0] wake_due_r;
  logic [CORES-1:0] wake_due_2_r;
  logic [CORES-1:0] rsp_valid_r;

  assign access = i_reg_valid && o_reg_ready;
  assign offset = {i_reg_req.addr[11:2], 2'b00};
  assign index  = offset[4:2];

  always_comb begin
    for (int core = 0; core < CORES; core++) writer[core] = i_reg_req.core == 2'(core);
    for (int barrier = 0; barrier < NUM_BARRIERS; barrier++) begin
      arrive_write[barrier] = access && i_reg_req.we &&
          offset[11:5] == BAR_ARRIVE_OFFSET[11:5] && index == 3'(barrier);
      arrived_now[barrier] = arrive_write[barrier] ?
          arrived_r[barrier] | (writer & bar_mask_r[barrier]) : arrived_r[barrier];
      complete[barrier] = arrive_write[barrier] && (bar_mask_r[barrier] != '0) &&
          (arrived_now[barrier] == bar_mask_r[barrier]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_cluster_rst_n) begin
      bar_mask_r <= '0;
      arrived_r <= '0;
      wake_due_r <= '0;
      wake_due_2_r <= '0;
      rsp_valid_r <= '0;
    end else begin
      for (int barrier = 0; barrier < NUM_BARRIERS; barrier++) begin
        arrived_r[barrier] <= complete[barrier] ? '0 : arrived_now[barrier];
        if (access && i_reg_req.we && offset[11:5] == BAR_MASK_OFFSET[11:5] &&
            index == 3'(barrier)) begin
          bar_mask_r[barrier] <= i_reg_req.wdata[CORES-1:0];
          arrived_r[barrier]  <= '0;
        end
      end
      wake_due_2_r <= wake_due_r;
      rsp_valid_r  <= o_reg_rsp_valid;
      for (int core = 0; core < CORES; core++) begin
        wake_due_r[core] <= 1'b0;
        for (int barrier = 0; barrier < NUM_BARRIERS; barrier++) begin
          if (complete[barrier] && bar_mask_r[barrier][core] && waiting[core] &&
              mask_r[core][EVT_BARRIER_LSB+barrier]) begin
            wake_due_r[core] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar barrier = 0; barrier < NUM_BARRIERS; barrier++) begin : g_barrier
    a_release_needs_every_arrival :
    assert property (@(posedge i_clk) disable iff (!i_cluster_rst_n)
        bar_release[barrier] |-> complete[barrier]);

    a_last_arrival_releases :
    assert property (@(posedge i_clk) disable iff (!i_cluster_rst_n)
        complete[barrier] |-> bar_release[barrier]);

    for (genvar core = 0; core < CORES; core++) begin : g_core
      a_event_on_release :
      assert property (@(posedge i_clk) disable iff (!i_cluster_rst_n)
          complete[barrier] && bar_mask_r[barrier][core] |=>
          status_r[core][EVT_BARRIER_LSB+barrier]);

      a_event_only_on_release :
      assert property (@(posedge i_clk) disable iff (!i_cluster_rst_n)
          event_set[core][EVT_BARRIER_LSB+barrier] |-> complete[barrier] &&
          bar_mask_r[barrier][core]);
    end
  end

  for (genvar core = 0; core < CORES; core++) begin : g_wake
    a_release_wakes_waiter :
    assert property (@(posedge i_clk) disable iff (!i_cluster_rst_n)
        wake_due_2_r[core] |-> rsp_valid_r[core] ||
        (o_reg_rsp_valid[core] && !o_reg_rsp[core].cancelled));
  end

endmodule

bind fm_ebp fm_ebp_sva #(
    .CORES(CORES)
) u_ebp_sva (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_cluster_rst_n     (i_cluster_rst_n),
    .i_reg_valid         (i_reg_valid),
    .i_reg_req           (i_reg_req),
    .o_reg_ready         (o_reg_ready),
    .o_reg_rsp_valid     (o_reg_rsp_valid),
    .o_reg_rsp           (o_reg_rsp),
    .bar_release         (bar_release),
    .status_r            (status_r),
    .mask_r              (mask_r),
    .event_set           (event_set),
    .waiting             (waiting)
);
