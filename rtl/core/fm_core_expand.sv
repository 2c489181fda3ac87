// Expands an RV32C instruction into its 32-bit form
module fm_core_expand (
    input  logic [15:0] i_insn,
    output logic [31:0] o_insn,
    output logic        o_illegal
);

  localparam logic [6:0] OPC_LOAD = 7'b000_0011;
  localparam logic [6:0] OPC_STORE = 7'b010_0011;
  localparam logic [6:0] OPC_OP_IMM = 7'b001_0011;
  localparam logic [6:0] OPC_OP = 7'b011_0011;
  localparam logic [6:0] OPC_LUI = 7'b011_0111;
  localparam logic [6:0] OPC_BRANCH = 7'b110_0011;
  localparam logic [6:0] OPC_JALR = 7'b110_0111;
  localparam logic [6:0] OPC_JAL = 7'b110_1111;
  localparam logic [31:0] EBREAK = 32'h0010_0073;

  logic [ 2:0] funct3;
  logic [ 4:0] rd;
  logic [ 4:0] rs2;
  logic [ 4:0] rd_prime;
  logic [ 4:0] rs1_prime;
  logic [11:0] imm6;
  logic [11:0] lw_offset;
  logic [11:0] addi4spn_imm;
  logic [11:0] addi16sp_imm;
  logic [11:0] lwsp_offset;
  logic [11:0] swsp_offset;
  logic [20:1] jump_offset;
  logic [12:1] branch_offset;

  assign funct3 = i_insn[15:13];
  assign rd = i_insn[11:7];
  assign rs2 = i_insn[6:2];
  assign rd_prime = {2'b01, i_insn[4:2]};
  assign rs1_prime = {2'b01, i_insn[9:7]};

  // Immediates
  assign imm6 = {{7{i_insn[12]}}, i_insn[6:2]};
  assign lw_offset = {5'b0, i_insn[5], i_insn[12:10], i_insn[6], 2'b00};
  assign addi4spn_imm = {2'b0, i_insn[10:7], i_insn[12:11], i_insn[5], i_insn[6], 2'b00};
  assign addi16sp_imm = {{3{i_insn[12]}}, i_insn[4:3], i_insn[5], i_insn[2], i_insn[6], 4'b0000};
  assign lwsp_offset = {4'b0, i_insn[3:2], i_insn[12], i_insn[6:4], 2'b00};
  assign swsp_offset = {4'b0, i_insn[8:7], i_insn[12:9], 2'b00};
  assign jump_offset = {
    {10{i_insn[12]}},
    i_insn[8],
    i_insn[10:9],
    i_insn[6],
    i_insn[7],
    i_insn[2],
    i_insn[11],
    i_insn[5:3]
  };
  assign branch_offset = {{5{i_insn[12]}}, i_insn[6:5], i_insn[2], i_insn[11:10], i_insn[4:3]};

  always_comb begin
    o_insn = '0;
    o_illegal = 1'b0;

    unique case (i_insn[1:0])
      // Quadrant 0
      2'b00: begin
        unique case (funct3)
          3'b000: begin
            o_insn = {addi4spn_imm, 5'd2, 3'b000, rd_prime, OPC_OP_IMM};
            o_illegal = (addi4spn_imm == '0);
          end
          3'b010: o_insn = {lw_offset, rs1_prime, 3'b010, rd_prime, OPC_LOAD};
          3'b110:
          o_insn = {lw_offset[11:5], rd_prime, rs1_prime, 3'b010, lw_offset[4:0], OPC_STORE};
          default: o_illegal = 1'b1;
        endcase
      end

      // Quadrant 1
      2'b01: begin
        unique case (funct3)
          3'b000: o_insn = {imm6, rd, 3'b000, rd, OPC_OP_IMM};
          3'b001, 3'b101: begin
            o_insn = {
              jump_offset[20],
              jump_offset[10:1],
              jump_offset[11],
              jump_offset[19:12],
              funct3 == 3'b001 ? 5'd1 : 5'd0,
              OPC_JAL
            };
          end
          3'b010: o_insn = {imm6, 5'd0, 3'b000, rd, OPC_OP_IMM};
          3'b011: begin
            if (rd == 5'd2) begin
              o_insn = {addi16sp_imm, 5'd2, 3'b000, 5'd2, OPC_OP_IMM};
              o_illegal = (addi16sp_imm == '0);
            end else begin
              o_insn = {{15{i_insn[12]}}, i_insn[6:2], rd, OPC_LUI};
              o_illegal = (imm6 == '0);
            end
          end
          3'b100: begin
            unique case (i_insn[11:10])
              2'b00, 2'b01: begin
                o_insn = {
                  1'b0, i_insn[10], 5'b0, i_insn[6:2], rs1_prime, 3'b101, rs1_prime, OPC_OP_IMM
                };
                o_illegal = i_insn[12];
              end
              2'b10: o_insn = {imm6, rs1_prime, 3'b111, rs1_prime, OPC_OP_IMM};
              default: begin
                o_illegal = i_insn[12];
                unique case (i_insn[6:5])
                  2'b00:   o_insn = {7'b010_0000, rd_prime, rs1_prime, 3'b000, rs1_prime, OPC_OP};
                  2'b01:   o_insn = {7'b000_0000, rd_prime, rs1_prime, 3'b100, rs1_prime, OPC_OP};
                  2'b10:   o_insn = {7'b000_0000, rd_prime, rs1_prime, 3'b110, rs1_prime, OPC_OP};
                  default: o_insn = {7'b000_0000, rd_prime, rs1_prime, 3'b111, rs1_prime, OPC_OP};
                endcase
              end
            endcase
          end
          default: begin
            o_insn = {
              branch_offset[12],
              branch_offset[10:5],
              5'd0,
              rs1_prime,
              {2'b00, funct3[0]},
              branch_offset[4:1],
              branch_offset[11],
              OPC_BRANCH
            };
          end
        endcase
      end

      // Quadrant 2
      2'b10: begin
        unique case (funct3)
          3'b000: begin
            o_insn = {7'b0, i_insn[6:2], rd, 3'b001, rd, OPC_OP_IMM};
            o_illegal = i_insn[12];
          end
          3'b010: begin
            o_insn = {lwsp_offset, 5'd2, 3'b010, rd, OPC_LOAD};
            o_illegal = (rd == 5'd0);
          end
          3'b100: begin
            if (!i_insn[12]) begin
              if (rs2 == 5'd0) begin
                o_insn = {12'b0, rd, 3'b000, 5'd0, OPC_JALR};
                o_illegal = (rd == 5'd0);
              end else begin
                o_insn = {7'b0, rs2, 5'd0, 3'b000, rd, OPC_OP};
              end
            end else begin
              if (rs2 == 5'd0) begin
                o_insn = (rd == 5'd0) ? EBREAK : {12'b0, rd, 3'b000, 5'd1, OPC_JALR};
              end else begin
                o_insn = {7'b0, rs2, rd, 3'b000, rd, OPC_OP};
              end
            end
          end
          3'b110:  o_insn = {swsp_offset[11:5], rs2, 5'd2, 3'b010, swsp_offset[4:0], OPC_STORE};
          default: o_illegal = 1'b1;
        endcase
      end

      default: o_illegal = 1'b1;
    endcase
  end

endmodule
