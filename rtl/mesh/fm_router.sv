// Five-port mesh router with two virtual networks of two VCs each
//
// A flit is allocated in the cycle it arrives: an input VC with an empty
// buffer offers the flit straight from the link, so route computation and the
// combined VC and switch allocation run alongside the buffer write. In the
// second cycle the granted slot is read through the crossbar into the output
// register, and its credit goes back upstream. Each output has one
// round-robin arbiter over all twenty input VCs, and a head flit may take its
// output VC only while no other packet holds it.
module fm_router
  import fm_pkg::*;
#(
    parameter int MESH_X   = LARGE_MESH_X,
    parameter int MESH_Y   = LARGE_MESH_Y,
    parameter int VC_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input logic [1:0] i_x,
    input logic [1:0] i_y,

    // Ports indexed by port_e
    input  flit_t   [NUM_PORTS-1:0] i_flit,
    output credit_t [NUM_PORTS-1:0] o_credit,
    output flit_t   [NUM_PORTS-1:0] o_flit,
    input  credit_t [NUM_PORTS-1:0] i_credit,

    output logic o_busy
);

  localparam int INPUTS = NUM_PORTS * NUM_VCS;
  localparam int INPUT_W = $clog2(INPUTS);
  localparam int SLOT_W = (VC_DEPTH > 1) ? $clog2(VC_DEPTH) : 1;
  localparam int COUNT_W = $clog2(VC_DEPTH + 1);
  localparam int VC_W = $clog2(NUM_VCS);

  // The whole flit is kept so that the router carries every link field
  typedef struct packed {
    port_e route;
    flit_t flit;
  } slot_t;

  function automatic port_e route_of(node_t dst, logic [1:0] x, logic [1:0] y);
    if (dst.x > x) return PORT_EAST;
    if (dst.x < x) return PORT_WEST;
    if (dst.y > y) return PORT_SOUTH;
    if (dst.y < y) return PORT_NORTH;
    if (dst.ep == EP_MEMTILE) return PORT_WEST;
    return PORT_LOCAL;
  endfunction

  // The router reads only the destination of a head flit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic node_t dst_of(logic [FLIT_W-1:0] data);
    head_flit_t fields;
    fields = head_flit_t'(data);
    return fields.dst;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SLOT_W-1:0] next_slot(logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(VC_DEPTH - 1)) ? '0 : slot + 1'b1;
  endfunction

  logic clk_gated;
  logic active;

  // Input buffers
  slot_t buffer_r[NUM_PORTS][NUM_VCS][VC_DEPTH];
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][SLOT_W-1:0] write_ptr_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][SLOT_W-1:0] read_ptr_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0] count_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0] count_nxt;
  port_e packet_route_r[NUM_PORTS][NUM_VCS];
  credit_t [NUM_PORTS-1:0] credit_return_r;
  credit_t [NUM_PORTS-1:0] credit_return_nxt;

  // Output VC state
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0] credit_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0] credit_nxt;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] owned_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] owned_nxt;

  // Traversal stage
  logic [NUM_PORTS-1:0] st_valid_r;
  logic [NUM_PORTS-1:0][INPUT_W-1:0] st_input_r;
  logic [NUM_PORTS-1:0][SLOT_W-1:0] st_slot_r;
  flit_t [NUM_PORTS-1:0] out_flit_r;

  // Link decode
  logic [NUM_PORTS-1:0][VC_W-1:0] arrive_vc;
  port_e arrive_route[NUM_PORTS];
  node_t [NUM_PORTS-1:0] arrive_dst;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] arrive;

  // Head of each input VC
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] view_valid;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] view_head;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] view_tail;
  port_e view_route[NUM_PORTS][NUM_VCS];

  // Allocation
  logic [NUM_PORTS-1:0][INPUTS-1:0] request;
  logic [NUM_PORTS-1:0][INPUTS-1:0] grant;
  logic [NUM_PORTS-1:0][INPUT_W-1:0] grant_index;
  logic [INPUTS-1:0] input_granted;

  // Clock gate
  always_comb begin
    active = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      active |= i_flit[p].valid || (i_credit[p] != '0);
      active |= (credit_return_r[p] != '0) || st_valid_r[p] || out_flit_r[p].valid;
      for (int v = 0; v < NUM_VCS; v++) begin
        active |= (count_r[p][v] != '0) || (credit_r[p][v] != COUNT_W'(VC_DEPTH));
      end
    end
  end

  assign o_busy = active;

  fm_clock_gate u_clock_gate (
      .i_clk    (i_clk),
      .i_en     (active || !i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_gated)
  );

  // Link decode
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      arrive_dst[p] = dst_of(i_flit[p].data);
      arrive_vc[p]  = VC_W'(vc_index(i_flit[p].vnet, i_flit[p].vc));
      if (i_flit[p].head) begin
        arrive_route[p] = route_of(arrive_dst[p], i_x, i_y);
      end else begin
        arrive_route[p] = packet_route_r[p][arrive_vc[p]];
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        arrive[p][v] = i_flit[p].valid && (arrive_vc[p] == VC_W'(v));
      end
    end
  end

  // Buffer heads, with the link bypass for empty buffers
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (count_r[p][v] != '0) begin
          view_valid[p][v] = 1'b1;
          view_head[p][v]  = buffer_r[p][v][read_ptr_r[p][v]].flit.head;
          view_tail[p][v]  = buffer_r[p][v][read_ptr_r[p][v]].flit.tail;
          view_route[p][v] = buffer_r[p][v][read_ptr_r[p][v]].route;
        end else begin
          view_valid[p][v] = arrive[p][v];
          view_head[p][v]  = i_flit[p].head;
          view_tail[p][v]  = i_flit[p].tail;
          view_route[p][v] = arrive_route[p];
        end
      end
    end
  end

  // Requests
  //
  // A body flit needs no VC check because its packet already holds the
  // output VC, and the VC index never changes across the router.
  always_comb begin
    request = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int o = 0; o < NUM_PORTS; o++) begin
          if (view_valid[p][v] && (view_route[p][v] == port_e'(o)) && (credit_r[o][v] != '0) &&
              (!view_head[p][v] || !owned_r[o][v])) begin
            request[o][p*NUM_VCS+v] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_arbiter
    fm_rr_arbiter #(
        .N(INPUTS)
    ) u_arbiter (
        .i_clk      (clk_gated),
        .i_rst_n    (i_rst_n),
        .i_req      (request[o]),
        .i_advance  (1'b1),
        .o_gnt      (grant[o]),
        .o_gnt_index(grant_index[o])
    );
  end

  always_comb begin
    input_granted = '0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      input_granted |= grant[o];
    end
  end

  // Input VC updates
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        credit_return_nxt[p][v] = input_granted[p*NUM_VCS+v];
        count_nxt[p][v] = count_r[p][v] + COUNT_W'(arrive[p][v]) -
            COUNT_W'(input_granted[p*NUM_VCS+v]);
      end
    end
  end

  // Output VC updates
  always_comb begin
    owned_nxt = owned_r;
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic taken;
        taken = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (grant[o][p*NUM_VCS+v]) begin
            taken = 1'b1;
            if (view_tail[p][v]) owned_nxt[o][v] = 1'b0;
            else owned_nxt[o][v] = 1'b1;
          end
        end
        credit_nxt[o][v] = credit_r[o][v] + COUNT_W'(i_credit[o][v]) - COUNT_W'(taken);
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
      credit_return_r <= '0;
      owned_r <= '0;
      st_valid_r <= '0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          credit_r[o][v] <= COUNT_W'(VC_DEPTH);
        end
      end
    end else begin
      count_r <= count_nxt;
      credit_return_r <= credit_return_nxt;
      credit_r <= credit_nxt;
      owned_r <= owned_nxt;
      st_valid_r <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (arrive[p][v]) write_ptr_r[p][v] <= next_slot(write_ptr_r[p][v]);
          if (input_granted[p*NUM_VCS+v]) read_ptr_r[p][v] <= next_slot(read_ptr_r[p][v]);
        end
      end
      for (int o = 0; o < NUM_PORTS; o++) begin
        st_valid_r[o] <= (grant[o] != '0);
      end
    end
  end

  // Buffer contents, traversal selects and packet routes are not reset
  always_ff @(posedge clk_gated) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_flit[p].valid) begin
        buffer_r[p][arrive_vc[p]][write_ptr_r[p][arrive_vc[p]]] <= '{
            route: arrive_route[p],
            flit: i_flit[p]
        };
        if (i_flit[p].head) packet_route_r[p][arrive_vc[p]] <= arrive_route[p];
      end
    end
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (grant[o] != '0) begin
        st_input_r[o] <= grant_index[o];
        st_slot_r[o]  <= read_ptr_r[grant_index[o][INPUT_W-1:VC_W]][grant_index[o][VC_W-1:0]];
      end
    end
  end

  // Switch traversal
  //
  // The valid bit is written after the whole flit, so reset and the stage
  // valid decide it.
  always_ff @(posedge clk_gated) begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (st_valid_r[o]) begin
        out_flit_r[o] <= buffer_r[st_input_r[o][INPUT_W-1:VC_W]][st_input_r[o][VC_W-1:0]]
            [st_slot_r[o]].flit;
      end
      if (!i_rst_n) begin
        out_flit_r[o].valid <= 1'b0;
      end else begin
        out_flit_r[o].valid <= st_valid_r[o];
      end
    end
  end

  assign o_flit   = out_flit_r;
  assign o_credit = credit_return_r;

`ifndef SYNTHESIS
  // Packet framing seen on each link, and the owner of each output VC
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] in_open_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] out_open_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][2:0] owner_r;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] reading;

  always_comb begin
    reading = '0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (st_valid_r[o]) reading[st_input_r[o][INPUT_W-1:VC_W]][st_input_r[o][VC_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (!i_rst_n) begin
      in_open_r  <= '0;
      out_open_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (arrive[p][v]) in_open_r[p][v] <= !i_flit[p].tail;
          if (o_flit[p].valid && vc_index(o_flit[p].vnet, o_flit[p].vc) == v) begin
            out_open_r[p][v] <= !o_flit[p].tail;
          end
        end
      end
    end
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (grant[o] != '0 && view_head[grant_index[o][INPUT_W-1:VC_W]][grant_index[o][VC_W-1:0]]) begin
        owner_r[o][grant_index[o][VC_W-1:0]] <= 3'(grant_index[o][INPUT_W-1:VC_W]);
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_assert
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc_assert
      // A flit arrives only into a free slot
      a_input_credit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          arrive[p][v] |-> (count_r[p][v] + COUNT_W'(reading[p][v])) < COUNT_W'(VC_DEPTH));

      // Every packet on a link starts with a head flit and is not interleaved
      a_input_framing :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          arrive[p][v] |-> (i_flit[p].head == !in_open_r[p][v]));

      a_output_framing :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flit[p].valid && (vc_index(
          o_flit[p].vnet, o_flit[p].vc
      ) == v) |-> (o_flit[p].head == !out_open_r[p][v]));

      // Counters stay within the buffer depth
      a_credit_bounded :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          ({1'b0, credit_r[p][v]} + (COUNT_W + 1)'(i_credit[p][v])) <= (COUNT_W + 1)'(VC_DEPTH));

      a_count_bounded :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[p][v] <= COUNT_W'(VC_DEPTH));

      // A body flit only leaves on the output VC its own packet holds
      a_body_owns_vc :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          input_granted[p*NUM_VCS+v] && !view_head[p][v] |->
          owned_r[view_route[p][v]][v] && owner_r[view_route[p][v]][v] == 3'(p));

      // A packet is routed inside the mesh
      a_route_in_mesh :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          arrive[p][v] && i_flit[p].head |->
          int'(arrive_dst[p].x) < MESH_X && int'(arrive_dst[p].y) < MESH_Y);
    end
  end

  // The gated clock never hides link activity
  a_gate_sees_links :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_flit[0].valid || i_flit[1].valid || i_flit[2].valid || i_flit[3].valid ||
       i_flit[4].valid || i_credit != '0) |-> active);
`endif

endmodule
