// Floating-point element-wise, conversion, dot-product and NLU cases

// Operations by kind: 0 to 8 are funct6 0x20 to 0x28, 9 is vfcvt.v, 10 to 14
// are the NLU instructions 0x30 to 0x34
localparam int FP_KINDS = 15;

// FP32 values of every class, and BF16 and FP8 specials packed into words
localparam bit [31:0] FP_SPECIALS[24] = '{
    32'h0000_0000,
    32'h8000_0000,
    32'h7F80_0000,
    32'hFF80_0000,
    32'h7FC0_0000,
    32'h7F80_0001,
    32'hFFC1_2345,
    32'h0000_0001,
    32'h807F_FFFF,
    32'h0080_0000,
    32'h8080_0000,
    32'h0080_0001,
    32'h7F7F_FFFF,
    32'hFF7F_FFFF,
    32'h3F80_0000,
    32'hBF80_0000,
    32'h3F80_0001,
    32'h4B00_0000,
    32'h4F00_0000,
    32'hCF00_0000,
    32'h7FC0_7F80,
    32'h007F_8001,
    32'h7F7E_FF80,
    32'h7C7B_FC7F
};

function automatic bit [31:0] fp_value();
  bit sign;
  sign = 1'($urandom());
  case ($urandom_range(9))
    0: return $urandom();
    1, 2: return FP_SPECIALS[$urandom_range(23)];
    // Around the smallest normal, where results flush
    3: return {sign, 8'($urandom_range(3)), 23'($urandom())};
    // Near overflow
    4: return {sign, 8'($urandom_range(250, 254)), 23'($urandom())};
    // Two BF16 values of moderate size
    5:
    return {
      1'($urandom()), 8'($urandom_range(118, 136)), 7'($urandom()), sign, 8'($urandom_range(118, 136)), 7'($urandom())
    };
    // Four FP8 codes with few NaNs
    6: begin
      bit [31:0] word;
      word = $urandom();
      for (int part = 0; part < 4; part++) begin
        if (word[8*part+3+:4] == 4'hF && $urandom_range(3) != 0) word[8*part+6] = 1'b0;
      end
      return word;
    end
    default: return {sign, 8'($urandom_range(112, 142)), 23'($urandom())};
  endcase
endfunction

// Fresh FP values in v8 to v31 and random bits in v0, through loads
function automatic void fp_pool_fill();
  bit [31:0] base;
  int words;
  tb_entry pool;
  base  = LOCAL_BASE + 32'h3400;
  words = 24 * VLENB / 4;
  pool  = new_table(base, 4);
  for (int word = 0; word < words; word++) begin
    bit [31:0] value;
    value = fp_value();
    // A copy from eight registers below, sometimes negated or one ulp off,
    // so that sums cancel
    if (word >= 8 * VLENB / 4 && $urandom_range(3) == 0) begin
      value = pool.values[word-8*VLENB/4];
      case ($urandom_range(3))
        0: value[31] = !value[31];
        1: value = value + 1;
        default: ;
      endcase
    end
    pool.values.push_back(value);
  end
  for (int part = 0; part < 3; part++) begin
    push_insn(make(memory_insn(0, 0, 1, 0, 4, 8 + 8 * part), 2, 3, vlmax(2, 3), 0,
                   base + 32'(part) * 8 * VLENB, 0));
  end
  push_insn(make(memory_insn(0, 0, 1, 0, 4, 0), 2, 0, vlmax(2, 0), 0,
                 LOCAL_BASE + 32'h1000 + 4 * $urandom_range(256), 0));
endfunction

// One floating-point instruction of the given kind at SEW 32. form is 0 for
// .vv and 1 for .vx where the kind has both.
function automatic void random_fp_op(int kind, int lmul_log_in = -1, int masked_in = -1,
                                     int form_in = -1);
  int lmul_log;
  int vl;
  int vstart;
  bit masked;
  int form;
  int regs[3];
  int max;
  bit [31:0] rs1;
  bit [31:0] insn;
  lmul_log = (lmul_log_in >= 0) ? lmul_log_in : $urandom_range(3);
  masked = (masked_in >= 0) ? masked_in[0] : $urandom_range(1);
  form = (form_in >= 0) ? form_in : $urandom_range(1);
  max = vlmax(2, lmul_log);
  vl = ($urandom_range(3) == 0) ? $urandom_range(max) : max;
  vstart = 0;
  if (vl > 0 && $urandom_range(4) == 0) vstart = $urandom_range(vl - 1);
  pick_groups(1 << lmul_log, masked, 3, regs, 8, 31);
  // In place now and then, which every element-wise instruction allows
  if ($urandom_range(3) == 0) regs[0] = regs[1];
  rs1 = fp_value();
  if (kind <= 8) begin
    insn = custom0(C0_VFADD + 6'(kind), !masked, regs[1], form ? $urandom_range(31) : regs[2],
                   form ? 3'b100 : 3'b000, regs[0]);
  end else if (kind == 9) begin
    insn = custom0(C0_VFCVT, !masked, regs[1], $urandom_range(7), 3'b010, regs[0]);
  end else if (kind == 12 || kind == 14) begin
    insn = custom0(C0_VFEXP + 6'(kind - 10), !masked, regs[1], 0, 3'b010, regs[0]);
  end else begin
    insn = custom0(C0_VFEXP + 6'(kind - 10), !masked, regs[1], $urandom_range(31), 3'b100, regs[0]);
  end
  push_insn(make(insn, 2, lmul_log, vl, vstart, rs1, 0));
endfunction

// Every kind and form at every LMUL, masked or not
function automatic void run_fp_sweep();
  int count;
  count = 0;
  for (int kind = 0; kind < FP_KINDS; kind++) begin
    for (int form = 0; form < 2; form++) begin
      if (form == 1 && kind >= 9) continue;
      for (int lmul_log = 0; lmul_log < 4; lmul_log++) begin
        for (int masked = 0; masked < 2; masked++) begin
          if (count % 32 == 0) fp_pool_fill();
          random_fp_op(kind, lmul_log, masked, form);
          count++;
          if (count % 8 == 0) push_check($sformatf("FP sweep step %0d (kind %0d)", count, kind));
        end
      end
    end
  end
  push_check("FP sweep");
endfunction

// Exact cancellation, and dot products that accumulate through vd back to back
function automatic void run_fp_directed();
  fp_pool_fill();
  for (int lmul_log = 0; lmul_log < 4; lmul_log++) begin
    push_insn(make(custom0(C0_VFSUB, 1'b1, 8, 8, 3'b000, 16), 2, lmul_log, vlmax(2, lmul_log), 0, 0, 0
              ));
    push_insn(make(custom0(C0_VFADD, 1'b0, 8, 16, 3'b000, 24), 2, lmul_log, vlmax(2, lmul_log), 0,
                   0, 0));
  end
  push_check("FP cancellation");
  fp_pool_fill();
  for (int step = 0; step < 24; step++) begin
    bit [5:0] funct6;
    funct6 = (step % 3 == 0) ? C0_VFDOT2 : (step % 3 == 1) ? C0_VFDOT4_E4M3 : C0_VFDOT4_E5M2;
    push_insn(make(custom0(funct6, 1'b1, 8 + step % 4, 12 + step % 4, (step % 5 == 0) ? 3'b100 :
                           3'b000, 24 + step % 2), 2, 0, vlmax(2, 0), 0, fp_value(), 0));
  end
  push_check("FP dot products accumulating back to back");
endfunction

// vfdot2 operands whose first step cancels exactly to +0, as {a, b, c}. The
// second step then adds that zero to 1.0, to a product near or below the
// smallest normal, to zeros, infinities and NaNs.
localparam bit [31:0] DOT2_BASE = LOCAL_BASE + 32'h3C00;
localparam int DOT2_CASES = 18;
localparam bit [31:0] DOT2_CANCEL[DOT2_CASES][3] = '{
    '{32'h3F80_3F80, 32'h3F80_3F80, 32'hBF80_0000},
    '{32'h2180_3F80, 32'h3F80_3F80, 32'hBF80_0000},
    '{32'hBF80_3F80, 32'h3F80_3F80, 32'hBF80_0000},
    '{32'h0000_3F80, 32'h3F80_3F80, 32'hBF80_0000},
    '{32'h8000_3F80, 32'h3F80_3F80, 32'hBF80_0000},
    '{32'h0001_3F80, 32'h3F80_3F80, 32'hBF80_0000},
    '{32'h7F80_3F80, 32'h3F80_3F80, 32'hBF80_0000},
    '{32'h7FC1_3F80, 32'h3F80_3F80, 32'hBF80_0000},
    '{32'h8000_BF80, 32'h3F80_3F80, 32'h3F80_0000},
    '{32'h2180_3F80, 32'h2180_3F80, 32'hBF80_0000},
    '{32'h2000_3F80, 32'h2000_3F80, 32'hBF80_0000},
    '{32'h2000_3F80, 32'h1F80_3F80, 32'hBF80_0000},
    '{32'hA000_3F80, 32'h1F80_3F80, 32'hBF80_0000},
    '{32'h2080_3F80, 32'h1F80_3F80, 32'hBF80_0000},
    '{32'h1C80_3F80, 32'hA180_3F80, 32'hBF80_0000},
    '{32'h2180_4040, 32'hA180_3FC0, 32'hC090_0000},
    '{32'h3F80_7F00, 32'h4000_3F80, 32'hFF00_0000},
    '{32'hBF80_C040, 32'hA180_3FC0, 32'h4090_0000}
};

