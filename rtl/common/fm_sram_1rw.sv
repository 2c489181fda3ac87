// One-port RAM wrapper
//
// Read data appears the cycle after a read and holds until the next read.
// With FM_ASAP7_MACROS defined, arrays over 4096 bits are built from the
// ASAP7 fakeram macros. Contents are never reset.
module fm_sram_1rw #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_req,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef FM_ASAP7_MACROS
  localparam bit USE_256X32 = (WIDTH == 32) && (DEPTH % 256 == 0) && (WIDTH * DEPTH > 4096);
  localparam bit USE_256X128 = (WIDTH == 128) && (DEPTH == 256);
  localparam bit USE_2048X39 = (WIDTH % 32 == 0) && (DEPTH % 2048 == 0);
`else
  localparam bit USE_256X32 = 1'b0;
  localparam bit USE_256X128 = 1'b0;
  localparam bit USE_2048X39 = 1'b0;
`endif

  if (USE_256X32) begin : g_256x32
    localparam int ROWS = DEPTH / 256;
    logic [ROWS-1:0][31:0] row_rdata;
    logic [ADDR_W-1:0] addr_r;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      fakeram7_256x32 u_macro (
          .clk    (i_clk),
          .ce_in  (i_req && (i_addr[ADDR_W-1:8] == row)),
          .we_in  (i_we),
          .addr_in(i_addr[7:0]),
          .wd_in  (i_wdata),
          .rd_out (row_rdata[row])
      );
    end

    always_ff @(posedge i_clk) begin
      if (i_req && !i_we) addr_r <= i_addr;
    end

    assign o_rdata = row_rdata[addr_r[ADDR_W-1:8]];

  end else if (USE_256X128) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk    (i_clk),
        .ce_in  (i_req),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );

  end else if (USE_2048X39) begin : g_2048x39
    // Each macro stores 32 data bits, leaving seven spare bits per word
    localparam int COLUMNS = WIDTH / 32;
    localparam int ROWS = DEPTH / 2048;
    logic [ROWS-1:0][WIDTH-1:0] row_rdata;
    logic [ADDR_W-1:0] addr_r;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [38:0] macro_rdata;

        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (i_req && (i_addr >> 11) == row),
            .we_in  (i_we),
            .addr_in(i_addr[10:0]),
            .wd_in  ({7'd0, i_wdata[column*32+:32]}),
            .rd_out (macro_rdata)
        );

        assign row_rdata[row][column*32+:32] = macro_rdata[31:0];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_req && !i_we) addr_r <= i_addr;
    end

    if (ROWS == 1) begin : g_one_row
      assign o_rdata = row_rdata[0];
    end else begin : g_rows
      assign o_rdata = row_rdata[addr_r[ADDR_W-1:11]];
    end

  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_req) begin
        if (i_we) mem[i_addr] <= i_wdata;
        else o_rdata <= mem[i_addr];
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "fm_sram_1rw depth must be a power of two");
  end
`endif

endmodule
