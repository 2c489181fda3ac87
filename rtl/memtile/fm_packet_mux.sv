// Merges packet sources onto one VC, holding the VC from head to tail
module fm_packet_mux
  import fm_pkg::*;
#(
    parameter int N = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic  [N-1:0] i_valid,
    input  flit_t [N-1:0] i_flit,
    output logic  [N-1:0] o_ready,

    output logic  o_valid,
    output flit_t o_flit,
    input  logic  i_ready
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic locked_r;
  logic [INDEX_W-1:0] owner_r;
  logic [N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic [INDEX_W-1:0] select;
  logic fire;

  fm_rr_arbiter #(
      .N(N)
  ) u_arbiter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (locked_r ? '0 : i_valid),
      .i_advance  (fire && !locked_r),
      .o_gnt      (grant),
      .o_gnt_index(grant_index)
  );

  assign select = locked_r ? owner_r : grant_index;
  assign o_valid = locked_r ? i_valid[owner_r] : (grant != '0);
  assign o_flit = i_flit[select];
  assign fire = o_valid && i_ready;

  always_comb begin
    o_ready = '0;
    o_ready[select] = i_ready && o_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r <= 1'b0;
      owner_r  <= '0;
    end else if (fire) begin
      locked_r <= !o_flit.tail;
      owner_r  <= select;
    end
  end

`ifndef SYNTHESIS
  a_locked_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire && locked_r |-> !o_flit.head);

  a_unlocked_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire && !locked_r |-> o_flit.head);
`endif

endmodule
