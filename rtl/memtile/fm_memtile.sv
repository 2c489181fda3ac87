// Memory tile: L2 scratchpad and the AXI4 bridge to DRAM
//
// Requests from the mesh go, one packet at a time, to the L2, to the AXI
// bridge or, for addresses and operations the tile does not serve, to an
// error responder. Responses of the three are merged per VC a packet at a
// time. System bus accesses of the debug module leave as word requests on the
// mesh, so one to the tile itself turns round at router (0,0).
module fm_memtile
  import fm_pkg::*;
#(
    parameter int L2_BYTES = LARGE_L2_BYTES,
    parameter int CLUSTERS = LARGE_CLUSTERS,
    parameter int VC_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Link to the west port of router (0,0)
    input  flit_t   i_flit,
    output credit_t o_credit,
    output flit_t   o_flit,
    input  credit_t i_credit,

    // System bus access from the debug module
    input  logic        i_sba_valid,
    input  logic        i_sba_we,
    input  logic [31:0] i_sba_addr,
    input  logic [31:0] i_sba_wdata,
    output logic        o_sba_ready,
    output logic        o_sba_rsp_valid,
    output logic [31:0] o_sba_rsp_rdata,
    output logic        o_sba_rsp_err,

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
    input  logic [  1:0] i_axi_bresp,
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
    input  logic [  1:0] i_axi_rresp,
    input  logic         i_axi_rlast,
    input  logic         i_axi_rvalid,
    output logic         o_axi_rready,

    output logic o_busy
);

  localparam int REQ_BULK = 2 * VNET_REQ + VC_BULK;
  localparam int REQ_WORD = 2 * VNET_REQ + VC_WORD;
  localparam int RSP_BULK = 2 * VNET_RSP + VC_BULK;
  localparam int RSP_WORD = 2 * VNET_RSP + VC_WORD;
  localparam node_t SELF = '{x: 2'd0, y: 2'd0, ep: EP_MEMTILE};

  typedef enum logic [1:0] {
    TARGET_L2,
    TARGET_DRAM,
    TARGET_ERROR
  } target_e;

  typedef enum logic [2:0] {
    DISPATCH_IDLE,
    DISPATCH_DATA,
    DISPATCH_ERROR_READ,
    DISPATCH_ERROR_DATA,
    DISPATCH_ERROR_DONE
  } dispatch_state_e;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic head_flit_t response_to(head_flit_t request, msg_e msg);
    head_flit_t response;
    response = '0;
    response.dst = request.src;
    response.src = SELF;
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

  // Links
  logic [NUM_VCS-1:0] rx_valid;
  flit_t [NUM_VCS-1:0] rx_flit;
  logic [NUM_VCS-1:0] rx_pop;
  logic [NUM_VCS-1:0] tx_valid;
  flit_t [NUM_VCS-1:0] tx_flit;
  logic [NUM_VCS-1:0] tx_ready;
  logic rx_busy;
  logic tx_busy;

  fm_link_rx #(
      .VC_DEPTH(VC_DEPTH)
  ) u_rx (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(1'b0),
      .i_flit   (i_flit),
      .o_credit (o_credit),
      .o_valid  (rx_valid),
      .o_flit   (rx_flit),
      .i_pop    (rx_pop),
      .o_busy   (rx_busy)
  );

  fm_link_tx #(
      .VC_DEPTH(VC_DEPTH)
  ) u_tx (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (tx_valid),
      .i_flit  (tx_flit),
      .o_ready (tx_ready),
      .o_flit  (o_flit),
      .i_credit(i_credit),
      .o_busy  (tx_busy)
  );

  // Dispatch
  dispatch_state_e dispatch_state_r;
  dispatch_state_e dispatch_state_nxt;
  target_e data_target_r;
  target_e data_target_nxt;
  head_flit_t error_head_r;
  head_flit_t error_head_nxt;
  logic [4:0] error_beats_r;
  logic [4:0] error_beats_nxt;
  logic error_head_sent_r;
  logic error_head_sent_nxt;
  logic prefer_bulk_r;

  logic take_bulk;
  logic head_valid;
  head_flit_t head;
  /* verilator lint_off UNUSEDSIGNAL */
  flit_t head_flit;
  head_flit_t sba_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  target_e target;
  logic head_ready;

  logic l2_req_valid;
  logic l2_req_ready;
  logic dram_req_valid;
  logic dram_req_ready;
  logic l2_wdata_valid;
  logic l2_wdata_ready;
  logic dram_wdata_valid;
  logic dram_wdata_ready;

  logic error_word_valid_r;
  flit_t error_word_flit_r;
  logic error_word_ready;
  logic error_bulk_valid;
  flit_t error_bulk_flit;
  logic error_bulk_ready;

  assign take_bulk = rx_valid[REQ_BULK] && (prefer_bulk_r || !rx_valid[REQ_WORD]);
  assign head_valid = rx_valid[REQ_BULK] || rx_valid[REQ_WORD];
  assign head_flit = take_bulk ? rx_flit[REQ_BULK] : rx_flit[REQ_WORD];
  assign head = head_flit_t'(head_flit.data);

  // L2 and DRAM take reads and writes only, and a burst must stay inside
  // its target and its 4 KiB page. Everything else gets an error response.
  always_comb begin
    logic l2_hit;
    logic fits;
    if (take_bulk) begin
      l2_hit = (head.addr[31:24] == L2_BASE[31:24]) &&
          ({1'b0, head.addr[23:4]} + 21'(head.beats_m1) < 21'(L2_BYTES / BEAT_BYTES));
      fits = ({1'b0, head.addr[11:4]} + 9'(head.beats_m1) <= 9'd255) &&
          (head.msg == MSG_READ || (head.msg == MSG_WRITE && !head_flit.tail));
    end else begin
      l2_hit = (head.addr[31:24] == L2_BASE[31:24]) && (head.addr[23:2] < 22'(L2_BYTES / 4));
      fits   = (head.msg == MSG_READ || head.msg == MSG_WRITE);
    end
    if (!fits) target = TARGET_ERROR;
    else if (l2_hit) target = TARGET_L2;
    else if (head.addr[31]) target = TARGET_DRAM;
    else target = TARGET_ERROR;
  end

  always_comb begin
    dispatch_state_nxt = dispatch_state_r;
    data_target_nxt = data_target_r;
    error_head_nxt = error_head_r;
    error_beats_nxt = error_beats_r;
    error_head_sent_nxt = error_head_sent_r;
    l2_req_valid = 1'b0;
    dram_req_valid = 1'b0;
    l2_wdata_valid = 1'b0;
    dram_wdata_valid = 1'b0;
    head_ready = 1'b0;
    rx_pop[REQ_BULK] = 1'b0;
    rx_pop[REQ_WORD] = 1'b0;
    error_bulk_valid = 1'b0;
    error_bulk_flit = '0;

    case (dispatch_state_r)
      DISPATCH_IDLE: begin
        if (head_valid) begin
          case (target)
            TARGET_L2: begin
              l2_req_valid = 1'b1;
              head_ready   = l2_req_ready;
            end
            TARGET_DRAM: begin
              dram_req_valid = 1'b1;
              head_ready = dram_req_ready;
            end
            default: begin
              head_ready = take_bulk || !error_word_valid_r;
            end
          endcase
        end
        if (head_ready) begin
          data_target_nxt = target;
          error_head_nxt = head;
          error_beats_nxt = 5'(head.beats_m1) + 5'd1;
          error_head_sent_nxt = 1'b0;
          if (take_bulk && target == TARGET_ERROR) begin
            dispatch_state_nxt = (head.msg == MSG_READ) ? DISPATCH_ERROR_READ :
                (head_flit.tail ? DISPATCH_ERROR_DONE : DISPATCH_ERROR_DATA);
          end else if (take_bulk && head.msg == MSG_WRITE) begin
            dispatch_state_nxt = DISPATCH_DATA;
          end
        end
        rx_pop[REQ_BULK] = head_ready && take_bulk;
        rx_pop[REQ_WORD] = head_ready && !take_bulk;
      end
      DISPATCH_DATA: begin
        l2_wdata_valid = rx_valid[REQ_BULK] && (data_target_r == TARGET_L2);
        dram_wdata_valid = rx_valid[REQ_BULK] && (data_target_r == TARGET_DRAM);
        rx_pop[REQ_BULK] = (data_target_r == TARGET_L2) ? l2_wdata_ready && rx_valid[REQ_BULK] :
            dram_wdata_ready && rx_valid[REQ_BULK];
        if (rx_pop[REQ_BULK] && rx_flit[REQ_BULK].tail) dispatch_state_nxt = DISPATCH_IDLE;
      end
      DISPATCH_ERROR_DATA: begin
        rx_pop[REQ_BULK] = rx_valid[REQ_BULK];
        if (rx_valid[REQ_BULK] && rx_flit[REQ_BULK].tail) dispatch_state_nxt = DISPATCH_ERROR_DONE;
      end
      DISPATCH_ERROR_DONE: begin
        error_bulk_valid = 1'b1;
        error_bulk_flit.head = 1'b1;
        error_bulk_flit.tail = 1'b1;
        error_bulk_flit.data = FLIT_W'(response_to(error_head_r, MSG_ERROR_RSP));
        if (error_bulk_ready) dispatch_state_nxt = DISPATCH_IDLE;
      end
      default: begin
        // A failed burst read still delivers its head and every beat, all
        // poisoned, so the requester counts its beats as usual.
        error_bulk_valid = 1'b1;
        if (!error_head_sent_r) begin
          error_bulk_flit.head = 1'b1;
          error_bulk_flit.data = FLIT_W'(response_to(error_head_r, MSG_READ_RSP));
          if (error_bulk_ready) error_head_sent_nxt = 1'b1;
        end else begin
          error_bulk_flit.poison = 1'b1;
          error_bulk_flit.tail   = (error_beats_r == 5'd1);
          if (error_bulk_ready) begin
            error_beats_nxt = error_beats_r - 5'd1;
            if (error_beats_r == 5'd1) dispatch_state_nxt = DISPATCH_IDLE;
          end
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dispatch_state_r <= DISPATCH_IDLE;
      prefer_bulk_r <= 1'b0;
      error_word_valid_r <= 1'b0;
      data_target_r <= TARGET_ERROR;
      error_beats_r <= '0;
      error_head_sent_r <= 1'b0;
    end else begin
      dispatch_state_r <= dispatch_state_nxt;
      data_target_r <= data_target_nxt;
      error_beats_r <= error_beats_nxt;
      error_head_sent_r <= error_head_sent_nxt;
      if (rx_pop[REQ_WORD]) prefer_bulk_r <= 1'b1;
      else if (rx_pop[REQ_BULK] && dispatch_state_r == DISPATCH_IDLE) prefer_bulk_r <= 1'b0;
      if (rx_pop[REQ_WORD] && target == TARGET_ERROR) error_word_valid_r <= 1'b1;
      else if (error_word_ready) error_word_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    error_head_r <= error_head_nxt;
    if (rx_pop[REQ_WORD] && target == TARGET_ERROR) begin
      error_word_flit_r <= '0;
      error_word_flit_r.head <= 1'b1;
      error_word_flit_r.tail <= 1'b1;
      error_word_flit_r.data <= FLIT_W'(response_to(head, MSG_ERROR_RSP));
    end
  end

  // Targets
  logic  l2_bulk_valid;
  flit_t l2_bulk_flit;
  logic  l2_bulk_ready;
  logic  l2_word_valid;
  flit_t l2_word_flit;
  logic  l2_word_ready;
  logic  l2_busy;

  fm_l2 #(
      .L2_BYTES(L2_BYTES)
  ) u_l2 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (l2_req_valid),
      .i_req_head   (head),
      .i_req_bulk   (take_bulk),
      .o_req_ready  (l2_req_ready),
      .i_wdata_valid(l2_wdata_valid),
      .i_wdata      (rx_flit[REQ_BULK]),
      .o_wdata_ready(l2_wdata_ready),
      .o_bulk_valid (l2_bulk_valid),
      .o_bulk_flit  (l2_bulk_flit),
      .i_bulk_ready (l2_bulk_ready),
      .o_word_valid (l2_word_valid),
      .o_word_flit  (l2_word_flit),
      .i_word_ready (l2_word_ready),
      .o_busy       (l2_busy)
  );

  logic  read_bulk_valid;
  logic  read_word_valid;
  flit_t read_flit;
  logic  read_ready;
  logic  write_bulk_valid;
  logic  write_word_valid;
  flit_t write_flit;
  logic  write_ready;
  logic  bridge_busy;

  fm_axi_bridge u_bridge (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_req_valid       (dram_req_valid),
      .i_req_head        (head),
      .i_req_bulk        (take_bulk),
      .o_req_ready       (dram_req_ready),
      .i_wdata_valid     (dram_wdata_valid),
      .i_wdata           (rx_flit[REQ_BULK]),
      .o_wdata_ready     (dram_wdata_ready),
      .o_read_bulk_valid (read_bulk_valid),
      .o_read_word_valid (read_word_valid),
      .o_read_flit       (read_flit),
      .i_read_ready      (read_ready),
      .o_write_bulk_valid(write_bulk_valid),
      .o_write_word_valid(write_word_valid),
      .o_write_flit      (write_flit),
      .i_write_ready     (write_ready),
      .o_axi_awid        (o_axi_awid),
      .o_axi_awaddr      (o_axi_awaddr),
      .o_axi_awlen       (o_axi_awlen),
      .o_axi_awsize      (o_axi_awsize),
      .o_axi_awburst     (o_axi_awburst),
      .o_axi_awlock      (o_axi_awlock),
      .o_axi_awcache     (o_axi_awcache),
      .o_axi_awprot      (o_axi_awprot),
      .o_axi_awqos       (o_axi_awqos),
      .o_axi_awvalid     (o_axi_awvalid),
      .i_axi_awready     (i_axi_awready),
      .o_axi_wdata       (o_axi_wdata),
      .o_axi_wstrb       (o_axi_wstrb),
      .o_axi_wlast       (o_axi_wlast),
      .o_axi_wvalid      (o_axi_wvalid),
      .i_axi_wready      (i_axi_wready),
      .i_axi_bid         (i_axi_bid),
      .i_axi_bresp       (i_axi_bresp),
      .i_axi_bvalid      (i_axi_bvalid),
      .o_axi_bready      (o_axi_bready),
      .o_axi_arid        (o_axi_arid),
      .o_axi_araddr      (o_axi_araddr),
      .o_axi_arlen       (o_axi_arlen),
      .o_axi_arsize      (o_axi_arsize),
      .o_axi_arburst     (o_axi_arburst),
      .o_axi_arlock      (o_axi_arlock),
      .o_axi_arcache     (o_axi_arcache),
      .o_axi_arprot      (o_axi_arprot),
      .o_axi_arqos       (o_axi_arqos),
      .o_axi_arvalid     (o_axi_arvalid),
      .i_axi_arready     (i_axi_arready),
      .i_axi_rid         (i_axi_rid),
      .i_axi_rdata       (i_axi_rdata),
      .i_axi_rresp       (i_axi_rresp),
      .i_axi_rlast       (i_axi_rlast),
      .i_axi_rvalid      (i_axi_rvalid),
      .o_axi_rready      (o_axi_rready),
      .o_busy            (bridge_busy)
  );

  // Responses, merged a packet at a time per VC
  logic [3:0] bulk_source_ready;
  logic [3:0] word_source_ready;

  fm_packet_mux #(
      .N(4)
  ) u_bulk_mux (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid({error_bulk_valid, write_bulk_valid, read_bulk_valid, l2_bulk_valid}),
      .i_flit ({error_bulk_flit, write_flit, read_flit, l2_bulk_flit}),
      .o_ready(bulk_source_ready),
      .o_valid(tx_valid[RSP_BULK]),
      .o_flit (tx_flit[RSP_BULK]),
      .i_ready(tx_ready[RSP_BULK])
  );

  fm_packet_mux #(
      .N(4)
  ) u_word_mux (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid({error_word_valid_r, write_word_valid, read_word_valid, l2_word_valid}),
      .i_flit ({error_word_flit_r, write_flit, read_flit, l2_word_flit}),
      .o_ready(word_source_ready),
      .o_valid(tx_valid[RSP_WORD]),
      .o_flit (tx_flit[RSP_WORD]),
      .i_ready(tx_ready[RSP_WORD])
  );

  assign l2_bulk_ready = bulk_source_ready[0];
  assign l2_word_ready = word_source_ready[0];
  assign read_ready = bulk_source_ready[1] || word_source_ready[1];
  assign write_ready = bulk_source_ready[2] || word_source_ready[2];
  assign error_bulk_ready = bulk_source_ready[3];
  assign error_word_ready = word_source_ready[3];

  // System bus access, one at a time
  logic sba_busy_r;
  head_flit_t sba_head;

  always_comb begin
    sba_head = '0;
    if (i_sba_addr[31:28] == TCDM_BASE[31:28] && {1'b0, i_sba_addr[27:24]} < 5'(CLUSTERS)) begin
      sba_head.dst = '{x: {1'b0, i_sba_addr[24]}, y: {1'b0, i_sba_addr[25]}, ep: EP_CLUSTER};
    end else begin
      sba_head.dst = SELF;
    end
    sba_head.src = SELF;
    sba_head.requester = REQR_DEBUG;
    sba_head.msg = i_sba_we ? MSG_WRITE : MSG_READ;
    sba_head.first_mask = 4'hF;
    sba_head.addr = i_sba_addr;
    sba_head.data = i_sba_wdata;
    tx_flit[REQ_WORD] = '0;
    tx_flit[REQ_WORD].head = 1'b1;
    tx_flit[REQ_WORD].tail = 1'b1;
    tx_flit[REQ_WORD].data = FLIT_W'(sba_head);
    tx_flit[REQ_BULK] = '0;
  end

  assign tx_valid[REQ_WORD] = i_sba_valid && !sba_busy_r;
  assign tx_valid[REQ_BULK] = 1'b0;
  assign o_sba_ready = tx_ready[REQ_WORD];

  assign sba_rsp = head_flit_t'(rx_flit[RSP_WORD].data);
  assign rx_pop[RSP_WORD] = rx_valid[RSP_WORD];
  assign rx_pop[RSP_BULK] = rx_valid[RSP_BULK];
  assign o_sba_rsp_valid = rx_valid[RSP_WORD] && sba_busy_r;
  assign o_sba_rsp_rdata = sba_rsp.data;
  assign o_sba_rsp_err = (sba_rsp.msg == MSG_ERROR_RSP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sba_busy_r <= 1'b0;
    end else if (tx_valid[REQ_WORD] && tx_ready[REQ_WORD]) begin
      sba_busy_r <= 1'b1;
    end else if (rx_valid[RSP_WORD]) begin
      sba_busy_r <= 1'b0;
    end
  end

  assign o_busy = rx_busy || tx_busy || l2_busy || bridge_busy || sba_busy_r ||
      (dispatch_state_r != DISPATCH_IDLE) || error_word_valid_r;

`ifndef SYNTHESIS
  // Only system bus accesses ever come back to the tile
  a_no_bulk_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rx_valid[RSP_BULK]);

  a_sba_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_valid[RSP_WORD] |-> sba_busy_r);

  a_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(l2_req_valid && dram_req_valid));
`endif

endmodule
