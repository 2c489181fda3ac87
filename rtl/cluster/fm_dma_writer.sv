// DMA staging reads and network writer
//
// Staging rows are read in slot order, row by row, as soon as each has
// landed, into a short queue that feeds both destinations. Rows of a local
// burst go to the shared-memory mover, which this module only hands the job.
// A remote burst waits until all its rows are staged and its write request is
// taken, then sends its beats, realigned across two rows when the source and
// destination offsets differ.
module fm_dma_writer
  import fm_pkg::*;
  import fm_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input dma_slot_t [DMA_SLOTS-1:0] i_slots,
    input logic                      i_alloc,
    input logic      [DMA_SLOTS-1:0] i_read_done,
    input logic      [DMA_SLOTS-1:0] i_read_error,
    input logic      [DMA_SLOTS-1:0] i_requested,

    // Staging buffer
    input  logic                 i_stage_we,
    input  logic [DMA_ROW_W-1:0] i_stage_waddr,
    output logic                 o_stage_re,
    output logic [DMA_ROW_W-1:0] o_stage_raddr,
    input  logic [   FLIT_W-1:0] i_stage_rdata,

    // Burst order
    output logic                  o_writer_start,
    output logic [DMA_SLOT_W-1:0] o_next_slot,
    output logic                  o_write_pending,
    output logic                  o_dropped,
    output logic [DMA_SLOT_W-1:0] o_write_slot,

    // Shared-memory mover
    input  logic              i_tcdm_job_ready,
    output logic              o_write_row_valid,
    output logic [FLIT_W-1:0] o_write_row_data,
    input  logic              i_write_row_pop,

    output logic              o_ni_wdata_valid,
    output logic [FLIT_W-1:0] o_ni_wdata,
    input  logic              i_ni_wdata_ready
);

  localparam int SLOT_W = DMA_SLOT_W;
  localparam int ROWS = DMA_ROWS;
  localparam int ROWS_W = DMA_BURST_ROWS_W;

  typedef enum logic {
    WRITER_IDLE,
    WRITER_DATA
  } writer_e;

  typedef struct packed {
    logic [FLIT_W-1:0] data;
    logic              local_dst;
  } out_row_t;

  // Rows that have landed
  logic [ROWS-1:0] filled_r;
  logic stage_re;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
    end else begin
      if (i_stage_we) filled_r[i_stage_waddr] <= 1'b1;
      if (stage_re) filled_r[o_stage_raddr] <= 1'b0;
    end
  end

  // Staging reads
  // The RAM read takes a cycle, so a credit of two rows would allow only
  // every other cycle
  localparam int OUT_CREDIT = 3;

  logic [SLOT_W-1:0] stage_slot_r;
  logic [ROWS_W-1:0] stage_row_r;
  logic [SLOT_W:0] stage_pending_r;
  dma_slot_t stage_slot;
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

  assign stage_slot = i_slots[stage_slot_r];
  assign stage_last_row = stage_row_r == stage_slot.rows - 1'b1;
  assign row_present = filled_r[stage_slot.base+DMA_ROW_W'(stage_row_r)] ||
      i_read_done[stage_slot_r];
  assign stage_re = stage_pending_r != '0 && row_present &&
      (32'(out_count) + 32'(read_inflight_r) < OUT_CREDIT);
  assign o_stage_re = stage_re;
  assign o_stage_raddr = stage_slot.base + DMA_ROW_W'(stage_row_r);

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
      stage_pending_r <= stage_pending_r + (SLOT_W + 1)'(i_alloc) -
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
      .i_data ('{data: i_stage_rdata, local_dst: read_local_r}),
      .o_valid(out_valid),
      .i_ready(out_pop),
      .o_data (out_row),
      .o_count(out_count)
  );

  assign out_local  = out_valid && out_row.local_dst;
  assign out_remote = out_valid && !out_row.local_dst;

  // Burst order
  // A local burst only hands its job to the shared-memory mover.
  writer_e writer_r;
  dma_slot_t write_slot;
  dma_slot_t next_slot;
  logic [SLOT_W-1:0] next_slot_r;
  logic [SLOT_W-1:0] write_slot_r;
  logic [SLOT_W:0] write_pending_r;
  logic writer_start;
  logic writer_finish;
  logic start_ok;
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

  assign write_slot = i_slots[write_slot_r];
  assign next_slot = i_slots[next_slot_r];
  assign start_ok = next_slot.dst_local ? i_tcdm_job_ready :
      (i_read_done[next_slot_r] && (i_read_error[next_slot_r] || i_requested[next_slot_r]));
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
      beats_sent_r != write_slot.beats && i_requested[write_slot_r];

  always_comb begin
    o_ni_wdata_valid = 1'b0;
    o_ni_wdata = window[FLIT_W-1:0];
    o_write_row_valid = out_local;
    out_pop = out_local && i_write_row_pop;
    // Rows of an earlier local burst can still sit ahead of a remote burst
    if (writer_r == WRITER_DATA && write_remote_r) begin
      if (write_drop_r) begin
        out_pop = out_pop || (out_remote && rows_taken_r != write_slot.rows);
      end else if (write_pass_r) begin
        o_ni_wdata_valid = out_remote && beats_sent_r != write_slot.beats &&
            i_requested[write_slot_r];
        o_ni_wdata = out_row.data;
        out_pop = out_pop || (o_ni_wdata_valid && i_ni_wdata_ready);
      end else begin
        o_ni_wdata_valid = window_emit;
        out_pop = out_pop || (window_shift && shifted_r < (ROWS_W + 1)'(write_slot.rows));
      end
    end
  end

  assign o_write_row_data = out_row.data;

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
      write_pending_r <= '0;
    end else begin
      if (writer_start) begin
        writer_r <= next_slot.dst_local ? WRITER_IDLE : WRITER_DATA;
        write_slot_r <= next_slot_r;
        next_slot_r <= next_slot_r + 1'b1;
      end else if (writer_finish) begin
        writer_r <= WRITER_IDLE;
      end
      write_pending_r <= write_pending_r + (SLOT_W + 1)'(i_alloc) - (SLOT_W + 1)'(writer_start);
    end
  end

  always_ff @(posedge i_clk) begin
    if (writer_start) begin
      write_remote_r <= !next_slot.dst_local;
      write_drop_r <= i_read_error[next_slot_r];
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

  assign o_writer_start = writer_start;
  assign o_next_slot = next_slot_r;
  assign o_write_pending = write_pending_r != '0;
  assign o_dropped = writer_finish && write_remote_r && write_drop_r;
  assign o_write_slot = write_slot_r;

  logic unused_fields;
  assign unused_fields = ^{window[2*FLIT_W-1:FLIT_W], stage_slot, write_slot, next_slot};

`ifndef SYNTHESIS
  property p_staging_write_free;
    @(posedge i_clk) disable iff (!i_rst_n) i_stage_we |-> !filled_r[i_stage_waddr];
  endproperty
  assert property (p_staging_write_free);

  property p_out_fifo_room;
    @(posedge i_clk) disable iff (!i_rst_n) read_inflight_r |-> out_ready;
  endproperty
  assert property (p_out_fifo_room);

  property p_wdata_order;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_ni_wdata_valid |-> writer_r == WRITER_DATA && i_requested[write_slot_r];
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
