// Shared memory: word-interleaved banks behind a round-robin crossbar
//
// Each port request is decoded to its bank (word address mod BANKS) and every
// bank runs its own round-robin arbiter over the ports, so the grant logic is
// one level deep. A request granted in cycle t is answered in t+2 on the same
// port, straight from the bank's SRAM output. LR/SC reservations are kept in
// one table that all banks report to in their access cycle.
module fm_tcdm
  import fm_pkg::*;
#(
    parameter int PORTS = 28,
    parameter int BANKS = LARGE_BANKS,
    parameter int BANK_WORDS = LARGE_BANK_WORDS,
    parameter int HARTS = LARGE_CORES
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic      [PORTS-1:0] i_req_valid,
    input  tcdm_req_t [PORTS-1:0] i_req,
    output logic      [PORTS-1:0] o_req_ready,
    output logic      [PORTS-1:0] o_rsp_valid,
    output tcdm_rsp_t [PORTS-1:0] o_rsp,

    input  logic i_test_en,
    output logic o_busy
);

  localparam int PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int BANK_W = $clog2(BANKS);
  localparam int ROW_W = $clog2(BANK_WORDS);
  localparam int HART_W = (HARTS > 1) ? $clog2(HARTS) : 1;

  logic [BANKS-1:0][PORTS-1:0] bank_req_valid;
  logic [BANKS-1:0][PORTS-1:0] bank_gnt;
  logic [PORTS-1:0] port_gnt;

  logic [BANKS-1:0] resv_lr;
  logic [BANKS-1:0] resv_sc;
  logic [BANKS-1:0] resv_write;
  logic [BANKS-1:0][HART_W-1:0] resv_hart;
  logic [BANKS-1:0][ROW_W-1:0] resv_row;
  logic [BANKS-1:0] resv_sc_ok;

  logic [BANKS-1:0] bank_rsp_valid;
  logic [BANKS-1:0][PORT_W-1:0] bank_rsp_port;
  logic [BANKS-1:0][31:0] bank_rsp_rdata;
  logic [BANKS-1:0] bank_busy;

  // Bank decode
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int port = 0; port < PORTS; port++) begin
        bank_req_valid[bank][port] = i_req_valid[port] &&
            (i_req[port].addr[2+:BANK_W] == BANK_W'(bank));
      end
    end
  end

  // Banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    fm_tcdm_bank #(
        .PORTS(PORTS),
        .BANKS(BANKS),
        .BANK_WORDS(BANK_WORDS),
        .HARTS(HARTS)
    ) u_bank (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_test_en   (i_test_en),
        .i_req_valid (bank_req_valid[bank]),
        .i_req       (i_req),
        .o_gnt       (bank_gnt[bank]),
        .o_resv_lr   (resv_lr[bank]),
        .o_resv_sc   (resv_sc[bank]),
        .o_resv_write(resv_write[bank]),
        .o_resv_hart (resv_hart[bank]),
        .o_resv_row  (resv_row[bank]),
        .i_resv_sc_ok(resv_sc_ok[bank]),
        .o_rsp_valid (bank_rsp_valid[bank]),
        .o_rsp_port  (bank_rsp_port[bank]),
        .o_rsp_rdata (bank_rsp_rdata[bank]),
        .o_busy      (bank_busy[bank])
    );
  end

  fm_tcdm_reservation #(
      .BANKS(BANKS),
      .BANK_WORDS(BANK_WORDS),
      .HARTS(HARTS)
  ) u_reservation (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_lr     (resv_lr),
      .i_sc     (resv_sc),
      .i_write  (resv_write),
      .i_hart   (resv_hart),
      .i_row    (resv_row),
      .o_sc_ok  (resv_sc_ok)
  );

  // Ready
  always_comb begin
    port_gnt = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      port_gnt = port_gnt | bank_gnt[bank];
    end
  end

  assign o_req_ready = i_rst_n ? port_gnt : '0;

  // Response mux
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      o_rsp_valid[port] = 1'b0;
      o_rsp[port] = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_rsp_valid[bank] && bank_rsp_port[bank] == PORT_W'(port)) begin
          o_rsp_valid[port] = i_rst_n;
          o_rsp[port].rdata = o_rsp[port].rdata | bank_rsp_rdata[bank];
        end
      end
    end
  end

  assign o_busy = (bank_busy != '0);

`ifndef SYNTHESIS
  initial begin
    assert (BANKS >= 2 && (BANKS & (BANKS - 1)) == 0)
    else $fatal(1, "fm_tcdm needs a power-of-two bank count");
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port_assert
    logic [BANKS-1:0] responding;
    logic one_responder;

    always_comb begin
      for (int bank = 0; bank < BANKS; bank++) begin
        responding[bank] = bank_rsp_valid[bank] && bank_rsp_port[bank] == PORT_W'(port);
      end
    end

    assign one_responder = $onehot0(responding);

    property p_one_response;
      @(posedge i_clk) disable iff (!i_rst_n) one_responder;
    endproperty
    assert property (p_one_response);

    property p_response_after_two;
      @(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[port] && o_req_ready[port] |-> ##2 o_rsp_valid[port];
    endproperty
    assert property (p_response_after_two);

    property p_response_requested;
      @(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid[port] |-> $past(
          i_req_valid[port] && o_req_ready[port], 2
      );
    endproperty
    assert property (p_response_requested);

    property p_ready_needs_valid;
      @(posedge i_clk) disable iff (!i_rst_n) o_req_ready[port] |-> i_req_valid[port];
    endproperty
    assert property (p_ready_needs_valid);
  end

  property p_busy_while_in_flight;
    @(posedge i_clk) disable iff (!i_rst_n) (o_req_ready != '0) |=> o_busy ##1 o_busy;
  endproperty
  assert property (p_busy_while_in_flight);
`endif

endmodule
