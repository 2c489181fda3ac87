// Receive side of a mesh link: one flit buffer per VC, credits on pop
module fm_link_rx
  import fm_pkg::*;
#(
    parameter int VC_DEPTH = 4,
    parameter bit ENTRY_GATES = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    // Only the entry gates read the test enable
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_test_en,
    /* verilator lint_on UNUSEDSIGNAL */

    input  flit_t   i_flit,
    output credit_t o_credit,

    output logic  [NUM_VCS-1:0] o_valid,
    output flit_t [NUM_VCS-1:0] o_flit,
    input  logic  [NUM_VCS-1:0] i_pop,

    output logic o_busy
);

  localparam int COUNT_W = $clog2(VC_DEPTH + 1);

  logic [NUM_VCS-1:0] push;
  logic [NUM_VCS-1:0] room;
  logic [NUM_VCS-1:0][COUNT_W-1:0] count;
  credit_t credit_r;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    assign push[v] = i_flit.valid && (vc_index(i_flit.vnet, i_flit.vc) == v);

    // Payload storage on per-entry clock gates, or on the link clock
    if (ENTRY_GATES) begin : g_gated
      fm_gated_fifo #(
          .T    (flit_t),
          .DEPTH(VC_DEPTH)
      ) u_buffer (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_test_en(i_test_en),
          .i_valid  (push[v]),
          .o_ready  (room[v]),
          .i_data   (i_flit),
          .o_valid  (o_valid[v]),
          .i_ready  (i_pop[v]),
          .o_data   (o_flit[v]),
          .o_count  (count[v])
      );
    end else begin : g_plain
      fm_fifo #(
          .T    (flit_t),
          .DEPTH(VC_DEPTH)
      ) u_buffer (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(push[v]),
          .o_ready(room[v]),
          .i_data (i_flit),
          .o_valid(o_valid[v]),
          .i_ready(i_pop[v]),
          .o_data (o_flit[v]),
          .o_count(count[v])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= i_pop & o_valid;
    end
  end

  assign o_credit = credit_r;
  assign o_busy   = (o_valid != '0) || (credit_r != '0) || i_flit.valid;

`ifndef SYNTHESIS
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_assert
    // The sender never has more flits out than we have slots
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) push[v] |-> room[v]);

    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[v] |-> o_valid[v]);

    a_count_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count[v] <= COUNT_W'(VC_DEPTH));
  end
`endif

endmodule
