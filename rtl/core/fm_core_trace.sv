// Commit and store trace for lockstep checking
//
// Write-back hands us one record per retired or trapped instruction. A local
// load retires before its data is back, so its record waits at the head of a
// small queue, with later records behind it, until the value arrives. Load
// values return in issue order, which is record order, so a plain FIFO pairs
// them with their records.
module fm_core_trace
  import fm_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Record from write-back
    input  logic        i_commit,
    input  logic        i_trap,
    input  logic        i_irq,
    input  logic [31:0] i_cause,
    input  logic [31:0] i_pc,
    input  logic [31:0] i_insn,
    input  logic        i_rd_we,
    input  logic [ 4:0] i_rd,
    input  logic [31:0] i_rd_value,
    input  logic        i_deferred,
    output logic        o_hold,

    // Non-blocking load return
    input logic        i_load_we,
    input logic [31:0] i_load_data,

    // Store request entering the request queue
    input logic        i_store,
    input logic [31:0] i_store_addr,
    input logic [ 3:0] i_store_be,
    input logic [31:0] i_store_data,

    output commit_trace_t o_trace_commit,
    output store_trace_t  o_trace_store,
    output logic          o_busy
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  // Values of loads that left write-back plus the two that may be issued
  // from memory and write-back before their records exist
  // (rounded up to a power of two, because the FIFO's count check is
  // constant at a depth of one less)
  localparam int VALUE_DEPTH = 1 << $clog2(DEPTH + 2);
  localparam int VALUE_COUNT_W = $clog2(VALUE_DEPTH + 1);

  typedef struct packed {
    logic        trap;
    logic        irq;
    logic [31:0] cause;
    logic [31:0] pc;
    logic [31:0] insn;
    logic        rd_we;
    logic [4:0]  rd;
    logic [31:0] rd_value;
    logic        deferred;
  } record_t;

  // Record queue
  record_t record_in;
  record_t record_head;
  logic record_ready;
  logic record_valid;
  logic record_pop;
  logic [COUNT_W-1:0] record_count;

  always_comb begin
    record_in.trap = i_trap;
    record_in.irq = i_irq;
    record_in.cause = i_cause;
    record_in.pc = i_pc;
    record_in.insn = i_insn;
    record_in.rd_we = i_rd_we;
    record_in.rd = i_rd;
    record_in.rd_value = i_rd_value;
    record_in.deferred = i_deferred;
  end

  fm_fifo #(
      .T    (record_t),
      .DEPTH(DEPTH)
  ) u_records (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_commit),
      .o_ready(record_ready),
      .i_data (record_in),
      .o_valid(record_valid),
      .i_ready(record_pop),
      .o_data (record_head),
      .o_count(record_count)
  );

  // Write-back keeps one slot for the instruction it already holds, so we
  // stop new ones from entering it one entry early.
  assign o_hold = (record_count >= COUNT_W'(DEPTH - 1));

  // Load values
  logic value_valid;
  logic value_ready;
  logic value_pop;
  logic value_push;
  logic bypass;
  logic [31:0] value_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [VALUE_COUNT_W-1:0] value_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A value that arrives for the waiting head goes straight through
  assign bypass = record_valid && record_head.deferred && !value_valid && i_load_we;
  assign value_push = i_load_we && !bypass;
  assign value_pop = record_pop && record_head.deferred && value_valid;
  assign record_pop = record_valid && (!record_head.deferred || value_valid || i_load_we);

  fm_fifo #(
      .T    (logic [31:0]),
      .DEPTH(VALUE_DEPTH)
  ) u_values (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(value_push),
      .o_ready(value_ready),
      .i_data (i_load_data),
      .o_valid(value_valid),
      .i_ready(value_pop),
      .o_data (value_head),
      .o_count(value_count)
  );

  // Outputs
  typedef struct packed {
    logic        trap;
    logic        irq;
    logic [31:0] cause;
    logic [31:0] pc;
    logic [31:0] insn;
    logic        rd_we;
    logic [4:0]  rd;
    logic [31:0] rd_value;
  } commit_payload_t;

  typedef struct packed {
    logic [31:0] addr;
    logic [3:0]  be;
    logic [31:0] data;
  } store_payload_t;

  logic commit_valid_r;
  logic store_valid_r;
  commit_payload_t commit_r;
  store_payload_t store_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_valid_r <= 1'b0;
      store_valid_r  <= 1'b0;
    end else begin
      commit_valid_r <= record_pop;
      store_valid_r  <= i_store;
    end
  end

  always_ff @(posedge i_clk) begin
    if (record_pop) begin
      commit_r.trap <= record_head.trap;
      commit_r.irq <= record_head.irq;
      commit_r.cause <= record_head.cause;
      commit_r.pc <= record_head.pc;
      commit_r.insn <= record_head.insn;
      commit_r.rd_we <= record_head.rd_we;
      commit_r.rd <= record_head.rd;
      if (!record_head.deferred) commit_r.rd_value <= record_head.rd_value;
      else if (value_valid) commit_r.rd_value <= value_head;
      else commit_r.rd_value <= i_load_data;
    end
    if (i_store) begin
      store_r.addr <= i_store_addr;
      store_r.be   <= i_store_be;
      store_r.data <= i_store_data;
    end
  end

  assign o_trace_commit = {commit_valid_r, commit_r};
  assign o_trace_store = {store_valid_r, store_r};

  // A gated clock must not freeze a valid record on the outputs
  assign o_busy = record_valid || commit_valid_r || store_valid_r;

`ifndef SYNTHESIS
  property p_record_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_commit |-> record_ready;
  endproperty
  assert property (p_record_room);

  property p_value_room;
    @(posedge i_clk) disable iff (!i_rst_n) value_push |-> value_ready;
  endproperty
  assert property (p_value_room);

  property p_deferred_writes;
    @(posedge i_clk) disable iff (!i_rst_n) i_commit && i_deferred |-> i_rd_we && !i_trap;
  endproperty
  assert property (p_deferred_writes);
`endif

endmodule
