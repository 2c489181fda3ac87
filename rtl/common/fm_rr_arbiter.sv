// Round-robin arbiter
//
// The grant is combinational from the requests. The priority pointer moves
// past the granted requester only in cycles where i_advance is high, so a
// grant that was not taken keeps its turn.
module fm_rr_arbiter #(
    parameter int N = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [      N-1:0] i_req,
    input  logic               i_advance,
    output logic [      N-1:0] o_gnt,
    output logic [INDEX_W-1:0] o_gnt_index
);

  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = i_req & mask_r;

  // Lowest set bit of each request vector
  assign masked_gnt = masked_req & ~(masked_req - 1'b1);
  assign plain_gnt = i_req & ~(i_req - 1'b1);
  assign o_gnt = (masked_req != '0) ? masked_gnt : plain_gnt;

  always_comb begin
    o_gnt_index = '0;
    for (int index = 0; index < N; index++) begin
      if (o_gnt[index]) o_gnt_index = INDEX_W'(index);
    end
  end

  // Requesters above the last grant keep priority
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && (i_req != '0)) begin
      mask_r <= ~((o_gnt << 1) - 1'b1);
    end
  end

`ifndef SYNTHESIS
  property p_grant_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt);
  endproperty
  assert property (p_grant_onehot);

  property p_grant_requested;
    @(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0;
  endproperty
  assert property (p_grant_requested);

  property p_work_conserving;
    @(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> (o_gnt != '0);
  endproperty
  assert property (p_work_conserving);
`endif

endmodule
