// Vector load-store unit
//
// We work one memory instruction at a time. The generator cuts it into
// batches, the port queues send one request per lane and batch, and the
// commit rows put responses back in order before they reach the register
// file. Unit-stride accesses that cannot fault move whole words and realign
// bytes across lanes, and every other access moves one element per lane.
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
    input  ni_word_rsp_t i_ni_rsp,

    output store_trace_t [LANES-1:0] o_trace_vstore
);

  localparam int VLEN = LANES * LANE_VREG_BITS;
  localparam int LANE_W = $clog2(LANES);
  localparam int GROUP_BYTES = 4 * LANES;
  localparam int GROUP_BYTES_W = $clog2(GROUP_BYTES);
  localparam int BATCH_W = LSU_BATCH_W;
  localparam int INDEX_W = LSU_INDEX_W;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_INIT,
    ST_MASK,
    ST_RUN,
    ST_FLUSH,
    ST_DRAIN,
    ST_DONE
  } state_e;

  // Instruction context
  state_e state_r;
  uop_t current_r;
  logic [VLEN-1:0] mask_r;
  logic stop_r;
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

  // A serialized indexed load that overwrites its own indices takes one row
  // at a time, so no element past a failing one is ever written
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
              overlap) ? 3'd1 : 3'(LSU_ROWS);
  end

  logic start;
  logic mask_phase;
  logic run;

  assign start = (state_r == ST_INIT);
  assign mask_phase = (state_r == ST_MASK);
  assign run = (state_r == ST_RUN) && !stop_r;

  // Generator
  logic abort;
  logic generate_idle;
  logic batch_valid;
  logic [LSU_ROW_W-1:0] batch_row;
  logic [LANES-1:0] batch_push;
  lsu_entry_t [LANES-1:0] batch_entry;
  logic [LANES-1:0][3:0] batch_bytes;
  logic can_push;
  logic gen_fault;
  logic [3:0] gen_fault_cause;
  logic [VSTART_W-1:0] gen_fault_index;
  logic [31:0] gen_fault_tval;

  fm_vlsu_gen #(
      .LANES     (LANES),
      .CLUSTERS  (CLUSTERS),
      .TCDM_BYTES(TCDM_BYTES),
      .L2_BYTES  (L2_BYTES)
  ) u_gen (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cluster_id (i_cluster_id),
      .i_uop        (current_r),
      .i_mask       (mask_r),
      .i_size_log   (size_log),
      .i_index_log  (index_log),
      .i_evl        (evl),
      .i_word_mode  (word_mode),
      .i_offset     (offset),
      .i_batch_first(batch_first),
      .i_batch_end  (batch_end),
      .i_group_end  (group_end),
      .i_start      (start),
      .i_mask_phase (mask_phase),
      .i_run        (run),
      .i_abort      (abort),
      .o_idle       (generate_idle),
      .o_query      (o_query),
      .i_hazard     (i_hazard),
      .o_read_update(o_read_update),
      .o_raddr_data (o_raddr_data),
      .i_data       (i_data),
      .o_raddr_index(o_raddr_index),
      .i_index      (i_index),
      .i_pmp_cfg    (i_pmp_cfg),
      .i_pmp_addr   (i_pmp_addr),
      .i_priv_user  (i_priv_user),
      .o_batch_valid(batch_valid),
      .o_row        (batch_row),
      .o_push       (batch_push),
      .o_entry      (batch_entry),
      .o_bytes      (batch_bytes),
      .i_can_push   (can_push),
      .o_fault      (gen_fault),
      .o_fault_cause(gen_fault_cause),
      .o_fault_index(gen_fault_index),
      .o_fault_tval (gen_fault_tval)
  );

  // A batch enters the queues whole, with a row to land in
  logic [LANES-1:0] queue_ready;
  logic row_free;
  logic [LANES-1:0] push;

  always_comb begin
    can_push = row_free;
    for (int lane = 0; lane < LANES; lane++) begin
      if (batch_push[lane] && !queue_ready[lane]) can_push = 1'b0;
    end
    push = batch_push & {LANES{batch_valid && can_push}};
  end

  // Port queues
  logic error_pending;
  logic [LANES-1:0] rsp_valid;
  logic [LANES-1:0][LSU_ROW_W-1:0] rsp_row;
  logic drained;

  fm_vlsu_port #(
      .LANES(LANES)
  ) u_port (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_core_id       (i_core_id),
      .i_store         (current_r.store),
      .i_serial        (current_r.serial),
      .i_ordered       (current_r.mem_kind == MEM_ORDERED),
      .i_push          (push),
      .i_entry         (batch_entry),
      .o_queue_ready   (queue_ready),
      .i_abort         (abort),
      .i_error_pending (error_pending),
      .o_tcdm_req_valid(o_tcdm_req_valid),
      .o_tcdm_req      (o_tcdm_req),
      .i_tcdm_req_ready(i_tcdm_req_ready),
      .i_tcdm_rsp_valid(i_tcdm_rsp_valid),
      .o_ni_req_valid  (o_ni_req_valid),
      .o_ni_req        (o_ni_req),
      .i_ni_req_ready  (i_ni_req_ready),
      .i_ni_rsp_valid  (i_ni_rsp_valid),
      .o_rsp_valid     (rsp_valid),
      .o_rsp_row       (rsp_row),
      .o_drained       (drained),
      .o_trace_vstore  (o_trace_vstore)
  );

  // Response rows and register-file writes
  logic commit;
  logic rows_empty;
  logic [VSTART_W-1:0] error_index;
  logic [31:0] error_tval;

  fm_vlsu_commit #(
      .LANES(LANES)
  ) u_commit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_id            (current_r.id),
      .i_vd            (current_r.vd),
      .i_group_first   (current_r.group_first),
      .i_store         (current_r.store),
      .i_serial        (current_r.serial),
      .i_size_log      (size_log),
      .i_word_mode     (word_mode),
      .i_offset        (offset),
      .i_batch_first   (batch_first),
      .i_batch_end     (batch_end),
      .i_window        (window),
      .i_start         (start),
      .i_run           (run),
      .i_flush         (state_r == ST_FLUSH),
      .i_allocate      (batch_valid && can_push),
      .i_row           (batch_row),
      .i_push          (batch_push),
      .i_entry         (batch_entry),
      .i_bytes         (batch_bytes),
      .o_row_free      (row_free),
      .o_empty         (rows_empty),
      .i_tcdm_rsp_valid(rsp_valid),
      .i_tcdm_rsp_row  (rsp_row),
      .i_tcdm_rsp      (i_tcdm_rsp),
      .i_ni_rsp_valid  (i_ni_rsp_valid),
      .i_ni_rsp        (i_ni_rsp),
      .o_commit        (commit),
      .o_abort         (abort),
      .o_error_pending (error_pending),
      .o_error_index   (error_index),
      .o_error_tval    (error_tval),
      .o_write         (o_write),
      .o_write_update  (o_write_update)
  );

  // Fault record
  logic fault_r;
  logic [3:0] cause_r;
  logic [VSTART_W-1:0] fault_index_r;
  logic [31:0] tval_r;

  // Control
  logic flush_needed;
  logic finished;

  assign flush_needed = load && word_mode && (offset != '0) && (batch_end == group_end) &&
      (batch_end != batch_first);
  assign finished = generate_idle && rows_empty && !commit;
  assign fifo_pop = (state_r == ST_IDLE || state_r == ST_DONE) && fifo_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      stop_r  <= 1'b0;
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

      if (start) begin
        stop_r  <= 1'b0;
        fault_r <= 1'b0;
      end
      if (gen_fault && !abort) fault_r <= 1'b1;
      if (abort) begin
        stop_r  <= 1'b1;
        fault_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop) current_r <= fifo_uop;
    if (mask_phase && !i_hazard) begin
      for (int word = 0; word < VLEN / 32; word++) begin
        mask_r[32*word+:32] <= i_v0[word%LANES][word/LANES];
      end
    end

    if (gen_fault && !abort) begin
      cause_r <= gen_fault_cause;
      fault_index_r <= gen_fault_index;
      tval_r <= gen_fault_tval;
    end
    if (abort) begin
      cause_r <= current_r.store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
      fault_index_r <= error_index;
      tval_r <= error_tval;
    end
  end

  // Completion
  always_comb begin
    o_mask_read.valid = mask_phase && !i_hazard;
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
                           current_r.group_end, current_r.scalar_result, unused_count};

`ifndef SYNTHESIS
  property p_uop_handshake;
    @(posedge i_clk) disable iff (!i_rst_n) i_uop_valid |-> o_uop_ready;
  endproperty
  assert property (p_uop_handshake);

  property p_done_drained;
    @(posedge i_clk) disable iff (!i_rst_n) o_done.valid |-> drained;
  endproperty
  assert property (p_done_drained);
`endif

endmodule
