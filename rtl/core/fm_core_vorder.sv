// Address ranges of vector memory instructions that the vector unit has not
// finished, checked against every scalar access
module fm_core_vorder
  import fm_core_pkg::*;
#(
    parameter int ENTRIES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic    i_push,
    input  vrange_t i_push_range,
    input  logic    i_retire,
    output logic    o_full,
    output logic    o_empty,

    // The vector memory instruction in write-back, not yet pushed
    input logic    i_pending_valid,
    input vrange_t i_pending_range,

    input  logic [31:0] i_first,
    input  logic [31:0] i_last,
    output logic        o_overlap
);

  localparam int PTR_W = $clog2(ENTRIES);
  localparam int COUNT_W = $clog2(ENTRIES + 1);

  vrange_t ranges_r[ENTRIES];
  logic [ENTRIES-1:0] valid_r;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;

  function automatic logic overlaps(vrange_t range, logic [31:0] first, logic [31:0] last);
    return range.all || (!range.empty && !(last < range.first) && !(first > range.last));
  endfunction

  always_comb begin
    o_overlap = i_pending_valid && overlaps(i_pending_range, i_first, i_last);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (valid_r[entry] && overlaps(ranges_r[entry], i_first, i_last)) o_overlap = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
      valid_r <= '0;
    end else begin
      if (i_push) begin
        tail_r <= (tail_r == PTR_W'(ENTRIES - 1)) ? '0 : tail_r + PTR_W'(1);
        valid_r[tail_r] <= 1'b1;
      end
      if (i_retire) begin
        head_r <= (head_r == PTR_W'(ENTRIES - 1)) ? '0 : head_r + PTR_W'(1);
        if (!(i_push && tail_r == head_r)) valid_r[head_r] <= 1'b0;
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_retire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) ranges_r[tail_r] <= i_push_range;
  end

  assign o_full  = (count_r == COUNT_W'(ENTRIES));
  assign o_empty = (count_r == '0);

`ifndef SYNTHESIS
  property p_retire_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_retire |-> count_r != '0;
  endproperty
  assert property (p_retire_expected);

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full;
  endproperty
  assert property (p_no_overflow);
`endif

endmodule
