// Branch history table of two-bit counters, indexed by the halfword PC
module fm_core_bht #(
    parameter  int ENTRIES = 64,
    localparam int INDEX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [INDEX_W-1:0] i_lookup_index,
    output logic               o_predict_taken,

    input logic               i_update,
    input logic [INDEX_W-1:0] i_update_index,
    input logic               i_update_taken
);

  logic [1:0] counters_r[ENTRIES];

  assign o_predict_taken = counters_r[i_lookup_index][1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) counters_r[entry] <= 2'b01;
    end else if (i_update) begin
      if (i_update_taken && counters_r[i_update_index] != 2'b11) begin
        counters_r[i_update_index] <= counters_r[i_update_index] + 2'd1;
      end else if (!i_update_taken && counters_r[i_update_index] != 2'b00) begin
        counters_r[i_update_index] <= counters_r[i_update_index] - 2'd1;
      end
    end
  end

endmodule
