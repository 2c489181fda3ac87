// Cluster DMA engine for 1D, 2D and 3D strided transfers
//
// The descriptor queue holds up to eight pushed descriptors, and the issuer
// cuts the oldest unissued one into bursts, each with a slot and its own rows
// in the 4 KiB staging buffer. Reads land in the staging buffer from the local
// shared memory or from the network, and the writer drains it in burst order.
// Bursts retire in slot order once written, which lets descriptors complete in
// push order.
module fm_dma
  import fm_pkg::*;
  import fm_dma_pkg::*;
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

  localparam int SLOTS = DMA_SLOTS;
  localparam int SLOT_W = DMA_SLOT_W;
  localparam int ROWS = DMA_ROWS;
  localparam int ROW_W = DMA_ROW_W;
  localparam int QUEUE = DMA_QUEUE_DEPTH;
  localparam int QUEUE_W = DMA_QUEUE_W;

  // Signals between the parts
  dma_desc_t desc;
  logic [QUEUE_W-1:0] issue_entry;
  logic issue_pending;
  logic issue_error;
  logic abort;
  logic issue_advance;
  logic issue_failed;
  logic retire;
  logic slots_busy;
  logic [QUEUE-1:0] error_set;
  dma_slot_t [SLOTS-1:0] slot;
  logic issue_alloc;
  logic [SLOT_W-1:0] alloc_slot;
  logic [SLOTS-1:0] read_done_r;
  logic [SLOTS-1:0] read_error_r;
  logic [SLOT_W-1:0] retire_r;
  logic [SLOTS-1:0] requested;
  logic stage_re;
  logic writer_start;
  logic [SLOT_W-1:0] next_slot_index;
  logic write_pending;

  // Descriptor queue
  fm_dma_queue #(
      .CORES(CORES)
  ) u_queue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reg_valid     (i_reg_valid),
      .i_reg_req       (i_reg_req),
      .o_reg_ready     (o_reg_ready),
      .o_reg_rsp_valid (o_reg_rsp_valid),
      .o_reg_rsp       (o_reg_rsp),
      .o_desc          (desc),
      .o_issue_entry   (issue_entry),
      .o_issue_pending (issue_pending),
      .o_issue_error   (issue_error),
      .o_abort         (abort),
      .i_issue_advance (issue_advance),
      .i_issue_alloc   (issue_alloc),
      .i_retire        (retire),
      .i_retire_entry  (slot[retire_r].entry),
      .i_error_set     (error_set),
      .i_slots_busy    (slots_busy),
      .o_done_event    (o_done_event),
      .o_queue_nonempty(o_queue_nonempty),
      .o_busy          (o_busy)
  );

  // Burst issuer
  logic tcdm_slot_valid;
  logic [SLOT_W-1:0] tcdm_slot;
  logic tcdm_slot_pop;

  fm_dma_issuer #(
      .CLUSTERS  (CLUSTERS),
      .TCDM_BYTES(TCDM_BYTES),
      .L2_BYTES  (L2_BYTES)
  ) u_issuer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cluster_id     (i_cluster_id),
      .i_desc           (desc),
      .i_issue_entry    (issue_entry),
      .i_issue_pending  (issue_pending),
      .i_issue_error    (issue_error),
      .i_abort          (abort),
      .o_issue_advance  (issue_advance),
      .o_issue_failed   (issue_failed),
      .o_slots          (slot),
      .o_alloc          (issue_alloc),
      .o_alloc_slot     (alloc_slot),
      .o_slots_busy     (slots_busy),
      .i_retire         (retire),
      .i_row_released   (stage_re),
      .o_tcdm_slot_valid(tcdm_slot_valid),
      .o_tcdm_slot      (tcdm_slot),
      .i_tcdm_slot_pop  (tcdm_slot_pop),
      .i_next_slot      (next_slot_index),
      .i_write_pending  (write_pending),
      .i_writer_start   (writer_start),
      .i_read_done      (read_done_r),
      .i_read_error     (read_error_r),
      .o_requested      (requested),
      .o_ni_req_valid   (o_ni_req_valid),
      .o_ni_req         (o_ni_req),
      .i_ni_req_ready   (i_ni_req_ready)
  );

  // Staging buffer
  // Network beats arrive without backpressure and take the write port first.
  logic [SLOTS-1:0][3:0] beat_count_r;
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
  logic stage_we;
  logic [ROW_W-1:0] stage_waddr;
  logic [FLIT_W-1:0] stage_wdata;
  logic [ROW_W-1:0] stage_raddr;
  logic [FLIT_W-1:0] stage_rdata;

  assign row_ready = !ni_beat;
  assign stage_we = ni_beat || row_valid;
  assign stage_waddr = ni_beat ? slot[rsp_slot].base + ROW_W'(beat_count_r[rsp_slot]) : row_addr;
  assign stage_wdata = ni_beat ? i_ni_rsp.data : row_data;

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

  // Writer
  logic [SLOT_W-1:0] write_slot_r;
  logic dropped;
  logic write_row_valid;
  logic [FLIT_W-1:0] write_row_data;
  logic write_row_pop;
  logic tcdm_job_ready;

  fm_dma_writer u_writer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_slots          (slot),
      .i_alloc          (issue_alloc),
      .i_read_done      (read_done_r),
      .i_read_error     (read_error_r),
      .i_requested      (requested),
      .i_stage_we       (stage_we),
      .i_stage_waddr    (stage_waddr),
      .o_stage_re       (stage_re),
      .o_stage_raddr    (stage_raddr),
      .i_stage_rdata    (stage_rdata),
      .o_writer_start   (writer_start),
      .o_next_slot      (next_slot_index),
      .o_write_pending  (write_pending),
      .o_dropped        (dropped),
      .o_write_slot     (write_slot_r),
      .i_tcdm_job_ready (tcdm_job_ready),
      .o_write_row_valid(write_row_valid),
      .o_write_row_data (write_row_data),
      .i_write_row_pop  (write_row_pop),
      .o_ni_wdata_valid (o_ni_wdata_valid),
      .o_ni_wdata       (o_ni_wdata),
      .i_ni_wdata_ready (i_ni_wdata_ready)
  );

  // Shared-memory side
  logic tcdm_write_done;
  logic [SLOT_W-1:0] tcdm_write_done_slot;
  logic tcdm_write_done_err;
  dma_slot_t tcdm_read_slot;
  dma_slot_t next_slot;

  assign tcdm_read_slot = slot[tcdm_slot];
  assign next_slot = slot[next_slot_index];

  fm_dma_tcdm u_tcdm (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_read_job_valid (tcdm_slot_valid),
      .o_read_job_pop   (tcdm_slot_pop),
      .i_read_slot      (tcdm_slot),
      .i_read_word      (tcdm_read_slot.src[31:2]),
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
      .i_write_slot     (next_slot_index),
      .i_write_word     (next_slot.dst[31:2]),
      .i_write_rows     (next_slot.rows),
      .i_write_first    (next_slot.align),
      .i_write_last     (2'(7'(next_slot.align) + next_slot.words - 7'd1)),
      .i_drop           (read_error_r),
      .i_write_row_valid(write_row_valid),
      .i_write_row_data (write_row_data),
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

  // Burst bookkeeping
  logic [SLOTS-1:0] slot_used_r;
  logic [SLOTS-1:0] write_done_r;
  logic [SLOTS-1:0] read_done_set;
  logic [SLOTS-1:0] read_error_set;
  logic [SLOTS-1:0] write_done_set;
  logic [SLOTS-1:0] burst_error;

  assign retire = slot_used_r[retire_r] && write_done_r[retire_r];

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
    if (dropped) write_done_set[write_slot_r] = 1'b1;
    burst_error = burst_error | read_error_set;

    error_set   = '0;
    for (int index = 0; index < SLOTS; index++) begin
      if (burst_error[index]) error_set[slot[index].entry] = 1'b1;
    end
    if (issue_failed) error_set[issue_entry] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_used_r <= '0;
      retire_r <= '0;
      read_done_r <= '0;
      read_error_r <= '0;
      write_done_r <= '0;
    end else begin
      read_done_r  <= read_done_r | read_done_set;
      read_error_r <= read_error_r | read_error_set;
      write_done_r <= write_done_r | write_done_set;

      if (issue_alloc) begin
        slot_used_r[alloc_slot]  <= 1'b1;
        read_done_r[alloc_slot]  <= 1'b0;
        read_error_r[alloc_slot] <= 1'b0;
        write_done_r[alloc_slot] <= 1'b0;
      end
      if (retire) begin
        slot_used_r[retire_r] <= 1'b0;
        retire_r <= retire_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_count_r <= '0;
    end else begin
      if (ni_beat) beat_count_r[rsp_slot] <= beat_count_r[rsp_slot] + 1'b1;
      if (issue_alloc) beat_count_r[alloc_slot] <= '0;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{i_ni_rsp.tag[4], tcdm_read_slot, next_slot};

`ifndef SYNTHESIS
  property p_ni_rsp_expected;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_ni_rsp_valid |-> !i_ni_rsp.tag[4] && slot_used_r[rsp_slot] && !write_done_r[rsp_slot] &&
        (i_ni_rsp.we ? !slot[rsp_slot].dst_local : !slot[rsp_slot].src_local &&
         !read_done_r[rsp_slot] && DMA_BURST_ROWS_W'(beat_count_r[rsp_slot]) < slot[rsp_slot].rows);
  endproperty
  assert property (p_ni_rsp_expected);

  property p_write_done_used;
    @(posedge i_clk) disable iff (!i_rst_n) write_done_set != '0 |-> (write_done_set & ~slot_used_r) == '0;
  endproperty
  assert property (p_write_done_used);
`endif

endmodule
