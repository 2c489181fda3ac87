// Behavioural views of the ASAP7 fakeram macros for netlist simulation
//
// We model the macros ourselves because the platform models OR new data into
// old on a write and give the register file a one-port interface that does
// not match its Liberty pins. Read data appears the cycle after a read and
// holds until the next read, as the wrapper expects. Contents start unknown.

module fm_fakeram_1rw #(
    parameter int BITS  = 32,
    parameter int DEPTH = 256,
    parameter int ADDR  = 8
) (
    input                 clk,
    input                 ce_in,
    input                 we_in,
    input      [ADDR-1:0] addr_in,
    input      [BITS-1:0] wd_in,
    output reg [BITS-1:0] rd_out
);
  reg [BITS-1:0] mem[DEPTH];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end
endmodule

module fakeram7_256x32 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [31:0] wd_in,
    output [31:0] rd_out
);
  fm_fakeram_1rw #(
      .BITS (32),
      .DEPTH(256),
      .ADDR (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_2048x39 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [10:0] addr_in,
    input  [38:0] wd_in,
    output [38:0] rd_out
);
  fm_fakeram_1rw #(
      .BITS (39),
      .DEPTH(2048),
      .ADDR (11)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram_256x128 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [127:0] wd_in,
    output [127:0] rd_out
);
  fm_fakeram_1rw #(
      .BITS (128),
      .DEPTH(256),
      .ADDR (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

// A read and a write of one row in the same cycle return the old contents
module fakeregfile_128x64 (
    input             wclk,
    input             wen_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    input             rclk,
    input             ren_in,
    input      [ 6:0] raddr_in,
    output reg [63:0] rdata_out
);
  reg [63:0] mem[128];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end
endmodule
