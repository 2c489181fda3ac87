// Floating-point reductions against the model's fm_fp_reduce

localparam bit [31:0] FP_REDUCE_BASE = LOCAL_BASE + 32'h3000;

// Value mixes of the operand tables
localparam int MIX_NORMAL = 0;
localparam int MIX_CANCEL = 1;
localparam int MIX_TINY = 2;
localparam int MIX_SPECIAL = 3;
localparam int MIXES = 4;

// An FP32 operand of the mix: normal values over a few binades, pairs that
// cancel exactly, values near the smallest normal, or every class
function automatic bit [31:0] fp_operand(int mix, bit [31:0] previous);
  bit sign;
  int kind;
  sign = 1'($urandom_range(1));
  kind = $urandom_range(99);
  unique case (mix)
    MIX_NORMAL: return {sign, 8'($urandom_range(120, 134)), 23'($urandom())};
    MIX_CANCEL: begin
      if (kind < 40) return previous ^ 32'h8000_0000;
      return {sign, 8'($urandom_range(125, 129)), 23'($urandom())};
    end
    MIX_TINY: begin
      if (kind < 10) return {sign, 8'd0, 23'($urandom())};
      return {sign, 8'($urandom_range(1, 3)), 23'($urandom())};
    end
    default: begin
      if (kind < 40) return {sign, 8'($urandom_range(120, 134)), 23'($urandom())};
      if (kind < 50) return {sign, 31'd0};
      if (kind < 60) return {sign, 8'd0, 23'($urandom_range(1, 23'h7F_FFFF))};
      if (kind < 70) return {sign, 8'hFE, 23'($urandom())};
      if (kind < 76) return {sign, 8'hFF, 23'd0};
      if (kind < 80) return {sign, 8'hFF, 23'($urandom_range(1, 23'h7F_FFFF))};
      if (kind < 85) return 32'h7FC0_0000;
      return {sign, 8'($urandom_range(1, 254)), 23'($urandom())};
    end
  endcase
endfunction

// Fill a register group with operands through a unit-stride load
function automatic void fp_fill(int vreg, int lmul_log, int mix, int offset);
  tb_entry table_entry;
  bit [31:0] value;
  vinsn_t v;
  value = 32'h3F80_0000;
  table_entry = new_table(FP_REDUCE_BASE + 32'(offset), 4);
  for (int slot = 0; slot < vlmax(2, lmul_log); slot++) begin
    value = fp_operand(mix, value);
    table_entry.values.push_back(value);
  end
  v = make(memory_insn(0, 0, 1, 0, 4, vreg), 2, lmul_log, vlmax(2, lmul_log), 0,
           FP_REDUCE_BASE + 32'(offset), 0);
  v.serial = needs_serial(v);
  push_insn(v);
endfunction

// A random mask in v0 from the random part of the local memory
function automatic void fp_random_mask();
  vinsn_t v;
  v = make(memory_insn(0, 0, 1, 0, 4, 0), 2, 0, vlmax(2, 0), 0,
           LOCAL_BASE + 32'h0400 + 32'(4 * $urandom_range(64)), 0);
  v.serial = needs_serial(v);
  push_insn(v);
endfunction

function automatic vinsn_t fp_reduction(bit [5:0] funct6, bit masked, int vd, int vs2, int vs1,
                                        int lmul_log, int vl, int vstart);
  return make(custom0(funct6, !masked, vs2, vs1, 3'b000, vd), 2, lmul_log, vl, vstart, 0, 0);
endfunction

// Each reduction at every LMUL and value mix, masked or not, with a short
// vl or a vstart now and then
function automatic void run_fp_reduce_sweep();
  bit [5:0] codes[3];
  codes = '{C0_VFREDSUM, C0_VFREDMAX, C0_VFREDMIN};
  for (int code = 0; code < 3; code++) begin
    for (int lmul_log = 0; lmul_log < 4; lmul_log++) begin
      for (int mix = 0; mix < MIXES; mix++) begin
        for (int masked = 0; masked < 2; masked++) begin
          int max;
          int vl;
          int vstart;
          max = vlmax(2, lmul_log);
          vl = max;
          vstart = 0;
          if ((mix + masked) % 2 == 1) vl = $urandom_range(1, max);
          if (mix == MIX_TINY && masked == 0 && vl > 1) vstart = $urandom_range(1, vl - 1);
          fp_fill(8, lmul_log, mix, 0);
          fp_fill(16, 0, mix, 256);
          if (masked) fp_random_mask();
          push_insn(fp_reduction(codes[code], masked[0], 20 + code, 8, 16, lmul_log, vl, vstart));
          push_check($sformatf("funct6 %02x lmul %0d mix %0d masked %0d vl %0d vstart %0d",
                               codes[code], 1 << lmul_log, mix, masked, vl, vstart));
        end
      end
    end
  end
endfunction

// Reductions right behind each other: independent, into one vd, and read by the next
function automatic void run_fp_reduce_back_to_back();
  for (int round = 0; round < 8; round++) begin
    int lmul_log;
    lmul_log = round % 4;
    fp_fill(8, lmul_log, round % MIXES, 0);
    fp_fill(16, 0, MIX_NORMAL, 256);
    fp_fill(17, 0, MIX_SPECIAL, 320);
    fp_random_mask();
    push_insn(fp_reduction(C0_VFREDSUM, 1'b0, 20, 8, 16, lmul_log, vlmax(2, lmul_log), 0));
    push_insn(fp_reduction(C0_VFREDSUM, 1'b1, 21, 8, 17, lmul_log, vlmax(2, lmul_log), 0));
    push_insn(fp_reduction(C0_VFREDMAX, 1'b0, 22, 8, 16, lmul_log, vlmax(2, lmul_log), 0));
    push_insn(fp_reduction(C0_VFREDSUM, 1'b0, 23, 8, 17, 0, $urandom_range(1, vlmax(2, 0)), 0));
    push_insn(fp_reduction(C0_VFREDMIN, 1'b1, 20, 8, 16, lmul_log, vlmax(2, lmul_log), 0));
    push_insn(fp_reduction(C0_VFREDSUM, 1'b0, 20, 8, 20, lmul_log, vlmax(2, lmul_log), 0));
    push_insn(fp_reduction(C0_VFREDSUM, 1'b0, 24, 20, 21, 0, 1, 0));
    push_insn(make(opv(6'b000000, 1'b1, 24, 22, OPIVV, 25), 2, 0, vlmax(2, 0), 0, 0, 0));
    push_insn(fp_reduction(C0_VFREDSUM, 1'b0, 26, 8, 16, lmul_log, vlmax(2, lmul_log), 0));
    push_insn(make(opv(6'b000111, 1'b1, 8, 16, OPMVV, 27), 2, lmul_log, vlmax(2, lmul_log), 0, 0,
                   0));
    push_check($sformatf("back-to-back floating-point reductions, round %0d", round));
  end
endfunction

// Reductions while an ALU, a multiply, an NLU instruction and a load are in flight
function automatic void run_fp_reduce_beside_pipes();
  for (int round = 0; round < 8; round++) begin
    int lmul_log;
    vinsn_t load;
    lmul_log = round % 3;
    fp_fill(8, lmul_log, round % MIXES, 0);
    fp_fill(16, 0, MIX_NORMAL, 256);
    if (round % 2 == 1) fp_random_mask();
    push_insn(make(opv(6'b100101, 1'b1, 28, 24, OPMVV, 28), 2, 2, vlmax(2, 2), 0, 0, 0));
    push_insn(make(opv(6'b000000, 1'b1, 12, 13, OPIVV, 14), 2, 0, vlmax(2, 0), 0, 0, 0));
    push_insn(make(custom0(6'b010000, 1'b1, 18, 10, 3'b100, 19), 1, 0, vlmax(1, 0), 0, 0, 0));
    load = make(memory_insn(0, 0, 1, 0, 4, 4), 2, 2, vlmax(2, 2), 0, LOCAL_BASE + 32'h1000, 0);
    load.serial = needs_serial(load);
    push_insn(load);
    push_insn(fp_reduction(C0_VFREDSUM, round % 2 == 1, 20, 8, 16, lmul_log, vlmax(2, lmul_log),
                           0));
    push_insn(fp_reduction(C0_VFREDMAX, round % 2 == 1, 21, 8, 16, lmul_log, vlmax(2, lmul_log),
                           0));
    push_insn(make(opv(6'b000000, 1'b1, 12, 13, OPIVV, 15), 2, 0, vlmax(2, 0), 0, 0, 0));
    push_insn(fp_reduction(C0_VFREDMIN, 1'b0, 22, 8, 16, lmul_log, vlmax(2, lmul_log), 0));
    push_insn(fp_reduction(C0_VFREDSUM, 1'b0, 23, 8, 16, lmul_log, vlmax(2, lmul_log), 0));
    push_check($sformatf("floating-point reductions beside the other pipes, round %0d", round));
  end
endfunction

// Cycles from the issue of the last group of a lone vfredsum.vs to its write
// of vd, which the package gives as fsum_write_delay
task automatic run_fp_reduce_latency();
  localparam int EXPECTED = fm_vector_pkg::fsum_write_delay(LANES);
  for (int lmul_log = 0; lmul_log < 4; lmul_log++) begin
    longint last_issue;
    longint written;
    drain();
    fp_fill(8, lmul_log, MIX_NORMAL, 0);
    fp_fill(16, 0, MIX_NORMAL, 256);
    drain();
    push_insn(fp_reduction(C0_VFREDSUM, 1'b0, 20, 8, 16, lmul_log, vlmax(2, lmul_log), 0));
    last_issue = -1;
    written = -1;
    for (int waited = 0; waited < 400 && written < 0; waited++) begin
      @(negedge clk);
      if (dut.alu_issue.valid) last_issue = cycle;
      if (dut.alu_scalar_write.bits != '0) written = cycle;
    end
    push_check($sformatf("lone vfredsum.vs at LMUL %0d", 1 << lmul_log));
    $display("vfredsum.vs latency: LMUL %0d, %0d cycles from the last group to the write",
             1 << lmul_log, written - last_issue);
    check(written - last_issue == EXPECTED, $sformatf(
          "vfredsum.vs at LMUL %0d writes %0d cycles after its last group (%0d)", 1 << lmul_log,
          written - last_issue, EXPECTED));
  end
  drain();
endtask

// Issue two ALU instructions on an idle unit and return the cycles from the
// last group of the first to the first group of the second, or -1 when not
// every group issued
task automatic alu_follow_gap(vinsn_t first, int first_groups, vinsn_t second, int second_groups,
                              string name, output longint gap);
  drain();
  push_insn(first);
  push_insn(second);
  watch_issues(first_groups + second_groups, 0);
  push_check(name);
  gap = -1;
  if (alu_issues.size() == first_groups + second_groups) begin
    gap = alu_issues[first_groups] - alu_issues[first_groups-1];
  end
  check(gap > 0, $sformatf("%s: %0d of %0d ALU groups issued", name, alu_issues.size(),
                           first_groups + second_groups));
  $display("ALU spacing: %s, first group %0d cycles after the last one before it", name, gap);
endtask

// What follows a vfredsum.vs in the ALU. An ordinary ALU instruction does not
// wait for the sum, so it follows it as closely as it follows a vadd.vv of as
// many groups. A reduction waits at least 5 cycles, and a second vfredsum.vs
// also at least 2 x LANES.
task automatic run_fp_reduce_spacing();
  for (int lmul_log = 0; lmul_log < 4; lmul_log++) begin
    int groups;
    vinsn_t sum;
    vinsn_t leader;
    vinsn_t follower;
    longint gap;
    longint reference;
    groups = 2 << lmul_log;
    sum = fp_reduction(C0_VFREDSUM, 1'b0, 20, 8, 16, lmul_log, vlmax(2, lmul_log), 0);
    leader = make(opv(6'b000000, 1'b1, 8, 0, OPIVV, 16), 2, lmul_log, vlmax(2, lmul_log), 0, 0, 0);
    for (int follower_lmul = 0; follower_lmul < 4; follower_lmul += 3) begin
      int follower_groups;
      follower_groups = 2 << follower_lmul;
      follower = make(opv(6'b000000, 1'b1, 8, 0, OPIVV, 24), 2, follower_lmul,
                      vlmax(2, follower_lmul), 0, 0, 0);
      drain();
      fp_fill(8, 3, MIX_NORMAL, 0);
      push_check("operands of the ALU spacing");
      alu_follow_gap(leader, groups, follower, follower_groups, $sformatf(
                     "vadd.vv at LMUL %0d behind vadd.vv at LMUL %0d", 1 << follower_lmul,
                     1 << lmul_log), reference);
      fp_fill(16, 0, MIX_NORMAL, 256);
      push_check("operands of the ALU spacing");
      alu_follow_gap(sum, groups, follower, follower_groups, $sformatf(
                     "vadd.vv at LMUL %0d behind vfredsum.vs at LMUL %0d", 1 << follower_lmul,
                     1 << lmul_log), gap);
      check(gap > 0 && gap <= reference, $sformatf(
            "vadd.vv at LMUL %0d starts %0d cycles after the last group of vfredsum.vs at LMUL %0d, %0d after a vadd.vv",
            1 << follower_lmul, gap, 1 << lmul_log, reference));
    end

    follower = make(opv(6'b000000, 1'b1, 8, 16, OPMVV, 21), 2, lmul_log, vlmax(2, lmul_log), 0, 0,
                    0);
    alu_follow_gap(sum, groups, follower, groups, $sformatf(
                   "vredsum.vs behind vfredsum.vs at LMUL %0d", 1 << lmul_log), gap);
    check(gap >= 5, $sformatf(
          "vredsum.vs starts %0d cycles after the last group of vfredsum.vs at LMUL %0d", gap,
          1 << lmul_log));
    follower = fp_reduction(C0_VFREDMAX, 1'b0, 22, 8, 16, lmul_log, vlmax(2, lmul_log), 0);
    alu_follow_gap(sum, groups, follower, groups, $sformatf(
                   "vfredmax.vs behind vfredsum.vs at LMUL %0d", 1 << lmul_log), gap);
    check(gap >= 5, $sformatf(
          "vfredmax.vs starts %0d cycles after the last group of vfredsum.vs at LMUL %0d", gap,
          1 << lmul_log));
    follower = fp_reduction(C0_VFREDSUM, 1'b0, 23, 8, 16, lmul_log, vlmax(2, lmul_log), 0);
    alu_follow_gap(sum, groups, follower, groups, $sformatf(
                   "vfredsum.vs behind vfredsum.vs at LMUL %0d", 1 << lmul_log), gap);
    check(gap >= 5 && gap >= 2 * LANES, $sformatf(
          "vfredsum.vs starts %0d cycles after the last group of vfredsum.vs at LMUL %0d (%0d)",
          gap, 1 << lmul_log, 2 * LANES));
  end
  drain();
endtask

// vfredsum.vs beside back-to-back dot products that outlast its write delay.
// The sum books its write further ahead than any other pipe books W1, so it
// keeps its own cycle and a dot product that meets it waits one cycle.
task automatic run_fp_reduce_beside_dots();
  localparam int DOTS = 48;
  localparam int EXPECTED = fm_vector_pkg::fsum_write_delay(LANES);
  int late_writes;
  late_writes = 0;
  for (int lmul_log = 0; lmul_log < 3; lmul_log++) begin
    for (int last_bank = 0; last_bank < 2; last_bank++) begin
      int groups;
      int vl;
      groups = (2 << lmul_log) - (last_bank ? 0 : 1);
      vl = vlmax(2, lmul_log) - (last_bank ? 0 : LANES);
      drain();
      fp_fill(16, lmul_log, MIX_NORMAL, 0);
      fp_fill(9, 0, MIX_NORMAL, 256);
      drain();
      fork
        begin
          longint last_issue;
          bit written;
          last_issue = -1;
          written = 1'b0;
          for (int waited = 0; waited < 300; waited++) begin
            @(negedge clk);
            if (dut.alu_issue.valid) last_issue = cycle;
            if (dut.alu_scalar_write.bits != '0) begin
              written = 1'b1;
              if (cycle - last_issue != EXPECTED) late_writes++;
            end
          end
          if (!written) late_writes++;
        end
        begin
          for (int step = 0; step < DOTS; step++) begin
            push_insn(make(custom0(6'b000000, 1'b1, 1 + step % 3, 4 + step % 3, 3'b000,
                                   24 + step % 8), 2, 0, VLENB / 4, 0, 0, 0));
            if (step == 1) push_insn(fp_reduction(C0_VFREDSUM, 1'b0, 8, 16, 9, lmul_log, vl, 0));
          end
          watch_issues(groups, 2 * DOTS);
        end
      join
      push_check($sformatf(
                 "vfredsum.vs at LMUL %0d with its last group in bank %0d beside dot products",
                 1 << lmul_log, last_bank));
      check(alu_issues.size() == groups && alu_port_waits <= 1, $sformatf(
            "vfredsum.vs at LMUL %0d, last group in bank %0d, beside dot products: %0d of %0d groups, %0d port waits",
            1 << lmul_log, last_bank, alu_issues.size(), groups, alu_port_waits));
    end
  end
  check(late_writes == 0, $sformatf(
        "vfredsum.vs results not written in their booked cycle: %0d", late_writes));
  drain();
endtask

// The specification's example: 2^24, 1, 1, 1, -2^24, 1 and vs1[0] = 0.5 sum
// to 3.5 with two lanes
task automatic run_fp_reduce_example();
  tb_entry table_entry;
  vinsn_t v;
  table_entry = new_table(FP_REDUCE_BASE, 4);
  table_entry.values = '{32'h4B80_0000, 32'h3F80_0000, 32'h3F80_0000, 32'h3F80_0000, 32'hCB80_0000,
                         32'h3F80_0000, 32'h3F00_0000};
  v = make(memory_insn(0, 0, 1, 0, 4, 8), 2, 0, 6, 0, FP_REDUCE_BASE, 0);
  v.serial = needs_serial(v);
  push_insn(v);
  v = make(memory_insn(0, 0, 1, 0, 4, 16), 2, 0, 1, 0, FP_REDUCE_BASE + 32'd24, 0);
  v.serial = needs_serial(v);
  push_insn(v);
  push_insn(fp_reduction(C0_VFREDSUM, 1'b0, 20, 8, 16, 0, 6, 0));
  push_check("vfredsum.vs example of the specification");
  drain();
  if (LANES == 2) begin
    check(lane_vrf[0][40] == 32'h4060_0000, $sformatf(
          "vfredsum.vs example gives 3.5 with two lanes (%08x)", lane_vrf[0][40]));
  end
endtask

task automatic run_fp_reduce();
  run_fp_reduce_example();
  run_fp_reduce_sweep();
  drain();
  run_fp_reduce_back_to_back();
  drain();
  run_fp_reduce_beside_pipes();
  drain();
  run_fp_reduce_latency();
  run_fp_reduce_spacing();
  run_fp_reduce_beside_dots();
endtask
