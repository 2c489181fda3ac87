// Vector legality decoder
//
// We check every vector encoding against the implemented RVV subset and the
// custom-0 table, using the vtype that will be current when the instruction
// reaches write-back. Anything outside the subset, a misaligned register
// group or a reserved overlap makes the instruction illegal. The vstart=0
// requirement of reductions, vcpop and vfirst is checked later, at write-back.
module fm_core_vdecode
  import fm_pkg::*;
  import fm_core_pkg::*;
(
    input  logic   [31:0] i_insn,
    input  logic          i_vill,
    input  logic   [ 2:0] i_vsew,
    input  logic   [ 1:0] i_vlmul,
    input  logic          i_enabled,
    output vinfo_t        o_info,
    output logic          o_illegal
);

  localparam logic [2:0] FORM_IVV = 3'b000;
  localparam logic [2:0] FORM_FVV = 3'b001;
  localparam logic [2:0] FORM_MVV = 3'b010;
  localparam logic [2:0] FORM_IVI = 3'b011;
  localparam logic [2:0] FORM_IVX = 3'b100;
  localparam logic [2:0] FORM_FVF = 3'b101;
  localparam logic [2:0] FORM_MVX = 3'b110;
  localparam logic [2:0] FORM_CFG = 3'b111;

  logic [6:0] opcode;
  logic [2:0] form;
  logic [5:0] funct6;
  logic [4:0] vd;
  logic [4:0] vs1;
  logic [4:0] vs2;
  logic vm;
  logic [3:0] group;
  logic illegal;

  // Memory fields
  logic [1:0] mop;
  logic [4:0] lumop;
  logic nf_or_mew;
  logic eew_ok;
  logic [1:0] eew_log;
  logic signed [3:0] data_emul_log;
  logic signed [3:0] index_emul_log;
  logic [3:0] data_group;
  logic [3:0] index_group;
  logic form_ok;
  logic compare;
  logic merge;
  logic index_overlap;
  logic overlap_allowed;
  logic [2:0] width;
  logic reduction;

  assign opcode = i_insn[6:0];
  assign form = i_insn[14:12];
  assign funct6 = i_insn[31:26];
  assign vd = i_insn[11:7];
  assign vs1 = i_insn[19:15];
  assign vs2 = i_insn[24:20];
  assign vm = i_insn[25];

  assign group = 4'd1 << i_vlmul;

  assign mop = i_insn[27:26];
  assign lumop = i_insn[24:20];
  assign nf_or_mew = |i_insn[31:28];

  always_comb begin
    eew_ok  = 1'b1;
    eew_log = 2'd0;
    unique case (form)
      3'b000:  eew_log = 2'd0;
      3'b101:  eew_log = 2'd1;
      3'b110:  eew_log = 2'd2;
      default: eew_ok = 1'b0;
    endcase
  end

  // EMUL of data and index groups, as log2
  assign index_emul_log = $signed(
      {2'b0, eew_log}
  ) - $signed(
      {1'b0, i_vsew}
  ) + $signed(
      {2'b0, i_vlmul}
  );
  assign data_emul_log = (mop[0]) ? $signed({2'b0, i_vlmul}) : index_emul_log;
  assign data_group = (data_emul_log <= 0) ? 4'd1 : 4'd1 << data_emul_log[1:0];
  assign index_group = (index_emul_log <= 0) ? 4'd1 : 4'd1 << index_emul_log[1:0];

  function automatic logic misaligned(logic [4:0] register, logic [3:0] size);
    return (register & {1'b0, size - 4'd1}) != 5'd0;
  endfunction

  // A mask result may overlap a source group only in its lowest register
  function automatic logic mask_overlap(logic [4:0] destination, logic [4:0] source,
                                        logic [3:0] size);
    return (size > 4'd1) && (destination > source) && ({1'b0, destination} < {1'b0, source} + {2'b0, size});
  endfunction

  always_comb begin
    o_info = '0;
    o_info.mem = VMEM_NONE;
    illegal = 1'b0;
    form_ok = 1'b1;
    compare = 1'b0;
    merge = 1'b0;
    index_overlap = 1'b0;
    overlap_allowed = 1'b0;
    width = 3'd2;
    reduction = 1'b0;

    unique case (opcode)
      // Configuration and arithmetic
      OPC_OPV: begin
        o_info.is_vector = 1'b1;
        if (form == FORM_CFG) begin
          o_info.vset = 1'b1;
          o_info.rs1_used = !(i_insn[31:30] == 2'b11);
          if (i_insn[31] && (i_insn[31:25] != 7'b100_0000) && (i_insn[31:30] != 2'b11))
            illegal = 1'b1;
          o_info.rs2_used = (i_insn[31:25] == 7'b100_0000);
        end else begin
          o_info.writes_vreg = 1'b1;
          if (form == FORM_FVV || form == FORM_FVF) begin
            illegal = 1'b1;
          end else if (form == FORM_MVV || form == FORM_MVX) begin
            o_info.rs1_used = (form == FORM_MVX);
            if (form == FORM_MVV && funct6 <= 6'h07) begin
              // Single-width reductions
              o_info.needs_vstart0 = 1'b1;
              illegal = misaligned(vs2, group);
            end else if (form == FORM_MVV && funct6[5:3] == 3'b011) begin
              // Mask logic, funct6 0x18 to 0x1F
              illegal = !vm;
            end else if (funct6 == 6'h10) begin
              if (form == FORM_MVX) begin
                illegal = !vm || (vs2 != 5'd0);
              end else begin
                o_info.writes_vreg   = 1'b0;
                o_info.scalar_result = 1'b1;
                unique case (vs1)
                  5'h00: illegal = !vm;
                  5'h10, 5'h11: o_info.needs_vstart0 = 1'b1;
                  default: illegal = 1'b1;
                endcase
              end
            end else begin
              // vmulhu, vmul, vmulh, vmacc
              if (funct6 == 6'h24 || funct6 == 6'h25 || funct6 == 6'h27 || funct6 == 6'h2D) begin
                illegal = misaligned(vd, group) || misaligned(vs2, group) ||
                    (form == FORM_MVV && misaligned(vs1, group)) || (!vm && vd == 5'd0);
              end else begin
                illegal = 1'b1;
              end
            end
          end else if (form == FORM_IVV && (funct6 == 6'h30 || funct6 == 6'h31)) begin
            // Widening sums
            o_info.needs_vstart0 = 1'b1;
            illegal = misaligned(vs2, group) || (i_vsew >= 3'd2);
          end else begin
            // Integer ALU operations in .vv, .vx and .vi form
            o_info.rs1_used = (form == FORM_IVX);
            unique case (funct6)
              6'h00, 6'h09, 6'h0A, 6'h0B, 6'h25, 6'h28, 6'h29: form_ok = 1'b1;
              6'h02, 6'h04, 6'h05, 6'h06, 6'h07: form_ok = (form != FORM_IVI);
              6'h03: form_ok = (form != FORM_IVV);
              6'h18, 6'h19, 6'h1C, 6'h1D: compare = 1'b1;
              6'h1A, 6'h1B: begin
                compare = 1'b1;
                form_ok = (form != FORM_IVI);
              end
              6'h1E, 6'h1F: begin
                compare = 1'b1;
                form_ok = (form != FORM_IVV);
              end
              6'h17: merge = 1'b1;
              default: form_ok = 1'b0;
            endcase
            illegal = !form_ok || misaligned(vs2, group) ||
                (form == FORM_IVV && misaligned(vs1, group));
            if (compare) begin
              if (mask_overlap(
                      vd, vs2, group
                  ) || (form == FORM_IVV && mask_overlap(
                      vd, vs1, group
                  ))) begin
                illegal = 1'b1;
              end
            end else begin
              if (misaligned(vd, group)) illegal = 1'b1;
              if (merge) begin
                if (vm ? (vs2 != 5'd0) : (vd == 5'd0)) illegal = 1'b1;
              end else if (!vm && vd == 5'd0) begin
                illegal = 1'b1;
              end
            end
          end
        end
      end

      // Loads and stores
      OPC_LOADFP, OPC_STOREFP: begin
        o_info.is_vector = 1'b1;
        o_info.mem_store = (opcode == OPC_STOREFP);
        o_info.writes_vreg = (opcode == OPC_LOADFP);
        o_info.rs1_used = 1'b1;
        o_info.eew_log = eew_log;
        illegal = !eew_ok || nf_or_mew;
        unique case (mop)
          2'b00: begin
            o_info.mem = VMEM_UNIT;
            if (lumop == 5'h0B) begin
              o_info.mem_mask = 1'b1;
              if (!vm || eew_log != 2'd0) illegal = 1'b1;
            end else if (lumop != 5'h00) begin
              illegal = 1'b1;
            end
          end
          2'b10: begin
            o_info.mem = VMEM_STRIDED;
            o_info.rs2_used = 1'b1;
          end
          default: o_info.mem = VMEM_INDEXED;
        endcase

        if (!o_info.mem_mask) begin
          if (data_emul_log > 3 || misaligned(vd, data_group)) illegal = 1'b1;
          if (!o_info.mem_store && !vm && vd == 5'd0) illegal = 1'b1;
          if (o_info.mem == VMEM_INDEXED) begin
            if (index_emul_log > 3 || misaligned(vs2, index_group)) illegal = 1'b1;
            index_overlap = ({1'b0, vd} < {1'b0, vs2} + {2'b0, index_group}) &&
                      ({1'b0, vs2} < {1'b0, vd} + {2'b0, data_group});
            overlap_allowed = (eew_log == i_vsew[1:0]) ||
                      ({1'b0, eew_log} > i_vsew && vd == vs2) ||
                      ({1'b0, eew_log} < i_vsew && index_group == 4'd1 &&
                       {1'b0, vs2} == {1'b0, vd} + {2'b0, data_group} - 6'd1);
            if (!o_info.mem_store && index_overlap && !overlap_allowed) illegal = 1'b1;
          end
        end
      end

      // Custom-0: dot product, requantize, floating point and the non-linear unit
      OPC_CUSTOM0: begin
        o_info.is_vector = 1'b1;
        o_info.writes_vreg = 1'b1;
        o_info.rs1_used = (form == FORM_IVX);
        unique case (funct6)
          C0_VDOT4, C0_VDOT4U: illegal = (form != FORM_IVV) && (form != FORM_IVX);
          C0_VREQUANT: illegal = (form != FORM_IVX);
          C0_VEXP, C0_VRECMUL, C0_VRSQRTMUL: begin
            illegal = (form != FORM_IVX);
            width   = 3'd1;
          end
          C0_VRSQRT: illegal = (form != FORM_MVV) || (vs1 != 5'd0);
          C0_VGELU: begin
            illegal = (form != FORM_MVV) || (vs1 != 5'd0);
            width   = 3'd1;
          end
          C0_VFADD, C0_VFSUB, C0_VFMUL, C0_VFMIN, C0_VFMAX, C0_VFMACC, C0_VFDOT2, C0_VFDOT4_E4M3,
              C0_VFDOT4_E5M2:
          illegal = (form != FORM_IVV) && (form != FORM_IVX);
          C0_VFCVT: illegal = (form != FORM_MVV) || (vs1[4:3] != 2'd0);
          C0_VFREDSUM, C0_VFREDMAX, C0_VFREDMIN: begin
            illegal = (form != FORM_IVV);
            reduction = 1'b1;
            o_info.needs_vstart0 = 1'b1;
          end
          C0_VFEXP, C0_VFRECMUL, C0_VFRSQRTMUL: illegal = (form != FORM_IVX);
          C0_VFRSQRT, C0_VFGELU: illegal = (form != FORM_MVV) || (vs1 != 5'd0);
          default: illegal = 1'b1;
        endcase

        // A reduction reads vs1 and writes vd as single registers
        if (i_vsew != width || misaligned(vs2, group)) illegal = 1'b1;
        if (!reduction && (misaligned(
                vd, group
            ) || (form == FORM_IVV && misaligned(
                vs1, group
            )) || (!vm && vd == 5'd0))) begin
          illegal = 1'b1;
        end
      end

      default: o_info = '0;
    endcase

    if (o_info.is_vector && !o_info.vset && i_vill) illegal = 1'b1;
    if (o_info.is_vector && !i_enabled) illegal = 1'b1;
  end

  assign o_illegal = o_info.is_vector && illegal;

endmodule
