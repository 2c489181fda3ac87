// Request generator of the vector load-store unit
//
// Four stages cut the current memory instruction into batches. Stage 1 asks
// the scoreboard and reads store data and indices from the lanes, stage 2
// forms addresses, byte enables and aligned store data, and stage 3 checks
// every element and cuts the batch before the first faulting element of a
// serialized instruction. Stage 4 offers the batch to the lane port queues.
module fm_vlsu_gen
  import fm_pkg::*;
  import fm_vector_pkg::*;
#(
    parameter int LANES = 4,
    parameter int CLUSTERS = LARGE_CLUSTERS,
    parameter int TCDM_BYTES = LARGE_BANKS * LARGE_BANK_WORDS * 4,
    parameter int L2_BYTES = LARGE_L2_BYTES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_cluster_id,

    // Instruction context
    input uop_t                            i_uop,
    input logic [LANES*LANE_VREG_BITS-1:0] i_mask,
    input logic [                     1:0] i_size_log,
    input logic [                     1:0] i_index_log,
    input logic [                     8:0] i_evl,
    input logic                            i_word_mode,
    input logic [                     1:0] i_offset,
    input logic [         LSU_BATCH_W-1:0] i_batch_first,
    input logic [         LSU_BATCH_W-1:0] i_batch_end,
    input logic [         LSU_BATCH_W-1:0] i_group_end,

    // Control from the instruction state machine
    input  logic i_start,
    input  logic i_mask_phase,
    input  logic i_run,
    input  logic i_abort,
    output logic o_idle,

    output sb_query_t       o_query,
    input  logic            i_hazard,
    output sb_read_update_t o_read_update,

    output logic [VADDR_W-1:0]       o_raddr_data,
    input  logic [  LANES-1:0][31:0] i_data,
    output logic [VADDR_W-1:0]       o_raddr_index,
    input  logic [  LANES-1:0][31:0] i_index,

    input logic [3:0][ 7:0] i_pmp_cfg,
    input logic [3:0][31:0] i_pmp_addr,
    input logic             i_priv_user,

    // Batch offered to the port queues, taken when i_can_push is high
    output logic                              o_batch_valid,
    output logic       [LSU_BATCH_W-1:0]      o_batch,
    output logic       [      LANES-1:0]      o_push,
    output lsu_entry_t [      LANES-1:0]      o_entry,
    output logic       [      LANES-1:0][3:0] o_bytes,
    input  logic                              i_can_push,

    // First faulting element of the offered batch
    output logic                o_fault,
    output logic [         3:0] o_fault_cause,
    output logic [VSTART_W-1:0] o_fault_index,
    output logic [        31:0] o_fault_tval
);

  localparam int VLEN = LANES * LANE_VREG_BITS;
  localparam int LANE_W = $clog2(LANES);
  localparam int GROUP_BYTES = 4 * LANES;
  localparam int GROUP_BYTES_W = $clog2(GROUP_BYTES);
  localparam int BATCH_W = LSU_BATCH_W;
  localparam int INDEX_W = LSU_INDEX_W;

  // Element activity from vstart, vl and the captured mask
  function automatic logic element_active(logic [INDEX_W-1:0] element);
    logic active;
    active = (element >= INDEX_W'(i_uop.vstart)) && (element < INDEX_W'(i_evl));
    if (i_uop.masked) active &= i_mask[element[$clog2(VLEN)-1:0]];
    return active;
  endfunction

  // Active bytes of lane word `lane` in data group `group`
  function automatic logic [3:0] group_bytes(logic [BATCH_W-1:0] group, int lane);
    logic [3:0] bytes;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      logic [INDEX_W-1:0] stream_byte;
      stream_byte = (INDEX_W'(group) << GROUP_BYTES_W) + INDEX_W'(4 * lane + byte_index);
      bytes[byte_index] = (group < i_group_end) && element_active(stream_byte >> i_size_log);
    end
    return bytes;
  endfunction

  logic load;
  logic indexed;

  assign load = !i_uop.store;
  assign indexed = i_uop.mem_kind inside {MEM_INDEXED, MEM_ORDERED};

  // Stage 1: scoreboard and register-file reads
  logic [BATCH_W-1:0] issue_batch_r;
  logic generate_done_r;
  logic stall;
  logic issue;
  logic [BATCH_W-1:0] issue_batch_nxt;
  logic [BATCH_W-1:0] data_group;
  logic [BATCH_W-1:0] index_group;
  logic data_group_valid_r;
  logic [VFRONT_W-1:0] data_front_r;
  logic [VFRONT_W-1:0] index_front_r;
  vrange_t data_range;
  vrange_t index_range;

  logic stage2_valid_r;
  logic [BATCH_W-1:0] stage2_batch_r;
  logic [LANES-1:0][31:0] stage2_data_r;
  logic [LANES-1:0][31:0] stage2_index_r;

  logic stage3_valid_r;
  logic [BATCH_W-1:0] stage3_batch_r;
  logic [LANES-1:0] stage3_active_r;
  logic [LANES-1:0][31:0] stage3_addr_r;
  logic [LANES-1:0][3:0] stage3_be_r;
  logic [LANES-1:0][31:0] stage3_wdata_r;
  logic [LANES-1:0][3:0] stage3_bytes_r;

  logic stage4_valid_r;
  logic [BATCH_W-1:0] stage4_batch_r;
  logic [LANES-1:0] stage4_push_r;
  lsu_entry_t [LANES-1:0] stage4_entry_r;
  logic [LANES-1:0][3:0] stage4_bytes_r;
  logic stage4_fault_r;
  logic [3:0] stage4_cause_r;
  logic [VSTART_W-1:0] stage4_fault_index_r;
  logic [31:0] stage4_tval_r;

  assign issue = i_run && !generate_done_r && !stall && !i_hazard;

  // Register words of the next batch. We work them out a cycle ahead, so that
  // the scoreboard and bank checks of the batch start from registers. The
  // instruction fields are already stable in the start cycle.
  always_comb begin
    issue_batch_nxt = issue_batch_r;
    if (issue) issue_batch_nxt = issue_batch_r + 1'b1;
    else if (i_start) issue_batch_nxt = i_batch_first;

    if (i_word_mode) data_group = issue_batch_nxt;
    else data_group = BATCH_W'(issue_batch_nxt >> (2'd2 - i_size_log));
    index_group = BATCH_W'(issue_batch_nxt >> (2'd2 - i_index_log));
  end

  always_ff @(posedge i_clk) begin
    data_group_valid_r <= (data_group < i_group_end);
    data_front_r <= word_range(i_uop.vd, GROUP_W'(data_group), 1).lo;
    index_front_r <= word_range(i_uop.vs2, GROUP_W'(index_group), 1).lo;
  end

  assign data_range  = '{lo: data_front_r, hi: data_front_r + 1'b1};
  assign index_range = '{lo: index_front_r, hi: index_front_r + 1'b1};

  always_comb begin
    o_query = '0;
    o_query.valid = i_mask_phase || (i_run && !generate_done_r);
    o_query.id = i_uop.id;
    if (i_mask_phase) begin
      o_query.reads[0] = '{lo: '0, hi: VFRONT_W'(LANE_VREG_WORDS)};
    end else begin
      if (data_group_valid_r && !load) o_query.reads[0] = data_range;
      if (data_group_valid_r && load) o_query.write = data_range;
      if (indexed) o_query.reads[1] = index_range;
    end
  end

  assign o_raddr_data  = VADDR_W'(data_front_r);
  assign o_raddr_index = VADDR_W'(index_front_r);

  always_comb begin
    logic [BATCH_W-1:0] next;
    next = issue_batch_r + 1'b1;
    o_read_update = '0;
    o_read_update.valid = issue;
    o_read_update.id = i_uop.id;
    if (i_word_mode) begin
      o_read_update.front_a = word_range(i_uop.vd, GROUP_W'(next), 0).lo;
    end else begin
      o_read_update.front_a = word_range(i_uop.vd, GROUP_W'(next >> (2'd2 - i_size_log)), 0).lo;
    end
    o_read_update.front_b = word_range(i_uop.vs2, GROUP_W'(next >> (2'd2 - i_index_log)), 0).lo;
  end

  // Stage 2: addresses, store data and byte enables
  logic [LANES-1:0][31:0] offset_r;
  logic [31:0] word_base_r;
  logic [31:0] previous_data_r;
  logic [3:0] previous_bytes_r;
  logic [31:0] stride;
  logic [31:0] stride_step;

  // Unit-stride elements in element mode step by their own size
  assign stride = (i_uop.mem_kind == MEM_STRIDED) ? i_uop.stride : (32'd1 << i_size_log);
  assign stride_step = stride << LANE_W;

  logic [LANES-1:0] stage2_active;
  logic [LANES-1:0][31:0] stage2_addr;
  logic [LANES-1:0][3:0] stage2_be;
  logic [LANES-1:0][31:0] stage2_wdata;
  logic [LANES-1:0][3:0] stage2_bytes;

  always_comb begin
    logic [31:0] low_data;
    logic [3:0] low_bytes;
    logic [INDEX_W-1:0] word_start;
    logic [INDEX_W-1:0] element;
    logic [GROUP_BYTES_W-1:0] data_byte;
    logic [GROUP_BYTES_W-1:0] index_byte;
    logic [31:0] value;
    logic [31:0] index;
    logic [3:0] size_mask;
    low_data = '0;
    low_bytes = '0;
    word_start = '0;
    element = '0;
    data_byte = '0;
    index_byte = '0;
    value = '0;
    index = '0;
    size_mask = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      stage2_bytes[lane] = group_bytes(stage2_batch_r, lane);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      stage2_active[lane] = 1'b0;
      stage2_addr[lane] = '0;
      stage2_be[lane] = '0;
      stage2_wdata[lane] = '0;
      if (i_word_mode) begin
        low_data = (lane == 0) ? previous_data_r : stage2_data_r[(lane+LANES-1)%LANES];
        low_bytes = (lane == 0) ? previous_bytes_r : stage2_bytes[(lane+LANES-1)%LANES];
        stage2_addr[lane] = word_base_r + 32'(4 * lane);
        stage2_wdata[lane] = 32'({stage2_data_r[lane], low_data} >> (8 * (4 - int'(i_offset))));
        stage2_be[lane] = 4'({stage2_bytes[lane], low_bytes} >> (4 - int'(i_offset)));
        word_start = (INDEX_W'(stage2_batch_r) << GROUP_BYTES_W) + INDEX_W'(4 * lane);
        if (load) begin
          stage2_active[lane] = (word_start + 4 > (INDEX_W'(i_uop.vstart) << i_size_log) +
                                 INDEX_W'(i_offset)) &&
              (word_start < (INDEX_W'(i_evl) << i_size_log) + INDEX_W'(i_offset));
          stage2_be[lane] = 4'hF;
        end else begin
          stage2_active[lane] = (stage2_be[lane] != '0);
        end
      end else begin
        element = (INDEX_W'(stage2_batch_r) << LANE_W) + INDEX_W'(lane);
        data_byte = GROUP_BYTES_W'(element << i_size_log);
        index_byte = GROUP_BYTES_W'(element << i_index_log);
        value = stage2_data_r[data_byte>>2] >> (8 * int'(data_byte[1:0]));
        index = stage2_index_r[index_byte>>2] >> (8 * int'(index_byte[1:0]));
        unique case (i_index_log)
          2'd0: index = {24'd0, index[7:0]};
          2'd1: index = {16'd0, index[15:0]};
          default: index = index;
        endcase
        size_mask = 4'((5'd1 << (5'd1 << i_size_log)) - 1'b1);
        stage2_active[lane] = element_active(element);
        if (indexed) begin
          stage2_addr[lane] = i_uop.scalar + index;
        end else begin
          stage2_addr[lane] = i_uop.scalar + offset_r[lane];
        end
        stage2_wdata[lane] = value << (8 * int'(stage2_addr[lane][1:0]));
        stage2_be[lane] = size_mask << stage2_addr[lane][1:0];
      end
    end
  end

  // PMP copy with the NAPOT spans worked out, one cycle behind the CSRs. A
  // vector access reaches stage 3 several cycles after the CSR write that
  // precedes it, so the copy is never stale for it.
  logic [3:0][7:0] pmp_cfg_r;
  logic [3:0][31:0] pmp_addr_r;
  logic [3:0][31:0] pmp_span_r;
  logic priv_user_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pmp_cfg_r <= '0;
    end else begin
      pmp_cfg_r <= i_pmp_cfg;
    end
  end

  // The privilege copy is loaded at every edge, reset included, so it holds
  // the core's reset privilege before any access can reach stage 3.
  always_ff @(posedge i_clk) begin
    priv_user_r <= i_priv_user;
    for (int entry = 0; entry < 4; entry++) begin
      pmp_addr_r[entry] <= i_pmp_addr[entry];
      pmp_span_r[entry] <= i_pmp_addr[entry] ^ (i_pmp_addr[entry] + 1'b1);
    end
  end

  // Stage 3: element checks and the first fault
  logic [LANES-1:0] stage3_remote;
  logic [LANES-1:0] stage3_fault;
  logic [LANES-1:0][3:0] stage3_cause;
  logic fault_found;
  logic [LANE_W-1:0] fault_lane;
  logic [LANES-1:0] stage3_push;
  lsu_entry_t [LANES-1:0] stage3_entry;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    fm_vlsu_check #(
        .CLUSTERS  (CLUSTERS),
        .TCDM_BYTES(TCDM_BYTES),
        .L2_BYTES  (L2_BYTES)
    ) u_check (
        .i_cluster_id(i_cluster_id),
        .i_addr      (stage3_addr_r[lane]),
        .i_sew       (sew_e'(i_size_log)),
        .i_store     (i_uop.store),
        .i_pmp_cfg   (pmp_cfg_r),
        .i_pmp_addr  (pmp_addr_r),
        .i_pmp_span  (pmp_span_r),
        .i_priv_user (priv_user_r),
        .o_remote    (stage3_remote[lane]),
        .o_fault     (stage3_fault[lane]),
        .o_cause     (stage3_cause[lane])
    );
  end

  always_comb begin
    fault_found = 1'b0;
    fault_lane  = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (i_uop.serial && stage3_active_r[lane] && stage3_fault[lane]) begin
        fault_found = 1'b1;
        fault_lane  = LANE_W'(lane);
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      stage3_push[lane] = stage3_active_r[lane] && (!fault_found || LANE_W'(lane) < fault_lane);
      stage3_entry[lane].element = 8'((INDEX_W'(stage3_batch_r) << LANE_W) + INDEX_W'(lane));
      stage3_entry[lane].row = '0;
      stage3_entry[lane].addr = stage3_addr_r[lane];
      stage3_entry[lane].be = stage3_be_r[lane];
      stage3_entry[lane].wdata = stage3_wdata_r[lane];
      stage3_entry[lane].remote = !i_word_mode && stage3_remote[lane];
      stage3_entry[lane].store = i_uop.store;
      stage3_entry[lane].slot = 1'b0;
    end
  end

  // Stage 4: offer to the port queues
  assign o_batch_valid = stage4_valid_r;
  assign o_batch = stage4_batch_r;
  assign o_push = stage4_push_r;
  assign o_entry = stage4_entry_r;
  assign o_bytes = stage4_bytes_r;
  assign o_fault = stage4_valid_r && i_can_push && stage4_fault_r;
  assign o_fault_cause = stage4_cause_r;
  assign o_fault_index = stage4_fault_index_r;
  assign o_fault_tval = stage4_tval_r;

  assign stall = stage4_valid_r && !i_can_push;
  assign o_idle = generate_done_r && !stage2_valid_r && !stage3_valid_r && !stage4_valid_r;

  // Stage valids. Nothing behind a faulting batch goes on, and an error
  // response flushes every stage.
  logic fault_advance;

  assign fault_advance = stage3_valid_r && !stall && fault_found;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      generate_done_r <= 1'b0;
      stage2_valid_r  <= 1'b0;
      stage3_valid_r  <= 1'b0;
      stage4_valid_r  <= 1'b0;
    end else begin
      if (i_start) begin
        generate_done_r <= (i_batch_first >= i_batch_end);
      end else if (issue && (issue_batch_r + 1'b1 >= i_batch_end)) begin
        generate_done_r <= 1'b1;
      end

      if (!stall) begin
        stage2_valid_r <= issue;
        stage3_valid_r <= stage2_valid_r;
        stage4_valid_r <= stage3_valid_r;
      end
      if (fault_advance || i_abort) begin
        generate_done_r <= 1'b1;
        stage2_valid_r  <= 1'b0;
        stage3_valid_r  <= 1'b0;
      end
      if (i_abort) stage4_valid_r <= 1'b0;
    end
  end

  // Stage data
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      issue_batch_r <= i_batch_first;
      word_base_r <= {i_uop.scalar[31:2], 2'b00} + (32'(i_batch_first) << GROUP_BYTES_W);
      previous_data_r <= '0;
      previous_bytes_r <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        offset_r[lane] <= stride * 32'(lane);
      end
    end

    if (issue) issue_batch_r <= issue_batch_r + 1'b1;

    if (!stall && issue) begin
      stage2_batch_r <= issue_batch_r;
      stage2_data_r  <= i_data;
      stage2_index_r <= i_index;
    end

    if (!stall && stage2_valid_r) begin
      stage3_batch_r <= stage2_batch_r;
      stage3_active_r <= stage2_active;
      stage3_addr_r <= stage2_addr;
      stage3_be_r <= stage2_be;
      stage3_wdata_r <= stage2_wdata;
      stage3_bytes_r <= stage2_bytes;
      word_base_r <= word_base_r + 32'(GROUP_BYTES);
      previous_data_r <= stage2_data_r[LANES-1];
      previous_bytes_r <= stage2_bytes[LANES-1];
      for (int lane = 0; lane < LANES; lane++) begin
        offset_r[lane] <= offset_r[lane] + stride_step;
      end
    end

    if (!stall && stage3_valid_r) begin
      stage4_batch_r <= stage3_batch_r;
      stage4_push_r <= stage3_push;
      stage4_entry_r <= stage3_entry;
      stage4_bytes_r <= stage3_bytes_r;
      stage4_fault_r <= fault_found;
      stage4_cause_r <= stage3_cause[fault_lane];
      stage4_fault_index_r <=
          VSTART_W'((INDEX_W'(stage3_batch_r) << LANE_W) + INDEX_W'(fault_lane));
      stage4_tval_r <= stage3_addr_r[fault_lane];
    end
  end

  // Micro-op fields that the generator does not need
  logic unused_fields;
  assign unused_fields = ^{i_uop.pipe, i_uop.op, i_uop.ew, i_uop.index_sew, i_uop.vs1,
                           i_uop.vs1_vector, i_uop.vs2_used, i_uop.vd_read, i_uop.dest_kind,
                           i_uop.data_regs, i_uop.index_regs, i_uop.vl, i_uop.group_first,
                           i_uop.group_end, i_uop.scalar_result, index_group[BATCH_W-1:GROUP_W]};

`ifndef SYNTHESIS
  // The words worked out a cycle ahead are those of the current batch
  logic [BATCH_W-1:0] current_data_group;
  logic [GROUP_W-1:0] current_index_group;
  logic current_data_valid;
  logic [VFRONT_W-1:0] current_data_front;
  logic [VFRONT_W-1:0] current_index_front;

  always_comb begin
    if (i_word_mode) current_data_group = issue_batch_r;
    else current_data_group = BATCH_W'(issue_batch_r >> (2'd2 - i_size_log));
    current_index_group = GROUP_W'(issue_batch_r >> (2'd2 - i_index_log));
    current_data_valid  = (current_data_group < i_group_end);
    current_data_front  = word_range(i_uop.vd, GROUP_W'(current_data_group), 1).lo;
    current_index_front = word_range(i_uop.vs2, current_index_group, 1).lo;
  end

  property p_fronts_current;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_run && !generate_done_r |-> (data_group_valid_r == current_data_valid) &&
        (data_front_r == current_data_front) && (index_front_r == current_index_front);
  endproperty
  assert property (p_fronts_current);

  property p_no_issue_past_end;
    @(posedge i_clk) disable iff (!i_rst_n) issue |-> issue_batch_r < i_batch_end;
  endproperty
  assert property (p_no_issue_past_end);

  property p_stage4_held;
    @(posedge i_clk) disable iff (!i_rst_n) stall && !i_abort |=> stage4_valid_r && $stable(
        stage4_entry_r
    );
  endproperty
  assert property (p_stage4_held);

  // A faulting batch is the last one offered
  property p_fault_last;
    @(posedge i_clk) disable iff (!i_rst_n)
        stage4_valid_r && stage4_fault_r |-> !stage3_valid_r && !stage2_valid_r && generate_done_r;
  endproperty
  assert property (p_fault_last);
`endif

endmodule
