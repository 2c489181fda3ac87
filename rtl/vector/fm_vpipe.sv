// Group sequencer of one arithmetic pipe (ALU, multiply or NLU)
//
// The pipe takes its micro-ops in order and walks each one's element groups,
// one group (or, for 16-bit NLU operations, one half group) per cycle. Before
// issuing a group it asks the scoreboard whether an older instruction still
// has to write a source word or read or write the destination word. A masked
// instruction first waits for v0 and copies it, so v0 is free for a later
// writer from then on. Issued groups travel down a delay line that matches
// the lanes' latency and reports each register-file write to the scoreboard.
module fm_vpipe
  import fm_pkg::*;
  import fm_vector_pkg::*;
#(
    parameter int LANES = 4,
    parameter pipe_e KIND = PIPE_ALU,
    parameter int WRITE_DELAY = ALU_WRITE_DELAY
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_uop_valid,
    input  uop_t i_uop,
    output logic o_uop_ready,

    input logic [LANES-1:0][LANE_VREG_WORDS-1:0][31:0] i_v0,

    output sb_query_t        o_query,
    input  logic             i_hazard,
    output sb_read_update_t  o_read_update,
    output sb_event_t        o_mask_read,
    output sb_write_update_t o_write_update,
    output sb_event_t        o_done,

    // Lane control in the issue cycle
    output pipe_issue_t                  o_issue,
    output logic        [LANES-1:0][3:0] o_active,
    output logic        [LANES-1:0][3:0] o_mask_bits,

    // Issued groups, stage k is k + 1 cycles after issue
    output pipe_stage_t [WRITE_DELAY-1:0] o_stages,
    output vrf_write_t  [      LANES-1:0] o_write
);

  localparam int VLEN = LANES * LANE_VREG_BITS;
  localparam int INDEX_W = 10;

  typedef enum logic {
    PHASE_MASK,
    PHASE_RUN
  } phase_e;

  logic fifo_valid;
  uop_t fifo_uop;
  logic fifo_pop;
  logic [1:0] unused_count;

  logic current_valid_r;
  uop_t current_r;
  phase_e phase_r;
  logic [GROUP_W-1:0] group_r;
  logic step_r;
  logic [VLEN-1:0] mask_r;

  logic empty_uop;
  logic last_step;
  logic last_group;
  logic issue;
  logic marker;
  logic finishing;
  logic capture_mask;
  logic [VLEN-1:0] v0_bits;
  pipe_stage_t stage_in;
  pipe_stage_t [WRITE_DELAY-1:0] stages_r;
  logic [WRITE_DELAY-1:0] stage_valid_r;
  logic [WRITE_DELAY-1:0] stage_marker_r;

  fm_fifo #(
      .T    (uop_t),
      .DEPTH(2)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_uop_valid),
      .o_ready(o_uop_ready),
      .i_data (i_uop),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_uop),
      .o_count(unused_count)
  );

  // v0 as one bit vector, word w in lane w mod LANES
  always_comb begin
    for (int word = 0; word < VLEN / 32; word++) begin
      v0_bits[32*word+:32] = i_v0[word%LANES][word/LANES];
    end
  end

  assign empty_uop  = (current_r.group_first >= current_r.group_end);
  assign last_step  = (KIND != PIPE_NLU) || (current_r.ew != EW_16) || step_r;
  assign last_group = (group_r == current_r.group_end - 1'b1);

  // Scoreboard query for the current group
  always_comb begin
    logic first_group;
    first_group = (group_r == current_r.group_first);
    o_query = '0;
    o_query.valid = current_valid_r && (phase_r == PHASE_MASK || !empty_uop);
    o_query.id = current_r.id;
    if (phase_r == PHASE_MASK) begin
      o_query.reads[0] = '{lo: '0, hi: VFRONT_W'(LANE_VREG_WORDS)};
    end else begin
      if (current_r.vs2_used) o_query.reads[0] = word_range(current_r.vs2, group_r, 1);
      if (current_r.vs1_vector) begin
        if (current_r.dest_kind != DEST_REDUCE) begin
          o_query.reads[1] = word_range(current_r.vs1, group_r, 1);
        end else if (first_group) begin
          o_query.reads[1] = word_range(current_r.vs1, '0, 1);
        end
      end
      if (current_r.vd_read) o_query.reads[2] = word_range(current_r.vd, group_r, 1);
      unique case (current_r.dest_kind)
        DEST_GROUPS: o_query.write = word_range(current_r.vd, group_r, 1);
        DEST_MASK: o_query.write = word_range(current_r.vd, '0, GROUP_W'(LANE_VREG_WORDS));
        DEST_REDUCE: o_query.write = word_range(current_r.vd, '0, 1);
        default: o_query.write = EMPTY_RANGE;
      endcase

      // Compares book nothing, because the mask unit writes in free W1 cycles
      if (!empty_uop) begin
        if (current_r.dest_kind == DEST_GROUPS) o_query.write_banks[o_query.write.lo[0]] = 1'b1;
        o_query.reduce_last = (current_r.dest_kind == DEST_REDUCE) && last_group && last_step;
      end
    end
  end

  assign capture_mask = current_valid_r && (phase_r == PHASE_MASK) && !i_hazard;
  assign marker = current_valid_r && (phase_r == PHASE_RUN) && empty_uop && !i_hazard;
  assign issue = current_valid_r && (phase_r == PHASE_RUN) && !empty_uop && !i_hazard;
  assign finishing = marker || (issue && last_group && last_step);
  assign fifo_pop = fifo_valid && (!current_valid_r || finishing);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_valid_r <= 1'b0;
      phase_r <= PHASE_RUN;
      group_r <= '0;
      step_r <= 1'b0;
    end else begin
      if (fifo_pop) begin
        current_valid_r <= 1'b1;
        phase_r <= (fifo_uop.masked && (fifo_uop.group_first < fifo_uop.group_end)) ?
            PHASE_MASK : PHASE_RUN;
        group_r <= fifo_uop.group_first;
        step_r <= 1'b0;
      end else if (finishing) begin
        current_valid_r <= 1'b0;
      end else if (capture_mask) begin
        phase_r <= PHASE_RUN;
      end else if (issue) begin
        if (last_step) begin
          group_r <= group_r + 1'b1;
          step_r  <= 1'b0;
        end else begin
          step_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop) current_r <= fifo_uop;
    if (capture_mask) mask_r <= v0_bits;
  end

  // Element enables of the current group in every lane
  logic [LANES-1:0][3:0] body;
  logic [LANES-1:0][31:0] group_bits;
  logic [32:0] low_mask;
  logic [32:0] high_mask;

  always_comb begin
    logic [INDEX_W-1:0] base;
    logic [  INDEX_W:0] low;
    logic [  INDEX_W:0] high;
    low_mask = '0;
    high_mask = '0;
    base = '0;
    low = '0;
    high = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [INDEX_W-1:0] word;
      word = INDEX_W'(group_r) * INDEX_W'(LANES) + INDEX_W'(lane);
      group_bits[lane] = '0;
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        logic [INDEX_W-1:0] element;
        logic in_step;
        unique case (current_r.ew)
          EW_8: element = {word[INDEX_W-3:0], 2'(byte_index)};
          EW_16: element = {word[INDEX_W-2:0], 1'(byte_index / 2)};
          default: element = word;
        endcase
        in_step = (KIND != PIPE_NLU) || (current_r.ew != EW_16) || (step_r == 1'(byte_index / 2));
        body[lane][byte_index] = in_step && (element >= INDEX_W'(current_r.vstart)) &&
            (element < INDEX_W'(current_r.vl));
        o_mask_bits[lane][byte_index] = mask_r[element[$clog2(VLEN)-1:0]];
        o_active[lane][byte_index] = body[lane][byte_index] &&
            (!current_r.masked || o_mask_bits[lane][byte_index]);
      end

      // Mask-register operations work on single bits
      if (current_r.ew == EW_BIT) begin
        base = {word[INDEX_W-6:0], 5'd0};
        low  = (INDEX_W'(current_r.vstart) > base) ? {1'b0, INDEX_W'(current_r.vstart) - base} : '0;
        high = (INDEX_W'(current_r.vl) > base) ? {1'b0, INDEX_W'(current_r.vl) - base} : '0;
        if (low > 32) low = 32;
        if (high > 32) high = 32;
        low_mask = (33'd1 << low) - 1'b1;
        high_mask = (33'd1 << high) - 1'b1;
        group_bits[lane] = high_mask[31:0] & ~low_mask[31:0];
        if (current_r.masked) group_bits[lane] &= mask_r[{word[$clog2(VLEN/32)-1:0], 5'd0}+:32];
      end else if (KIND == PIPE_ALU && alu_op_e'(current_r.op) == ALU_MERGE) begin
        group_bits[lane] = expand_bytes(body[lane]);
      end else begin
        group_bits[lane] = expand_bytes(o_active[lane]);
      end
    end
  end

  // Lane control
  always_comb begin
    o_issue = '0;
    o_issue.valid = issue;
    o_issue.op = current_r.op;
    o_issue.ew = current_r.ew;
    o_issue.raddr_a = VADDR_W'(word_range(current_r.vs2, group_r, 1).lo);
    o_issue.raddr_b = (current_r.dest_kind == DEST_REDUCE) ? {current_r.vs1, 1'b0} :
        VADDR_W'(word_range(current_r.vs1, group_r, 1).lo);
    o_issue.raddr_c = VADDR_W'(word_range(current_r.vd, group_r, 1).lo);
    o_issue.vs1_vector = current_r.vs1_vector;
    o_issue.scalar = current_r.scalar;
    o_issue.first = (group_r == current_r.group_first) && !step_r;
    o_issue.step = step_r;
    o_issue.group_low = 2'(group_r);
  end

  // Delay line
  always_comb begin
    stage_in = '0;
    stage_in.valid = issue;
    stage_in.marker = marker;
    stage_in.first = marker || o_issue.first;
    stage_in.last = finishing;
    stage_in.group_done = issue && last_step;
    stage_in.id = current_r.id;
    stage_in.dest_kind = current_r.dest_kind;
    stage_in.op = current_r.op;
    stage_in.ew = current_r.ew;
    stage_in.vd = current_r.vd;
    stage_in.group = group_r;
    stage_in.waddr = o_issue.raddr_c;
    for (int lane = 0; lane < LANES; lane++) stage_in.bits[lane] = group_bits[lane];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r  <= '0;
      stage_marker_r <= '0;
    end else begin
      stage_valid_r  <= {stage_valid_r[WRITE_DELAY-2:0], stage_in.valid};
      stage_marker_r <= {stage_marker_r[WRITE_DELAY-2:0], stage_in.marker};
    end
  end

  // Payload loads only with a valid group, so idle stages hold still
  always_ff @(posedge i_clk) begin
    if (stage_in.valid || stage_in.marker) stages_r[0] <= stage_in;
    for (int stage = 1; stage < WRITE_DELAY; stage++) begin
      if (stage_valid_r[stage-1] || stage_marker_r[stage-1]) stages_r[stage] <= stages_r[stage-1];
    end
  end

  always_comb begin
    for (int stage = 0; stage < WRITE_DELAY; stage++) begin
      o_stages[stage] = stages_r[stage];
      o_stages[stage].valid = stage_valid_r[stage];
      o_stages[stage].marker = stage_marker_r[stage];
    end
  end


  // Register-file write and scoreboard reports at the end of the delay line
  pipe_stage_t write_stage;
  assign write_stage = o_stages[WRITE_DELAY-1];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_write[lane] = '0;
      o_write[lane].addr = write_stage.waddr;
      if (write_stage.valid && write_stage.dest_kind == DEST_GROUPS) begin
        o_write[lane].bits = write_stage.bits[lane];
      end
    end
  end

  always_comb begin
    o_read_update = '0;
    o_read_update.valid = issue && last_step;
    o_read_update.id = current_r.id;
    o_read_update.front_a = word_range(current_r.vs2, group_r + 1'b1, 0).lo;
    o_read_update.front_b = (current_r.dest_kind == DEST_REDUCE) ?
        word_range(current_r.vs1, '0, 1).hi : word_range(current_r.vs1, group_r + 1'b1, 0).lo;

    o_mask_read.valid = capture_mask;
    o_mask_read.id = current_r.id;

    o_write_update.valid = write_stage.valid && write_stage.group_done &&
        (write_stage.dest_kind == DEST_GROUPS);
    o_write_update.id = write_stage.id;
    o_write_update.front = VFRONT_W'(write_stage.waddr) + 1'b1;

    o_done.valid = (write_stage.valid || write_stage.marker) && write_stage.last &&
        (write_stage.dest_kind inside {DEST_GROUPS, DEST_MASK, DEST_NONE});
    o_done.id = write_stage.id;
  end

  // Fields that only the ALU controller reads from the delay line
  logic unused_fields;
  assign unused_fields = ^{write_stage.first, write_stage.op, write_stage.ew, write_stage.vd,
                           write_stage.group, current_r.pipe, current_r.index_sew,
                           current_r.mem_kind, current_r.store, current_r.stride,
                           current_r.data_regs, current_r.index_regs, current_r.serial,
                           current_r.scalar_result, low_mask[32], high_mask[32], unused_count};

`ifndef SYNTHESIS
  property p_uop_handshake;
    @(posedge i_clk) disable iff (!i_rst_n) i_uop_valid |-> o_uop_ready;
  endproperty
  assert property (p_uop_handshake);

  // A group issues only when the scoreboard sees no older writer or reader in the way
  property p_issue_clear;
    @(posedge i_clk) disable iff (!i_rst_n) issue |-> o_query.valid && !i_hazard;
  endproperty
  assert property (p_issue_clear);

  property p_group_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
        issue |-> (group_r >= current_r.group_first) && (group_r < current_r.group_end);
  endproperty
  assert property (p_group_in_range);
`endif

endmodule
