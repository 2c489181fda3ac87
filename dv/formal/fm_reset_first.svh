// Reset first, included in the formal tops whose checks start at the first reset

  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  a_reset_first :
  assume property (@(posedge i_clk) reset_seen_r || !i_rst_n);
