// Memory stage: access checks, request queue and response tracking
//
// A checked access is written into a two-entry request queue at the end of
// the memory stage and counts as issued from then on. The port is driven
// straight from the queue's head register, and the port's ready only pops
// the head, so no stall depends on how the cluster arbitrates. Every issued
// access leaves a tag in a small queue, because the port answers in order.
// Local shared-memory loads and AMOs are non-blocking: their data is written
// through the second register-file port when it returns, with a scoreboard
// holding back any instruction that touches their destination. Everything
// else that returns data, and every peripheral store, blocks write-back
// until its response. Posted stores are counted until acknowledged.
module fm_core_lsu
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

    // Access in the memory stage
    input  logic             i_valid,
    input  logic             i_store,
    input  amo_e             i_amo,
    input  logic      [ 1:0] i_size,
    input  logic             i_sign,
    input  logic      [ 4:0] i_rd,
    input  logic      [31:0] i_addr,
    input  logic      [31:0] i_wdata,
    input  logic             i_issue_enable,
    output logic             o_fault,
    output logic      [ 4:0] o_fault_cause,
    output logic             o_blocking,
    output logic             o_issued,
    output logic             o_stall,
    output logic             o_wait_load,
    output dmem_req_t        o_request,

    // Range check of a vector access in the memory stage
    input  logic        i_vector,
    input  logic        i_vector_store,
    input  logic [31:0] i_vector_first,
    input  logic [31:0] i_vector_last,
    output logic        o_vector_fast,

    // Protection
    input logic [3:0][7:0] i_pmp_cfg,
    input logic [3:0][31:0] i_pmp_addr,
    input logic [1:0] i_data_priv,

    // Data port
    output logic      o_dmem_valid,
    output dmem_req_t o_dmem_req,
    input  logic      i_dmem_ready,
    input  logic      i_dmem_rsp_valid,
    input  dmem_rsp_t i_dmem_rsp,
    input  logic      i_posted_ack,

    // Blocking response for write-back
    output logic        o_blocking_rsp_valid,
    output logic [31:0] o_blocking_rsp_data,
    output logic        o_blocking_rsp_err,
    output logic        o_blocking_rsp_cancelled,

    // Non-blocking load return
    output logic        o_load_we,
    output logic [ 4:0] o_load_rd,
    output logic [31:0] o_load_data,
    output logic [31:0] o_load_pending,

    output logic o_outstanding,
    output logic o_store_pending,
    output logic o_posted_pending
);

  localparam int QUEUE_DEPTH = 4;
  localparam int PTR_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int POSTED_W = 6;

  // Address checks
  region_e region;
  logic local_tcdm;
  logic misaligned;
  logic map_fault;
  logic pmp_allowed;
  logic is_load_like;
  logic is_lr;
  logic [31:2] check_first;
  logic [31:2] check_last;

  assign region = region_of(
      i_vector ? i_vector_first : i_addr, 3'(CLUSTERS), 24'(TCDM_BYTES), 24'(L2_BYTES)
  );
  assign local_tcdm = (region == REGION_TCDM) && (i_addr[25:24] == i_cluster_id);
  assign is_lr = (i_amo == AMO_LR);
  assign is_load_like = !i_store || (i_amo != AMO_NONE);

  always_comb begin
    unique case (i_size)
      2'd0: misaligned = 1'b0;
      2'd1: misaligned = i_addr[0];
      default: misaligned = (i_addr[1:0] != 2'b00);
    endcase
  end

  always_comb begin
    map_fault = (region == REGION_NONE);
    if (region == REGION_PERIPH && i_size != 2'd2) map_fault = 1'b1;
    if (i_amo != AMO_NONE && region != REGION_TCDM) map_fault = 1'b1;
    if ((i_amo == AMO_LR || i_amo == AMO_SC) && !local_tcdm) map_fault = 1'b1;
  end

  assign check_first = i_vector ? i_vector_first[31:2] : i_addr[31:2];
  assign check_last  = i_vector ? i_vector_last[31:2] : i_addr[31:2];

  fm_core_pmp u_pmp (
      .i_cfg    (i_pmp_cfg),
      .i_addr   (i_pmp_addr),
      .i_first  (check_first),
      .i_last   (check_last),
      .i_priv   (i_data_priv),
      .i_read   (i_vector ? !i_vector_store : is_load_like),
      .i_write  (i_vector ? i_vector_store : i_store),
      .i_execute(1'b0),
      .o_allowed(pmp_allowed)
  );

  always_comb begin
    o_fault = 1'b0;
    o_fault_cause = CAUSE_LOAD_ACCESS;
    if (misaligned) begin
      o_fault = 1'b1;
      o_fault_cause = (is_lr || !i_store) ? CAUSE_LOAD_MISALIGNED : CAUSE_STORE_MISALIGNED;
    end else if (map_fault || !pmp_allowed) begin
      o_fault = 1'b1;
      o_fault_cause = (is_lr || !i_store) ? CAUSE_LOAD_ACCESS : CAUSE_STORE_ACCESS;
    end
  end

  // A vector range needs no per-element checks when it lies in the local
  // shared memory and inside one PMP region. The caller adds alignment and
  // overflow.
  logic vector_local_last;

  assign vector_local_last = (i_vector_last[31:24] == i_vector_first[31:24]) &&
                             ({8'b0, i_vector_last[23:0]} < 32'(TCDM_BYTES));
  assign o_vector_fast = (region == REGION_TCDM) && (i_vector_first[25:24] == i_cluster_id) &&
                         vector_local_last && pmp_allowed;

  // Response queue
  rsp_tag_t tags_r[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] tag_valid_r;
  logic [QUEUE_DEPTH-1:0] tag_store_r;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;
  logic [POSTED_W-1:0] posted_r;
  rsp_tag_t new_tag;
  rsp_tag_t head_tag;
  logic posted;
  logic request;
  logic port_valid_r;
  dmem_req_t port_req_r;
  logic skid_valid_r;
  dmem_req_t skid_req_r;
  logic port_pop;
  logic port_load;

  assign posted = i_store && (i_amo == AMO_NONE) && !local_tcdm && (region != REGION_PERIPH);

  always_comb begin
    new_tag.rd = i_rd;
    new_tag.size = i_size;
    new_tag.sign = i_sign;
    new_tag.offset = i_addr[1:0];
    if (local_tcdm) begin
      new_tag.kind = (i_store && i_amo == AMO_NONE) ? RSP_IGNORE : RSP_LOAD;
    end else if (posted) begin
      new_tag.kind = RSP_IGNORE;
    end else begin
      new_tag.kind = RSP_BLOCKING;
    end
  end

  assign o_blocking = (new_tag.kind == RSP_BLOCKING);
  assign o_wait_load = o_issued && !i_store && (i_addr == EVT_WAIT_ADDR);

  // Every condition of an issue is registered state or comes from the
  // memory stage itself
  assign request = i_valid && !o_fault && i_issue_enable && !skid_valid_r &&
                   (count_r != COUNT_W'(QUEUE_DEPTH)) && (posted_r != '1);
  assign o_issued = request;
  assign o_stall = i_valid && !o_fault && !request;

  // Request as driven on the port
  always_comb begin
    o_request.addr = i_addr;
    o_request.we   = i_store && (i_amo != AMO_LR);
    o_request.amo  = i_amo;
    unique case (i_size)
      2'd0: begin
        o_request.be = 4'b0001 << i_addr[1:0];
        o_request.wdata = {4{i_wdata[7:0]}};
      end
      2'd1: begin
        o_request.be = i_addr[1] ? 4'b1100 : 4'b0011;
        o_request.wdata = {2{i_wdata[15:0]}};
      end
      default: begin
        o_request.be = 4'b1111;
        o_request.wdata = i_wdata;
      end
    endcase
  end

  // Request queue: the port register and one skid entry behind it. An issue
  // always finds the skid entry free, so it is written on every issue and
  // only marked valid when the port register stays occupied.
  assign port_pop  = port_valid_r && i_dmem_ready;
  assign port_load = !port_valid_r || port_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (port_load) port_valid_r <= skid_valid_r || request;
      if (skid_valid_r) skid_valid_r <= !port_pop;
      else skid_valid_r <= request && !port_load;
    end
  end

  // Entries are not reset
  always_ff @(posedge i_clk) begin
    if (request) skid_req_r <= o_request;
    if (port_load && (skid_valid_r || request)) port_req_r <= skid_valid_r ? skid_req_r : o_request;
  end

  assign o_dmem_valid = port_valid_r;
  assign o_dmem_req   = port_req_r;

  // Response
  logic [31:0] shifted;
  logic [31:0] aligned;

  assign head_tag = tags_r[head_r];
  assign shifted  = i_dmem_rsp.rdata >> {head_tag.offset, 3'b000};

  always_comb begin
    unique case (head_tag.size)
      2'd0: aligned = {{24{head_tag.sign & shifted[7]}}, shifted[7:0]};
      2'd1: aligned = {{16{head_tag.sign & shifted[15]}}, shifted[15:0]};
      default: aligned = shifted;
    endcase
  end

  assign o_blocking_rsp_valid = i_dmem_rsp_valid && (head_tag.kind == RSP_BLOCKING);
  assign o_blocking_rsp_data = aligned;
  assign o_blocking_rsp_err = i_dmem_rsp.err;
  assign o_blocking_rsp_cancelled = i_dmem_rsp.cancelled;

  assign o_load_we = i_dmem_rsp_valid && (head_tag.kind == RSP_LOAD) && (head_tag.rd != 5'd0);
  assign o_load_rd = head_tag.rd;
  assign o_load_data = aligned;

  always_comb begin
    o_load_pending = '0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (tag_valid_r[entry] && tags_r[entry].kind == RSP_LOAD)
        o_load_pending[tags_r[entry].rd] = 1'b1;
    end
    o_load_pending[0] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      tag_valid_r <= '0;
      posted_r <= '0;
    end else begin
      if (o_issued) begin
        tail_r <= tail_r + PTR_W'(1);
        tag_valid_r[tail_r] <= 1'b1;
      end
      if (i_dmem_rsp_valid) begin
        head_r <= head_r + PTR_W'(1);
        if (!(o_issued && tail_r == head_r)) tag_valid_r[head_r] <= 1'b0;
      end
      count_r  <= count_r + COUNT_W'(o_issued) - COUNT_W'(i_dmem_rsp_valid);
      posted_r <= posted_r + POSTED_W'(o_issued && posted) - POSTED_W'(i_posted_ack);
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_issued) begin
      tags_r[tail_r] <= new_tag;
      tag_store_r[tail_r] <= i_store && (i_amo == AMO_NONE);
    end
  end

  logic store_in_queue;

  always_comb begin
    store_in_queue = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (tag_valid_r[entry] && tag_store_r[entry]) store_in_queue = 1'b1;
    end
  end

  // Queued and accepted accesses alike hold a tag
  assign o_outstanding = (count_r != '0);
  assign o_store_pending = store_in_queue || (posted_r != '0);
  assign o_posted_pending = (posted_r != '0);

`ifndef SYNTHESIS
  property p_response_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_dmem_rsp_valid |-> count_r != '0;
  endproperty
  assert property (p_response_expected);

  property p_ack_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_posted_ack |-> posted_r != '0;
  endproperty
  assert property (p_ack_expected);

  property p_skid_behind_port;
    @(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> port_valid_r;
  endproperty
  assert property (p_skid_behind_port);

  property p_issue_has_room;
    @(posedge i_clk) disable iff (!i_rst_n) o_issued |-> !skid_valid_r;
  endproperty
  assert property (p_issue_has_room);

  // Every queued request holds a tag, and a response needs an accepted one
  logic [COUNT_W-1:0] queued;

  assign queued = COUNT_W'(port_valid_r) + COUNT_W'(skid_valid_r);

  property p_queued_tagged;
    @(posedge i_clk) disable iff (!i_rst_n) queued <= count_r;
  endproperty
  assert property (p_queued_tagged);

  property p_response_after_accept;
    @(posedge i_clk) disable iff (!i_rst_n) i_dmem_rsp_valid |-> count_r > queued;
  endproperty
  assert property (p_response_after_accept);

  property p_request_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_dmem_valid && !i_dmem_ready |=> o_dmem_valid && $stable(
        o_dmem_req
    );
  endproperty
  assert property (p_request_stable);

  // Only the shared memory can answer a non-blocking access, and it never errs
  property p_local_no_error;
    @(posedge i_clk) disable iff (!i_rst_n) i_dmem_rsp_valid && head_tag.kind != RSP_BLOCKING |->
        !i_dmem_rsp.err && !i_dmem_rsp.cancelled;
  endproperty
  assert property (p_local_no_error);
`endif

endmodule
