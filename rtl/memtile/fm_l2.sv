// L2 scratchpad: four banks of 16-byte rows behind a two-stage pipe
//
// Requests arrive as request head flits, with burst write data following as
// flits. The first stage reads or writes one row, the second takes the read
// data, writes back merged rows of partial writes and pushes the response
// flits. A partial write holds its bank for both stages, so the next access
// to that bank waits a cycle and then sees the merged row.
module fm_l2
  import fm_pkg::*;
#(
    parameter int L2_BYTES   = LARGE_L2_BYTES,
    parameter int BULK_DEPTH = 4,
    parameter int WORD_DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_req_valid,
    input  head_flit_t i_req_head,
    input  logic       i_req_bulk,
    output logic       o_req_ready,

    // Data flits: only the payload, tail and poison bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  i_wdata_valid,
    input  flit_t i_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  o_wdata_ready,

    output logic  o_bulk_valid,
    output flit_t o_bulk_flit,
    input  logic  i_bulk_ready,
    output logic  o_word_valid,
    output flit_t o_word_flit,
    input  logic  i_word_ready,

    output logic o_busy
);

  localparam int BANKS = 4;
  localparam int BANK_ROWS = L2_BYTES / (BANKS * BEAT_BYTES);
  localparam int ROW_W = $clog2(BANK_ROWS);
  localparam int BULK_COUNT_W = $clog2(BULK_DEPTH + 1);
  localparam int WORD_COUNT_W = $clog2(WORD_DEPTH + 1);

  typedef enum logic [2:0] {
    OP_HEAD,
    OP_READ,
    OP_WRITE,
    OP_WORD_READ,
    OP_WORD_WRITE,
    OP_DONE
  } op_e;

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_READ,
    SEQ_WRITE,
    SEQ_DONE
  } seq_state_e;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic head_flit_t response_to(head_flit_t request, msg_e msg);
    head_flit_t response;
    response = '0;
    response.dst = request.src;
    response.src = '{x: 2'd0, y: 2'd0, ep: EP_MEMTILE};
    response.requester = request.requester;
    response.unit = request.unit;
    response.epoch = request.epoch;
    response.tag = request.tag;
    response.msg = msg;
    response.beats_m1 = request.beats_m1;
    response.addr = request.addr;
    return response;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Sequencer
  seq_state_e seq_state_r;
  seq_state_e seq_state_nxt;
  head_flit_t packet_r;
  logic [3:0] beat_r;
  logic [3:0] beat_nxt;

  logic op_valid;
  op_e op_kind;
  head_flit_t op_head;
  logic [3:0] op_mask;
  logic op_last;
  logic [FLIT_W-1:0] op_data;
  logic [19:0] op_row;
  logic [1:0] op_bank;
  logic op_reads;
  logic op_writes;
  logic op_pushes_bulk;
  logic op_pushes_word;
  logic op_fire;

  always_comb begin
    seq_state_nxt = seq_state_r;
    beat_nxt = beat_r;
    op_valid = 1'b0;
    op_kind = OP_READ;
    op_head = packet_r;
    op_mask = 4'hF;
    op_last = 1'b0;
    op_data = i_wdata.data;
    o_req_ready = 1'b0;
    o_wdata_ready = 1'b0;

    case (seq_state_r)
      SEQ_IDLE: begin
        op_head = i_req_head;
        if (i_req_valid && i_req_bulk && i_req_head.msg == MSG_WRITE) begin
          o_req_ready = 1'b1;
          seq_state_nxt = SEQ_WRITE;
          beat_nxt = '0;
        end else if (i_req_valid) begin
          op_valid = 1'b1;
          if (i_req_bulk) op_kind = OP_HEAD;
          else if (i_req_head.msg == MSG_WRITE) op_kind = OP_WORD_WRITE;
          else op_kind = OP_WORD_READ;
          op_data = {4{i_req_head.data}};
          o_req_ready = op_fire;
          if (op_fire && i_req_bulk) begin
            seq_state_nxt = SEQ_READ;
            beat_nxt = '0;
          end
        end
      end
      SEQ_READ: begin
        op_valid = 1'b1;
        op_kind  = OP_READ;
        op_last  = (beat_r == packet_r.beats_m1);
        if (op_fire) begin
          beat_nxt = beat_r + 4'd1;
          if (op_last) seq_state_nxt = SEQ_IDLE;
        end
      end
      SEQ_WRITE: begin
        op_valid = i_wdata_valid;
        op_kind  = OP_WRITE;
        if (beat_r == 4'd0) op_mask &= packet_r.first_mask;
        if (beat_r == packet_r.beats_m1) op_mask &= packet_r.last_mask;
        if (i_wdata.poison) op_mask = '0;
        o_wdata_ready = op_fire;
        if (op_fire) begin
          beat_nxt = beat_r + 4'd1;
          if (i_wdata.tail) seq_state_nxt = SEQ_DONE;
        end
      end
      default: begin
        op_valid = 1'b1;
        op_kind  = OP_DONE;
        if (op_fire) seq_state_nxt = SEQ_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_state_r <= SEQ_IDLE;
    end else begin
      seq_state_r <= seq_state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_r <= beat_nxt;
    if (o_req_ready && i_req_valid) packet_r <= i_req_head;
  end

  // Row and bank of the operation
  always_comb begin
    op_row = op_head.addr[23:4] + ((seq_state_r == SEQ_IDLE) ? 20'd0 : 20'(beat_r));
    op_bank = op_row[1:0];
    op_reads = op_kind inside {OP_READ, OP_WORD_READ, OP_WORD_WRITE} ||
        (op_kind == OP_WRITE && op_mask != 4'hF && op_mask != '0);
    op_writes = (op_kind == OP_WRITE && op_mask == 4'hF);
    op_pushes_bulk = op_kind inside {OP_HEAD, OP_READ, OP_DONE};
    op_pushes_word = op_kind inside {OP_WORD_READ, OP_WORD_WRITE};
  end

  // Second stage
  logic s1_valid_r;
  op_e s1_kind_r;
  head_flit_t s1_head_r;
  logic [1:0] s1_bank_r;
  logic [ROW_W-1:0] s1_row_r;
  logic [3:0] s1_mask_r;
  logic s1_last_r;
  logic [FLIT_W-1:0] s1_data_r;
  logic s1_merge;
  logic [FLIT_W-1:0] merged;
  logic [BANKS-1:0][FLIT_W-1:0] bank_rdata;
  logic [FLIT_W-1:0] s1_rdata;

  logic bulk_push;
  logic word_push;
  flit_t bulk_push_flit;
  flit_t word_push_flit;
  logic [BULK_COUNT_W-1:0] bulk_count;
  logic [WORD_COUNT_W-1:0] word_count;
  logic bulk_room;
  logic word_room;
  logic bulk_queue_room;
  logic word_queue_room;
  logic bank_free;

  assign s1_merge = s1_valid_r && (s1_kind_r == OP_WORD_WRITE ||
                                   (s1_kind_r == OP_WRITE && s1_mask_r != 4'hF && s1_mask_r != '0));

  // Stage one waits on its bank while stage two writes a merged row back, and
  // on space for the flit it will push.
  always_comb begin
    bank_free = !(s1_merge && (op_reads || op_writes) && s1_bank_r == op_bank);
    bulk_room = (bulk_count + BULK_COUNT_W'(s1_valid_r && s1_kind_r inside {OP_HEAD, OP_READ, OP_DONE}))
        < BULK_COUNT_W'(BULK_DEPTH);
    word_room = (word_count + WORD_COUNT_W'(s1_valid_r && s1_kind_r inside {OP_WORD_READ, OP_WORD_WRITE}))
        < WORD_COUNT_W'(WORD_DEPTH);
    op_fire = op_valid && bank_free && (!op_pushes_bulk || bulk_room) &&
        (!op_pushes_word || word_room);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= op_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_fire) begin
      s1_kind_r <= op_kind;
      s1_head_r <= op_head;
      s1_bank_r <= op_bank;
      s1_row_r  <= op_row[ROW_W+1:2];
      s1_mask_r <= op_mask;
      s1_last_r <= op_last;
      s1_data_r <= op_data;
    end
  end

  assign s1_rdata = bank_rdata[s1_bank_r];

  // Words take the new data where the mask or byte enables say so
  always_comb begin
    merged = s1_rdata;
    if (s1_kind_r == OP_WORD_WRITE) begin
      for (int b = 0; b < 4; b++) begin
        if (s1_head_r.first_mask[b]) merged[32*s1_head_r.addr[3:2]+8*b+:8] = s1_data_r[8*b+:8];
      end
    end else begin
      for (int w = 0; w < 4; w++) begin
        if (s1_mask_r[w]) merged[32*w+:32] = s1_data_r[32*w+:32];
      end
    end
  end

  // Banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_req;
    logic bank_we;
    logic [ROW_W-1:0] bank_addr;
    logic [FLIT_W-1:0] bank_wdata;

    always_comb begin
      if (s1_merge && s1_bank_r == 2'(b)) begin
        bank_req = 1'b1;
        bank_we = 1'b1;
        bank_addr = s1_row_r;
        bank_wdata = merged;
      end else begin
        bank_req = op_fire && (op_reads || op_writes) && op_bank == 2'(b);
        bank_we = op_writes;
        bank_addr = op_row[ROW_W+1:2];
        bank_wdata = op_data;
      end
    end

    fm_sram_1rw #(
        .WIDTH(FLIT_W),
        .DEPTH(BANK_ROWS)
    ) u_bank (
        .i_clk  (i_clk),
        .i_req  (bank_req),
        .i_we   (bank_we),
        .i_addr (bank_addr),
        .i_wdata(bank_wdata),
        .o_rdata(bank_rdata[b])
    );
  end

  // Responses
  always_comb begin
    head_flit_t response;
    bulk_push = s1_valid_r && s1_kind_r inside {OP_HEAD, OP_READ, OP_DONE};
    word_push = s1_valid_r && s1_kind_r inside {OP_WORD_READ, OP_WORD_WRITE};
    bulk_push_flit = '0;
    bulk_push_flit.head = (s1_kind_r != OP_READ);
    bulk_push_flit.tail = (s1_kind_r == OP_READ) ? s1_last_r : (s1_kind_r == OP_DONE);
    if (s1_kind_r == OP_READ) begin
      bulk_push_flit.data = s1_rdata;
    end else begin
      bulk_push_flit.data =
          FLIT_W'(response_to(s1_head_r, (s1_kind_r == OP_HEAD) ? MSG_READ_RSP : MSG_WRITE_RSP));
    end
    word_push_flit = '0;
    word_push_flit.head = 1'b1;
    word_push_flit.tail = 1'b1;
    response = response_to(s1_head_r, MSG_READ_RSP);
    if (s1_kind_r == OP_WORD_READ) begin
      response.data = s1_rdata[32*s1_head_r.addr[3:2]+:32];
      word_push_flit.data = FLIT_W'(response);
    end else begin
      word_push_flit.data = FLIT_W'(response_to(s1_head_r, MSG_WRITE_RSP));
    end
  end

  fm_fifo #(
      .T    (flit_t),
      .DEPTH(BULK_DEPTH)
  ) u_bulk_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(bulk_push),
      .o_ready(bulk_queue_room),
      .i_data (bulk_push_flit),
      .o_valid(o_bulk_valid),
      .i_ready(i_bulk_ready),
      .o_data (o_bulk_flit),
      .o_count(bulk_count)
  );

  fm_fifo #(
      .T    (flit_t),
      .DEPTH(WORD_DEPTH)
  ) u_word_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(word_push),
      .o_ready(word_queue_room),
      .i_data (word_push_flit),
      .o_valid(o_word_valid),
      .i_ready(i_word_ready),
      .o_data (o_word_flit),
      .o_count(word_count)
  );

  assign o_busy = (seq_state_r != SEQ_IDLE) || s1_valid_r || o_bulk_valid || o_word_valid;

`ifndef SYNTHESIS
  // Space was reserved when the operation left the first stage
  a_bulk_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bulk_push |-> bulk_queue_room);

  a_word_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_push |-> word_queue_room);

  a_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_fire && (op_reads || op_writes) |-> int'(op_row) < BANKS * BANK_ROWS);

  a_write_beats_framed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wdata_ready && i_wdata_valid |-> !i_wdata.head &&
      (i_wdata.tail == (beat_r == packet_r.beats_m1)));
`endif

endmodule
