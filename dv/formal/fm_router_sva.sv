// Router credit, framing and gating checks for simulation, bound into fm_router
module fm_router_sva
  import fm_pkg::*;
#(
    parameter int VC_DEPTH = 4,
    localparam int COUNT_W = $clog2(VC_DEPTH + 1),
    localparam int INPUTS = NUM_PORTS * NUM_VCS,
    localparam int INPUT_W = $clog2(INPUTS),
    localparam int VC_W = $clog2(NUM_VCS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,
    input flit_t [NUM_PORTS-1:0] i_flit,
    input credit_t [NUM_PORTS-1:0] o_credit,
    input flit_t [NUM_PORTS-1:0] o_flit,
    input credit_t [NUM_PORTS-1:0] i_credit,
    input logic active,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0] count_r,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0] count_nxt,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0] credit_r,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0] credit_nxt,
    input credit_t [NUM_PORTS-1:0] credit_return_r,
    input credit_t [NUM_PORTS-1:0] credit_return_nxt,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] owned_r,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] owned_nxt,
    input logic [NUM_PORTS-1:0][INPUTS-1:0] grant,
    input logic [NUM_PORTS-1:0] st_valid_r,
    input logic [NUM_PORTS-1:0][INPUT_W-1:0] st_input_r
);

  localparam int GHOST_W = COUNT_W + 1;

  // Link decode
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] arrive;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] depart;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] in_traversal;
  logic link_input;
  logic out_valid;

  always_comb begin
    link_input = 1'b0;
    out_valid  = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      link_input |= i_flit[p].valid;
      out_valid |= o_flit[p].valid;
      for (int v = 0; v < NUM_VCS; v++) begin
        arrive[p][v] = i_flit[p].valid && (vc_index(i_flit[p].vnet, i_flit[p].vc) == v);
        depart[p][v] = o_flit[p].valid && (vc_index(o_flit[p].vnet, o_flit[p].vc) == v);
        in_traversal[p][v] = st_valid_r[p] && (st_input_r[p][VC_W-1:0] == VC_W'(v));
      end
    end
  end

  // Credits held by each neighbour
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][GHOST_W-1:0] upstream_credit_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][GHOST_W-1:0] downstream_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) upstream_credit_r[p][v] <= GHOST_W'(VC_DEPTH);
      end
      downstream_held_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          upstream_credit_r[p][v] <= upstream_credit_r[p][v] - GHOST_W'(arrive[p][v]) +
              GHOST_W'(o_credit[p][v]);
          downstream_held_r[p][v] <= downstream_held_r[p][v] + GHOST_W'(depart[p][v]) -
              GHOST_W'(i_credit[p][v]);
        end
      end
    end
  end

  // Every flit in each input VC, in arrival order
  flit_t expected_r[NUM_PORTS][NUM_VCS][VC_DEPTH];
  int expected_head_r[NUM_PORTS][NUM_VCS];
  int expected_tail_r[NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0][INPUT_W-1:0] out_input_r;
  flit_t [NUM_PORTS-1:0] out_expected;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] in_open_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] out_open_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][INPUT_W-1:0] out_owner_r;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      out_expected[o] = expected_r[out_input_r[o][INPUT_W-1:VC_W]][out_input_r[o][VC_W-1:0]]
          [expected_head_r[out_input_r[o][INPUT_W-1:VC_W]][out_input_r[o][VC_W-1:0]]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          expected_head_r[p][v] <= 0;
          expected_tail_r[p][v] <= 0;
        end
      end
      in_open_r  <= '0;
      out_open_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (arrive[p][v]) begin
            expected_r[p][v][expected_tail_r[p][v]] <= i_flit[p];
            expected_tail_r[p][v] <= (expected_tail_r[p][v] + 1) % VC_DEPTH;
            in_open_r[p][v] <= !i_flit[p].tail;
          end
        end
      end
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (o_flit[o].valid) begin
          expected_head_r[out_input_r[o][INPUT_W-1:VC_W]][out_input_r[o][VC_W-1:0]] <=
              (expected_head_r[out_input_r[o][INPUT_W-1:VC_W]][out_input_r[o][VC_W-1:0]] + 1) %
              VC_DEPTH;
        end
        for (int v = 0; v < NUM_VCS; v++) begin
          if (depart[o][v]) begin
            out_open_r[o][v] <= !o_flit[o].tail;
            if (o_flit[o].head) out_owner_r[o][v] <= out_input_r[o];
          end
        end
      end
    end
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (st_valid_r[o]) out_input_r[o] <= st_input_r[o];
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_flit_intact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_flit[p].valid |-> o_flit[p] == out_expected[p]);

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      // Neighbour rules
      a_spend_own_credit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          arrive[p][v] |-> upstream_credit_r[p][v] != '0);

      a_return_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_credit[p][v] |-> downstream_held_r[p][v] != '0);

      a_in_framing :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          arrive[p][v] |-> i_flit[p].head == !in_open_r[p][v]);

      // Credit conservation
      a_output_credits :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          GHOST_W'(credit_r[p][v]) + GHOST_W'(in_traversal[p][v]) + GHOST_W'(depart[p][v]) +
          downstream_held_r[p][v] == GHOST_W'(VC_DEPTH));

      a_input_credits :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          upstream_credit_r[p][v] + GHOST_W'(count_r[p][v]) +
          GHOST_W'(credit_return_r[p][v]) == GHOST_W'(VC_DEPTH));

      // Packets on an output VC
      a_out_framing :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          depart[p][v] |-> o_flit[p].head == !out_open_r[p][v]);

      a_out_keeps_vc :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          depart[p][v] |-> out_input_r[p][VC_W-1:0] == VC_W'(v));

      a_out_same_source :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          depart[p][v] && !o_flit[p].head |-> out_input_r[p] == out_owner_r[p][v]);
    end
  end

  // A closed gate would have changed nothing
  a_gated_state_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !active && !i_test_en |->
      count_nxt == count_r && credit_nxt == credit_r && credit_return_nxt == credit_return_r &&
      owned_nxt == owned_r && grant == '0 && st_valid_r == '0 && !out_valid && !link_input);

endmodule

bind fm_router fm_router_sva #(
    .VC_DEPTH(VC_DEPTH)
) u_router_sva (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_test_en        (i_test_en),
    .i_flit           (i_flit),
    .o_credit         (o_credit),
    .o_flit           (o_flit),
    .i_credit         (i_credit),
    .active           (active),
    .count_r          (count_r),
    .count_nxt        (count_nxt),
    .credit_r         (credit_r),
    .credit_nxt       (credit_nxt),
    .credit_return_r  (credit_return_r),
    .credit_return_nxt(credit_return_nxt),
    .owned_r          (owned_r),
    .owned_nxt        (owned_nxt),
    .grant            (grant),
    .st_valid_r       (st_valid_r),
    .st_input_r       (st_input_r)
);
