// Sequential multiplier, one 17x17 signed partial product per cycle
//
// MUL takes three cycles in execute and MULH, MULHSU and MULHU four. In its
// last cycle the unit hands over the accumulated sum and the last partial
// product, and the memory stage adds the two. The strided vector range check
// borrows the unit for (vl - 1) * stride, which needs two products because vl
// fits in 16 bits. If execute cannot advance in the last cycle, the outputs
// are parked until it does.
module fm_core_mul (
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_valid,
    input  logic        i_advance,
    input  logic        i_kill,
    input  logic [ 1:0] i_funct,
    input  logic        i_stride,
    input  logic [31:0] i_a,
    input  logic [31:0] i_b,
    output logic        o_ready,
    output logic [63:0] o_sum,
    output logic [33:0] o_product,
    output logic        o_busy
);

  localparam logic [1:0] FUNCT_MUL = 2'b00;
  localparam logic [1:0] FUNCT_MULH = 2'b01;

  logic [1:0] step_r;
  logic parked_r;
  logic [63:0] sum_r;
  logic [33:0] product_r;
  logic a_signed;
  logic b_signed;
  logic [1:0] last_step;
  logic last;
  logic running;
  logic signed [16:0] factor_a;
  logic signed [16:0] factor_b;
  logic signed [33:0] product;
  logic [63:0] product_wide;
  logic [63:0] sum;

  assign a_signed = i_stride || (i_funct == FUNCT_MULH) || (i_funct == 2'b10);
  assign b_signed = !i_stride && (i_funct == FUNCT_MULH);
  assign last_step = i_stride ? 2'd1 : (i_funct == FUNCT_MUL) ? 2'd2 : 2'd3;
  assign running = i_valid && !parked_r;
  assign last = running && (step_r == last_step);

  // Partial product of this step
  always_comb begin
    logic high_a;
    logic high_b;
    unique case (step_r)
      2'd0: {high_a, high_b} = 2'b00;
      2'd1: {high_a, high_b} = i_stride ? 2'b10 : 2'b01;
      2'd2: {high_a, high_b} = 2'b10;
      default: {high_a, high_b} = 2'b11;
    endcase
    factor_a = high_a ? {a_signed & i_a[31], i_a[31:16]} : {1'b0, i_a[15:0]};
    factor_b = high_b ? {b_signed & i_b[31], i_b[31:16]} : {1'b0, i_b[15:0]};
  end

  assign product = factor_a * factor_b;

  // The previous product enters the sum unshifted after the first step
  assign product_wide = {{30{product_r[33]}}, product_r};
  assign sum = (step_r == 2'd1) ? product_wide : sum_r + (product_wide << 16);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      step_r   <= '0;
      parked_r <= 1'b0;
    end else if (parked_r) begin
      if (i_advance) parked_r <= 1'b0;
    end else if (running) begin
      if (last) begin
        step_r   <= '0;
        parked_r <= !i_advance;
      end else begin
        step_r <= step_r + 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (running) begin
      product_r <= product;
      if (step_r != 2'd0) sum_r <= sum;
    end
  end

  assign o_ready = last || parked_r;
  assign o_sum = parked_r ? sum_r : sum;
  assign o_product = parked_r ? product_r : product;
  assign o_busy = (step_r != 2'd0) || parked_r;

`ifndef SYNTHESIS
  property p_parked_needs_valid;
    @(posedge i_clk) disable iff (!i_rst_n) parked_r |-> i_valid;
  endproperty
  assert property (p_parked_needs_valid);
`endif

endmodule
