// Vector load-store unit
//
// One memory instruction is worked at a time. A three-stage generator cuts it
// into batches of one element group: it reads store data and indices from the
// lanes, forms addresses, checks them and pushes one request per lane into
// that lane's port queue. Unit-stride accesses that cannot fault move whole
// words and realign bytes across lanes; every other access moves one element
// per lane and per batch. Responses land in a small buffer of batch rows, by
// port for shared memory and by element tag for the network interface, and
// rows are written to the register file strictly in order, so chaining only
// ever sees a completed prefix.
module fm_vlsu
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
    input logic [1:0] i_core_id,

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
    output vdone_t           o_done_info,
    output logic             o_retire,

    // Register file, one read of each kind and one write per lane
    output logic       [VADDR_W-1:0]       o_raddr_data,
    input  logic       [  LANES-1:0][31:0] i_data,
    output logic       [VADDR_W-1:0]       o_raddr_index,
    input  logic       [  LANES-1:0][31:0] i_index,
    output vrf_write_t [  LANES-1:0]       o_write,

    input logic [3:0][ 7:0] i_pmp_cfg,
    input logic [3:0][31:0] i_pmp_addr,
    input logic             i_priv_user,

    output logic      [LANES-1:0] o_tcdm_req_valid,
    output tcdm_req_t [LANES-1:0] o_tcdm_req,
    input  logic      [LANES-1:0] i_tcdm_req_ready,
    input  logic      [LANES-1:0] i_tcdm_rsp_valid,
    input  tcdm_rsp_t [LANES-1:0] i_tcdm_rsp,

    output logic         o_ni_req_valid,
    output ni_word_req_t o_ni_req,
    input  logic         i_ni_req_ready,
    input  logic         i_ni_rsp_valid,
    input  ni_word_rsp_t i_ni_rsp
);

  localparam int VLEN = LANES * LANE_VREG_BITS;
  localparam int LANE_W = $clog2(LANES);
  localparam int GROUP_BYTES = 4 * LANES;
  localparam int GROUP_BYTES_W = $clog2(GROUP_BYTES);
  localparam int ROWS = 4;
  localparam int ROW_W = $clog2(ROWS);
  localparam int QUEUE_DEPTH = 2;
  localparam int BATCH_W = 9;
  localparam int INDEX_W = 11;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_INIT,
    ST_MASK,
    ST_RUN,
    ST_FLUSH,
    ST_DRAIN,
    ST_DONE
  } state_e;

  typedef struct packed {
    logic [7:0]       element;
    logic [ROW_W-1:0] row;
    logic [31:0]      addr;
    logic [3:0]       be;
    logic [31:0]      wdata;
    logic             remote;
  } port_entry_t;

  // Instruction context
  state_e state_r;
  uop_t current_r;
  logic [VLEN-1:0] mask_r;
  logic [1:0] size_log;
  logic [1:0] index_log;
  logic [8:0] evl;
  logic word_mode;
  logic load;
  logic [1:0] offset;
  logic [BATCH_W-1:0] batch_first;
  logic [BATCH_W-1:0] batch_end;
  logic [BATCH_W-1:0] group_end;
  logic [2:0] window;

  logic fifo_valid;
  uop_t fifo_uop;
  logic fifo_pop;
  logic [1:0] unused_count;
  logic [LANES-1:0][1:0] unused_port_count;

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

  assign size_log = (current_r.mem_kind == MEM_MASK) ? 2'd0 : 2'(current_r.ew - 1'b1);
  assign index_log = 2'(current_r.index_sew);
  assign evl = (current_r.mem_kind == MEM_MASK) ? 9'((current_r.vl + 9'd7) >> 3) : 9'(current_r.vl);
  assign word_mode = (current_r.mem_kind inside {MEM_UNIT, MEM_MASK}) && !current_r.serial;
  assign load = !current_r.store;
  assign offset = word_mode ? current_r.scalar[1:0] : 2'd0;

  // Batch ranges: element groups in word mode, groups of LANES elements otherwise
  always_comb begin
    logic [INDEX_W-1:0] first_byte;
    logic [INDEX_W-1:0] end_byte;
    first_byte = INDEX_W'(current_r.vstart) << size_log;
    end_byte   = INDEX_W'(evl) << size_log;
    group_end  = BATCH_W'((end_byte + INDEX_W'(GROUP_BYTES - 1)) >> GROUP_BYTES_W);
    if (word_mode) begin
      batch_first = BATCH_W'(first_byte >> GROUP_BYTES_W);
      batch_end = BATCH_W'((end_byte + INDEX_W'(offset) + INDEX_W'(GROUP_BYTES - 1)) >> GROUP_BYTES_W);
    end else begin
      batch_first = '0;
      batch_end   = BATCH_W'((INDEX_W'(evl) + INDEX_W'(LANES - 1)) >> LANE_W);
    end
    if (INDEX_W'(current_r.vstart) >= INDEX_W'(evl)) begin
      batch_first = '0;
      batch_end   = '0;
    end
  end

  // A serialized indexed load that overwrites its own indices takes one row at a time
  always_comb begin
    logic overlap;
    vrange_t data_regs;
    vrange_t index_regs;
    data_regs.lo = VFRONT_W'({current_r.vd, 1'b0});
    data_regs.hi = data_regs.lo + VFRONT_W'({current_r.data_regs, 1'b0});
    index_regs.lo = VFRONT_W'({current_r.vs2, 1'b0});
    index_regs.hi = index_regs.lo + VFRONT_W'({current_r.index_regs, 1'b0});
    overlap = (data_regs.lo < index_regs.hi) && (index_regs.lo < data_regs.hi);
    window = (current_r.serial && load && current_r.mem_kind inside {MEM_INDEXED, MEM_ORDERED} &&
              overlap) ? 3'd1 : 3'(ROWS);
  end

  // Element activity from vstart, vl and the captured mask
  function automatic logic element_active(logic [INDEX_W-1:0] element);
    logic active;
    active = (element >= INDEX_W'(current_r.vstart)) && (element < INDEX_W'(evl));
    if (current_r.masked) active &= mask_r[element[$clog2(VLEN)-1:0]];
    return active;
  endfunction

  // Active bytes of lane word `lane` in data group `group`
  function automatic logic [3:0] group_bytes(logic [BATCH_W-1:0] group, int lane);
    logic [3:0] bytes;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      logic [INDEX_W-1:0] stream_byte;
      stream_byte = (INDEX_W'(group) << GROUP_BYTES_W) + INDEX_W'(4 * lane + byte_index);
      bytes[byte_index] = (group < group_end) && element_active(stream_byte >> size_log);
    end
    return bytes;
  endfunction

  // Generator stage 1: scoreboard and register-file reads
  logic [BATCH_W-1:0] issue_batch_r;
  logic generate_done_r;
  logic stop_r;
  logic stall;
  logic issue;
  logic [BATCH_W-1:0] data_group;
  logic [BATCH_W-1:0] index_group;
  logic data_group_valid;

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

  always_comb begin
    if (word_mode) data_group = issue_batch_r;
    else data_group = BATCH_W'(issue_batch_r >> (2'd2 - size_log));
    index_group = BATCH_W'(issue_batch_r >> (2'd2 - index_log));
    data_group_valid = (data_group < group_end);
  end

  assign issue = (state_r == ST_RUN) && !generate_done_r && !stop_r && !stall && !i_hazard;

  always_comb begin
    o_query = '0;
    o_query.valid = (state_r == ST_MASK) || ((state_r == ST_RUN) && !generate_done_r && !stop_r);
    o_query.id = current_r.id;
    if (state_r == ST_MASK) begin
      o_query.reads[0] = '{lo: '0, hi: VFRONT_W'(LANE_VREG_WORDS)};
    end else begin
      if (data_group_valid && !load) begin
        o_query.reads[0] = word_range(current_r.vd, GROUP_W'(data_group), 1);
      end
      if (data_group_valid && load) begin
        o_query.write = word_range(current_r.vd, GROUP_W'(data_group), 1);
      end
      if (current_r.mem_kind inside {MEM_INDEXED, MEM_ORDERED}) begin
        o_query.reads[1] = word_range(current_r.vs2, GROUP_W'(index_group), 1);
      end
    end
  end

  assign o_raddr_data  = VADDR_W'(word_range(current_r.vd, GROUP_W'(data_group), 1).lo);
  assign o_raddr_index = VADDR_W'(word_range(current_r.vs2, GROUP_W'(index_group), 1).lo);

  always_comb begin
    logic [BATCH_W-1:0] next;
    next = issue_batch_r + 1'b1;
    o_read_update = '0;
    o_read_update.valid = issue;
    o_read_update.id = current_r.id;
    if (word_mode) begin
      o_read_update.front_a = word_range(current_r.vd, GROUP_W'(next), 0).lo;
    end else begin
      o_read_update.front_a = word_range(current_r.vd, GROUP_W'(next >> (2'd2 - size_log)), 0).lo;
    end
    o_read_update.front_b = word_range(current_r.vs2, GROUP_W'(next >> (2'd2 - index_log)), 0).lo;
  end

  // Generator stage 2: addresses, store data and byte enables
  logic [LANES-1:0][31:0] offset_r;
  logic [31:0] word_base_r;
  logic [31:0] previous_data_r;
  logic [3:0] previous_bytes_r;
  logic [31:0] stride_step;

  // Unit-stride elements in element mode step by their own size
  logic [31:0] stride;

  assign stride = (current_r.mem_kind == MEM_STRIDED) ? current_r.stride : (32'd1 << size_log);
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
      if (word_mode) begin
        low_data = (lane == 0) ? previous_data_r : stage2_data_r[(lane+LANES-1)%LANES];
        low_bytes = (lane == 0) ? previous_bytes_r : stage2_bytes[(lane+LANES-1)%LANES];
        stage2_addr[lane] = word_base_r + 32'(4 * lane);
        stage2_wdata[lane] = 32'({stage2_data_r[lane], low_data} >> (8 * (4 - int'(offset))));
        stage2_be[lane] = 4'({stage2_bytes[lane], low_bytes} >> (4 - int'(offset)));
        word_start = (INDEX_W'(stage2_batch_r) << GROUP_BYTES_W) + INDEX_W'(4 * lane);
        if (load) begin
          stage2_active[lane] = (word_start + 4 > (INDEX_W'(current_r.vstart) << size_log) +
                                 INDEX_W'(offset)) &&
              (word_start < (INDEX_W'(evl) << size_log) + INDEX_W'(offset));
          stage2_be[lane] = 4'hF;
        end else begin
          stage2_active[lane] = (stage2_be[lane] != '0);
        end
      end else begin
        element = (INDEX_W'(stage2_batch_r) << LANE_W) + INDEX_W'(lane);
        data_byte = GROUP_BYTES_W'(element << size_log);
        index_byte = GROUP_BYTES_W'(element << index_log);
        value = stage2_data_r[data_byte>>2] >> (8 * int'(data_byte[1:0]));
        index = stage2_index_r[index_byte>>2] >> (8 * int'(index_byte[1:0]));
        unique case (index_log)
          2'd0: index = {24'd0, index[7:0]};
          2'd1: index = {16'd0, index[15:0]};
          default: index = index;
        endcase
        size_mask = 4'((5'd1 << (5'd1 << size_log)) - 1'b1);
        stage2_active[lane] = element_active(element);
        if (current_r.mem_kind inside {MEM_INDEXED, MEM_ORDERED}) begin
          stage2_addr[lane] = current_r.scalar + index;
        end else begin
          stage2_addr[lane] = current_r.scalar + offset_r[lane];
        end
        stage2_wdata[lane] = value << (8 * int'(stage2_addr[lane][1:0]));
        stage2_be[lane] = size_mask << stage2_addr[lane][1:0];
      end
    end
  end

  // Generator stage 3: element checks and the first fault
  logic [LANES-1:0] stage3_remote;
  logic [LANES-1:0] stage3_fault;
  logic [LANES-1:0][3:0] stage3_cause;
  logic [LANES-1:0] stage3_push;
  logic fault_found;
  logic [LANE_W-1:0] fault_lane;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    fm_vlsu_check #(
        .CLUSTERS  (CLUSTERS),
        .TCDM_BYTES(TCDM_BYTES),
        .L2_BYTES  (L2_BYTES)
    ) u_check (
        .i_cluster_id(i_cluster_id),
        .i_addr      (stage3_addr_r[lane]),
        .i_sew       (sew_e'(size_log)),
        .i_store     (current_r.store),
        .i_pmp_cfg   (i_pmp_cfg),
        .i_pmp_addr  (i_pmp_addr),
        .i_priv_user (i_priv_user),
        .o_remote    (stage3_remote[lane]),
        .o_fault     (stage3_fault[lane]),
        .o_cause     (stage3_cause[lane])
    );
  end

  always_comb begin
    fault_found = 1'b0;
    fault_lane  = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (current_r.serial && stage3_active_r[lane] && stage3_fault[lane]) begin
        fault_found = 1'b1;
        fault_lane  = LANE_W'(lane);
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      stage3_push[lane] = stage3_active_r[lane] && (!fault_found || LANE_W'(lane) < fault_lane);
    end
  end

  // Port queues
  logic [LANES-1:0] queue_ready;
  logic [LANES-1:0] queue_valid;
  port_entry_t [LANES-1:0] queue_head;
  logic [LANES-1:0] queue_pop;
  logic [LANES-1:0] queue_push;
  port_entry_t [LANES-1:0] queue_entry;
  logic [ROWS-1:0] row_allocated_r;
  logic [ROW_W:0] rows_in_use_r;
  logic row_free;
  logic can_push;
  logic abort;

  assign row_free = (rows_in_use_r < (ROW_W + 1)'(window));
  always_comb begin
    can_push = row_free;
    for (int lane = 0; lane < LANES; lane++) begin
      if (stage3_push[lane] && !queue_ready[lane]) can_push = 1'b0;
    end
  end

  assign stall = stage3_valid_r && !can_push;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      queue_push[lane] = stage3_valid_r && can_push && stage3_push[lane] && !abort;
      queue_entry[lane].element = 8'((INDEX_W'(stage3_batch_r) << LANE_W) + INDEX_W'(lane));
      queue_entry[lane].row = ROW_W'(stage3_batch_r);
      queue_entry[lane].addr = stage3_addr_r[lane];
      queue_entry[lane].be = stage3_be_r[lane];
      queue_entry[lane].wdata = stage3_wdata_r[lane];
      queue_entry[lane].remote = !word_mode && stage3_remote[lane];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_port_queue
    fm_fifo #(
        .T    (port_entry_t),
        .DEPTH(QUEUE_DEPTH)
    ) u_port_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n && !abort),
        .i_valid(queue_push[lane]),
        .o_ready(queue_ready[lane]),
        .i_data (queue_entry[lane]),
        .o_valid(queue_valid[lane]),
        .i_ready(queue_pop[lane]),
        .o_data (queue_head[lane]),
        .o_count(unused_port_count[lane])
    );
  end

  // Issue rules for serialized stores: elements in order where asked, and
  // nothing after a remote element until its response is back
  logic serial_store;
  logic error_pending;
  logic [8:0] oldest_remote;
  logic [8:0] oldest_head;
  logic [LANES-1:0] allowed;
  logic [$clog2(ROWS*LANES+1)-1:0] ni_outstanding_r;

  assign serial_store = current_r.serial && current_r.store;

  always_comb begin
    oldest_remote = 9'h100;
    oldest_head   = 9'h100;
    if (ni_outstanding_r != '0) oldest_remote = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (queue_valid[lane]) begin
        if (9'(queue_head[lane].element) < oldest_head) oldest_head = 9'(queue_head[lane].element);
        if (queue_head[lane].remote && 9'(queue_head[lane].element) < oldest_remote) begin
          oldest_remote = 9'(queue_head[lane].element);
        end
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      logic head_oldest;
      head_oldest   = (9'(queue_head[lane].element) == oldest_head);
      allowed[lane] = queue_valid[lane];
      if (serial_store) begin
        allowed[lane] &= !error_pending;
        if (queue_head[lane].remote) begin
          allowed[lane] &= head_oldest && (ni_outstanding_r == '0);
        end else begin
          allowed[lane] &= (9'(queue_head[lane].element) < oldest_remote);
          if (current_r.mem_kind == MEM_ORDERED) allowed[lane] &= head_oldest;
        end
      end
    end
  end

  // Shared-memory requests
  logic [LANES-1:0] tcdm_sent;
  logic [LANES-1:0] inflight_1_r;
  logic [LANES-1:0] inflight_2_r;
  logic [LANES-1:0][ROW_W-1:0] inflight_row_1_r;
  logic [LANES-1:0][ROW_W-1:0] inflight_row_2_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_tcdm_req_valid[lane] = i_rst_n && allowed[lane] && !queue_head[lane].remote;
      o_tcdm_req[lane].addr = {queue_head[lane].addr[31:2], 2'b00};
      o_tcdm_req[lane].we = current_r.store;
      o_tcdm_req[lane].be = queue_head[lane].be;
      o_tcdm_req[lane].wdata = queue_head[lane].wdata;
      o_tcdm_req[lane].amo = AMO_NONE;
      o_tcdm_req[lane].hart = i_core_id;
      tcdm_sent[lane] = o_tcdm_req_valid[lane] && i_tcdm_req_ready[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_1_r <= '0;
      inflight_2_r <= '0;
    end else begin
      inflight_1_r <= tcdm_sent;
      inflight_2_r <= inflight_1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (tcdm_sent[lane]) inflight_row_1_r[lane] <= queue_head[lane].row;
      if (inflight_1_r[lane]) inflight_row_2_r[lane] <= inflight_row_1_r[lane];
    end
  end

  // Remote elements, one request per cycle over the network interface
  logic [LANES-1:0] ni_request;
  logic [LANES-1:0] ni_grant;
  logic [LANE_W-1:0] ni_lane;
  logic ni_sent;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      ni_request[lane] = allowed[lane] && queue_head[lane].remote;
    end
  end

  fm_rr_arbiter #(
      .N(LANES)
  ) u_ni_arbiter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ni_request),
      .i_advance  (ni_sent),
      .o_gnt      (ni_grant),
      .o_gnt_index(ni_lane)
  );

  always_comb begin
    o_ni_req_valid = i_rst_n && (ni_request != '0);
    o_ni_req.addr = {queue_head[ni_lane].addr[31:2], 2'b00};
    o_ni_req.we = current_r.store;
    o_ni_req.be = queue_head[ni_lane].be;
    o_ni_req.wdata = queue_head[ni_lane].wdata;
    o_ni_req.amo = AMO_NONE;
    o_ni_req.tag = queue_head[ni_lane].element;
    ni_sent = o_ni_req_valid && i_ni_req_ready;
    for (int lane = 0; lane < LANES; lane++) begin
      queue_pop[lane] = tcdm_sent[lane] || (ni_sent && ni_grant[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ni_outstanding_r <= '0;
    end else begin
      ni_outstanding_r <= ni_outstanding_r + ($bits(ni_outstanding_r))'(ni_sent) -
          ($bits(ni_outstanding_r))'(i_ni_rsp_valid);
    end
  end

  // Response rows
  logic [ROWS-1:0][LANES-1:0] expected_r;
  logic [ROWS-1:0][LANES-1:0] arrived_r;
  logic [ROWS-1:0][LANES-1:0] error_r;
  logic [ROWS-1:0][LANES-1:0][31:0] rdata_r;
  logic [ROWS-1:0][LANES-1:0][31:0] row_addr_r;

  logic [BATCH_W-1:0] commit_batch_r;
  logic [ROW_W-1:0] commit_row;
  logic row_complete;
  logic commit;
  logic allocate;
  logic [ROW_W-1:0] ni_row;
  logic [LANE_W-1:0] ni_slot;

  assign commit_row = ROW_W'(commit_batch_r);
  assign row_complete = row_allocated_r[commit_row] &&
      ((expected_r[commit_row] & ~arrived_r[commit_row]) == '0);
  assign commit = (state_r == ST_RUN) && !stop_r && row_complete;
  assign allocate = stage3_valid_r && can_push && !abort;
  assign ni_row = ROW_W'(i_ni_rsp.tag >> LANE_W);
  assign ni_slot = LANE_W'(i_ni_rsp.tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_allocated_r <= '0;
      rows_in_use_r   <= '0;
    end else begin
      if (state_r == ST_INIT) begin
        row_allocated_r <= '0;
        rows_in_use_r   <= '0;
      end else begin
        if (commit) row_allocated_r[commit_row] <= 1'b0;
        if (allocate) row_allocated_r[ROW_W'(stage3_batch_r)] <= 1'b1;
        rows_in_use_r <= rows_in_use_r + (ROW_W + 1)'(allocate) - (ROW_W + 1)'(commit);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (allocate) begin
      expected_r[ROW_W'(stage3_batch_r)] <= stage3_push;
      arrived_r[ROW_W'(stage3_batch_r)] <= '0;
      error_r[ROW_W'(stage3_batch_r)] <= '0;
      row_addr_r[ROW_W'(stage3_batch_r)] <= stage3_addr_r;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (inflight_2_r[lane] && i_tcdm_rsp_valid[lane]) begin
        arrived_r[inflight_row_2_r[lane]][lane] <= 1'b1;
        error_r[inflight_row_2_r[lane]][lane]   <= i_tcdm_rsp[lane].err;
        rdata_r[inflight_row_2_r[lane]][lane]   <= i_tcdm_rsp[lane].rdata;
      end
    end
    if (i_ni_rsp_valid) begin
      arrived_r[ni_row][ni_slot] <= 1'b1;
      error_r[ni_row][ni_slot]   <= i_ni_rsp.err;
      rdata_r[ni_row][ni_slot]   <= i_ni_rsp.rdata;
    end
  end

  // First error of the committing row, serialized instructions only
  logic error_found;
  logic [LANE_W-1:0] error_lane;

  always_comb begin
    error_found = 1'b0;
    error_lane  = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (current_r.serial && expected_r[commit_row][lane] && error_r[commit_row][lane]) begin
        error_found = 1'b1;
        error_lane  = LANE_W'(lane);
      end
    end
  end

  assign abort = commit && error_found;

  // An error response stops a serialized store before anything after it is sent
  always_comb begin
    error_pending = 1'b0;
    for (int row = 0; row < ROWS; row++) begin
      if (row_allocated_r[row] && ((error_r[row] & expected_r[row] & arrived_r[row]) != '0)) begin
        error_pending = 1'b1;
      end
    end
  end

  // Register-file writes of loads
  logic [LANES-1:0][31:0] previous_row_r;
  logic [BATCH_W-1:0] write_group;
  logic write_group_valid;

  always_comb begin
    logic [31:0] high_word;
    logic [INDEX_W-1:0] element;
    logic [GROUP_BYTES_W-1:0] data_byte;
    logic [31:0] value;
    logic [3:0] size_mask;
    high_word = '0;
    element = '0;
    data_byte = '0;
    value = '0;
    size_mask = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      o_write[lane] = '0;
    end
    write_group = commit_batch_r;
    write_group_valid = 1'b0;

    if (state_r == ST_FLUSH) begin
      write_group = batch_end - 1'b1;
      write_group_valid = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        high_word = (lane == LANES - 1) ? 32'd0 : previous_row_r[lane+1];
        o_write[lane].data = 32'({high_word, previous_row_r[lane]} >> (8 * int'(offset)));
        o_write[lane].bits = expand_bytes(group_bytes(write_group, lane));
      end
    end else if (commit && load && word_mode) begin
      if (offset == '0) begin
        write_group_valid = 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          o_write[lane].data = rdata_r[commit_row][lane];
          o_write[lane].bits = expand_bytes(group_bytes(write_group, lane));
        end
      end else if (commit_batch_r != batch_first) begin
        write_group = commit_batch_r - 1'b1;
        write_group_valid = 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          high_word = (lane == LANES - 1) ? rdata_r[commit_row][0] : previous_row_r[lane+1];
          o_write[lane].data = 32'({high_word, previous_row_r[lane]} >> (8 * int'(offset)));
          o_write[lane].bits = expand_bytes(group_bytes(write_group, lane));
        end
      end
    end else if (commit && load) begin
      write_group = BATCH_W'(commit_batch_r >> (2'd2 - size_log));
      write_group_valid = 1'b1;
      for (int slot = 0; slot < LANES; slot++) begin
        element = (INDEX_W'(commit_batch_r) << LANE_W) + INDEX_W'(slot);
        data_byte = GROUP_BYTES_W'(element << size_log);
        size_mask = 4'((5'd1 << (5'd1 << size_log)) - 1'b1);
        value = (rdata_r[commit_row][slot] >> (8 * int'(row_addr_r[commit_row][slot][1:0]))) &
            expand_bytes(size_mask);
        if (expected_r[commit_row][slot] && (!error_found || LANE_W'(slot) < error_lane)) begin
          o_write[data_byte>>2].data |= value << (8 * int'(data_byte[1:0]));
          o_write[data_byte>>2].bits |= expand_bytes(size_mask << data_byte[1:0]);
        end
      end
    end

    for (int lane = 0; lane < LANES; lane++) begin
      o_write[lane].addr = VADDR_W'(word_range(current_r.vd, GROUP_W'(write_group), 1).lo);
    end
  end

  // Chaining: the write front follows the committed prefix
  always_comb begin
    logic [VFRONT_W-1:0] floor_front;
    logic [VFRONT_W-1:0] front;
    floor_front = word_range(current_r.vd, current_r.group_first, 0).lo;
    front = word_range(current_r.vd, GROUP_W'(write_group + 1'b1), 0).lo;
    if (!word_mode) begin
      front =
          word_range(current_r.vd, GROUP_W'((commit_batch_r + 1'b1) >> (2'd2 - size_log)), 0).lo;
    end
    o_write_update = '0;
    o_write_update.valid = write_group_valid && load && (front > floor_front) && !abort;
    o_write_update.id = current_r.id;
    o_write_update.front = front;
  end

  // Fault record
  logic fault_r;
  logic [3:0] cause_r;
  logic [VSTART_W-1:0] fault_index_r;
  logic [31:0] tval_r;

  // Control
  logic flush_needed;
  logic drained;
  logic finished;

  assign flush_needed = load && word_mode && (offset != '0) && (batch_end == group_end) &&
      (batch_end != batch_first);
  assign drained = (inflight_1_r == '0) && (inflight_2_r == '0) && (ni_outstanding_r == '0);
  assign finished = generate_done_r && !stage2_valid_r && !stage3_valid_r &&
      (rows_in_use_r == '0) && !commit;
  assign fifo_pop = (state_r == ST_IDLE || state_r == ST_DONE) && fifo_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      generate_done_r <= 1'b0;
      stop_r <= 1'b0;
      stage2_valid_r <= 1'b0;
      stage3_valid_r <= 1'b0;
      fault_r <= 1'b0;
    end else begin
      unique case (state_r)
        ST_IDLE:  if (fifo_pop) state_r <= ST_INIT;
        ST_INIT:  state_r <= current_r.masked ? ST_MASK : ST_RUN;
        ST_MASK:  if (!i_hazard) state_r <= ST_RUN;
        ST_RUN: begin
          if (abort) state_r <= ST_DRAIN;
          else if (finished) state_r <= flush_needed ? ST_FLUSH : ST_DONE;
        end
        ST_FLUSH: state_r <= ST_DONE;
        ST_DRAIN: if (drained) state_r <= ST_DONE;
        default:  state_r <= fifo_pop ? ST_INIT : ST_IDLE;
      endcase

      if (state_r == ST_INIT) begin
        generate_done_r <= (batch_first >= batch_end);
        stop_r <= 1'b0;
        fault_r <= 1'b0;
      end else if (issue && (issue_batch_r + 1'b1 >= batch_end)) begin
        generate_done_r <= 1'b1;
      end

      // Generator pipeline, flushed at the first fault
      if (!stall) begin
        stage2_valid_r <= issue;
        stage3_valid_r <= stage2_valid_r;
      end
      if ((stage3_valid_r && can_push && fault_found) || abort) begin
        generate_done_r <= 1'b1;
        stage2_valid_r  <= 1'b0;
        stage3_valid_r  <= 1'b0;
      end
      if (stage3_valid_r && can_push && fault_found && !abort) begin
        fault_r <= 1'b1;
      end
      if (abort) begin
        stop_r  <= 1'b1;
        fault_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop) current_r <= fifo_uop;
    if (state_r == ST_MASK && !i_hazard) begin
      for (int word = 0; word < VLEN / 32; word++) begin
        mask_r[32*word+:32] <= i_v0[word%LANES][word/LANES];
      end
    end

    if (state_r == ST_INIT) begin
      issue_batch_r <= batch_first;
      commit_batch_r <= batch_first;
      word_base_r <= {current_r.scalar[31:2], 2'b00} + (32'(batch_first) << GROUP_BYTES_W);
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
      word_base_r <= word_base_r + 32'(GROUP_BYTES);
      previous_data_r <= stage2_data_r[LANES-1];
      previous_bytes_r <= stage2_bytes[LANES-1];
      for (int lane = 0; lane < LANES; lane++) begin
        offset_r[lane] <= offset_r[lane] + stride_step;
      end
    end

    if (commit) begin
      commit_batch_r <= commit_batch_r + 1'b1;
      previous_row_r <= rdata_r[commit_row];
    end

    if (stage3_valid_r && can_push && fault_found && !abort) begin
      cause_r <= stage3_cause[fault_lane];
      fault_index_r <= VSTART_W'((INDEX_W'(stage3_batch_r) << LANE_W) + INDEX_W'(fault_lane));
      tval_r <= stage3_addr_r[fault_lane];
    end
    if (abort) begin
      cause_r <= current_r.store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
      fault_index_r <= VSTART_W'((INDEX_W'(commit_batch_r) << LANE_W) + INDEX_W'(error_lane));
      tval_r <= row_addr_r[commit_row][error_lane];
    end
  end

  // Completion
  always_comb begin
    o_mask_read.valid = (state_r == ST_MASK) && !i_hazard;
    o_mask_read.id = current_r.id;
    o_done.valid = (state_r == ST_DONE);
    o_done.id = current_r.id;
    o_done_info = '0;
    o_done_info.fault = fault_r;
    o_done_info.cause = cause_r;
    o_done_info.index = fault_index_r;
    o_done_info.tval = tval_r;
    o_retire = (state_r == ST_DONE);
  end


  // Micro-op fields of the arithmetic pipes
  logic unused_fields;
  assign unused_fields = ^{current_r.pipe, current_r.op, current_r.vs1, current_r.vs1_vector,
                           current_r.vs2_used, current_r.vd_read, current_r.dest_kind,
                           current_r.group_end, current_r.scalar_result, index_group[BATCH_W-1:GROUP_W],
                           unused_count, unused_port_count};

`ifndef SYNTHESIS
  property p_uop_handshake;
    @(posedge i_clk) disable iff (!i_rst_n) i_uop_valid |-> o_uop_ready;
  endproperty
  assert property (p_uop_handshake);

  // Responses come only for requests that were sent, and fill a live row
  for (genvar lane = 0; lane < LANES; lane++) begin : g_port_checks
    property p_tcdm_response_expected;
      @(posedge i_clk) disable iff (!i_rst_n) i_tcdm_rsp_valid[lane] |-> inflight_2_r[lane];
    endproperty
    assert property (p_tcdm_response_expected);

    property p_tcdm_response_arrives;
      @(posedge i_clk) disable iff (!i_rst_n) inflight_2_r[lane] |-> i_tcdm_rsp_valid[lane];
    endproperty
    assert property (p_tcdm_response_arrives);

    property p_tcdm_request_stable;
      @(posedge i_clk) disable iff (!i_rst_n)
          o_tcdm_req_valid[lane] && !i_tcdm_req_ready[lane] && (state_r == ST_RUN) && !abort |=>
          o_tcdm_req_valid[lane] && $stable(
          o_tcdm_req[lane]
      );
    endproperty
    assert property (p_tcdm_request_stable);
  end

  property p_ni_response_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_ni_rsp_valid |-> ni_outstanding_r != '0;
  endproperty
  assert property (p_ni_response_expected);

  property p_ni_response_row;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_ni_rsp_valid && (state_r == ST_RUN) |-> row_allocated_r[ni_row] && expected_r[ni_row][ni_slot];
  endproperty
  assert property (p_ni_response_row);

  property p_rows_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) rows_in_use_r <= (ROW_W + 1)'(ROWS);
  endproperty
  assert property (p_rows_bounded);

  property p_commit_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) allocate |-> !row_allocated_r[ROW_W'(stage3_batch_r)];
  endproperty
  assert property (p_commit_in_order);

  // A serialized store never has a later element in flight behind a remote one
  property p_serial_store_order;
    @(posedge i_clk) disable iff (!i_rst_n) serial_store && ni_sent |-> ni_outstanding_r == '0;
  endproperty
  assert property (p_serial_store_order);
`endif

endmodule
