// Lane port queues of the vector load-store unit
//
// Every lane has a four-entry queue in front of its shared-memory port, and
// the queues issue independently, so a bank conflict on one lane does not
// stop the others. Remote elements leave through one network port, one per
// cycle in round-robin order over the lanes. Serialized stores add order
// rules so that nothing after a faulting remote element reaches memory.
// Entries of two memory instructions can share the queues, so each entry
// carries its own direction and instruction slot.
module fm_vlsu_port
  import fm_pkg::*;
  import fm_vector_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_core_id,

    // The oldest instruction in the unit, the only one when it is serialized
    input logic i_store,
    input logic i_serial,
    input logic i_ordered,

    input  logic       [LANES-1:0] i_push,
    input  lsu_entry_t [LANES-1:0] i_entry,
    output logic       [LANES-1:0] o_queue_ready,
    output logic                   o_queues_empty,
    input  logic                   i_abort,
    input  logic                   i_error_pending,

    output logic      [LANES-1:0] o_tcdm_req_valid,
    output tcdm_req_t [LANES-1:0] o_tcdm_req,
    input  logic      [LANES-1:0] i_tcdm_req_ready,
    input  logic      [LANES-1:0] i_tcdm_rsp_valid,

    output logic         o_ni_req_valid,
    output ni_word_req_t o_ni_req,
    input  logic         i_ni_req_ready,
    input  logic         i_ni_rsp_valid,

    // Shared-memory responses and the rows they belong to
    output logic [LANES-1:0]                o_rsp_valid,
    output logic [LANES-1:0][LSU_ROW_W-1:0] o_rsp_row,
    output logic                            o_drained,

    output store_trace_t [LANES-1:0] o_trace_vstore
);

  localparam int QUEUE_DEPTH = 4;

  logic [LANES-1:0] queue_valid;
  lsu_entry_t [LANES-1:0] queue_head;
  logic [LANES-1:0] queue_pop;
  logic [LANES-1:0][$clog2(QUEUE_DEPTH+1)-1:0] unused_count;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_queue
    fm_fifo #(
        .T    (lsu_entry_t),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n && !i_abort),
        .i_valid(i_push[lane] && !i_abort),
        .o_ready(o_queue_ready[lane]),
        .i_data (i_entry[lane]),
        .o_valid(queue_valid[lane]),
        .i_ready(queue_pop[lane]),
        .o_data (queue_head[lane]),
        .o_count(unused_count[lane])
    );
  end

  // Issue rules for serialized stores: elements in order where asked, and
  // nothing after a remote element until its response is back
  logic serial_store;
  logic [8:0] oldest_remote;
  logic [8:0] oldest_head;
  logic [LANES-1:0] allowed;
  logic [$clog2(LSU_ROWS*LANES+1)-1:0] ni_outstanding_r;

  assign serial_store = i_serial && i_store;

  always_comb begin
    oldest_remote = 9'h100;
    oldest_head   = 9'h100;
    if (ni_outstanding_r != '0) oldest_remote = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (queue_valid[lane]) begin
        if (9'(queue_head[lane].element) < oldest_head) oldest_head = 9'(queue_head[lane].element);
        if (queue_head[lane].remote && 9'(queue_head[lane].element) < oldest_remote) begin
          oldest_remote = 9'(queue_head[lane].element);
        end
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      logic head_oldest;
      head_oldest   = (9'(queue_head[lane].element) == oldest_head);
      allowed[lane] = queue_valid[lane];
      if (serial_store) begin
        allowed[lane] &= !i_error_pending;
        if (queue_head[lane].remote) begin
          allowed[lane] &= head_oldest && (ni_outstanding_r == '0);
        end else begin
          allowed[lane] &= (9'(queue_head[lane].element) < oldest_remote);
          if (i_ordered) allowed[lane] &= head_oldest;
        end
      end
    end
  end

  // Shared-memory requests
  logic [LANES-1:0] tcdm_sent;
  logic [LANES-1:0] inflight_1_r;
  logic [LANES-1:0] inflight_2_r;
  logic [LANES-1:0][LSU_ROW_W-1:0] inflight_row_1_r;
  logic [LANES-1:0][LSU_ROW_W-1:0] inflight_row_2_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_tcdm_req_valid[lane] = i_rst_n && allowed[lane] && !queue_head[lane].remote;
      o_tcdm_req[lane].addr = {queue_head[lane].addr[31:2], 2'b00};
      o_tcdm_req[lane].we = queue_head[lane].store;
      o_tcdm_req[lane].be = queue_head[lane].be;
      o_tcdm_req[lane].wdata = queue_head[lane].wdata;
      o_tcdm_req[lane].amo = AMO_NONE;
      o_tcdm_req[lane].hart = i_core_id;
      tcdm_sent[lane] = o_tcdm_req_valid[lane] && i_tcdm_req_ready[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_1_r <= '0;
      inflight_2_r <= '0;
    end else begin
      inflight_1_r <= tcdm_sent;
      inflight_2_r <= inflight_1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (tcdm_sent[lane]) inflight_row_1_r[lane] <= queue_head[lane].row;
      if (inflight_1_r[lane]) inflight_row_2_r[lane] <= inflight_row_1_r[lane];
    end
  end

  assign o_rsp_valid = inflight_2_r & i_tcdm_rsp_valid;
  assign o_rsp_row   = inflight_row_2_r;

  // Remote elements, one request per cycle over the network interface
  logic [LANES-1:0] ni_request;
  logic [LANES-1:0] ni_grant;
  logic [$clog2(LANES)-1:0] ni_lane;
  logic ni_sent;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      ni_request[lane] = allowed[lane] && queue_head[lane].remote;
    end
  end

  fm_rr_arbiter #(
      .N(LANES)
  ) u_ni_arbiter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ni_request),
      .i_advance  (ni_sent),
      .o_gnt      (ni_grant),
      .o_gnt_index(ni_lane)
  );

  always_comb begin
    o_ni_req_valid = i_rst_n && (ni_request != '0);
    o_ni_req.addr = {queue_head[ni_lane].addr[31:2], 2'b00};
    o_ni_req.we = queue_head[ni_lane].store;
    o_ni_req.be = queue_head[ni_lane].be;
    o_ni_req.wdata = queue_head[ni_lane].wdata;
    o_ni_req.amo = AMO_NONE;
    o_ni_req.tag = queue_head[ni_lane].element;
    ni_sent = o_ni_req_valid && i_ni_req_ready;
    for (int lane = 0; lane < LANES; lane++) begin
      queue_pop[lane] = tcdm_sent[lane] || (ni_sent && ni_grant[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ni_outstanding_r <= '0;
    end else begin
      ni_outstanding_r <= ni_outstanding_r + ($bits(ni_outstanding_r))'(ni_sent) -
          ($bits(ni_outstanding_r))'(i_ni_rsp_valid);
    end
  end

  assign o_queues_empty = (queue_valid == '0);
  assign o_drained = (inflight_1_r == '0) && (inflight_2_r == '0) && (ni_outstanding_r == '0);

  // Store trace, one record per accepted lane request
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_trace_vstore[lane].valid = queue_head[lane].store && queue_pop[lane];
      o_trace_vstore[lane].addr = {queue_head[lane].addr[31:2], 2'b00};
      o_trace_vstore[lane].be = queue_head[lane].be;
      o_trace_vstore[lane].data = queue_head[lane].wdata;
    end
  end

  logic unused_queue_count;
  assign unused_queue_count = ^unused_count;

`ifndef SYNTHESIS
  // Responses come only for requests that were sent
  for (genvar lane = 0; lane < LANES; lane++) begin : g_port_checks
    property p_tcdm_response_expected;
      @(posedge i_clk) disable iff (!i_rst_n) i_tcdm_rsp_valid[lane] |-> inflight_2_r[lane];
    endproperty
    assert property (p_tcdm_response_expected);

    property p_tcdm_response_arrives;
      @(posedge i_clk) disable iff (!i_rst_n) inflight_2_r[lane] |-> i_tcdm_rsp_valid[lane];
    endproperty
    assert property (p_tcdm_response_arrives);

    property p_tcdm_request_stable;
      @(posedge i_clk) disable iff (!i_rst_n)
          o_tcdm_req_valid[lane] && !i_tcdm_req_ready[lane] && !i_abort |=>
          o_tcdm_req_valid[lane] && $stable(
          o_tcdm_req[lane]
      );
    endproperty
    assert property (p_tcdm_request_stable);

    property p_push_room;
      @(posedge i_clk) disable iff (!i_rst_n) i_push[lane] && !i_abort |-> o_queue_ready[lane];
    endproperty
    assert property (p_push_room);
  end

  // Copies of the queue entries, so that we can check every request against
  // all words that older stores still hold in any queue
  logic [LANES-1:0][QUEUE_DEPTH-1:0] shadow_valid_r;
  lsu_entry_t [LANES-1:0][QUEUE_DEPTH-1:0] shadow_entry_r;
  logic [LANES-1:0] younger_over_store;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      shadow_valid_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [QUEUE_DEPTH-1:0] valid;
        lsu_entry_t [QUEUE_DEPTH-1:0] entry;
        logic placed;
        valid = shadow_valid_r[lane];
        entry = shadow_entry_r[lane];
        if (queue_pop[lane]) begin
          valid = {1'b0, valid[QUEUE_DEPTH-1:1]};
          for (int position = 0; position < QUEUE_DEPTH - 1; position++) begin
            entry[position] = entry[position+1];
          end
        end
        if (i_push[lane] && o_queue_ready[lane]) begin
          placed = 1'b0;
          for (int position = 0; position < QUEUE_DEPTH; position++) begin
            if (!valid[position] && !placed) begin
              valid[position] = 1'b1;
              entry[position] = i_entry[lane];
              placed = 1'b1;
            end
          end
        end
        shadow_valid_r[lane] <= valid;
        shadow_entry_r[lane] <= entry;
      end
    end
  end

  always_comb begin
    younger_over_store = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int other = 0; other < LANES; other++) begin
        for (int position = 0; position < QUEUE_DEPTH; position++) begin
          if (tcdm_sent[lane] && shadow_valid_r[other][position] &&
              (shadow_entry_r[other][position].slot != queue_head[lane].slot) &&
              (shadow_entry_r[other][position].store || queue_head[lane].store) &&
              (shadow_entry_r[other][position].addr[31:2] == queue_head[lane].addr[31:2])) begin
            younger_over_store[lane] = 1'b1;
          end
        end
      end
    end
  end

  // The shadow follows the queue heads exactly
  for (genvar lane = 0; lane < LANES; lane++) begin : g_shadow_checks
    property p_shadow_head;
      @(posedge i_clk) disable iff (!i_rst_n)
          queue_valid[lane] == shadow_valid_r[lane][0] &&
          (!queue_valid[lane] || queue_head[lane] == shadow_entry_r[lane][0]);
    endproperty
    assert property (p_shadow_head);
  end

  // A request never meets an entry of the other instruction on the same word
  // unless both are loads. The other instruction's entry in the queues is
  // older, since the younger one waits until every entry of an older
  // overlapping one has been granted.
  property p_no_request_over_older_store;
    @(posedge i_clk) disable iff (!i_rst_n) younger_over_store == '0;
  endproperty
  assert property (p_no_request_over_older_store);

  property p_ni_response_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_ni_rsp_valid |-> ni_outstanding_r != '0;
  endproperty
  assert property (p_ni_response_expected);

  // A serialized store never has a later element in flight behind a remote one
  property p_serial_store_order;
    @(posedge i_clk) disable iff (!i_rst_n) serial_store && ni_sent |-> ni_outstanding_r == '0;
  endproperty
  assert property (p_serial_store_order);
`endif

endmodule
