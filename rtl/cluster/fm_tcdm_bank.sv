// One TCDM bank with its own arbiter, SRAM pipeline and AMO unit
//
// A request granted in cycle t is registered into the access stage, reads or
// writes the SRAM in t+1 and answers in t+2. Partial stores and AMOs read in
// t+1 and write the merged word back in t+2, so the bank grants nothing in
// t+1. LR and SC look up the cluster's reservation table in the access cycle.
module fm_tcdm_bank
  import fm_pkg::*;
#(
    parameter int PORTS = 28,
    parameter int BANKS = LARGE_BANKS,
    parameter int BANK_WORDS = LARGE_BANK_WORDS,
    parameter int HARTS = LARGE_CORES,
    localparam int PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1,
    localparam int BANK_W = $clog2(BANKS),
    localparam int ROW_W = $clog2(BANK_WORDS),
    localparam int HART_W = (HARTS > 1) ? $clog2(HARTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input  logic      [PORTS-1:0] i_req_valid,
    input  tcdm_req_t [PORTS-1:0] i_req,
    output logic      [PORTS-1:0] o_gnt,

    // Access stage seen by the reservation table
    output logic              o_resv_lr,
    output logic              o_resv_sc,
    output logic              o_resv_write,
    output logic [HART_W-1:0] o_resv_hart,
    output logic [ ROW_W-1:0] o_resv_row,
    input  logic              i_resv_sc_ok,

    output logic              o_rsp_valid,
    output logic [PORT_W-1:0] o_rsp_port,
    output logic [      31:0] o_rsp_rdata,

    output logic o_busy
);

  localparam int ROW_LSB = 2 + BANK_W;

  typedef enum logic [2:0] {
    ACCESS_READ,
    ACCESS_WRITE,
    ACCESS_MERGE,
    ACCESS_AMO,
    ACCESS_LR,
    ACCESS_SC
  } access_e;

  logic bank_clk;
  logic bank_clk_en;

  logic [PORTS-1:0] arb_req;
  logic [PORTS-1:0] priority_r;
  logic [PORTS-1:0] masked_req;
  logic [PORTS-1:0] masked_gnt;
  logic [PORTS-1:0] plain_gnt;
  logic [PORTS-1:0] arb_gnt;
  logic [PORT_W-1:0] arb_gnt_index;
  logic granted;
  tcdm_req_t granted_req;
  access_e granted_access;
  logic bank_held;

  logic access_valid_r;
  access_e access_kind_r;
  amo_e access_amo_r;
  logic [3:0] access_be_r;
  logic [31:0] access_wdata_r;
  logic [ROW_W-1:0] access_row_r;
  logic [HART_W-1:0] access_hart_r;
  logic [PORT_W-1:0] access_port_r;

  logic reply_valid_r;
  access_e reply_kind_r;
  amo_e reply_amo_r;
  logic [3:0] reply_be_r;
  logic [31:0] reply_wdata_r;
  logic [ROW_W-1:0] reply_row_r;
  logic [PORT_W-1:0] reply_port_r;
  logic reply_sc_fail_r;
  logic reply_rmw;

  logic sram_req;
  logic sram_we;
  logic [ROW_W-1:0] sram_addr;
  logic [31:0] sram_wdata;
  logic [31:0] sram_rdata;
  logic [31:0] merged_word;

  // Clock enable
  //
  // Forced on in reset because the reset is synchronous.
  assign bank_clk_en = (i_req_valid != '0) || access_valid_r || reply_valid_r || !i_rst_n;

  fm_clock_gate u_clock_gate (
      .i_clk    (i_clk),
      .i_en     (bank_clk_en),
      .i_test_en(i_test_en),
      .o_clk    (bank_clk)
  );

  // Arbitration
  assign reply_rmw = reply_valid_r && (reply_kind_r == ACCESS_MERGE || reply_kind_r == ACCESS_AMO);
  assign bank_held = access_valid_r && (access_kind_r == ACCESS_MERGE || access_kind_r == ACCESS_AMO);
  assign arb_req = bank_held ? '0 : i_req_valid;

  // Round-robin pick
  //
  // The pick is a log-depth prefix OR over the ports rather than the borrow
  // chain of fm_rr_arbiter, because request to ready is the long path here.
  function automatic logic [PORTS-1:0] set_below(logic [PORTS-1:0] bits);
    logic [PORTS-1:0] spread;
    spread = bits << 1;
    for (int span = 1; span < PORTS; span *= 2) spread = spread | (spread << span);
    return spread;
  endfunction

  assign masked_req = arb_req & priority_r;
  assign masked_gnt = masked_req & ~set_below(masked_req);
  assign plain_gnt = arb_req & ~set_below(arb_req);
  assign arb_gnt = (masked_req != '0) ? masked_gnt : plain_gnt;

  always_comb begin
    arb_gnt_index = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (arb_gnt[port]) arb_gnt_index = arb_gnt_index | PORT_W'(port);
    end
  end

  // Ports above the last grant go first next time
  always_ff @(posedge bank_clk) begin
    if (!i_rst_n) begin
      priority_r <= '1;
    end else if (granted) begin
      priority_r <= set_below(arb_gnt);
    end
  end

  assign o_gnt   = arb_gnt;
  assign granted = (arb_gnt != '0);

  // Request mux
  always_comb begin
    granted_req = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (arb_gnt[port]) granted_req = granted_req | i_req[port];
    end
  end

  always_comb begin
    unique case (granted_req.amo)
      AMO_NONE: begin
        if (!granted_req.we) granted_access = ACCESS_READ;
        else if (granted_req.be == 4'hF) granted_access = ACCESS_WRITE;
        else granted_access = ACCESS_MERGE;
      end
      AMO_LR:  granted_access = ACCESS_LR;
      AMO_SC:  granted_access = ACCESS_SC;
      default: granted_access = ACCESS_AMO;
    endcase
  end

  // Access stage
  always_ff @(posedge bank_clk) begin
    if (!i_rst_n) begin
      access_valid_r <= 1'b0;
    end else begin
      access_valid_r <= granted;
    end
  end

  // The access stage loads on every bank clock without waiting for the
  // grant OR, which would otherwise fan out to all of these flops at the end
  // of the request path. The bank clock only runs while the bank has work.
  always_ff @(posedge bank_clk) begin
    access_kind_r <= granted_access;
    access_amo_r <= granted_req.amo;
    access_be_r <= granted_req.be;
    access_wdata_r <= granted_req.wdata;
    access_row_r <= granted_req.addr[ROW_LSB+:ROW_W];
    access_hart_r <= granted_req.hart[HART_W-1:0];
    access_port_r <= arb_gnt_index;
  end

  assign o_resv_lr = access_valid_r && (access_kind_r == ACCESS_LR);
  assign o_resv_sc = access_valid_r && (access_kind_r == ACCESS_SC);
  assign o_resv_write = access_valid_r && (access_kind_r == ACCESS_WRITE ||
                                           access_kind_r == ACCESS_MERGE ||
                                           access_kind_r == ACCESS_AMO ||
                                           (access_kind_r == ACCESS_SC && i_resv_sc_ok));
  assign o_resv_hart = access_hart_r;
  assign o_resv_row = access_row_r;

  // Reply stage
  always_ff @(posedge bank_clk) begin
    if (!i_rst_n) begin
      reply_valid_r <= 1'b0;
    end else begin
      reply_valid_r <= access_valid_r;
    end
  end

  always_ff @(posedge bank_clk) begin
    if (access_valid_r) begin
      reply_kind_r <= access_kind_r;
      reply_amo_r <= access_amo_r;
      reply_be_r <= access_be_r;
      reply_wdata_r <= access_wdata_r;
      reply_row_r <= access_row_r;
      reply_port_r <= access_port_r;
      reply_sc_fail_r <= !i_resv_sc_ok;
    end
  end

  // Read-modify-write data
  function automatic logic [31:0] amo_apply(amo_e op, logic [31:0] old, logic [31:0] operand);
    logic signed_less;
    logic unsigned_less;
    logic [31:0] result;
    signed_less   = $signed(old) < $signed(operand);
    unsigned_less = old < operand;
    unique case (op)
      AMO_ADD:  result = old + operand;
      AMO_XOR:  result = old ^ operand;
      AMO_AND:  result = old & operand;
      AMO_OR:   result = old | operand;
      AMO_MIN:  result = signed_less ? old : operand;
      AMO_MAX:  result = signed_less ? operand : old;
      AMO_MINU: result = unsigned_less ? old : operand;
      AMO_MAXU: result = unsigned_less ? operand : old;
      default:  result = operand;
    endcase
    return result;
  endfunction

  always_comb begin
    if (reply_kind_r == ACCESS_AMO) begin
      merged_word = amo_apply(reply_amo_r, sram_rdata, reply_wdata_r);
    end else begin
      for (int lane = 0; lane < 4; lane++) begin
        merged_word[8*lane+:8] = reply_be_r[lane] ? reply_wdata_r[8*lane+:8] : sram_rdata[8*lane+:8];
      end
    end
  end

  // SRAM port
  //
  // The write-back of a read-modify-write owns the port in the reply cycle.
  // A failing SC leaves the SRAM idle.
  always_comb begin
    sram_req = 1'b0;
    sram_we = 1'b0;
    sram_addr = access_row_r;
    sram_wdata = access_wdata_r;
    if (reply_rmw) begin
      sram_req = 1'b1;
      sram_we = 1'b1;
      sram_addr = reply_row_r;
      sram_wdata = merged_word;
    end else if (access_valid_r) begin
      sram_req = (access_kind_r != ACCESS_SC) || i_resv_sc_ok;
      sram_we  = (access_kind_r == ACCESS_WRITE) || (access_kind_r == ACCESS_SC);
    end
    if (!i_rst_n) sram_req = 1'b0;
  end

  fm_sram_1rw #(
      .WIDTH(32),
      .DEPTH(BANK_WORDS)
  ) u_sram (
      .i_clk  (i_clk),
      .i_req  (sram_req),
      .i_we   (sram_we),
      .i_addr (sram_addr),
      .i_wdata(sram_wdata),
      .o_rdata(sram_rdata)
  );

  // Response
  assign o_rsp_valid = reply_valid_r;
  assign o_rsp_port = reply_port_r;
  assign o_rsp_rdata = (reply_kind_r == ACCESS_SC) ? {31'd0, reply_sc_fail_r} : sram_rdata;

  assign o_busy = access_valid_r || reply_valid_r;

`ifndef SYNTHESIS
  logic grant_onehot;
  assign grant_onehot = $onehot0(arb_gnt);

  // The SRAM has one port, so a write-back never meets a new access
  property p_rmw_owns_sram;
    @(posedge i_clk) disable iff (!i_rst_n) reply_rmw |-> !access_valid_r;
  endproperty
  assert property (p_rmw_owns_sram);

  property p_held_no_grant;
    @(posedge i_clk) disable iff (!i_rst_n) bank_held |-> !granted;
  endproperty
  assert property (p_held_no_grant);

  property p_grant_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) grant_onehot;
  endproperty
  assert property (p_grant_onehot);

  property p_work_conserving;
    @(posedge i_clk) disable iff (!i_rst_n) (arb_req != '0) |-> granted;
  endproperty
  assert property (p_work_conserving);

  property p_grant_requested;
    @(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req_valid) == '0;
  endproperty
  assert property (p_grant_requested);

  property p_access_follows_grant;
    @(posedge i_clk) disable iff (!i_rst_n) granted |=> access_valid_r;
  endproperty
  assert property (p_access_follows_grant);

  property p_reply_follows_access;
    @(posedge i_clk) disable iff (!i_rst_n) access_valid_r |=> reply_valid_r;
  endproperty
  assert property (p_reply_follows_access);

  property p_clock_on_with_work;
    @(posedge i_clk) disable iff (!i_rst_n)
      ((i_req_valid != '0) || access_valid_r || reply_valid_r) |-> bank_clk_en;
  endproperty
  assert property (p_clock_on_with_work);

  property p_reservation_hart_local;
    @(posedge i_clk) disable iff (!i_rst_n)
      granted && (granted_req.amo == AMO_LR || granted_req.amo == AMO_SC)
      |-> 32'(granted_req.hart) < HARTS;
  endproperty
  assert property (p_reservation_hart_local);
`endif

endmodule
