// Register-file bank ports: read grants and write-port bookings for all lanes
//
// Every lane has two banks (even and odd words) with four read ports and two
// write ports each, and all lanes run the same groups, so one arbiter decides
// for all of them. A pipe may issue its group when the scoreboard lets it, no
// higher-priority pipe that may issue wants one of its read ports in the same
// bank, and the shared write port W1 of its bank is free in its write cycle.
// W1 is booked at issue because the arithmetic pipes cannot stall after it.
module fm_vbank_arbiter
  import fm_pkg::*;
  import fm_vector_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  sb_query_t [3:0] i_query,
    input  logic      [3:0] i_sb_hazard,
    output logic      [3:0] o_hazard,

    // Row of every read port of every bank
    output logic [VRF_BANKS-1:0][VRF_READ_PORTS-1:0][VROW_W-1:0] o_read_row,

    // W1 bookings of the current cycle, for the lane write checks
    output logic [VRF_BANKS-1:0] o_w1_booked,

    // The current cycle is the one booked for a reduction result, by tree
    output logic [TREES-1:0] o_tree_slot
);

  localparam int TREE_WRITE_DELAY = tree_write_delay(LANES);
  localparam int FSUM_WRITE_DELAY = fsum_write_delay(LANES);
  localparam int MAX_DELAY = (FSUM_WRITE_DELAY > NLU_WRITE_DELAY) ? FSUM_WRITE_DELAY :
                                                                 NLU_WRITE_DELAY;
  localparam int PIPES = 4;
  localparam int OPERANDS = 3;

  // Read port of each query operand, or none
  localparam int NO_PORT = VRF_READ_PORTS;

  function automatic int port_of(int pipe, int operand);
    if (pipe == int'(PIPE_ALU)) return (operand == 0) ? READ_A : (operand == 1) ? READ_B : NO_PORT;
    if (pipe == int'(PIPE_MUL)) return (operand == 0) ? READ_A : (operand == 1) ? READ_B : READ_C;
    if (pipe == int'(PIPE_NLU)) return (operand == 0) ? READ_C : NO_PORT;
    return (operand == 0) ? READ_STORE : (operand == 1) ? READ_B : NO_PORT;
  endfunction

  // Pipes from highest to lowest read priority
  localparam int RANK[PIPES] = '{int'(PIPE_LSU), int'(PIPE_MUL), int'(PIPE_NLU), int'(PIPE_ALU)};

  logic [PIPES-1:0] eligible;
  logic [PIPES-1:0][VRF_BANKS-1:0][VRF_READ_PORTS-1:0] wants;
  logic [PIPES-1:0][OPERANDS-1:0][VROW_W-1:0] rows;
  logic [PIPES-1:0] read_wait;

  // Read requests
  always_comb begin
    wants = '0;
    rows  = '0;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      eligible[pipe] = i_query[pipe].valid && !i_sb_hazard[pipe];
      for (int operand = 0; operand < OPERANDS; operand++) begin
        vrange_t range;
        range = i_query[pipe].reads[operand];
        rows[pipe][operand] = VROW_W'(range.lo >> 1);
        if (i_query[pipe].valid && range.hi != range.lo && port_of(pipe, operand) != NO_PORT) begin
          wants[pipe][range.lo[0]][port_of(pipe, operand)] = 1'b1;
        end
      end
    end
  end

  // Grants and port rows
  always_comb begin
    logic [VRF_BANKS-1:0][VRF_READ_PORTS-1:0] taken;
    logic [VRF_BANKS-1:0][VRF_READ_PORTS-1:0] named;
    taken = '0;
    named = '0;
    read_wait = '0;
    o_read_row = '0;
    for (int rank = 0; rank < PIPES; rank++) begin
      int pipe;
      pipe = RANK[rank];
      if (eligible[pipe] && ((wants[pipe] & taken) != '0)) read_wait[pipe] = 1'b1;
      for (int operand = 0; operand < OPERANDS; operand++) begin
        logic bank;
        int   port;
        bank = i_query[pipe].reads[operand].lo[0];
        port = port_of(pipe, operand);
        if (port != NO_PORT && wants[pipe][bank][port] && !taken[bank][port]) begin
          if (eligible[pipe]) begin
            o_read_row[bank][port] = rows[pipe][operand];
            named[bank][port] = 1'b1;
          end else if (!named[bank][port]) begin
            o_read_row[bank][port] = rows[pipe][operand];
          end
        end
      end
      if (eligible[pipe]) taken |= wants[pipe];
    end
  end

  // W1 bookings, k cycles ahead of the current one
  logic [VRF_BANKS-1:0][MAX_DELAY:0] booked_r;
  logic [VRF_BANKS-1:0][MAX_DELAY:0] claims;
  logic [PIPES-1:0] write_wait;

  logic [TREES-1:0][MAX_DELAY:0] tree_booked_r;
  logic [TREES-1:0][MAX_DELAY:0] tree_claim;

  always_comb begin
    logic [VRF_BANKS-1:0][MAX_DELAY:0] busy;
    busy = booked_r;
    claims = '0;
    tree_claim = '0;
    write_wait = '0;

    // NLU, multiply, then ALU, so that equal delays resolve in that order
    if (eligible[PIPE_NLU] && !read_wait[PIPE_NLU]) begin
      for (int bank = 0; bank < VRF_BANKS; bank++) begin
        if (i_query[PIPE_NLU].write_banks[bank] && busy[bank][NLU_WRITE_DELAY]) begin
          write_wait[PIPE_NLU] = 1'b1;
        end
      end
      if (!write_wait[PIPE_NLU]) begin
        for (int bank = 0; bank < VRF_BANKS; bank++) begin
          claims[bank][NLU_WRITE_DELAY] |= i_query[PIPE_NLU].write_banks[bank];
        end
      end
    end
    busy |= claims;

    if (eligible[PIPE_MUL] && !read_wait[PIPE_MUL]) begin
      for (int bank = 0; bank < VRF_BANKS; bank++) begin
        if (i_query[PIPE_MUL].write_banks[bank] && busy[bank][MUL_WRITE_DELAY]) begin
          write_wait[PIPE_MUL] = 1'b1;
        end
      end
      if (!write_wait[PIPE_MUL]) begin
        for (int bank = 0; bank < VRF_BANKS; bank++) begin
          claims[bank][MUL_WRITE_DELAY] |= i_query[PIPE_MUL].write_banks[bank];
        end
      end
    end
    busy |= claims;

    if (eligible[PIPE_ALU] && !read_wait[PIPE_ALU]) begin
      for (int bank = 0; bank < VRF_BANKS; bank++) begin
        if (i_query[PIPE_ALU].write_banks[bank] && busy[bank][ALU_WRITE_DELAY]) begin
          write_wait[PIPE_ALU] = 1'b1;
        end
      end
      // A reduction result takes the next cycle when its own is booked, so
      // that it does not wait for a stream that writes bank 0 every other cycle
      if (i_query[PIPE_ALU].reduce_last && !i_query[PIPE_ALU].reduce_fsum &&
          busy[0][TREE_WRITE_DELAY] && busy[0][TREE_WRITE_DELAY+1]) begin
        write_wait[PIPE_ALU] = 1'b1;
      end
      if (!write_wait[PIPE_ALU]) begin
        for (int bank = 0; bank < VRF_BANKS; bank++) begin
          claims[bank][ALU_WRITE_DELAY] |= i_query[PIPE_ALU].write_banks[bank];
        end
        // vfredsum.vs books further ahead than any other pipe, so its cycle is still free
        if (i_query[PIPE_ALU].reduce_fsum) begin
          tree_claim[TREE_FSUM][FSUM_WRITE_DELAY] = 1'b1;
        end else if (i_query[PIPE_ALU].reduce_last) begin
          if (busy[0][TREE_WRITE_DELAY]) tree_claim[TREE_INT][TREE_WRITE_DELAY+1] = 1'b1;
          else tree_claim[TREE_INT][TREE_WRITE_DELAY] = 1'b1;
        end
        claims[0] |= tree_claim[TREE_INT] | tree_claim[TREE_FSUM];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      booked_r <= '0;
      tree_booked_r <= '0;
    end else begin
      for (int tree = 0; tree < TREES; tree++) begin
        tree_booked_r[tree] <= (tree_booked_r[tree] | tree_claim[tree]) >> 1;
      end
      for (int bank = 0; bank < VRF_BANKS; bank++) begin
        booked_r[bank] <= (booked_r[bank] | claims[bank]) >> 1;
      end
    end
  end

  for (genvar bank = 0; bank < VRF_BANKS; bank++) begin : g_booked
    assign o_w1_booked[bank] = booked_r[bank][0];
  end

  for (genvar tree = 0; tree < TREES; tree++) begin : g_tree_slot
    assign o_tree_slot[tree] = tree_booked_r[tree][0];
  end

  assign o_hazard = i_sb_hazard | read_wait | write_wait;

  // Scoreboard fields of the query
  logic unused_query;
  always_comb begin
    unused_query = 1'b0;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      unused_query ^= ^{i_query[pipe].id, i_query[pipe].write};
      for (int operand = 0; operand < OPERANDS; operand++) begin
        unused_query ^= ^i_query[pipe].reads[operand].hi;
      end
    end
    unused_query ^= ^{i_query[PIPE_LSU].write_banks, i_query[PIPE_LSU].reduce_last,
                      i_query[PIPE_MUL].reduce_last, i_query[PIPE_NLU].reduce_last,
                      i_query[PIPE_LSU].reduce_fsum, i_query[PIPE_MUL].reduce_fsum,
                      i_query[PIPE_NLU].reduce_fsum};
  end

`ifndef SYNTHESIS
  // Only the arithmetic pipes book W1, and a pipe never books a cycle twice
  property p_lsu_no_booking;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_query[PIPE_LSU].valid |-> (i_query[PIPE_LSU].write_banks == '0) &&
                                    !i_query[PIPE_LSU].reduce_last;
  endproperty
  assert property (p_lsu_no_booking);

  property p_no_double_booking;
    @(posedge i_clk) disable iff (!i_rst_n) (booked_r & claims) == '0;
  endproperty
  assert property (p_no_double_booking);

  property p_tree_slot_booked;
    @(posedge i_clk) disable iff (!i_rst_n) (o_tree_slot != '0) |-> o_w1_booked[0];
  endproperty
  assert property (p_tree_slot_booked);

  // A cycle belongs to one tree at most, and only a reduction's last group names a tree
  property p_one_tree_slot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_tree_slot
    );
  endproperty
  assert property (p_one_tree_slot);

  property p_fsum_is_last;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_query[PIPE_ALU].valid && i_query[PIPE_ALU].reduce_fsum |-> i_query[PIPE_ALU].reduce_last;
  endproperty
  assert property (p_fsum_is_last);
`endif

endmodule
