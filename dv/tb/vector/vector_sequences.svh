// Instruction encodings, random generation and the test sequences

localparam bit [2:0] OPIVV = 3'b000;
localparam bit [2:0] OPMVV = 3'b010;
localparam bit [2:0] OPIVI = 3'b011;
localparam bit [2:0] OPIVX = 3'b100;
localparam bit [2:0] OPMVX = 3'b110;

function automatic bit [31:0] opv(bit [5:0] funct6, bit vm, int vs2, int vs1, bit [2:0] funct3,
                                  int vd);
  return {funct6, vm, 5'(vs2), 5'(vs1), funct3, 5'(vd), 7'h57};
endfunction

function automatic bit [31:0] custom0(bit [5:0] funct6, bit vm, int vs2, int vs1, bit [2:0] funct3,
                                      int vd);
  return {funct6, vm, 5'(vs2), 5'(vs1), funct3, 5'(vd), 7'h0B};
endfunction

function automatic bit [2:0] width_code(int bytes);
  return (bytes == 1) ? 3'b000 : (bytes == 2) ? 3'b101 : 3'b110;
endfunction

function automatic bit [31:0] memory_insn(bit store, int mop, bit vm, int field, int bytes, int vd);
  return {
    3'b000, 1'b0, 2'(mop), vm, 5'(field), 5'd10, width_code(bytes), 5'(vd), store ? 7'h27 : 7'h07
  };
endfunction

function automatic vinsn_t make(bit [31:0] insn, int sew_log, int lmul_log, int vl, int vstart,
                                bit [31:0] rs1, bit [31:0] rs2);
  vinsn_t v;
  v = '0;
  v.insn = insn;
  v.rs1 = rs1;
  v.rs2 = rs2;
  v.vl = VL_W'(vl);
  v.vtype.vsew = 3'(sew_log);
  v.vtype.vlmul = 3'(lmul_log);
  v.vstart = VSTART_W'(vstart);
  return v;
endfunction

function automatic int vlmax(int sew_log, int lmul_log);
  return (VLENB << lmul_log) >> sew_log;
endfunction

// PMP changes wait until the queued work is done
task automatic set_pmp(bit [3:0][7:0] cfg, bit [3:0][31:0] addr, bit user);
  drain();
  pmp_cfg   = cfg;
  pmp_addr  = addr;
  priv_user = user;
  for (int entry = 0; entry < 4; entry++) begin
    model.pmp_cfg[entry]  = cfg[entry];
    model.pmp_addr[entry] = addr[entry];
  end
  model.priv_user = user;
endtask

