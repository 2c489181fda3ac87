// Synchronous FIFO whose entries each sit behind a clock gate
//
// Works like fm_fifo, but every entry is clocked only in the cycle in which
// it is written, so a queue that holds wide payloads costs no clock power
// while nothing arrives. Pointers and the count stay on the input clock.
module fm_gated_fifo #(
    parameter type T = logic [31:0],
    parameter int DEPTH = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_test_en,
    input  logic               i_valid,
    output logic               o_ready,
    input  T                   i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output T                   o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  T [DEPTH-1:0] entries;
  logic [DEPTH-1:0] write;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;
  logic push;
  logic pop;

  assign o_ready = (count_r != COUNT_W'(DEPTH));
  assign o_valid = (count_r != '0);
  assign o_data = entries[head_r];
  assign o_count = count_r;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (push) tail_r <= next_ptr(tail_r);
      if (pop) head_r <= next_ptr(head_r);
      case ({
        push, pop
      })
        2'b10:   count_r <= count_r + 1'b1;
        2'b01:   count_r <= count_r - 1'b1;
        default: count_r <= count_r;
      endcase
    end
  end

  // Entries
  //
  // The entry keeps its write enable behind the gate as well, so with the
  // test enable high every gate is open and the queue still holds its order.
  for (genvar k = 0; k < DEPTH; k++) begin : g_entry
    logic entry_clk;
    T entry_r;

    assign write[k] = push && (tail_r == PTR_W'(k));

    fm_clock_gate u_clock_gate (
        .i_clk    (i_clk),
        .i_en     (write[k]),
        .i_test_en(i_test_en),
        .o_clk    (entry_clk)
    );

    // Contents are not reset
    always_ff @(posedge entry_clk) begin
      if (write[k]) entry_r <= i_data;
    end

    assign entries[k] = entry_r;
  end

`ifndef SYNTHESIS
  property p_count_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH);
  endproperty
  assert property (p_count_bounded);

  property p_output_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid && $stable(
        o_data
    );
  endproperty
  assert property (p_output_stable);

  // A push lands in its entry, and a shut gate leaves the entry as it was
  for (genvar k = 0; k < DEPTH; k++) begin : g_assert
    property p_entry_written;
      @(posedge i_clk) disable iff (!i_rst_n) write[k] |=> entries[k] == $past(
          i_data
      );
    endproperty
    assert property (p_entry_written);

    property p_entry_held;
      @(posedge i_clk) disable iff (!i_rst_n) !write[k] |=> $stable(
          entries[k]
      );
    endproperty
    assert property (p_entry_held);
  end
`endif

endmodule
