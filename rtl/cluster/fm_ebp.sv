// Event, barrier and power unit
//
// Cores reach the unit through the peripheral bus. Barrier arrivals, DMA
// completions, doorbells, software events and posted-store errors set sticky
// per-core event bits, and a wait load stays pending until its core's status
// AND mask is nonzero or the core cancels it. The doorbells and QACTIVE sit
// on the block reset and everything else on the cluster reset. We tell the
// power controller which cores wait and which have a wake cause, and count
// each unit's enabled cycles on that unit's own gated clock.
module fm_ebp
  import fm_pkg::*;
#(
    parameter int CORES = LARGE_CORES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cluster_rst_n,
    input logic i_test_en,

    input logic [1:0] i_cluster_id,

    // Peripheral registers, including the wait register
    input  logic                    i_reg_valid,
    input  periph_req_t             i_reg_req,
    output logic                    o_reg_ready,
    output logic        [CORES-1:0] o_reg_rsp_valid,
    output dmem_rsp_t   [CORES-1:0] o_reg_rsp,
    input  logic        [CORES-1:0] i_wait_cancel,

    // Event sources
    input logic             i_dma_event,
    input logic [      7:0] i_doorbell_set,
    input logic [CORES-1:0] i_bus_error,
    input logic             i_ni_wake,

    // Interrupts
    output logic [CORES-1:0] o_core_irq,
    output logic [     31:0] o_host_irq_set,

    // Power controller
    output logic [CORES-1:0] o_wait_pending,
    output logic [CORES-1:0] o_wake_cause,
    input  logic             i_power_request,
    output logic             o_qactive,

    // Clock enables, for the activity counters
    input logic [CORES-1:0] i_core_clk_en,
    input logic [CORES-1:0] i_vector_clk_en,
    input logic             i_dma_clk_en,
    input logic             i_icache_clk_en,
    input logic             i_tcdm_clk_en
);

  localparam int ACTIVITY_UNITS = 2 * MAX_CORES + 3;
  localparam int ACTIVITY_DMA = 2 * MAX_CORES;
  localparam int ACTIVITY_ICACHE = 2 * MAX_CORES + 1;

  localparam logic [11:0] REG_CORE_ID = 12'h000;
  localparam logic [11:0] REG_CLUSTER_ID = 12'h004;
  localparam logic [11:0] REG_EVT_MASK = 12'h010;
  localparam logic [11:0] REG_EVT_STATUS = 12'h014;
  localparam logic [11:0] REG_EVT_IRQ_MASK = 12'h018;
  localparam logic [11:0] REG_EVT_WAIT = 12'h01C;
  localparam logic [11:0] REG_SW_EVENT = 12'h020;
  localparam logic [11:0] REG_BAR_MASK = 12'h040;
  localparam logic [11:0] REG_BAR_ARRIVE = 12'h060;
  localparam logic [11:0] REG_HOST_IRQ = 12'h080;
  localparam logic [11:0] REG_DOORBELL = 12'h084;
  localparam logic [11:0] REG_ACTIVITY = 12'h100;

  typedef logic [EVT_W-1:0] events_t;

  // Register access decode
  logic access;
  logic write;
  logic [11:0] offset;
  logic [CORES-1:0] requester;
  logic hit_core_id;
  logic hit_cluster_id;
  logic hit_mask;
  logic hit_status;
  logic hit_irq_mask;
  logic hit_wait;
  logic hit_sw_event;
  logic hit_bar_mask;
  logic hit_bar_arrive;
  logic hit_host_irq;
  logic hit_doorbell;
  logic hit_activity;
  logic [2:0] barrier_index;
  logic [3:0] activity_index;

  assign access = i_reg_valid && o_reg_ready;
  assign write = i_reg_req.we;
  assign offset = {i_reg_req.addr[11:2], 2'b00};
  assign barrier_index = offset[4:2];
  assign activity_index = offset[5:2];

  always_comb begin
    requester = '0;
    for (int core = 0; core < CORES; core++) begin
      requester[core] = access && (i_reg_req.core == 2'(core));
    end
  end

  assign hit_core_id = offset == REG_CORE_ID;
  assign hit_cluster_id = offset == REG_CLUSTER_ID;
  assign hit_mask = offset == REG_EVT_MASK;
  assign hit_status = offset == REG_EVT_STATUS;
  assign hit_irq_mask = offset == REG_EVT_IRQ_MASK;
  assign hit_wait = offset == REG_EVT_WAIT;
  assign hit_sw_event = offset == REG_SW_EVENT;
  assign hit_bar_mask = offset[11:5] == REG_BAR_MASK[11:5];
  assign hit_bar_arrive = offset[11:5] == REG_BAR_ARRIVE[11:5];
  assign hit_host_irq = offset == REG_HOST_IRQ;
  assign hit_doorbell = offset == REG_DOORBELL;
  assign hit_activity = offset[11:6] == REG_ACTIVITY[11:6] && activity_index < 4'(ACTIVITY_UNITS);

  // The bus never waits, except while the cluster is in reset
  assign o_reg_ready = i_cluster_rst_n;

  // Always-on state: doorbells and QACTIVE
  logic [7:0] doorbell_r;
  logic [7:0] doorbell_nxt;
  logic qactive_r;

  always_comb begin
    doorbell_nxt = doorbell_r;
    if (access && write && hit_doorbell) doorbell_nxt = doorbell_nxt & ~i_reg_req.wdata[7:0];
    doorbell_nxt = doorbell_nxt | i_doorbell_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      doorbell_r <= '0;
      qactive_r  <= 1'b0;
    end else begin
      doorbell_r <= doorbell_nxt;
      qactive_r  <= i_power_request || (doorbell_r != '0) || i_ni_wake;
    end
  end

  assign o_qactive = qactive_r;

  // Barriers
  logic [NUM_BARRIERS-1:0][CORES-1:0] bar_mask_r;
  logic [NUM_BARRIERS-1:0][CORES-1:0] bar_arrived_r;
  logic [NUM_BARRIERS-1:0][CORES-1:0] bar_mask_nxt;
  logic [NUM_BARRIERS-1:0][CORES-1:0] bar_arrived_nxt;
  logic [NUM_BARRIERS-1:0] bar_release;

  always_comb begin
    bar_mask_nxt = bar_mask_r;
    bar_arrived_nxt = bar_arrived_r;
    bar_release = '0;
    for (int barrier = 0; barrier < NUM_BARRIERS; barrier++) begin
      if (access && write && hit_bar_mask && barrier_index == 3'(barrier)) begin
        bar_mask_nxt[barrier] = i_reg_req.wdata[CORES-1:0];
        bar_arrived_nxt[barrier] = '0;
      end
      if (access && write && hit_bar_arrive && barrier_index == 3'(barrier)) begin
        bar_arrived_nxt[barrier] = bar_arrived_r[barrier] | (requester & bar_mask_r[barrier]);
        if (bar_mask_r[barrier] != '0 && bar_arrived_nxt[barrier] == bar_mask_r[barrier]) begin
          bar_release[barrier] = 1'b1;
          bar_arrived_nxt[barrier] = '0;
        end
      end
    end
  end

  // Event status per core
  events_t [CORES-1:0] status_r;
  events_t [CORES-1:0] mask_r;
  events_t [CORES-1:0] irq_mask_r;
  events_t [CORES-1:0] status_nxt;
  events_t [CORES-1:0] mask_nxt;
  events_t [CORES-1:0] irq_mask_nxt;
  events_t [CORES-1:0] event_set;
  logic doorbell_event;

  assign doorbell_event = (doorbell_r != '0) || (i_doorbell_set != '0);

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      event_set[core] = '0;
      for (int barrier = 0; barrier < NUM_BARRIERS; barrier++) begin
        event_set[core][EVT_BARRIER_LSB+barrier] = bar_release[barrier] && bar_mask_r[barrier][core];
      end
      event_set[core][EVT_DMA] = i_dma_event;
      event_set[core][EVT_DOORBELL] = doorbell_event;
      event_set[core][EVT_SOFTWARE] = access && write && hit_sw_event && i_reg_req.wdata[core];
      event_set[core][EVT_BUS_ERROR] = i_bus_error[core];
    end
  end

  // A new event wins over a clear of the same bit in the same cycle
  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      status_nxt[core] = status_r[core];
      mask_nxt[core] = mask_r[core];
      irq_mask_nxt[core] = irq_mask_r[core];
      if (requester[core] && write) begin
        if (hit_status) status_nxt[core] = status_nxt[core] & ~i_reg_req.wdata[EVT_W-1:0];
        if (hit_mask) mask_nxt[core] = i_reg_req.wdata[EVT_W-1:0];
        if (hit_irq_mask) irq_mask_nxt[core] = i_reg_req.wdata[EVT_W-1:0];
      end
      status_nxt[core] = status_nxt[core] | event_set[core];
    end
  end

  // Wait loads
  logic [CORES-1:0] wait_pending_r;
  logic [CORES-1:0] wait_pending_nxt;
  logic [CORES-1:0] waiting;
  logic [CORES-1:0] wake;
  logic [CORES-1:0] cancel;

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      waiting[core] = wait_pending_r[core] || (requester[core] && !write && hit_wait);
      wake[core] = waiting[core] && ((status_r[core] & mask_r[core]) != '0);
      cancel[core] = waiting[core] && !wake[core] && i_wait_cancel[core];
      wait_pending_nxt[core] = waiting[core] && !wake[core] && !cancel[core];
    end
  end

  // Wake causes for the power controller
  //
  // A posted-store error counts even if the core has its interrupt disabled,
  // because we cannot see the core's enables.
  logic [CORES-1:0] wake_cause;

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      wake_cause[core] = (wait_pending_r[core] && (status_nxt[core] & mask_r[core]) != '0) ||
          ((status_nxt[core] & irq_mask_r[core]) != '0) || i_bus_error[core] ||
          i_wait_cancel[core];
    end
  end

  assign o_wait_pending = wait_pending_r;
  assign o_wake_cause = wake_cause;

  // Activity counters, each on its own unit's gated clock
  logic [ACTIVITY_UNITS-1:0][31:0] activity_count;

  for (genvar unit = 0; unit < ACTIVITY_UNITS; unit++) begin : g_activity
    if ((unit < CORES) || (unit >= MAX_CORES && unit < MAX_CORES + CORES) ||
        (unit >= ACTIVITY_DMA)) begin : g_counter
      logic unit_enable;
      logic gated_clk;
      logic [31:0] count_r;

      if (unit < MAX_CORES) begin : g_core
        assign unit_enable = i_core_clk_en[unit];
      end else if (unit < ACTIVITY_DMA) begin : g_vector
        assign unit_enable = i_vector_clk_en[unit-MAX_CORES];
      end else if (unit == ACTIVITY_DMA) begin : g_dma
        assign unit_enable = i_dma_clk_en;
      end else if (unit == ACTIVITY_ICACHE) begin : g_icache
        assign unit_enable = i_icache_clk_en;
      end else begin : g_tcdm
        assign unit_enable = i_tcdm_clk_en;
      end

      fm_clock_gate u_gate (
          .i_clk    (i_clk),
          .i_en     (unit_enable),
          .i_test_en(i_test_en),
          .o_clk    (gated_clk)
      );

      always_ff @(posedge gated_clk) begin
        if (!i_cluster_rst_n) count_r <= '0;
        else count_r <= count_r + 1'b1;
      end

      assign activity_count[unit] = count_r;
    end else begin : g_absent
      assign activity_count[unit] = '0;
    end
  end

  // Read data
  logic [31:0] read_data;
  logic read_error;

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    for (int core = 0; core < CORES; core++) begin
      if (requester[core]) begin
        if (hit_mask) read_data = 32'(mask_r[core]);
        if (hit_status) read_data = 32'(status_r[core]);
        if (hit_irq_mask) read_data = 32'(irq_mask_r[core]);
      end
    end
    if (hit_core_id) read_data = 32'(i_reg_req.core);
    if (hit_cluster_id) read_data = 32'(i_cluster_id);
    if (hit_bar_mask) read_data = 32'(bar_mask_r[barrier_index]);
    if (hit_doorbell) read_data = 32'(doorbell_r);
    if (hit_activity) read_data = activity_count[activity_index];
    if (!(hit_core_id || hit_cluster_id || hit_mask || hit_status || hit_irq_mask || hit_wait ||
          hit_sw_event || hit_bar_mask || hit_bar_arrive || hit_host_irq || hit_doorbell ||
          hit_activity)) begin
      read_error = 1'b1;
    end
  end

  // Responses, one per core and request
  logic [CORES-1:0] rsp_valid_r;
  dmem_rsp_t [CORES-1:0] rsp_r;
  logic [CORES-1:0] irq_r;
  logic [31:0] host_irq_r;

  always_ff @(posedge i_clk) begin
    if (!i_cluster_rst_n) begin
      bar_mask_r <= '0;
      bar_arrived_r <= '0;
      status_r <= '0;
      mask_r <= '0;
      irq_mask_r <= '0;
      wait_pending_r <= '0;
      rsp_valid_r <= '0;
      irq_r <= '0;
      host_irq_r <= '0;
    end else begin
      bar_mask_r <= bar_mask_nxt;
      bar_arrived_r <= bar_arrived_nxt;
      status_r <= status_nxt;
      mask_r <= mask_nxt;
      irq_mask_r <= irq_mask_nxt;
      wait_pending_r <= wait_pending_nxt;
      for (int core = 0; core < CORES; core++) begin
        rsp_valid_r[core] <= (requester[core] && !(hit_wait && !write)) || wake[core] ||
            cancel[core];
        irq_r[core] <= (status_r[core] & irq_mask_r[core]) != '0;
      end
      host_irq_r <= (access && write && hit_host_irq) ? i_reg_req.wdata : '0;
    end
  end

  // Response payload needs no reset
  always_ff @(posedge i_clk) begin
    for (int core = 0; core < CORES; core++) begin
      if (wake[core] || cancel[core]) begin
        rsp_r[core].rdata <= wake[core] ? 32'(status_r[core] & mask_r[core]) : '0;
        rsp_r[core].err <= 1'b0;
        rsp_r[core].cancelled <= cancel[core];
      end else if (requester[core]) begin
        rsp_r[core].rdata <= write ? '0 : read_data;
        rsp_r[core].err <= read_error;
        rsp_r[core].cancelled <= 1'b0;
      end
    end
  end

  assign o_reg_rsp_valid = rsp_valid_r;
  assign o_reg_rsp = rsp_r;
  assign o_core_irq = irq_r;
  assign o_host_irq_set = host_irq_r;

  logic unused_request;
  assign unused_request = ^{i_reg_req.be, i_reg_req.addr[15:12], i_reg_req.addr[1:0],
                            i_reg_req.wdata};

`ifndef SYNTHESIS
  // One outstanding access per core, answered exactly once
  logic [CORES-1:0] outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_cluster_rst_n) outstanding_r <= '0;
    else outstanding_r <= (outstanding_r & ~rsp_valid_r) | requester;
  end

  for (genvar core = 0; core < CORES; core++) begin : g_assert_core
    property p_one_outstanding;
      @(posedge i_clk) disable iff (!i_cluster_rst_n) requester[core] |-> !outstanding_r[core] || rsp_valid_r[core];
    endproperty
    assert property (p_one_outstanding);

    property p_response_requested;
      @(posedge i_clk) disable iff (!i_cluster_rst_n) rsp_valid_r[core] |-> outstanding_r[core];
    endproperty
    assert property (p_response_requested);

    property p_wake_or_cancel;
      @(posedge i_clk) disable iff (!i_cluster_rst_n) !(wake[core] && cancel[core]);
    endproperty
    assert property (p_wake_or_cancel);
  end

  for (genvar barrier = 0; barrier < NUM_BARRIERS; barrier++) begin : g_assert_barrier
    property p_arrivals_participate;
      @(posedge i_clk) disable iff (!i_cluster_rst_n)
          (bar_arrived_r[barrier] & ~bar_mask_r[barrier]) == '0;
    endproperty
    assert property (p_arrivals_participate);

    property p_never_all_arrived;
      @(posedge i_clk) disable iff (!i_cluster_rst_n)
          bar_mask_r[barrier] != '0 |-> bar_arrived_r[barrier] != bar_mask_r[barrier];
    endproperty
    assert property (p_never_all_arrived);
  end

`endif

endmodule
