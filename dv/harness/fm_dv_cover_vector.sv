// Corner cases of the vector unit's write-port bookings
module fm_dv_cover_vector (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_fsum_fallback
);

  // A vfredsum.vs result booked one cycle after its own, which was taken
  vector_fsum_w1_fallback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fsum_fallback);

endmodule
