// Class of every cycle of one core, and its reads of mcycle, for the harness
module fm_dv_core_monitor (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [31:0] i_hart_id,
    input logic        i_issue,
    input logic        i_backend_advance,
    input logic        i_fetch_valid,
    input logic        i_operand_wait,
    input logic        i_vector_stall,
    input logic        i_vector_result_wait,
    input logic        i_memory_stall,
    input logic        i_writeback_wait,
    input logic        i_mcycle_read
);

  import "DPI-C" function void fm_dv_core_cycle(
    input int unsigned hart,
    input int unsigned state,
    input bit mark
  );

  // Classes, as the harness names them
  localparam int unsigned CORE_ISSUE = 0;
  localparam int unsigned CORE_FETCH = 1;
  localparam int unsigned CORE_OPERAND = 2;
  localparam int unsigned CORE_QUEUE_FULL = 3;
  localparam int unsigned CORE_VECTOR_RESULT = 4;
  localparam int unsigned CORE_MEMORY = 5;
  localparam int unsigned CORE_WRITEBACK = 6;
  localparam int unsigned CORE_OTHER = 7;

  int unsigned state;

  // The back end holds the whole pipeline, so its cause comes first
  always_comb begin
    if (i_issue) state = CORE_ISSUE;
    else if (!i_backend_advance && i_vector_stall && i_vector_result_wait) state = CORE_VECTOR_RESULT;
    else if (!i_backend_advance && i_vector_stall) state = CORE_QUEUE_FULL;
    else if (!i_backend_advance && i_memory_stall) state = CORE_MEMORY;
    else if (!i_backend_advance && i_writeback_wait) state = CORE_WRITEBACK;
    else if (!i_backend_advance) state = CORE_OTHER;
    else if (!i_fetch_valid) state = CORE_FETCH;
    else if (i_operand_wait) state = CORE_OPERAND;
    else state = CORE_OTHER;
  end

  always @(posedge i_clk) begin
    if (i_rst_n) fm_dv_core_cycle(i_hart_id, state, i_mcycle_read);
  end

endmodule
