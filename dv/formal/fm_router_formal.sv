// Router at (1,1) of a 3x3 mesh with two-flit VC buffers and free neighbours
//
// Every input link is driven by an upstream that spends only the credits the
// router returned, and every output link feeds a downstream that holds the
// flits until it returns their credits at a time of its choosing. Each input
// flit carries its port, VC and a per-VC sequence number in its low data bits,
// so the output checks see packet order end to end. Each kind of check is
// one assertion over every port and VC, which suits PDR better than a
// hundred separate ones.
module fm_router_formal
  import fm_pkg::*;
#(
    parameter bit CHECK_CREDIT = 1'b1,
    parameter bit CHECK_PACKET = 1'b1,
    parameter logic [3:0] ACTIVE_VCS = 4'b1111
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,
    input flit_t [NUM_PORTS-1:0] i_flit,
    input credit_t [NUM_PORTS-1:0] i_credit
);

  localparam int VC_DEPTH = 2;
  localparam int COUNT_W = $clog2(VC_DEPTH + 1);
  localparam int GHOST_W = COUNT_W + 1;
  localparam int VC_W = $clog2(NUM_VCS);
  localparam int SEQ_W = 2;
  localparam int PORT_LSB = 0;
  localparam int VC_LSB = 3;
  localparam int SEQ_LSB = 5;

  credit_t [NUM_PORTS-1:0] credit_out;
  flit_t [NUM_PORTS-1:0] flit_out;
  logic busy;

  fm_router #(
      .MESH_X  (3),
      .MESH_Y  (3),
      .VC_DEPTH(VC_DEPTH)
  ) u_router (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_x      (2'd1),
      .i_y      (2'd1),
      .i_flit   (i_flit),
      .o_credit (credit_out),
      .o_flit   (flit_out),
      .i_credit (i_credit),
      .o_busy   (busy)
  );

  // Reset seen
  //
  // The router state is arbitrary until the first reset edge, so the checks
  // start after it. Reset may come back at any later cycle.
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  a_reset_first :
  assume property (@(posedge i_clk) reset_seen_r || !i_rst_n);

  // Link decode
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] arrive;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] depart;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] in_traversal;
  logic [NUM_PORTS-1:0][VC_W-1:0] out_vc_r;

  // The VC of each output flit as the switch chose it, so the credit checks
  // need nothing from the buffer contents
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (u_router.st_valid_r[p]) out_vc_r[p] <= u_router.st_input_r[p][VC_W-1:0];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        arrive[p][v] = i_flit[p].valid && (vc_index(i_flit[p].vnet, i_flit[p].vc) == v);
        depart[p][v] = flit_out[p].valid && (out_vc_r[p] == VC_W'(v));
        in_traversal[p][v] = u_router.st_valid_r[p] &&
            (u_router.st_input_r[p][VC_W-1:0] == VC_W'(v));
      end
    end
  end

  // Upstream and downstream neighbours
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][GHOST_W-1:0] upstream_credit_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][GHOST_W-1:0] downstream_held_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] in_open_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][SEQ_W-1:0] in_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          upstream_credit_r[p][v] <= GHOST_W'(VC_DEPTH);
        end
      end
      downstream_held_r <= '0;
      in_open_r <= '0;
      in_seq_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          upstream_credit_r[p][v] <= upstream_credit_r[p][v] - GHOST_W'(arrive[p][v]) +
              GHOST_W'(credit_out[p][v]);
          downstream_held_r[p][v] <= downstream_held_r[p][v] + GHOST_W'(depart[p][v]) -
              GHOST_W'(i_credit[p][v]);
          if (arrive[p][v]) begin
            in_open_r[p][v] <= !i_flit[p].tail;
            in_seq_r[p][v]  <= in_seq_r[p][v] + 1'b1;
          end
        end
      end
    end
  end

  // Output side packet state
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] out_open_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][2:0] out_port_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][SEQ_W-1:0] out_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_open_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (depart[p][v]) out_open_r[p][v] <= !flit_out[p].tail;
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (depart[p][v]) begin
          out_port_r[p][v] <= flit_out[p].data[PORT_LSB+:3];
          out_seq_r[p][v]  <= flit_out[p].data[SEQ_LSB+:SEQ_W];
        end
      end
    end
  end

  // Neighbour rules
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    head_flit_t head;

    assign head = head_flit_t'(i_flit[p].data);

    a_head_in_mesh :
    assume property (@(posedge i_clk) !i_flit[p].valid || !i_flit[p].head ||
                     (head.dst.x < 2'd3 && head.dst.y < 2'd3));

    a_active_vc :
    assume property (@(posedge i_clk) !i_flit[p].valid || ACTIVE_VCS[vc_index(
        i_flit[p].vnet, i_flit[p].vc
    )]);

    a_stamp_port :
    assume property (@(posedge i_clk) !i_flit[p].valid || i_flit[p].data[PORT_LSB+:3] == 3'(p));

    a_stamp_vc :
    assume property (@(posedge i_clk) !i_flit[p].valid ||
                     i_flit[p].data[VC_LSB+:VC_W] == VC_W'(vc_index(
        i_flit[p].vnet, i_flit[p].vc
    )));

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      a_spend_own_credit :
      assume property (@(posedge i_clk) !arrive[p][v] || upstream_credit_r[p][v] != '0);

      a_in_framing :
      assume property (@(posedge i_clk) !arrive[p][v] || i_flit[p].head == !in_open_r[p][v]);

      a_stamp_seq :
      assume property (@(posedge i_clk) !arrive[p][v] ||
                       i_flit[p].data[SEQ_LSB+:SEQ_W] == in_seq_r[p][v]);

      a_return_held :
      assume property (@(posedge i_clk) !i_credit[p][v] || downstream_held_r[p][v] != '0);
    end
  end

  // Checks over every port and VC
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] output_credits_ok;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_credits_ok;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] framing_ok;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] keeps_vc_ok;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] same_source_ok;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] in_sequence_ok;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        output_credits_ok[p][v] = GHOST_W'(u_router.credit_r[p][v]) +
            GHOST_W'(in_traversal[p][v]) + GHOST_W'(depart[p][v]) + downstream_held_r[p][v] ==
            GHOST_W'(VC_DEPTH);
        input_credits_ok[p][v] = upstream_credit_r[p][v] + GHOST_W'(u_router.count_r[p][v]) +
            GHOST_W'(u_router.credit_return_r[p][v]) == GHOST_W'(VC_DEPTH);
        framing_ok[p][v] = !depart[p][v] || flit_out[p].head == !out_open_r[p][v];
        keeps_vc_ok[p][v] = !depart[p][v] || (vc_index(flit_out[p].vnet, flit_out[p].vc) == v &&
                                              flit_out[p].data[VC_LSB+:VC_W] == VC_W'(v));
        same_source_ok[p][v] = !depart[p][v] || flit_out[p].head ||
            flit_out[p].data[PORT_LSB+:3] == out_port_r[p][v];
        in_sequence_ok[p][v] = !depart[p][v] || flit_out[p].head ||
            flit_out[p].data[SEQ_LSB+:SEQ_W] == out_seq_r[p][v] + 1'b1;
      end
    end
  end

  if (CHECK_CREDIT) begin : g_credit
    a_output_credits :
    assert property (@(posedge i_clk) !reset_seen_r || &output_credits_ok);

    a_input_credits :
    assert property (@(posedge i_clk) !reset_seen_r || &input_credits_ok);
  end

  // The packet proof takes the credit invariants as given, because the
  // credit proof shows them for every reachable state and PDR need not find
  // them again
  if (!CHECK_CREDIT) begin : g_credit_given
    a_output_credits_given :
    assume property (@(posedge i_clk) !reset_seen_r || &output_credits_ok);

    a_input_credits_given :
    assume property (@(posedge i_clk) !reset_seen_r || &input_credits_ok);
  end

  if (CHECK_PACKET) begin : g_packet
    // Test mode opens every entry gate, so each entry loads the link flit
    // and the buffers are no longer queues. The pin is tied low in function.
    a_function_mode :
    assume property (@(posedge i_clk) !i_test_en);

    a_out_framing :
    assert property (@(posedge i_clk) !reset_seen_r || &framing_ok);

    a_out_keeps_vc :
    assert property (@(posedge i_clk) !reset_seen_r || &keeps_vc_ok);

    a_out_same_source :
    assert property (@(posedge i_clk) !reset_seen_r || &same_source_ok);

    a_out_in_sequence :
    assert property (@(posedge i_clk) !reset_seen_r || &in_sequence_ok);
  end

  // Gated cycles change nothing
  //
  // Every control register holds across an edge at which the router gate is
  // closed, and a closed gate never meets a flit arrival, a grant or a
  // traversal, which are the only writes of the data registers.
  localparam int VC_BITS = NUM_PORTS * NUM_VCS;
  localparam int ARB_W = NUM_PORTS * VC_BITS;
  localparam int CONTROL_W = VC_BITS * (2 * COUNT_W + 2) + 2 * NUM_PORTS + ARB_W;

  logic gate_open;
  logic [ARB_W-1:0] arbiter_mask;
  logic [CONTROL_W-1:0] control_state;
  logic [CONTROL_W-1:0] control_state_r;
  logic gate_open_r;
  logic checked_r = 1'b0;
  logic link_input;

  assign gate_open = u_router.u_clock_gate.i_en || i_test_en;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_mask
    assign arbiter_mask[o*VC_BITS+:VC_BITS] = u_router.g_arbiter[o].u_arbiter.mask_r;
  end

  always_comb begin
    link_input = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) link_input |= i_flit[p].valid;
  end

  assign control_state = {
    u_router.count_r,
    u_router.credit_r,
    u_router.credit_return_r,
    u_router.owned_r,
    u_router.st_valid_r,
    flit_out[0].valid,
    flit_out[1].valid,
    flit_out[2].valid,
    flit_out[3].valid,
    flit_out[4].valid,
    arbiter_mask
  };

  always_ff @(posedge i_clk) begin
    control_state_r <= control_state;
    gate_open_r <= gate_open;
    checked_r <= reset_seen_r && i_rst_n;
  end

  if (CHECK_CREDIT) begin : g_gate
    a_gated_state_holds :
    assert property (@(posedge i_clk) !checked_r || gate_open_r ||
                     control_state == control_state_r);

    a_gated_no_write :
    assert property (@(posedge i_clk) !reset_seen_r || gate_open ||
                     (!link_input && u_router.grant == '0 && u_router.st_valid_r == '0));
  end

endmodule
