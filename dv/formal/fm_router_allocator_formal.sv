// Router switch allocator with free requests: grants are safe and a VC that
// keeps requesting is granted within twenty cycles
//
// The requests follow the router's rule that a VC asks for one output at a
// time and keeps asking for that output until it is granted, because its
// waiting flit does not change. Any VC may drop its request and raise it again
// in any cycle. The watched VC is a free choice that stays fixed.
module fm_router_allocator_formal #(
    parameter int PORTS = 5,
    parameter int VCS = 4,
    localparam int INPUTS = PORTS * VCS,
    localparam int INPUT_W = $clog2(INPUTS),
    localparam int WAIT_W = 6
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [PORTS-1:0][INPUTS-1:0] i_request,
    input logic [INPUT_W-1:0] i_watch
);

  logic [PORTS-1:0][ INPUTS-1:0] grant;
  logic [PORTS-1:0][  PORTS-1:0] port_grant;
  logic [PORTS-1:0][INPUT_W-1:0] grant_index;

  fm_router_allocator #(
      .PORTS(PORTS),
      .VCS  (VCS)
  ) u_allocator (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (i_request),
      .o_grant      (grant),
      .o_port_grant (port_grant),
      .o_grant_index(grant_index)
  );

  function automatic logic at_most_one(logic [INPUTS-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  // Reset seen
  `include "fm_reset_first.svh"

  // Requests per input VC, and the output each one waits for
  logic [INPUTS-1:0][PORTS-1:0] target;
  logic [INPUTS-1:0][PORTS-1:0] target_r;
  logic [INPUTS-1:0] granted;

  always_comb begin
    granted = '0;
    for (int o = 0; o < PORTS; o++) begin
      granted |= grant[o];
      for (int i = 0; i < INPUTS; i++) target[i][o] = i_request[o][i];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < INPUTS; i++) begin
      if (!i_rst_n || granted[i]) target_r[i] <= '0;
      else if (target[i] != '0) target_r[i] <= target[i];
    end
  end

  for (genvar i = 0; i < INPUTS; i++) begin : g_input
    a_one_output :
    assume property (@(posedge i_clk) at_most_one(target[i]));

    a_target_kept :
    assume property (@(posedge i_clk) target[i] == '0 || target_r[i] == '0 ||
                     target[i] == target_r[i]);
  end

  // Watched VC
  logic [INPUT_W-1:0] watch_r;
  logic watch_started_r = 1'b0;
  logic [WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    watch_r <= i_watch;
    watch_started_r <= 1'b1;
    if (!i_rst_n || target[i_watch] == '0 || granted[i_watch]) wait_r <= '0;
    else wait_r <= wait_r + 1'b1;
  end

  a_watch_fixed :
  assume property (@(posedge i_clk) !watch_started_r || i_watch == watch_r);

  a_watch_input :
  assume property (@(posedge i_clk) 32'(i_watch) < INPUTS);

  // Grant checks
  logic grants_ok;

  always_comb begin
    grants_ok = 1'b1;
    for (int o = 0; o < PORTS; o++) begin
      grants_ok &= at_most_one(grant[o]) && (grant[o] & ~i_request[o]) == '0;
      grants_ok &= (grant[o] != '0) == (port_grant[o] != '0);
      grants_ok &= grant[o] == '0 || grant[o][grant_index[o]];
    end
    for (int p = 0; p < PORTS; p++) begin
      grants_ok &= at_most_one(granted[p*VCS+:VCS]);
      grants_ok &= at_most_one(u_allocator.hold_r[p]);
    end
  end

  // Arbiter pointers as the arbiters leave them: every requester above the
  // last grant, and for a held offer, every VC above it. These make the
  // wait bound inductive.
  logic pointers_ok;
  logic [PORTS-1:0][VCS-1:0] input_mask;
  logic [PORTS-1:0][PORTS-1:0] output_mask;

  for (genvar p = 0; p < PORTS; p++) begin : g_mask
    assign input_mask[p]  = u_allocator.g_input[p].u_arbiter.mask_r;
    assign output_mask[p] = u_allocator.g_output[p].u_arbiter.mask_r;
  end

  always_comb begin
    pointers_ok = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      pointers_ok &= ((input_mask[p] << 1) & ~input_mask[p]) == '0;
      pointers_ok &= ((output_mask[p] << 1) & ~output_mask[p]) == '0;
      pointers_ok &= u_allocator.hold_r[p] == '0 ||
          input_mask[p] == ~((u_allocator.hold_r[p] << 1) - 1'b1);
    end
  end

  a_pointers :
  assert property (@(posedge i_clk) !reset_seen_r || !i_rst_n || pointers_ok);

  a_grants :
  assert property (@(posedge i_clk) !reset_seen_r || !i_rst_n || grants_ok);

  // At most VCS - 1 other offers of the port, each granted within PORTS
  // cycles while it keeps requesting, then the watched VC's own
  a_bounded_wait :
  assert property (@(posedge i_clk) !reset_seen_r || !i_rst_n || wait_r < WAIT_W'(VCS * PORTS));

  // Reached by the cover run: the watched VC waits for the bound less one
  c_longest_wait :
  cover property (@(posedge i_clk) reset_seen_r && i_rst_n && wait_r == WAIT_W'(VCS * PORTS - 1));

endmodule
