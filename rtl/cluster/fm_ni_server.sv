// Serving side of the cluster network interface
//
// Incoming requests become word accesses on the four shared-memory ports of
// the NI, and the port is picked by address, so two requests to one word keep
// their order. Every access first takes a slot of its port's response queue,
// because the shared memory cannot be held off, and an in-order list of
// operations then gathers the port responses into response flits. While the
// cluster is in reset, queued and cut-off accesses are answered as errors.
module fm_ni_server
  import fm_pkg::*;
#(
    parameter int TCDM_BYTES = LARGE_BANKS * LARGE_BANK_WORDS * 4,
    parameter int PORT_DEPTH = 4,
    parameter int OP_DEPTH   = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cluster_rst_n,
    input logic i_test_en,

    input logic [1:0] i_x,
    input logic [1:0] i_y,

    // Request VCs. Only the payload and framing fields of a flit are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  i_word_valid,
    input  flit_t i_word_flit,
    output logic  o_word_pop,
    input  logic  i_bulk_valid,
    input  flit_t i_bulk_flit,
    output logic  o_bulk_pop,
    /* verilator lint_on UNUSEDSIGNAL */

    // Response VCs
    output logic  o_word_rsp_valid,
    output flit_t o_word_rsp_flit,
    input  logic  i_word_rsp_ready,
    output logic  o_bulk_rsp_valid,
    output flit_t o_bulk_rsp_flit,
    input  logic  i_bulk_rsp_ready,

    // Shared memory ports
    output logic      [3:0] o_tcdm_req_valid,
    output tcdm_req_t [3:0] o_tcdm_req,
    input  logic      [3:0] i_tcdm_req_ready,
    input  logic      [3:0] i_tcdm_rsp_valid,
    input  tcdm_rsp_t [3:0] i_tcdm_rsp,

    output logic o_wake_request,
    output logic o_busy
);

  localparam int CREDIT_W = $clog2(PORT_DEPTH + 1);
  localparam int OP_COUNT_W = $clog2(OP_DEPTH + 1);
  localparam int TCDM_BEATS = TCDM_BYTES / BEAT_BYTES;

  typedef enum logic [2:0] {
    OP_HEAD,
    OP_READ_BEAT,
    OP_WRITE_BEAT,
    OP_WORD,
    OP_WORD_ERROR
  } op_kind_e;

  typedef struct packed {
    op_kind_e    kind;
    logic [3:0]  ports;
    logic        error;
    logic        last;
    logic        returns_data;
    logic        bulk;
    node_t       reply_to;
    requester_e  requester;
    logic [1:0]  unit;
    logic        epoch;
    logic [7:0]  tag;
    logic [3:0]  beats_m1;
    logic [31:0] addr;
  } op_t;

  typedef enum logic [1:0] {
    FRONT_IDLE,
    FRONT_READ,
    FRONT_WRITE
  } front_state_e;

  logic running;
  assign running = i_cluster_rst_n;

  // Port queues and their response slots
  logic [3:0] port_push;
  logic [3:0] port_room;
  logic [3:0] answer_room;
  tcdm_req_t [3:0] port_push_req;
  logic [3:0] port_valid;
  tcdm_req_t [3:0] port_req;
  logic [3:0] port_pop;
  logic [3:0][CREDIT_W-1:0] port_credit_r;
  logic [3:0] port_release;

  logic [3:0] pipe1_valid_r;
  logic [3:0] pipe1_cut_r;
  logic [3:0] pipe2_valid_r;
  logic [3:0] pipe2_cut_r;

  logic [3:0] answer_push;
  tcdm_rsp_t [3:0] answer;
  logic [3:0] answer_valid;
  tcdm_rsp_t [3:0] answer_head;

  for (genvar p = 0; p < 4; p++) begin : g_port
    fm_gated_fifo #(
        .T    (tcdm_req_t),
        .DEPTH(PORT_DEPTH)
    ) u_request_queue (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_test_en(i_test_en),
        .i_valid  (port_push[p]),
        .o_ready  (port_room[p]),
        .i_data   (port_push_req[p]),
        .o_valid  (port_valid[p]),
        .i_ready  (port_pop[p]),
        .o_data   (port_req[p]),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_count  ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    // In reset the queue drains into the pipe as cut-off accesses
    assign o_tcdm_req_valid[p] = port_valid[p] && running;
    assign o_tcdm_req[p] = port_req[p];
    assign port_pop[p] = port_valid[p] && (i_tcdm_req_ready[p] || !running);

    // Responses come two cycles after the grant. An access that saw the
    // cluster reset on its way is answered as an error, whatever comes back.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pipe1_valid_r[p] <= 1'b0;
        pipe2_valid_r[p] <= 1'b0;
        pipe1_cut_r[p]   <= 1'b0;
        pipe2_cut_r[p]   <= 1'b0;
      end else begin
        pipe1_valid_r[p] <= port_pop[p];
        pipe1_cut_r[p]   <= !running;
        pipe2_valid_r[p] <= pipe1_valid_r[p];
        pipe2_cut_r[p]   <= pipe1_cut_r[p] || !running;
      end
    end

    assign answer_push[p] = pipe2_valid_r[p];
    assign answer[p] = (pipe2_cut_r[p] || !running) ? '{rdata: '0, err: 1'b1} : i_tcdm_rsp[p];

    fm_gated_fifo #(
        .T    (tcdm_rsp_t),
        .DEPTH(PORT_DEPTH)
    ) u_answer_queue (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_test_en(i_test_en),
        .i_valid  (answer_push[p]),
        .o_ready  (answer_room[p]),
        .i_data   (answer[p]),
        .o_valid  (answer_valid[p]),
        .i_ready  (port_release[p]),
        .o_data   (answer_head[p]),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_count  ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        port_credit_r[p] <= CREDIT_W'(PORT_DEPTH);
      end else begin
        port_credit_r[p] <= port_credit_r[p] - CREDIT_W'(port_push[p]) + CREDIT_W'(port_release[p]);
      end
    end
  end

  // Operation list
  logic op_push;
  op_t op_in;
  logic op_valid;
  op_t op;
  logic op_pop;
  logic op_queue_room;
  logic [OP_COUNT_W-1:0] op_count;

  fm_gated_fifo #(
      .T    (op_t),
      .DEPTH(OP_DEPTH)
  ) u_operations (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_valid  (op_push),
      .o_ready  (op_queue_room),
      .i_data   (op_in),
      .o_valid  (op_valid),
      .i_ready  (op_pop),
      .o_data   (op),
      .o_count  (op_count)
  );

  // Front end
  front_state_e front_state_r;
  front_state_e front_state_nxt;
  op_t packet_r;
  op_t packet_nxt;
  logic [3:0] beat_r;
  logic [3:0] beat_nxt;
  logic [3:0] first_mask_r;
  logic [3:0] last_mask_r;
  logic [3:0] first_mask_nxt;
  logic [3:0] last_mask_nxt;
  logic prefer_bulk_r;

  head_flit_t word_head;
  head_flit_t bulk_head;
  logic word_error;
  logic bulk_error;
  logic op_room;
  logic [3:0] beat_mask;
  logic take_word;
  logic take_bulk;

  assign word_head = head_flit_t'(i_word_flit.data);
  assign bulk_head = head_flit_t'(i_bulk_flit.data);
  assign op_room   = (op_count != OP_COUNT_W'(OP_DEPTH));

  function automatic logic has_credit(logic [3:0] ports, logic [3:0][CREDIT_W-1:0] credit);
    logic ok;
    ok = 1'b1;
    for (int p = 0; p < 4; p++) begin
      if (ports[p] && credit[p] == '0) ok = 1'b0;
    end
    return ok;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic op_t reply_of(head_flit_t head);
    op_t reply;
    reply = '0;
    reply.reply_to = head.src;
    reply.requester = head.requester;
    reply.unit = head.unit;
    reply.epoch = head.epoch;
    reply.tag = head.tag;
    reply.beats_m1 = head.beats_m1;
    reply.addr = head.addr;
    return reply;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Remote LR and SC are not supported, and bursts carry no AMO
  always_comb begin
    word_error = (word_head.addr[23:2] >= 22'(TCDM_BYTES / 4)) ||
        !(word_head.msg inside {MSG_READ, MSG_WRITE, MSG_AMO}) ||
        (word_head.msg == MSG_AMO && word_head.amo inside {AMO_NONE, AMO_LR, AMO_SC});
    bulk_error = ({1'b0, bulk_head.addr[23:4]} + 21'(bulk_head.beats_m1) >= 21'(TCDM_BEATS)) ||
        ({1'b0, bulk_head.addr[11:4]} + 9'(bulk_head.beats_m1) > 9'd255) ||
        !(bulk_head.msg inside {MSG_READ, MSG_WRITE});
  end

  always_comb begin
    beat_mask = 4'hF;
    if (beat_r == 4'd0) beat_mask &= first_mask_r;
    if (beat_r == packet_r.beats_m1) beat_mask &= last_mask_r;
  end

  always_comb begin
    front_state_nxt = front_state_r;
    packet_nxt = packet_r;
    beat_nxt = beat_r;
    first_mask_nxt = first_mask_r;
    last_mask_nxt = last_mask_r;
    port_push = '0;
    port_push_req = '0;
    op_push = 1'b0;
    op_in = '0;
    o_word_pop = 1'b0;
    o_bulk_pop = 1'b0;
    take_word = 1'b0;
    take_bulk = 1'b0;

    if (front_state_r == FRONT_READ) begin
      // One beat of a burst read: all four ports
      op_in = packet_r;
      op_in.kind = OP_READ_BEAT;
      op_in.ports = packet_r.error ? 4'b0000 : 4'b1111;
      op_in.last = (beat_r == packet_r.beats_m1);
      if (op_room && has_credit(op_in.ports, port_credit_r)) begin
        op_push   = 1'b1;
        port_push = op_in.ports;
        for (int p = 0; p < 4; p++) begin
          port_push_req[p].addr = {
            packet_r.addr[31:12], packet_r.addr[11:4] + 8'(beat_r), 2'(p), 2'b00
          };
          port_push_req[p].be = 4'hF;
          port_push_req[p].amo = AMO_NONE;
        end
        beat_nxt = beat_r + 4'd1;
        if (op_in.last) front_state_nxt = FRONT_IDLE;
      end
    end else begin
      take_bulk = (front_state_r == FRONT_WRITE) ? i_bulk_valid :
          (i_bulk_valid && (prefer_bulk_r || !i_word_valid));
      take_word = i_word_valid && !take_bulk;
    end

    if (take_bulk && front_state_r == FRONT_WRITE) begin
      // One data flit of a burst write. A poisoned flit writes nothing.
      op_in = packet_r;
      op_in.kind = OP_WRITE_BEAT;
      op_in.ports = (packet_r.error || i_bulk_flit.poison) ? 4'b0000 : beat_mask;
      op_in.error = packet_r.error || i_bulk_flit.poison;
      op_in.last = i_bulk_flit.tail;
      if (op_room && has_credit(op_in.ports, port_credit_r)) begin
        op_push = 1'b1;
        o_bulk_pop = 1'b1;
        port_push = op_in.ports;
        for (int p = 0; p < 4; p++) begin
          port_push_req[p].addr = {
            packet_r.addr[31:12], packet_r.addr[11:4] + 8'(beat_r), 2'(p), 2'b00
          };
          port_push_req[p].we = 1'b1;
          port_push_req[p].be = 4'hF;
          port_push_req[p].wdata = i_bulk_flit.data[32*p+:32];
          port_push_req[p].amo = AMO_NONE;
        end
        beat_nxt = beat_r + 4'd1;
        if (i_bulk_flit.tail) front_state_nxt = FRONT_IDLE;
      end
    end else if (take_bulk) begin
      // Head of a burst. A read answers with its head before the beats, and
      // a bad read gets poisoned beats like any other read. A bad write still
      // has its data flits to swallow before its error response.
      packet_nxt = reply_of(bulk_head);
      packet_nxt.error = bulk_error;
      packet_nxt.bulk = 1'b1;
      beat_nxt = '0;
      first_mask_nxt = bulk_head.first_mask;
      last_mask_nxt = bulk_head.last_mask;
      op_in = packet_nxt;
      if (bulk_head.msg == MSG_READ) begin
        op_in.kind = OP_HEAD;
        if (op_room) begin
          op_push = 1'b1;
          o_bulk_pop = 1'b1;
          front_state_nxt = FRONT_READ;
        end
      end else if (!i_bulk_flit.tail) begin
        o_bulk_pop = 1'b1;
        front_state_nxt = FRONT_WRITE;
      end else begin
        op_in.kind = OP_WORD_ERROR;
        if (op_room) begin
          op_push = 1'b1;
          o_bulk_pop = 1'b1;
        end
      end
    end else if (take_word) begin
      // Single-word access on the port its address selects
      op_in = reply_of(word_head);
      op_in.kind = word_error ? OP_WORD_ERROR : OP_WORD;
      op_in.ports = word_error ? 4'b0000 : (4'b0001 << word_head.addr[3:2]);
      op_in.returns_data = (word_head.msg != MSG_WRITE);
      if (op_room && has_credit(op_in.ports, port_credit_r)) begin
        op_push = 1'b1;
        o_word_pop = 1'b1;
        port_push = op_in.ports;
        for (int p = 0; p < 4; p++) begin
          port_push_req[p].addr = word_head.addr;
          port_push_req[p].we = (word_head.msg == MSG_WRITE);
          port_push_req[p].be = word_head.first_mask;
          port_push_req[p].wdata = word_head.data;
          port_push_req[p].amo = (word_head.msg == MSG_AMO) ? word_head.amo : AMO_NONE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_state_r <= FRONT_IDLE;
      prefer_bulk_r <= 1'b0;
    end else begin
      front_state_r <= front_state_nxt;
      if (o_word_pop) prefer_bulk_r <= 1'b1;
      else if (o_bulk_pop) prefer_bulk_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    packet_r <= packet_nxt;
    beat_r <= beat_nxt;
    first_mask_r <= first_mask_nxt;
    last_mask_r <= last_mask_nxt;
  end

  // Response assembly
  logic ports_ready;
  logic port_error;
  logic write_error_r;
  logic needs_flit;
  logic to_bulk;
  logic out_ready;
  flit_t out_flit;
  head_flit_t out_head;

  always_comb begin
    ports_ready = 1'b1;
    port_error  = 1'b0;
    for (int p = 0; p < 4; p++) begin
      if (op.ports[p]) begin
        ports_ready &= answer_valid[p];
        port_error |= answer_head[p].err;
      end
    end
  end

  always_comb begin
    out_head = '0;
    out_head.dst = op.reply_to;
    out_head.src = '{x: i_x, y: i_y, ep: EP_CLUSTER};
    out_head.requester = op.requester;
    out_head.unit = op.unit;
    out_head.epoch = op.epoch;
    out_head.tag = op.tag;
    out_head.beats_m1 = op.beats_m1;
    out_head.addr = op.addr;
    out_flit = '0;
    out_flit.head = 1'b1;
    out_flit.tail = 1'b1;
    needs_flit = 1'b1;
    to_bulk = 1'b1;
    case (op.kind)
      OP_HEAD: begin
        out_head.msg  = MSG_READ_RSP;
        out_flit.tail = 1'b0;
      end
      OP_READ_BEAT: begin
        out_flit.head = 1'b0;
        out_flit.tail = op.last;
      end
      OP_WRITE_BEAT: begin
        needs_flit   = op.last;
        out_head.msg = (write_error_r || op.error || port_error) ? MSG_ERROR_RSP : MSG_WRITE_RSP;
      end
      OP_WORD: begin
        to_bulk = 1'b0;
        if (port_error) out_head.msg = MSG_ERROR_RSP;
        else out_head.msg = op.returns_data ? MSG_READ_RSP : MSG_WRITE_RSP;
        for (int p = 0; p < 4; p++) begin
          if (op.ports[p]) out_head.data = answer_head[p].rdata;
        end
      end
      default: begin
        to_bulk = op.bulk;
        out_head.msg = MSG_ERROR_RSP;
      end
    endcase
    if (op.kind == OP_READ_BEAT) begin
      out_flit.poison = op.error || port_error;
      for (int p = 0; p < 4; p++) out_flit.data[32*p+:32] = answer_head[p].rdata;
    end else begin
      out_flit.data = FLIT_W'(out_head);
    end
  end

  assign o_bulk_rsp_valid = op_valid && ports_ready && needs_flit && to_bulk;
  assign o_word_rsp_valid = op_valid && ports_ready && needs_flit && !to_bulk;
  assign o_bulk_rsp_flit = out_flit;
  assign o_word_rsp_flit = out_flit;
  assign out_ready = !needs_flit || (to_bulk ? i_bulk_rsp_ready : i_word_rsp_ready);
  assign op_pop = op_valid && ports_ready && out_ready;
  assign port_release = op_pop ? op.ports : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_error_r <= 1'b0;
    end else if (op_pop && op.kind == OP_WRITE_BEAT) begin
      write_error_r <= !op.last && (write_error_r || op.error || port_error);
    end
  end

  assign o_wake_request = !running && (i_word_valid || i_bulk_valid);
  assign o_busy = (front_state_r != FRONT_IDLE) || op_valid || (port_valid != '0) ||
      (pipe1_valid_r != '0) || (pipe2_valid_r != '0) || (answer_valid != '0) ||
      i_word_valid || i_bulk_valid;

`ifndef SYNTHESIS
  for (genvar p = 0; p < 4; p++) begin : g_assert
    a_credit_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_credit_r[p] <= CREDIT_W'(PORT_DEPTH));

    a_push_has_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_push[p] |-> port_credit_r[p] != '0);

    // The shared memory answers exactly the accesses that are not cut off
    a_response_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_cluster_rst_n)
        i_tcdm_rsp_valid[p] |-> pipe2_valid_r[p]);

    a_response_arrives :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_cluster_rst_n)
        pipe2_valid_r[p] && !pipe2_cut_r[p] |-> i_tcdm_rsp_valid[p]);

    // Credits keep both queues of a port from overflowing
    a_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (port_push[p] |-> port_room[p]) and (answer_push[p] |-> answer_room[p]));

    a_release_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) port_release[p] |-> answer_valid[p]);
  end

  a_one_response_vc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_bulk_rsp_valid && o_word_rsp_valid));

  a_op_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_push |-> op_room && op_queue_room);
`endif

endmodule
