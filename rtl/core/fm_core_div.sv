// Radix-2 restoring divider for DIV, DIVU, REM and REMU
//
// One cycle takes the magnitudes, 32 cycles produce one quotient bit each,
// and one cycle restores the signs. Division by zero falls out of the loop
// as an all-ones quotient and the dividend as remainder, so we only keep the
// quotient sign from being applied to it.
module fm_core_div (
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_valid,
    input  logic        i_advance,
    input  logic        i_kill,
    input  logic [ 1:0] i_funct,
    input  logic [31:0] i_a,
    input  logic [31:0] i_b,
    output logic        o_ready,
    output logic [31:0] o_result,
    output logic        o_busy
);

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_LOOP,
    DIV_SIGN,
    DIV_DONE
  } div_state_e;

  div_state_e state_r;
  logic [5:0] count_r;
  logic [31:0] remainder_r;
  logic [31:0] quotient_r;
  logic [31:0] divisor_r;
  logic negate_quotient_r;
  logic negate_remainder_r;
  logic want_remainder_r;
  logic [31:0] result_r;

  logic is_signed;
  logic a_negative;
  logic b_negative;
  logic [32:0] shifted;
  logic [32:0] difference;

  assign is_signed = !i_funct[0];
  assign a_negative = is_signed && i_a[31];
  assign b_negative = is_signed && i_b[31];

  assign shifted = {remainder_r, quotient_r[31]};
  assign difference = shifted - {1'b0, divisor_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      state_r <= DIV_IDLE;
    end else begin
      unique case (state_r)
        DIV_IDLE: if (i_valid) state_r <= DIV_LOOP;
        DIV_LOOP: if (count_r == 6'd31) state_r <= DIV_SIGN;
        DIV_SIGN: state_r <= DIV_DONE;
        default:  if (i_advance) state_r <= DIV_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    unique case (state_r)
      DIV_IDLE: begin
        count_r <= '0;
        remainder_r <= '0;
        quotient_r <= a_negative ? -i_a : i_a;
        divisor_r <= b_negative ? -i_b : i_b;
        negate_quotient_r <= (a_negative != b_negative) && (i_b != '0);
        negate_remainder_r <= a_negative;
        want_remainder_r <= i_funct[1];
      end
      DIV_LOOP: begin
        count_r <= count_r + 6'd1;
        if (!difference[32]) begin
          remainder_r <= difference[31:0];
          quotient_r  <= {quotient_r[30:0], 1'b1};
        end else begin
          remainder_r <= shifted[31:0];
          quotient_r  <= {quotient_r[30:0], 1'b0};
        end
      end
      DIV_SIGN: begin
        if (want_remainder_r) begin
          result_r <= negate_remainder_r ? -remainder_r : remainder_r;
        end else begin
          result_r <= negate_quotient_r ? -quotient_r : quotient_r;
        end
      end
      default: ;
    endcase
  end

  assign o_ready  = (state_r == DIV_DONE);
  assign o_result = result_r;
  assign o_busy   = (state_r != DIV_IDLE);

`ifndef SYNTHESIS
  property p_done_needs_valid;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r != DIV_IDLE) |-> i_valid;
  endproperty
  assert property (p_done_needs_valid);
`endif

endmodule
