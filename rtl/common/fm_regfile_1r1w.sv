// One-read, one-write register file wrapper
//
// Read data appears the cycle after a read. A read and a write to the same
// row in one cycle return the old contents. With FM_ASAP7_MACROS defined,
// arrays over 4096 bits are tiled from fakeregfile_128x64.
module fm_regfile_1r1w #(
    parameter int WIDTH = 128,
    parameter int DEPTH = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef FM_ASAP7_MACROS
  localparam bit USE_128X64 = (WIDTH % 64 == 0) && (DEPTH % 128 == 0) && (WIDTH * DEPTH > 4096);
`else
  localparam bit USE_128X64 = 1'b0;
`endif

  if (USE_128X64) begin : g_128x64
    localparam int COLUMNS = WIDTH / 64;
    localparam int ROWS = DEPTH / 128;
    logic [ROWS-1:0][WIDTH-1:0] row_rdata;
    logic [ADDR_W-1:0] raddr_r;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (i_we && (ADDR_W == 7 || i_waddr[ADDR_W-1:7] == row)),
            .waddr_in (i_waddr[6:0]),
            .wdata_in (i_wdata[column*64+:64]),
            .wmask_in ({64{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (i_re && (ADDR_W == 7 || i_raddr[ADDR_W-1:7] == row)),
            .raddr_in (i_raddr[6:0]),
            .rdata_out(row_rdata[row][column*64+:64])
        );
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) raddr_r <= i_raddr;
    end

    if (ROWS == 1) begin : g_one_row
      assign o_rdata = row_rdata[0];
    end else begin : g_rows
      assign o_rdata = row_rdata[raddr_r[ADDR_W-1:7]];
    end

  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) mem[i_waddr] <= i_wdata;
    end

    always_ff @(posedge i_clk) begin
      if (i_re) o_rdata <= mem[i_raddr];
    end
  end

endmodule
