// Decode-stage operand selection and interlocks
//
// A producer in execute must have its result by the end of execute, and one
// in memory by the end of memory, so that execute can take it from the
// memory or write-back register. Loads, CSR reads and vector scalar results
// are only available from the register-file write ports, which we bypass
// into decode, and anything else stalls the instruction in decode.
module fm_core_hazard
  import fm_pkg::*;
  import fm_core_pkg::*;
(
    // Instruction in decode and older ones, of which only register numbers,
    // uses and opcodes are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t i_id_ctrl,
    input logic  i_id_vector,
    input logic  i_ex_valid,
    input ctrl_t i_ex_ctrl,
    input logic  i_mem_valid,
    input ctrl_t i_mem_ctrl,
    input logic  i_wb_valid,
    input ctrl_t i_wb_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Register file and its write ports
    input logic [31:0] i_rf_rdata1,
    input logic [31:0] i_rf_rdata2,
    input logic        i_rf_we_a,
    input logic [ 4:0] i_rf_waddr_a,
    input logic [31:0] i_rf_wdata_a,
    input logic        i_load_we,
    input logic [ 4:0] i_load_rd,
    input logic [31:0] i_load_data,
    input logic [31:0] i_load_pending,

    output logic        o_stall,
    output fwd_e        o_rs1_fwd,
    output fwd_e        o_rs2_fwd,
    output logic [31:0] o_rs1_value,
    output logic [31:0] o_rs2_value
);

  function automatic logic ready_after_execute(op_e op);
    return op inside {OP_ALU, OP_JAL, OP_JALR, OP_DIV, OP_VSET};
  endfunction

  function automatic logic ready_after_memory(op_e op);
    return ready_after_execute(op) || op == OP_MUL;
  endfunction

  function automatic logic is_load(op_e op);
    return op == OP_LOAD || op == OP_AMO;
  endfunction

  logic ex_writes;
  logic mem_writes;
  logic wb_writes;

  assign ex_writes  = i_ex_valid && i_ex_ctrl.rd_we;
  assign mem_writes = i_mem_valid && i_mem_ctrl.rd_we;
  assign wb_writes  = i_wb_valid && i_wb_ctrl.rd_we;

  always_comb begin
    logic [1:0][4:0] sources;
    logic [1:0] used;
    logic [1:0][31:0] files;
    fwd_e [1:0] forward;
    logic [1:0][31:0] values;
    logic stall;

    sources = {i_id_ctrl.rs2, i_id_ctrl.rs1};
    used = {i_id_ctrl.rs2_used, i_id_ctrl.rs1_used};
    files = {i_rf_rdata2, i_rf_rdata1};
    stall = 1'b0;
    for (int index = 0; index < 2; index++) begin
      forward[index] = FWD_NONE;
      values[index]  = files[index];
      if (used[index] && sources[index] != 5'd0) begin
        if (ex_writes && i_ex_ctrl.rd == sources[index]) begin
          if (ready_after_execute(i_ex_ctrl.op)) forward[index] = FWD_MEM;
          else stall = 1'b1;
        end else if (mem_writes && i_mem_ctrl.rd == sources[index]) begin
          if (ready_after_memory(i_mem_ctrl.op)) forward[index] = FWD_WB;
          else stall = 1'b1;
        end else if (wb_writes && i_wb_ctrl.rd == sources[index]) begin
          if (i_rf_we_a && i_rf_waddr_a == sources[index]) values[index] = i_rf_wdata_a;
          else stall = 1'b1;
        end else if (i_load_pending[sources[index]]) begin
          if (i_load_we && i_load_rd == sources[index]) values[index] = i_load_data;
          else stall = 1'b1;
        end
      end
    end

    // A younger write must not land before an older load's data
    if (i_id_ctrl.rd_we) begin
      if (i_load_pending[i_id_ctrl.rd]) stall = 1'b1;
      if (ex_writes && is_load(i_ex_ctrl.op) && i_ex_ctrl.rd == i_id_ctrl.rd) stall = 1'b1;
      if (mem_writes && is_load(i_mem_ctrl.op) && i_mem_ctrl.rd == i_id_ctrl.rd) stall = 1'b1;
      if (wb_writes && is_load(i_wb_ctrl.op) && i_wb_ctrl.rd == i_id_ctrl.rd) stall = 1'b1;
    end

    // Vector legality needs the vtype of an older vset once it has left execute
    if (i_id_vector && i_ex_valid && i_ex_ctrl.op == OP_VSET) stall = 1'b1;

    o_stall = stall;
    o_rs1_fwd = forward[0];
    o_rs2_fwd = forward[1];
    o_rs1_value = values[0];
    o_rs2_value = values[1];
  end

endmodule
