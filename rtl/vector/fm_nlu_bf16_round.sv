// BF16 rounding back end of the non-linear unit, NLU stage 8
//
// The value is (-1)^sign x magnitude x 2^(exponent - 127), with the bias
// already added to the scale in stage 7. We round the magnitude to eight
// significant bits, ties to even, and judge overflow and tininess on the
// rounded exponent. The result is an FP32 pattern with its low half zero.
module fm_nlu_bf16_round
  import fm_pkg::*;
(
    input logic               i_sign,
    input logic        [31:0] i_magnitude,
    input logic signed [ 9:0] i_exponent,

    output logic [31:0] o_result
);

  localparam int SIGNIFICANT = 8;
  localparam logic signed [9:0] EXPONENT_INFINITE = 10'sd255;

  logic [4:0] lead;
  logic [31:0] normalized;
  logic [SIGNIFICANT-1:0] kept;
  logic round_bit;
  logic sticky;
  logic round_up;
  logic [SIGNIFICANT:0] rounded;
  logic carry;
  logic signed [9:0] exponent_low;
  logic signed [9:0] exponent_high;
  logic signed [9:0] exponent;

  // Normalize to bit 31
  assign lead = leading_one(i_magnitude);
  assign normalized = i_magnitude << ~lead;

  // Round to nearest, ties to even
  assign kept = normalized[31:24];
  assign round_bit = normalized[23];
  assign sticky = (normalized[22:0] != '0);
  assign round_up = round_bit && (sticky || kept[0]);
  assign rounded = {1'b0, kept} + (SIGNIFICANT + 1)'(round_up);
  assign carry = rounded[SIGNIFICANT];

  // Exponent after rounding
  assign exponent_low = i_exponent + 10'(lead);
  assign exponent_high = exponent_low + 10'sd1;
  assign exponent = carry ? exponent_high : exponent_low;

  always_comb begin
    if (i_magnitude == '0 || exponent <= 10'sd0) begin
      o_result = {i_sign, 31'd0};
    end else if (exponent >= EXPONENT_INFINITE) begin
      o_result = {i_sign, 8'hFF, 23'd0};
    end else begin
      o_result = {i_sign, exponent[7:0], rounded[SIGNIFICANT-2:0], 16'd0};
    end
  end

endmodule
