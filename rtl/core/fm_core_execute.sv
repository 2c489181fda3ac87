// Execute stage: ALU, branches, multiply and divide, vset and vector ranges
//
// Operands come from the decode registers or are forwarded from the memory
// and write-back registers. For unit-stride and strided vector accesses we
// form the byte range here. The strided offset (vl - 1) * stride goes
// through the multiplier and is registered before the range is formed.
module fm_core_execute
  import fm_pkg::*;
  import fm_core_pkg::*;
#(
    parameter int LANES = LARGE_LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_ex_valid,
    // Execute reads only some fields of the decode record
    /* verilator lint_off UNUSEDSIGNAL */
    input ex_t         i_ex,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [31:0] i_mem_result,
    input logic [31:0] i_wb_result,
    input logic        i_advance,
    input logic        i_flush,

    // Results for the memory stage
    output logic           o_done,
    output logic    [31:0] o_result,
    output logic    [31:0] o_operand,
    output vtype_t         o_vtype,
    output vrange_t        o_range,
    output logic           o_range_ok,

    // Redirect and prediction update
    output logic        o_redirect,
    output logic [31:0] o_redirect_pc,
    output logic        o_bht_update,
    output logic        o_bht_taken,

    output logic o_mul_busy,
    output logic o_div_busy
);

  localparam int VLMAX_BASE = LANES * LANE_VREG_BITS / 8;
  localparam int OFFSET_W = 42;

  // Operands
  logic [31:0] ex_rs1;
  logic [31:0] ex_rs2;
  logic [31:0] alu_a;
  logic [31:0] alu_b;
  logic [31:0] alu_result;
  logic branch_taken;

  always_comb begin
    unique case (i_ex.rs1_fwd)
      FWD_MEM: ex_rs1 = i_mem_result;
      FWD_WB:  ex_rs1 = i_wb_result;
      default: ex_rs1 = i_ex.rs1_value;
    endcase
    unique case (i_ex.rs2_fwd)
      FWD_MEM: ex_rs2 = i_mem_result;
      FWD_WB:  ex_rs2 = i_wb_result;
      default: ex_rs2 = i_ex.rs2_value;
    endcase
  end

  assign alu_a = i_ex.ctrl.a_pc ? i_ex.pc : i_ex.ctrl.a_zero ? '0 : ex_rs1;
  assign alu_b = i_ex.ctrl.b_imm ? i_ex.ctrl.imm : ex_rs2;

  fm_core_alu u_alu (
      .i_op           (i_ex.ctrl.alu_op),
      .i_a            (alu_a),
      .i_b            (alu_b),
      .o_result       (alu_result),
      .i_branch_funct3(i_ex.ctrl.funct3),
      .i_rs1          (ex_rs1),
      .i_rs2          (ex_rs2),
      .o_branch_taken (branch_taken)
  );

  // Multiply, divide and the strided range product
  logic ex_active;
  logic ex_strided;
  logic mul_valid;
  logic mul_ready;
  logic [63:0] mul_sum;
  logic [33:0] mul_product;
  logic div_ready;
  logic [31:0] div_result;

  assign ex_active = i_ex_valid && i_ex.bubble == BUBBLE_NONE && !i_ex.ctrl.exc;
  assign ex_strided = ex_active && i_ex.ctrl.op == OP_VECTOR && i_ex.vinfo.mem == VMEM_STRIDED &&
                      !i_ex.vl_zero;
  assign mul_valid = ex_active && (i_ex.ctrl.op == OP_MUL) || ex_strided;

  fm_core_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (mul_valid),
      .i_advance(i_advance),
      .i_kill   (i_flush),
      .i_funct  (i_ex.ctrl.funct3[1:0]),
      .i_stride (ex_strided),
      .i_a      (ex_strided ? ex_rs2 : ex_rs1),
      .i_b      (ex_strided ? 32'(i_ex.vl - VL_W'(1)) : ex_rs2),
      .o_ready  (mul_ready),
      .o_sum    (mul_sum),
      .o_product(mul_product),
      .o_busy   (o_mul_busy)
  );

  fm_core_div u_div (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (ex_active && i_ex.ctrl.op == OP_DIV),
      .i_advance(i_advance),
      .i_kill   (i_flush),
      .i_funct  (i_ex.ctrl.funct3[1:0]),
      .i_a      (ex_rs1),
      .i_b      (ex_rs2),
      .o_ready  (div_ready),
      .o_result (div_result),
      .o_busy   (o_div_busy)
  );

  // The strided offset is registered once the product is in, and the range
  // is formed in the following cycle.
  logic offset_valid_r;
  logic signed [OFFSET_W-1:0] offset_r;
  logic signed [OFFSET_W-1:0] range_low;
  logic signed [OFFSET_W-1:0] range_high;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_advance) begin
      offset_valid_r <= 1'b0;
    end else if (ex_strided && mul_ready && !offset_valid_r) begin
      offset_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_strided && mul_ready && !offset_valid_r) begin
      offset_r <= OFFSET_W'($signed(mul_sum)) + (OFFSET_W'($signed(mul_product)) <<< 16);
    end
  end

  assign range_low  = $signed({10'b0, ex_rs1}) + ((offset_r < 0) ? offset_r : OFFSET_W'(0));
  assign range_high = $signed({10'b0, ex_rs1}) + ((offset_r < 0) ? OFFSET_W'(0) : offset_r);

  // Range of a vector memory access
  logic [32:0] unit_last;
  logic base_aligned;
  logic stride_aligned;

  assign unit_last = {1'b0, ex_rs1} + {22'b0, i_ex.length_m1};

  always_comb begin
    unique case (i_ex.vinfo.eew_log)
      2'd0: begin
        base_aligned   = 1'b1;
        stride_aligned = 1'b1;
      end
      2'd1: begin
        base_aligned   = !ex_rs1[0];
        stride_aligned = !ex_rs2[0];
      end
      default: begin
        base_aligned   = (ex_rs1[1:0] == 2'b00);
        stride_aligned = (ex_rs2[1:0] == 2'b00);
      end
    endcase
  end

  always_comb begin
    o_range = '0;
    o_range.first = ex_rs1;
    o_range_ok = 1'b0;
    unique case (i_ex.vinfo.mem)
      VMEM_UNIT: begin
        o_range.empty = i_ex.vl_zero;
        o_range.last = unit_last[31:0];
        o_range_ok = base_aligned && !unit_last[32];
      end
      VMEM_STRIDED: begin
        o_range.empty = i_ex.vl_zero;
        o_range.first = range_low[31:0];
        o_range.last = range_high[31:0] | 32'((1 << i_ex.vinfo.eew_log) - 1);
        o_range_ok = base_aligned && stride_aligned && (range_low[OFFSET_W-1:32] == '0) &&
                      (range_high[OFFSET_W-1:32] == '0);
      end
      default: o_range.all = 1'b1;
    endcase
  end

  // vsetvl, vsetvli and vsetivli
  logic [31:0] vset_request;
  logic [31:0] vset_avl;
  logic vset_legal;
  logic [VL_W-1:0] vset_vlmax;
  logic [VL_W-1:0] vset_vl;

  always_comb begin
    if (i_ex.insn[31:30] == 2'b11) begin
      vset_request = {22'b0, i_ex.insn[29:20]};
      vset_avl = {27'b0, i_ex.insn[19:15]};
    end else begin
      vset_request = i_ex.insn[31] ? ex_rs2 : {21'b0, i_ex.insn[30:20]};
      if (i_ex.ctrl.rs1 != 5'd0) vset_avl = ex_rs1;
      else if (i_ex.ctrl.rd != 5'd0) vset_avl = '1;
      else vset_avl = 32'(i_ex.vl);
    end
  end

  assign vset_legal = (vset_request[31:8] == '0) && (vset_request[5:3] <= 3'd2) && !vset_request[2];
  assign vset_vlmax = VL_W'((VLMAX_BASE << vset_request[1:0]) >> vset_request[4:3]);
  assign vset_vl = !vset_legal ? '0 : (vset_avl > 32'(vset_vlmax)) ? vset_vlmax : VL_W'(vset_avl);

  always_comb begin
    o_vtype = '0;
    if (vset_legal) begin
      o_vtype.vma   = vset_request[7];
      o_vtype.vta   = vset_request[6];
      o_vtype.vsew  = vset_request[5:3];
      o_vtype.vlmul = vset_request[2:0];
    end else begin
      o_vtype.vill = 1'b1;
    end
  end

  // Result, redirect and completion
  logic mispredict;

  always_comb begin
    o_result  = alu_result;
    o_operand = ex_rs2;
    unique case (i_ex.ctrl.op)
      OP_JAL, OP_JALR: o_result = i_ex.pc_next;
      OP_DIV: o_result = div_result;
      OP_VSET: o_result = 32'(vset_vl);
      OP_CSR: o_result = i_ex.ctrl.funct3[2] ? {27'b0, i_ex.ctrl.rs1} : ex_rs1;
      OP_VECTOR: o_result = ex_rs1;
      OP_MUL: begin
        if (i_ex.ctrl.funct3[1:0] == 2'b00) begin
          o_result  = mul_sum[31:0];
          o_operand = {mul_product[15:0], 16'b0};
        end else begin
          o_result  = mul_sum[63:32];
          o_operand = mul_product[31:0];
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    o_done = 1'b1;
    if (ex_active) begin
      unique case (i_ex.ctrl.op)
        OP_MUL: o_done = mul_ready;
        OP_DIV: o_done = div_ready;
        OP_VECTOR: o_done = !ex_strided || offset_valid_r;
        default: ;
      endcase
    end
  end

  assign mispredict = (i_ex.ctrl.op == OP_BRANCH) && (branch_taken != i_ex.predict_taken);
  assign o_redirect = ex_active && i_advance && !i_flush && (mispredict || i_ex.ctrl.op == OP_JALR);
  assign o_redirect_pc = (i_ex.ctrl.op == OP_JALR) ? {alu_result[31:1], 1'b0} :
                          branch_taken ? i_ex.target : i_ex.pc_next;

  assign o_bht_update = ex_active && i_advance && !i_flush && i_ex.ctrl.op == OP_BRANCH;
  assign o_bht_taken = branch_taken;

endmodule
