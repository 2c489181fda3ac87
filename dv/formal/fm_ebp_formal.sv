// Event unit of a four-core cluster, barrier checks
//
// The checks keep their own record of masks and arrivals, written from the
// register accesses on the bus, and compare every release and every barrier
// event bit with it.
module fm_ebp_formal
  import fm_pkg::*;
#(
    parameter bit CHECK_BARRIER = 1'b1,
    localparam int CORES = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cluster_rst_n,
    input logic i_test_en,
    input logic i_reg_valid,
    input periph_req_t i_reg_req,
    input logic [CORES-1:0] i_wait_cancel,
    input logic i_dma_event,
    input logic [7:0] i_doorbell_set,
    input logic [CORES-1:0] i_bus_error,
    input logic i_ni_wake,
    input logic i_power_request,
    input logic [CORES-1:0] i_core_clk_en,
    input logic [CORES-1:0] i_vector_clk_en,
    input logic i_dma_clk_en,
    input logic i_icache_clk_en,
    input logic i_tcdm_clk_en
);

  localparam logic [11:0] BAR_MASK_OFFSET = 12'h040;
  localparam logic [11:0] BAR_ARRIVE_OFFSET = 12'h060;

  logic reg_ready;
  logic [CORES-1:0] reg_rsp_valid;
  dmem_rsp_t [CORES-1:0] reg_rsp;
  logic [CORES-1:0] core_irq;
  logic [31:0] host_irq_set;
  logic [CORES-1:0] wait_pending;
  logic [CORES-1:0] wake_cause;
  logic qactive;

  fm_ebp #(
      .CORES(CORES)
  ) u_ebp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cluster_rst_n(i_cluster_rst_n),
      .i_test_en      (i_test_en),
      .i_cluster_id   (2'd0),
      .i_reg_valid    (i_reg_valid),
      .i_reg_req      (i_reg_req),
      .o_reg_ready    (reg_ready),
      .o_reg_rsp_valid(reg_rsp_valid),
      .o_reg_rsp      (reg_rsp),
      .i_wait_cancel  (i_wait_cancel),
      .i_dma_event    (i_dma_event),
      .i_doorbell_set (i_doorbell_set),
      .i_bus_error    (i_bus_error),
      .i_ni_wake      (i_ni_wake),
      .o_core_irq     (core_irq),
      .o_host_irq_set (host_irq_set),
      .o_wait_pending (wait_pending),
      .o_wake_cause   (wake_cause),
      .i_power_request(i_power_request),
      .o_qactive      (qactive),
      .i_core_clk_en  (i_core_clk_en),
      .i_vector_clk_en(i_vector_clk_en),
      .i_dma_clk_en   (i_dma_clk_en),
      .i_icache_clk_en(i_icache_clk_en),
      .i_tcdm_clk_en  (i_tcdm_clk_en)
  );

  // Reset seen
  `include "fm_reset_first.svh"

  // The block reset also resets the cluster, and the cluster reset alone
  // may come and go at any time.
  a_block_resets_cluster :
  assume property (@(posedge i_clk) i_rst_n || !i_cluster_rst_n);

  a_core_in_cluster :
  assume property (@(posedge i_clk) !i_reg_valid || 32'(i_reg_req.core) < CORES);

  // Barriers against our own record
  if (CHECK_BARRIER) begin : g_barrier
    logic access;
    logic [11:0] offset;
    logic [2:0] index;
    logic [CORES-1:0] writer;
    logic [NUM_BARRIERS-1:0][CORES-1:0] mask_r;
    logic [NUM_BARRIERS-1:0][CORES-1:0] arrived_r;
    logic [NUM_BARRIERS-1:0][CORES-1:0] arrived_now;
    logic [NUM_BARRIERS-1:0] complete;
    logic [NUM_BARRIERS-1:0] complete_r;
    logic [NUM_BARRIERS-1:0][CORES-1:0] mask_at_release_r;
    logic [NUM_BARRIERS-1:0] arrive_write;
    logic [CORES-1:0] wake_due_r;
    logic [CORES-1:0] wake_due_2_r;
    logic [CORES-1:0] rsp_valid_r;

    assign access = i_reg_valid && reg_ready;
    assign offset = {i_reg_req.addr[11:2], 2'b00};
    assign index  = offset[4:2];

    always_comb begin
      for (int core = 0; core < CORES; core++) writer[core] = i_reg_req.core == 2'(core);
    end

    always_comb begin
      for (int barrier = 0; barrier < NUM_BARRIERS; barrier++) begin
        arrive_write[barrier] = access && i_reg_req.we &&
            offset[11:5] == BAR_ARRIVE_OFFSET[11:5] && index == 3'(barrier);
        arrived_now[barrier] = arrive_write[barrier] ? arrived_r[barrier] | (writer & mask_r[barrier]) :
            arrived_r[barrier];
        complete[barrier] = arrive_write[barrier] && (mask_r[barrier] != '0) &&
            (arrived_now[barrier] == mask_r[barrier]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_cluster_rst_n) begin
        mask_r <= '0;
        arrived_r <= '0;
        complete_r <= '0;
      end else begin
        complete_r <= complete;
        for (int barrier = 0; barrier < NUM_BARRIERS; barrier++) begin
          arrived_r[barrier] <= complete[barrier] ? '0 : arrived_now[barrier];
          if (access && i_reg_req.we && offset[11:5] == BAR_MASK_OFFSET[11:5] &&
              index == 3'(barrier)) begin
            mask_r[barrier] <= i_reg_req.wdata[CORES-1:0];
            arrived_r[barrier] <= '0;
          end
        end
      end
      mask_at_release_r <= mask_r;
    end

    // Waiters that a release satisfies
    always_ff @(posedge i_clk) begin
      if (!i_cluster_rst_n) begin
        wake_due_r   <= '0;
        wake_due_2_r <= '0;
        rsp_valid_r  <= '0;
      end else begin
        wake_due_2_r <= wake_due_r;
        rsp_valid_r  <= reg_rsp_valid;
        for (int core = 0; core < CORES; core++) begin
          wake_due_r[core] <= 1'b0;
          for (int barrier = 0; barrier < NUM_BARRIERS; barrier++) begin
            if (complete[barrier] && mask_r[barrier][core] && u_ebp.waiting[core] &&
                u_ebp.mask_r[core][EVT_BARRIER_LSB+barrier]) begin
              wake_due_r[core] <= 1'b1;
            end
          end
        end
      end
    end

    for (genvar barrier = 0; barrier < NUM_BARRIERS; barrier++) begin : g_each
      a_release_needs_every_arrival :
      assert property (@(posedge i_clk) !reset_seen_r || !i_cluster_rst_n ||
                       !u_ebp.bar_release[barrier] || complete[barrier]);

      a_last_arrival_releases :
      assert property (@(posedge i_clk) !reset_seen_r || !i_cluster_rst_n || !complete[barrier] ||
                       u_ebp.bar_release[barrier]);

      for (genvar core = 0; core < CORES; core++) begin : g_core
        a_event_on_release :
        assert property (@(posedge i_clk) !reset_seen_r || !i_cluster_rst_n || !complete_r[barrier] ||
                         !mask_at_release_r[barrier][core] ||
                         u_ebp.status_r[core][EVT_BARRIER_LSB+barrier]);

        a_event_only_on_release :
        assert property (@(posedge i_clk) !reset_seen_r || !i_cluster_rst_n ||
                         !u_ebp.event_set[core][EVT_BARRIER_LSB+barrier] ||
                         (complete[barrier] && mask_r[barrier][core]));
      end
    end

    // A wait load pending at the release is answered within two cycles.
    // A cancel seen before the release shows its bit may answer it first.
    for (genvar core = 0; core < CORES; core++) begin : g_wake
      a_release_wakes_waiter :
      assert property (@(posedge i_clk) !reset_seen_r || !i_cluster_rst_n || !wake_due_2_r[core] ||
                       rsp_valid_r[core] || (reg_rsp_valid[core] && !reg_rsp[core].cancelled));
    end
  end

endmodule
