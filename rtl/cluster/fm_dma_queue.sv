// DMA registers and descriptor queue
//
// Each core stages a descriptor in its own registers and pushes it into an
// eight-entry queue with a read of the push register. The issuer takes entries
// in push order, and an entry completes at the head once it is fully issued
// and none of its bursts is left in flight. Abort marks every queued entry,
// stops further issue and refuses pushes until the queue has drained.
module fm_dma_queue
  import fm_pkg::*;
  import fm_dma_pkg::*;
#(
    parameter int CORES = LARGE_CORES
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_reg_valid,
    input  periph_req_t i_reg_req,
    output logic        o_reg_ready,
    output logic        o_reg_rsp_valid,
    output dmem_rsp_t   o_reg_rsp,

    // Issuer side
    output dma_desc_t                   o_desc,
    output logic      [DMA_QUEUE_W-1:0] o_issue_entry,
    output logic                        o_issue_pending,
    output logic                        o_issue_error,
    output logic                        o_abort,
    input  logic                        i_issue_advance,
    input  logic                        i_issue_alloc,

    // Burst retirement and errors, by queue entry
    input logic                       i_retire,
    input logic [    DMA_QUEUE_W-1:0] i_retire_entry,
    input logic [DMA_QUEUE_DEPTH-1:0] i_error_set,

    input  logic i_slots_busy,
    output logic o_done_event,
    output logic o_queue_nonempty,
    output logic o_busy
);

  localparam int QUEUE = DMA_QUEUE_DEPTH;
  localparam int QUEUE_W = DMA_QUEUE_W;
  localparam int SLOT_W = DMA_SLOT_W;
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

  // Register access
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
  dma_desc_t staged;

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

  // Queue entries and their state
  dma_desc_t [QUEUE-1:0] queue_r;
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
  logic [QUEUE-1:0] error_set;
  logic [QUEUE-1:0] queued;

  assign error_set = i_error_set;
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

  assign o_desc = queue_r[issue_r];
  assign o_issue_entry = issue_r;
  assign o_issue_pending = issue_pending_r != '0;
  assign o_issue_error = error_r[issue_r];
  assign o_abort = abort;

  always_ff @(posedge i_clk) begin
    if (push) queue_r[tail_r] <= staged;
  end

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
            (SLOT_W + 1)'(i_issue_alloc && issue_r == QUEUE_W'(entry)) -
            (SLOT_W + 1)'(i_retire && i_retire_entry == QUEUE_W'(entry));
      end

      if (push) begin
        issue_done_r[tail_r] <= 1'b0;
        error_r[tail_r] <= 1'b0;
        aborted_r[tail_r] <= 1'b0;
        desc_status_r[tail_r] <= STATUS_PENDING;
        tail_r <= tail_r + 1'b1;
      end

      if (i_issue_advance) begin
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
        issue_pending_r <= issue_pending_r + (QUEUE_W + 1)'(push) - (QUEUE_W + 1)'(i_issue_advance);

      if (complete) begin
        desc_status_r[head_r] <= aborted_r[head_r] ? STATUS_ABORTED :
            (error_r[head_r] || error_set[head_r]) ? STATUS_ERROR : STATUS_DONE;
        head_r <= head_r + 1'b1;
      end
      count_r <= count_r + (QUEUE_W + 1)'(push) - (QUEUE_W + 1)'(complete);
    end
  end

  // Register responses and events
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
        if (is_status) rsp_r.rdata <= {23'd0, o_queue_nonempty, 4'd0, 4'(count_r)};
        if (is_desc_status) rsp_r.rdata <= 32'(desc_status_r[reg_word[2:0]]);
      end
    end
  end

  assign o_reg_rsp_valid = rsp_valid_r;
  assign o_reg_rsp = rsp_r;
  assign o_done_event = done_event_r;
  assign o_queue_nonempty = count_r != '0;
  assign o_busy = (count_r != '0) || i_slots_busy || rsp_valid_r;

  logic unused_inputs;
  assign unused_inputs = ^{i_reg_req.be, i_reg_req.addr[15:12], i_reg_req.addr[1:0]};

`ifndef SYNTHESIS
  property p_queue_count;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= (QUEUE_W + 1)'(QUEUE);
  endproperty
  assert property (p_queue_count);

  property p_issue_inside_queue;
    @(posedge i_clk) disable iff (!i_rst_n) issue_pending_r <= count_r;
  endproperty
  assert property (p_issue_inside_queue);

  property p_push_refused_full;
    @(posedge i_clk) disable iff (!i_rst_n) count_r == (QUEUE_W + 1)'(QUEUE) |-> !push;
  endproperty
  assert property (p_push_refused_full);
`endif

endmodule
