// Cluster DMA engine for 1D, 2D and 3D strided transfers
//
// Cores stage descriptors in their own registers and push them into an
// eight-entry queue. The issuer walks the head descriptor row by row and cuts
// each row into bursts of at most 16 beats that never cross 4 KiB, and every
// burst reserves its rows in the 4 KiB staging buffer and one of 16 slots
// before its read goes out. Reads come from the local shared memory or as
// bursts through the network interface, and the writer drains the staging
// buffer in burst order to the destination. Descriptors complete in push
// order once their last burst has its write response.
module fm_dma
  import fm_pkg::*;
#(
    parameter int CORES = LARGE_CORES,
    parameter int CLUSTERS = LARGE_CLUSTERS,
    parameter int TCDM_BYTES = LARGE_BANKS * LARGE_BANK_WORDS * 4,
    parameter int L2_BYTES = LARGE_L2_BYTES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_cluster_id,

    // Peripheral registers
    input  logic        i_reg_valid,
    input  periph_req_t i_reg_req,
    output logic        o_reg_ready,
    output logic        o_reg_rsp_valid,
    output dmem_rsp_t   o_reg_rsp,

    // Local shared memory, four word ports
    output logic      [3:0] o_tcdm_req_valid,
    output tcdm_req_t [3:0] o_tcdm_req,
    input  logic      [3:0] i_tcdm_req_ready,
    input  logic      [3:0] i_tcdm_rsp_valid,
    input  tcdm_rsp_t [3:0] i_tcdm_rsp,

    // Bursts through the network interface
    output logic                       o_ni_req_valid,
    output ni_burst_req_t              o_ni_req,
    input  logic                       i_ni_req_ready,
    output logic                       o_ni_wdata_valid,
    output logic          [FLIT_W-1:0] o_ni_wdata,
    input  logic                       i_ni_wdata_ready,
    input  logic                       i_ni_rsp_valid,
    input  ni_burst_rsp_t              i_ni_rsp,

    output logic o_done_event,
    output logic o_queue_nonempty,
    output logic o_busy
);

  localparam int QUEUE = DMA_QUEUE_DEPTH;
  localparam int QUEUE_W = $clog2(QUEUE);
  localparam int SLOTS = 16;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int ROWS = 256;
  localparam int ROW_W = $clog2(ROWS);
  localparam int ROWS_W = 5;
  localparam int CORE_W = (CORES > 1) ? $clog2(CORES) : 1;
  localparam int STAGE_REGS = 9;

  localparam logic [1:0] STATUS_PENDING = 2'd0;
  localparam logic [1:0] STATUS_DONE = 2'd1;
  localparam logic [1:0] STATUS_ERROR = 2'd2;
  localparam logic [1:0] STATUS_ABORTED = 2'd3;

  typedef enum logic [3:0] {
    REG_SRC = 4'd0,
    REG_DST = 4'd1,
    REG_LENGTH = 4'd2,
    REG_SRC_STRIDE1 = 4'd3,
    REG_DST_STRIDE1 = 4'd4,
    REG_COUNT1 = 4'd5,
    REG_SRC_STRIDE2 = 4'd6,
    REG_DST_STRIDE2 = 4'd7,
    REG_COUNT2 = 4'd8,
    REG_PUSH = 4'd9,
    REG_STATUS = 4'd10,
    REG_ABORT = 4'd11
  } reg_e;

  typedef struct packed {
    logic [31:0] src;
    logic [31:0] dst;
    logic [15:0] length;
    logic [31:0] src_stride1;
    logic [31:0] dst_stride1;
    logic [15:0] count1;
    logic [31:0] src_stride2;
    logic [31:0] dst_stride2;
    logic [15:0] count2;
    logic        invalid;
  } desc_t;

  typedef struct packed {
    logic [31:0]        src;
    logic [31:0]        dst;
    logic [6:0]         words;
    logic [1:0]         align;
    logic               src_local;
    logic               dst_local;
    logic [ROWS_W-1:0]  rows;
    logic [ROWS_W-1:0]  beats;
    logic [ROW_W-1:0]   base;
    logic [QUEUE_W-1:0] entry;
  } slot_t;

  typedef enum logic [1:0] {
    SIDE_LOCAL,
    SIDE_REMOTE,
    SIDE_BAD
  } side_e;

  typedef enum logic {
    WRITER_IDLE,
    WRITER_DATA
  } writer_e;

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

  //--------------------------------------------------------------------------
  // Register access
  //--------------------------------------------------------------------------
  logic access;
  logic [9:0] reg_word;
  logic [CORE_W-1:0] core;
  logic is_stage;
  logic is_push;
  logic is_status;
  logic is_abort;
  logic is_desc_status;

  assign o_reg_ready = i_rst_n;
  assign access = i_reg_valid && o_reg_ready;
  assign reg_word = i_reg_req.addr[11:2];
  assign core = CORE_W'(i_reg_req.core);
  assign is_stage = reg_word < 10'(STAGE_REGS);
  assign is_push = reg_word == 10'(REG_PUSH);
  assign is_status = reg_word == 10'(REG_STATUS);
  assign is_abort = reg_word == 10'(REG_ABORT);
  assign is_desc_status = reg_word[9:3] == 7'd2;

  logic [CORES-1:0][STAGE_REGS-1:0][31:0] stage_r;
  desc_t staged;

  always_comb begin
    staged.src = stage_r[core][REG_SRC];
    staged.dst = stage_r[core][REG_DST];
    staged.length = stage_r[core][REG_LENGTH][15:0];
    staged.src_stride1 = stage_r[core][REG_SRC_STRIDE1];
    staged.dst_stride1 = stage_r[core][REG_DST_STRIDE1];
    staged.count1 = stage_r[core][REG_COUNT1][15:0];
    staged.src_stride2 = stage_r[core][REG_SRC_STRIDE2];
    staged.dst_stride2 = stage_r[core][REG_DST_STRIDE2];
    staged.count2 = stage_r[core][REG_COUNT2][15:0];
    staged.invalid = (stage_r[core][REG_SRC][1:0] != '0) || (stage_r[core][REG_DST][1:0] != '0) ||
        (stage_r[core][REG_LENGTH][1:0] != '0) || (stage_r[core][REG_LENGTH][31:16] != '0) ||
        (stage_r[core][REG_LENGTH][15:0] == '0) ||
        (stage_r[core][REG_SRC_STRIDE1][1:0] != '0) ||
        (stage_r[core][REG_DST_STRIDE1][1:0] != '0) ||
        (stage_r[core][REG_SRC_STRIDE2][1:0] != '0) ||
        (stage_r[core][REG_DST_STRIDE2][1:0] != '0) ||
        (stage_r[core][REG_COUNT1][31:16] != '0) || (stage_r[core][REG_COUNT1][15:0] == '0) ||
        (stage_r[core][REG_COUNT2][31:16] != '0) || (stage_r[core][REG_COUNT2][15:0] == '0);
  end

  always_ff @(posedge i_clk) begin
    if (access && i_reg_req.we && is_stage) stage_r[core][reg_word[3:0]] <= i_reg_req.wdata;
  end

  //--------------------------------------------------------------------------
  // Descriptor queue
  //--------------------------------------------------------------------------
  desc_t [QUEUE-1:0] queue_r;
  logic [QUEUE-1:0] issue_done_r;
  logic [QUEUE-1:0] error_r;
  logic [QUEUE-1:0] aborted_r;
  logic [QUEUE-1:0][SLOT_W:0] inflight_r;
  logic [QUEUE-1:0][1:0] desc_status_r;
  logic [QUEUE_W-1:0] head_r;
  logic [QUEUE_W-1:0] tail_r;
  logic [QUEUE_W-1:0] issue_r;
  logic [QUEUE_W:0] count_r;
  logic [QUEUE_W:0] issue_pending_r;
  logic aborting_r;

  logic push;
  logic push_refused;
  logic abort;
  logic complete;
  logic [QUEUE-1:0] queued;

  assign push_refused = (count_r == (QUEUE_W + 1)'(QUEUE)) || aborting_r;
  assign push = access && !i_reg_req.we && is_push && !push_refused;
  assign abort = access && i_reg_req.we && is_abort && i_reg_req.wdata[0];
  assign complete = (count_r != '0) && issue_done_r[head_r] && (inflight_r[head_r] == '0);

  always_comb begin
    for (int entry = 0; entry < QUEUE; entry++) begin
      logic [QUEUE_W-1:0] distance;
      distance = QUEUE_W'(entry) - head_r;
      queued[entry] = {1'b0, distance} < count_r;
    end
  end

  //--------------------------------------------------------------------------
  // Issuer: cuts the descriptor at issue_r into bursts
  //--------------------------------------------------------------------------
  desc_t desc;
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

  assign desc = queue_r[issue_r];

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
  slot_t [SLOTS-1:0] slot_r;
  logic [SLOTS-1:0] slot_used_r;
  logic [SLOT_W-1:0] alloc_r;
  logic [SLOT_W-1:0] retire_r;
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

  assign issue_load = !active_r && (issue_pending_r != '0) && !abort;
  assign issue_bad = active_r && (src_side == SIDE_BAD || dst_side == SIDE_BAD);
  assign issue_stop = active_r && (error_r[issue_r] || issue_bad);
  assign can_alloc = (slots_in_use_r != (SLOT_W + 1)'(SLOTS)) &&
      ((ROW_W + 1)'(chunk_rows) <= rows_free_r) &&
      ((src_side == SIDE_LOCAL) ? tcdm_fifo_ready : read_fifo_ready);
  assign issue_alloc = active_r && !issue_stop && !abort && can_alloc;
  assign issue_advance = (issue_load && desc.invalid) || issue_stop ||
      (issue_alloc && last_of_desc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (abort || issue_advance) begin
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

  slot_t new_slot;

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
    new_slot.entry = issue_r;
  end

  always_ff @(posedge i_clk) begin
    if (issue_alloc) slot_r[alloc_r] <= new_slot;
  end

  // Reads wait in two small queues of slot numbers
  logic [SLOT_W-1:0] read_slot;
  logic [2:0] read_fifo_count;
  logic [2:0] tcdm_fifo_count;
  logic read_slot_valid;
  logic read_slot_pop;
  logic [SLOT_W-1:0] tcdm_slot;
  logic tcdm_slot_valid;
  logic tcdm_slot_pop;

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
      .o_valid(tcdm_slot_valid),
      .i_ready(tcdm_slot_pop),
      .o_data (tcdm_slot),
      .o_count(tcdm_fifo_count)
  );

  //--------------------------------------------------------------------------
  // Network requests: write bursts go ahead of reads. The write request of
  // the next burst may go out while the current burst still sends its data.
  //--------------------------------------------------------------------------
  logic [SLOT_W-1:0] next_slot_r;
  logic [SLOT_W-1:0] write_slot_r;
  logic [SLOT_W:0] write_pending_r;
  logic [SLOTS-1:0] requested_r;
  logic [SLOTS-1:0] read_done_r;
  logic [SLOTS-1:0] read_error_r;
  logic next_request_loaded_r;
  logic next_wants_request;
  logic ni_load;
  logic ni_load_write;
  logic ni_valid_r;
  logic ni_write_r;
  ni_burst_req_t ni_req_r;
  ni_burst_req_t read_req;
  ni_burst_req_t write_req;
  slot_t next_slot;

  assign next_slot = slot_r[next_slot_r];

  always_comb begin
    read_req.addr = {slot_r[read_slot].src[31:4], 4'h0};
    read_req.we = 1'b0;
    read_req.beats_m1 = 4'(slot_r[read_slot].rows - 1'b1);
    read_req.first_mask = 4'b1111 << slot_r[read_slot].src[3:2];
    read_req.last_mask = last_mask(slot_r[read_slot].src[3:2], slot_r[read_slot].words);
    read_req.tag = 5'(read_slot);
    write_req.addr = {next_slot.dst[31:4], 4'h0};
    write_req.we = 1'b1;
    write_req.beats_m1 = 4'(next_slot.beats - 1'b1);
    write_req.first_mask = 4'b1111 << next_slot.dst[3:2];
    write_req.last_mask = last_mask(next_slot.dst[3:2], next_slot.words);
    write_req.tag = 5'(next_slot_r);
  end

  // Only the next burst to write may send its request, after all its data is staged
  assign next_wants_request = (write_pending_r != '0) && !next_slot.dst_local &&
      read_done_r[next_slot_r] && !read_error_r[next_slot_r] && !next_request_loaded_r;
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

  assign o_ni_req_valid = ni_valid_r;
  assign o_ni_req = ni_req_r;

  //--------------------------------------------------------------------------
  // Staging buffer
  //--------------------------------------------------------------------------
  logic [SLOTS-1:0][3:0] beat_count_r;
  logic [SLOTS-1:0] write_done_r;
  logic [ROWS-1:0] filled_r;

  logic ni_beat;
  logic ni_write_rsp;
  logic [SLOT_W-1:0] rsp_slot;

  assign ni_beat = i_ni_rsp_valid && !i_ni_rsp.we;
  assign ni_write_rsp = i_ni_rsp_valid && i_ni_rsp.we;
  assign rsp_slot = i_ni_rsp.tag[SLOT_W-1:0];

  logic row_valid;
  logic row_ready;
  logic [ROW_W-1:0] row_addr;
  logic [FLIT_W-1:0] row_data;
  logic [SLOT_W-1:0] row_slot;
  logic row_last;
  logic row_err;

  // Network beats arrive without backpressure and take the write port first
  logic stage_we;
  logic [ROW_W-1:0] stage_waddr;
  logic [FLIT_W-1:0] stage_wdata;

  assign row_ready = !ni_beat;
  assign stage_we = ni_beat || row_valid;
  assign stage_waddr = ni_beat ? slot_r[rsp_slot].base + ROW_W'(beat_count_r[rsp_slot]) : row_addr;
  assign stage_wdata = ni_beat ? i_ni_rsp.data : row_data;

  logic stage_re;
  logic [ROW_W-1:0] stage_raddr;
  logic [FLIT_W-1:0] stage_rdata;

  fm_regfile_1r1w #(
      .WIDTH(FLIT_W),
      .DEPTH(ROWS)
  ) u_staging (
      .i_clk  (i_clk),
      .i_we   (stage_we),
      .i_waddr(stage_waddr),
      .i_wdata(stage_wdata),
      .i_re   (stage_re),
      .i_raddr(stage_raddr),
      .o_rdata(stage_rdata)
  );

  //--------------------------------------------------------------------------
  // Staging reads walk the bursts in slot order, row by row, as soon as a row
  // has landed, into a short queue shared by the two writers. A row of a
  // burst to the local memory goes to the shared-memory writer, a row of a
  // burst to a remote destination to the network writer below.
  //--------------------------------------------------------------------------
  typedef struct packed {
    logic [FLIT_W-1:0] data;
    logic              local_dst;
  } out_row_t;

  // The RAM read takes a cycle, so a credit of two rows would allow only
  // every other cycle
  localparam int OUT_CREDIT = 3;

  logic [SLOT_W-1:0] stage_slot_r;
  logic [ROWS_W-1:0] stage_row_r;
  logic [SLOT_W:0] stage_pending_r;
  slot_t stage_slot;
  logic stage_last_row;
  logic row_present;
  logic read_inflight_r;
  logic read_local_r;
  logic out_ready;
  logic out_valid;
  logic out_pop;
  logic [2:0] out_count;
  out_row_t out_row;
  logic out_local;
  logic out_remote;

  assign stage_slot = slot_r[stage_slot_r];
  assign stage_last_row = stage_row_r == stage_slot.rows - 1'b1;
  assign row_present = filled_r[stage_slot.base+ROW_W'(stage_row_r)] || read_done_r[stage_slot_r];
  assign stage_re = stage_pending_r != '0 && row_present &&
      (32'(out_count) + 32'(read_inflight_r) < OUT_CREDIT);
  assign stage_raddr = stage_slot.base + ROW_W'(stage_row_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_slot_r <= '0;
      stage_row_r <= '0;
      stage_pending_r <= '0;
      read_inflight_r <= 1'b0;
    end else begin
      read_inflight_r <= stage_re;
      if (stage_re) begin
        stage_row_r <= stage_last_row ? '0 : stage_row_r + 1'b1;
        if (stage_last_row) stage_slot_r <= stage_slot_r + 1'b1;
      end
      stage_pending_r <= stage_pending_r + (SLOT_W + 1)'(issue_alloc) -
          (SLOT_W + 1)'(stage_re && stage_last_row);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_re) read_local_r <= stage_slot.dst_local;
  end

  fm_fifo #(
      .T    (out_row_t),
      .DEPTH(4)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_inflight_r),
      .o_ready(out_ready),
      .i_data ('{data: stage_rdata, local_dst: read_local_r}),
      .o_valid(out_valid),
      .i_ready(out_pop),
      .o_data (out_row),
      .o_count(out_count)
  );

  assign out_local  = out_valid && out_row.local_dst;
  assign out_remote = out_valid && !out_row.local_dst;

  //--------------------------------------------------------------------------
  // Writer: takes bursts in slot order. A local burst only hands its job to
  // the shared-memory writer. A remote burst waits until all its rows are
  // staged and its write request is taken, then sends its beats.
  //--------------------------------------------------------------------------
  writer_e writer_r;
  slot_t write_slot;
  logic writer_start;
  logic writer_finish;
  logic start_ok;
  logic tcdm_job_ready;
  logic write_remote_r;
  logic write_drop_r;
  logic write_pass_r;
  logic write_negative_r;
  logic [1:0] write_rotate_r;
  logic [ROWS_W-1:0] rows_taken_r;
  logic [ROWS_W-1:0] beats_sent_r;
  logic [ROWS_W:0] shifted_r;
  logic [FLIT_W-1:0] window_low_r;
  logic [FLIT_W-1:0] window_high_r;

  assign write_slot = slot_r[write_slot_r];
  assign start_ok = next_slot.dst_local ? tcdm_job_ready :
      (read_done_r[next_slot_r] && (read_error_r[next_slot_r] || requested_r[next_slot_r]));
  assign writer_start = (writer_r == WRITER_IDLE || writer_finish) && write_pending_r != '0 &&
      start_ok;

  // Network write data, straight through or realigned across two rows
  logic [ROWS_W:0] shifts_needed;
  logic remote_active;
  logic window_shift;
  logic window_emit;
  logic [2*FLIT_W-1:0] window;

  assign remote_active = writer_r == WRITER_DATA && write_remote_r && !write_drop_r;
  assign shifts_needed = (ROWS_W + 1)'(beats_sent_r) + (ROWS_W + 1)'(2) -
      (ROWS_W + 1)'(write_negative_r);
  assign window = {window_high_r, window_low_r} >> (32 * write_rotate_r);
  assign window_shift = remote_active && !write_pass_r && shifted_r < shifts_needed &&
      (shifted_r >= (ROWS_W + 1)'(write_slot.rows) || out_remote);
  assign window_emit = remote_active && !write_pass_r && shifted_r >= shifts_needed &&
      beats_sent_r != write_slot.beats && requested_r[write_slot_r];

  logic write_row_valid;
  logic write_row_pop;

  always_comb begin
    o_ni_wdata_valid = 1'b0;
    o_ni_wdata = window[FLIT_W-1:0];
    write_row_valid = out_local;
    out_pop = out_local && write_row_pop;
    // Rows of an earlier local burst can still sit ahead of a remote burst
    if (writer_r == WRITER_DATA && write_remote_r) begin
      if (write_drop_r) begin
        out_pop = out_pop || (out_remote && rows_taken_r != write_slot.rows);
      end else if (write_pass_r) begin
        o_ni_wdata_valid = out_remote && beats_sent_r != write_slot.beats &&
            requested_r[write_slot_r];
        o_ni_wdata = out_row.data;
        out_pop = out_pop || (o_ni_wdata_valid && i_ni_wdata_ready);
      end else begin
        o_ni_wdata_valid = window_emit;
        out_pop = out_pop || (window_shift && shifted_r < (ROWS_W + 1)'(write_slot.rows));
      end
    end
  end

  always_comb begin
    writer_finish = 1'b0;
    if (writer_r == WRITER_DATA) begin
      if (write_drop_r) writer_finish = rows_taken_r == write_slot.rows;
      else writer_finish = beats_sent_r == write_slot.beats;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writer_r <= WRITER_IDLE;
      write_slot_r <= '0;
      next_slot_r <= '0;
      next_request_loaded_r <= 1'b0;
      requested_r <= '0;
    end else begin
      if (writer_start) begin
        writer_r <= next_slot.dst_local ? WRITER_IDLE : WRITER_DATA;
        write_slot_r <= next_slot_r;
        next_slot_r <= next_slot_r + 1'b1;
      end else if (writer_finish) begin
        writer_r <= WRITER_IDLE;
      end

      if (writer_start) next_request_loaded_r <= 1'b0;
      else if (ni_load && ni_load_write) next_request_loaded_r <= 1'b1;

      if (ni_valid_r && i_ni_req_ready && ni_write_r) requested_r[ni_req_r.tag[SLOT_W-1:0]] <= 1'b1;
      if (issue_alloc) requested_r[alloc_r] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (writer_start) begin
      write_remote_r <= !next_slot.dst_local;
      write_drop_r <= read_error_r[next_slot_r];
      write_pass_r <= next_slot.align == next_slot.dst[3:2];
      write_negative_r <= next_slot.align < next_slot.dst[3:2];
      write_rotate_r <= next_slot.align - next_slot.dst[3:2];
      rows_taken_r <= '0;
      beats_sent_r <= '0;
      shifted_r <= '0;
    end else begin
      if (out_pop && out_remote) rows_taken_r <= rows_taken_r + 1'b1;
      if (o_ni_wdata_valid && i_ni_wdata_ready) beats_sent_r <= beats_sent_r + 1'b1;
      if (window_shift) begin
        shifted_r <= shifted_r + 1'b1;
        window_low_r <= window_high_r;
        if (shifted_r < (ROWS_W + 1)'(write_slot.rows)) window_high_r <= out_row.data;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Shared-memory side
  //--------------------------------------------------------------------------
  logic tcdm_write_done;
  logic [SLOT_W-1:0] tcdm_write_done_slot;
  logic tcdm_write_done_err;
  slot_t tcdm_read_slot;

  assign tcdm_read_slot = slot_r[tcdm_slot];

  fm_dma_tcdm u_tcdm (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_read_job_valid (tcdm_slot_valid),
      .o_read_job_pop   (tcdm_slot_pop),
      .i_read_slot      (tcdm_slot),
      .i_read_word      (tcdm_read_slot.src[31:2] - 30'(tcdm_read_slot.align)),
      .i_read_rows      (tcdm_read_slot.rows),
      .i_read_first     (tcdm_read_slot.align),
      .i_read_last      (2'(7'(tcdm_read_slot.align) + tcdm_read_slot.words - 7'd1)),
      .i_read_base      (tcdm_read_slot.base),
      .o_row_valid      (row_valid),
      .i_row_ready      (row_ready),
      .o_row_addr       (row_addr),
      .o_row_data       (row_data),
      .o_row_slot       (row_slot),
      .o_row_last       (row_last),
      .o_row_err        (row_err),
      .i_write_job_valid(writer_start && next_slot.dst_local),
      .o_write_job_ready(tcdm_job_ready),
      .i_write_slot     (next_slot_r),
      .i_write_word     (next_slot.dst[31:2] - 30'(next_slot.align)),
      .i_write_rows     (next_slot.rows),
      .i_write_first    (next_slot.align),
      .i_write_last     (2'(7'(next_slot.align) + next_slot.words - 7'd1)),
      .i_drop           (read_error_r),
      .i_write_row_valid(write_row_valid),
      .i_write_row_data (out_row.data),
      .o_write_row_pop  (write_row_pop),
      .o_write_done     (tcdm_write_done),
      .o_write_done_slot(tcdm_write_done_slot),
      .o_write_done_err (tcdm_write_done_err),
      .o_tcdm_req_valid (o_tcdm_req_valid),
      .o_tcdm_req       (o_tcdm_req),
      .i_tcdm_req_ready (i_tcdm_req_ready),
      .i_tcdm_rsp_valid (i_tcdm_rsp_valid),
      .i_tcdm_rsp       (i_tcdm_rsp)
  );

  //--------------------------------------------------------------------------
  // Burst bookkeeping
  //--------------------------------------------------------------------------
  logic retire;
  logic [SLOTS-1:0] read_done_set;
  logic [SLOTS-1:0] read_error_set;
  logic [SLOTS-1:0] write_done_set;
  logic [SLOTS-1:0] burst_error;
  logic [QUEUE-1:0] error_set;
  logic [ROW_W:0] rows_released;

  assign retire = slot_used_r[retire_r] && write_done_r[retire_r];
  assign rows_released = (ROW_W + 1)'(stage_re);

  always_comb begin
    read_done_set = '0;
    read_error_set = '0;
    write_done_set = '0;
    burst_error = '0;
    if (ni_beat && i_ni_rsp.last) read_done_set[rsp_slot] = 1'b1;
    if (ni_beat && i_ni_rsp.err) read_error_set[rsp_slot] = 1'b1;
    if (row_valid && row_ready && row_last) read_done_set[row_slot] = 1'b1;
    if (row_valid && row_ready && row_err) read_error_set[row_slot] = 1'b1;
    if (ni_write_rsp) write_done_set[rsp_slot] = 1'b1;
    if (ni_write_rsp && i_ni_rsp.err) burst_error[rsp_slot] = 1'b1;
    if (tcdm_write_done) write_done_set[tcdm_write_done_slot] = 1'b1;
    if (tcdm_write_done && tcdm_write_done_err) burst_error[tcdm_write_done_slot] = 1'b1;
    if (writer_finish && write_remote_r && write_drop_r) write_done_set[write_slot_r] = 1'b1;
    burst_error = burst_error | read_error_set;

    error_set   = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (burst_error[slot]) error_set[slot_r[slot].entry] = 1'b1;
    end
    if (issue_bad || (issue_load && desc.invalid)) error_set[issue_r] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_used_r <= '0;
      alloc_r <= '0;
      retire_r <= '0;
      slots_in_use_r <= '0;
      stage_tail_r <= '0;
      rows_free_r <= (ROW_W + 1)'(ROWS);
      write_pending_r <= '0;
      filled_r <= '0;
      read_done_r <= '0;
      read_error_r <= '0;
      write_done_r <= '0;
    end else begin
      read_done_r  <= read_done_r | read_done_set;
      read_error_r <= read_error_r | read_error_set;
      write_done_r <= write_done_r | write_done_set;

      if (issue_alloc) begin
        slot_used_r[alloc_r] <= 1'b1;
        read_done_r[alloc_r] <= 1'b0;
        read_error_r[alloc_r] <= 1'b0;
        write_done_r[alloc_r] <= 1'b0;
        alloc_r <= alloc_r + 1'b1;
        stage_tail_r <= stage_tail_r + ROW_W'(chunk_rows);
      end
      if (retire) begin
        slot_used_r[retire_r] <= 1'b0;
        retire_r <= retire_r + 1'b1;
      end
      slots_in_use_r <= slots_in_use_r + (SLOT_W + 1)'(issue_alloc) - (SLOT_W + 1)'(retire);
      rows_free_r <= rows_free_r + rows_released - (issue_alloc ? (ROW_W + 1)'(chunk_rows) : '0);
      write_pending_r <= write_pending_r + (SLOT_W + 1)'(issue_alloc) - (SLOT_W + 1)'(writer_start);

      if (stage_we) filled_r[stage_waddr] <= 1'b1;
      if (stage_re) filled_r[stage_raddr] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_count_r <= '0;
    end else begin
      if (ni_beat) beat_count_r[rsp_slot] <= beat_count_r[rsp_slot] + 1'b1;
      if (issue_alloc) beat_count_r[alloc_r] <= '0;
    end
  end

  //--------------------------------------------------------------------------
  // Queue state
  //--------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      issue_r <= '0;
      count_r <= '0;
      issue_pending_r <= '0;
      aborting_r <= 1'b0;
      issue_done_r <= '0;
      error_r <= '0;
      aborted_r <= '0;
      inflight_r <= '0;
      desc_status_r <= '{default: STATUS_DONE};
    end else begin
      error_r <= error_r | error_set;

      for (int entry = 0; entry < QUEUE; entry++) begin
        inflight_r[entry] <= inflight_r[entry] +
            (SLOT_W + 1)'(issue_alloc && issue_r == QUEUE_W'(entry)) -
            (SLOT_W + 1)'(retire && slot_r[retire_r].entry == QUEUE_W'(entry));
      end

      if (push) begin
        queue_r[tail_r] <= staged;
        issue_done_r[tail_r] <= 1'b0;
        error_r[tail_r] <= 1'b0;
        aborted_r[tail_r] <= 1'b0;
        desc_status_r[tail_r] <= STATUS_PENDING;
        tail_r <= tail_r + 1'b1;
      end

      if (issue_advance) begin
        issue_done_r[issue_r] <= 1'b1;
        issue_r <= issue_r + 1'b1;
      end

      if (abort) begin
        for (int entry = 0; entry < QUEUE; entry++) begin
          if (queued[entry]) begin
            issue_done_r[entry] <= 1'b1;
            aborted_r[entry] <= 1'b1;
          end
        end
        issue_r <= tail_r;
        aborting_r <= count_r != '0;
      end else if (count_r == '0) begin
        aborting_r <= 1'b0;
      end

      if (abort) issue_pending_r <= '0;
      else
        issue_pending_r <= issue_pending_r + (QUEUE_W + 1)'(push) - (QUEUE_W + 1)'(issue_advance);

      if (complete) begin
        desc_status_r[head_r] <= aborted_r[head_r] ? STATUS_ABORTED :
            (error_r[head_r] || error_set[head_r]) ? STATUS_ERROR : STATUS_DONE;
        head_r <= head_r + 1'b1;
      end
      count_r <= count_r + (QUEUE_W + 1)'(push) - (QUEUE_W + 1)'(complete);
    end
  end

  //--------------------------------------------------------------------------
  // Register responses and events
  //--------------------------------------------------------------------------
  logic rsp_valid_r;
  dmem_rsp_t rsp_r;
  logic done_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r  <= 1'b0;
      done_event_r <= 1'b0;
    end else begin
      rsp_valid_r  <= access;
      done_event_r <= complete;
    end
  end

  always_ff @(posedge i_clk) begin
    if (access) begin
      rsp_r.cancelled <= 1'b0;
      rsp_r.err <= !(is_stage || is_push || is_status || is_abort || is_desc_status);
      rsp_r.rdata <= '0;
      if (!i_reg_req.we) begin
        if (is_stage) rsp_r.rdata <= stage_r[core][reg_word[3:0]];
        if (is_push) rsp_r.rdata <= push_refused ? 32'hFFFF_FFFF : 32'(tail_r);
        if (is_status) rsp_r.rdata <= {23'd0, o_busy, 4'd0, 4'(count_r)};
        if (is_desc_status) rsp_r.rdata <= 32'(desc_status_r[reg_word[2:0]]);
      end
    end
  end

  assign o_reg_rsp_valid = rsp_valid_r;
  assign o_reg_rsp = rsp_r;
  assign o_done_event = done_event_r;
  assign o_queue_nonempty = count_r != '0;
  assign o_busy = (count_r != '0) || (slots_in_use_r != '0) || rsp_valid_r;

  logic unused_inputs;
  assign unused_inputs = ^{i_reg_req.be, i_reg_req.addr[15:12], i_reg_req.addr[1:0],
                           i_ni_rsp.tag[4], read_fifo_count, tcdm_fifo_count, out_ready,
                           tcdm_read_slot, write_slot, next_slot, stage_slot, ni_req_r.tag[4],
                           window[2*FLIT_W-1:FLIT_W]};

`ifndef SYNTHESIS
  property p_ni_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_ni_req_valid && !i_ni_req_ready |=> o_ni_req_valid && $stable(
        o_ni_req
    );
  endproperty
  assert property (p_ni_req_stable);

  property p_ni_rsp_expected;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_ni_rsp_valid |-> !i_ni_rsp.tag[4] && slot_used_r[rsp_slot] && !write_done_r[rsp_slot] &&
        (i_ni_rsp.we ? !slot_r[rsp_slot].dst_local : !slot_r[rsp_slot].src_local &&
         !read_done_r[rsp_slot] && ROWS_W'(beat_count_r[rsp_slot]) < slot_r[rsp_slot].rows);
  endproperty
  assert property (p_ni_rsp_expected);

  property p_staging_room;
    @(posedge i_clk) disable iff (!i_rst_n) rows_free_r <= (ROW_W + 1)'(ROWS);
  endproperty
  assert property (p_staging_room);

  property p_staging_write_free;
    @(posedge i_clk) disable iff (!i_rst_n) stage_we |-> !filled_r[stage_waddr];
  endproperty
  assert property (p_staging_write_free);

  property p_out_fifo_room;
    @(posedge i_clk) disable iff (!i_rst_n) read_inflight_r |-> out_ready;
  endproperty
  assert property (p_out_fifo_room);

  property p_slot_count;
    @(posedge i_clk) disable iff (!i_rst_n) slots_in_use_r <= (SLOT_W + 1)'(SLOTS);
  endproperty
  assert property (p_slot_count);

  property p_queue_count;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= (QUEUE_W + 1)'(QUEUE);
  endproperty
  assert property (p_queue_count);

  property p_wdata_order;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_ni_wdata_valid |-> writer_r == WRITER_DATA && requested_r[write_slot_r];
  endproperty
  assert property (p_wdata_order);

  property p_wdata_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_ni_wdata_valid && !i_ni_wdata_ready |=> o_ni_wdata_valid && $stable(
        o_ni_wdata
    );
  endproperty
  assert property (p_wdata_stable);
`endif

endmodule
