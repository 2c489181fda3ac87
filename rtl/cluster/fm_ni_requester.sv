// Requester side of the cluster network interface
//
// Word accesses of the cores and vector units leave as single-flit packets on
// VC_WORD, and refills and DMA bursts as packets on VC_BULK. Responses go
// straight to their requester, which always takes them, so both response VCs
// drain one flit per cycle. A cluster reset flips the epoch: responses of the
// old epoch are dropped, and the reset is held until the last of them is in.
module fm_ni_requester
  import fm_pkg::*;
#(
    parameter int CORES = LARGE_CORES,
    parameter int CLUSTERS = LARGE_CLUSTERS,
    parameter int OUTSTANDING_W = 12
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cluster_rst_n,

    input logic [1:0] i_x,
    input logic [1:0] i_y,

    // Request VCs
    output logic  o_word_valid,
    output flit_t o_word_flit,
    input  logic  i_word_ready,
    output logic  o_bulk_valid,
    output flit_t o_bulk_flit,
    input  logic  i_bulk_ready,

    // Response VCs. Only the payload and framing fields of a flit are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  i_word_rsp_valid,
    input  flit_t i_word_rsp_flit,
    output logic  o_word_rsp_pop,
    input  logic  i_bulk_rsp_valid,
    input  flit_t i_bulk_rsp_flit,
    output logic  o_bulk_rsp_pop,
    /* verilator lint_on UNUSEDSIGNAL */

    // Instruction cache refills
    input  logic          i_refill_valid,
    input  ni_burst_req_t i_refill_req,
    output logic          o_refill_ready,
    output logic          o_refill_rsp_valid,
    output ni_burst_rsp_t o_refill_rsp,

    // DMA bursts
    input  logic                       i_dma_req_valid,
    input  ni_burst_req_t              i_dma_req,
    output logic                       o_dma_req_ready,
    input  logic                       i_dma_wdata_valid,
    input  logic          [FLIT_W-1:0] i_dma_wdata,
    output logic                       o_dma_wdata_ready,
    output logic                       o_dma_rsp_valid,
    output ni_burst_rsp_t              o_dma_rsp,

    // Word accesses
    input  logic         [CORES-1:0] i_core_req_valid,
    input  ni_word_req_t [CORES-1:0] i_core_req,
    output logic         [CORES-1:0] o_core_req_ready,
    output logic         [CORES-1:0] o_core_rsp_valid,
    output ni_word_rsp_t [CORES-1:0] o_core_rsp,
    input  logic         [CORES-1:0] i_vlsu_req_valid,
    input  ni_word_req_t [CORES-1:0] i_vlsu_req,
    output logic         [CORES-1:0] o_vlsu_req_ready,
    output logic         [CORES-1:0] o_vlsu_rsp_valid,
    output ni_word_rsp_t [CORES-1:0] o_vlsu_rsp,

    output logic o_outstanding,
    output logic o_reset_hold,
    output logic o_busy
);

  localparam int WORD_PORTS = 2 * CORES;
  localparam int WORD_W = $clog2(WORD_PORTS);

  typedef enum logic {
    BULK_HEAD,
    BULK_DATA
  } bulk_state_e;

  typedef struct packed {
    requester_e requester;
    logic       epoch;
    logic [7:0] tag;
  } context_t;

  // Shared memory of an existing cluster, or else the memory tile, which
  // answers every address it does not own with an error
  function automatic node_t target_of(logic [7:0] addr_high);
    node_t node;
    if (addr_high[7:4] == TCDM_BASE[31:28] && {1'b0, addr_high[3:0]} < 5'(CLUSTERS)) begin
      node.x  = {1'b0, addr_high[0]};
      node.y  = {1'b0, addr_high[1]};
      node.ep = EP_CLUSTER;
    end else begin
      node.x  = 2'd0;
      node.y  = 2'd0;
      node.ep = EP_MEMTILE;
    end
    return node;
  endfunction

  logic running;
  logic running_r;
  logic epoch_r;
  logic [OUTSTANDING_W-1:0] current_r;
  logic [OUTSTANDING_W-1:0] stale_r;
  logic [OUTSTANDING_W-1:0] current_nxt;
  logic [OUTSTANDING_W-1:0] stale_nxt;
  logic accepting;
  node_t self;

  assign running = i_cluster_rst_n;
  assign accepting = running && (current_r != '1);
  assign self = '{x: i_x, y: i_y, ep: EP_CLUSTER};

  // Word requests
  logic [WORD_PORTS-1:0] word_request;
  logic [WORD_PORTS-1:0] word_grant;
  // The one-hot grant does the selecting
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_W-1:0] word_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic word_fire;
  ni_word_req_t word_req;
  requester_e word_requester;
  logic [1:0] word_unit;
  head_flit_t word_head;

  assign word_request = accepting ? {i_vlsu_req_valid, i_core_req_valid} : '0;

  fm_rr_arbiter #(
      .N(WORD_PORTS)
  ) u_word_arbiter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (word_request),
      .i_advance  (word_fire),
      .o_gnt      (word_grant),
      .o_gnt_index(word_grant_index)
  );

  always_comb begin
    word_req = '0;
    word_requester = REQR_CORE;
    word_unit = '0;
    for (int c = 0; c < CORES; c++) begin
      if (word_grant[c]) begin
        word_req = i_core_req[c];
        word_requester = REQR_CORE;
        word_unit = 2'(c);
      end
      if (word_grant[CORES+c]) begin
        word_req = i_vlsu_req[c];
        word_requester = REQR_VLSU;
        word_unit = 2'(c);
      end
    end
  end

  always_comb begin
    word_head = '0;
    word_head.dst = target_of(word_req.addr[31:24]);
    word_head.src = self;
    word_head.requester = word_requester;
    word_head.unit = word_unit;
    word_head.epoch = epoch_r;
    word_head.tag = word_req.tag;
    if (word_req.amo != AMO_NONE) word_head.msg = MSG_AMO;
    else if (word_req.we) word_head.msg = MSG_WRITE;
    else word_head.msg = MSG_READ;
    word_head.amo = word_req.amo;
    word_head.first_mask = word_req.be;
    word_head.addr = word_req.addr;
    word_head.data = word_req.wdata;
  end

  assign o_word_valid = (word_request != '0);
  assign word_fire = o_word_valid && i_word_ready;
  assign o_core_req_ready = i_word_ready ? word_grant[CORES-1:0] : '0;
  assign o_vlsu_req_ready = i_word_ready ? word_grant[WORD_PORTS-1:CORES] : '0;

  always_comb begin
    o_word_flit = '0;
    o_word_flit.head = 1'b1;
    o_word_flit.tail = 1'b1;
    o_word_flit.data = FLIT_W'(word_head);
  end

  // Bursts
  bulk_state_e bulk_state_r;
  logic [4:0] beats_left_r;
  logic [1:0] bulk_request;
  logic [1:0] bulk_grant;
  logic bulk_grant_index;
  logic bulk_fire;
  logic head_fire;
  ni_burst_req_t bulk_req;
  requester_e bulk_requester;
  head_flit_t bulk_head;

  assign bulk_request = (accepting && bulk_state_r == BULK_HEAD) ?
      {i_dma_req_valid, i_refill_valid} : '0;

  fm_rr_arbiter #(
      .N(2)
  ) u_bulk_arbiter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (bulk_request),
      .i_advance  (head_fire),
      .o_gnt      (bulk_grant),
      .o_gnt_index(bulk_grant_index)
  );

  assign bulk_req = bulk_grant_index ? i_dma_req : i_refill_req;
  assign bulk_requester = bulk_grant_index ? REQR_DMA : REQR_ICACHE;

  always_comb begin
    bulk_head = '0;
    bulk_head.dst = target_of(bulk_req.addr[31:24]);
    bulk_head.src = self;
    bulk_head.requester = bulk_requester;
    bulk_head.epoch = epoch_r;
    bulk_head.tag = 8'(bulk_req.tag);
    bulk_head.msg = bulk_req.we ? MSG_WRITE : MSG_READ;
    bulk_head.beats_m1 = bulk_req.beats_m1;
    bulk_head.first_mask = bulk_req.first_mask;
    bulk_head.last_mask = bulk_req.last_mask;
    bulk_head.addr = bulk_req.addr;
  end

  // A write burst cut by a cluster reset is finished with poisoned flits,
  // which the target drops without writing.
  always_comb begin
    o_bulk_flit = '0;
    if (bulk_state_r == BULK_HEAD) begin
      o_bulk_valid = (bulk_request != '0);
      o_bulk_flit.head = 1'b1;
      o_bulk_flit.tail = !bulk_req.we;
      o_bulk_flit.data = FLIT_W'(bulk_head);
    end else begin
      o_bulk_valid = !running || i_dma_wdata_valid;
      o_bulk_flit.tail = (beats_left_r == 5'd1);
      o_bulk_flit.poison = !running;
      o_bulk_flit.data = i_dma_wdata;
    end
  end

  assign bulk_fire = o_bulk_valid && i_bulk_ready;
  assign head_fire = bulk_fire && (bulk_state_r == BULK_HEAD);
  assign o_refill_ready = i_bulk_ready && bulk_grant[0];
  assign o_dma_req_ready = i_bulk_ready && bulk_grant[1];
  assign o_dma_wdata_ready = running && (bulk_state_r == BULK_DATA) && i_bulk_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bulk_state_r <= BULK_HEAD;
      beats_left_r <= '0;
    end else if (bulk_fire) begin
      if (bulk_state_r == BULK_HEAD) begin
        if (bulk_req.we) begin
          bulk_state_r <= BULK_DATA;
          beats_left_r <= 5'(bulk_req.beats_m1) + 5'd1;
        end
      end else begin
        beats_left_r <= beats_left_r - 5'd1;
        if (beats_left_r == 5'd1) bulk_state_r <= BULK_HEAD;
      end
    end
  end

  // Word responses
  /* verilator lint_off UNUSEDSIGNAL */
  head_flit_t word_rsp;
  head_flit_t bulk_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic word_rsp_deliver;

  assign word_rsp = head_flit_t'(i_word_rsp_flit.data);
  assign o_word_rsp_pop = i_word_rsp_valid;
  assign word_rsp_deliver = i_word_rsp_valid && running && (word_rsp.epoch == epoch_r);

  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      o_core_rsp_valid[c] = word_rsp_deliver && word_rsp.requester == REQR_CORE &&
          word_rsp.unit == 2'(c);
      o_vlsu_rsp_valid[c] = word_rsp_deliver && word_rsp.requester == REQR_VLSU &&
          word_rsp.unit == 2'(c);
      o_core_rsp[c] = '{
          rdata: word_rsp.data,
          err: word_rsp.msg == MSG_ERROR_RSP,
          tag: word_rsp.tag
      };
      o_vlsu_rsp[c] = o_core_rsp[c];
    end
  end

  // Burst responses
  context_t context_r;
  context_t bulk_context;
  logic bulk_rsp_deliver;
  ni_burst_rsp_t bulk_beat;

  assign bulk_rsp = head_flit_t'(i_bulk_rsp_flit.data);
  assign o_bulk_rsp_pop = i_bulk_rsp_valid;
  assign bulk_context = i_bulk_rsp_flit.head ?
      '{requester: bulk_rsp.requester, epoch: bulk_rsp.epoch, tag: bulk_rsp.tag}
      : context_r;

  // A read response is a head and one data flit per beat. A write completes
  // with one single-flit write or error response.
  always_comb begin
    bulk_rsp_deliver = i_bulk_rsp_valid && running && (bulk_context.epoch == epoch_r) &&
        (!i_bulk_rsp_flit.head || i_bulk_rsp_flit.tail);
    bulk_beat.data = i_bulk_rsp_flit.data;
    bulk_beat.tag = bulk_context.tag[4:0];
    bulk_beat.last = i_bulk_rsp_flit.tail;
    if (i_bulk_rsp_flit.head) begin
      bulk_beat.we  = 1'b1;
      bulk_beat.err = (bulk_rsp.msg == MSG_ERROR_RSP);
    end else begin
      bulk_beat.we  = 1'b0;
      bulk_beat.err = i_bulk_rsp_flit.poison;
    end
  end

  assign o_refill_rsp_valid = bulk_rsp_deliver && (bulk_context.requester == REQR_ICACHE);
  assign o_dma_rsp_valid = bulk_rsp_deliver && (bulk_context.requester == REQR_DMA);
  assign o_refill_rsp = bulk_beat;
  assign o_dma_rsp = bulk_beat;

  always_ff @(posedge i_clk) begin
    if (i_bulk_rsp_valid && i_bulk_rsp_flit.head) context_r <= bulk_context;
  end

  // Outstanding requests of this epoch and of the one before
  logic word_done;
  logic bulk_done;
  logic [1:0] done_current;
  logic [1:0] done_stale;

  assign word_done = i_word_rsp_valid;
  assign bulk_done = i_bulk_rsp_valid && i_bulk_rsp_flit.tail;

  always_comb begin
    done_current = 2'(word_done && word_rsp.epoch == epoch_r) +
        2'(bulk_done && bulk_context.epoch == epoch_r);
    done_stale = 2'(word_done && word_rsp.epoch != epoch_r) +
        2'(bulk_done && bulk_context.epoch != epoch_r);
    current_nxt = current_r + OUTSTANDING_W'(word_fire) + OUTSTANDING_W'(head_fire) -
        OUTSTANDING_W'(done_current);
    stale_nxt = stale_r - OUTSTANDING_W'(done_stale);
    if (running_r && !running) begin
      stale_nxt   = stale_nxt + current_nxt;
      current_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      epoch_r   <= 1'b0;
      current_r <= '0;
      stale_r   <= '0;
    end else begin
      running_r <= running;
      if (running_r && !running) epoch_r <= !epoch_r;
      current_r <= current_nxt;
      stale_r   <= stale_nxt;
    end
  end

  assign o_outstanding = (current_r != '0) || (stale_r != '0);
  assign o_reset_hold = (stale_r != '0);
  assign o_busy = (bulk_state_r != BULK_HEAD) || i_word_rsp_valid || i_bulk_rsp_valid ||
      o_outstanding;

`ifndef SYNTHESIS
  // Responses never outnumber requests
  a_current_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {1'b0, current_r} + (OUTSTANDING_W + 1)'(word_fire) + (OUTSTANDING_W + 1)'(head_fire) >=
      (OUTSTANDING_W + 1)'(done_current));

  a_stale_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_r >= OUTSTANDING_W'(done_stale));

  // Only one epoch can be stale, so the epoch bit never wraps onto a live one
  a_stale_only_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running && running_r |-> stale_r == '0);

  a_word_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_core_req_ready, o_vlsu_req_ready}
  ));

  a_bulk_response_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bulk_rsp_valid && i_bulk_rsp_flit.head |->
      bulk_rsp.requester inside {REQR_ICACHE, REQR_DMA});

  a_word_response_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_word_rsp_valid |-> i_word_rsp_flit.head && i_word_rsp_flit.tail &&
      word_rsp.requester inside {REQR_CORE, REQR_VLSU});
`endif

endmodule
