// Host registers behind the APB4 slave
module fm_apb_regs
  import fm_pkg::*;
  import fm_debug_pkg::*;
#(
    parameter int CLUSTERS = LARGE_CLUSTERS,
    parameter int CORES = LARGE_CORES,
    parameter int LANES = LARGE_LANES,
    parameter int MESH_X = LARGE_MESH_X,
    parameter int MESH_Y = LARGE_MESH_Y
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    // Bits 1:0 of the address are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] i_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    // Cluster control
    output logic [        31:0]            o_boot_addr,
    output logic [CLUSTERS-1:0][CORES-1:0] o_fetch_enable,
    output logic [CLUSTERS-1:0]            o_power_request,
    output logic [CLUSTERS-1:0][      7:0] o_doorbell_set,
    input  logic [CLUSTERS-1:0][     31:0] i_host_irq_set,
    output logic [CLUSTERS-1:0]            o_irq,

    // Q-channel state, as seen on the block's ports
    input logic [CLUSTERS-1:0] i_qreq_n,
    input logic [CLUSTERS-1:0] i_qaccept_n,
    input logic [CLUSTERS-1:0] i_qdeny,

    // Debug module interface
    output logic                  o_dmi_valid,
    output logic                  o_dmi_write,
    output logic [DMI_ADDR_W-1:0] o_dmi_addr,
    output logic [          31:0] o_dmi_wdata,
    input  logic                  i_dmi_rsp_valid,
    input  logic [          31:0] i_dmi_rsp_rdata
);

  localparam logic [31:0] ID_VALUE = 32'h464D_0100;
  localparam int HARTS = CLUSTERS * CORES;

  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CONFIG = 12'h004;
  localparam logic [11:0] ADDR_BOOT_ADDR = 12'h010;
  localparam logic [11:0] ADDR_FETCH_EN = 12'h014;
  localparam logic [11:0] ADDR_POWER_REQ = 12'h018;
  localparam logic [11:0] ADDR_DOORBELL = 12'h020;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h040;
  localparam logic [11:0] ADDR_IRQ_MASK = 12'h060;
  localparam logic [11:0] ADDR_QSTATE = 12'h080;
  localparam logic [11:0] ADDR_DMI = 12'h400;

  typedef enum logic [1:0] {
    QSTATE_RUN     = 2'd0,
    QSTATE_PENDING = 2'd1,
    QSTATE_STOPPED = 2'd2,
    QSTATE_DENIED  = 2'd3
  } qstate_e;

  logic [29:0] boot_addr_r;
  logic [HARTS-1:0] fetch_enable_r;
  logic [CLUSTERS-1:0] power_request_r;
  logic [CLUSTERS-1:0][31:0] irq_status_r;
  logic [CLUSTERS-1:0][31:0] irq_mask_r;
  logic [CLUSTERS-1:0][7:0] doorbell_set_r;

  logic access;
  logic write;
  logic [9:0] word;
  logic [2:0] cluster_field;
  logic cluster_ok;
  logic strobes_ok;
  logic [31:0] read_data;
  logic error;
  qstate_e [CLUSTERS-1:0] qstate;
  logic dmi_window;
  logic dmi_access;
  logic dmi_wait_r;

  // Block reset holds off every access, and a DMI access waits for its answer
  assign o_pready = i_rst_n && !(dmi_access && !i_dmi_rsp_valid);
  assign access = i_psel && i_penable && i_rst_n;
  assign write = access && i_pwrite;
  assign word = i_paddr[11:2];
  assign cluster_field = i_paddr[4:2];
  assign cluster_ok = {1'b0, cluster_field} < 4'(CLUSTERS);
  assign strobes_ok = (i_pstrb == 4'hF);
  assign dmi_window = (word[9:DMI_ADDR_W] == ADDR_DMI[11:DMI_ADDR_W+2]);

  always_comb begin
    for (int c = 0; c < CLUSTERS; c++) begin
      if (i_qdeny[c]) qstate[c] = QSTATE_DENIED;
      else if (!i_qaccept_n[c]) qstate[c] = QSTATE_STOPPED;
      else if (!i_qreq_n[c]) qstate[c] = QSTATE_PENDING;
      else qstate[c] = QSTATE_RUN;
    end
  end

  // Read mux and error decode
  always_comb begin
    read_data = '0;
    error = 1'b0;
    if (dmi_window) begin
      read_data = i_dmi_rsp_rdata;
    end else if (word == ADDR_ID[11:2]) begin
      read_data = ID_VALUE;
      error = i_pwrite;
    end else if (word == ADDR_CONFIG[11:2]) begin
      read_data = {12'd0, 4'(MESH_Y), 4'(MESH_X), 4'(LANES), 4'(CORES), 4'(CLUSTERS)};
      error = i_pwrite;
    end else if (word == ADDR_BOOT_ADDR[11:2]) begin
      read_data = {boot_addr_r, 2'b00};
    end else if (word == ADDR_FETCH_EN[11:2]) begin
      read_data = 32'(fetch_enable_r);
    end else if (word == ADDR_POWER_REQ[11:2]) begin
      read_data = 32'(power_request_r);
    end else if (word == ADDR_QSTATE[11:2]) begin
      read_data = 32'(qstate);
      error = i_pwrite;
    end else if (word[9:3] == ADDR_DOORBELL[11:5] || word[9:3] == ADDR_IRQ_STATUS[11:5] ||
                 word[9:3] == ADDR_IRQ_MASK[11:5]) begin
      error = !cluster_ok;
      for (int c = 0; c < CLUSTERS; c++) begin
        if (cluster_field == 3'(c)) begin
          if (word[9:3] == ADDR_IRQ_STATUS[11:5]) read_data = irq_status_r[c];
          if (word[9:3] == ADDR_IRQ_MASK[11:5]) read_data = irq_mask_r[c];
        end
      end
    end else begin
      error = 1'b1;
    end
    if (i_pwrite && !strobes_ok) error = 1'b1;
  end

  assign o_prdata = (access && !i_pwrite && !error) ? read_data : '0;
  assign o_pslverr = access && error;

  // DMI window, one request per APB access
  assign dmi_access = access && dmi_window && !error;
  assign o_dmi_valid = dmi_access && !dmi_wait_r;
  assign o_dmi_write = i_pwrite;
  assign o_dmi_addr = word[DMI_ADDR_W-1:0];
  assign o_dmi_wdata = i_pwdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dmi_wait_r <= 1'b0;
    end else if (o_dmi_valid) begin
      dmi_wait_r <= 1'b1;
    end else if (i_dmi_rsp_valid) begin
      dmi_wait_r <= 1'b0;
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boot_addr_r <= DRAM_BASE[31:2];
      fetch_enable_r <= '0;
      power_request_r <= '0;
      irq_status_r <= '0;
      irq_mask_r <= '0;
      doorbell_set_r <= '0;
    end else begin
      doorbell_set_r <= '0;
      for (int c = 0; c < CLUSTERS; c++) begin
        irq_status_r[c] <= irq_status_r[c] | i_host_irq_set[c];
      end
      if (write && !error) begin
        if (word == ADDR_BOOT_ADDR[11:2]) boot_addr_r <= i_pwdata[31:2];
        if (word == ADDR_FETCH_EN[11:2]) fetch_enable_r <= i_pwdata[HARTS-1:0];
        if (word == ADDR_POWER_REQ[11:2]) power_request_r <= i_pwdata[CLUSTERS-1:0];
        for (int c = 0; c < CLUSTERS; c++) begin
          if (cluster_field == 3'(c)) begin
            if (word[9:3] == ADDR_DOORBELL[11:5]) doorbell_set_r[c] <= i_pwdata[7:0];
            // A status bit set in the same cycle as its clear stays set
            if (word[9:3] == ADDR_IRQ_STATUS[11:5]) begin
              irq_status_r[c] <= (irq_status_r[c] & ~i_pwdata) | i_host_irq_set[c];
            end
            if (word[9:3] == ADDR_IRQ_MASK[11:5]) irq_mask_r[c] <= i_pwdata;
          end
        end
      end
    end
  end

  assign o_boot_addr = {boot_addr_r, 2'b00};
  assign o_fetch_enable = fetch_enable_r;
  assign o_power_request = power_request_r;
  assign o_doorbell_set = doorbell_set_r;

  always_comb begin
    for (int c = 0; c < CLUSTERS; c++) o_irq[c] = (irq_status_r[c] & irq_mask_r[c]) != '0;
  end

`ifndef SYNTHESIS
  // APB4: the address phase comes first and the access phase holds its inputs
  a_setup_before_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> $past(i_psel));

  a_error_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> access);

  a_dmi_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dmi_rsp_valid |-> dmi_wait_r);

  a_dmi_access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dmi_wait_r && !i_dmi_rsp_valid |-> dmi_access);
`endif

endmodule
