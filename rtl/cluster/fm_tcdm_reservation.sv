// LR/SC reservation table, one word per local hart
//
// Banks report their access stage here. An LR sets its hart's entry, an SC
// clears its own hart's entry whether it succeeds or not, and any write to a
// reserved word clears every entry that holds that word. A reserved word
// lives in exactly one bank, so each entry only watches the bank it names.
module fm_tcdm_reservation
  import fm_pkg::*;
#(
    parameter int BANKS = LARGE_BANKS,
    parameter int BANK_WORDS = LARGE_BANK_WORDS,
    parameter int HARTS = LARGE_CORES,
    localparam int BANK_W = $clog2(BANKS),
    localparam int ROW_W = $clog2(BANK_WORDS),
    localparam int HART_W = (HARTS > 1) ? $clog2(HARTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input  logic [BANKS-1:0]             i_lr,
    input  logic [BANKS-1:0]             i_sc,
    input  logic [BANKS-1:0]             i_write,
    input  logic [BANKS-1:0][HART_W-1:0] i_hart,
    input  logic [BANKS-1:0][ ROW_W-1:0] i_row,
    output logic [BANKS-1:0]             o_sc_ok
);

  logic table_clk;
  logic table_clk_en;

  logic [HARTS-1:0] valid_r;
  logic [HARTS-1:0][BANK_W-1:0] bank_r;
  logic [HARTS-1:0][ROW_W-1:0] row_r;

  logic [HARTS-1:0] set;
  logic [HARTS-1:0][BANK_W-1:0] set_bank;
  logic [HARTS-1:0][ROW_W-1:0] set_row;
  logic [HARTS-1:0] clear;

  // SC check
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      o_sc_ok[bank] = 1'b0;
      for (int hart = 0; hart < HARTS; hart++) begin
        if (i_hart[bank] == HART_W'(hart) && valid_r[hart] && bank_r[hart] == BANK_W'(bank) &&
            row_r[hart] == i_row[bank]) begin
          o_sc_ok[bank] = 1'b1;
        end
      end
    end
  end

  // Set and clear per hart
  always_comb begin
    for (int hart = 0; hart < HARTS; hart++) begin
      set[hart] = 1'b0;
      set_bank[hart] = '0;
      set_row[hart] = '0;
      clear[hart] = i_write[bank_r[hart]] && (i_row[bank_r[hart]] == row_r[hart]);
      for (int bank = 0; bank < BANKS; bank++) begin
        if (i_hart[bank] == HART_W'(hart)) begin
          if (i_lr[bank]) begin
            set[hart] = 1'b1;
            set_bank[hart] = BANK_W'(bank);
            set_row[hart] = i_row[bank];
          end
          if (i_sc[bank]) clear[hart] = 1'b1;
        end
      end
    end
  end

  assign table_clk_en = (i_lr != '0) || (i_sc != '0) || (i_write != '0) || !i_rst_n;

  fm_clock_gate u_clock_gate (
      .i_clk    (i_clk),
      .i_en     (table_clk_en),
      .i_test_en(i_test_en),
      .o_clk    (table_clk)
  );

  // A new LR wins over a write in another bank that hits the old word
  always_ff @(posedge table_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int hart = 0; hart < HARTS; hart++) begin
        if (set[hart]) valid_r[hart] <= 1'b1;
        else if (clear[hart]) valid_r[hart] <= 1'b0;
      end
    end
  end

  always_ff @(posedge table_clk) begin
    for (int hart = 0; hart < HARTS; hart++) begin
      if (set[hart]) begin
        bank_r[hart] <= set_bank[hart];
        row_r[hart]  <= set_row[hart];
      end
    end
  end

`ifndef SYNTHESIS
  // Each hart has one scalar port, so it sets at most one entry per cycle
  for (genvar hart = 0; hart < HARTS; hart++) begin : g_assert
    logic [BANKS-1:0] lr_of_hart;
    logic [BANKS-1:0] sc_of_hart;
    logic one_op;

    always_comb begin
      for (int bank = 0; bank < BANKS; bank++) begin
        lr_of_hart[bank] = i_lr[bank] && (i_hart[bank] == HART_W'(hart));
        sc_of_hart[bank] = i_sc[bank] && (i_hart[bank] == HART_W'(hart));
      end
    end

    assign one_op = $onehot0(lr_of_hart | sc_of_hart);

    property p_one_reservation_op;
      @(posedge i_clk) disable iff (!i_rst_n) one_op;
    endproperty
    assert property (p_one_reservation_op);
  end

  property p_clock_on_with_event;
    @(posedge i_clk) disable iff (!i_rst_n) ((i_lr | i_sc | i_write) != '0) |-> table_clk_en;
  endproperty
  assert property (p_clock_on_with_event);
`endif

endmodule
