// Vector sequencer: decode, in-order dispatch, scoreboard and completions
//
// An instruction from the core's issue queue is decoded in one cycle into a
// micro-op with its element-group range and is dispatched, at most one per
// cycle, to the ALU, multiply, NLU or load-store pipe together with a
// scoreboard entry. The entry starts out with every word the instruction
// will write or read, and the pipe shrinks those ranges as it goes.
module fm_vseq
  import fm_pkg::*;
  import fm_vector_pkg::*;
#(
    parameter int LANES = 4,
    parameter int NUM_DONE = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic   i_vq_valid,
    input  vinsn_t i_vq,
    output logic   o_vq_ready,
    input  logic   i_scalar_store_pending,

    // Micro-ops to the four pipes, indexed by pipe_e
    output logic [3:0] o_uop_valid,
    output uop_t       o_uop,
    input  logic [3:0] i_uop_ready,

    input  sb_query_t        [3:0] i_query,
    output logic             [3:0] o_hazard,
    input  sb_read_update_t  [3:0] i_read_update,
    input  sb_event_t        [3:0] i_mask_read,
    input  sb_write_update_t [3:0] i_write_update,

    // Completions, each with its fault or scalar result
    input sb_event_t [NUM_DONE-1:0] i_done,
    input vdone_t    [NUM_DONE-1:0] i_done_info,

    output logic   o_vdone_valid,
    output vdone_t o_vdone,
    output logic   o_idle,
    output logic   o_stall
);

  localparam int GROUP_BYTES_W = $clog2(4 * LANES);

  logic decode_valid_r;
  vinsn_t decode_r;
  uop_t uop;
  vrange_t dest;
  vrange_t src_a;
  vrange_t src_b;
  logic uses_mask;
  logic dispatch;
  logic alloc_ready;
  logic [SB_ID_W-1:0] alloc_id;
  logic sb_empty;
  logic [SB_ENTRIES-1:0] report_r;

  // Decode
  always_comb begin
    logic [31:0] insn;
    logic [6:0] opcode;
    logic [2:0] funct3;
    logic [5:0] funct6;
    logic [4:0] vs1;
    logic [1:0] lmul_log;
    sew_e sew;
    logic [1:0] size_log;
    logic [10:0] first_byte;
    logic [10:0] end_byte;
    logic [8:0] evl;
    logic [1:0] width_log;
    logic signed [3:0] emul_log;
    fpu_op_e fpu_op;

    width_log = '0;
    emul_log = '0;
    fpu_op = FPU_ADD;
    insn = decode_r.insn;
    opcode = insn[6:0];
    funct3 = insn[14:12];
    funct6 = insn[31:26];
    vs1 = insn[19:15];
    lmul_log = decode_r.vtype.vlmul[1:0];
    sew = sew_e'(decode_r.vtype.vsew[1:0]);

    uop = '0;
    uop.pipe = PIPE_ALU;
    uop.ew = ew_e'(sew + 1'b1);
    uop.masked = !insn[25];
    uop.vd = insn[11:7];
    uop.vs1 = vs1;
    uop.vs2 = insn[24:20];
    uop.vs2_used = 1'b1;
    uop.dest_kind = DEST_GROUPS;
    uop.scalar = decode_r.rs1;
    uop.stride = decode_r.rs2;
    uop.vl = decode_r.vl;
    uop.vstart = decode_r.vstart;
    uop.serial = decode_r.serial;
    uop.scalar_result = decode_r.scalar_result;
    uop.data_regs = 4'(1 << lmul_log);
    uop.index_regs = 4'(1 << lmul_log);
    uop.mem_kind = MEM_UNIT;
    uop.index_sew = sew;

    if (opcode == OPC_OPV) begin
      uop.vs1_vector = (funct3 == 3'b000) || (funct3 == 3'b010);
      if (funct3 == 3'b011) uop.scalar = {{27{vs1[4]}}, vs1};
      if (funct3 inside {3'b000, 3'b011, 3'b100}) begin
        unique case (funct6)
          6'b000000: uop.op = ALU_ADD;
          6'b000010: uop.op = ALU_SUB;
          6'b000011: uop.op = ALU_RSUB;
          6'b000100: uop.op = ALU_MINU;
          6'b000101: uop.op = ALU_MIN;
          6'b000110: uop.op = ALU_MAXU;
          6'b000111: uop.op = ALU_MAX;
          6'b001001: uop.op = ALU_AND;
          6'b001010: uop.op = ALU_OR;
          6'b001011: uop.op = ALU_XOR;
          6'b010111: begin
            uop.op = insn[25] ? ALU_MOVE : ALU_MERGE;
            uop.vs2_used = !insn[25];
          end
          6'b011000: uop.op = ALU_MSEQ;
          6'b011001: uop.op = ALU_MSNE;
          6'b011010: uop.op = ALU_MSLTU;
          6'b011011: uop.op = ALU_MSLT;
          6'b011100: uop.op = ALU_MSLEU;
          6'b011101: uop.op = ALU_MSLE;
          6'b011110: uop.op = ALU_MSGTU;
          6'b011111: uop.op = ALU_MSGT;
          6'b100101: uop.op = ALU_SLL;
          6'b101000: uop.op = ALU_SRL;
          6'b101001: uop.op = ALU_SRA;
          6'b110000: uop.op = ALU_WREDSUMU;
          6'b110001: uop.op = ALU_WREDSUM;
          default:   uop.op = ALU_ADD;
        endcase
        if (funct6[5:3] == 3'b011) uop.dest_kind = DEST_MASK;
        if (funct6[5:1] == 5'b11000) uop.dest_kind = DEST_REDUCE;
      end else begin
        unique casez (funct6)
          6'b000000: uop.op = ALU_REDSUM;
          6'b000001: uop.op = ALU_REDAND;
          6'b000010: uop.op = ALU_REDOR;
          6'b000011: uop.op = ALU_REDXOR;
          6'b000100: uop.op = ALU_REDMINU;
          6'b000101: uop.op = ALU_REDMIN;
          6'b000110: uop.op = ALU_REDMAXU;
          6'b000111: uop.op = ALU_REDMAX;
          6'b010000: begin
            if (funct3 == 3'b110) begin
              uop.op = ALU_MOVE;
              uop.vs2_used = 1'b0;
              uop.masked = 1'b0;
              uop.vl = (decode_r.vl != '0) ? VL_W'(1) : '0;
            end else begin
              uop.vs1_vector = 1'b0;
              uop.dest_kind  = DEST_SCALAR;
              unique case (vs1)
                5'b10000: uop.op = ALU_CPOP;
                5'b10001: uop.op = ALU_FIRST;
                default: begin
                  uop.op = ALU_MVXS;
                  uop.masked = 1'b0;
                end
              endcase
            end
          end
          6'b011000: uop.op = ALU_MANDN;
          6'b011001: uop.op = ALU_MAND;
          6'b011010: uop.op = ALU_MOR;
          6'b011011: uop.op = ALU_MXOR;
          6'b011100: uop.op = ALU_MORN;
          6'b011101: uop.op = ALU_MNAND;
          6'b011110: uop.op = ALU_MNOR;
          6'b011111: uop.op = ALU_MXNOR;
          6'b100100: begin
            uop.pipe = PIPE_MUL;
            uop.op   = 6'(MUL_MULHU);
          end
          6'b100111: begin
            uop.pipe = PIPE_MUL;
            uop.op   = 6'(MUL_MULH);
          end
          6'b101101: begin
            uop.pipe = PIPE_MUL;
            uop.op = 6'(MUL_MACC);
            uop.vd_read = 1'b1;
          end
          default: begin
            uop.pipe = PIPE_MUL;
            uop.op   = 6'(MUL_MUL);
          end
        endcase
        if (funct6[5:3] == 3'b000) uop.dest_kind = DEST_REDUCE;
        if (funct6[5:3] == 3'b011) begin
          uop.ew = EW_BIT;
          uop.masked = 1'b0;
        end
        if (uop.op inside {ALU_CPOP, ALU_FIRST} && uop.pipe == PIPE_ALU) uop.ew = EW_BIT;
      end
    end else if (opcode == OPC_CUSTOM0) begin
      uop.vs1_vector = (funct3 == 3'b000);
      if (funct6[4]) begin
        uop.pipe = PIPE_NLU;
        uop.op   = 6'({funct6[5], funct6[2:0]});
        if (funct6[5]) uop.ew = EW_32;
      end else if (funct6[5] && funct6[3:2] == 2'b11) begin
        // Floating-point reductions
        uop.ew = EW_32;
        uop.dest_kind = DEST_REDUCE;
        unique case (funct6[1:0])
          2'b00:   uop.op = ALU_FREDSUM;
          2'b01:   uop.op = ALU_FREDMAX;
          default: uop.op = ALU_FREDMIN;
        endcase
      end else if (funct6[5]) begin
        // Floating-point element-wise operations. The vs1 field of vfcvt.v
        // picks the conversion and names no register.
        unique case (funct6)
          C0_VFADD: fpu_op = FPU_ADD;
          C0_VFSUB: fpu_op = FPU_SUB;
          C0_VFMUL: fpu_op = FPU_MUL;
          C0_VFMIN: fpu_op = FPU_MIN;
          C0_VFMAX: fpu_op = FPU_MAX;
          C0_VFMACC: fpu_op = FPU_MACC;
          C0_VFDOT2: fpu_op = FPU_DOT2;
          C0_VFDOT4_E4M3: fpu_op = FPU_DOT4_E4M3;
          C0_VFDOT4_E5M2: fpu_op = FPU_DOT4_E5M2;
          default: fpu_op = fpu_op_e'(5'(FPU_F32_TO_BF16) + 5'(vs1[2:0]));
        endcase
        uop.pipe = PIPE_MUL;
        uop.ew = EW_32;
        uop.op = {1'b1, fpu_op};
        uop.vd_read = fpu_op inside {FPU_MACC, FPU_DOT2, FPU_DOT4_E4M3, FPU_DOT4_E5M2};
      end else begin
        uop.pipe = PIPE_MUL;
        uop.ew   = EW_32;
        unique case (funct6[1:0])
          2'b00:   uop.op = 6'(MUL_DOT);
          2'b01:   uop.op = 6'(MUL_DOTU);
          default: uop.op = 6'(MUL_REQUANT);
        endcase
        uop.vd_read = (funct6[1] == 1'b0);
      end
    end else begin
      // Loads and stores
      uop.pipe = PIPE_LSU;
      uop.store = (opcode == OPC_STOREFP);
      uop.vs2_used = 1'b0;
      uop.dest_kind = uop.store ? DEST_NONE : DEST_GROUPS;
      unique case (funct3)
        3'b101:  width_log = 2'd1;
        3'b110:  width_log = 2'd2;
        default: width_log = 2'd0;
      endcase
      emul_log = 4'(lmul_log) + 4'(width_log) - 4'(sew);
      if (emul_log < 0) emul_log = '0;
      unique case (insn[27:26])
        2'b01:   uop.mem_kind = MEM_INDEXED;
        2'b10:   uop.mem_kind = MEM_STRIDED;
        2'b11:   uop.mem_kind = MEM_ORDERED;
        default: uop.mem_kind = (insn[24:20] == 5'b01011) ? MEM_MASK : MEM_UNIT;
      endcase
      if (uop.mem_kind inside {MEM_INDEXED, MEM_ORDERED}) begin
        uop.index_sew  = sew_e'(width_log);
        uop.index_regs = 4'(1 << emul_log);
      end else begin
        uop.ew = ew_e'(width_log + 1'b1);
        uop.data_regs = 4'(1 << emul_log);
      end
      if (uop.mem_kind == MEM_MASK) begin
        uop.ew = EW_8;
        uop.masked = 1'b0;
        uop.data_regs = 4'd1;
      end
    end

    // Element-group range
    size_log = 2'(uop.ew - 1'b1);
    evl = 9'(uop.vl);
    if (uop.pipe == PIPE_LSU && uop.mem_kind == MEM_MASK) evl = 9'((uop.vl + 9'd7) >> 3);
    first_byte = 11'(uop.vstart) << size_log;
    end_byte   = 11'(evl) << size_log;
    if (uop.ew == EW_BIT) begin
      first_byte = 11'(uop.vstart) >> 3;
      end_byte   = (11'(evl) + 11'd7) >> 3;
    end
    uop.group_first = GROUP_W'(first_byte >> GROUP_BYTES_W);
    uop.group_end   = GROUP_W'((end_byte + 11'(4 * LANES - 1)) >> GROUP_BYTES_W);
    if (9'(uop.vstart) >= evl) uop.group_end = uop.group_first;
    if (uop.pipe == PIPE_ALU && uop.op == ALU_MVXS) begin
      uop.group_first = '0;
      uop.group_end   = GROUP_W'(1);
    end
  end

  // Scoreboard ranges
  always_comb begin
    logic [GROUP_W-1:0] count;
    logic [GROUP_W-1:0] index_first;
    logic [GROUP_W-1:0] index_end;
    logic [1:0] index_log;
    count = uop.group_end - uop.group_first;
    index_log = 2'(uop.index_sew);
    index_first = GROUP_W'((11'(uop.vstart) << index_log) >> GROUP_BYTES_W);
    index_end = GROUP_W'(((11'(uop.vl) << index_log) + 11'(4 * LANES - 1)) >> GROUP_BYTES_W);
    if (index_end < index_first) index_end = index_first;

    dest  = EMPTY_RANGE;
    src_a = EMPTY_RANGE;
    src_b = EMPTY_RANGE;
    if (uop.pipe == PIPE_LSU) begin
      if (uop.store) src_a = word_range(uop.vd, uop.group_first, count);
      else dest = word_range(uop.vd, uop.group_first, count);
      if (uop.mem_kind inside {MEM_INDEXED, MEM_ORDERED}) begin
        src_b = word_range(uop.vs2, index_first, index_end - index_first);
      end
    end else begin
      unique case (uop.dest_kind)
        DEST_GROUPS: dest = word_range(uop.vd, uop.group_first, count);
        DEST_MASK: if (count != '0) dest = word_range(uop.vd, '0, GROUP_W'(LANE_VREG_WORDS));
        DEST_REDUCE: if (count != '0) dest = word_range(uop.vd, '0, 1);
        default: dest = EMPTY_RANGE;
      endcase
      if (uop.vs2_used) src_a = word_range(uop.vs2, uop.group_first, count);
      if (uop.vs1_vector) begin
        if (uop.dest_kind == DEST_REDUCE) src_b = word_range(uop.vs1, '0, (count != '0) ? 1 : 0);
        else src_b = word_range(uop.vs1, uop.group_first, count);
      end
    end
    uses_mask = uop.masked && (uop.group_end != uop.group_first);
  end

  // Dispatch
  assign dispatch = decode_valid_r && alloc_ready && i_uop_ready[uop.pipe] &&
      !(uop.pipe == PIPE_LSU && i_scalar_store_pending);
  assign o_vq_ready = i_rst_n && (!decode_valid_r || dispatch);
  assign o_stall = decode_valid_r && !dispatch;

  always_comb begin
    o_uop = uop;
    o_uop.id = alloc_id;
    o_uop_valid = '0;
    o_uop_valid[uop.pipe] = dispatch;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decode_valid_r <= 1'b0;
    end else if (o_vq_ready) begin
      decode_valid_r <= i_vq_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_vq_ready && i_vq_valid) decode_r <= i_vq;
  end

  fm_vsb #(
      .NUM_QUERIES(4),
      .NUM_PIPES  (4),
      .NUM_DONE   (NUM_DONE)
  ) u_scoreboard (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc_valid (dispatch),
      .i_alloc_dest  (dest),
      .i_alloc_src_a (src_a),
      .i_alloc_src_b (src_b),
      .i_alloc_mask  (uses_mask),
      .o_alloc_ready (alloc_ready),
      .o_alloc_id    (alloc_id),
      .i_query       (i_query),
      .o_hazard      (o_hazard),
      .i_read_update (i_read_update),
      .i_mask_read   (i_mask_read),
      .i_write_update(i_write_update),
      .i_done        (i_done),
      .o_empty       (sb_empty)
  );

  // Completions reported to the core
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_r <= '0;
      o_vdone_valid <= 1'b0;
    end else begin
      o_vdone_valid <= 1'b0;
      for (int slot = 0; slot < NUM_DONE; slot++) begin
        if (i_done[slot].valid && report_r[i_done[slot].id]) o_vdone_valid <= 1'b1;
      end
      if (dispatch) report_r[alloc_id] <= uop.serial || uop.scalar_result;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < NUM_DONE; slot++) begin
      if (i_done[slot].valid && report_r[i_done[slot].id]) o_vdone <= i_done_info[slot];
    end
  end

  assign o_idle = !decode_valid_r && sb_empty && !o_vdone_valid;

`ifndef SYNTHESIS
  property p_vq_handshake_hold;
    @(posedge i_clk) disable iff (!i_rst_n) decode_valid_r && !dispatch |=> decode_valid_r;
  endproperty
  assert property (p_vq_handshake_hold);
`endif

endmodule
