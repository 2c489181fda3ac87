// Send side of a mesh link: credit counters per VC and the output register
//
// Each VC source must present whole packets in order. Flits of different VCs
// interleave freely, and a source may hold a packet open while it waits for
// data.
module fm_link_tx
  import fm_pkg::*;
#(
    parameter int VC_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic  [NUM_VCS-1:0] i_valid,
    input  flit_t [NUM_VCS-1:0] i_flit,
    output logic  [NUM_VCS-1:0] o_ready,

    output flit_t   o_flit,
    input  credit_t i_credit,

    output logic o_busy
);

  localparam int COUNT_W = $clog2(VC_DEPTH + 1);
  localparam int VC_W = $clog2(NUM_VCS);

  logic [NUM_VCS-1:0][COUNT_W-1:0] credit_r;
  logic [NUM_VCS-1:0] eligible;
  logic [NUM_VCS-1:0] grant;
  logic [VC_W-1:0] grant_index;
  logic owed;
  flit_t out_flit_r;

  always_comb begin
    owed = 1'b0;
    for (int v = 0; v < NUM_VCS; v++) begin
      eligible[v] = i_valid[v] && (credit_r[v] != '0);
      owed |= (credit_r[v] != COUNT_W'(VC_DEPTH));
    end
  end

  fm_rr_arbiter #(
      .N(NUM_VCS)
  ) u_arbiter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (eligible),
      .i_advance  (1'b1),
      .o_gnt      (grant),
      .o_gnt_index(grant_index)
  );

  assign o_ready = grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) credit_r[v] <= COUNT_W'(VC_DEPTH);
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        credit_r[v] <= credit_r[v] + COUNT_W'(i_credit[v]) - COUNT_W'(grant[v]);
      end
    end
  end

  // Link fields come from the VC index, the rest from the source
  always_ff @(posedge i_clk) begin
    if (grant != '0) begin
      out_flit_r <= i_flit[grant_index];
      out_flit_r.vnet <= vnet_e'(grant_index[1]);
      out_flit_r.vc <= vc_class_e'(grant_index[0]);
    end
    if (!i_rst_n) begin
      out_flit_r.valid <= 1'b0;
    end else begin
      out_flit_r.valid <= (grant != '0);
    end
  end

  assign o_flit = out_flit_r;
  assign o_busy = out_flit_r.valid || owed || (i_credit != '0);

`ifndef SYNTHESIS
  logic [NUM_VCS-1:0] open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else if (grant != '0) begin
      open_r[grant_index] <= !i_flit[grant_index].tail;
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_assert
    a_credit_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ({1'b0, credit_r[v]} + (COUNT_W + 1)'(i_credit[v])) <= (COUNT_W + 1)'(VC_DEPTH));

    // Sources keep their packets whole and framed
    a_source_framing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grant[v] |-> (i_flit[v].head == !open_r[v]));

  end
`endif

endmodule
