// Integer register file, two read and two write ports
//
// Port A is write-back and port B is the late load return. The core never
// writes one register from both ports in one cycle.
module fm_core_regfile (
    input logic i_clk,

    input  logic [ 4:0] i_raddr1,
    output logic [31:0] o_rdata1,
    input  logic [ 4:0] i_raddr2,
    output logic [31:0] o_rdata2,

    input logic        i_we_a,
    input logic [ 4:0] i_waddr_a,
    input logic [31:0] i_wdata_a,
    input logic        i_we_b,
    input logic [ 4:0] i_waddr_b,
    input logic [31:0] i_wdata_b
);

  logic [31:0] registers_r[1:31];

  for (genvar index = 1; index < 32; index++) begin : g_register
    always_ff @(posedge i_clk) begin
      if (i_we_a && i_waddr_a == 5'(index)) begin
        registers_r[index] <= i_wdata_a;
      end else if (i_we_b && i_waddr_b == 5'(index)) begin
        registers_r[index] <= i_wdata_b;
      end
    end
  end

  assign o_rdata1 = (i_raddr1 == 5'd0) ? 32'd0 : registers_r[i_raddr1];
  assign o_rdata2 = (i_raddr2 == 5'd0) ? 32'd0 : registers_r[i_raddr2];

`ifndef SYNTHESIS
  property p_single_writer;
    @(posedge i_clk) !(i_we_a && i_we_b && i_waddr_a == i_waddr_b && i_waddr_a != 5'd0);
  endproperty
  assert property (p_single_writer);
`endif

endmodule
