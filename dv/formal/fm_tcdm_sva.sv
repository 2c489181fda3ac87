// Crossbar response, bank and data-order checks for simulation, bound into the shared memory
module fm_tcdm_sva
  import fm_pkg::*;
#(
    parameter int PORTS = 28,
    parameter int BANKS = LARGE_BANKS,
    parameter int BANK_WORDS = LARGE_BANK_WORDS,
    localparam int BANK_W = $clog2(BANKS),
    localparam int WORD_W = BANK_W + $clog2(BANK_WORDS),
    localparam int WORDS = BANKS * BANK_WORDS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [PORTS-1:0] i_req_valid,
    input tcdm_req_t [PORTS-1:0] i_req,
    input logic [PORTS-1:0] o_req_ready,
    input logic [PORTS-1:0] o_rsp_valid,
    input tcdm_rsp_t [PORTS-1:0] o_rsp
);

  // Request decode
  logic [PORTS-1:0] accepted;
  logic [PORTS-1:0][WORD_W-1:0] req_word;
  logic [BANKS-1:0][PORTS-1:0] bank_grant;
  logic [PORTS-1:0] rmw_request;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      accepted[port] = i_req_valid[port] && o_req_ready[port];
      req_word[port] = i_req[port].addr[2+:WORD_W];
      rmw_request[port] = (i_req[port].amo != AMO_NONE && i_req[port].amo != AMO_LR &&
                           i_req[port].amo != AMO_SC) ||
          (i_req[port].amo == AMO_NONE && i_req[port].we && i_req[port].be != 4'hF);
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_grant[bank][port] = accepted[port] && (req_word[port][BANK_W-1:0] == BANK_W'(bank));
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    a_ready_needs_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_req_ready[port] |-> i_req_valid[port]);

    a_response_after_two :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        accepted[port] |-> ##2 o_rsp_valid[port]);

    a_response_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid[port] |-> $past(
        accepted[port], 2
    ));
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_one_port_per_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_grant[bank]));

    a_rmw_holds_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (bank_grant[bank] & rmw_request) != '0 |=> bank_grant[bank] == '0);
  end

  // Every word followed through our own model
  //
  // A byte is known once a store wrote it after the last reset, so SRAM
  // contents from before a reset and SC outcomes are never guessed. Requests
  // take effect in grant order.
  logic [31:0] value_r[WORDS];
  logic [3:0] known_r[WORDS];
  logic [PORTS-1:0] check_1_r;
  logic [PORTS-1:0] check_2_r;
  logic [PORTS-1:0][31:0] expect_1_r;
  logic [PORTS-1:0][31:0] expect_2_r;

  function automatic logic [31:0] amo_result(amo_e op, logic [31:0] memory, logic [31:0] operand);
    case (op)
      AMO_ADD:  return memory + operand;
      AMO_XOR:  return memory ^ operand;
      AMO_AND:  return memory & operand;
      AMO_OR:   return memory | operand;
      AMO_MIN:  return ($signed(operand) < $signed(memory)) ? operand : memory;
      AMO_MAX:  return ($signed(operand) > $signed(memory)) ? operand : memory;
      AMO_MINU: return (operand < memory) ? operand : memory;
      AMO_MAXU: return (operand > memory) ? operand : memory;
      default:  return operand;
    endcase
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int word = 0; word < WORDS; word++) known_r[word] <= 4'h0;
      check_1_r <= '0;
      check_2_r <= '0;
    end else begin
      check_2_r  <= check_1_r;
      expect_2_r <= expect_1_r;
      for (int port = 0; port < PORTS; port++) begin
        int word;
        logic [3:0] known;
        word  = int'(req_word[port]);
        known = known_r[word];
        check_1_r[port] <= 1'b0;
        if (accepted[port]) begin
          expect_1_r[port] <= value_r[word];
          if (i_req[port].amo == AMO_LR) begin
            check_1_r[port] <= known == 4'hF;
          end else if (i_req[port].amo == AMO_SC) begin
            known_r[word] <= 4'h0;
          end else if (i_req[port].amo != AMO_NONE) begin
            check_1_r[port] <= known == 4'hF;
            value_r[word]   <= amo_result(i_req[port].amo, value_r[word], i_req[port].wdata);
            known_r[word]   <= (known == 4'hF) ? 4'hF : 4'h0;
          end else if (i_req[port].we) begin
            for (int byte_index = 0; byte_index < 4; byte_index++) begin
              if (i_req[port].be[byte_index]) begin
                value_r[word][8*byte_index+:8] <= i_req[port].wdata[8*byte_index+:8];
              end
            end
            known_r[word] <= known | i_req[port].be;
          end else begin
            check_1_r[port] <= known == 4'hF;
          end
        end
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_data
    a_watched_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        check_2_r[port] |-> o_rsp[port].rdata == expect_2_r[port]);
  end

endmodule

// Bank clock gate: a closed gate must find nothing to do
module fm_tcdm_bank_sva #(
    parameter int PORTS = 28
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,
    input logic bank_clk_en,
    input logic [PORTS-1:0] arb_gnt,
    input logic access_valid_r,
    input logic reply_valid_r
);

  a_bank_gated_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !bank_clk_en && !i_test_en |-> arb_gnt == '0 && !access_valid_r && !reply_valid_r);

endmodule

module fm_tcdm_reservation_sva #(
    parameter int HARTS = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,
    input logic table_clk_en,
    input logic [HARTS-1:0] set,
    input logic [HARTS-1:0] clear
);

  a_reservation_gated_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !table_clk_en && !i_test_en |-> set == '0 && clear == '0);

endmodule

bind fm_tcdm fm_tcdm_sva #(
    .PORTS     (PORTS),
    .BANKS     (BANKS),
    .BANK_WORDS(BANK_WORDS)
) u_tcdm_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_req_valid(i_req_valid),
    .i_req      (i_req),
    .o_req_ready(o_req_ready),
    .o_rsp_valid(o_rsp_valid),
    .o_rsp      (o_rsp)
);

bind fm_tcdm_bank fm_tcdm_bank_sva #(
    .PORTS(PORTS)
) u_bank_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_test_en     (i_test_en),
    .bank_clk_en   (bank_clk_en),
    .arb_gnt       (arb_gnt),
    .access_valid_r(access_valid_r),
    .reply_valid_r (reply_valid_r)
);

bind fm_tcdm_reservation fm_tcdm_reservation_sva #(
    .HARTS(HARTS)
) u_reservation_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_test_en   (i_test_en),
    .table_clk_en(table_clk_en),
    .set         (set),
    .clear       (clear)
);
