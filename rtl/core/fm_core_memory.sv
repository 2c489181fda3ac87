// Memory stage: access issue, vector ordering and blocking responses
//
// Nothing younger than write-back enters the request queue while write-back
// may still trap or redirect, and a scalar access waits while it overlaps a
// vector memory instruction that the vector unit has not finished. A
// blocking response is parked here if it returns before its instruction
// reaches write-back.
module fm_core_memory
  import fm_pkg::*;
  import fm_core_pkg::*;
#(
    parameter int CLUSTERS   = LARGE_CLUSTERS,
    parameter int TCDM_BYTES = LARGE_BANKS * LARGE_BANK_WORDS * 4,
    parameter int L2_BYTES   = LARGE_L2_BYTES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_cluster_id,

    // Pipeline
    input logic i_mem_valid,
    input mem_t i_mem,
    input logic i_wb_valid,
    // Only the fields that decide issue and cancel are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wb_t i_wb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_advance,
    input logic i_flush,
    input logic i_wb_fire,
    output wb_t o_wb_next,
    output logic o_stall,
    output logic o_wait_load,
    output logic o_order_stall,
    output logic o_issued,
    output dmem_req_t o_issued_req,

    // Protection
    input logic [3:0][7:0] i_pmp_cfg,
    input logic [3:0][31:0] i_pmp_addr,
    input logic [1:0] i_data_priv,

    // Vector memory ranges
    output logic o_wb_vector_access,
    input  logic i_order_push,
    input  logic i_vmem_retire,
    output logic o_order_full,
    output logic o_order_empty,

    // Data port
    output logic      o_dmem_valid,
    output dmem_req_t o_dmem_req,
    input  logic      i_dmem_ready,
    input  logic      i_dmem_rsp_valid,
    input  dmem_rsp_t i_dmem_rsp,
    output logic      o_dmem_cancel,
    input  logic      i_cancel_request,
    input  logic      i_posted_ack,

    // Blocking response for write-back
    output logic        o_rsp_valid,
    output logic [31:0] o_rsp_data,
    output logic        o_rsp_err,
    output logic        o_rsp_cancelled,

    // Non-blocking load return
    output logic        o_load_we,
    output logic [ 4:0] o_load_rd,
    output logic [31:0] o_load_data,
    output logic [31:0] o_load_pending,

    output logic o_outstanding,
    output logic o_store_pending,
    output logic o_posted_pending
);

  localparam int VORDER_ENTRIES = 8;

  function automatic logic is_load(op_e op);
    return op == OP_LOAD || op == OP_AMO;
  endfunction

  // Access in the memory stage
  logic mem_active;
  logic mem_access;
  logic mem_issued_r;
  logic lsu_fault;
  logic [4:0] lsu_fault_cause;
  logic lsu_blocking;
  logic lsu_issued;
  logic vector_fast;
  logic wb_blocks_younger;
  logic order_overlap;
  logic issue_enable;
  logic blocking_rsp_valid;
  logic [31:0] blocking_rsp_data;
  logic blocking_rsp_err;
  logic blocking_rsp_cancelled;
  logic [31:0] mem_final;
  logic mem_vector_access;

  assign mem_active = i_mem_valid && i_mem.bubble == BUBBLE_NONE && !i_mem.ctrl.exc;
  assign mem_access = mem_active &&
                      (i_mem.ctrl.op inside {OP_LOAD, OP_STORE, OP_AMO}) && !mem_issued_r;
  assign mem_vector_access = mem_active && i_mem.ctrl.op == OP_VECTOR && i_mem.vinfo.mem != VMEM_NONE;

  // Nothing younger may reach memory while write-back can still trap or
  // redirect, or while an older vector access covers the same bytes.
  always_comb begin
    wb_blocks_younger = 1'b0;
    if (i_wb_valid) begin
      if (i_wb.bubble != BUBBLE_NONE || i_wb.ctrl.exc || i_wb.blocking) wb_blocks_younger = 1'b1;
      if (i_wb.ctrl.op inside {OP_CSR, OP_MRET, OP_WFI, OP_FENCE, OP_FENCE_I}) begin
        wb_blocks_younger = 1'b1;
      end
      if (i_wb.ctrl.op == OP_VECTOR && (i_wb.vinfo.needs_vstart0 || i_wb.vinfo.scalar_result)) begin
        wb_blocks_younger = 1'b1;
      end
    end
  end

  vrange_t wb_pending_range;

  assign o_wb_vector_access = i_wb_valid && i_wb.bubble == BUBBLE_NONE && !i_wb.ctrl.exc &&
                              i_wb.ctrl.op == OP_VECTOR && i_wb.vinfo.mem != VMEM_NONE;

  always_comb begin
    wb_pending_range = i_wb.range;
    if (!i_wb.fast) wb_pending_range.all = 1'b1;
  end

  fm_core_vorder #(
      .ENTRIES(VORDER_ENTRIES)
  ) u_vorder (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (i_order_push),
      .i_push_range   (wb_pending_range),
      .i_retire       (i_vmem_retire),
      .o_full         (o_order_full),
      .o_empty        (o_order_empty),
      .i_pending_valid(o_wb_vector_access),
      .i_pending_range(wb_pending_range),
      .i_first        ({i_mem.result[31:2], 2'b00}),
      .i_last         ({i_mem.result[31:2], 2'b11}),
      .o_overlap      (order_overlap)
  );

  assign issue_enable  = !wb_blocks_younger && !order_overlap;
  assign o_order_stall = mem_access && order_overlap;

  fm_core_lsu #(
      .CLUSTERS  (CLUSTERS),
      .TCDM_BYTES(TCDM_BYTES),
      .L2_BYTES  (L2_BYTES)
  ) u_lsu (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_cluster_id            (i_cluster_id),
      .i_valid                 (mem_access),
      .i_store                 (i_mem.ctrl.op == OP_STORE || i_mem.ctrl.op == OP_AMO),
      .i_amo                   (i_mem.ctrl.op == OP_AMO ? i_mem.ctrl.amo : AMO_NONE),
      .i_size                  (i_mem.ctrl.op == OP_AMO ? 2'd2 : i_mem.ctrl.funct3[1:0]),
      .i_sign                  (!i_mem.ctrl.funct3[2]),
      .i_rd                    (i_mem.ctrl.rd_we ? i_mem.ctrl.rd : 5'd0),
      .i_addr                  (i_mem.result),
      .i_wdata                 (i_mem.operand),
      .i_issue_enable          (issue_enable),
      .o_fault                 (lsu_fault),
      .o_fault_cause           (lsu_fault_cause),
      .o_blocking              (lsu_blocking),
      .o_issued                (lsu_issued),
      .o_stall                 (o_stall),
      .o_wait_load             (o_wait_load),
      .o_request               (o_issued_req),
      .i_vector                (mem_vector_access),
      .i_vector_store          (i_mem.vinfo.mem_store),
      .i_vector_first          (i_mem.range.first),
      .i_vector_last           (i_mem.range.last),
      .o_vector_fast           (vector_fast),
      .i_pmp_cfg               (i_pmp_cfg),
      .i_pmp_addr              (i_pmp_addr),
      .i_data_priv             (i_data_priv),
      .o_dmem_valid            (o_dmem_valid),
      .o_dmem_req              (o_dmem_req),
      .i_dmem_ready            (i_dmem_ready),
      .i_dmem_rsp_valid        (i_dmem_rsp_valid),
      .i_dmem_rsp              (i_dmem_rsp),
      .i_posted_ack            (i_posted_ack),
      .o_blocking_rsp_valid    (blocking_rsp_valid),
      .o_blocking_rsp_data     (blocking_rsp_data),
      .o_blocking_rsp_err      (blocking_rsp_err),
      .o_blocking_rsp_cancelled(blocking_rsp_cancelled),
      .o_load_we               (o_load_we),
      .o_load_rd               (o_load_rd),
      .o_load_data             (o_load_data),
      .o_load_pending          (o_load_pending),
      .o_outstanding           (o_outstanding),
      .o_store_pending         (o_store_pending),
      .o_posted_pending        (o_posted_pending)
  );

  assign o_issued = lsu_issued;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_advance || i_flush) begin
      mem_issued_r <= 1'b0;
    end else if (lsu_issued) begin
      mem_issued_r <= 1'b1;
    end
  end

  // A blocking response can come back while its instruction is still held in
  // the memory stage, behind a multi-cycle execute or an older instruction
  // that waits in write-back, so we park it for write-back. Only one blocking
  // access is ever outstanding, so the parked response always belongs to it,
  // and only its own write-back clears it.
  logic parked_valid_r;
  logic [31:0] parked_data_r;
  logic parked_err_r;
  logic parked_cancelled_r;
  logic wb_waits_blocking;

  assign wb_waits_blocking = i_wb_valid && i_wb.blocking && i_wb.bubble == BUBBLE_NONE && !i_wb.ctrl.exc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || (i_wb_fire && wb_waits_blocking)) begin
      parked_valid_r <= 1'b0;
    end else if (blocking_rsp_valid && !wb_waits_blocking) begin
      parked_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (blocking_rsp_valid && !wb_waits_blocking) begin
      parked_data_r <= blocking_rsp_data;
      parked_err_r <= blocking_rsp_err;
      parked_cancelled_r <= blocking_rsp_cancelled;
    end
  end

  assign o_rsp_valid = blocking_rsp_valid || parked_valid_r;
  assign o_rsp_data = parked_valid_r ? parked_data_r : blocking_rsp_data;
  assign o_rsp_err = parked_valid_r ? parked_err_r : blocking_rsp_err;
  assign o_rsp_cancelled = parked_valid_r ? parked_cancelled_r : blocking_rsp_cancelled;

  // A wait load that write-back is still waiting for is cut short when an
  // interrupt or a halt wants the hart
  assign o_dmem_cancel = wb_waits_blocking && !parked_valid_r && i_wb.ctrl.op == OP_LOAD &&
                         i_cancel_request;

  // The multiplier's last addition
  assign mem_final = (i_mem.ctrl.op == OP_MUL) ? i_mem.result + i_mem.operand : i_mem.result;

  // Write-back entry
  logic mem_blocking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_advance || i_flush) begin
      mem_blocking_r <= 1'b0;
    end else if (lsu_issued) begin
      mem_blocking_r <= lsu_blocking;
    end
  end

  always_comb begin
    o_wb_next.bubble = i_mem.bubble;
    o_wb_next.halt_cause = i_mem.halt_cause;
    o_wb_next.pc = i_mem.pc;
    o_wb_next.pc_next = i_mem.pc_next;
    o_wb_next.insn = i_mem.insn;
    o_wb_next.ctrl = i_mem.ctrl;
    o_wb_next.vinfo = i_mem.vinfo;
    o_wb_next.tval = i_mem.tval;
    o_wb_next.result = mem_final;
    o_wb_next.operand = i_mem.operand;
    o_wb_next.vtype = i_mem.vtype;
    o_wb_next.range = i_mem.range;
    o_wb_next.fast = i_mem.range_ok && vector_fast && (i_mem.vinfo.mem != VMEM_INDEXED);
    o_wb_next.blocking = (lsu_issued && lsu_blocking) || (mem_issued_r && mem_blocking_r);
    o_wb_next.deferred = (lsu_issued && !lsu_blocking && is_load(i_mem.ctrl.op)) ||
        (mem_issued_r && !mem_blocking_r && is_load(i_mem.ctrl.op));
    if (i_mem.range.empty && i_mem.vinfo.mem != VMEM_INDEXED) o_wb_next.fast = 1'b1;
    if (mem_access && lsu_fault) begin
      o_wb_next.ctrl.exc = 1'b1;
      o_wb_next.ctrl.cause = lsu_fault_cause;
      o_wb_next.ctrl.rd_we = 1'b0;
      o_wb_next.tval = i_mem.result;
    end
  end

`ifndef SYNTHESIS
  property p_flush_spares_issued_access;
    @(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !mem_issued_r && !lsu_issued;
  endproperty
  assert property (p_flush_spares_issued_access);

  // A parked response waits for its own instruction, which is either still
  // in the memory stage or waiting in write-back
  property p_parked_owned;
    @(posedge i_clk) disable iff (!i_rst_n) parked_valid_r |->
        wb_waits_blocking || (i_mem_valid && mem_issued_r && mem_blocking_r);
  endproperty
  assert property (p_parked_owned);

  property p_response_owned;
    @(posedge i_clk) disable iff (!i_rst_n) blocking_rsp_valid && !wb_waits_blocking |->
        i_mem_valid && mem_issued_r && mem_blocking_r && !parked_valid_r;
  endproperty
  assert property (p_response_owned);

  property p_cancel_holds;
    @(posedge i_clk) disable iff (!i_rst_n) o_dmem_cancel && !i_dmem_rsp_valid |=> i_wb.blocking || i_flush;
  endproperty
  assert property (p_cancel_holds);
`endif

endmodule
