// AXI4 bridge of the memory tile
//
// Each admitted read or write takes a free AXI ID of its own, so the DRAM
// controller may finish them in any order. Read data lands in a reorder buffer
// with one 16-beat slot per read ID and leaves in request order once the whole
// burst is in. Write responses leave as their B responses arrive, because
// requesters match them by tag and a failed write must not wait behind an
// earlier one that is still outstanding. Because AXI orders
// nothing across IDs, an access that overlaps an outstanding write, or a write
// that overlaps an outstanding read, waits until that response has arrived.
module fm_axi_bridge
  import fm_pkg::*;
#(
    parameter int IDS = 16,
    parameter int OUT_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_req_valid,
    input  head_flit_t i_req_head,
    input  logic       i_req_bulk,
    output logic       o_req_ready,

    // Data flits: only the payload and poison bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  i_wdata_valid,
    input  flit_t i_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  o_wdata_ready,

    // Response flits by source and VC class
    output logic  o_read_bulk_valid,
    output logic  o_read_word_valid,
    output flit_t o_read_flit,
    input  logic  i_read_ready,
    output logic  o_write_bulk_valid,
    output logic  o_write_word_valid,
    output flit_t o_write_flit,
    input  logic  i_write_ready,

    // AXI4 manager
    output logic [  3:0] o_axi_awid,
    output logic [ 31:0] o_axi_awaddr,
    output logic [  7:0] o_axi_awlen,
    output logic [  2:0] o_axi_awsize,
    output logic [  1:0] o_axi_awburst,
    output logic         o_axi_awlock,
    output logic [  3:0] o_axi_awcache,
    output logic [  2:0] o_axi_awprot,
    output logic [  3:0] o_axi_awqos,
    output logic         o_axi_awvalid,
    input  logic         i_axi_awready,
    output logic [127:0] o_axi_wdata,
    output logic [ 15:0] o_axi_wstrb,
    output logic         o_axi_wlast,
    output logic         o_axi_wvalid,
    input  logic         i_axi_wready,
    input  logic [  3:0] i_axi_bid,
    // SLVERR and DECERR both have bit 1 set, which is all we look at
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  1:0] i_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         i_axi_bvalid,
    output logic         o_axi_bready,
    output logic [  3:0] o_axi_arid,
    output logic [ 31:0] o_axi_araddr,
    output logic [  7:0] o_axi_arlen,
    output logic [  2:0] o_axi_arsize,
    output logic [  1:0] o_axi_arburst,
    output logic         o_axi_arlock,
    output logic [  3:0] o_axi_arcache,
    output logic [  2:0] o_axi_arprot,
    output logic [  3:0] o_axi_arqos,
    output logic         o_axi_arvalid,
    input  logic         i_axi_arready,
    input  logic [  3:0] i_axi_rid,
    input  logic [127:0] i_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  1:0] i_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         i_axi_rlast,
    input  logic         i_axi_rvalid,
    output logic         o_axi_rready,

    output logic o_busy
);

  localparam int ID_W = $clog2(IDS);
  localparam int BEAT_W = $clog2(MAX_BURST_BEATS);
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [2:0] SIZE_BEAT = 3'd4;
  localparam logic [2:0] SIZE_WORD = 3'd2;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // What a response needs from its request
  typedef struct packed {
    node_t       to;
    requester_e  requester;
    logic [1:0]  unit;
    logic        epoch;
    logic [7:0]  tag;
    logic [3:0]  beats_m1;
    logic [31:0] addr;
    logic        bulk;
  } reply_t;

  // Word range of an access inside its 4 KiB page
  typedef struct packed {
    logic        valid;
    logic [19:0] page;
    logic [9:0]  first;
    logic [9:0]  last;
  } range_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic reply_t reply_of(head_flit_t head, logic bulk);
    reply_t reply;
    reply.to = head.src;
    reply.requester = head.requester;
    reply.unit = head.unit;
    reply.epoch = head.epoch;
    reply.tag = head.tag;
    reply.beats_m1 = head.beats_m1;
    reply.addr = head.addr;
    reply.bulk = bulk;
    return reply;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic head_flit_t response_to(reply_t reply, msg_e msg);
    head_flit_t response;
    response = '0;
    response.dst = reply.to;
    response.src = '{x: 2'd0, y: 2'd0, ep: EP_MEMTILE};
    response.requester = reply.requester;
    response.unit = reply.unit;
    response.epoch = reply.epoch;
    response.tag = reply.tag;
    response.msg = msg;
    response.beats_m1 = reply.beats_m1;
    response.addr = reply.addr;
    return response;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic overlaps(range_t a, range_t b);
    return a.valid && b.valid && a.page == b.page && a.first <= b.last && b.first <= a.last;
  endfunction

  function automatic logic [ID_W-1:0] lowest(logic [IDS-1:0] set);
    logic [ID_W-1:0] index;
    index = '0;
    for (int i = IDS - 1; i >= 0; i--) begin
      if (set[i]) index = ID_W'(i);
    end
    return index;
  endfunction

  // Request decode
  range_t req_range;
  logic req_read;
  logic req_write;
  logic read_blocked;
  logic write_blocked;

  range_t [IDS-1:0] read_range_r;
  range_t [IDS-1:0] write_range_r;
  logic [IDS-1:0] read_free_r;
  logic [IDS-1:0] write_free_r;
  reply_t read_reply_r[IDS];
  reply_t write_reply_r[IDS];

  always_comb begin
    req_range.valid = 1'b1;
    req_range.page  = i_req_head.addr[31:12];
    if (i_req_bulk) begin
      req_range.first = {i_req_head.addr[11:4], 2'b00};
      req_range.last  = {i_req_head.addr[11:4] + 8'(i_req_head.beats_m1), 2'b11};
    end else begin
      req_range.first = i_req_head.addr[11:2];
      req_range.last  = i_req_head.addr[11:2];
    end
    req_read = i_req_valid && (i_req_head.msg == MSG_READ);
    req_write = i_req_valid && (i_req_head.msg == MSG_WRITE);
    read_blocked = 1'b0;
    write_blocked = 1'b0;
    for (int i = 0; i < IDS; i++) begin
      read_blocked |= overlaps(write_range_r[i], req_range);
      write_blocked |= overlaps(
          write_range_r[i], req_range
      ) || overlaps(
          read_range_r[i], req_range
      );
    end
  end

  // Read address
  logic arvalid_r;
  logic read_admit;
  logic [ID_W-1:0] read_id;

  assign read_id = lowest(read_free_r);
  assign read_admit = req_read && !read_blocked && (read_free_r != '0) &&
      (!arvalid_r || i_axi_arready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
    end else if (read_admit) begin
      arvalid_r <= 1'b1;
    end else if (i_axi_arready) begin
      arvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_admit) begin
      o_axi_arid <= read_id;
      o_axi_araddr <= i_req_bulk ? {i_req_head.addr[31:4], 4'd0} : {i_req_head.addr[31:2], 2'd0};
      o_axi_arlen <= i_req_bulk ? 8'(i_req_head.beats_m1) : 8'd0;
      o_axi_arsize <= i_req_bulk ? SIZE_BEAT : SIZE_WORD;
      read_reply_r[read_id] <= reply_of(i_req_head, i_req_bulk);
    end
  end

  assign o_axi_arvalid = arvalid_r;
  assign o_axi_arburst = BURST_INCR;
  assign o_axi_arlock  = 1'b0;
  assign o_axi_arcache = 4'b0011;
  assign o_axi_arprot  = 3'b000;
  assign o_axi_arqos   = 4'd0;

  // Write address and data
  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_BURST,
    WRITE_WORD
  } write_state_e;

  write_state_e write_state_r;
  logic awvalid_r;
  logic write_admit;
  logic [ID_W-1:0] write_id;
  logic [4:0] beats_left_r;
  logic [3:0] beat_r;
  logic [3:0] first_mask_r;
  logic [3:0] last_mask_r;
  logic [3:0] beats_m1_r;
  logic [31:0] word_data_r;
  logic [3:0] word_be_r;
  logic [1:0] word_lane_r;
  logic [3:0] beat_mask;

  assign write_id = lowest(write_free_r);
  assign write_admit = req_write && !write_blocked && (write_free_r != '0) &&
      (write_state_r == WRITE_IDLE) && (!awvalid_r || i_axi_awready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
      write_state_r <= WRITE_IDLE;
    end else begin
      if (write_admit) awvalid_r <= 1'b1;
      else if (i_axi_awready) awvalid_r <= 1'b0;
      if (write_admit) begin
        write_state_r <= i_req_bulk ? WRITE_BURST : WRITE_WORD;
      end else if (o_axi_wvalid && i_axi_wready && o_axi_wlast) begin
        write_state_r <= WRITE_IDLE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_admit) begin
      o_axi_awid <= write_id;
      o_axi_awaddr <= i_req_bulk ? {i_req_head.addr[31:4], 4'd0} : {i_req_head.addr[31:2], 2'd0};
      o_axi_awlen <= i_req_bulk ? 8'(i_req_head.beats_m1) : 8'd0;
      o_axi_awsize <= i_req_bulk ? SIZE_BEAT : SIZE_WORD;
      write_reply_r[write_id] <= reply_of(i_req_head, i_req_bulk);
      beats_left_r <= 5'(i_req_head.beats_m1) + 5'd1;
      beats_m1_r <= i_req_head.beats_m1;
      beat_r <= '0;
      first_mask_r <= i_req_head.first_mask;
      last_mask_r <= i_req_head.last_mask;
      word_data_r <= i_req_head.data;
      word_be_r <= i_req_head.first_mask;
      word_lane_r <= i_req_head.addr[3:2];
    end else if (o_axi_wvalid && i_axi_wready) begin
      beats_left_r <= beats_left_r - 5'd1;
      beat_r <= beat_r + 4'd1;
    end
  end

  assign o_axi_awvalid = awvalid_r;
  assign o_axi_awburst = BURST_INCR;
  assign o_axi_awlock  = 1'b0;
  assign o_axi_awcache = 4'b0011;
  assign o_axi_awprot  = 3'b000;
  assign o_axi_awqos   = 4'd0;

  // A poisoned beat goes out with every strobe low
  always_comb begin
    beat_mask = 4'hF;
    if (beat_r == 4'd0) beat_mask &= first_mask_r;
    if (beat_r == beats_m1_r) beat_mask &= last_mask_r;
    if (i_wdata.poison) beat_mask = '0;
    o_axi_wstrb = '0;
    if (write_state_r == WRITE_WORD) begin
      o_axi_wvalid = 1'b1;
      o_axi_wdata = {4{word_data_r}};
      o_axi_wstrb[4*word_lane_r+:4] = word_be_r;
      o_axi_wlast = 1'b1;
    end else begin
      o_axi_wvalid = (write_state_r == WRITE_BURST) && i_wdata_valid;
      o_axi_wdata  = i_wdata.data;
      for (int w = 0; w < 4; w++) o_axi_wstrb[4*w+:4] = {4{beat_mask[w]}};
      o_axi_wlast = (beats_left_r == 5'd1);
    end
  end

  assign o_wdata_ready = (write_state_r == WRITE_BURST) && i_axi_wready;
  assign o_req_ready   = read_admit || write_admit;

  // Read data into the reorder buffer
  logic [IDS-1:0][BEAT_W-1:0] read_beat_r;
  logic [IDS-1:0] read_done_r;
  logic [IDS-1:0] read_error_r;
  logic rob_read;
  logic [ID_W+BEAT_W-1:0] rob_raddr;
  logic [FLIT_W-1:0] rob_rdata;

  assign o_axi_rready = 1'b1;
  assign o_axi_bready = 1'b1;

  fm_regfile_1r1w #(
      .WIDTH(FLIT_W),
      .DEPTH(IDS * MAX_BURST_BEATS)
  ) u_reorder_buffer (
      .i_clk  (i_clk),
      .i_we   (i_axi_rvalid),
      .i_waddr({i_axi_rid, read_beat_r[i_axi_rid]}),
      .i_wdata(i_axi_rdata),
      .i_re   (rob_read),
      .i_raddr(rob_raddr),
      .o_rdata(rob_rdata)
  );

  // Read responses in request order
  typedef enum logic {
    STREAM_IDLE,
    STREAM_BEATS
  } stream_state_e;

  stream_state_e stream_state_r;
  logic [BEAT_W-1:0] stream_beat_r;
  logic order_valid;
  logic [ID_W-1:0] order_id;
  logic order_pop;
  reply_t head_reply;
  logic out_push;
  flit_t out_push_flit;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_room;
  logic pending_r;
  logic pending_word_r;
  logic pending_last_r;
  logic pending_error_r;
  reply_t pending_reply_r;
  logic out_valid;
  flit_t out_flit;
  logic out_queue_room;
  logic read_order_room;

  fm_fifo #(
      .T    (logic [ID_W-1:0]),
      .DEPTH(IDS)
  ) u_read_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_admit),
      .o_ready(read_order_room),
      .i_data (read_id),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (order_id),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign head_reply = read_reply_r[order_id];
  assign out_room   = (out_count + OUT_COUNT_W'(pending_r)) < OUT_COUNT_W'(OUT_DEPTH - 1);

  // A word read is one reorder-buffer read. A burst pushes its head, then
  // reads its beats one per cycle.
  always_comb begin
    head_flit_t response;
    response = response_to(pending_reply_r, pending_error_r ? MSG_ERROR_RSP : MSG_READ_RSP);
    rob_read = 1'b0;
    rob_raddr = {order_id, stream_beat_r};
    order_pop = 1'b0;
    out_push = pending_r;
    out_push_flit = '0;
    out_push_flit.head = 1'b0;
    out_push_flit.tail = pending_last_r;
    out_push_flit.poison = pending_error_r;
    out_push_flit.data = rob_rdata;
    if (pending_word_r) begin
      response.data = rob_rdata[32*pending_reply_r.addr[3:2]+:32];
      out_push_flit.head = 1'b1;
      out_push_flit.tail = 1'b1;
      out_push_flit.poison = 1'b0;
      out_push_flit.data = FLIT_W'(response);
    end
    if (order_valid && read_done_r[order_id] && out_room) begin
      if (stream_state_r == STREAM_BEATS || !head_reply.bulk) begin
        rob_read  = 1'b1;
        order_pop = !head_reply.bulk || (stream_beat_r == BEAT_W'(head_reply.beats_m1));
      end else if (!pending_r) begin
        out_push = 1'b1;
        out_push_flit.head = 1'b1;
        out_push_flit.tail = 1'b0;
        out_push_flit.poison = 1'b0;
        out_push_flit.data = FLIT_W'(response_to(head_reply, MSG_READ_RSP));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_state_r <= STREAM_IDLE;
      stream_beat_r <= '0;
      pending_r <= 1'b0;
    end else begin
      pending_r <= rob_read;
      if (order_pop) begin
        stream_state_r <= STREAM_IDLE;
        stream_beat_r  <= '0;
      end else if (rob_read) begin
        stream_beat_r <= stream_beat_r + 1'b1;
      end else if (out_push && !pending_r) begin
        stream_state_r <= STREAM_BEATS;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rob_read) begin
      pending_word_r  <= !head_reply.bulk;
      pending_last_r  <= order_pop;
      pending_error_r <= read_error_r[order_id];
      pending_reply_r <= head_reply;
    end
  end

  fm_fifo #(
      .T    (flit_t),
      .DEPTH(OUT_DEPTH)
  ) u_read_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_push),
      .o_ready(out_queue_room),
      .i_data (out_push_flit),
      .o_valid(out_valid),
      .i_ready(i_read_ready),
      .o_data (out_flit),
      .o_count(out_count)
  );

  // A word response is a single head flit with head and tail set, and a
  // burst response never has both, which tells the two classes apart.
  assign o_read_flit = out_flit;
  assign o_read_bulk_valid = out_valid && !(out_flit.head && out_flit.tail);
  assign o_read_word_valid = out_valid && out_flit.head && out_flit.tail;

  // Write responses in completion order, round robin over the finished IDs
  logic [IDS-1:0] write_done_r;
  logic [IDS-1:0] write_error_r;
  logic [IDS-1:0] write_finished;
  logic [IDS-1:0] write_pick;
  logic worder_valid;
  logic [ID_W-1:0] worder_id;
  logic worder_pop;
  reply_t write_head_reply;

  assign write_finished = write_done_r & ~write_free_r;
  assign worder_valid   = write_finished != '0;

  fm_rr_arbiter #(
      .N(IDS)
  ) u_write_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (write_finished),
      .i_advance  (worder_pop),
      .o_gnt      (write_pick),
      .o_gnt_index(worder_id)
  );

  logic unused_write_pick;
  assign unused_write_pick = ^write_pick;

  assign write_head_reply  = write_reply_r[worder_id];

  always_comb begin
    o_write_flit = '0;
    o_write_flit.head = 1'b1;
    o_write_flit.tail = 1'b1;
    o_write_flit.data = FLIT_W
        '(response_to(write_head_reply, write_error_r[worder_id] ? MSG_ERROR_RSP : MSG_WRITE_RSP));
  end

  assign o_write_bulk_valid = worder_valid && write_head_reply.bulk;
  assign o_write_word_valid = worder_valid && !write_head_reply.bulk;
  assign worder_pop = (o_write_bulk_valid || o_write_word_valid) && i_write_ready;

  // ID bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_free_r  <= '1;
      write_free_r <= '1;
      read_done_r  <= '0;
      write_done_r <= '0;
      for (int i = 0; i < IDS; i++) begin
        read_range_r[i].valid  <= 1'b0;
        write_range_r[i].valid <= 1'b0;
      end
    end else begin
      if (read_admit) begin
        read_free_r[read_id]  <= 1'b0;
        read_done_r[read_id]  <= 1'b0;
        read_range_r[read_id] <= req_range;
      end
      if (i_axi_rvalid && i_axi_rlast) begin
        read_done_r[i_axi_rid] <= 1'b1;
        read_range_r[i_axi_rid].valid <= 1'b0;
      end
      if (order_pop) read_free_r[order_id] <= 1'b1;

      if (write_admit) begin
        write_free_r[write_id]  <= 1'b0;
        write_done_r[write_id]  <= 1'b0;
        write_range_r[write_id] <= req_range;
      end
      if (i_axi_bvalid) begin
        write_done_r[i_axi_bid] <= 1'b1;
        write_range_r[i_axi_bid].valid <= 1'b0;
      end
      if (worder_pop) write_free_r[worder_id] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_admit) begin
      read_beat_r[read_id]  <= '0;
      read_error_r[read_id] <= 1'b0;
    end
    if (i_axi_rvalid) begin
      read_beat_r[i_axi_rid] <= read_beat_r[i_axi_rid] + 1'b1;
      if (i_axi_rresp[1]) read_error_r[i_axi_rid] <= 1'b1;
    end
    if (write_admit) write_error_r[write_id] <= 1'b0;
    if (i_axi_bvalid && i_axi_bresp[1]) write_error_r[i_axi_bid] <= 1'b1;
  end

  assign o_busy = (read_free_r != '1) || (write_free_r != '1) || arvalid_r || awvalid_r ||
      (write_state_r != WRITE_IDLE) || pending_r || out_valid;

`ifndef SYNTHESIS
  // The controller answers only what is outstanding
  a_rid_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid |-> !read_free_r[i_axi_rid] && !read_done_r[i_axi_rid]);

  a_bid_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_bvalid |-> !write_free_r[i_axi_bid] && !write_done_r[i_axi_bid]);

  a_rlast_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid |-> i_axi_rlast == (read_beat_r[i_axi_rid] ==
      BEAT_W'(read_reply_r[i_axi_rid].bulk ? read_reply_r[i_axi_rid].beats_m1 : 4'd0)));

  // AXI handshakes hold their payload until accepted
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arid
  ) && $stable(
      o_axi_arlen
  ));

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awid
  ) && $stable(
      o_axi_awlen
  ));

  a_no_4k_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> {1'b0, o_axi_araddr[11:4]} + {1'b0, o_axi_arlen} <= 9'd255);

  // Every ID has its place in the order queues, and reads reserve output room
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (out_push |-> out_queue_room) and (read_admit |-> read_order_room));

  // No read is admitted over an outstanding write
  a_read_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_admit |-> !read_blocked);
`endif

endmodule
