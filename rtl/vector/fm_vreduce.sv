// Reduction tree across lanes, one combining level per stage
module fm_vreduce
  import fm_pkg::*;
  import fm_vector_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                             i_valid,
    input red_op_e                          i_op,
    input ew_e                              i_out_ew,
    input logic                             i_signed,
    input logic    [  LANES-1:0][3:0][31:0] i_acc,
    input logic    [       31:0]            i_scalar,
    input logic    [SB_ID_W-1:0]            i_id,
    input logic    [        4:0]            i_vd,

    // The result may be written in the current cycle
    input logic i_slot,

    output logic               o_valid,
    output logic [       31:0] o_result,
    output ew_e                o_out_ew,
    output logic [SB_ID_W-1:0] o_id,
    output logic [        4:0] o_vd
);

  localparam int VALUES = 4 * LANES;
  localparam int LEVELS = $clog2(VALUES);

  typedef struct packed {
    red_op_e            op;
    ew_e                out_ew;
    logic [31:0]        scalar;
    logic [SB_ID_W-1:0] id;
    logic [4:0]         vd;
  } context_t;

  // Level k holds VALUES >> k partial results, the last stage adds the scalar
  logic [LEVELS:0] valid_r;
  context_t context_r[LEVELS+1];
  logic [VALUES-1:0][31:0] level_r[LEVELS+1];
  logic [31:0] result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LEVELS-1:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      context_r[0] <= '{
          op: i_op,
          out_ew: i_out_ew,
          scalar: red_extend(i_scalar, i_out_ew, i_signed),
          id: i_id,
          vd: i_vd
      };
      for (int lane = 0; lane < LANES; lane++) begin
        for (int slot = 0; slot < 4; slot++) level_r[0][4*lane+slot] <= i_acc[lane][slot];
      end
    end
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    always_ff @(posedge i_clk) begin
      if (valid_r[level-1]) begin
        context_r[level] <= context_r[level-1];
        level_r[level]   <= '0;
        for (int pair = 0; pair < (VALUES >> level); pair++) begin
          level_r[level][pair] <= red_combine(context_r[level-1].op, level_r[level-1][2*pair],
                                              level_r[level-1][2*pair+1]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[LEVELS]) begin
      result_r <= red_combine(context_r[LEVELS].op, level_r[LEVELS][0], context_r[LEVELS].scalar);
    end
  end

  // The result register belongs to the stage after the last level
  logic result_valid_r;
  ew_e result_ew_r;
  logic [SB_ID_W-1:0] result_id_r;
  logic [4:0] result_vd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= valid_r[LEVELS];
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[LEVELS]) begin
      result_ew_r <= context_r[LEVELS].out_ew;
      result_id_r <= context_r[LEVELS].id;
      result_vd_r <= context_r[LEVELS].vd;
    end
  end

  // A result whose write cycle was taken, by another pipe or by the late
  // result of the reduction before, waits one cycle in a register of its own
  logic late;
  logic late_valid_r;
  logic [31:0] late_result_r;
  ew_e late_ew_r;
  logic [SB_ID_W-1:0] late_id_r;
  logic [4:0] late_vd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_valid_r <= 1'b0;
    end else begin
      late_valid_r <= result_valid_r && late;
    end
  end

  always_ff @(posedge i_clk) begin
    if (result_valid_r && late) begin
      late_result_r <= result_r;
      late_ew_r <= result_ew_r;
      late_id_r <= result_id_r;
      late_vd_r <= result_vd_r;
    end
  end

  assign late = !i_slot || late_valid_r;
  assign o_valid = (result_valid_r && !late) || late_valid_r;
  assign o_result = late_valid_r ? late_result_r : result_r;
  assign o_out_ew = late_valid_r ? late_ew_r : result_ew_r;
  assign o_id = late_valid_r ? late_id_r : result_id_r;
  assign o_vd = late_valid_r ? late_vd_r : result_vd_r;

`ifndef SYNTHESIS
  // The bank arbiter booked the cycle after a taken one
  property p_late_in_slot;
    @(posedge i_clk) disable iff (!i_rst_n) late_valid_r |-> i_slot;
  endproperty
  assert property (p_late_in_slot);
`endif

endmodule
