// Vector instructions: configuration, memory, integer arithmetic and custom-0
#include "fm_model_vector.h"

#include <algorithm>
#include <vector>

#include "fm_fp_model.h"
#include "fm_nlu_model.h"

namespace fm {

namespace {

uint32_t field(uint32_t value, unsigned high, unsigned low) {
  return (value >> low) & ((1u << (high - low + 1)) - 1);
}

uint32_t width_mask(unsigned width) { return width == 32 ? 0xFFFFFFFFu : ((1u << width) - 1); }

int64_t signed_of(uint32_t value, unsigned width) {
  const unsigned shift = 32 - width;
  return static_cast<int32_t>(value << shift) >> shift;
}

// Major opcodes
constexpr uint32_t kOpLoad = 0x07;
constexpr uint32_t kOpStore = 0x27;
constexpr uint32_t kOpVector = 0x57;
constexpr uint32_t kOpCustom0 = 0x0B;

// OP-V funct3 forms
enum Form : uint32_t { kIvv = 0, kFvv = 1, kMvv = 2, kIvi = 3, kIvx = 4, kFvf = 5, kMvx = 6, kCfg = 7 };

}  // namespace

int32_t requantize(int32_t value, uint32_t control) {
  const int64_t scale = static_cast<int16_t>(control & 0xFFFF);
  const unsigned shift = field(control, 20, 16);
  const bool wide = control & (1u << 21);
  int64_t product = static_cast<int64_t>(value) * scale;
  if (shift > 0) product += int64_t{1} << (shift - 1);
  product >>= shift;
  const int64_t high = wide ? 32767 : 127;
  const int64_t low = wide ? -32768 : -128;
  return static_cast<int32_t>(std::min(high, std::max(low, product)));
}

VectorUnit::VectorUnit(Hart &hart) : hart_(hart), vlenb_(static_cast<unsigned>(hart.vregs.size() / 32)) {}

void VectorUnit::require(bool condition) const {
  if (!condition) throw Trap{kIllegal, insn_};
}

void VectorUnit::require_aligned(unsigned reg, unsigned group) const {
  require(group <= 8 && reg % group == 0 && reg + group <= 32);
}

// An aligned destination group overlaps the mask only when it starts at v0
void VectorUnit::require_no_v0_overlap(unsigned vd, bool vm) const {
  if (!vm) require(vd != 0);
}

unsigned VectorUnit::sew() const { return 8u << field(hart_.vtype, 5, 3); }

unsigned VectorUnit::lmul() const { return 1u << field(hart_.vtype, 2, 0); }

uint32_t VectorUnit::vlmax(unsigned sew_bits, unsigned lmul_value) const {
  return vlenb_ * 8 / sew_bits * lmul_value;
}

uint32_t VectorUnit::element(unsigned reg, uint32_t index, unsigned width) const {
  const size_t offset = reg * vlenb_ + index * (width / 8);
  uint32_t value = 0;
  for (unsigned b = 0; b < width / 8; ++b) value |= static_cast<uint32_t>(hart_.vregs[offset + b]) << (8 * b);
  return value;
}

void VectorUnit::set_element(unsigned reg, uint32_t index, unsigned width, uint32_t value) {
  const size_t offset = reg * vlenb_ + index * (width / 8);
  for (unsigned b = 0; b < width / 8; ++b) hart_.vregs[offset + b] = static_cast<uint8_t>(value >> (8 * b));
}

bool VectorUnit::mask_bit(unsigned reg, uint32_t index) const {
  return (hart_.vregs[reg * vlenb_ + index / 8] >> (index % 8)) & 1;
}

void VectorUnit::set_mask_bit(unsigned reg, uint32_t index, bool value) {
  uint8_t &byte = hart_.vregs[reg * vlenb_ + index / 8];
  byte = static_cast<uint8_t>(value ? (byte | (1u << (index % 8))) : (byte & ~(1u << (index % 8))));
}

bool VectorUnit::active(uint32_t index, bool vm) const { return vm || mask_bit(0, index); }

void VectorUnit::record(unsigned first, unsigned count, fm_commit_t &commit) {
  for (unsigned r = first; r < first + count && commit.vreg_count < FM_MAX_VREG_WRITES; ++r) {
    const unsigned slot = commit.vreg_count++;
    commit.vreg_index[slot] = r;
    for (unsigned w = 0; w < FM_VREG_WORDS; ++w) {
      commit.vreg_data[slot][w] = w * 4 < vlenb_ ? element(r, w, 32) : 0;
    }
  }
  hart_.mark_vector_dirty();
}

void VectorUnit::execute(uint32_t insn, fm_commit_t &commit) {
  insn_ = insn;
  const uint32_t opcode = field(insn, 6, 0);
  if (opcode == kOpVector && field(insn, 14, 12) == kCfg) {
    set_config(insn, commit);
    return;
  }
  require(!(hart_.vtype & 0x80000000u));
  if (opcode == kOpLoad || opcode == kOpStore) {
    memory(insn, commit);
  } else if (opcode == kOpCustom0) {
    custom(insn, commit);
  } else {
    arithmetic(insn, commit);
  }
}

// vsetvli, vsetivli, vsetvl
void VectorUnit::set_config(uint32_t insn, fm_commit_t &commit) {
  const unsigned rd = field(insn, 11, 7);
  const unsigned rs1 = field(insn, 19, 15);
  uint32_t new_vtype = 0;
  uint32_t avl = 0;
  bool keep_vl = false;

  if (!(insn & 0x80000000u)) {
    new_vtype = field(insn, 30, 20);
  } else if (field(insn, 31, 30) == 3) {
    new_vtype = field(insn, 29, 20);
  } else if (field(insn, 31, 25) == 0x40) {
    new_vtype = hart_.x(field(insn, 24, 20));
  } else {
    throw Trap{kIllegal, insn};
  }

  if (field(insn, 31, 30) == 3) {
    avl = rs1;
  } else if (rs1 != 0) {
    avl = hart_.x(rs1);
  } else if (rd != 0) {
    avl = 0xFFFFFFFFu;
  } else {
    keep_vl = true;
  }

  const unsigned vsew = field(new_vtype, 5, 3);
  const unsigned vlmul = field(new_vtype, 2, 0);
  const bool legal = vsew <= 2 && vlmul <= 3 && (new_vtype >> 8) == 0;
  if (!legal) {
    hart_.vtype = 0x80000000u;
    hart_.vl = 0;
  } else {
    const uint32_t max = vlmax(8u << vsew, 1u << vlmul);
    if (keep_vl) {
      // Keeping vl across a VLMAX change is reserved, so we clip vl to the new VLMAX
      hart_.vl = std::min(hart_.vl, max);
    } else {
      hart_.vl = std::min(avl, max);
    }
    hart_.vtype = new_vtype;
  }
  hart_.vstart = 0;
  hart_.mark_vector_dirty();
  hart_.set_x(rd, hart_.vl, commit);
}

// Loads and stores
void VectorUnit::memory(uint32_t insn, fm_commit_t &commit) {
  const bool is_store = field(insn, 6, 0) == kOpStore;
  const unsigned vd = field(insn, 11, 7);
  const unsigned width = field(insn, 14, 12);
  const unsigned rs1 = field(insn, 19, 15);
  const unsigned field_24_20 = field(insn, 24, 20);
  const bool vm = field(insn, 25, 25);
  const unsigned mop = field(insn, 27, 26);
  const bool mew = field(insn, 28, 28);
  const unsigned nf = field(insn, 31, 29);

  require(!mew && nf == 0);
  unsigned eew = 0;
  switch (width) {
    case 0:
      eew = 8;
      break;
    case 5:
      eew = 16;
      break;
    case 6:
      eew = 32;
      break;
    default:
      require(false);
  }

  const uint32_t base = hart_.x(rs1);
  const unsigned sew_bits = sew();
  const unsigned lmul_value = lmul();

  // Mask load and store
  if (mop == 0 && field_24_20 == 0x0B) {
    require(vm && eew == 8);
    const uint32_t evl = (hart_.vl + 7) / 8;
    for (uint32_t i = hart_.vstart; i < evl; ++i) {
      try {
        if (is_store) {
          hart_.vector_store(base + i, 1, element(vd, i, 8), commit);
        } else {
          set_element(vd, i, 8, hart_.vector_load(base + i, 1));
        }
      } catch (Trap &) {
        hart_.vstart = i;
        if (!is_store) record(vd, 1, commit);
        throw;
      }
    }
    hart_.vstart = 0;
    if (!is_store) record(vd, 1, commit);
    return;
  }

  const bool indexed = mop == 1 || mop == 3;
  const bool strided = mop == 2;
  if (mop == 0) require(field_24_20 == 0);

  // Data uses SEW for indexed accesses and EEW otherwise
  const unsigned data_bits = indexed ? sew_bits : eew;
  const unsigned data_group_eighths = data_bits * lmul_value * 8 / sew_bits;
  require(data_group_eighths >= 1 && data_group_eighths <= 64);
  const unsigned data_group = std::max(1u, data_group_eighths / 8);
  require_aligned(vd, data_group);
  if (!is_store) require_no_v0_overlap(vd, vm);

  unsigned index_group = 1;
  const unsigned vs2 = field_24_20;
  if (indexed) {
    const unsigned index_eighths = eew * lmul_value * 8 / sew_bits;
    require(index_eighths >= 1 && index_eighths <= 64);
    index_group = std::max(1u, index_eighths / 8);
    require_aligned(vs2, index_group);
    if (!is_store) {
      // A load destination may only overlap its index group where the standard allows it
      const bool overlap = vd < vs2 + index_group && vs2 < vd + data_group;
      if (overlap) {
        const bool same_width = eew == data_bits;
        const bool lowest = eew > data_bits && vd == vs2;
        const bool highest = eew < data_bits && index_group == 1 && vs2 == vd + data_group - 1;
        require(same_width || lowest || highest);
      }
    }
  }

  const uint32_t stride = strided ? hart_.x(field_24_20) : 0;
  const unsigned bytes = data_bits / 8;
  for (uint32_t i = hart_.vstart; i < hart_.vl; ++i) {
    if (!active(i, vm)) continue;
    uint32_t address = base;
    if (indexed) {
      address = base + element(vs2, i, eew);
    } else if (strided) {
      address = base + i * stride;
    } else {
      address = base + i * bytes;
    }
    try {
      if (is_store) {
        hart_.vector_store(address, bytes, element(vd, i, data_bits), commit);
      } else {
        set_element(vd, i, data_bits, hart_.vector_load(address, bytes));
      }
    } catch (Trap &) {
      hart_.vstart = i;
      if (!is_store) record(vd, data_group, commit);
      throw;
    }
  }
  hart_.vstart = 0;
  if (!is_store) record(vd, data_group, commit);
}

// OP-V dispatch
void VectorUnit::arithmetic(uint32_t insn, fm_commit_t &commit) {
  const uint32_t form = field(insn, 14, 12);
  const uint32_t funct6 = field(insn, 31, 26);
  require(form != kFvv && form != kFvf);

  if (form == kMvv || form == kMvx) {
    if (form == kMvv && funct6 <= 0x07) {
      reduction(insn, commit);
    } else if (form == kMvv && funct6 >= 0x18 && funct6 <= 0x1F) {
      mask_logic(insn, commit);
    } else if (funct6 == 0x10) {
      scalar_move(insn, commit);
    } else {
      multiply_op(insn, commit);
    }
    return;
  }
  if (form == kIvv && (funct6 == 0x30 || funct6 == 0x31)) {
    reduction(insn, commit);
    return;
  }
  integer_op(insn, commit);
}

// Integer ALU operations, .vv .vx .vi
void VectorUnit::integer_op(uint32_t insn, fm_commit_t &commit) {
  const unsigned vd = field(insn, 11, 7);
  const unsigned form = field(insn, 14, 12);
  const unsigned rs1 = field(insn, 19, 15);
  const unsigned vs2 = field(insn, 24, 20);
  const bool vm = field(insn, 25, 25);
  const unsigned funct6 = field(insn, 31, 26);
  const unsigned width = sew();
  const unsigned group = lmul();
  const uint32_t mask = width_mask(width);

  enum class Kind { kArith, kCompare, kMerge };
  Kind kind = Kind::kArith;
  switch (funct6) {
    case 0x00:  // vadd
    case 0x09:  // vand
    case 0x0A:  // vor
    case 0x0B:  // vxor
    case 0x25:  // vsll
    case 0x28:  // vsrl
    case 0x29:  // vsra
      break;
    case 0x02:  // vsub
    case 0x04:  // vminu
    case 0x05:  // vmin
    case 0x06:  // vmaxu
    case 0x07:  // vmax
      require(form != kIvi);
      break;
    case 0x03:  // vrsub
      require(form != kIvv);
      break;
    case 0x18:  // vmseq
    case 0x19:  // vmsne
    case 0x1C:  // vmsleu
    case 0x1D:  // vmsle
      kind = Kind::kCompare;
      break;
    case 0x1A:  // vmsltu
    case 0x1B:  // vmslt
      require(form != kIvi);
      kind = Kind::kCompare;
      break;
    case 0x1E:  // vmsgtu
    case 0x1F:  // vmsgt
      require(form != kIvv);
      kind = Kind::kCompare;
      break;
    case 0x17:  // vmerge, vmv.v
      kind = Kind::kMerge;
      break;
    default:
      require(false);
  }

  // Scalar operand
  uint32_t scalar = 0;
  if (form == kIvx) {
    scalar = hart_.x(rs1) & mask;
  } else if (form == kIvi) {
    const bool unsigned_immediate = funct6 == 0x25 || funct6 == 0x28 || funct6 == 0x29;
    scalar = unsigned_immediate ? rs1 : static_cast<uint32_t>(signed_of(rs1, 5)) & mask;
  }

  require_aligned(vs2, group);
  if (form == kIvv) require_aligned(rs1, group);
  if (kind == Kind::kCompare) {
    // A mask result may overlap a source group only at its first register
    auto overlaps = [&](unsigned source) {
      return group > 1 && vd >= source && vd < source + group && vd != source;
    };
    require(!overlaps(vs2) && !(form == kIvv && overlaps(rs1)));
  } else {
    require_aligned(vd, group);
    if (kind == Kind::kMerge) {
      if (vm) {
        require(vs2 == 0);
      } else {
        require(vd != 0);
      }
    } else {
      require_no_v0_overlap(vd, vm);
    }
  }

  const uint32_t shift_mask = width - 1;
  for (uint32_t i = hart_.vstart; i < hart_.vl; ++i) {
    const bool merge = kind == Kind::kMerge;
    if (!merge && !active(i, vm)) continue;
    const uint32_t a = element(vs2, i, width);
    const uint32_t b = form == kIvv ? element(rs1, i, width) : scalar;
    const int64_t sa = signed_of(a, width);
    const int64_t sb = signed_of(b, width);
    uint32_t result = 0;
    bool flag = false;
    switch (funct6) {
      case 0x00:
        result = a + b;
        break;
      case 0x02:
        result = a - b;
        break;
      case 0x03:
        result = b - a;
        break;
      case 0x04:
        result = std::min(a, b);
        break;
      case 0x05:
        result = static_cast<uint32_t>(std::min(sa, sb));
        break;
      case 0x06:
        result = std::max(a, b);
        break;
      case 0x07:
        result = static_cast<uint32_t>(std::max(sa, sb));
        break;
      case 0x09:
        result = a & b;
        break;
      case 0x0A:
        result = a | b;
        break;
      case 0x0B:
        result = a ^ b;
        break;
      case 0x25:
        result = a << (b & shift_mask);
        break;
      case 0x28:
        result = a >> (b & shift_mask);
        break;
      case 0x29:
        result = static_cast<uint32_t>(sa >> (b & shift_mask));
        break;
      case 0x18:
        flag = a == b;
        break;
      case 0x19:
        flag = a != b;
        break;
      case 0x1A:
        flag = a < b;
        break;
      case 0x1B:
        flag = sa < sb;
        break;
      case 0x1C:
        flag = a <= b;
        break;
      case 0x1D:
        flag = sa <= sb;
        break;
      case 0x1E:
        flag = a > b;
        break;
      case 0x1F:
        flag = sa > sb;
        break;
      case 0x17:
        result = (vm || mask_bit(0, i)) ? b : a;
        break;
      default:
        break;
    }
    if (kind == Kind::kCompare) {
      set_mask_bit(vd, i, flag);
    } else {
      set_element(vd, i, width, result & width_mask(width));
    }
  }
  hart_.vstart = 0;
  record(vd, kind == Kind::kCompare ? 1 : group, commit);
}

// vmul, vmulh, vmulhu and vmacc, .vv .vx
void VectorUnit::multiply_op(uint32_t insn, fm_commit_t &commit) {
  const unsigned vd = field(insn, 11, 7);
  const unsigned form = field(insn, 14, 12);
  const unsigned rs1 = field(insn, 19, 15);
  const unsigned vs2 = field(insn, 24, 20);
  const bool vm = field(insn, 25, 25);
  const unsigned funct6 = field(insn, 31, 26);
  const unsigned width = sew();
  const unsigned group = lmul();
  const uint32_t mask = width_mask(width);

  switch (funct6) {
    case 0x24:  // vmulhu
    case 0x25:  // vmul
    case 0x27:  // vmulh
    case 0x2D:  // vmacc
      break;
    default:
      require(false);
  }
  require_aligned(vd, group);
  require_aligned(vs2, group);
  if (form == kMvv) require_aligned(rs1, group);
  require_no_v0_overlap(vd, vm);

  const uint32_t scalar = hart_.x(rs1) & mask;
  for (uint32_t i = hart_.vstart; i < hart_.vl; ++i) {
    if (!active(i, vm)) continue;
    const uint32_t a = element(vs2, i, width);
    const uint32_t b = form == kMvv ? element(rs1, i, width) : scalar;
    const uint32_t d = element(vd, i, width);
    const int64_t sa = signed_of(a, width);
    const int64_t sb = signed_of(b, width);
    uint32_t result = 0;
    switch (funct6) {
      case 0x24:
        result = static_cast<uint32_t>((static_cast<uint64_t>(a) * b) >> width);
        break;
      case 0x25:
        result = a * b;
        break;
      case 0x27:
        result = static_cast<uint32_t>((sa * sb) >> width);
        break;
      default:
        result = b * a + d;
        break;
    }
    set_element(vd, i, width, result & mask);
  }
  hart_.vstart = 0;
  record(vd, group, commit);
}

// Single-width and widening integer reductions
void VectorUnit::reduction(uint32_t insn, fm_commit_t &commit) {
  const unsigned vd = field(insn, 11, 7);
  const unsigned form = field(insn, 14, 12);
  const unsigned vs1 = field(insn, 19, 15);
  const unsigned vs2 = field(insn, 24, 20);
  const bool vm = field(insn, 25, 25);
  const unsigned funct6 = field(insn, 31, 26);
  const unsigned width = sew();
  const unsigned group = lmul();
  const bool widening = form == kIvv;

  require(hart_.vstart == 0);
  require_aligned(vs2, group);
  const unsigned result_width = widening ? 2 * width : width;
  require(result_width <= 32);
  if (hart_.vl == 0) {
    record(vd, 1, commit);
    return;
  }

  const uint32_t result_mask = width_mask(result_width);
  uint32_t accumulator = element(vs1, 0, result_width);
  for (uint32_t i = 0; i < hart_.vl; ++i) {
    if (!active(i, vm)) continue;
    const uint32_t a = element(vs2, i, width);
    const int64_t sa = signed_of(a, width);
    const int64_t sacc = signed_of(accumulator, result_width);
    if (widening) {
      const uint32_t extended = funct6 == 0x31 ? static_cast<uint32_t>(sa) : a;
      accumulator = (accumulator + extended) & result_mask;
      continue;
    }
    switch (funct6) {
      case 0x00:
        accumulator = accumulator + a;
        break;
      case 0x01:
        accumulator = accumulator & a;
        break;
      case 0x02:
        accumulator = accumulator | a;
        break;
      case 0x03:
        accumulator = accumulator ^ a;
        break;
      case 0x04:
        accumulator = std::min(accumulator, a);
        break;
      case 0x05:
        accumulator = static_cast<uint32_t>(std::min(sacc, sa));
        break;
      case 0x06:
        accumulator = std::max(accumulator, a);
        break;
      default:
        accumulator = static_cast<uint32_t>(std::max(sacc, sa));
        break;
    }
    accumulator &= result_mask;
  }
  set_element(vd, 0, result_width, accumulator);
  record(vd, 1, commit);
}

// Mask-register logical instructions
void VectorUnit::mask_logic(uint32_t insn, fm_commit_t &commit) {
  const unsigned vd = field(insn, 11, 7);
  const unsigned vs1 = field(insn, 19, 15);
  const unsigned vs2 = field(insn, 24, 20);
  const bool vm = field(insn, 25, 25);
  const unsigned funct6 = field(insn, 31, 26);
  require(vm);

  for (uint32_t i = hart_.vstart; i < hart_.vl; ++i) {
    const bool a = mask_bit(vs2, i);
    const bool b = mask_bit(vs1, i);
    bool result = false;
    switch (funct6) {
      case 0x18:
        result = a && !b;
        break;
      case 0x19:
        result = a && b;
        break;
      case 0x1A:
        result = a || b;
        break;
      case 0x1B:
        result = a != b;
        break;
      case 0x1C:
        result = a || !b;
        break;
      case 0x1D:
        result = !(a && b);
        break;
      case 0x1E:
        result = !(a || b);
        break;
      default:
        result = a == b;
        break;
    }
    set_mask_bit(vd, i, result);
  }
  hart_.vstart = 0;
  record(vd, 1, commit);
}

// vmv.x.s, vcpop.m, vfirst.m, vmv.s.x
void VectorUnit::scalar_move(uint32_t insn, fm_commit_t &commit) {
  const unsigned vd = field(insn, 11, 7);
  const unsigned form = field(insn, 14, 12);
  const unsigned rs1 = field(insn, 19, 15);
  const unsigned vs2 = field(insn, 24, 20);
  const bool vm = field(insn, 25, 25);
  const unsigned width = sew();

  if (form == kMvx) {
    require(vm && vs2 == 0);
    if (hart_.vstart < hart_.vl) set_element(vd, 0, width, hart_.x(rs1) & width_mask(width));
    hart_.vstart = 0;
    record(vd, 1, commit);
    return;
  }

  switch (rs1) {
    case 0x00: {  // vmv.x.s
      require(vm);
      hart_.set_x(vd, static_cast<uint32_t>(signed_of(element(vs2, 0, width), width)), commit);
      hart_.vstart = 0;
      return;
    }
    case 0x10:
    case 0x11: {  // vcpop.m, vfirst.m
      require(hart_.vstart == 0);
      uint32_t count = 0;
      int32_t first = -1;
      for (uint32_t i = 0; i < hart_.vl; ++i) {
        if (!active(i, vm) || !mask_bit(vs2, i)) continue;
        ++count;
        if (first < 0) first = static_cast<int32_t>(i);
      }
      hart_.set_x(vd, rs1 == 0x10 ? count : static_cast<uint32_t>(first), commit);
      return;
    }
    default:
      require(false);
  }
}

// Custom-0: dot product, requantize, floating point and the non-linear unit
void VectorUnit::custom(uint32_t insn, fm_commit_t &commit) {
  const unsigned vd = field(insn, 11, 7);
  const unsigned form = field(insn, 14, 12);
  const unsigned rs1 = field(insn, 19, 15);
  const unsigned vs2 = field(insn, 24, 20);
  const bool vm = field(insn, 25, 25);
  const unsigned funct6 = field(insn, 31, 26);
  const unsigned width = sew();
  const unsigned group = lmul();

  enum class Shape { kVectorVector, kVectorScalar, kUnary };
  Shape shape = Shape::kVectorVector;
  switch (form) {
    case 0:
      shape = Shape::kVectorVector;
      break;
    case 4:
      shape = Shape::kVectorScalar;
      break;
    case 2:
      shape = Shape::kUnary;
      break;
    default:
      require(false);
  }

  unsigned required_width = 32;
  switch (funct6) {
    case 0x00:
    case 0x01:
      require(shape != Shape::kUnary);
      break;
    case 0x02:
      require(shape == Shape::kVectorScalar);
      break;
    case FM_NLU_VEXP:
    case FM_NLU_VRECMUL:
    case FM_NLU_VRSQRTMUL:
      require(shape == Shape::kVectorScalar);
      required_width = fm_nlu_sew(funct6);
      break;
    case FM_NLU_VRSQRT:
    case FM_NLU_VGELU:
    case FM_NLU_VFRSQRT:
    case FM_NLU_VFGELU:
      require(shape == Shape::kUnary && rs1 == 0);
      required_width = fm_nlu_sew(funct6);
      break;
    case FM_NLU_VFEXP:
    case FM_NLU_VFRECMUL:
    case FM_NLU_VFRSQRTMUL:
      require(shape == Shape::kVectorScalar);
      required_width = fm_nlu_sew(funct6);
      break;
    case FM_FP_VFADD:
    case FM_FP_VFSUB:
    case FM_FP_VFMUL:
    case FM_FP_VFMIN:
    case FM_FP_VFMAX:
    case FM_FP_VFMACC:
    case FM_FP_VFDOT2:
    case FM_FP_VFDOT4_E4M3:
    case FM_FP_VFDOT4_E5M2:
      require(shape != Shape::kUnary);
      break;
    case FM_FP_VFCVT:
      require(shape == Shape::kUnary && rs1 <= FM_CVT_I32_TO_F32);
      break;
    case FM_FP_VFREDSUM:
    case FM_FP_VFREDMAX:
    case FM_FP_VFREDMIN:
      require(shape == Shape::kVectorVector && width == 32);
      fp_reduction(insn, commit);
      return;
    default:
      require(false);
  }
  require(width == required_width);
  require_aligned(vd, group);
  require_aligned(vs2, group);
  if (shape == Shape::kVectorVector) require_aligned(rs1, group);
  require_no_v0_overlap(vd, vm);

  const uint32_t scalar = shape == Shape::kVectorScalar ? hart_.x(rs1) : 0;
  for (uint32_t i = hart_.vstart; i < hart_.vl; ++i) {
    if (!active(i, vm)) continue;
    const uint32_t a = element(vs2, i, width);
    uint32_t result = 0;
    if (funct6 <= 0x01) {
      const uint32_t b = shape == Shape::kVectorVector ? element(rs1, i, 32) : scalar;
      int64_t sum = static_cast<int32_t>(element(vd, i, 32));
      for (unsigned byte = 0; byte < 4; ++byte) {
        const uint32_t x = (a >> (8 * byte)) & 0xFF;
        const uint32_t y = (b >> (8 * byte)) & 0xFF;
        if (funct6 == 0x00) {
          sum += static_cast<int64_t>(static_cast<int8_t>(x)) * static_cast<int8_t>(y);
        } else {
          sum += static_cast<int64_t>(x) * y;
        }
      }
      result = static_cast<uint32_t>(sum);
    } else if (funct6 == 0x02) {
      result = static_cast<uint32_t>(requantize(static_cast<int32_t>(a), scalar));
    } else if (funct6 >= FM_FP_VFADD && funct6 <= FM_FP_VFCVT) {
      const uint32_t b = shape == Shape::kVectorVector ? element(rs1, i, 32) : scalar;
      result = fm_fp_element(funct6, rs1, a, b, element(vd, i, 32));
    } else {
      result = fm_nlu_op(funct6, a, scalar);
    }
    set_element(vd, i, width, result & width_mask(width));
  }
  hart_.vstart = 0;
  record(vd, group, commit);
}

// vfredsum.vs, vfredmax.vs and vfredmin.vs
void VectorUnit::fp_reduction(uint32_t insn, fm_commit_t &commit) {
  const unsigned vd = field(insn, 11, 7);
  const unsigned vs1 = field(insn, 19, 15);
  const unsigned vs2 = field(insn, 24, 20);
  const bool vm = field(insn, 25, 25);
  const unsigned funct6 = field(insn, 31, 26);

  require(hart_.vstart == 0);
  require_aligned(vs2, lmul());
  if (hart_.vl == 0) {
    record(vd, 1, commit);
    return;
  }

  std::vector<uint32_t> elements(hart_.vl);
  std::vector<uint8_t> enabled(hart_.vl);
  for (uint32_t i = 0; i < hart_.vl; ++i) {
    elements[i] = element(vs2, i, 32);
    enabled[i] = active(i, vm) ? 1 : 0;
  }
  const unsigned lanes = vlenb_ * 8 / 64;
  const uint32_t result =
      fm_fp_reduce(funct6, elements.data(), enabled.data(), hart_.vl, lanes, element(vs1, 0, 32));
  set_element(vd, 0, 32, result);
  record(vd, 1, commit);
}

}  // namespace fm