// Load a word list into a register group, repeated to fill the group
function automatic void dot2_load(int vreg, int offset, bit [31:0] words[$]);
  tb_entry table_entry;
  vinsn_t v;
  table_entry = new_table(DOT2_BASE + 32'(offset), 4);
  for (int slot = 0; slot < vlmax(2, 2); slot++) begin
    table_entry.values.push_back(words[slot%words.size()]);
  end
  v = make(memory_insn(0, 0, 1, 0, 4, vreg), 2, 2, vlmax(2, 2), 0, DOT2_BASE + 32'(offset), 0);
  v.serial = needs_serial(v);
  push_insn(v);
endfunction

// A BF16 value whose products with others of its kind are exact FP32 values
function automatic bit [15:0] dot2_moderate();
  return {1'($urandom()), 8'($urandom_range(100, 154)), 7'($urandom())};
endfunction

// The high half of a random case: products around the smallest normal,
// zeros, subnormals, infinities and NaNs, or moderate values
function automatic bit [15:0] dot2_high();
  bit sign;
  sign = 1'($urandom());
  unique case ($urandom_range(5))
    0: return {sign, 8'($urandom_range(56, 72)), 7'($urandom())};
    1: return {sign, 15'd0};
    2: return {sign, 8'd0, 7'($urandom_range(1, 127))};
    3: return {sign, 8'hFF, ($urandom_range(1) == 0) ? 7'd0 : 7'($urandom_range(1, 127))};
    default: return dot2_moderate();
  endcase
endfunction

// The addend that cancels lo(a) x lo(b) exactly
function automatic bit [31:0] dot2_cancelling(bit [31:0] a, bit [31:0] b);
  return fm_fp_element(C0_VFMUL, 0, {a[15:0], 16'h0}, {b[15:0], 16'h0}, 0) ^ 32'h8000_0000;
endfunction

// vfdot2.vv and vfdot2.vx at LMUL 4 whose first step cancels exactly
function automatic void run_fp_dot2_cancel();
  bit [31:0] scalars[3];
  bit [31:0] a[$];
  bit [31:0] b[$];
  bit [31:0] c[$];

  // Directed .vv
  for (int row = 0; row < DOT2_CASES; row++) begin
    a.push_back(DOT2_CANCEL[row][0]);
    b.push_back(DOT2_CANCEL[row][1]);
    c.push_back(DOT2_CANCEL[row][2]);
  end
  dot2_load(8, 0, a);
  dot2_load(12, 'h100, b);
  dot2_load(16, 'h200, c);
  push_insn(make(custom0(C0_VFDOT2, 1'b1, 8, 12, 3'b000, 16), 2, 2, vlmax(2, 2), 0, 0, 0));
  push_check("vfdot2.vv whose first step cancels exactly");

  // Directed .vx, the rows of each scalar
  scalars = '{32'h3F80_3F80, 32'h1F80_3F80, 32'hA180_3FC0};
  foreach (scalars[pick]) begin
    a.delete();
    c.delete();
    for (int row = 0; row < DOT2_CASES; row++) begin
      if (DOT2_CANCEL[row][1] != scalars[pick]) continue;
      a.push_back(DOT2_CANCEL[row][0]);
      c.push_back(DOT2_CANCEL[row][2]);
    end
    dot2_load(8, 0, a);
    dot2_load(16, 'h200, c);
    push_insn(make(custom0(C0_VFDOT2, 1'b1, 8, 11, 3'b100, 16), 2, 2, vlmax(2, 2), 0,
                   scalars[pick], 0));
    push_check($sformatf("vfdot2.vx with x[rs1] = %08x whose first step cancels exactly",
                         scalars[pick]));
  end

  // Random .vv and .vx
  for (int round = 0; round < 4; round++) begin
    bit [31:0] scalar;
    bit vx;
    vx = round[0];
    scalar = {dot2_high(), dot2_moderate()};
    a.delete();
    b.delete();
    c.delete();
    for (int slot = 0; slot < vlmax(2, 2); slot++) begin
      a.push_back({dot2_high(), dot2_moderate()});
      b.push_back(vx ? scalar : {dot2_high(), dot2_moderate()});
      c.push_back(dot2_cancelling(a[slot], b[slot]));
    end
    dot2_load(8, 0, a);
    dot2_load(12, 'h100, b);
    dot2_load(16, 'h200, c);
    push_insn(make(custom0(C0_VFDOT2, 1'b1, 8, vx ? 11 : 12, vx ? 3'b100 : 3'b000, 16), 2, 2,
                   vlmax(2, 2), 0, scalar, 0));
    push_check($sformatf("random vfdot2.%s whose first step cancels exactly, round %0d",
                         vx ? "vx" : "vv", round));
  end
endfunction

// Chains through loads, the ALU, both multiply units and the NLU
function automatic void run_fp_chain();
  bit [31:0] base;
  base = LOCAL_BASE + 32'h1000 + 4 * $urandom_range(64);
  for (int round = 0; round < 4; round++) begin
    int lmul_log;
    int vl;
    lmul_log = round % 3;
    vl = vlmax(2, lmul_log) - ((round == 3) ? 3 : 0);
    fp_pool_fill();

    // Load, multiply, add, round to BF16, widen back with a shift, dot product, store
    push_insn(make(memory_insn(0, 0, 1, 0, 4, 8), 2, lmul_log, vl, 0, base, 0));
    push_insn(make(custom0(C0_VFMUL, 1'b1, 8, 16, 3'b000, 12), 2, lmul_log, vl, 0, 0, 0));
    push_insn(make(custom0(C0_VFADD, 1'b1, 12, 0, 3'b100, 12), 2, lmul_log, vl, 0, fp_value(), 0));
    push_insn(make(custom0(C0_VFCVT, 1'b1, 12, 0, 3'b010, 20), 2, lmul_log, vl, 0, 0, 0));
    push_insn(make(opv(6'b100101, 1'b1, 20, 16, OPIVI, 20), 2, lmul_log, vl, 0, 0, 0));
    push_insn(make(custom0(C0_VFDOT2, 1'b0, 20, 16, 3'b000, 24), 2, lmul_log, vl, 0, 0, 0));
    push_insn(make(memory_insn(1, 0, 1, 0, 4, 24), 2, lmul_log, vl, 0, base + 32'h200, 0));
    push_check($sformatf("FP chain through loads, ALU and both multiply units, round %0d", round));

    // NLU exponential into a multiply, conversion to E4M3, FP8 dot product
    push_insn(make(custom0(C0_VFEXP, 1'b1, 8, 0, 3'b100, 12), 2, lmul_log, vl, 0, fp_value(), 0));
    push_insn(make(custom0(C0_VFMUL, 1'b1, 12, 16, 3'b000, 20), 2, lmul_log, vl, 0, 0, 0));
    push_insn(make(custom0(C0_VFCVT, 1'b1, 20, 2, 3'b010, 12), 2, lmul_log, vl, 0, 0, 0));
    push_insn(make(custom0(C0_VFDOT4_E4M3, 1'b1, 12, 28, 3'b000, 24), 2, lmul_log, vl, 0, 0, 0));
    push_insn(make(custom0(C0_VFGELU, 1'b0, 24, 0, 3'b010, 24), 2, lmul_log, vl, 0, 0, 0));
    push_check($sformatf("FP chain through the NLU, round %0d", round));

    // Integer and FP operations alternating in the multiply pipe, on shared registers
    for (int step = 0; step < 12; step++) begin
      int vd;
      vd = 8 + 4 * (step % 3);
      case (step % 4)
        0: push_insn(make(opv(6'b100101, 1'b1, 16, 20, OPMVV, vd), 2, 0, vlmax(2, 0), 0, 0, 0));
        1: push_insn(make(custom0(C0_VFMACC, 1'b1, 16, 20, 3'b000, vd), 2, 0, vlmax(2, 0), 0, 0, 0));
        2: push_insn(make(custom0(6'h00, 1'b1, 16, 20, 3'b000, vd), 2, 0, vlmax(2, 0), 0, 0, 0));
        default:
        push_insn(make(custom0(C0_VFCVT, 1'b1, vd, 7, 3'b010, vd), 2, 0, vlmax(2, 0), 0, 0, 0));
      endcase
    end
    push_check($sformatf("integer and FP multiply-pipe operations interleaved, round %0d", round));

    // A conversion stream beside an exponential stream
    for (int step = 0; step < 8; step++) begin
      push_insn(make(custom0(C0_VFCVT, 1'b1, 8 + step % 4, step % 8, 3'b010, 16 + step % 4), 2, 0,
                     vlmax(2, 0), 0, 0, 0));
      push_insn(make(custom0(C0_VFEXP, 1'b1, 24 + step % 4, 0, 3'b100, 28 + step % 4), 2, 0,
                     vlmax(2, 0), 0, fp_value(), 0));
    end
    push_check($sformatf("conversions beside exponentials, round %0d", round));
  end
endfunction

// vfmul.vx at LMUL 8 chained into vmax.vx, with the bound of the integer
// requantize case: group g of the max issues at most two cycles after the
// multiply wrote it
task automatic run_fp_chain_timing();
  localparam int GROUPS = 16;
  int late;
  drain();
  fp_pool_fill();
  push_check("FP values for the chaining bound");
  drain();
  push_insn(make(custom0(C0_VFMUL, 1'b1, 16, 10, 3'b100, 8), 2, 3, vlmax(2, 3), 0, 32'h3FC0_0000, 0
            ));
  push_insn(make(opv(6'b000111, 1'b1, 8, 0, OPIVX, 8), 2, 3, vlmax(2, 3), 0, 0, 0));
  watch_issues(GROUPS, GROUPS);
  push_check("vfmul.vx chained into vmax.vx");
  if (alu_issues.size() == GROUPS && mul_issues.size() == GROUPS) begin
    late = 0;
    foreach (alu_issues[group]) begin
      if (alu_issues[group] > mul_issues[group] + fm_vector_pkg::MUL_WRITE_DELAY + 2) late++;
    end
    check(late == 0 && alu_port_waits <= 1, $sformatf(
          "vmax.vx runs at most one cycle behind its chaining bound after vfmul.vx (%0d late groups, %0d port waits)",
          late, alu_port_waits));
  end else begin
    check(0, $sformatf("vfmul.vx and vmax.vx: %0d and %0d groups issued", mul_issues.size(),
                       alu_issues.size()));
  end
  drain();
endtask

// FP instructions mixed with integer ones and memory accesses on few registers
function automatic void run_fp_random(int length, string name);
  pool_low  = 8;
  pool_high = 31;
  for (int step = 0; step < length; step++) begin
    int pick;
    if (step % 60 == 0) fp_pool_fill();
    pick = $urandom_range(9);
    if (pick < 6) begin
      random_fp_op($urandom_range(FP_KINDS - 1));
    end else begin
      int ops[$] = '{0, 1, 7, 10, 12, 13, 14, 19, 44, 47, 48, 49, 50, 56, 57};
      random_op(ops[$urandom_range(ops.size() - 1)]);
    end
    if (step % 40 == 39) push_check($sformatf("%s step %0d", name, step));
  end
  push_check(name);
  pool_low  = 0;
  pool_high = 31;
endfunction

task automatic run_fp();
  drain();
  run_fp_sweep();
  run_fp_directed();
  run_fp_dot2_cancel();
  drain();
  run_fp_chain();
  drain();
  run_fp_chain_timing();
  run_fp_random(300, "FP random");
  drain();
  stall_percent = 50;
  run_fp_random(150, "FP random with contention");
  drain();
  stall_percent = 20;
endtask
