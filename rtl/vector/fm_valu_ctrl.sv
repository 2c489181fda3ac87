// ALU pipe control with the mask unit and the reduction launch
//
// Element-wise operations go straight through the group sequencer. Compares
// hand their per-element bits to the mask unit here, which packs them into
// the one destination word they belong to, queues the word and writes it in
// the first cycle that W1 of its bank is free. Reductions accumulate in the
// lanes and are launched into a tree after their last group, vfredsum.vs
// into its own FP32 tree once the lane adders have returned that group.
// vmv.x.s, vcpop.m and vfirst.m return a scalar.
module fm_valu_ctrl
  import fm_pkg::*;
  import fm_vector_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_uop_valid,
    input  uop_t i_uop,
    output logic o_uop_ready,

    input logic [LANES-1:0][LANE_VREG_WORDS-1:0][31:0] i_v0,

    // W1 bookings of the current cycle, and whether it is a reduction's, by tree
    input logic [VRF_BANKS-1:0] i_w1_booked,
    input logic [    TREES-1:0] i_tree_slot,

    output sb_query_t        o_query,
    input  logic             i_hazard,
    output sb_read_update_t  o_read_update,
    output sb_event_t        o_mask_read,
    output sb_write_update_t o_write_update,
    output sb_event_t        o_done,
    output vdone_t           o_done_info,
    output sb_event_t        o_reduce_done,

    output pipe_issue_t                  o_issue,
    output logic        [LANES-1:0][3:0] o_active,
    output logic        [LANES-1:0][3:0] o_mask_bits,

    // Lane results in the execute cycle
    input logic [LANES-1:0][31:0] i_lane_a,
    input logic [LANES-1:0][31:0] i_lane_b,
    input logic [LANES-1:0][3:0] i_lane_compare,
    input logic [LANES-1:0][3:0][31:0] i_red_acc,

    output vrf_write_t [LANES-1:0] o_write,
    output logic                   o_write_mask,
    output vrf_write_t             o_scalar_write
);

  sb_query_t pipe_query;
  pipe_stage_t [ALU_WRITE_DELAY-1:0] stages;
  pipe_stage_t execute;
  pipe_stage_t writeback;
  pipe_stage_t write_stage;
  vrf_write_t [LANES-1:0] group_write;
  sb_event_t pipe_done;
  logic mask_hold;
  logic scalar_op;
  logic scalar_hold;
  logic fsum_hold;

  fm_vpipe #(
      .LANES      (LANES),
      .KIND       (PIPE_ALU),
      .WRITE_DELAY(ALU_WRITE_DELAY)
  ) u_pipe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_uop_valid   (i_uop_valid),
      .i_uop         (i_uop),
      .o_uop_ready   (o_uop_ready),
      .i_v0          (i_v0),
      .o_query       (pipe_query),
      .i_hazard      (i_hazard || mask_hold || scalar_hold || fsum_hold),
      .o_read_update (o_read_update),
      .o_mask_read   (o_mask_read),
      .o_write_update(o_write_update),
      .o_done        (pipe_done),
      .o_issue       (o_issue),
      .o_active      (o_active),
      .o_mask_bits   (o_mask_bits),
      .o_stages      (stages),
      .o_write       (group_write)
  );

  assign execute = stages[0];
  assign writeback = stages[1];
  assign write_stage = stages[ALU_WRITE_DELAY-1];

  // Mask unit: pack compare bits of one group into their destination word
  mask_word_t packed_word;
  mask_word_t assembly_r;
  mask_word_t head_word;
  logic assembly_valid_r;
  logic mask_group;
  logic same_word;
  logic flush;
  logic mask_push;
  logic mask_ready;
  logic mask_valid;
  logic mask_write;
  logic group_write_now;
  logic stage_done;
  logic [$clog2(MASK_WORDS+1)-1:0] mask_count;

  assign mask_group = execute.valid && (execute.dest_kind == DEST_MASK);

  always_comb begin
    logic [15:0] values;
    logic [15:0] enables;
    int per_word;
    logic [9:0] first_element;
    logic [4:0] offset;
    logic [4:0] word;
    per_word = (execute.ew == EW_8) ? 4 : (execute.ew == EW_16) ? 2 : 1;
    values   = '0;
    enables  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int slot = 0; slot < 4; slot++) begin
        if (slot < per_word) begin
          values[lane*per_word+slot]  = i_lane_compare[lane][slot];
          enables[lane*per_word+slot] = execute.bits[lane][32/per_word*slot];
        end
      end
    end
    first_element = 10'(execute.group) * 10'(LANES * per_word);
    offset = first_element[4:0];
    word = first_element[9:5];
    packed_word.lane = ($clog2(MAX_LANES))'(word % 5'(LANES));
    packed_word.addr = VADDR_W'({execute.vd, 1'b0}) + VADDR_W'(word / 5'(LANES));
    packed_word.data = 32'(values) << offset;
    packed_word.bits = 32'(enables) << offset;
    packed_word.last = execute.last;
    packed_word.id = execute.id;
  end

  // Groups of one word are merged, and a word moves on to the queue when the
  // next group belongs to another word or the compare has ended
  assign same_word = assembly_valid_r && !assembly_r.last &&
      (assembly_r.addr == packed_word.addr) && (assembly_r.lane == packed_word.lane);
  assign flush = assembly_valid_r && (assembly_r.last || (mask_group && !same_word));
  assign mask_push = flush && mask_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      assembly_valid_r <= 1'b0;
    end else if (mask_group) begin
      assembly_valid_r <= 1'b1;
    end else if (mask_push) begin
      assembly_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mask_group && same_word) begin
      assembly_r.data <= assembly_r.data | packed_word.data;
      assembly_r.bits <= assembly_r.bits | packed_word.bits;
      assembly_r.last <= packed_word.last;
    end else if (mask_group) begin
      assembly_r <= packed_word;
    end
  end

  fm_fifo #(
      .T    (mask_word_t),
      .DEPTH(MASK_WORDS)
  ) u_mask_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mask_push),
      .o_ready(mask_ready),
      .i_data (assembly_r),
      .o_valid(mask_valid),
      .i_ready(mask_write),
      .o_data (head_word),
      .o_count(mask_count)
  );

  // A group issued now may push a word next cycle, so a slot must be left
  // after the push of this cycle
  assign mask_hold = (32'(mask_count) + 32'(mask_push)) >= MASK_WORDS;

  // A scalar result completes at writeback, one stage before the write stage.
  // It must not issue right behind a last group that completes at the write
  // stage, because both would then report in the same cycle.
  assign scalar_op = alu_op_e'(o_issue.op) inside {ALU_CPOP, ALU_FIRST, ALU_MVXS};
  assign scalar_hold = scalar_op && (execute.valid || execute.marker) && execute.last &&
      ((execute.dest_kind inside {DEST_GROUPS, DEST_NONE}) ||
       (execute.marker && execute.dest_kind == DEST_REDUCE) ||
       (execute.marker && execute.dest_kind == DEST_MASK));

  // The word shares the lanes' ALU write with the group writes and its
  // completion shares o_done, so it also waits for a cycle without either
  assign group_write_now = write_stage.valid && (write_stage.dest_kind == DEST_GROUPS);
  assign mask_write = mask_valid && !i_w1_booked[head_word.addr[0]] && !group_write_now &&
      !(head_word.last && stage_done);

  always_comb begin
    o_write = group_write;
    o_write_mask = mask_write;
    if (mask_write) begin
      for (int lane = 0; lane < LANES; lane++) begin
        o_write[lane].addr = head_word.addr;
        o_write[lane].data = head_word.data;
        o_write[lane].bits = (head_word.lane == ($clog2(MAX_LANES))'(lane)) ? head_word.bits : '0;
      end
    end
  end

  // Scalar results: vmv.x.s, vcpop.m, vfirst.m
  logic [31:0] move_r;
  logic [LANES-1:0][31:0] count_words_r;
  logic [8:0] count_r;
  logic first_found_r;
  logic [8:0] first_index_r;
  logic [8:0] count_total;
  logic first_found;
  logic [8:0] first_index;
  logic [31:0] scalar_result;

  always_ff @(posedge i_clk) begin
    if (execute.valid && execute.dest_kind == DEST_SCALAR) begin
      unique case (execute.ew)
        EW_8: move_r <= {{24{i_lane_a[0][7]}}, i_lane_a[0][7:0]};
        EW_16: move_r <= {{16{i_lane_a[0][15]}}, i_lane_a[0][15:0]};
        default: move_r <= i_lane_a[0];
      endcase
      for (int lane = 0; lane < LANES; lane++) begin
        count_words_r[lane] <= i_lane_a[lane] & execute.bits[lane];
      end
    end
  end

  always_comb begin
    logic [8:0] group_count;
    logic group_found;
    logic [8:0] group_first;
    group_count = '0;
    group_found = 1'b0;
    group_first = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      group_count += 9'($countones(count_words_r[lane]));
      for (int bit_index = 31; bit_index >= 0; bit_index--) begin
        if (count_words_r[lane][bit_index]) begin
          group_found = 1'b1;
          group_first = 9'(writeback.group) * 9'(32 * LANES) + 9'(32 * lane + bit_index);
        end
      end
    end
    if (!writeback.valid) begin
      group_count = '0;
      group_found = 1'b0;
    end
    count_total = (writeback.first ? '0 : count_r) + group_count;
    first_found = (!writeback.first && first_found_r) || group_found;
    first_index = (!writeback.first && first_found_r) ? first_index_r : group_first;
  end

  always_ff @(posedge i_clk) begin
    if ((writeback.valid || writeback.marker) && writeback.dest_kind == DEST_SCALAR) begin
      count_r <= count_total;
      first_found_r <= first_found;
      first_index_r <= first_index;
    end
  end

  always_comb begin
    unique case (alu_op_e'(writeback.op))
      ALU_CPOP:  scalar_result = 32'(count_total);
      ALU_FIRST: scalar_result = first_found ? 32'(first_index) : '1;
      default:   scalar_result = move_r;
    endcase
  end

  // Reductions
  logic [31:0] red_scalar_r;
  logic launch;
  logic tree_valid;
  logic [31:0] tree_result;
  ew_e tree_ew;
  logic [SB_ID_W-1:0] tree_id;
  logic [4:0] tree_vd;
  alu_op_e writeback_op;
  logic widening;
  ew_e out_ew;

  always_ff @(posedge i_clk) begin
    if (execute.valid && execute.first && execute.dest_kind == DEST_REDUCE) begin
      red_scalar_r <= i_lane_b[0];
    end
  end

  assign writeback_op = alu_op_e'(writeback.op);
  assign widening = writeback_op inside {ALU_WREDSUM, ALU_WREDSUMU};
  assign out_ew = widening ? ew_e'(writeback.ew + 1'b1) : writeback.ew;
  assign launch = writeback.valid && writeback.last && (writeback.dest_kind == DEST_REDUCE) &&
      (writeback_op != ALU_FREDSUM);

  fm_vreduce #(
      .LANES(LANES)
  ) u_tree (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (launch),
      .i_op    (red_op_of(writeback_op)),
      .i_out_ew(out_ew),
      .i_signed(writeback_op inside {ALU_REDMAX, ALU_REDMIN}),
      .i_acc   (i_red_acc),
      .i_scalar(red_scalar_r),
      .i_id    (writeback.id),
      .i_vd    (writeback.vd),
      .i_slot  (i_tree_slot[TREE_INT]),
      .o_valid (tree_valid),
      .o_result(tree_result),
      .o_out_ew(tree_ew),
      .o_id    (tree_id),
      .o_vd    (tree_vd)
  );

  // vfredsum.vs. Its last group leaves the lane adders FADD_LATENCY cycles
  // after writeback, and only then are the accumulators launched.
  localparam int FSUM_WAIT_W = $clog2(2 * LANES + 1);
  localparam int IN_FLIGHT_W = $clog2(FSUM_IN_FLIGHT + 1);

  logic fsum_query;
  logic reduction_start;
  logic fsum_last_issue;
  logic [FADD_LATENCY-1:0] fsum_launch_r;
  logic [SB_ID_W-1:0] fsum_launch_id_r;
  logic [4:0] fsum_launch_vd_r;
  logic [FSUM_WAIT_W-1:0] fsum_age_r;
  logic [IN_FLIGHT_W-1:0] fsum_in_flight_r;
  logic fsum_writeback;
  logic fsum_valid;
  logic [31:0] fsum_result;
  logic [SB_ID_W-1:0] fsum_id;
  logic [4:0] fsum_vd;

  assign fsum_query = alu_op_e'(o_issue.op) == ALU_FREDSUM;
  assign fsum_last_issue = o_issue.valid && pipe_query.reduce_last && fsum_query;

  // A reduction starts in the accumulators only after the last sum has left
  // them. A vfredsum.vs also waits until the tree has walked the first level
  // of the one before, and for a free context.
  assign reduction_start = pipe_query.valid && o_issue.first &&
      (alu_op_e'(o_issue.op) inside {[ALU_REDSUM : ALU_WREDSUM], [ALU_FREDSUM : ALU_FREDMIN]});
  assign fsum_hold = reduction_start && ((32'(fsum_age_r) < FADD_LATENCY) ||
      (fsum_query && ((32'(fsum_age_r) < 2 * LANES - 1) ||
                      (32'(fsum_in_flight_r) == FSUM_IN_FLIGHT))));

  always_comb begin
    o_query = pipe_query;
    o_query.reduce_fsum = pipe_query.reduce_last && fsum_query;
    if (fsum_hold) o_query.valid = 1'b0;
  end

  // Cycles since the last group of the latest vfredsum.vs, sums in flight
  // and the launch delay
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fsum_age_r <= FSUM_WAIT_W'(2 * LANES);
      fsum_in_flight_r <= '0;
      fsum_launch_r <= '0;
    end else begin
      if (fsum_last_issue) fsum_age_r <= '0;
      else if (32'(fsum_age_r) < 2 * LANES) fsum_age_r <= fsum_age_r + 1'b1;
      fsum_in_flight_r <= fsum_in_flight_r + IN_FLIGHT_W'(fsum_last_issue) -
          IN_FLIGHT_W'(fsum_valid);
      fsum_launch_r <= {fsum_launch_r[FADD_LATENCY-2:0], fsum_writeback};
    end
  end

  assign fsum_writeback = writeback.valid && writeback.last && (writeback_op == ALU_FREDSUM);

  always_ff @(posedge i_clk) begin
    if (fsum_writeback) begin
      fsum_launch_id_r <= writeback.id;
      fsum_launch_vd_r <= writeback.vd;
    end
  end

  fm_vfreduce #(
      .LANES(LANES)
  ) u_fsum_tree (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (fsum_launch_r[FADD_LATENCY-1]),
      .i_acc   (i_red_acc),
      .i_scalar(red_scalar_r),
      .i_id    (fsum_launch_id_r),
      .i_vd    (fsum_launch_vd_r),
      .i_slot  (i_tree_slot[TREE_FSUM]),
      .o_valid (fsum_valid),
      .o_result(fsum_result),
      .o_id    (fsum_id),
      .o_vd    (fsum_vd)
  );

  // The two trees write element 0 of vd in cycles booked for each alone
  always_comb begin
    o_scalar_write = '0;
    o_scalar_write.addr = {tree_vd, 1'b0};
    o_scalar_write.data = tree_result;
    if (tree_valid) begin
      unique case (tree_ew)
        EW_8: o_scalar_write.bits = 32'h0000_00FF;
        EW_16: o_scalar_write.bits = 32'h0000_FFFF;
        default: o_scalar_write.bits = 32'hFFFF_FFFF;
      endcase
    end
    if (fsum_valid) begin
      o_scalar_write.addr = {fsum_vd, 1'b0};
      o_scalar_write.data = fsum_result;
      o_scalar_write.bits = 32'hFFFF_FFFF;
    end
  end

  // Completions: element-wise and empty reductions from the write stage,
  // scalar results from writeback, compares from the mask unit and
  // reductions from the tree
  always_comb begin
    o_done = pipe_done;
    o_done_info = '0;
    if (write_stage.valid && write_stage.dest_kind == DEST_MASK) o_done.valid = 1'b0;
    if (write_stage.marker && write_stage.last && write_stage.dest_kind == DEST_REDUCE) begin
      o_done.valid = 1'b1;
      o_done.id = write_stage.id;
    end
    if ((writeback.valid || writeback.marker) && writeback.last &&
        writeback.dest_kind == DEST_SCALAR) begin
      o_done.valid = 1'b1;
      o_done.id = writeback.id;
      o_done_info.result = scalar_result;
    end
    stage_done = o_done.valid;
    if (mask_write && head_word.last) begin
      o_done.valid = 1'b1;
      o_done.id = head_word.id;
    end
    o_reduce_done.valid = tree_valid || fsum_valid;
    o_reduce_done.id = fsum_valid ? fsum_id : tree_id;
  end

  // Lanes other than 0 only matter for their A operand, and the write stage
  // only for its completion
  logic unused_lanes;
  assign unused_lanes = ^{i_lane_b[LANES-1:1], execute.group_done, execute.op,
                          execute.waddr, writeback.group_done, writeback.waddr, writeback.bits,
                          write_stage.first, write_stage.group_done, write_stage.op,
                          write_stage.ew, write_stage.vd, write_stage.group, write_stage.waddr,
                          write_stage.bits};

`ifndef SYNTHESIS
  // Compare bits of one group land in exactly one lane
  property p_mask_write_one_lane;
    @(posedge i_clk) disable iff (!i_rst_n) mask_write |-> int'(head_word.lane) < LANES;
  endproperty
  assert property (p_mask_write_one_lane);

  // The hold keeps a slot for every compare group in flight
  property p_mask_push_room;
    @(posedge i_clk) disable iff (!i_rst_n) mask_group && flush |-> mask_ready;
  endproperty
  assert property (p_mask_push_room);

  // A mask word is written only in a cycle that no pipe booked for its bank
  property p_mask_write_free;
    @(posedge i_clk) disable iff (!i_rst_n) mask_write |-> !i_w1_booked[head_word.addr[0]];
  endproperty
  assert property (p_mask_write_free);

  // The tree result always has a reduction waiting for it
  property p_tree_result_expected;
    @(posedge i_clk) disable iff (!i_rst_n) tree_valid |-> o_scalar_write.bits != '0;
  endproperty
  assert property (p_tree_result_expected);

  // The two trees never write in one cycle
  property p_one_tree_result;
    @(posedge i_clk) disable iff (!i_rst_n) !(tree_valid && fsum_valid);
  endproperty
  assert property (p_one_tree_result);

  property p_fsum_expected;
    @(posedge i_clk) disable iff (!i_rst_n) fsum_valid |-> fsum_in_flight_r != '0;
  endproperty
  assert property (p_fsum_expected);

  // The lanes launch a vfredsum.vs only at EW_32
  property p_fsum_word;
    @(posedge i_clk) disable iff (!i_rst_n) o_issue.valid && fsum_query |-> o_issue.ew == EW_32;
  endproperty
  assert property (p_fsum_word);
`endif

endmodule
