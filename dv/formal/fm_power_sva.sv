// Q-channel answer checks of the power controller for simulation, bound into fm_power
module fm_power_sva #(
    parameter int RESET_CYCLES = 4,
    parameter int DRAIN_LIMIT = 4096,
    localparam int BOUND = DRAIN_LIMIT + RESET_CYCLES + 4,
    localparam int PENDING_W = $clog2(BOUND + 2)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_qreq_n,
    input logic o_qaccept_n,
    input logic o_qdeny,
    input logic deny,
    input logic drained
);

  logic [PENDING_W-1:0] pending_r;
  logic drain_seen_r;
  logic deny_seen_r;

  // Request history since the fall of QREQn
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_qreq_n || !o_qaccept_n || o_qdeny) pending_r <= '0;
    else if (pending_r != '1) pending_r <= pending_r + 1'b1;

    if (!i_rst_n || i_qreq_n) drain_seen_r <= 1'b0;
    else if (drained && !deny) drain_seen_r <= 1'b1;

    if (!i_rst_n || i_qreq_n) deny_seen_r <= 1'b0;
    else if (deny && !drain_seen_r) deny_seen_r <= 1'b1;
  end

  a_answer_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r <= PENDING_W'(BOUND));

  a_deny_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(i_qreq_n) && deny |=> o_qdeny);

  a_deny_cause_denies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deny_seen_r |-> o_qaccept_n);

  a_release_after_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_qaccept_n
  ) |-> $past(
      i_qreq_n
  ) && $past(
      i_qreq_n, 2
  ) && !$past(
      i_qreq_n, 3
  ));

  a_release_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_qreq_n
  ) && $past(
      i_qreq_n, 2
  ) && !$past(
      i_qreq_n, 3
  ) && !$past(
      o_qaccept_n
  ) |-> o_qaccept_n);

endmodule

bind fm_power fm_power_sva #(
    .RESET_CYCLES(RESET_CYCLES),
    .DRAIN_LIMIT (DRAIN_LIMIT)
) u_power_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_qreq_n   (i_qreq_n),
    .o_qaccept_n(o_qaccept_n),
    .o_qdeny    (o_qdeny),
    .deny       (deny),
    .drained    (drained)
);
