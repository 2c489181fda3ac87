// Reference semantics of the vector subset, element by element

import "DPI-C" function int unsigned fm_fp_element(
  input int unsigned funct6,
  input int unsigned cvt,
  input int unsigned vs2,
  input int unsigned op1,
  input int unsigned vd
);

import "DPI-C" function int unsigned fm_nlu_op(
  input int unsigned funct6,
  input int unsigned vs2_elem,
  input int unsigned scalar
);

import "DPI-C" function int unsigned fm_fp_reduce(
  input int unsigned funct6,
  input int unsigned elements[64],
  input byte unsigned active[64],
  input int unsigned count,
  input int unsigned lanes,
  input int unsigned scalar
);

class vector_model;
  int lanes;
  int vlenb;
  byte unsigned vrf[32][];
  bit [31:0] memory[int unsigned];
  bit [1:0] cluster_id;
  int tcdm_bytes;
  int l2_bytes;
  bit [7:0] pmp_cfg[4];
  bit [31:0] pmp_addr[4];
  bit priv_user;
  bit [31:0] error_base;
  bit [31:0] error_size;

  function new(int lanes_value);
    lanes = lanes_value;
    vlenb = 8 * lanes;
    foreach (vrf[register]) vrf[register] = new[vlenb];
  endfunction

  // Register-group elements, width in bytes
  function bit [31:0] get(int register, int index, int width);
    bit [31:0] value;
    int offset;
    value  = 0;
    offset = index * width;
    for (int part = 0; part < width; part++) begin
      value[8*part+:8] = vrf[register+(offset+part)/vlenb][(offset+part)%vlenb];
    end
    return value;
  endfunction

  function void set(int register, int index, int width, bit [31:0] value);
    int offset;
    offset = index * width;
    for (int part = 0; part < width; part++) begin
      vrf[register+(offset+part)/vlenb][(offset+part)%vlenb] = value[8*part+:8];
    end
  endfunction

  function bit get_bit(int register, int index);
    return vrf[register][index/8][index%8];
  endfunction

  function void set_bit(int register, int index, bit value);
    vrf[register][index/8][index%8] = value;
  endfunction

  function bit [31:0] read_byte_memory(bit [31:0] addr, int width);
    bit [31:0] word;
    bit [63:0] pair;
    word = memory.exists(addr >> 2) ? memory[addr>>2] : 0;
    pair = {32'd0, word} >> (8 * addr[1:0]);
    return (width == 4) ? pair[31:0] : (width == 2) ? {16'd0, pair[15:0]} : {24'd0, pair[7:0]};
  endfunction

  function void write_byte_memory(bit [31:0] addr, int width, bit [31:0] value);
    bit [31:0] word;
    word = memory.exists(addr >> 2) ? memory[addr>>2] : 0;
    for (int part = 0; part < width; part++) word[8*(addr[1:0]+part)+:8] = value[8*part+:8];
    memory[addr>>2] = word;
  endfunction

  // Where an address goes: 0 local, 1 remote, 2 unmapped or forbidden
  function int route(bit [31:0] addr);
    if (addr[31]) return 1;
    if (addr[31:28] == 4'h1 && addr[27:24] < 4) begin
      if (addr[23:0] >= tcdm_bytes) return 2;
      return (addr[25:24] == cluster_id) ? 0 : 1;
    end
    if (addr[31:24] == 8'h1C) return (addr[23:0] < l2_bytes) ? 1 : 2;
    return 2;
  endfunction

  function bit pmp_allows(bit [31:0] addr, bit store);
    bit [33:0] byte_addr;
    byte_addr = {2'b00, addr};
    for (int entry = 0; entry < 4; entry++) begin
      bit [33:0] low;
      bit [33:0] high;
      bit match;
      match = 0;
      case (pmp_cfg[entry][4:3])
        2'd1: begin
          low   = (entry == 0) ? 0 : {pmp_addr[entry-1], 2'b00};
          high  = {pmp_addr[entry], 2'b00};
          match = (byte_addr >= low) && (byte_addr < high);
        end
        2'd2: match = (byte_addr[33:2] == pmp_addr[entry]);
        2'd3: begin
          int size;
          size = 0;
          while (size < 32 && pmp_addr[entry][size]) size++;
          match = ((byte_addr[33:2] >> (size + 1)) == (pmp_addr[entry] >> (size + 1)));
        end
        default: match = 0;
      endcase
      if (match) begin
        if (!priv_user && !pmp_cfg[entry][7]) return 1;
        return store ? pmp_cfg[entry][1] : pmp_cfg[entry][0];
      end
    end
    return !priv_user;
  endfunction

  function bit in_error_window(bit [31:0] addr);
    return (addr >= error_base) && (addr < error_base + error_size);
  endfunction

  function bit [31:0] sext(bit [31:0] value, int width);
    case (width)
      1: return {{24{value[7]}}, value[7:0]};
      2: return {{16{value[15]}}, value[15:0]};
      default: return value;
    endcase
  endfunction

  function bit [31:0] trunc(bit [31:0] value, int width);
    case (width)
      1: return {24'd0, value[7:0]};
      2: return {16'd0, value[15:0]};
      default: return value;
    endcase
  endfunction

  function bit active(int index, bit masked);
    return !masked || get_bit(0, index);
  endfunction

  // Execute one instruction; returns the expected completion report
  function vdone_t execute(vinsn_t v);
    vdone_t done;
    bit [31:0] insn;
    bit [6:0] opcode;
    bit [2:0] funct3;
    bit [5:0] funct6;
    bit masked;
    int vd;
    int vs1;
    int vs2;
    int sew;
    int vl;
    int vstart;
    insn = v.insn;
    opcode = insn[6:0];
    funct3 = insn[14:12];
    funct6 = insn[31:26];
    masked = !insn[25];
    vd = insn[11:7];
    vs1 = insn[19:15];
    vs2 = insn[24:20];
    sew = 1 << v.vtype.vsew;
    vl = v.vl;
    vstart = v.vstart;
    done = '0;

    if (opcode == 7'h07 || opcode == 7'h27) begin
      done = memory_op(v);
    end else if (opcode == 7'h0B && funct6 inside {C0_VFREDSUM, C0_VFREDMAX, C0_VFREDMIN}) begin
      fp_reduce(v);
    end else if (opcode == 7'h0B) begin
      for (int index = vstart; index < vl; index++) begin
        bit [31:0] a;
        bit [31:0] b;
        bit [31:0] result;
        if (!active(index, masked)) continue;
        a = get(vs2, index, sew);
        b = (funct3 == 3'b000) ? get(vs1, index, sew) : v.rs1;
        if (funct6 == 6'b000000 || funct6 == 6'b000001) begin
          result = get(vd, index, 4);
          for (int part = 0; part < 4; part++) begin
            if (funct6 == 0) result += 32'($signed(a[8*part+:8]) * $signed(b[8*part+:8]));
            else result += 32'(a[8*part+:8] * b[8*part+:8]);
          end
        end else if (funct6 == 6'b000010) begin
          longint product;
          longint high;
          longint low;
          int shift;
          product = longint'($signed(a)) * longint'($signed(v.rs1[15:0]));
          shift   = v.rs1[20:16];
          if (shift > 0) product += longint'(1) << (shift - 1);
          product = product >>> shift;
          high = v.rs1[21] ? 32767 : 127;
          low = v.rs1[21] ? -32768 : -128;
          if (product > high) product = high;
          if (product < low) product = low;
          result = 32'(product);
        end else if (funct6[5:4] == 2'b10) begin
          result = fm_fp_element(funct6, vs1, a, b, get(vd, index, 4));
        end else begin
          result = fm_nlu_op(funct6, a, v.rs1);
        end
        set(vd, index, sew, trunc(result, sew));
      end
    end else begin
      done = arithmetic(v);
    end
    return done;
  endfunction

  function vdone_t arithmetic(vinsn_t v);
    vdone_t done;
    bit [31:0] insn;
    bit [2:0] funct3;
    bit [5:0] funct6;
    bit masked;
    int vd;
    int vs1;
    int vs2;
    int sew;
    int vl;
    int vstart;
    bit [31:0] scalar;
    insn = v.insn;
    funct3 = insn[14:12];
    funct6 = insn[31:26];
    masked = !insn[25];
    vd = insn[11:7];
    vs1 = insn[19:15];
    vs2 = insn[24:20];
    sew = 1 << v.vtype.vsew;
    vl = v.vl;
    vstart = v.vstart;
    done = '0;
    scalar = (funct3 == 3'b011) ? {{27{insn[19]}}, insn[19:15]} : v.rs1;

    // OPMVV and OPMVX
    if (funct3 == 3'b010 || funct3 == 3'b110) begin
      if (funct6[5:3] == 3'b000 && funct3 == 3'b010) begin
        bit [31:0] acc;
        acc = sext(get(vs1, 0, sew), sew);
        if (funct6 inside {6'b000100, 6'b000110}) acc = get(vs1, 0, sew);
        for (int index = 0; index < vl; index++) begin
          bit [31:0] element;
          if (!active(index, masked)) continue;
          element = get(vs2, index, sew);
          case (funct6[2:0])
            3'd0: acc += element;
            3'd1: acc &= element;
            3'd2: acc |= element;
            3'd3: acc ^= element;
            3'd4: if (element < trunc(acc, sew)) acc = element;
            3'd5: if ($signed(sext(element, sew)) < $signed(sext(acc, sew))) acc = element;
            3'd6: if (element > trunc(acc, sew)) acc = element;
            default: if ($signed(sext(element, sew)) > $signed(sext(acc, sew))) acc = element;
          endcase
        end
        if (vl > 0) set(vd, 0, sew, trunc(acc, sew));
      end else if (funct6 == 6'b010000 && funct3 == 3'b010) begin
        if (vs1 == 5'b00000) begin
          done.result = sext(get(vs2, 0, sew), sew);
        end else begin
          int count;
          int first;
          count = 0;
          first = -1;
          for (int index = 0; index < vl; index++) begin
            if (get_bit(vs2, index) && active(index, masked)) begin
              count++;
              if (first < 0) first = index;
            end
          end
          done.result = (vs1 == 5'b10000) ? count : first;
        end
      end else if (funct6 == 6'b010000) begin
        if (vstart < vl) set(vd, 0, sew, trunc(v.rs1, sew));
      end else if (funct6[5:3] == 3'b011) begin
        for (int index = vstart; index < vl; index++) begin
          bit a;
          bit b;
          bit result;
          a = get_bit(vs2, index);
          b = get_bit(vs1, index);
          case (funct6[2:0])
            3'd0: result = a & !b;
            3'd1: result = a & b;
            3'd2: result = a | b;
            3'd3: result = a ^ b;
            3'd4: result = a | !b;
            3'd5: result = !(a & b);
            3'd6: result = !(a | b);
            default: result = !(a ^ b);
          endcase
          set_bit(vd, index, result);
        end
      end else begin
        for (int index = vstart; index < vl; index++) begin
          longint a;
          longint b;
          bit [31:0] result;
          bit [63:0] product;
          if (!active(index, masked)) continue;
          a = get(vs2, index, sew);
          b = (funct3 == 3'b010) ? get(vs1, index, sew) : trunc(v.rs1, sew);
          case (funct6)
            6'b100111: begin
              product =
                  64'(longint'($signed(sext(32'(a), sew))) * longint'($signed(sext(32'(b), sew))));
              result = 32'(product >> (8 * sew));
            end
            6'b100100: begin
              product = 64'(a * b);
              result  = 32'(product >> (8 * sew));
            end
            6'b101101: result = 32'(a * b) + get(vd, index, sew);
            default:   result = 32'(a * b);
          endcase
          set(vd, index, sew, trunc(result, sew));
        end
      end
      return done;
    end

    // Widening reductions
    if (funct6 == 6'b110000 || funct6 == 6'b110001) begin
      bit [31:0] acc;
      acc = get(vs1, 0, 2 * sew);
      for (int index = 0; index < vl; index++) begin
        if (!active(index, masked)) continue;
        if (funct6 == 6'b110001) acc += sext(get(vs2, index, sew), sew);
        else acc += get(vs2, index, sew);
      end
      if (vl > 0) set(vd, 0, 2 * sew, trunc(acc, 2 * sew));
      return done;
    end

    // OPIVV, OPIVX, OPIVI
    for (int index = vstart; index < vl; index++) begin
      bit [31:0] a;
      bit [31:0] b;
      bit [31:0] result;
      bit compare;
      int shift;
      a = get(vs2, index, sew);
      b = (funct3 == 3'b000) ? get(vs1, index, sew) : trunc(scalar, sew);
      shift = b & (8 * sew - 1);
      if (funct6 == 6'b010111) begin
        if (!masked) set(vd, index, sew, b);
        else set(vd, index, sew, get_bit(0, index) ? b : a);
        continue;
      end
      if (!active(index, masked)) continue;
      compare = 0;
      result  = 0;
      case (funct6)
        6'b000000: result = a + b;
        6'b000010: result = a - b;
        6'b000011: result = b - a;
        6'b000100: result = (a < b) ? a : b;
        6'b000101: result = ($signed(sext(a, sew)) < $signed(sext(b, sew))) ? a : b;
        6'b000110: result = (a > b) ? a : b;
        6'b000111: result = ($signed(sext(a, sew)) > $signed(sext(b, sew))) ? a : b;
        6'b001001: result = a & b;
        6'b001010: result = a | b;
        6'b001011: result = a ^ b;
        6'b100101: result = a << shift;
        6'b101000: result = a >> shift;
        6'b101001: result = $signed(sext(a, sew)) >>> shift;
        6'b011000: compare = (a == b);
        6'b011001: compare = (a != b);
        6'b011010: compare = (a < b);
        6'b011011: compare = $signed(sext(a, sew)) < $signed(sext(b, sew));
        6'b011100: compare = (a <= b);
        6'b011101: compare = $signed(sext(a, sew)) <= $signed(sext(b, sew));
        6'b011110: compare = (a > b);
        default:   compare = $signed(sext(a, sew)) > $signed(sext(b, sew));
      endcase
      if (funct6[5:3] == 3'b011) set_bit(vd, index, compare);
      else set(vd, index, sew, trunc(result, sew));
    end
    return done;
  endfunction

  // Floating-point reductions write element 0 of vd unless no element is in the body
  function void fp_reduce(vinsn_t v);
    int unsigned elements[64];
    byte unsigned active_elements[64];
    bit masked;
    int vl;
    masked = !v.insn[25];
    vl = v.vl;
    if (vl == 0 || v.vstart >= vl) return;
    for (int index = 0; index < 64; index++) begin
      elements[index] = 0;
      active_elements[index] = 0;
      if (index < vl) begin
        elements[index] = get(v.insn[24:20], index, 4);
        active_elements[index] = (index >= v.vstart) && active(index, masked);
      end
    end
    set(v.insn[11:7], 0, 4, fm_fp_reduce(v.insn[31:26], elements, active_elements, vl, lanes,
                                         get(v.insn[19:15], 0, 4)));
  endfunction

  // Loads and stores, with the element checks of a serialized access
  function vdone_t memory_op(vinsn_t v);
    vdone_t done;
    bit [31:0] insn;
    bit store;
    bit masked;
    int vd;
    int vs2;
    int mop;
    int width;
    int eew;
    int index_eew;
    int evl;
    int sew;
    bit mask_access;
    insn = v.insn;
    store = (insn[6:0] == 7'h27);
    masked = !insn[25];
    vd = insn[11:7];
    vs2 = insn[24:20];
    mop = insn[27:26];
    width = (insn[14:12] == 3'b101) ? 2 : (insn[14:12] == 3'b110) ? 4 : 1;
    sew = 1 << v.vtype.vsew;
    mask_access = (mop == 0) && (vs2 == 5'b01011);
    eew = (mop == 1 || mop == 3) ? sew : width;
    index_eew = width;
    evl = v.vl;
    if (mask_access) begin
      eew = 1;
      evl = (v.vl + 7) / 8;
      masked = 0;
    end
    done = '0;

    for (int index = v.vstart; index < evl; index++) begin
      bit [31:0] addr;
      int where;
      if (!active(index, masked)) continue;
      case (mop)
        2: addr = v.rs1 + index * v.rs2;
        1, 3: addr = v.rs1 + get(vs2, index, index_eew);
        default: addr = v.rs1 + index * eew;
      endcase
      where = route(addr);
      if (v.serial) begin
        bit misaligned;
        misaligned = (addr % eew) != 0;
        if (misaligned || where == 2 || !pmp_allows(
                addr, store
            ) || (where == 1 && in_error_window(
                addr
            ))) begin
          done.fault = 1;
          done.index = VSTART_W'(index);
          done.tval  = addr;
          if (misaligned) done.cause = store ? 4'd6 : 4'd4;
          else done.cause = store ? 4'd7 : 4'd5;
          return done;
        end
      end
      if (store) write_byte_memory(addr, eew, get(vd, index, eew));
      else set(vd, index, eew, read_byte_memory(addr, eew));
    end
    return done;
  endfunction
endclass
