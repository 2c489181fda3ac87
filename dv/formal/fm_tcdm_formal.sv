// Shared memory with three ports and two banks of sixteen words
//
// The crossbar must answer every accepted request exactly two cycles later on
// the same port, grant one port per bank per cycle and give a read-modify-write
// its bank for the following cycle too. With CHECK_DATA set we also follow one
// symbolic word through a model of our own and compare every read and AMO
// response to that word with it, which catches swapped responses and any
// access that slips into a read-modify-write.
module fm_tcdm_formal
  import fm_pkg::*;
#(
    parameter bit CHECK_DATA = 1'b1,
    localparam int PORTS = 3,
    localparam int BANKS = 2,
    localparam int BANK_WORDS = 16,
    localparam int HARTS = 2,
    localparam int BANK_W = $clog2(BANKS),
    localparam int WORD_W = BANK_W + $clog2(BANK_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,
    input logic [PORTS-1:0] i_req_valid,
    input tcdm_req_t [PORTS-1:0] i_req,
    input logic [WORD_W-1:0] i_watch_word,
    input logic [31:0] i_other_rows
);

  logic [WORD_W-BANK_W-1:0] watch_row;
  logic [PORTS-1:0] req_ready;
  logic [PORTS-1:0] rsp_valid;
  tcdm_rsp_t [PORTS-1:0] rsp;
  logic busy;

  fm_tcdm #(
      .PORTS     (PORTS),
      .BANKS     (BANKS),
      .BANK_WORDS(BANK_WORDS),
      .HARTS     (HARTS)
  ) u_tcdm (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req_valid(i_req_valid),
      .i_req      (i_req),
      .o_req_ready(req_ready),
      .o_rsp_valid(rsp_valid),
      .o_rsp      (rsp),
      .i_test_en  (i_test_en),
      .o_busy     (busy)
  );

  assign watch_row = i_watch_word[WORD_W-1:BANK_W];

  // Reset seen
  `include "fm_reset_first.svh"

  // Request decode
  logic [PORTS-1:0] accepted;
  logic [PORTS-1:0][WORD_W-1:0] req_word;
  logic [BANKS-1:0][PORTS-1:0] bank_grant;
  logic [PORTS-1:0] rmw_request;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      accepted[port] = i_req_valid[port] && req_ready[port];
      req_word[port] = i_req[port].addr[2+:WORD_W];
      rmw_request[port] = (i_req[port].amo != AMO_NONE && i_req[port].amo != AMO_LR &&
                           i_req[port].amo != AMO_SC) ||
          (i_req[port].amo == AMO_NONE && i_req[port].we && i_req[port].be != 4'hF);
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_grant[bank][port] = accepted[port] && (req_word[port][BANK_W-1:0] == BANK_W'(bank));
      end
    end
  end

  // Request rules
  for (genvar port = 0; port < PORTS; port++) begin : g_request_rule
    a_amo_defined :
    assume property (@(posedge i_clk) !i_req_valid[port] || i_req[port].amo <= AMO_MAXU);

    a_reserving_hart_local :
    assume property (@(posedge i_clk) !i_req_valid[port] ||
                     (i_req[port].amo != AMO_LR && i_req[port].amo != AMO_SC) ||
                     32'(i_req[port].hart) < HARTS);
  end

  // Response pipeline and bank hold
  logic [PORTS-1:0] stage1_valid_r;
  logic [PORTS-1:0] stage2_valid_r;
  logic [BANKS-1:0] rmw_granted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= '0;
      stage2_valid_r <= '0;
      rmw_granted_r  <= '0;
    end else begin
      stage1_valid_r <= accepted;
      stage2_valid_r <= stage1_valid_r;
      for (int bank = 0; bank < BANKS; bank++) begin
        rmw_granted_r[bank] <= (bank_grant[bank] & rmw_request) != '0;
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    a_ready_needs_valid :
    assert property (@(posedge i_clk) !reset_seen_r || !req_ready[port] || i_req_valid[port]);

    a_one_response_after_two :
    assert property (@(posedge i_clk) !reset_seen_r || !i_rst_n ||
                     rsp_valid[port] == stage2_valid_r[port]);
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic gate_open;

    a_one_port_per_bank :
    assert property (@(posedge i_clk) !reset_seen_r || (bank_grant[bank] & (bank_grant[bank] - 1'b1)) == '0);

    a_rmw_holds_bank :
    assert property (@(posedge i_clk) !reset_seen_r || !i_rst_n || !rmw_granted_r[bank] ||
                     bank_grant[bank] == '0);

    // A closed bank gate must find no grant and an empty pipeline, because
    // those are the only writes
    assign gate_open = u_tcdm.g_bank[bank].u_bank.bank_clk_en || i_test_en;

    a_bank_gated_idle :
    assert property (@(posedge i_clk) !reset_seen_r || gate_open ||
                     (u_tcdm.g_bank[bank].u_bank.arb_gnt == '0 &&
                      !u_tcdm.g_bank[bank].u_bank.access_valid_r &&
                      !u_tcdm.g_bank[bank].u_bank.reply_valid_r));
  end

  a_reservation_gated_idle :
  assert property (@(posedge i_clk) !reset_seen_r || u_tcdm.u_reservation.table_clk_en ||
                   i_test_en || (u_tcdm.u_reservation.set == '0 &&
                                 u_tcdm.u_reservation.clear == '0));

  // One word followed through our own model
  if (CHECK_DATA) begin : g_data
    logic [WORD_W-1:0] watch_r;
    logic started_r = 1'b0;
    logic known_r;
    logic [31:0] value_r;
    logic [PORTS-1:0] watch_grant;
    logic [PORTS-1:0] stage1_check_r;
    logic [PORTS-1:0] stage2_check_r;
    logic [PORTS-1:0][31:0] stage1_expect_r;
    logic [PORTS-1:0][31:0] stage2_expect_r;
    logic [31:0] value_nxt;
    logic known_nxt;
    logic [PORTS-1:0] write_1_r;
    logic [PORTS-1:0] rmw_request_1_r;
    logic [PORTS-1:0] rmw_2_r;
    logic [PORTS-1:0] full_1_r;
    logic [31:0] stored;
    logic [31:0] access_wdata;
    logic [31:0] merged;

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
      watch_r   <= i_watch_word;
      started_r <= 1'b1;
    end

    a_watch_fixed :
    assume property (@(posedge i_clk) !started_r || i_watch_word == watch_r);

    always_comb begin
      for (int port = 0; port < PORTS; port++) begin
        watch_grant[port] = accepted[port] && (req_word[port] == i_watch_word);
      end
    end

    // The word is unknown after reset until a full-word store lands, and
    // LR and SC stay away from it because their outcome lives in the
    // reservation table.
    for (genvar port = 0; port < PORTS; port++) begin : g_watch_rule
      logic to_watch;

      assign to_watch = i_req_valid[port] && (req_word[port] == i_watch_word);

      a_first_store_full :
      assume property (@(posedge i_clk) !to_watch || known_r ||
                       (i_req[port].we && i_req[port].be == 4'hF && i_req[port].amo == AMO_NONE));

      a_no_reservation_on_watch :
      assume property (@(posedge i_clk) !to_watch ||
                       (i_req[port].amo != AMO_LR && i_req[port].amo != AMO_SC));
    end

    always_comb begin
      value_nxt = value_r;
      known_nxt = known_r;
      for (int port = 0; port < PORTS; port++) begin
        if (watch_grant[port]) begin
          if (i_req[port].amo != AMO_NONE) begin
            value_nxt = amo_result(i_req[port].amo, value_r, i_req[port].wdata);
          end else if (i_req[port].we) begin
            for (int byte_index = 0; byte_index < 4; byte_index++) begin
              if (i_req[port].be[byte_index]) begin
                value_nxt[8*byte_index+:8] = i_req[port].wdata[8*byte_index+:8];
              end
            end
            if (i_req[port].be == 4'hF) known_nxt = 1'b1;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        known_r <= 1'b0;
        stage1_check_r <= '0;
        stage2_check_r <= '0;
        write_1_r <= '0;
        rmw_2_r <= '0;
        full_1_r <= '0;
      end else begin
        known_r <= known_nxt;
        stage2_check_r <= stage1_check_r;
        rmw_2_r <= write_1_r & rmw_request_1_r;
        for (int port = 0; port < PORTS; port++) begin
          write_1_r[port] <= watch_grant[port] && (i_req[port].amo != AMO_NONE || i_req[port].we);
          full_1_r[port] <= watch_grant[port] && i_req[port].amo == AMO_NONE && i_req[port].we &&
              i_req[port].be == 4'hF;
          stage1_check_r[port] <= watch_grant[port] && known_r &&
              (i_req[port].amo != AMO_NONE || !i_req[port].we);
        end
      end
      value_r <= value_nxt;
      rmw_request_1_r <= rmw_request;
      stage1_expect_r <= {PORTS{value_r}};
      stage2_expect_r <= stage1_expect_r;
    end

    // Once nothing is on its way to the RAM, the stored row holds our value.
    // The two helpers below say what is on its way, so that k-induction need
    // not look back over a chain of back-to-back read-modify-writes.
    assign stored = i_watch_word[0] ? u_tcdm.g_bank[1].u_bank.u_sram.watched_r :
        u_tcdm.g_bank[0].u_bank.u_sram.watched_r;
    assign access_wdata = i_watch_word[0] ? u_tcdm.g_bank[1].u_bank.access_wdata_r :
        u_tcdm.g_bank[0].u_bank.access_wdata_r;
    assign merged = i_watch_word[0] ? u_tcdm.g_bank[1].u_bank.merged_word :
        u_tcdm.g_bank[0].u_bank.merged_word;

    a_started :
    assert property (@(posedge i_clk) !reset_seen_r || started_r);

    a_stored_matches :
    assert property (@(posedge i_clk) !reset_seen_r || !known_r || write_1_r != '0 ||
                     rmw_2_r != '0 || stored == value_r);

    a_full_write_matches :
    assert property (@(posedge i_clk) !reset_seen_r || !known_r || full_1_r == '0 ||
                     access_wdata == value_r);

    a_merge_matches :
    assert property (@(posedge i_clk) !reset_seen_r || !known_r || rmw_2_r == '0 ||
                     merged == value_r);

    for (genvar port = 0; port < PORTS; port++) begin : g_check
      a_watched_data :
      assert property (@(posedge i_clk) !reset_seen_r || !i_rst_n || !stage2_check_r[port] ||
                       rsp[port].rdata == stage2_expect_r[port]);
    end
  end

endmodule