// The core's choice between the fast path and serial execution
function automatic bit needs_serial(vinsn_t v);
  int mop;
  int eew;
  int evl;
  bit masked;
  mop = v.insn[27:26];
  if (mop == 1 || mop == 3) return 1'b1;
  eew = (v.insn[14:12] == 3'b101) ? 2 : (v.insn[14:12] == 3'b110) ? 4 : 1;
  evl = v.vl;
  masked = !v.insn[25];
  if (mop == 0 && v.insn[24:20] == 5'b01011) begin
    eew = 1;
    evl = (v.vl + 7) / 8;
    masked = 0;
  end
  if (mop == 2 && (v.rs2 % eew) != 0) return 1'b1;
  for (int index = 0; index < evl; index++) begin
    bit [31:0] addr;
    addr = (mop == 2) ? v.rs1 + index * v.rs2 : v.rs1 + index * eew;
    if ((addr % eew) != 0 || model.route(addr) != 0 || !model.pmp_allows(addr, v.insn[5])) begin
      return 1'b1;
    end
  end
  return priv_user;
endfunction

// Register groups that do not overlap, the first avoiding v0 when asked
function automatic void pick_groups(int group, bit avoid_v0, int count, ref int regs[3],
                                    input int pool_low = 0, input int pool_high = 31);
  int candidates[$];
  for (int base = 0; base < 32; base += group) begin
    if (base >= pool_low && base + group - 1 <= pool_high) candidates.push_back(base);
  end
  if (candidates.size() < count + (avoid_v0 ? 1 : 0)) begin
    candidates.delete();
    for (int base = 0; base < 32; base += group) candidates.push_back(base);
  end
  candidates.shuffle();
  if (avoid_v0) begin
    foreach (candidates[position]) begin
      if (candidates[position] == 0) begin
        candidates.delete(position);
        candidates.push_back(0);
        break;
      end
    end
  end
  for (int slot = 0; slot < 3; slot++) regs[slot] = candidates[slot%candidates.size()];
endfunction

int pool_low = 0;
int pool_high = 31;
bit allow_vstart = 1'b1;
bit allow_remote = 1'b0;

// One random instruction of kind `op` (see the list in run_random)
function automatic void random_op(int op, int sew_log_in = -1, int lmul_log_in = -1,
                                  int masked_in = -1, int vstart_in = -1);
  int sew_log;
  int lmul_log;
  int vl;
  int vstart;
  bit masked;
  int regs[3];
  bit [31:0] rs1;
  bit [31:0] insn;
  vinsn_t v;
  int max;

  sew_log  = (sew_log_in >= 0) ? sew_log_in : $urandom_range(2);
  lmul_log = (lmul_log_in >= 0) ? lmul_log_in : $urandom_range(3);
  masked   = (masked_in >= 0) ? masked_in[0] : $urandom_range(1);
  if (op == 30 || op == 31) sew_log = (sew_log > 1) ? $urandom_range(1) : sew_log;
  if (op inside {[48 : 50], 52}) sew_log = 2;
  if (op inside {51, 53, 54, 55}) sew_log = 1;
  max = vlmax(sew_log, lmul_log);
  vl = ($urandom_range(3) == 0) ? $urandom_range(max) : max;
  vstart = 0;
  if (allow_vstart && vl > 0 && $urandom_range(3) == 0) vstart = $urandom_range(vl - 1);
  if (vstart_in >= 0) vstart = (vl > 0) ? vstart_in % vl : 0;
  rs1 = $urandom();
  pick_groups(1 << lmul_log, masked, 3, regs, pool_low, pool_high);

  if (op <= 13) begin
    bit [5:0] funct6;
    bit [2:0] funct3;
    int form;
    case (op)
      0: funct6 = 6'b000000;
      1: funct6 = 6'b000010;
      2: funct6 = 6'b000011;
      3: funct6 = 6'b000100;
      4: funct6 = 6'b000101;
      5: funct6 = 6'b000110;
      6: funct6 = 6'b000111;
      7: funct6 = 6'b001001;
      8: funct6 = 6'b001010;
      9: funct6 = 6'b001011;
      10: funct6 = 6'b100101;
      11: funct6 = 6'b101000;
      12: funct6 = 6'b101001;
      default: funct6 = 6'b010111;
    endcase
    form = $urandom_range(2);
    if (op == 1 || (op >= 3 && op <= 6)) form = $urandom_range(1);
    if (op == 2) form = 1 + $urandom_range(1);
    funct3 = (form == 0) ? OPIVV : (form == 1) ? OPIVX : OPIVI;
    if (op == 13 && !masked) regs[1] = 0;
    insn = opv(funct6, !masked, regs[1], regs[2], funct3, regs[0]);
    if (funct3 == OPIVI) insn[19:15] = 5'($urandom());
    v = make(insn, sew_log, lmul_log, vl, vstart, rs1, 0);
  end else if (op <= 21) begin
    bit [5:0] funct6;
    bit [2:0] funct3;
    funct6 = 6'b011000 + 6'(op - 14);
    funct3 = OPIVV;
    if (op == 20 || op == 21) funct3 = $urandom_range(1) ? OPIVX : OPIVI;
    else if (op == 16 || op == 17) funct3 = $urandom_range(1) ? OPIVX : OPIVV;
    else funct3 = ($urandom_range(2) == 0) ? OPIVV : ($urandom_range(1) ? OPIVX : OPIVI);
    insn = opv(funct6, !masked, regs[1], regs[2], funct3, mask_destination(regs, lmul_log, masked));
    if (funct3 == OPIVI) insn[19:15] = 5'($urandom());
    v = make(insn, sew_log, lmul_log, vl, vstart, rs1, 0);
  end else if (op <= 31) begin
    bit [5:0] funct6;
    int vd;
    int vs1;
    vd  = $urandom_range(31);
    vs1 = $urandom_range(31);
    if (op <= 29) insn = opv(6'(op - 22), !masked, regs[1], vs1, OPMVV, vd);
    else insn = opv((op == 30) ? 6'b110000 : 6'b110001, !masked, regs[1], vs1, OPIVV, vd);
    v = make(insn, sew_log, lmul_log, vl, 0, rs1, 0);
  end else if (op <= 39) begin
    v = make(
        opv(
            6'b011000 + 6'(op - 32),
            1'b1,
            $urandom_range(
                31
            ),
            $urandom_range(
                31
            ),
            OPMVV,
            $urandom_range(
                31)
        ),
        sew_log,
        lmul_log,
        vl,
        vstart,
        rs1,
        0
    );
  end else if (op <= 43) begin
    case (op)
      40:
      v = make(
          opv(
              6'b010000, !masked, $urandom_range(31), 5'b10000, OPMVV, 0
          ),
          sew_log,
          lmul_log,
          vl,
          0,
          rs1,
          0
      );
      41:
      v = make(
          opv(
              6'b010000, !masked, $urandom_range(31), 5'b10001, OPMVV, 0
          ),
          sew_log,
          lmul_log,
          vl,
          0,
          rs1,
          0
      );
      42:
      v = make(opv(6'b010000, 1'b1, $urandom_range(31), 0, OPMVV, 0), sew_log, lmul_log, vl, 0, rs1,
               0);
      default:
      v = make(opv(6'b010000, 1'b1, 0, 0, OPMVX, $urandom_range(31)), sew_log, lmul_log, vl, 0, rs1,
               0);
    endcase
    v.scalar_result = (op != 43);
  end else if (op <= 47) begin
    bit [5:0] funct6;
    funct6 = (op == 44) ? 6'b100101 : (op == 45) ? 6'b100111 : (op == 46) ? 6'b100100 : 6'b101101;
    insn = opv(funct6, !masked, regs[1], regs[2], $urandom_range(1) ? OPMVV : OPMVX, regs[0]);
    v = make(insn, sew_log, lmul_log, vl, vstart, rs1, 0);
  end else if (op <= 50) begin
    bit [2:0] funct3;
    funct3 = (op == 50 || $urandom_range(1)) ? 3'b100 : 3'b000;
    insn = custom0(6'(op - 48), !masked, regs[1], regs[2], funct3, regs[0]);
    v = make(insn, 2, lmul_log, vl, vstart, rs1, 0);
  end else if (op <= 55) begin
    bit [5:0] funct6;
    funct6 = 6'b010000 + 6'(op - 51);
    insn = custom0(funct6, !masked, regs[1], 0, (op == 52 || op == 55) ? 3'b010 : 3'b100, regs[0]);
    if (op == 51) rs1 = {16'd0, 16'($urandom_range(16'h7FFF))};
    if (op == 53) rs1 = $urandom_range(1, 32'h00FF_FFFF);
    v = make(insn, sew_log, lmul_log, vl, vstart, rs1, 0);
  end else begin
    random_memory(op, sew_log, lmul_log, vl, vstart, masked, regs);
    return;
  end
  push_insn(v);
endfunction

// Compare destinations are single registers outside the sources
function automatic int mask_destination(int regs[3], int lmul_log, bit masked);
  int group;
  group = 1 << lmul_log;
  for (int attempt = 0; attempt < 64; attempt++) begin
    int candidate;
    candidate = $urandom_range(31);
    if (masked && candidate == 0) continue;
    if (candidate >= regs[1] && candidate < regs[1] + group) continue;
    if (candidate >= regs[2] && candidate < regs[2] + group) continue;
    return candidate;
  end
  return 31;
endfunction

function automatic void random_memory(int op, int sew_log, int lmul_log, int vl, int vstart,
                                      bit masked, int regs[3]);
  bit store;
  int eew;
  int emul_log;
  int mop;
  bit [31:0] base;
  bit [31:0] stride;
  vinsn_t v;
  int field;
  store = $urandom_range(1);
  eew = 1 << $urandom_range(2);
  mop = (op == 56) ? 0 : (op == 57) ? 2 : (op == 58) ? 1 : (op == 59) ? 3 : 0;
  field = 0;
  stride = 0;
  if (mop == 0 || mop == 2) begin
    emul_log = lmul_log + $clog2(eew) - sew_log;
    if (emul_log > 3) begin
      eew = 1 << sew_log;
      emul_log = lmul_log;
    end
    if (emul_log < 0) emul_log = 0;
  end else begin
    emul_log = lmul_log + $clog2(eew) - sew_log;
    if (emul_log > 3) begin
      eew = 1 << sew_log;
      emul_log = lmul_log;
    end
    if (emul_log < 0) emul_log = 0;
  end
  if (op == 60) begin
    masked = 0;
    field = 5'b01011;
    eew = 1;
    emul_log = 0;
  end

  // Data and index groups must not overlap
  begin
    int group;
    group = 1 << ((emul_log > lmul_log) ? emul_log : lmul_log);
    pick_groups(group, masked, 3, regs, pool_low, pool_high);
  end

  base = LOCAL_BASE + 32'h1000 + ($urandom_range(32'h800) & ~32'(eew - 1));
  if (allow_remote && $urandom_range(3) == 0) begin
    case ($urandom_range(
        2
    ))
      0: base = REMOTE_BASE + ($urandom_range(32'h400) & ~32'(eew - 1));
      1: base = L2_WINDOW + ($urandom_range(32'h400) & ~32'(eew - 1));
      default: base = DRAM_WINDOW + ($urandom_range(32'h400) & ~32'(eew - 1));
    endcase
  end
  if (mop == 2) begin
    int sew_bytes;
    sew_bytes = 1 << sew_log;
    stride = 32'($signed($urandom_range(16)) - 8) * 32'(eew);
    if ($urandom_range(4) == 0) stride = BANKS * 4;
    // Elements of one strided store are written in any order, so none may share a byte
    if (store && stride == 0) stride = eew;
    base = base + 32'h400;
  end

  if (mop == 1 || mop == 3) begin
    // Indices come from a table of distinct offsets loaded first
    int index_sew_log;
    int count;
    bit [31:0] table_base;
    index_sew_log = $clog2(eew);
    count = vlmax(sew_log, lmul_log);
    table_base = LOCAL_BASE + 32'h3000;
    begin
      int offsets[$];
      int limit;
      int data_bytes;
      tb_entry index_table;
      data_bytes = 1 << sew_log;
      limit = (eew == 1) ? 256 / data_bytes : 1024 / data_bytes;
      for (int slot = 0; slot < limit; slot++) offsets.push_back(slot * data_bytes);
      offsets.shuffle();
      index_table = new_table(table_base, eew);
      for (int slot = 0; slot < count; slot++) begin
        bit [31:0] value;
        value = (store && mop == 3 && $urandom_range(3) == 0) ? 0 : offsets[slot%offsets.size()];
        index_table.values.push_back(value);
      end
    end
    v = make(memory_insn(0, 0, 1, 0, eew, regs[2]), index_sew_log, emul_log, count, 0, table_base,
             0);
    v.serial = needs_serial(v);
    push_insn(v);
    field = regs[2];
    if (store && mop == 1 && count > ((eew == 1) ? 256 >> sew_log : 1024 >> sew_log)) mop = 3;
    v = make(
        memory_insn(
            store, mop, !masked, field, eew, regs[0]
        ),
        sew_log,
        lmul_log,
        vl,
        vstart,
        base,
        0
    );
  end else begin
    v = make(
        memory_insn(
            store, mop, !masked, field, eew, regs[0]
        ),
        sew_log,
        lmul_log,
        vl,
        vstart,
        base,
        stride
    );
  end
  v.serial = needs_serial(v);
  if (!v.serial && $urandom_range(9) == 0) v.serial = 1'b1;
  push_insn(v);
endfunction

// Every instruction kind at every SEW and LMUL, masked or not, with and without vstart
function automatic void run_sweep();
  int count;
  int first;
  int last;
  count = 0;
  if (!$value$plusargs("from=%d", first)) first = 0;
  if (!$value$plusargs("to=%d", last)) last = 60;
  for (int op = first; op <= last; op++) begin
    for (int sew_log = 0; sew_log < 3; sew_log++) begin
      for (int lmul_log = 0; lmul_log < 4; lmul_log++) begin
        for (int masked = 0; masked < 2; masked++) begin
          random_op(op, sew_log, lmul_log, masked, (count % 3 == 0) ? $urandom_range(200) + 1 : 0);
          count++;
          if (count % 16 == 0) push_check($sformatf("sweep step %0d (op %0d)", count, op));
        end
      end
    end
  end
  push_check("sweep");
endfunction

// Random sequences on few registers, so that every pipe feeds every other
function automatic void run_random(int length, string name);
  pool_low  = 8;
  pool_high = 23;
  for (int step = 0; step < length; step++) begin
    random_op($urandom_range(60));
    if (step % 40 == 39) push_check($sformatf("%s step %0d", name, step));
  end
  push_check(name);
  pool_low  = 0;
  pool_high = 31;
endfunction

// Dot products into eight accumulators, back to back
task automatic run_dot_rate();
  int count;
  longint start;
  longint stop;
  int issued;
  count = 64;
  drain();
  start  = -1;
  stop   = 0;
  issued = 0;
  for (int step = 0; step < count; step++) begin
    push_insn(make(
              custom0(
                  6'b000000, 1'b1, 8 + (step % 4), 16 + step % 8, 3'b000, 24 + step % 8
              ),
              2,
              0,
              VLENB / 4,
              0,
              0,
              0
              ));
  end
  while (issued < 2 * count) begin
    @(posedge clk);
    if (dut.mul_issue.valid) begin
      if (start < 0) start = cycle;
      stop = cycle;
      issued++;
    end
  end
  push_check("dot products");
  drain();
  begin
    real rate;
    rate = real'(count * VLENB) / real'(stop - start + 1);
    $display("dot product rate: %0d instructions in %0d cycles, %.2f INT8 MACs per cycle", count,
             stop - start + 1, rate);
    check(stop - start + 1 <= 2 * count + 2, "dot products issue back to back");
  end
endtask

// Dot products beside LMUL=4 loads and stores, none of which may wait for a bank port
task automatic run_dot_with_memory();
  localparam int MUL_PIPE = fm_vector_pkg::PIPE_MUL;
  localparam int LSU_PIPE = fm_vector_pkg::PIPE_LSU;
  int count;
  longint start;
  longint stop;
  int issued;
  int port_waits;
  int held_scoreboard;
  int held_queue[4];
  int held_store;
  held_scoreboard = 0;
  held_queue = '{default: 0};
  held_store = 0;
  count = 64;
  drain();
  start = -1;
  stop = 0;
  issued = 0;
  port_waits = 0;
  for (int step = 0; step < count; step++) begin
    if (step % 16 == 0) begin
      push_insn(make(memory_insn(0, 0, 1, 0, 4, 8), 2, 2, vlmax(2, 2), 0,
                     LOCAL_BASE + 32'h2000 + 32'(step) * VLENB, 0));
    end
    if (step % 16 == 8) begin
      push_insn(make(memory_insn(1, 0, 1, 0, 4, 16), 2, 2, vlmax(2, 2), 0,
                     LOCAL_BASE + 32'h3000 + 32'(step) * VLENB, 0));
    end
    push_insn(make(custom0(6'b000000, 1'b1, 1 + step % 3, 4 + step % 3, 3'b000, 24 + step % 8), 2,
                   0, VLENB / 4, 0, 0, 0));
  end
  while (issued < 2 * count) begin
    @(posedge clk);
    // A pipe that the scoreboard lets go but that still waits lost a bank port
    if (start >= 0 && !dut.sb_hazard[MUL_PIPE] && dut.hazard[MUL_PIPE]) port_waits++;
    if (dut.query[LSU_PIPE].valid && !dut.sb_hazard[LSU_PIPE] && dut.hazard[LSU_PIPE]) begin
      port_waits++;
    end
    if (dut.mul_issue.valid) begin
      if (start < 0) start = cycle;
      stop = cycle;
      issued++;
    end
    if (start >= 0 && dut.u_seq.decode_valid_r && !dut.u_seq.dispatch) begin
      if (!dut.u_seq.alloc_ready) held_scoreboard++;
      else if (!dut.u_seq.i_uop_ready[dut.u_seq.uop.pipe]) held_queue[dut.u_seq.uop.pipe]++;
      else held_store++;
    end
  end
  $display("dispatch held beside loads and stores: scoreboard full %0d, %s %0d, %s %0d, %s %0d",
           held_scoreboard, "load-store queue full", held_queue[LSU_PIPE], "multiply queue full",
           held_queue[MUL_PIPE], "scalar store pending", held_store);
  push_check("dot products with loads and stores");
  drain();
  $display("dot product rate beside loads and stores: %0d instructions in %0d cycles", count,
           stop - start + 1);
  check(port_waits == 0, $sformatf("no bank-port waits beside loads and stores (%0d)", port_waits));
  check_named(stop - start + 1 <= 2 * count + 2, "dot_memory_rate", $sformatf(
              "dot products beside loads and stores issue back to back (%0d cycles, at most %0d)",
              stop - start + 1, 2 * count + 2));
endtask

// Softmax of one 256-element row of Q7.8 values
task automatic run_softmax(int kind, output longint cycles);
  bit [31:0] row;
  bit [31:0] out;
  int vlm;
  int parts;
  vinsn_t v;
  row   = LOCAL_BASE + 32'h2000;
  out   = LOCAL_BASE + 32'h2400;
  vlm   = vlmax(1, 3);
  parts = 256 / vlm;
  drain();
  for (int element = 0; element < 256; element += 2) begin
    bit [15:0] low;
    bit [15:0] high;
    case (kind)
      0: begin
        low  = 16'($signed($urandom_range(4096)) - 2048);
        high = 16'($signed($urandom_range(4096)) - 2048);
      end
      1: begin
        low  = 16'h0300;
        high = 16'h0300;
      end
      default: begin
        low  = (element == 100) ? 16'h0400 : 16'hFC00;
        high = 16'hFC00;
      end
    endcase
    write_word(row + 2 * element, {high, low});
  end
  first_request_cycle = -1;
  last_store_cycle = -1;

  // Zero the sum, load the row, find its maximum
  push_insn(make(opv(6'b010000, 1'b1, 0, 0, OPMVX, 25), 2, 0, 1, 0, 0, 0));
  for (int part = 0; part < parts; part++) begin
    push_insn(make(memory_insn(0, 0, 1, 0, 2, 8 + 8 * part), 1, 3, vlm, 0, row + part * 2 * vlm, 0
              ));
  end
  push_insn(make(opv(6'b000111, 1'b1, 8, 8, OPMVV, 24), 1, 3, vlm, 0, 0, 0));
  for (int part = 1; part < parts; part++) begin
    push_insn(make(opv(6'b000111, 1'b1, 8 + 8 * part, 24, OPMVV, 24), 1, 3, vlm, 0, 0, 0));
  end
  v = make(opv(6'b010000, 1'b1, 24, 0, OPMVV, 0), 1, 0, 1, 0, 0, 0);
  v.scalar_result = 1'b1;
  push_insn(v);
  drain();

  // Exponentials and their 32-bit sum
  for (int part = 0; part < parts; part++) begin
    push_insn(make(
              custom0(
                  6'b010000, 1'b1, 8 + 8 * part, 0, 3'b100, 8 + 8 * part
              ),
              1,
              3,
              vlm,
              0,
              last_result,
              0
              ));
  end
  for (int part = 0; part < parts; part++) begin
    push_insn(make(opv(6'b110000, 1'b1, 8 + 8 * part, 25, OPIVV, 25), 1, 3, vlm, 0, 0, 0));
  end
  v = make(opv(6'b010000, 1'b1, 25, 0, OPMVV, 0), 2, 0, 1, 0, 0, 0);
  v.scalar_result = 1'b1;
  push_insn(v);
  drain();

  // Normalize and store
  for (int part = 0; part < parts; part++) begin
    push_insn(make(
              custom0(
                  6'b010001, 1'b1, 8 + 8 * part, 0, 3'b100, 8 + 8 * part
              ),
              1,
              3,
              vlm,
              0,
              last_result,
              0
              ));
  end
  for (int part = 0; part < parts; part++) begin
    push_insn(make(memory_insn(1, 0, 1, 0, 2, 8 + 8 * part), 1, 3, vlm, 0, out + part * 2 * vlm, 0
              ));
  end
  push_check($sformatf("softmax row %0d", kind));
  drain();
  cycles = last_store_cycle - first_request_cycle + 1;
endtask

// Directed memory ordering and contention cases
function automatic void run_ordering();
  for (int round = 0; round < 8; round++) begin
    bit [31:0] base;
    base = LOCAL_BASE + 32'h1800 + 4 * $urandom_range(16);
    // Store, then an overlapping load shifted by one word
    push_insn(make(memory_insn(1, 0, 1, 0, 4, 8), 2, 1, vlmax(2, 1), 0, base, 0));
    push_insn(make(memory_insn(0, 0, 1, 0, 4, 16), 2, 1, vlmax(2, 1), 0, base + 4, 0));
    // Load, then an overlapping store
    push_insn(make(memory_insn(0, 0, 1, 0, 4, 18), 2, 1, vlmax(2, 1), 0, base + 8, 0));
    push_insn(make(memory_insn(1, 0, 1, 0, 4, 10), 2, 1, vlmax(2, 1), 0, base + 4, 0));
    // A strided access that hits one bank from every lane
    push_insn(make(memory_insn(0, 2, 1, 0, 4, 20), 2, 0, vlmax(2, 0), 0, base, BANKS * 4));
    push_insn(make(memory_insn(1, 2, 1, 0, 4, 12), 2, 0, vlmax(2, 0), 0, base + 4, BANKS * 4));
  end
  push_check("ordering");
endfunction

// Strided accesses down one bank at SEW 8 with EEW 32 data, as in the
// contention phase of the top-level vector chain test
function automatic void run_one_bank_narrow();
  for (int round = 0; round < 8; round++) begin
    bit [31:0] base;
    bit [31:0] stride;
    int count;
    int load_log;
    vinsn_t v;
    // Odd rounds above 32 KiB, where the fourth core's area lies
    base = LOCAL_BASE + ((round % 2 == 0) ? 32'h2000 : 32'h8400) + 4 * BANKS * $urandom_range(3);
    stride = BANKS * 4;
    // Odd rounds run at VLMAX of SEW 8 and LMUL 1 (32 elements with four lanes)
    count = (round % 2 == 1) ? vlmax(0, 0) : 16;
    // SEW and LMUL code of the masked load, SEW 32 and LMUL 4 in one round of four
    load_log = (round % 4 == 2) ? 2 : 0;
    // The stride register field names x24 (s8), as in the program
    // Random mask in v0
    push_insn(make(opv(6'b010111, 1'b1, 0, 0, OPIVX, 0), 2, 0, vlmax(2, 0), 0, $urandom(), 0));
    // SEW 32 store and load down the bank
    v = make(memory_insn(1, 2, 1, 24, 4, 16), 2, 3, count, 0, base, stride);
    v.serial = needs_serial(v);
    push_insn(v);
    v = make(memory_insn(0, 2, 1, 24, 4, 8), 2, 3, count, 0, base, stride);
    v.serial = needs_serial(v);
    push_insn(v);
    // SEW 8 byte store into each word, then the masked word load at EMUL 4
    if (round % 4 != 3) begin
      v = make(memory_insn(1, 2, 1, 24, 1, 24), 0, 0, count, 0, base + 1, stride);
      v.serial = needs_serial(v);
      push_insn(v);
    end
    // Serialized in the last four rounds
    v = make(memory_insn(0, 2, 0, 24, 4, 8), load_log, load_log, count, 0, base, stride);
    v.serial = needs_serial(v) || (round >= 4);
    push_insn(v);
    // Chained store of the loaded group
    v = make(memory_insn(1, 0, 1, 0, 4, 8), 2, 3, count, 0, LOCAL_BASE + 32'h3800, 0);
    v.serial = needs_serial(v);
    push_insn(v);
    push_check($sformatf("one-bank strided word load at SEW 8, round %0d", round));
  end
endfunction

function automatic vinsn_t serial(vinsn_t v);
  v.serial = 1'b1;
  return v;
endfunction

// Serialized accesses that fault part-way
task automatic run_faults();
  bit [3:0][ 7:0] cfg;
  bit [3:0][31:0] addr;
  allow_remote = 1'b1;
  // Misaligned middle element of a strided load
  push_insn(serial(make(memory_insn(0, 2, 1, 0, 4, 8), 2, 0, 6, 0, LOCAL_BASE + 32'h1000, 6)));
  // Stride that wraps past the address map
  push_insn(serial(make(memory_insn(1, 2, 1, 0, 4, 8), 2, 0, 4, 0, 32'h8000_0000, 32'h8000_0000)));
  // Remote load and store running into the error window
  push_insn(serial(make(memory_insn(0, 0, 1, 0, 4, 16), 2, 1, vlmax(2, 1), 0, ERROR_BASE - 16, 0)));
  push_insn(serial(make(memory_insn(1, 0, 1, 0, 4, 16), 2, 1, vlmax(2, 1), 0, ERROR_BASE - 12, 0)));
  // Unmapped address
  push_insn(serial(make(memory_insn(0, 0, 1, 0, 1, 16), 0, 0, vlmax(0, 0), 0, 32'h2000_0000, 0)));
  push_check("faults");

  // User mode with one readable region
  cfg = '0;
  addr = '0;
  addr[0] = (LOCAL_BASE + 32'h1000) >> 2;
  cfg[0] = 8'h08;
  addr[1] = (LOCAL_BASE + 32'h1100) >> 2;
  cfg[1] = 8'h09;
  set_pmp(cfg, addr, 1'b1);
  push_insn(serial(
            make(memory_insn(0, 0, 1, 0, 4, 16), 2, 3, vlmax(2, 3), 0, LOCAL_BASE + 32'h10C0, 0)));
  push_insn(serial(
            make(memory_insn(1, 0, 1, 0, 4, 16), 2, 0, vlmax(2, 0), 0, LOCAL_BASE + 32'h1000, 0)));
  push_check("PMP faults");
  set_pmp('0, '0, 1'b0);

  // Remote traffic with errors mixed into random sequences
  run_random(200, "remote random");
  drain();
  allow_remote = 1'b0;
endtask

// Element of a register group as the lanes hold it
function automatic bit [31:0] dut_element(int register, int index, int width);
  bit [31:0] value;
  value = 0;
  for (int part = 0; part < width; part++) begin
    int offset;
    int word;
    offset = index * width + part;
    word = (offset % VLENB) / 4;
    value[8*part+:8] = lane_vrf[word%LANES][2*(register+offset/VLENB)+word/LANES][8*(offset%4)+:8];
  end
  return value;
endfunction

// An indexed load that overwrites its own indices gets a late error response
// at element 2, after element 5 could have been answered. The restart from
// vstart 2 must leave what an undisturbed load would have written.
task automatic run_indexed_restart(int data_bytes, bit ordered);
  int sew_log;
  int lmul_log;
  int count;
  int mismatches;
  bit [31:0] table_base;
  bit [31:0] indices[$];
  bit [31:0] expected[$];
  tb_entry index_table;
  vinsn_t v;

  sew_log = $clog2(data_bytes);
  lmul_log = sew_log - 1;
  count = vlmax(2, 1);
  table_base = LOCAL_BASE + 32'h3000;
  drain();

  // Element 2 in the error window, element 5 in the local memory, the rest in DRAM
  index_table = new_table(table_base, 4);
  for (int element = 0; element < count; element++) begin
    bit [31:0] index;
    index = 4 * $urandom_range(32'h1FF) + ((data_bytes == 2) ? 2 * $urandom_range(1) : 0);
    if (element == 2) index = ERROR_BASE - DRAM_WINDOW + 4 * $urandom_range(31);
    if (element == 5) index = LOCAL_BASE + 32'h1000 + 4 * $urandom_range(255) - DRAM_WINDOW;
    indices.push_back(index);
    index_table.values.push_back(index);
  end
  push_insn(make(memory_insn(0, 0, 1, 0, 4, 8), 2, 1, count, 0, table_base, 0));

  error_delay = 60;
  v = make(memory_insn(0, ordered ? 3 : 1, 1, 8, 4, 8), sew_log, lmul_log, count, 0, DRAM_WINDOW,
           0);
  v.serial = 1'b1;
  push_insn(v);
  push_check($sformatf("indexed load over its indices with a late error (%0d-byte data)", data_bytes
             ));
  drain();
  error_delay = 0;

  // The error is gone on the retry, as after a handler has fixed the page
  for (int element = 0; element < count; element++) begin
    expected.push_back(model.read_byte_memory(DRAM_WINDOW + indices[element], data_bytes));
  end
  model.error_size = 0;
  v.vstart = VSTART_W'(2);
  push_insn(v);
  push_check($sformatf("restart of the indexed load from vstart 2 (%0d-byte data)", data_bytes));
  drain();
  model.error_size = ERROR_SIZE;

  mismatches = 0;
  for (int element = 0; element < count; element++) begin
    bit [31:0] actual;
    actual = dut_element(8, element, data_bytes);
    if (actual != expected[element]) begin
      if (mismatches < 4) begin
        $display("  element %0d: dut %08x undisturbed %08x", element, actual, expected[element]);
      end
      mismatches++;
    end
  end
  check(mismatches == 0, $sformatf(
        "restarted indexed load equals an undisturbed one (%0d-byte data)", data_bytes));
endtask

// Compares whose mask destination is the first register of a source group, or v0
function automatic void run_compare_overlap();
  int count;
  count = 0;
  for (int sew_log = 0; sew_log < 3; sew_log++) begin
    for (int lmul_log = 0; lmul_log < 4; lmul_log++) begin
      for (int masked = 0; masked < 2; masked++) begin
        int regs[3];
        int vd;
        int vs1;
        int vl;
        int vstart;
        bit [5:0] funct6;
        bit [2:0] funct3;
        bit [31:0] insn;
        pick_groups(1 << lmul_log, masked[0], 3, regs);
        funct6 = 6'b011000 + 6'($urandom_range(7));
        funct3 = (funct6 >= 6'b011110) ? OPIVX : OPIVV;
        vs1 = regs[2];
        unique case (count % 4)
          0: vd = regs[1];
          1: vd = (funct3 == OPIVV) ? regs[2] : regs[1];
          2: vd = masked ? 0 : regs[1];
          default: begin
            vd  = regs[1];
            vs1 = regs[1];
          end
        endcase
        vl = ($urandom_range(3) == 0) ? $urandom_range(vlmax(sew_log, lmul_log)) :
            vlmax(sew_log, lmul_log);
        vstart = (vl > 0 && $urandom_range(2) == 0) ? $urandom_range(vl - 1) : 0;
        insn = opv(funct6, !masked[0], regs[1], vs1, funct3, vd);
        push_insn(make(insn, sew_log, lmul_log, vl, vstart, $urandom(), 0));
        count++;
        if (count % 8 == 0) push_check($sformatf("overlapping compares, step %0d", count));
      end
    end
  end
endfunction

// Reset in the middle of traffic, then a load in the first cycle after it
task automatic run_reset();
  drain();
  for (int step = 0; step < 24; step++) random_op($urandom_range(60));
  push_reset(make(memory_insn(0, 0, 1, 0, 4, 8), 2, 0, vlmax(2, 0), 0, LOCAL_BASE + 32'h1000, 0));
  run_random(60, "after reset");
  drain();
endtask

task automatic run_all();
  int only;
  if ($value$plusargs("op=%d", only)) begin
    for (int sew_log = 0; sew_log < 3; sew_log++) begin
      for (int lmul_log = 0; lmul_log < 4; lmul_log++) begin
        for (int masked = 0; masked < 2; masked++) begin
          random_op(only, sew_log, lmul_log, masked, $test$plusargs("vstart") ? $urandom_range(200
                    ) + 1 : 0);
          if (!$test$plusargs("batch") || (lmul_log == 3 && masked == 1)) begin
            push_check($sformatf(
                       "op %0d sew %0d lmul %0d masked %0d", only, sew_log, lmul_log, masked));
          end
        end
      end
    end
    drain();
    return;
  end
  if ($test$plusargs("onebank")) begin
    int stall;
    if (!$value$plusargs("stall=%d", stall)) stall = 50;
    run_one_bank_narrow();
    stall_percent = stall;
    run_one_bank_narrow();
    drain();
    return;
  end
  if ($test$plusargs("restart")) begin
    run_compare_overlap();
    for (int data_bytes = 2; data_bytes <= 4; data_bytes += 2) begin
      run_indexed_restart(data_bytes, 1'b0);
      run_indexed_restart(data_bytes, 1'b1);
    end
    drain();
    return;
  end
  if ($test$plusargs("rates")) begin
    run_rates();
    return;
  end
  if ($test$plusargs("abort")) begin
    run_abort_then_plain();
    return;
  end
  // Before fp, which matches it as a prefix
  if ($test$plusargs("fp_reduce")) begin
    run_fp_reduce();
    return;
  end
  if ($test$plusargs("fp")) begin
    run_fp();
    return;
  end
  if ($test$plusargs("vlsu_rates")) begin
    run_vlsu_rates();
    run_follow_after_drain();
    drain();
    return;
  end
  if ($test$plusargs("masked_hold")) begin
    run_masked_hold();
    return;
  end
  if ($test$plusargs("short_load_run")) begin
    run_short_load_run();
    return;
  end
  if ($test$plusargs("serial_store_fault")) begin
    run_serial_store_fault();
    return;
  end
  run_sweep();
  if ($test$plusargs("sweep")) begin
    drain();
    return;
  end
  run_ordering();
  drain();
  stall_percent = 60;
  run_ordering();
  drain();
  stall_percent = 40;
  hold_percent = 5;
  run_overlap("overlapping memory instructions under contention");
  drain();
  stall_percent = 0;
  hold_percent = 20;
  run_overlap("overlapping memory instructions with held lanes");
  drain();
  hold_percent = 0;
  run_faults_with_younger();
  run_overlap_rate();
  run_vlsu_rates();
  run_follow_after_drain();
  run_one_bank_narrow();
  drain();
  stall_percent = 20;
  run_random(400, "random");
  drain();
  stall_percent = 50;
  run_random(200, "random with contention");
  drain();
  stall_percent = 20;
  run_faults();
  run_abort_then_plain();
  run_compare_overlap();
  for (int data_bytes = 2; data_bytes <= 4; data_bytes += 2) begin
    run_indexed_restart(data_bytes, 1'b0);
    run_indexed_restart(data_bytes, 1'b1);
  end
  run_rates();
  run_fp_reduce();
  run_reset();
  run_fp();
endtask

// Issue rates and the softmax figure
task automatic run_rates();
  longint cycles;
  run_dot_rate();
  run_dot_with_memory();
  run_alu_beside_dots();
  run_reduce_beside_dots();
  run_requant_max();
  run_nlu16_beside();
  run_beside_nlu16_stream();
  run_indexed_beside();
  run_compare_beside();
  stall_percent = 0;
  ni_stall_percent = 0;
  pending_percent = 0;
  for (int kind = 0; kind < 3; kind++) begin
    run_softmax(kind, cycles);
    $display("softmax row %0d: %0d cycles from first load to last store", kind, cycles);
    check_named(cycles <= 256, "softmax_target", $sformatf("softmax within 256 cycles (%0d)", cycles));
  end
  stall_percent = 20;
  ni_stall_percent = 30;
  pending_percent = 10;
endtask

// A check that the known-failures list may name
function automatic void check_named(bit condition, string name, string what);
  if (condition) begin
    passed++;
  end else begin
    failed++;
    $display("FAIL %0t: %s (check %s)", $time, what, name);
  end
endfunction

// Issue cycles of the ALU and multiply pipes, and the cycles in which the
// scoreboard let the ALU go but a bank port or W1 booking held it
longint alu_issues[$];
longint mul_issues[$];
int alu_port_waits;

task automatic watch_issues(int alu_groups, int mul_groups);
  localparam int ALU_PIPE = fm_vector_pkg::PIPE_ALU;
  alu_issues.delete();
  mul_issues.delete();
  alu_port_waits = 0;
  for (int waited = 0; waited < 4000; waited++) begin
    if (alu_issues.size() >= alu_groups && mul_issues.size() >= mul_groups) break;
    @(negedge clk);
    if (dut.alu_issue.valid) alu_issues.push_back(cycle);
    if (dut.mul_issue.valid) mul_issues.push_back(cycle);
    if (dut.query[ALU_PIPE].valid && !dut.sb_hazard[ALU_PIPE] && dut.hazard[ALU_PIPE]) begin
      alu_port_waits++;
    end
  end
endtask

// An ALU instruction beside back-to-back dot products. Every pipe's write
// delay has the same parity, so once the ALU has found the bank the multiply
// pipe does not use it keeps it, and the ALU loses at most one cycle.
task automatic run_alu_beside_dots();
  localparam int DOTS = 16;
  for (int offset = 0; offset < 4; offset++) begin
    for (int lmul_log = 0; lmul_log < 4; lmul_log++) begin
      int groups;
      groups = 2 << lmul_log;
      drain();
      for (int step = 0; step < DOTS; step++) begin
        push_insn(make(custom0(6'b000000, 1'b1, 1 + step % 3, 4 + step % 3, 3'b000, 24 + step % 8),
                       2, 0, VLENB / 4, 0, 0, 0));
        if (step == offset) begin
          push_insn(make(opv(6'b000000, 1'b1, 16, 8, OPIVV, 8 + 8 * (lmul_log == 3)), 2, lmul_log,
                         vlmax(2, lmul_log), 0, 0, 0));
        end
      end
      watch_issues(groups, 2 * DOTS);
      push_check($sformatf("vadd.vv at LMUL %0d beside dot products, offset %0d", 1 << lmul_log,
                           offset));
      check(alu_issues.size() == groups && mul_issues.size() == 2 * DOTS, $sformatf(
            "ALU beside dot products: %0d ALU and %0d multiply groups issued", alu_issues.size(),
            mul_issues.size()));
      if (alu_issues.size() == groups && mul_issues.size() == 2 * DOTS) begin
        check(alu_port_waits <= 1 && alu_issues[groups-1] - alu_issues[0] + 1 <= groups + 1,
              $sformatf(
              "vadd.vv at LMUL %0d beside dot products (offset %0d): %0d groups in cycles %0d to %0d, %0d port waits",
              1 << lmul_log, offset, groups, alu_issues[0], alu_issues[groups-1], alu_port_waits));
        check(mul_issues[2*DOTS-1] - mul_issues[0] + 1 == 2 * DOTS, $sformatf(
              "dot products beside vadd.vv issue back to back (%0d cycles)",
              mul_issues[2*DOTS-1] - mul_issues[0] + 1));
      end
    end
  end
  drain();
endtask

// vrequant.vx v8,v16,a0 at LMUL 8 chained into vmax.vx v8,v8,x0. Group g of
// the max may issue in the cycle after the requantize wrote it, and may lose
// one more cycle to the multiply pipe on R0.
task automatic run_requant_max();
  localparam int GROUPS = 16;
  int late;
  drain();
  push_insn(make(custom0(6'b000010, 1'b1, 16, 10, 3'b100, 8), 2, 3, vlmax(2, 3), 0,
                 {10'd0, 1'b0, 5'd6, 16'h1357}, 0));
  push_insn(make(opv(6'b000111, 1'b1, 8, 0, OPIVX, 8), 2, 3, vlmax(2, 3), 0, 0, 0));
  watch_issues(GROUPS, GROUPS);
  push_check("vrequant.vx chained into vmax.vx");
  check(alu_issues.size() == GROUPS && mul_issues.size() == GROUPS, $sformatf(
        "requantize and max: %0d and %0d groups issued", mul_issues.size(), alu_issues.size()));
  if (alu_issues.size() == GROUPS && mul_issues.size() == GROUPS) begin
    late = 0;
    foreach (alu_issues[group]) begin
      if (alu_issues[group] > mul_issues[group] + fm_vector_pkg::MUL_WRITE_DELAY + 2) late++;
    end
    $display("requantize chained into max: requantize in cycles %0d to %0d, max in %0d to %0d",
             mul_issues[0], mul_issues[GROUPS-1], alu_issues[0], alu_issues[GROUPS-1]);
    check(late == 0 && alu_port_waits <= 1, $sformatf(
          "vmax.vx runs one cycle at most behind its chaining bound (%0d late groups, %0d port waits)",
          late, alu_port_waits));
  end
  drain();
endtask

// 16-bit NLU instructions beside multiply and ALU instructions that may start
// 0 to 9 cycles after the first NLU group. Both elements of a 16-bit group
// book W1 for their own write cycle, and the lane and booking assertions
// check every write.
task automatic run_nlu16_beside();
  localparam int MUL_PIPE = fm_vector_pkg::PIPE_MUL;
  localparam int ALU_PIPE = fm_vector_pkg::PIPE_ALU;
  bit mul_covered[10];
  bit alu_covered[10];
  int saved_stall;
  int saved_pending;
  mul_covered = '{default: 0};
  alu_covered = '{default: 0};

  // Without bank stalls and held stores every delay gives one offset
  drain();
  saved_stall = stall_percent;
  saved_pending = pending_percent;
  stall_percent = 0;
  pending_percent = 0;
  for (int lmul_log = 1; lmul_log < 3; lmul_log++) begin
    for (int delay = 0; delay < 24; delay++) begin
      longint nlu_first;
      longint mul_ready;
      longint alu_ready;
      drain();
      nlu_first = -1;
      mul_ready = -1;
      alu_ready = -1;

      // The load gates all three, so that the shortest delays start them together
      push_insn(make(memory_insn(0, 0, 1, 0, 4, 8), 2, 2, vlmax(2, 2), 0, LOCAL_BASE + 32'h1000, 0));
      push_insn(make(custom0(6'b010000, 1'b1, 8, 10, 3'b100, 16), 1, lmul_log, vlmax(1, lmul_log), 0,
                     32'h0000_0100, 0));
      fork
        begin
          while (entries.size() != 0) @(negedge clk);
          repeat (delay) @(negedge clk);
          push_insn(make(opv(6'b100101, 1'b1, 8, 8, OPMVV, 4), 2, 1, vlmax(2, 1), 0, 0, 0));
          push_insn(make(opv(6'b000000, 1'b1, 8, 8, OPIVV, 12), 2, 1, vlmax(2, 1), 0, 0, 0));
        end
        begin
          // A pipe starts when the scoreboard first lets its first group go
          for (int waited = 0; waited < 400; waited++) begin
            @(negedge clk);
            if (dut.nlu_issue.valid && nlu_first < 0) nlu_first = cycle;
            if (dut.query[MUL_PIPE].valid && !dut.sb_hazard[MUL_PIPE] && mul_ready < 0) begin
              mul_ready = cycle;
            end
            if (dut.query[ALU_PIPE].valid && !dut.sb_hazard[ALU_PIPE] && alu_ready < 0) begin
              alu_ready = cycle;
            end
            if (nlu_first >= 0 && mul_ready >= 0 && alu_ready >= 0) break;
          end
        end
      join
      push_check($sformatf("16-bit vexp.vx at LMUL %0d, vmul.vv and vadd.vv after %0d cycles",
                           1 << lmul_log, delay));
      check(nlu_first >= 0 && mul_ready >= 0 && alu_ready >= 0, "NLU, multiply and ALU started");
      if (mul_ready - nlu_first inside {[0 : 9]}) mul_covered[mul_ready-nlu_first] = 1'b1;
      if (alu_ready - nlu_first inside {[0 : 9]}) alu_covered[alu_ready-nlu_first] = 1'b1;
    end
  end
  drain();
  stall_percent = saved_stall;
  pending_percent = saved_pending;
  foreach (mul_covered[offset]) begin
    check(mul_covered[offset], $sformatf("vmul.vv started %0d cycles after a 16-bit NLU group",
                                         offset));
    check(alu_covered[offset], $sformatf("vadd.vv started %0d cycles after a 16-bit NLU group",
                                         offset));
  end
endtask

// Sixteen back-to-back LMUL 1 vadd.vv or vmul.vv, or two LMUL 8 vle32.v,
// beside an LMUL 8 vexp.vx at SEW 16. Each stream runs alone first, and the
// cycles it loses beside the NLU are the difference. We use LMUL 8 loads
// because LMUL 1 loads leave gaps of their own. The bank rules give the
// expected loss. A load writes through W0 and shares no read port with the
// NLU, so it loses nothing. An ALU or multiply group needs W1 of its bank,
// which the NLU holds for two cycles in every four, so while the NLU streams
// such a group issues only every other cycle.
longint stream_first;
longint stream_last;
int stream_groups;
longint nlu_first;
longint nlu_last;
int nlu_groups;
int inside_nlu;

task automatic watch_stream(int kind, int groups, int nlu_steps);
  stream_first = -1;
  stream_last = -1;
  stream_groups = 0;
  nlu_first = -1;
  nlu_last = -1;
  nlu_groups = 0;
  inside_nlu = 0;
  for (int waited = 0; waited < 2000; waited++) begin
    bit stream_step;
    bit writes;
    if (stream_groups >= groups && nlu_groups >= nlu_steps) break;
    @(negedge clk);
    writes = 1'b0;
    for (int lane = 0; lane < LANES; lane++) writes |= (dut.lsu_write[lane].bits != '0);
    unique case (kind)
      0: stream_step = dut.alu_issue.valid;
      1: stream_step = dut.mul_issue.valid;
      default: stream_step = writes;
    endcase
    if (dut.nlu_issue.valid) begin
      if (nlu_first < 0) nlu_first = cycle;
      nlu_last = cycle;
      nlu_groups++;
    end
    if (stream_step) begin
      if (stream_first < 0) stream_first = cycle;
      stream_last = cycle;
      stream_groups++;
      if (nlu_first >= 0 && nlu_groups < nlu_steps) inside_nlu++;
    end
  end
endtask

task automatic run_beside_nlu16_stream();
  localparam int STEPS = 16;
  localparam int NLU_STEPS = 32;
  localparam string NAMES[3] = '{"vadd.vv", "vmul.vv", "vle32.v"};
  int saved_stall;
  int saved_pending;
  saved_stall = stall_percent;
  saved_pending = pending_percent;
  stall_percent = 0;
  pending_percent = 0;
  for (int kind = 0; kind < 3; kind++) begin
    longint span[2];
    longint nlu_span;
    int overlapped;
    int lost;
    for (int beside = 0; beside < 2; beside++) begin
      drain();
      if (beside) begin
        push_insn(make(custom0(6'b010000, 1'b1, 8, 10, 3'b100, 16), 1, 3, vlmax(1, 3), 0,
                       32'h0000_0100, 0));
      end
      for (int step = 0; step < STEPS; step++) begin
        unique case (kind)
          0: push_insn(make(opv(6'b000000, 1'b1, 1 + step % 3, 4 + step % 3, OPIVV, 24 + step % 8),
                            2, 0, vlmax(2, 0), 0, 0, 0));
          1: push_insn(make(opv(6'b100101, 1'b1, 1 + step % 3, 4 + step % 3, OPMVV, 24 + step % 8),
                            2, 0, vlmax(2, 0), 0, 0, 0));
          default: begin
            if (step % 8 == 0) begin
              push_insn(make(memory_insn(0, 0, 1, 0, 4, (step % 16 == 0) ? 24 : 0), 2, 3,
                             vlmax(2, 3), 0, LOCAL_BASE + 32'h2000 + 32'(step) * VLENB, 0));
            end
          end
        endcase
      end
      watch_stream(kind, 2 * STEPS, beside ? NLU_STEPS : 0);
      push_check($sformatf("%s stream %s", NAMES[kind], beside ? "beside a 16-bit vexp.vx" :
                           "alone"));
      check(stream_groups == 2 * STEPS && nlu_groups == (beside ? NLU_STEPS : 0), $sformatf(
            "%s stream: %0d of %0d groups, %0d of %0d NLU steps", NAMES[kind], stream_groups,
            2 * STEPS, nlu_groups, beside ? NLU_STEPS : 0));
      span[beside] = stream_last - stream_first + 1;
    end
    nlu_span = nlu_last - nlu_first + 1;
    overlapped = inside_nlu;
    lost = int'(span[1] - span[0]);
    $display("%s rate beside a 16-bit NLU stream: %0d groups in %0d cycles alone, %0d beside (%0d lost), %0d groups during the NLU's %0d cycles",
             NAMES[kind], 2 * STEPS, span[0], span[1], lost, overlapped, nlu_span);
    check(nlu_span == NLU_STEPS, $sformatf("16-bit vexp.vx beside %s issues back to back (%0d cycles)",
                                           NAMES[kind], nlu_span));
    if (kind == 2) begin
      check_named(lost <= 1, "nlu16_load_rate", $sformatf(
                  "vle32.v beside a 16-bit NLU stream loses at most one cycle (%0d)", lost));
    end else begin
      check_named(2 * overlapped + 2 >= nlu_span, "nlu16_w1_rate", $sformatf(
                  "%s beside a 16-bit NLU stream issues at least every other cycle (%0d groups in %0d cycles)",
                  NAMES[kind], overlapped, nlu_span));
    end
  end
  drain();
  stall_percent = saved_stall;
  pending_percent = saved_pending;
endtask

// Indexed loads and stores whose index width differs from SEW, beside
// vmul.vv and vadd.vv. The index read takes R1 in the bank of the index
// group and the store data R3 in the bank of the data group.
task automatic run_indexed_beside();
  bit [31:0] table_base;
  bit [31:0] base;
  table_base = LOCAL_BASE + 32'h3000;
  base = LOCAL_BASE + 32'h1000;
  for (int index_log = 0; index_log < 3; index_log++) begin
    for (int sew_log = 0; sew_log < 3; sew_log++) begin
      if (sew_log == index_log) continue;
      for (int lmul_log = 0; lmul_log < 2; lmul_log++) begin
        for (int store = 0; store < 2; store++) begin
          int count;
          int index_emul_log;
          int offsets[$];
          tb_entry index_table;
          vinsn_t v;
          count = vlmax(sew_log, lmul_log);
          index_emul_log = lmul_log + index_log - sew_log;
          if (index_emul_log < 0) index_emul_log = 0;
          if (index_emul_log > 3) continue;
          drain();

          // Distinct offsets, so that a store writes every element
          for (int slot = 0; slot < ((index_log == 0) ? 256 : 1024) >> sew_log; slot++) begin
            offsets.push_back(slot << sew_log);
          end
          offsets.shuffle();
          index_table = new_table(table_base, 1 << index_log);
          for (int slot = 0; slot < count; slot++) index_table.values.push_back(offsets[slot]);
          push_insn(make(memory_insn(0, 0, 1, 0, 1 << index_log, 16), index_log, index_emul_log,
                         count, 0, table_base, 0));

          // Long multiply and ALU instructions, then the indexed access beside them
          push_insn(make(opv(6'b100101, 1'b1, 28, 28, OPMVV, 24), 2, 2, vlmax(2, 2), 0, 0, 0));
          push_insn(make(opv(6'b000000, 1'b1, 4, 12, OPIVV, 4), 2, 2, vlmax(2, 2), 0, 0, 0));
          v = make(memory_insn(store[0], store ? 3 : 1, 1, 16, 1 << sew_log, 8), sew_log, lmul_log,
                   count, 0, base, 0);
          v.serial = 1'b1;
          push_insn(v);
          push_check($sformatf("%s with %0d-bit indices at SEW %0d, LMUL %0d beside vmul and vadd",
                               store ? "vsoxei" : "vluxei", 8 << index_log, 8 << sew_log,
                               1 << lmul_log));
        end
      end
    end
  end
  drain();
endtask

// Compares beside back-to-back dot products and beside an NLU stream. The
// mask unit writes its words in free W1 cycles, so the compare needs only its
// read ports. The issue cycles are reported, and the mask results are checked
// against the model.
task automatic run_compare_beside();
  localparam int DOTS = 16;
  for (int beside = 0; beside < 2; beside++) begin
    for (int sew_log = 0; sew_log < 3; sew_log++) begin
      for (int lmul_log = 0; lmul_log < 4; lmul_log++) begin
        longint compare_first;
        longint compare_last;
        longint stream_last;
        int compare_groups;
        int overlapped;
        int stream_groups;
        int compares;
        int streamed;
        string stream_name;
        compare_groups = (2 << lmul_log);
        drain();
        if (beside == 0) begin
          for (int step = 0; step < DOTS; step++) begin
            push_insn(make(custom0(6'b000000, 1'b1, 1 + step % 3, 4 + step % 3, 3'b000,
                                   24 + step % 8), 2, 0, VLENB / 4, 0, 0, 0));
            if (step == 2) begin
              push_insn(make(opv(6'b011011, 1'b1, 8, 16, OPIVV, 7), sew_log, lmul_log,
                             vlmax(sew_log, lmul_log), 0, 0, 0));
            end
          end
          stream_groups = 2 * DOTS;
        end else begin
          push_insn(make(custom0(6'b010010, 1'b1, 24, 0, 3'b010, 24), 2, 3, vlmax(2, 3), 0, 0, 0));
          push_insn(make(opv(6'b011011, 1'b1, 8, 16, OPIVV, 7), sew_log, lmul_log,
                         vlmax(sew_log, lmul_log), 0, 0, 0));
          stream_groups = 16;
        end
        compare_first = -1;
        compare_last = -1;
        stream_last = -1;
        overlapped = 0;
        compares = 0;
        streamed = 0;
        for (int waited = 0; waited < 2000; waited++) begin
          bit stream_issue;
          if (compares >= compare_groups && streamed >= stream_groups) break;
          @(negedge clk);
          stream_issue = (beside == 0) ? dut.mul_issue.valid : dut.nlu_issue.valid;
          if (stream_issue) begin
            streamed++;
            stream_last = cycle;
          end
          if (dut.alu_issue.valid) begin
            compares++;
            if (compare_first < 0) compare_first = cycle;
            compare_last = cycle;
            if (streamed < stream_groups) overlapped++;
          end
        end
        push_check($sformatf("vmslt.vv at SEW %0d, LMUL %0d beside %s", 8 << sew_log,
                             1 << lmul_log, beside ? "vrsqrt.v" : "dot products"));
        if (beside == 0) stream_name = "dot products";
        else stream_name = "an NLU stream";
        $display("compare beside %s: vmslt.vv at SEW %0d, LMUL %0d, %0d of %0d groups %s %0d to %0d, %s %0d",
                 stream_name, 8 << sew_log, 1 << lmul_log,
                 overlapped, compare_groups, "issued while the stream ran, in cycles",
                 compare_first, compare_last, "stream ended in cycle", stream_last);
      end
    end
  end
  drain();
endtask

// A reduction beside back-to-back dot products. Its result is one write
// into bank 0, and the tree keeps it in the write cycles of the reduction's
// own parity, so a last group in either bank loses at most one cycle.
task automatic run_reduce_beside_dots();
  localparam int DOTS = 16;
  for (int lmul_log = 0; lmul_log < 3; lmul_log++) begin
    for (int last_bank = 0; last_bank < 2; last_bank++) begin
      int groups;
      int vl;
      groups = (2 << lmul_log) - (last_bank ? 0 : 1);
      vl = vlmax(2, lmul_log) - (last_bank ? 0 : LANES);
      drain();
      for (int step = 0; step < DOTS; step++) begin
        push_insn(make(custom0(6'b000000, 1'b1, 1 + step % 3, 4 + step % 3, 3'b000, 24 + step % 8),
                       2, 0, VLENB / 4, 0, 0, 0));
        if (step == 1) push_insn(make(opv(6'b000000, 1'b1, 16, 9, OPMVV, 8), 2, lmul_log, vl, 0, 0, 0));
      end
      watch_issues(groups, 2 * DOTS);
      push_check($sformatf("vredsum.vs at LMUL %0d with its last group in bank %0d beside dot products",
                           1 << lmul_log, last_bank));
      check(alu_issues.size() == groups && alu_port_waits <= 1, $sformatf(
            "vredsum.vs at LMUL %0d, last group in bank %0d, beside dot products: %0d of %0d groups, %0d port waits",
            1 << lmul_log, last_bank, alu_issues.size(), groups, alu_port_waits));
    end
  end
  drain();
endtask

// Two memory instructions of the fast path, back to back
function automatic void push_pair(vinsn_t first, vinsn_t second);
  first.serial  = needs_serial(first);
  second.serial = needs_serial(second);
  push_insn(first);
  push_insn(second);
endfunction

// Loads and stores that meet on one word or just miss it. Each pair is
// checked against the model, which runs them in program order.
function automatic void run_overlap(string name);
  int words;
  words = vlmax(2, 1);
  for (int round = 0; round < 6; round++) begin
    bit [31:0] base;
    int bytes;
    int vstart;
    base = LOCAL_BASE + 32'h1800 + 4 * $urandom_range(16);

    // Same words, store then load, load then store, store then store
    push_pair(make(memory_insn(1, 0, 1, 0, 4, 8), 2, 1, words, 0, base, 0),
              make(memory_insn(0, 0, 1, 0, 4, 16), 2, 1, words, 0, base, 0));
    push_pair(make(memory_insn(0, 0, 1, 0, 4, 20), 2, 1, words, 0, base, 0),
              make(memory_insn(1, 0, 1, 0, 4, 12), 2, 1, words, 0, base, 0));
    push_pair(make(memory_insn(1, 0, 1, 0, 4, 8), 2, 1, words, 0, base, 0),
              make(memory_insn(1, 0, 1, 0, 4, 12), 2, 1, words, 0, base, 0));

    // The last word of one is the first word of the other, in another lane
    push_pair(make(memory_insn(1, 0, 1, 0, 4, 8), 2, 1, words, 0, base, 0),
              make(memory_insn(0, 0, 1, 0, 4, 16), 2, 1, words, 0, base + 4 * (words - 1), 0));
    push_pair(make(memory_insn(0, 0, 1, 0, 4, 20), 2, 1, words, 0, base + 4 * (words - 1), 0),
              make(memory_insn(1, 0, 1, 0, 4, 12), 2, 1, words, 0, base, 0));

    // Neighbouring words that do not meet
    push_pair(make(memory_insn(1, 0, 1, 0, 4, 8), 2, 1, words, 0, base, 0),
              make(memory_insn(0, 0, 1, 0, 4, 16), 2, 1, words, 0, base + 4 * words, 0));
    push_pair(make(memory_insn(0, 0, 1, 0, 4, 20), 2, 1, words, 0, base + 4 * words, 0),
              make(memory_insn(1, 0, 1, 0, 4, 12), 2, 1, words, 0, base, 0));

    // Unaligned byte accesses that share one byte, or only one word
    bytes = $urandom_range(vlmax(0, 1), 5);
    push_pair(make(memory_insn(1, 0, 1, 0, 1, 8), 0, 1, bytes, 0, base + 1, 0),
              make(memory_insn(0, 0, 1, 0, 1, 16), 0, 1, bytes, 0, base + bytes, 0));
    push_pair(make(memory_insn(1, 0, 1, 0, 1, 8), 0, 1, bytes, 0, base + 3, 0),
              make(memory_insn(1, 0, 1, 0, 1, 12), 0, 1, bytes, 0, base + 3 + bytes, 0));
    push_pair(make(memory_insn(0, 0, 1, 0, 1, 20), 0, 1, bytes, 0, base + 2 + bytes, 0),
              make(memory_insn(1, 0, 1, 0, 1, 12), 0, 1, bytes, 0, base + 2, 0));

    // Negative and zero strides against unit-stride accesses
    push_pair(make(memory_insn(1, 2, 1, 0, 4, 8), 2, 1, words, 0, base + 8 * words, -8),
              make(memory_insn(0, 0, 1, 0, 4, 16), 2, 1, words, 0, base, 0));
    push_pair(make(memory_insn(1, 0, 1, 0, 4, 12), 2, 1, words, 0, base, 0),
              make(memory_insn(0, 2, 1, 0, 4, 20), 2, 1, words, 0, base + 4 * (words - 1), -4));
    push_pair(make(memory_insn(1, 0, 1, 0, 4, 8), 2, 1, words, 0, base, 0),
              make(memory_insn(0, 2, 1, 0, 4, 16), 2, 1, words, 0, base + 8, 0));
    push_pair(make(memory_insn(0, 2, 1, 0, 4, 20), 2, 1, words, 0, base + 4, 0),
              make(memory_insn(1, 0, 1, 0, 4, 12), 2, 1, words, 0, base, 0));

    // Nonzero vstart: the store's range starts at element vstart, so a load
    // of the elements before it does not meet it and one of the rest does
    vstart = $urandom_range(words - 2, 1);
    push_pair(make(memory_insn(1, 0, 1, 0, 4, 8), 2, 1, words, vstart, base, 0),
              make(memory_insn(0, 0, 1, 0, 4, 16), 2, 1, vstart, 0, base, 0));
    push_pair(make(memory_insn(1, 0, 1, 0, 4, 12), 2, 1, words, vstart, base, 0),
              make(memory_insn(0, 0, 1, 0, 4, 20), 2, 1, words, 0, base + 4 * vstart, 0));
    push_check($sformatf("%s round %0d", name, round));
  end
endfunction

// Cycles from the first request to the last retirement, for loads behind
// stores to disjoint ranges and to overlapping ones: one pair at LMUL 8 and
// four pairs at LMUL 1. A load behind an overlapping store must not send a
// request before the store's last one has been granted.
task automatic run_overlap_rate();
  longint cycles[2][2];
  bit early;
  int saved_stall;
  int saved_pending;
  saved_stall = stall_percent;
  saved_pending = pending_percent;
  stall_percent = 0;
  pending_percent = 0;
  early = 1'b0;
  for (int overlapping = 0; overlapping < 2; overlapping++) begin
    drain();
    first_request_cycle = -1;
    first_load_cycle = -1;
    push_insn(make(memory_insn(1, 0, 1, 0, 4, 8), 2, 3, vlmax(2, 3), 0, LOCAL_BASE + 32'h1000, 0));
    push_insn(make(memory_insn(0, 0, 1, 0, 4, 16), 2, 3, vlmax(2, 3), 0,
                   LOCAL_BASE + (overlapping ? 32'h1040 : 32'h2000), 0));
    push_check(overlapping ? "load behind an overlapping store" : "load behind a disjoint store");
    drain();
    cycles[0][overlapping] = last_retire_cycle - first_request_cycle + 1;
    if (overlapping) early = (first_load_cycle <= last_store_cycle);

    drain();
    first_request_cycle = -1;
    for (int pair = 0; pair < 4; pair++) begin
      push_insn(make(memory_insn(1, 0, 1, 0, 4, 8 + pair), 2, 0, vlmax(2, 0), 0,
                     LOCAL_BASE + 32'h1000 + 32'(pair) * 32'h40, 0));
      push_insn(make(memory_insn(0, 0, 1, 0, 4, 16 + pair), 2, 0, vlmax(2, 0), 0,
                     LOCAL_BASE + 32'(pair) * 32'h40 + (overlapping ? 32'h1004 : 32'h2000), 0));
    end
    push_check(overlapping ? "loads behind overlapping stores" : "loads behind disjoint stores");
    drain();
    cycles[1][overlapping] = last_retire_cycle - first_request_cycle + 1;
  end
  $display("load behind a store at LMUL 8: %0d cycles disjoint, %0d cycles overlapping",
           cycles[0][0], cycles[0][1]);
  $display("load behind a store, four pairs at LMUL 1: %0d cycles disjoint, %0d cycles overlapping",
           cycles[1][0], cycles[1][1]);
  check(cycles[1][0] < cycles[1][1], "loads behind disjoint stores overlap with them");
  check(!early, "a load behind an overlapping store waits for its last grant");
  stall_percent = saved_stall;
  pending_percent = saved_pending;
endtask

int vdone_count = 0;

always @(posedge clk) if (rst_n && vdone_valid) vdone_count++;

// A serialized access faults with a younger memory instruction already
// queued behind it. When the fault is reported, nothing of the younger one
// may be visible, and the fault must name the right element.
task automatic run_fault_with_younger(vinsn_t older, vinsn_t younger, string name);
  vdone_t expected;
  int done_before;
  int waited;
  drain();
  older.serial = 1'b1;
  younger.serial = needs_serial(younger);
  done_before = vdone_count;
  expected = model.execute(older);
  vq = older;
  vq_valid = 1'b1;
  while (!vq_ready) @(negedge clk);
  @(posedge clk);
  vq_valid <= 1'b0;
  @(negedge clk);
  vq = younger;
  vq_valid = 1'b1;
  while (!vq_ready) @(negedge clk);
  @(posedge clk);
  vq_valid <= 1'b0;
  memory_instructions += 2;
  check(vdone_count == done_before, $sformatf("%s: the younger is queued before the fault", name));
  waited = 0;
  @(negedge clk);
  while (!vdone_valid && waited < 20000) begin
    @(negedge clk);
    waited++;
  end
  if (!vdone_valid) begin
    check(0, $sformatf("%s: no completion", name));
  end else begin
    check(vdone.fault, $sformatf("%s: the older one faults", name));
    check_done(older, expected);
    compare_vrf($sformatf("%s, when the fault is reported", name));
    compare_memory($sformatf("%s, when the fault is reported", name));
  end
  void'(model.execute(younger));
  push_check(name);
  drain();
endtask

task automatic run_faults_with_younger();
  bit [3:0][ 7:0] cfg;
  bit [3:0][31:0] addr;
  int saved_stall;
  saved_stall   = stall_percent;
  stall_percent = 50;
  // Misaligned middle element of a strided load, then a store
  run_fault_with_younger(
      make(memory_insn(0, 2, 1, 0, 4, 8), 2, 0, 6, 0, LOCAL_BASE + 32'h1000, 6),
      make(memory_insn(1, 0, 1, 0, 4, 16), 2, 1, vlmax(2, 1), 0, LOCAL_BASE + 32'h1000, 0),
      "misaligned strided load with a store behind it");
  // Misaligned strided store, then a load over the same words
  run_fault_with_younger(
      make(memory_insn(1, 2, 1, 0, 4, 16), 2, 0, 5, 0, LOCAL_BASE + 32'h1010, 10),
      make(memory_insn(0, 0, 1, 0, 4, 24), 2, 1, vlmax(2, 1), 0, LOCAL_BASE + 32'h1010, 0),
      "misaligned strided store with a load behind it");

  // User mode with one readable region
  cfg = '0;
  addr = '0;
  addr[0] = (LOCAL_BASE + 32'h1000) >> 2;
  cfg[0] = 8'h08;
  addr[1] = (LOCAL_BASE + 32'h1100) >> 2;
  cfg[1] = 8'h09;
  set_pmp(cfg, addr, 1'b1);
  run_fault_with_younger(
      make(memory_insn(0, 0, 1, 0, 4, 16), 2, 3, vlmax(2, 3), 0, LOCAL_BASE + 32'h10C0, 0),
      make(memory_insn(0, 0, 1, 0, 4, 8), 2, 1, vlmax(2, 1), 0, LOCAL_BASE + 32'h1000, 0),
      "load past a PMP region with a load behind it");
  run_fault_with_younger(
      make(memory_insn(1, 0, 1, 0, 4, 16), 2, 0, vlmax(2, 0), 0, LOCAL_BASE + 32'h1040, 0),
      make(memory_insn(0, 0, 1, 0, 4, 24), 2, 1, vlmax(2, 1), 0, LOCAL_BASE + 32'h1040, 0),
      "store to a read-only PMP region with a load behind it");
  set_pmp('0, '0, 1'b0);
  stall_percent = saved_stall;
endtask

// A serialized remote load stops at an error response in batch 1, 2 or 3
// while rows of its own are still taken, and two plain loads of two batches
// each follow it. The plain loads must take their rows from the row the
// commit side looks at next, so that both commit in program order.
task automatic run_abort_then_plain();
  allow_remote = 1'b1;
  for (int error_batch = 1; error_batch < 4; error_batch++) begin
    drain();
    push_insn(serial(make(memory_insn(0, 0, 1, 0, 4, 16), 2, 1, vlmax(2, 1), 0,
                          ERROR_BASE - 32'(16 * LANES * error_batch / 4), 0)));
    push_insn(make(memory_insn(0, 0, 1, 0, 4, 8), 2, 0, vlmax(2, 0), 0, LOCAL_BASE + 32'h1000, 0));
    push_insn(make(memory_insn(0, 0, 1, 0, 4, 24), 2, 0, vlmax(2, 0), 0, LOCAL_BASE + 32'h1200, 0));
    push_insn(make(memory_insn(1, 0, 1, 0, 4, 8), 2, 0, vlmax(2, 0), 0, LOCAL_BASE + 32'h1400, 0));
    push_check($sformatf("plain loads behind an error response in batch %0d", error_batch));
  end
  drain();
  allow_remote = 1'b0;
endtask

// Request rate of long fast-path accesses with every bank free. After its
// fixed latency an LMUL 8 access must request on every lane in every cycle
// until its last batch, and a second LMUL 8 load right behind it must start
// requesting in the cycle after the first one's last request.
typedef struct {
  longint first;
  longint last;
  int grants;
  int cycles;
} grant_span_t;

function automatic grant_span_t span_of(bit [31:0] low, bit [31:0] high);
  grant_span_t span;
  longint previous;
  span = '{first: -1, last: -1, grants: 0, cycles: 0};
  previous = -1;
  foreach (grant_log[index]) begin
    if (grant_log[index].addr >= low && grant_log[index].addr < high) begin
      if (span.first < 0) span.first = grant_log[index].cycle;
      span.last = grant_log[index].cycle;
      span.grants++;
      if (grant_log[index].cycle != previous) span.cycles++;
      previous = grant_log[index].cycle;
    end
  end
  return span;
endfunction

task automatic log_memory_list(vinsn_t insns[$], string name);
  drain();
  grant_log.delete();
  accept_log.delete();
  grant_logging = 1'b1;
  foreach (insns[index]) push_insn(insns[index]);
  push_check(name);
  drain();
  grant_logging = 1'b0;
endtask

task automatic log_memory_run(vinsn_t first, vinsn_t second, bit pair, string name);
  vinsn_t insns[$];
  insns.push_back(first);
  if (pair) insns.push_back(second);
  log_memory_list(insns, name);
endtask

// Cycles without a request between the last request of one access and the
// first of the next
function automatic int gap_between(grant_span_t first, grant_span_t second);
  return int'(second.first - first.last - 1);
endfunction

task automatic measure_stream(vinsn_t v, bit [31:0] low, bit [31:0] high, int batches,
                              string check_name, string what, output longint latency);
  grant_span_t span;
  vinsn_t unused;
  unused = '0;
  log_memory_run(v, unused, 1'b0, what);
  span = span_of(low, high);
  latency = (accept_log.size() != 0 && span.first >= 0) ? span.first - accept_log[0] : -1;
  $display("vlsu %s: %0d batches, %0d lane requests in %0d cycles (%0d with a request), first request %0d cycles after acceptance",
           what, batches, span.grants, span.last - span.first + 1, span.cycles, latency);
  check_named(span.first >= 0 && span.grants == LANES * batches &&
                  span.last - span.first + 1 == batches, check_name, $sformatf(
              "%s requests on every lane in every cycle (%0d requests in %0d cycles, expected %0d in %0d)",
              what, span.grants, span.last - span.first + 1, LANES * batches, batches));
endtask

task automatic run_vlsu_rates();
  int saved_stall;
  int saved_pending;
  int saved_hold;
  int vl32;
  int vl16;
  int bytes32;
  int batches32;
  grant_span_t first_span;
  grant_span_t second_span;
  int gap;
  bit [31:0] base_a;
  bit [31:0] base_b;
  longint latency;
  saved_stall = stall_percent;
  saved_pending = pending_percent;
  saved_hold = hold_percent;
  stall_percent = 0;
  pending_percent = 0;
  hold_percent = 0;
  vl32 = vlmax(2, 3);
  vl16 = vlmax(1, 3);
  bytes32 = 4 * vl32;
  batches32 = vl32 / LANES;
  base_a = LOCAL_BASE + 32'h1000;
  base_b = LOCAL_BASE + 32'h2000;

  // Unit stride, whole words
  measure_stream(make(memory_insn(0, 0, 1, 0, 4, 8), 2, 3, vl32, 0, base_a, 0), base_a,
                 base_a + bytes32, bytes32 / (4 * LANES), "vlsu_load_rate",
                 "LMUL 8 vle32.v", latency);
  check_named(latency == 8, "vlsu_first_request", $sformatf(
              "first request of a load into an empty unit (%0d cycles after acceptance, expected 8)",
              latency));
  measure_stream(make(memory_insn(1, 0, 1, 0, 4, 24), 2, 3, vl32, 0, base_b, 0), base_b,
                 base_b + bytes32, bytes32 / (4 * LANES), "vlsu_store_rate",
                 "LMUL 8 vse32.v", latency);

  // Strided, one element per lane per batch. The strides keep the lanes of
  // a batch on different banks.
  measure_stream(make(memory_insn(0, 2, 1, 11, 4, 8), 2, 3, vl32, 0, base_a, 8), base_a,
                 base_a + 8 * vl32, batches32, "vlsu_strided_rate", "LMUL 8 vlse32.v stride 8",
                 latency);
  measure_stream(make(memory_insn(0, 2, 1, 11, 4, 16), 2, 3, vl32, 0, base_b + 32'h0400, -4),
                 base_b + 32'h0400 - 4 * vl32, base_b + 32'h0404, batches32,
                 "vlsu_strided_reverse_rate", "LMUL 8 vlse32.v stride -4", latency);
  measure_stream(make(memory_insn(0, 2, 1, 11, 2, 8), 1, 3, vl16, 0, base_a, 6), base_a,
                 base_a + 6 * vl16, vl16 / LANES, "vlsu_strided16_rate",
                 "LMUL 8 vlse16.v stride 6", latency);

  // Two unit-stride loads back to back, to disjoint ranges and registers.
  // The stated gap is zero cycles.
  log_memory_run(make(memory_insn(0, 0, 1, 0, 4, 8), 2, 3, vl32, 0, base_a, 0),
                 make(memory_insn(0, 0, 1, 0, 4, 16), 2, 3, vl32, 0, base_b, 0), 1'b1,
                 "two LMUL 8 vle32.v");
  first_span = span_of(base_a, base_a + bytes32);
  second_span = span_of(base_b, base_b + bytes32);
  gap = int'(second_span.first - first_span.last - 1);
  $display("vlsu two LMUL 8 vle32.v: %0d and %0d cycles of requests, %0d cycles from first to last request, gap %0d",
           first_span.cycles, second_span.cycles, second_span.last - first_span.first + 1, gap);
  check_named(first_span.first >= 0 && second_span.first >= 0 && gap == 0 &&
                  second_span.last - first_span.first + 1 == 2 * batches32, "vlsu_load_gap",
              $sformatf(
              "two LMUL 8 loads request back to back (%0d cycles, expected %0d, gap %0d, expected 0)",
              second_span.last - first_span.first + 1, 2 * batches32, gap));

  // Batch count of misaligned byte loads: vl 4 at base mod 4 = 2 fits in
  // one batch, and 4 x LANES bytes at the same offset take two
  for (int wide = 0; wide < 2; wide++) begin
    int bytes;
    int batches;
    grant_span_t span;
    bytes = wide ? 4 * LANES : 4;
    batches = (2 + bytes + 4 * LANES - 1) / (4 * LANES);
    log_memory_run(make(memory_insn(0, 0, 1, 0, 1, 8), 0, 0, bytes, 0, base_a + 2, 0), '0, 1'b0,
                   $sformatf("vle8.v of %0d bytes at base mod 4 = 2", bytes));
    span = span_of(base_a, base_a + 32'h0100);
    $display("vlsu vle8.v of %0d bytes at base mod 4 = 2: %0d requests in %0d cycles", bytes,
             span.grants, span.cycles);
    check_named(span.first >= 0 && span.cycles == batches && span.last - span.first + 1 == batches,
                "vlsu_batch_count", $sformatf(
                "vle8.v of %0d bytes at base mod 4 = 2 (%0d cycles with a request, expected %0d)",
                bytes, span.cycles, batches));
  end

  // Three LMUL 1 loads, each following the one before without a gap
  begin
    vinsn_t insns[$];
    grant_span_t spans[3];
    int vl1;
    vl1 = vlmax(2, 0);
    for (int index = 0; index < 3; index++) begin
      insns.push_back(make(memory_insn(0, 0, 1, 0, 4, 8 + 4 * index), 2, 0, vl1, 0,
                           base_a + 32'(index) * 32'h0200, 0));
    end
    log_memory_list(insns, "three LMUL 1 vle32.v");
    for (int index = 0; index < 3; index++) begin
      spans[index] = span_of(base_a + 32'(index) * 32'h0200, base_a + 32'(index) * 32'h0200 + 4 * vl1);
    end
    $display("vlsu three LMUL 1 vle32.v: requests %0d-%0d, %0d-%0d, %0d-%0d, gaps %0d and %0d",
             spans[0].first, spans[0].last, spans[1].first, spans[1].last, spans[2].first,
             spans[2].last, gap_between(spans[0], spans[1]), gap_between(spans[1], spans[2]));
    check_named(spans[0].first >= 0 && spans[1].first >= 0 && spans[2].first >= 0 &&
                    gap_between(spans[0], spans[1]) == 0 &&
                    gap_between(spans[1], spans[2]) == 0, "vlsu_three_loads", $sformatf(
                "three LMUL 1 loads (gaps %0d and %0d, expected 0 and 0)",
                gap_between(spans[0], spans[1]), gap_between(spans[1], spans[2])));
  end

  // An unmasked load behind a masked one goes through the init cycle, and a
  // masked load waits until the generator is empty. Every mask bit is set,
  // so every element requests.
  push_insn(make(opv(6'b010111, 1'b1, 0, 0, OPIVX, 0), 2, 0, vlmax(2, 0), 0, 32'hFFFF_FFFF, 0));
  for (int masked_first = 0; masked_first < 2; masked_first++) begin
    string what;
    int expected_gap;
    what = masked_first ? "unmasked LMUL 8 vle32.v behind a masked one" :
        "masked LMUL 8 vle32.v behind an unmasked one";
    expected_gap = masked_first ? 2 : 6;
    log_memory_run(make(memory_insn(0, 0, !masked_first, 0, 4, 8), 2, 3, vl32, 0, base_a, 0),
                   make(memory_insn(0, 0, masked_first, 0, 4, 16), 2, 3, vl32, 0, base_b, 0), 1'b1,
                   what);
    first_span = span_of(base_a, base_a + bytes32);
    second_span = span_of(base_b, base_b + bytes32);
    gap = gap_between(first_span, second_span);
    $display("vlsu %s: gap %0d", what, gap);
    check_named(first_span.first >= 0 && second_span.first >= 0 && gap == expected_gap &&
                    second_span.grants == LANES * batches32,
                masked_first ? "vlsu_masked_gap" : "vlsu_masked_entry_gap", $sformatf(
                "%s (gap %0d, expected %0d)", what, gap, expected_gap));
  end

  // A load behind a store to the same words waits for the store's last
  // grant, then goes through the init cycle
  log_memory_run(make(memory_insn(1, 0, 1, 0, 4, 24), 2, 3, vl32, 0, base_a, 0),
                 make(memory_insn(0, 0, 1, 0, 4, 16), 2, 3, vl32, 0, base_a, 0), 1'b1,
                 "LMUL 8 vle32.v behind a vse32.v to the same words");
  begin
    longint store_last;
    longint load_first;
    store_last = -1;
    load_first = -1;
    foreach (grant_log[index]) begin
      if (grant_log[index].store) store_last = grant_log[index].cycle;
      else if (load_first < 0) load_first = grant_log[index].cycle;
    end
    gap = int'(load_first - store_last - 1);
    $display("vlsu LMUL 8 vle32.v behind an overlapping vse32.v: gap %0d", gap);
    check_named(store_last >= 0 && load_first >= 0 && gap == 6, "vlsu_overlap_gap", $sformatf(
                "load behind an overlapping store (gap %0d, expected 6)", gap));
  end

  stall_percent = saved_stall;
  pending_percent = saved_pending;
  hold_percent = saved_hold;
endtask

// A one-batch load B reaches the decode register while a long load A drains,
// with the generator idle, and an instruction C comes right behind B. C is
// either a store whose lane 0 writes the word of B's lane 1, while another
// port holds that word's bank, or a serialized remote load. C must be checked
// against B and wait for it.
task automatic run_follow_after_drain();
  int saved_stall;
  int saved_pending;
  int saved_hold;
  bit [31:0] base_a;
  bit [31:0] base_b;
  saved_stall = stall_percent;
  saved_pending = pending_percent;
  saved_hold = hold_percent;
  stall_percent = 0;
  pending_percent = 0;
  hold_percent = 0;
  base_a = LOCAL_BASE + 32'h1000;
  base_b = LOCAL_BASE + 32'h3000;
  for (int remote = 0; remote < 2; remote++) begin
    for (int held = 1; held <= 4; held++) begin
      for (int delay = 0; delay < 10; delay++) begin
        vinsn_t later;
        if (remote) begin
          later = serial(make(memory_insn(0, 0, 1, 0, 4, 24), 2, 1, vlmax(2, 1), 0,
                              REMOTE_BASE + 32'h0100, 0));
        end else begin
          later = make(memory_insn(1, 0, 1, 0, 4, 2), 2, 0, LANES, 0, base_b + 4, 0);
        end
        drain();
        push_insn(make(memory_insn(0, 0, 1, 0, 4, 8), 2, 3, vlmax(2, 3), 0, base_a, 0));
        while (dut.u_lsu.drain_state_r != 2'd1) @(negedge clk);
        repeat (delay) @(negedge clk);
        hold_word_lane = 1;
        hold_word_addr = base_b + 4;
        hold_word_cycles = held;
        push_insn(make(memory_insn(0, 0, 1, 0, 4, 1), 2, 0, LANES, 0, base_b, 0));
        push_insn(later);
        push_check($sformatf("%s behind a one-batch load that started while a long load drained (bank held %0d cycles, delay %0d)",
                             remote ? "serialized remote load" : "overlapping store", held, delay));
        drain();
        hold_word_lane = -1;
        hold_word_cycles = 0;
      end
    end
  end
  stall_percent = saved_stall;
  pending_percent = saved_pending;
  hold_percent = saved_hold;
endtask
