// DMA burst issuer
//
// The issuer walks the descriptor at the queue's issue pointer row by row and
// plane by plane, and cuts each row into bursts of at most 16 beats that
// never cross 4 KiB on a remote side. Every burst takes one of 16 slots and
// reserves its rows in the staging buffer before its read is queued. Remote
// reads and the write requests of remote destinations share one network
// request register, with writes first.
module fm_dma_issuer
  import fm_pkg::*;
  import fm_dma_pkg::*;
#(
    parameter int CLUSTERS   = LARGE_CLUSTERS,
    parameter int TCDM_BYTES = LARGE_BANKS * LARGE_BANK_WORDS * 4,
    parameter int L2_BYTES   = LARGE_L2_BYTES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_cluster_id,

    // Descriptor queue
    input  dma_desc_t                   i_desc,
    input  logic      [DMA_QUEUE_W-1:0] i_issue_entry,
    input  logic                        i_issue_pending,
    input  logic                        i_issue_error,
    input  logic                        i_abort,
    output logic                        o_issue_advance,
    output logic                        o_issue_failed,

    // Slot table
    output dma_slot_t [ DMA_SLOTS-1:0] o_slots,
    output logic                       o_alloc,
    output logic      [DMA_SLOT_W-1:0] o_alloc_slot,
    output logic                       o_slots_busy,
    input  logic                       i_retire,
    input  logic                       i_row_released,

    // Local reads, taken by the shared-memory mover
    output logic                  o_tcdm_slot_valid,
    output logic [DMA_SLOT_W-1:0] o_tcdm_slot,
    input  logic                  i_tcdm_slot_pop,

    // Writer state for the write request of the next remote burst
    input  logic [DMA_SLOT_W-1:0] i_next_slot,
    input  logic                  i_write_pending,
    input  logic                  i_writer_start,
    input  logic [ DMA_SLOTS-1:0] i_read_done,
    input  logic [ DMA_SLOTS-1:0] i_read_error,
    output logic [ DMA_SLOTS-1:0] o_requested,

    output logic          o_ni_req_valid,
    output ni_burst_req_t o_ni_req,
    input  logic          i_ni_req_ready
);

  localparam int SLOTS = DMA_SLOTS;
  localparam int SLOT_W = DMA_SLOT_W;
  localparam int ROWS = DMA_ROWS;
  localparam int ROW_W = DMA_ROW_W;
  localparam int ROWS_W = DMA_BURST_ROWS_W;

  typedef enum logic [1:0] {
    SIDE_LOCAL,
    SIDE_REMOTE,
    SIDE_BAD
  } side_e;

  function automatic side_e side_of(logic [31:0] addr, logic [1:0] cluster);
    region_e region;
    region = region_of(addr, 3'(CLUSTERS), 24'(TCDM_BYTES), 24'(L2_BYTES));
    if (region == REGION_TCDM && tcdm_cluster_of(addr) == cluster) return SIDE_LOCAL;
    if (region inside {REGION_TCDM, REGION_L2, REGION_DRAM}) return SIDE_REMOTE;
    return SIDE_BAD;
  endfunction

  function automatic logic [3:0] last_mask(logic [1:0] offset, logic [6:0] words);
    logic [1:0] lane;
    lane = 2'(7'(offset) + words - 7'd1);
    return 4'b1111 >> (2'd3 - lane);
  endfunction

  // Walk state
  dma_desc_t desc;
  logic active_r;
  logic [31:0] cur_src_r;
  logic [31:0] cur_dst_r;
  logic [31:0] row_src_r;
  logic [31:0] row_dst_r;
  logic [31:0] plane_src_r;
  logic [31:0] plane_dst_r;
  logic [15:0] remain_r;
  logic [15:0] index1_r;
  logic [15:0] index2_r;

  assign desc = i_desc;

  side_e src_side;
  side_e dst_side;
  logic [12:0] limit;
  logic [8:0] chunk;
  logic [6:0] chunk_words;
  logic [1:0] align;
  logic [ROWS_W-1:0] chunk_rows;
  logic [ROWS_W-1:0] chunk_beats;
  logic last_of_row;
  logic last_of_plane;
  logic last_of_desc;

  assign src_side = side_of(cur_src_r, i_cluster_id);
  assign dst_side = side_of(cur_dst_r, i_cluster_id);

  // Burst size: the row remainder, 16 beats on either side, 4 KiB on a remote side
  always_comb begin
    limit = 13'h100 - 13'(cur_src_r[3:0]);
    if (13'h100 - 13'(cur_dst_r[3:0]) < limit) limit = 13'h100 - 13'(cur_dst_r[3:0]);
    if (src_side == SIDE_REMOTE && 13'h1000 - 13'(cur_src_r[11:0]) < limit) begin
      limit = 13'h1000 - 13'(cur_src_r[11:0]);
    end
    if (dst_side == SIDE_REMOTE && 13'h1000 - 13'(cur_dst_r[11:0]) < limit) begin
      limit = 13'h1000 - 13'(cur_dst_r[11:0]);
    end
    chunk = (remain_r < 16'(limit)) ? remain_r[8:0] : limit[8:0];
  end

  assign chunk_words = chunk[8:2];
  assign align = (src_side == SIDE_LOCAL) ? cur_dst_r[3:2] : cur_src_r[3:2];
  assign chunk_rows = ROWS_W'((7'(align) + chunk_words + 7'd3) >> 2);
  assign chunk_beats = ROWS_W'((7'(cur_dst_r[3:2]) + chunk_words + 7'd3) >> 2);
  assign last_of_row = remain_r == 16'(chunk);
  assign last_of_plane = index1_r + 1'b1 == desc.count1;
  assign last_of_desc = last_of_row && last_of_plane && (index2_r + 1'b1 == desc.count2);

  // Slot and staging space
  dma_slot_t [SLOTS-1:0] slot_r;
  logic [SLOT_W-1:0] alloc_r;
  logic [SLOT_W:0] slots_in_use_r;
  logic [ROW_W-1:0] stage_tail_r;
  logic [ROW_W:0] rows_free_r;

  logic read_fifo_ready;
  logic tcdm_fifo_ready;
  logic issue_load;
  logic issue_stop;
  logic issue_bad;
  logic issue_alloc;
  logic issue_advance;
  logic can_alloc;

  assign issue_load = !active_r && i_issue_pending && !i_abort;
  assign issue_bad = active_r && (src_side == SIDE_BAD || dst_side == SIDE_BAD);
  assign issue_stop = active_r && (i_issue_error || issue_bad);
  assign can_alloc = (slots_in_use_r != (SLOT_W + 1)'(SLOTS)) &&
      ((ROW_W + 1)'(chunk_rows) <= rows_free_r) &&
      ((src_side == SIDE_LOCAL) ? tcdm_fifo_ready : read_fifo_ready);
  assign issue_alloc = active_r && !issue_stop && !i_abort && can_alloc;
  assign issue_advance = (issue_load && desc.invalid) || issue_stop ||
      (issue_alloc && last_of_desc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_abort || issue_advance) begin
      active_r <= 1'b0;
    end else if (issue_load) begin
      active_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_load) begin
      cur_src_r <= desc.src;
      cur_dst_r <= desc.dst;
      row_src_r <= desc.src;
      row_dst_r <= desc.dst;
      plane_src_r <= desc.src;
      plane_dst_r <= desc.dst;
      remain_r <= desc.length;
      index1_r <= '0;
      index2_r <= '0;
    end else if (issue_alloc) begin
      if (!last_of_row) begin
        cur_src_r <= cur_src_r + 32'(chunk);
        cur_dst_r <= cur_dst_r + 32'(chunk);
        remain_r  <= remain_r - 16'(chunk);
      end else if (!last_of_plane) begin
        cur_src_r <= row_src_r + desc.src_stride1;
        cur_dst_r <= row_dst_r + desc.dst_stride1;
        row_src_r <= row_src_r + desc.src_stride1;
        row_dst_r <= row_dst_r + desc.dst_stride1;
        remain_r  <= desc.length;
        index1_r  <= index1_r + 1'b1;
      end else begin
        cur_src_r <= plane_src_r + desc.src_stride2;
        cur_dst_r <= plane_dst_r + desc.dst_stride2;
        row_src_r <= plane_src_r + desc.src_stride2;
        row_dst_r <= plane_dst_r + desc.dst_stride2;
        plane_src_r <= plane_src_r + desc.src_stride2;
        plane_dst_r <= plane_dst_r + desc.dst_stride2;
        remain_r <= desc.length;
        index1_r <= '0;
        index2_r <= index2_r + 1'b1;
      end
    end
  end

  dma_slot_t new_slot;

  always_comb begin
    new_slot.src = cur_src_r;
    new_slot.dst = cur_dst_r;
    new_slot.words = chunk_words;
    new_slot.align = align;
    new_slot.src_local = src_side == SIDE_LOCAL;
    new_slot.dst_local = dst_side == SIDE_LOCAL;
    new_slot.rows = chunk_rows;
    new_slot.beats = chunk_beats;
    new_slot.base = stage_tail_r;
    new_slot.entry = i_issue_entry;
  end

  always_ff @(posedge i_clk) begin
    if (issue_alloc) slot_r[alloc_r] <= new_slot;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= '0;
      slots_in_use_r <= '0;
      stage_tail_r <= '0;
      rows_free_r <= (ROW_W + 1)'(ROWS);
    end else begin
      if (issue_alloc) begin
        alloc_r <= alloc_r + 1'b1;
        stage_tail_r <= stage_tail_r + ROW_W'(chunk_rows);
      end
      slots_in_use_r <= slots_in_use_r + (SLOT_W + 1)'(issue_alloc) - (SLOT_W + 1)'(i_retire);
      rows_free_r <= rows_free_r + (ROW_W + 1)'(i_row_released) -
          (issue_alloc ? (ROW_W + 1)'(chunk_rows) : '0);
    end
  end

  assign o_slots = slot_r;
  assign o_alloc = issue_alloc;
  assign o_alloc_slot = alloc_r;
  assign o_slots_busy = slots_in_use_r != '0;
  assign o_issue_advance = issue_advance;
  assign o_issue_failed = issue_bad || (issue_load && desc.invalid);

  // Reads wait in two small queues of slot numbers
  logic [SLOT_W-1:0] read_slot;
  logic [2:0] read_fifo_count;
  logic [2:0] tcdm_fifo_count;
  logic read_slot_valid;
  logic read_slot_pop;

  fm_fifo #(
      .T    (logic [SLOT_W-1:0]),
      .DEPTH(4)
  ) u_read_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue_alloc && src_side != SIDE_LOCAL),
      .o_ready(read_fifo_ready),
      .i_data (alloc_r),
      .o_valid(read_slot_valid),
      .i_ready(read_slot_pop),
      .o_data (read_slot),
      .o_count(read_fifo_count)
  );

  fm_fifo #(
      .T    (logic [SLOT_W-1:0]),
      .DEPTH(4)
  ) u_tcdm_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue_alloc && src_side == SIDE_LOCAL),
      .o_ready(tcdm_fifo_ready),
      .i_data (alloc_r),
      .o_valid(o_tcdm_slot_valid),
      .i_ready(i_tcdm_slot_pop),
      .o_data (o_tcdm_slot),
      .o_count(tcdm_fifo_count)
  );

  // Network requests
  // Write bursts go ahead of reads. The write request of the next burst may
  // go out while the current burst still sends its data.
  logic [SLOTS-1:0] requested_r;
  logic next_request_loaded_r;
  logic next_wants_request;
  logic ni_load;
  logic ni_load_write;
  logic ni_valid_r;
  logic ni_write_r;
  ni_burst_req_t ni_req_r;
  ni_burst_req_t read_req;
  ni_burst_req_t write_req;
  dma_slot_t next_slot;
  dma_slot_t read_slot_entry;

  assign next_slot = slot_r[i_next_slot];
  assign read_slot_entry = slot_r[read_slot];

  always_comb begin
    read_req.addr = {read_slot_entry.src[31:4], 4'h0};
    read_req.we = 1'b0;
    read_req.beats_m1 = 4'(read_slot_entry.rows - 1'b1);
    read_req.first_mask = 4'b1111 << read_slot_entry.src[3:2];
    read_req.last_mask = last_mask(read_slot_entry.src[3:2], read_slot_entry.words);
    read_req.tag = 5'(read_slot);
    write_req.addr = {next_slot.dst[31:4], 4'h0};
    write_req.we = 1'b1;
    write_req.beats_m1 = 4'(next_slot.beats - 1'b1);
    write_req.first_mask = 4'b1111 << next_slot.dst[3:2];
    write_req.last_mask = last_mask(next_slot.dst[3:2], next_slot.words);
    write_req.tag = 5'(i_next_slot);
  end

  // Only the next burst to write may send its request, after all its data is staged
  assign next_wants_request = i_write_pending && !next_slot.dst_local &&
      i_read_done[i_next_slot] && !i_read_error[i_next_slot] && !next_request_loaded_r;
  assign ni_load_write = next_wants_request;
  assign ni_load = (!ni_valid_r || i_ni_req_ready) && (ni_load_write || read_slot_valid);
  assign read_slot_pop = ni_load && !ni_load_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ni_valid_r <= 1'b0;
      ni_write_r <= 1'b0;
    end else if (ni_load) begin
      ni_valid_r <= 1'b1;
      ni_write_r <= ni_load_write;
    end else if (i_ni_req_ready) begin
      ni_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ni_load) ni_req_r <= ni_load_write ? write_req : read_req;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_request_loaded_r <= 1'b0;
      requested_r <= '0;
    end else begin
      if (i_writer_start) next_request_loaded_r <= 1'b0;
      else if (ni_load && ni_load_write) next_request_loaded_r <= 1'b1;

      if (ni_valid_r && i_ni_req_ready && ni_write_r) requested_r[ni_req_r.tag[SLOT_W-1:0]] <= 1'b1;
      if (issue_alloc) requested_r[alloc_r] <= 1'b0;
    end
  end

  assign o_requested = requested_r;
  assign o_ni_req_valid = ni_valid_r;
  assign o_ni_req = ni_req_r;

  logic unused_fields;
  assign unused_fields = ^{read_fifo_count, tcdm_fifo_count, ni_req_r.tag[4], next_slot, read_slot_entry};

`ifndef SYNTHESIS
  property p_ni_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_ni_req_valid && !i_ni_req_ready |=> o_ni_req_valid && $stable(
        o_ni_req
    );
  endproperty
  assert property (p_ni_req_stable);

  property p_staging_room;
    @(posedge i_clk) disable iff (!i_rst_n) rows_free_r <= (ROW_W + 1)'(ROWS);
  endproperty
  assert property (p_staging_room);

  property p_slot_count;
    @(posedge i_clk) disable iff (!i_rst_n) slots_in_use_r <= (SLOT_W + 1)'(SLOTS);
  endproperty
  assert property (p_slot_count);
`endif

endmodule
