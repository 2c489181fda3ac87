// FP32 sum tree of vfredsum.vs across lanes
//
// We add the 4 * LANES partial sums in the pairing of the integer tree, with
// one pipelined adder per level instead of one per node. The first level
// walks its pairs from the launch register, one per cycle. Every later level
// keeps the first result of a pair from the level before and adds it to the
// second as that one arrives. A last adder adds vs1[0]. A new sum may launch
// every 2 * LANES cycles, and at most FSUM_IN_FLIGHT sums are in the tree.
module fm_vfreduce
  import fm_pkg::*;
  import fm_vector_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                          i_valid,
    input logic [  LANES-1:0][3:0][31:0] i_acc,
    input logic [       31:0]            i_scalar,
    input logic [SB_ID_W-1:0]            i_id,
    input logic [        4:0]            i_vd,

    // The current cycle is booked for a result
    input logic i_slot,

    output logic               o_valid,
    output logic [       31:0] o_result,
    output logic [SB_ID_W-1:0] o_id,
    output logic [        4:0] o_vd
);

  localparam int VALUES = 4 * LANES;
  localparam int PAIRS = VALUES / 2;
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int LEVELS = $clog2(VALUES);
  localparam int TREE_LATENCY = fsum_tree_latency(LANES);

  typedef struct packed {
    logic [31:0]        scalar;
    logic [SB_ID_W-1:0] id;
    logic [4:0]         vd;
  } context_t;

  // Launch register and the walk over the first level
  logic [VALUES-1:0][31:0] values_r;
  logic walking_r;
  logic [PAIR_W-1:0] pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walking_r <= 1'b0;
      pair_r <= '0;
    end else if (i_valid) begin
      walking_r <= 1'b1;
      pair_r <= '0;
    end else if (walking_r) begin
      walking_r <= (pair_r != PAIR_W'(PAIRS - 1));
      pair_r <= pair_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) values_r <= i_acc;
  end

  // Level adders, level k + 1 in entry k
  logic [LEVELS-1:0] level_in_valid;
  logic [LEVELS-1:0][31:0] level_in_a;
  logic [LEVELS-1:0][31:0] level_in_b;
  logic [LEVELS-1:0] level_valid;
  logic [LEVELS-1:0][31:0] level_sum;

  assign level_in_valid[0] = walking_r;
  assign level_in_a[0] = values_r[2*pair_r];
  assign level_in_b[0] = values_r[2*pair_r+1];

  for (genvar level = 1; level < LEVELS; level++) begin : g_pairing
    logic second_r;
    logic [31:0] first_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        second_r <= 1'b0;
      end else if (level_valid[level-1]) begin
        second_r <= !second_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (level_valid[level-1] && !second_r) first_r <= level_sum[level-1];
    end

    assign level_in_valid[level] = level_valid[level-1] && second_r;
    assign level_in_a[level] = first_r;
    assign level_in_b[level] = level_sum[level-1];
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    fm_vfadd u_add (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(level_in_valid[level]),
        .i_a    (level_in_a[level]),
        .i_b    (level_in_b[level]),
        .o_valid(level_valid[level]),
        .o_sum  (level_sum[level])
    );
  end

  // Contexts wait in order for the scalar adder, and the one in it for the write
  context_t launch_context;
  context_t head_context;
  logic head_valid;
  logic context_ready;
  logic [$clog2(FSUM_IN_FLIGHT+1)-1:0] context_count;
  logic unused_count;

  assign unused_count   = ^context_count;

  assign launch_context = '{scalar: i_scalar, id: i_id, vd: i_vd};

  fm_fifo #(
      .T    (context_t),
      .DEPTH(FSUM_IN_FLIGHT)
  ) u_contexts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(context_ready),
      .i_data (launch_context),
      .o_valid(head_valid),
      .i_ready(level_valid[LEVELS-1]),
      .o_data (head_context),
      .o_count(context_count)
  );

  logic result_valid;
  logic [31:0] result;
  logic [SB_ID_W-1:0] result_id_r;
  logic [4:0] result_vd_r;

  fm_vfadd u_scalar_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(level_valid[LEVELS-1]),
      .i_a    (level_sum[LEVELS-1]),
      .i_b    (head_context.scalar),
      .o_valid(result_valid),
      .o_sum  (result)
  );

  always_ff @(posedge i_clk) begin
    if (level_valid[LEVELS-1]) begin
      result_id_r <= head_context.id;
      result_vd_r <= head_context.vd;
    end
  end

  assign o_valid  = result_valid;
  assign o_result = result;
  assign o_id     = result_id_r;
  assign o_vd     = result_vd_r;

`ifndef SYNTHESIS
  // A launch never cuts short the walk of the sum before
  property p_launch_after_walk;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !walking_r || (pair_r == PAIR_W'(PAIRS - 1));
  endproperty
  assert property (p_launch_after_walk);

  property p_context_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> context_ready;
  endproperty
  assert property (p_context_room);

  property p_context_waiting;
    @(posedge i_clk) disable iff (!i_rst_n) level_valid[LEVELS-1] |-> head_valid;
  endproperty
  assert property (p_context_waiting);

  // The tree's latency from launch to the scalar adder's result
  property p_tree_latency;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##(TREE_LATENCY) result_valid;
  endproperty
  assert property (p_tree_latency);

  // The sum books W1 further ahead than any other pipe, so its cycle is never taken first
  property p_result_in_slot;
    @(posedge i_clk) disable iff (!i_rst_n) result_valid |-> i_slot;
  endproperty
  assert property (p_result_in_slot);
`endif

endmodule
