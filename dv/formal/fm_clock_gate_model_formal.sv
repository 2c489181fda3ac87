// Two clock gates in series against plain clock enables
//
// The flops behind the gates must load exactly when a clock-enabled flop on
// the free clock would, which checks the gated-clock model the other proofs
// rely on.
module fm_clock_gate_model_formal (
    input logic       i_clk,
    input logic       i_outer_en,
    input logic       i_inner_en,
    input logic       i_test_en,
    input logic [3:0] i_data
);

  logic outer_clk;
  logic inner_clk;
  logic [3:0] outer_r;
  logic [3:0] inner_r;

  fm_clock_gate u_outer_gate (
      .i_clk    (i_clk),
      .i_en     (i_outer_en),
      .i_test_en(i_test_en),
      .o_clk    (outer_clk)
  );

  fm_clock_gate u_inner_gate (
      .i_clk    (outer_clk),
      .i_en     (i_inner_en),
      .i_test_en(i_test_en),
      .o_clk    (inner_clk)
  );

  always_ff @(posedge outer_clk) outer_r <= i_data;

  always_ff @(posedge inner_clk) inner_r <= i_data;

  // Reference flops with clock enables
  logic outer_load;
  logic inner_load;
  logic [3:0] outer_expect_r;
  logic [3:0] inner_expect_r;
  logic outer_known_r = 1'b0;
  logic inner_known_r = 1'b0;

  assign outer_load = i_outer_en || i_test_en;
  assign inner_load = outer_load && (i_inner_en || i_test_en);

  always_ff @(posedge i_clk) begin
    if (outer_load) begin
      outer_expect_r <= i_data;
      outer_known_r  <= 1'b1;
    end
    if (inner_load) begin
      inner_expect_r <= i_data;
      inner_known_r  <= 1'b1;
    end
  end

  a_outer_loads_on_enable :
  assert property (@(posedge i_clk) !outer_known_r || outer_r == outer_expect_r);

  a_inner_loads_on_both_enables :
  assert property (@(posedge i_clk) !inner_known_r || inner_r == inner_expect_r);

endmodule
