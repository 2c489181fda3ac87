// Router at (1,1) of a 3x3 mesh with four-flit VC buffers and free neighbours
//
// Every input link is driven by an upstream that spends only the credits the
// router returned, and every output link feeds a downstream that holds the
// flits until it returns their credits at a time of its choosing. Each input
// flit carries its port and VC in its low data bits, and the flits of one
// VC index also carry a sequence number per input port, so the packet checks
// on the output VC of that index that we watch see packet order end to end.
// The watched output VC is a free choice that stays fixed, which covers every
// output VC in one proof with the state of one. Each credit check is one
// assertion over every port and VC.
module fm_router_formal
  import fm_pkg::*;
#(
    parameter bit CHECK_CREDIT = 1'b1,
    parameter bit CHECK_PACKET = 1'b1,
    parameter logic [3:0] ACTIVE_VCS = 4'b1111,
    parameter int VC_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,
    input flit_t [NUM_PORTS-1:0] i_flit,
    input credit_t [NUM_PORTS-1:0] i_credit,
    input logic [2:0] i_watch_port,
    input logic [1:0] i_watch_vc
);

  localparam int COUNT_W = $clog2(VC_DEPTH + 1);
  localparam int GHOST_W = COUNT_W + 1;
  localparam int VC_W = $clog2(NUM_VCS);
  localparam int SEQ_W = 2;
  localparam int PORT_LSB = 0;
  localparam int VC_LSB = 3;
  localparam int SEQ_LSB = 5;
  localparam int INPUTS = NUM_PORTS * NUM_VCS;
  localparam int INPUT_W = $clog2(INPUTS);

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
  `include "fm_reset_first.svh"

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
  logic [NUM_PORTS-1:0][SEQ_W-1:0] in_seq_r;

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
          if (arrive[p][v]) in_open_r[p][v] <= !i_flit[p].tail;
        end
        if (arrive[p][i_watch_vc]) in_seq_r[p] <= in_seq_r[p] + 1'b1;
      end
    end
  end

  // Watched output VC, fixed after the first cycle
  logic [2:0] watch_port_r;
  logic [1:0] watch_vc_r;
  logic watch_started_r = 1'b0;
  logic watch_depart;

  always_ff @(posedge i_clk) begin
    watch_port_r <= i_watch_port;
    watch_vc_r <= i_watch_vc;
    watch_started_r <= 1'b1;
  end

  a_watch_fixed :
  assume property (@(posedge i_clk) !watch_started_r ||
                   (i_watch_port == watch_port_r && i_watch_vc == watch_vc_r));

  a_watch_port :
  assume property (@(posedge i_clk) 32'(i_watch_port) < NUM_PORTS);

  assign watch_depart = depart[i_watch_port][i_watch_vc];

  // Packet state of the watched output VC
  flit_t watch_flit;
  logic out_open_r;
  logic [2:0] out_port_r;
  logic [SEQ_W-1:0] out_seq_r;

  assign watch_flit = flit_out[i_watch_port];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_open_r <= 1'b0;
    else if (watch_depart) out_open_r <= !watch_flit.tail;
    if (watch_depart) begin
      out_port_r <= watch_flit.data[PORT_LSB+:3];
      out_seq_r  <= watch_flit.data[SEQ_LSB+:SEQ_W];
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

      a_return_held :
      assume property (@(posedge i_clk) !i_credit[p][v] || downstream_held_r[p][v] != '0);
    end

    a_stamp_seq :
    assume property (@(posedge i_clk) !arrive[p][i_watch_vc] ||
                     i_flit[p].data[SEQ_LSB+:SEQ_W] == in_seq_r[p]);
  end

  // Credit checks over every port and VC, and at most one held offer and one
  // VC in traversal per port, since the VCs of a port share its switch bus
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] output_credits_ok;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_credits_ok;
  logic [NUM_PORTS-1:0] one_per_port_ok;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        output_credits_ok[p][v] = GHOST_W'(u_router.credit_r[p][v]) +
            GHOST_W'(in_traversal[p][v]) + GHOST_W'(depart[p][v]) + downstream_held_r[p][v] ==
            GHOST_W'(VC_DEPTH) && u_router.credit_r[p][v] <= COUNT_W'(VC_DEPTH) &&
            downstream_held_r[p][v] <= GHOST_W'(VC_DEPTH);
        input_credits_ok[p][v] = upstream_credit_r[p][v] + GHOST_W'(u_router.count_r[p][v]) +
            GHOST_W'(u_router.credit_return_r[p][v]) == GHOST_W'(VC_DEPTH) &&
            upstream_credit_r[p][v] <= GHOST_W'(VC_DEPTH) &&
            u_router.count_r[p][v] <= COUNT_W'(VC_DEPTH);
      end
      one_per_port_ok[p] = (u_router.credit_return_r[p] & (u_router.credit_return_r[p] - 1'b1)) == '0 &&
          (u_router.u_allocator.hold_r[p] & (u_router.u_allocator.hold_r[p] - 1'b1)) == '0;
    end
  end

  // Packet checks on the watched output VC
  logic framing_ok;
  logic keeps_vc_ok;
  logic same_source_ok;
  logic in_sequence_ok;

  assign framing_ok = !watch_depart || watch_flit.head == !out_open_r;
  assign keeps_vc_ok = !watch_depart || (vc_index(
      watch_flit.vnet, watch_flit.vc
  ) == i_watch_vc && watch_flit.data[VC_LSB+:VC_W] == i_watch_vc);
  assign same_source_ok = !watch_depart || watch_flit.head ||
      watch_flit.data[PORT_LSB+:3] == out_port_r;
  assign in_sequence_ok = !watch_depart || watch_flit.head ||
      watch_flit.data[SEQ_LSB+:SEQ_W] == out_seq_r + 1'b1;

  if (CHECK_CREDIT) begin : g_credit
    a_output_credits :
    assert property (@(posedge i_clk) !reset_seen_r || &output_credits_ok);

    a_input_credits :
    assert property (@(posedge i_clk) !reset_seen_r || &input_credits_ok);

    a_one_per_port :
    assert property (@(posedge i_clk) !reset_seen_r || &one_per_port_ok);
  end

  // The packet proof takes the credit invariants as given, because the
  // credit proof shows them for every reachable state
  if (!CHECK_CREDIT) begin : g_credit_given
    a_output_credits_given :
    assume property (@(posedge i_clk) !reset_seen_r || &output_credits_ok);

    a_input_credits_given :
    assume property (@(posedge i_clk) !reset_seen_r || &input_credits_ok);

    a_one_per_port_given :
    assume property (@(posedge i_clk) !reset_seen_r || &one_per_port_ok);
  end

  if (CHECK_PACKET) begin : g_packet
    // Test mode opens every entry gate, so each entry loads the link flit
    // and the buffers are no longer queues. The pin is tied low in function.
    a_function_mode :
    assume property (@(posedge i_clk) !i_test_en);

    a_out_framing :
    assert property (@(posedge i_clk) !reset_seen_r || framing_ok);

    a_out_keeps_vc :
    assert property (@(posedge i_clk) !reset_seen_r || keeps_vc_ok);

    a_out_same_source :
    assert property (@(posedge i_clk) !reset_seen_r || same_source_ok);

    a_out_in_sequence :
    assert property (@(posedge i_clk) !reset_seen_r || in_sequence_ok);

    // Order invariant of the watched VC index
    //
    // The checks above are not inductive on their own, and PDR did not find
    // a strengthening within 20 minutes. So we state where every flit bound
    // for the watched output VC sits and in which order, which makes the set
    // inductive at depth 3.
    localparam int STAMP_W = SEQ_LSB + SEQ_W;
    localparam int SLOT_W = $clog2(VC_DEPTH);

    function automatic int slot_of(logic [VC_DEPTH-1:0] pointer);
      int index;
      index = 0;
      for (int k = 0; k < VC_DEPTH; k++) begin
        if (pointer[k]) index = k;
      end
      return index;
    endfunction

    function automatic logic onehot(logic [VC_DEPTH-1:0] pointer);
      return pointer != '0 && (pointer & (pointer - 1'b1)) == '0;
    endfunction

    logic [NUM_PORTS-1:0][NUM_VCS-1:0][VC_DEPTH-1:0] head_all;
    logic [NUM_PORTS-1:0][NUM_VCS-1:0][VC_DEPTH-1:0] tail_all;
    logic [NUM_PORTS-1:0][NUM_VCS-1:0][VC_DEPTH-1:0][2:0] route_all;
    logic [NUM_PORTS-1:0][NUM_VCS-1:0][VC_DEPTH-1:0][STAMP_W-1:0] stamp_all;
    logic buffers_ok;
    logic output_ok;
    logic select_ok;
    logic traversal_ok;
    logic traversal_order_ok;
    logic pipeline_ok;
    logic owner_ok;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        for (genvar k = 0; k < VC_DEPTH; k++) begin : g_slot
          assign head_all[p][v][k] = u_router.g_input[p].g_vc[v].g_entry[k].entry_r.head;
          assign tail_all[p][v][k] = u_router.g_input[p].g_vc[v].g_entry[k].entry_r.tail;
          assign route_all[p][v][k] = u_router.g_input[p].g_vc[v].g_entry[k].entry_r.route;
          assign stamp_all[p][v][k] = u_router.g_input[p].g_vc[v].g_entry[k].entry_r.data[STAMP_W-1:0];
        end
      end
    end

    // Traversal stage and output register of the watched output VC, and the
    // last flit granted to it
    logic [INPUT_W-1:0] traversal_input;
    logic [2:0] traversal_port;
    logic traversal_watched;
    logic [SLOT_W-1:0] traversal_slot;
    logic [STAMP_W-1:0] traversal_stamp;
    logic traversal_head;
    logic traversal_tail;
    logic output_watched;
    logic before_open;
    logic [2:0] before_port;
    logic [SEQ_W-1:0] before_seq;
    logic last_open;
    logic [2:0] last_port;
    logic [SEQ_W-1:0] last_seq;

    assign traversal_input = u_router.st_input_r[i_watch_port];
    assign traversal_port = traversal_input[INPUT_W-1:VC_W];
    assign traversal_watched = u_router.st_valid_r[i_watch_port] &&
        traversal_input[VC_W-1:0] == i_watch_vc;
    assign traversal_slot = SLOT_W'(slot_of(u_router.read_ptr_r[traversal_port][i_watch_vc]));
    assign traversal_stamp = stamp_all[traversal_port][i_watch_vc][traversal_slot];
    assign traversal_head = head_all[traversal_port][i_watch_vc][traversal_slot];
    assign traversal_tail = tail_all[traversal_port][i_watch_vc][traversal_slot];
    assign output_watched = u_router.out_valid_r[i_watch_port] && out_vc_r[i_watch_port] == i_watch_vc;

    assign before_open = output_watched ? !watch_flit.tail : out_open_r;
    assign before_port = output_watched ? watch_flit.data[PORT_LSB+:3] : out_port_r;
    assign before_seq = output_watched ? watch_flit.data[SEQ_LSB+:SEQ_W] : out_seq_r;
    assign last_open = traversal_watched ? !traversal_tail : before_open;
    assign last_port = traversal_watched ? traversal_stamp[PORT_LSB+:3] : before_port;
    assign last_seq = traversal_watched ? traversal_stamp[SEQ_LSB+:SEQ_W] : before_seq;

    assign output_ok = !u_router.out_valid_r[i_watch_port] || vc_index(
        watch_flit.vnet, watch_flit.vc
    ) == out_vc_r[i_watch_port];
    assign select_ok = !u_router.st_valid_r[i_watch_port] ||
        u_router.st_select_r[i_watch_port] == NUM_PORTS'(1) << traversal_port;
    assign traversal_ok = 32'(traversal_port) < NUM_PORTS &&
        u_router.TURNS[traversal_port][i_watch_port] &&
        u_router.credit_return_r[traversal_port][i_watch_vc] &&
        route_all[traversal_port][i_watch_vc][traversal_slot] == i_watch_port &&
        traversal_head == !before_open;
    assign traversal_order_ok = traversal_head ||
        (traversal_stamp[PORT_LSB+:3] == before_port &&
         traversal_stamp[SEQ_LSB+:SEQ_W] == before_seq + 1'b1);
    assign pipeline_ok = output_ok && select_ok &&
        (!traversal_watched || (traversal_ok && traversal_order_ok)) &&
        u_router.owned_r[i_watch_port][i_watch_vc] == last_open;

    // Each buffer of the watched VC index holds its flits in arrival order
    // behind the read pointer, and a body flit waiting for the watched output
    // belongs to the packet that holds it
    always_comb begin
      buffers_ok = 1'b1;
      owner_ok   = 1'b1;
      for (int q = 0; q < NUM_PORTS; q++) begin
        logic [COUNT_W-1:0] count;
        logic returning;
        logic [VC_DEPTH-1:0] read_ptr;
        logic [VC_DEPTH-1:0] write_ptr;
        int held;
        int oldest;
        int slot;
        int next;
        int waiting;
        logic open;
        logic [2:0] packet_route;
        logic [STAMP_W-1:0] stamp_base;
        logic [VC_DEPTH-1:0] write_expect;
        logic waits_for_watch;

        count = u_router.count_r[q][i_watch_vc];
        returning = u_router.credit_return_r[q][i_watch_vc];
        read_ptr = u_router.read_ptr_r[q][i_watch_vc];
        write_ptr = u_router.write_ptr_r[q][i_watch_vc];
        held = int'(count) + int'(returning);
        oldest = slot_of(read_ptr);
        waiting = returning ? (oldest + 1) % VC_DEPTH : oldest;
        open = in_open_r[q][i_watch_vc];
        packet_route = u_router.packet_route_r[q][i_watch_vc];
        stamp_base = {in_seq_r[q], i_watch_vc, 3'(q)};

        write_expect = read_ptr;
        for (int position = 0; position < VC_DEPTH; position++) begin
          if (position < held) begin
            write_expect = {write_expect[VC_DEPTH-2:0], write_expect[VC_DEPTH-1]};
          end
        end
        buffers_ok &= onehot(read_ptr);
        buffers_ok &= write_ptr == write_expect && held <= VC_DEPTH &&
            (!open || 32'(packet_route) < NUM_PORTS);

        // Flits from the oldest on, each continuing the one before
        for (int position = 0; position < VC_DEPTH; position++) begin
          slot = (oldest + position) % VC_DEPTH;
          next = (slot + 1) % VC_DEPTH;
          if (position < held) begin
            buffers_ok &= stamp_all[q][i_watch_vc][slot] ==
                stamp_base - {SEQ_W'(held - position), VC_W'(0), 3'd0} &&
                32'(route_all[q][i_watch_vc][slot]) < NUM_PORTS;
          end
          if (position + 1 < held) begin
            buffers_ok &= head_all[q][i_watch_vc][next] == tail_all[q][i_watch_vc][slot] &&
                (tail_all[q][i_watch_vc][slot] ||
                 route_all[q][i_watch_vc][next] == route_all[q][i_watch_vc][slot]);
          end
          if (position + 1 == held) begin
            buffers_ok &= tail_all[q][i_watch_vc][slot] == !open &&
                (!open || route_all[q][i_watch_vc][slot] == packet_route);
          end
        end
        if (returning && 32'(route_all[q][i_watch_vc][oldest]) < NUM_PORTS) begin
          buffers_ok &= u_router.st_valid_r[route_all[q][i_watch_vc][oldest]] &&
              u_router.st_input_r[route_all[q][i_watch_vc][oldest]] ==
              INPUT_W'(q * NUM_VCS) + INPUT_W'(i_watch_vc);
        end

        if (count != '0) begin
          waits_for_watch = !head_all[q][i_watch_vc][waiting] &&
              route_all[q][i_watch_vc][waiting] == i_watch_port;
        end else begin
          waits_for_watch = open && packet_route == i_watch_port;
        end
        owner_ok &= !waits_for_watch || (last_open && last_port == 3'(q));
        if (last_open && last_port == 3'(q)) begin
          owner_ok &= waits_for_watch && in_seq_r[q] - SEQ_W'(count) == last_seq + 1'b1;
        end
      end
    end

    a_order_invariant :
    assert property (@(posedge i_clk) !reset_seen_r || (buffers_ok && pipeline_ok && owner_ok));

    // Reached by the cover run
    c_body_departs :
    cover property (@(posedge i_clk) reset_seen_r && i_rst_n && watch_depart && !watch_flit.head &&
                    u_router.count_r != '0);
  end

  // Gated cycles change nothing
  //
  // Every control register holds across an edge at which the router gate is
  // closed, and a closed gate never meets a flit arrival, a grant or a
  // traversal, which are the only writes of the data registers.
  localparam int VC_BITS = NUM_PORTS * NUM_VCS;
  localparam int ARB_W = 2 * VC_BITS + NUM_PORTS * NUM_PORTS;
  localparam int CONTROL_W = VC_BITS * (2 * COUNT_W + 2) + 2 * NUM_PORTS + ARB_W;

  logic gate_open;
  logic [ARB_W-1:0] arbiter_mask;
  logic [CONTROL_W-1:0] control_state;
  logic [CONTROL_W-1:0] control_state_r;
  logic gate_open_r;
  logic checked_r = 1'b0;
  logic link_input;

  assign gate_open = u_router.u_clock_gate.i_en || i_test_en;

  // Both arbiter ranks of the allocator and its held offers
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_mask
    assign arbiter_mask[p*NUM_VCS+:NUM_VCS] = u_router.u_allocator.g_input[p].u_arbiter.mask_r;
    assign arbiter_mask[VC_BITS+p*NUM_PORTS+:NUM_PORTS] =
        u_router.u_allocator.g_output[p].u_arbiter.mask_r;
  end

  assign arbiter_mask[ARB_W-1-:VC_BITS] = u_router.u_allocator.hold_r;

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
