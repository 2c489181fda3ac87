// Scalar instruction decoder
module fm_core_decode
  import fm_pkg::*;
  import fm_core_pkg::*;
(
    input  logic  [31:0] i_insn,
    input  logic  [ 1:0] i_priv,
    input  logic         i_tw,
    output ctrl_t        o_ctrl
);

  localparam logic [6:0] OPC_LOAD = 7'b000_0011;
  localparam logic [6:0] OPC_MISC_MEM = 7'b000_1111;
  localparam logic [6:0] OPC_OP_IMM = 7'b001_0011;
  localparam logic [6:0] OPC_AUIPC = 7'b001_0111;
  localparam logic [6:0] OPC_STORE = 7'b010_0011;
  localparam logic [6:0] OPC_AMO = 7'b010_1111;
  localparam logic [6:0] OPC_OP = 7'b011_0011;
  localparam logic [6:0] OPC_LUI = 7'b011_0111;
  localparam logic [6:0] OPC_BRANCH = 7'b110_0011;
  localparam logic [6:0] OPC_JALR = 7'b110_0111;
  localparam logic [6:0] OPC_JAL = 7'b110_1111;
  localparam logic [6:0] OPC_SYSTEM = 7'b111_0011;

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;
  logic illegal;
  logic writes_rd;

  assign opcode = i_insn[6:0];
  assign funct3 = i_insn[14:12];
  assign funct7 = i_insn[31:25];

  assign imm_i  = {{20{i_insn[31]}}, i_insn[31:20]};
  assign imm_s  = {{20{i_insn[31]}}, i_insn[31:25], i_insn[11:7]};
  assign imm_b  = {{19{i_insn[31]}}, i_insn[31], i_insn[7], i_insn[30:25], i_insn[11:8], 1'b0};
  assign imm_u  = {i_insn[31:12], 12'b0};
  assign imm_j  = {{11{i_insn[31]}}, i_insn[31], i_insn[19:12], i_insn[20], i_insn[30:21], 1'b0};

  always_comb begin
    o_ctrl = '0;
    o_ctrl.op = OP_NONE;
    o_ctrl.alu_op = ALU_ADD;
    o_ctrl.rd = i_insn[11:7];
    o_ctrl.rs1 = i_insn[19:15];
    o_ctrl.rs2 = i_insn[24:20];
    o_ctrl.funct3 = funct3;
    o_ctrl.amo = AMO_NONE;
    illegal = 1'b0;
    writes_rd = 1'b0;

    unique case (opcode)
      OPC_LUI: begin
        o_ctrl.op = OP_ALU;
        o_ctrl.a_zero = 1'b1;
        o_ctrl.b_imm = 1'b1;
        o_ctrl.imm = imm_u;
        writes_rd = 1'b1;
      end

      OPC_AUIPC: begin
        o_ctrl.op = OP_ALU;
        o_ctrl.a_pc = 1'b1;
        o_ctrl.b_imm = 1'b1;
        o_ctrl.imm = imm_u;
        writes_rd = 1'b1;
      end

      OPC_JAL: begin
        o_ctrl.op  = OP_JAL;
        o_ctrl.imm = imm_j;
        writes_rd  = 1'b1;
      end

      OPC_JALR: begin
        o_ctrl.op = OP_JALR;
        o_ctrl.b_imm = 1'b1;
        o_ctrl.imm = imm_i;
        o_ctrl.rs1_used = 1'b1;
        writes_rd = 1'b1;
        illegal = (funct3 != 3'b000);
      end

      OPC_BRANCH: begin
        o_ctrl.op = OP_BRANCH;
        o_ctrl.imm = imm_b;
        o_ctrl.rs1_used = 1'b1;
        o_ctrl.rs2_used = 1'b1;
        illegal = (funct3[2:1] == 2'b01);
      end

      OPC_LOAD: begin
        o_ctrl.op = OP_LOAD;
        o_ctrl.b_imm = 1'b1;
        o_ctrl.imm = imm_i;
        o_ctrl.rs1_used = 1'b1;
        writes_rd = 1'b1;
        illegal = (funct3 == 3'b011) || (funct3[2:1] == 2'b11);
      end

      OPC_STORE: begin
        o_ctrl.op = OP_STORE;
        o_ctrl.b_imm = 1'b1;
        o_ctrl.imm = imm_s;
        o_ctrl.rs1_used = 1'b1;
        o_ctrl.rs2_used = 1'b1;
        illegal = funct3[2] || (funct3[1:0] == 2'b11);
      end

      OPC_OP_IMM: begin
        o_ctrl.op = OP_ALU;
        o_ctrl.b_imm = 1'b1;
        o_ctrl.imm = imm_i;
        o_ctrl.rs1_used = 1'b1;
        writes_rd = 1'b1;
        unique case (funct3)
          3'b000: o_ctrl.alu_op = ALU_ADD;
          3'b010: o_ctrl.alu_op = ALU_SLT;
          3'b011: o_ctrl.alu_op = ALU_SLTU;
          3'b100: o_ctrl.alu_op = ALU_XOR;
          3'b110: o_ctrl.alu_op = ALU_OR;
          3'b111: o_ctrl.alu_op = ALU_AND;
          3'b001: begin
            o_ctrl.alu_op = ALU_SLL;
            illegal = (funct7 != 7'b000_0000);
          end
          default: begin
            o_ctrl.alu_op = funct7[5] ? ALU_SRA : ALU_SRL;
            illegal = (funct7 != 7'b000_0000) && (funct7 != 7'b010_0000);
          end
        endcase
      end

      OPC_OP: begin
        o_ctrl.rs1_used = 1'b1;
        o_ctrl.rs2_used = 1'b1;
        writes_rd = 1'b1;
        if (funct7 == 7'b000_0001) begin
          o_ctrl.op = funct3[2] ? OP_DIV : OP_MUL;
        end else begin
          o_ctrl.op = OP_ALU;
          unique case (funct3)
            3'b000:  o_ctrl.alu_op = funct7[5] ? ALU_SUB : ALU_ADD;
            3'b001:  o_ctrl.alu_op = ALU_SLL;
            3'b010:  o_ctrl.alu_op = ALU_SLT;
            3'b011:  o_ctrl.alu_op = ALU_SLTU;
            3'b100:  o_ctrl.alu_op = ALU_XOR;
            3'b101:  o_ctrl.alu_op = funct7[5] ? ALU_SRA : ALU_SRL;
            3'b110:  o_ctrl.alu_op = ALU_OR;
            default: o_ctrl.alu_op = ALU_AND;
          endcase
          illegal = !((funct7 == 7'b000_0000) ||
                      (funct7 == 7'b010_0000 && (funct3 == 3'b000 || funct3 == 3'b101)));
        end
      end

      OPC_MISC_MEM: begin
        o_ctrl.op = funct3[0] ? OP_FENCE_I : OP_FENCE;
        illegal   = (funct3[2:1] != 2'b00);
      end

      OPC_SYSTEM: begin
        if (funct3 == 3'b000) begin
          illegal = (o_ctrl.rd != 5'd0) || (o_ctrl.rs1 != 5'd0);
          unique case (i_insn[31:20])
            12'h000: begin
              o_ctrl.exc   = 1'b1;
              o_ctrl.cause = (i_priv == PRIV_M) ? CAUSE_ECALL_M : CAUSE_ECALL_U;
            end
            12'h001: begin
              o_ctrl.exc   = 1'b1;
              o_ctrl.cause = CAUSE_BREAKPOINT;
            end
            12'h302: begin
              o_ctrl.op = OP_MRET;
              if (i_priv != PRIV_M) illegal = 1'b1;
            end
            12'h105: begin
              o_ctrl.op = OP_WFI;
              if (i_priv != PRIV_M && i_tw) illegal = 1'b1;
            end
            default: illegal = 1'b1;
          endcase
        end else begin
          o_ctrl.op = OP_CSR;
          o_ctrl.imm = imm_i;
          o_ctrl.rs1_used = !funct3[2];
          writes_rd = 1'b1;
          illegal = (funct3 == 3'b100);
        end
      end

      OPC_AMO: begin
        o_ctrl.op = OP_AMO;
        o_ctrl.b_imm = 1'b1;
        o_ctrl.rs1_used = 1'b1;
        o_ctrl.rs2_used = 1'b1;
        writes_rd = 1'b1;
        illegal = (funct3 != 3'b010);
        unique case (i_insn[31:27])
          5'b00010: begin
            o_ctrl.amo = AMO_LR;
            o_ctrl.rs2_used = 1'b0;
            if (o_ctrl.rs2 != 5'd0) illegal = 1'b1;
          end
          5'b00011: o_ctrl.amo = AMO_SC;
          5'b00001: o_ctrl.amo = AMO_SWAP;
          5'b00000: o_ctrl.amo = AMO_ADD;
          5'b00100: o_ctrl.amo = AMO_XOR;
          5'b01100: o_ctrl.amo = AMO_AND;
          5'b01000: o_ctrl.amo = AMO_OR;
          5'b10000: o_ctrl.amo = AMO_MIN;
          5'b10100: o_ctrl.amo = AMO_MAX;
          5'b11000: o_ctrl.amo = AMO_MINU;
          5'b11100: o_ctrl.amo = AMO_MAXU;
          default:  illegal = 1'b1;
        endcase
      end

      // Legality of vector encodings comes from the vector decoder
      OPC_OPV, OPC_LOADFP, OPC_STOREFP, OPC_CUSTOM0: begin
        o_ctrl.op = OP_VECTOR;
      end

      default: illegal = 1'b1;
    endcase

    o_ctrl.rd_we = writes_rd && (o_ctrl.rd != 5'd0);
    if (illegal) begin
      o_ctrl.op = OP_NONE;
      o_ctrl.rd_we = 1'b0;
      o_ctrl.rs1_used = 1'b0;
      o_ctrl.rs2_used = 1'b0;
      o_ctrl.exc = 1'b1;
      o_ctrl.cause = CAUSE_ILLEGAL;
    end
    if (o_ctrl.exc) o_ctrl.op = OP_NONE;
  end

endmodule
