// Scalar hart: RV32IMC, Zicsr, machine and user modes, four PMP entries
#include <cstring>

#include "fm_model_system.h"
#include "fm_model_vector.h"

namespace fm {

namespace {

// CSR numbers
enum Csr : unsigned {
  kVstart = 0x008,
  kVxsat = 0x009,
  kVxrm = 0x00A,
  kVcsr = 0x00F,
  kMstatus = 0x300,
  kMisa = 0x301,
  kMie = 0x304,
  kMtvec = 0x305,
  kMcounteren = 0x306,
  kMstatush = 0x310,
  kMcountinhibit = 0x320,
  kMscratch = 0x340,
  kMepc = 0x341,
  kMcause = 0x342,
  kMtval = 0x343,
  kMip = 0x344,
  kPmpcfg0 = 0x3A0,
  kPmpaddr0 = 0x3B0,
  kMcycle = 0xB00,
  kMinstret = 0xB02,
  kMcycleh = 0xB80,
  kMinstreth = 0xB82,
  kCycle = 0xC00,
  kInstret = 0xC02,
  kCycleh = 0xC80,
  kInstreth = 0xC82,
  kVl = 0xC20,
  kVtype = 0xC21,
  kVlenb = 0xC22,
  kMvendorid = 0xF11,
  kMarchid = 0xF12,
  kMimpid = 0xF13,
  kMhartid = 0xF14,
  kMconfigptr = 0xF15,
};

// mstatus fields
constexpr uint32_t kMstatusMie = 1u << 3;
constexpr uint32_t kMstatusMpie = 1u << 7;
constexpr uint32_t kMstatusVs = 3u << 9;
constexpr uint32_t kMstatusMpp = 3u << 11;
constexpr uint32_t kMstatusMprv = 1u << 17;
constexpr uint32_t kMstatusTw = 1u << 21;
constexpr uint32_t kMstatusSd = 1u << 31;
constexpr uint32_t kMstatusWritable =
    kMstatusMie | kMstatusMpie | kMstatusVs | kMstatusMpp | kMstatusMprv | kMstatusTw;

// Machine external interrupt and local interrupt 16
constexpr uint32_t kMeip = 1u << 11;
constexpr uint32_t kPostedStoreIrq = 1u << 16;
constexpr uint32_t kInterruptBits = kMeip | kPostedStoreIrq;

// mcycle, minstret and mhpmcounter3 to mhpmcounter8
constexpr uint32_t kCounterBits = 0x1FD;

// PMP configuration fields
constexpr uint8_t kPmpR = 1u << 0;
constexpr uint8_t kPmpW = 1u << 1;
constexpr uint8_t kPmpX = 1u << 2;
constexpr uint8_t kPmpA = 3u << 3;
constexpr uint8_t kPmpL = 1u << 7;
enum PmpMode : uint8_t { kPmpOff = 0, kPmpTor = 1, kPmpNa4 = 2, kPmpNapot = 3 };

uint32_t bits(uint32_t value, unsigned high, unsigned low) {
  return (value >> low) & ((high - low == 31) ? 0xFFFFFFFFu : ((1u << (high - low + 1)) - 1));
}

int32_t sext(uint32_t value, unsigned width) {
  const uint32_t shift = 32 - width;
  return static_cast<int32_t>(value << shift) >> shift;
}

uint32_t imm_i(uint32_t insn) { return static_cast<uint32_t>(static_cast<int32_t>(insn) >> 20); }

uint32_t imm_s(uint32_t insn) {
  return static_cast<uint32_t>(sext((bits(insn, 31, 25) << 5) | bits(insn, 11, 7), 12));
}

uint32_t imm_b(uint32_t insn) {
  const uint32_t value = (bits(insn, 31, 31) << 12) | (bits(insn, 7, 7) << 11) |
                         (bits(insn, 30, 25) << 5) | (bits(insn, 11, 8) << 1);
  return static_cast<uint32_t>(sext(value, 13));
}

uint32_t imm_j(uint32_t insn) {
  const uint32_t value = (bits(insn, 31, 31) << 20) | (bits(insn, 19, 12) << 12) |
                         (bits(insn, 20, 20) << 11) | (bits(insn, 30, 21) << 1);
  return static_cast<uint32_t>(sext(value, 21));
}

// Compressed to 32-bit encoders
uint32_t enc_r(uint32_t funct7, uint32_t rs2, uint32_t rs1, uint32_t funct3, uint32_t rd,
               uint32_t opcode) {
  return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}

uint32_t enc_i(uint32_t imm, uint32_t rs1, uint32_t funct3, uint32_t rd, uint32_t opcode) {
  return ((imm & 0xFFF) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}

uint32_t enc_s(uint32_t imm, uint32_t rs2, uint32_t rs1, uint32_t funct3, uint32_t opcode) {
  return (bits(imm, 11, 5) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) |
         (bits(imm, 4, 0) << 7) | opcode;
}

uint32_t enc_b(uint32_t imm, uint32_t rs2, uint32_t rs1, uint32_t funct3) {
  return (bits(imm, 12, 12) << 31) | (bits(imm, 10, 5) << 25) | (rs2 << 20) | (rs1 << 15) |
         (funct3 << 12) | (bits(imm, 4, 1) << 8) | (bits(imm, 11, 11) << 7) | 0x63;
}

uint32_t enc_j(uint32_t imm, uint32_t rd) {
  return (bits(imm, 20, 20) << 31) | (bits(imm, 10, 1) << 21) | (bits(imm, 11, 11) << 20) |
         (bits(imm, 19, 12) << 12) | (rd << 7) | 0x6F;
}

constexpr uint32_t kIllegalExpansion = 0;

// Expand a 16-bit instruction, or return kIllegalExpansion
uint32_t expand_compressed(uint32_t c) {
  const uint32_t quadrant = c & 3;
  const uint32_t funct3 = bits(c, 15, 13);
  const uint32_t rd = bits(c, 11, 7);
  const uint32_t rs2 = bits(c, 6, 2);
  const uint32_t rd_p = 8 + bits(c, 4, 2);
  const uint32_t rs1_p = 8 + bits(c, 9, 7);

  if (quadrant == 0) {
    switch (funct3) {
      case 0: {  // c.addi4spn
        const uint32_t imm = (bits(c, 10, 7) << 6) | (bits(c, 12, 11) << 4) | (bits(c, 5, 5) << 3) |
                             (bits(c, 6, 6) << 2);
        if (imm == 0) return kIllegalExpansion;
        return enc_i(imm, 2, 0, rd_p, 0x13);
      }
      case 2: {  // c.lw
        const uint32_t imm = (bits(c, 5, 5) << 6) | (bits(c, 12, 10) << 3) | (bits(c, 6, 6) << 2);
        return enc_i(imm, rs1_p, 2, rd_p, 0x03);
      }
      case 6: {  // c.sw
        const uint32_t imm = (bits(c, 5, 5) << 6) | (bits(c, 12, 10) << 3) | (bits(c, 6, 6) << 2);
        return enc_s(imm, rd_p, rs1_p, 2, 0x23);
      }
      default:
        return kIllegalExpansion;
    }
  }

  if (quadrant == 1) {
    const uint32_t imm6 = static_cast<uint32_t>(sext((bits(c, 12, 12) << 5) | bits(c, 6, 2), 6));
    switch (funct3) {
      case 0:  // c.nop, c.addi
        return enc_i(imm6, rd, 0, rd, 0x13);
      case 1:
      case 5: {  // c.jal, c.j
        const uint32_t imm = (bits(c, 12, 12) << 11) | (bits(c, 8, 8) << 10) |
                             (bits(c, 10, 9) << 8) | (bits(c, 6, 6) << 7) | (bits(c, 7, 7) << 6) |
                             (bits(c, 2, 2) << 5) | (bits(c, 11, 11) << 4) | (bits(c, 5, 3) << 1);
        return enc_j(static_cast<uint32_t>(sext(imm, 12)), funct3 == 1 ? 1 : 0);
      }
      case 2:  // c.li
        return enc_i(imm6, 0, 0, rd, 0x13);
      case 3:
        if (rd == 2) {  // c.addi16sp
          const uint32_t imm = (bits(c, 12, 12) << 9) | (bits(c, 4, 3) << 7) |
                               (bits(c, 5, 5) << 6) | (bits(c, 2, 2) << 5) | (bits(c, 6, 6) << 4);
          if (imm == 0) return kIllegalExpansion;
          return enc_i(static_cast<uint32_t>(sext(imm, 10)), 2, 0, 2, 0x13);
        }
        if (imm6 == 0) return kIllegalExpansion;  // c.lui with zero immediate
        return (imm6 << 12) | (rd << 7) | 0x37;
      case 4: {
        const uint32_t op = bits(c, 11, 10);
        if (op == 0 || op == 1) {  // c.srli, c.srai
          if (bits(c, 12, 12)) return kIllegalExpansion;
          return enc_r(op == 1 ? 0x20 : 0x00, bits(c, 6, 2), rs1_p, 5, rs1_p, 0x13);
        }
        if (op == 2) return enc_i(imm6, rs1_p, 7, rs1_p, 0x13);  // c.andi
        if (bits(c, 12, 12)) return kIllegalExpansion;
        switch (bits(c, 6, 5)) {
          case 0:
            return enc_r(0x20, rd_p, rs1_p, 0, rs1_p, 0x33);  // c.sub
          case 1:
            return enc_r(0x00, rd_p, rs1_p, 4, rs1_p, 0x33);  // c.xor
          case 2:
            return enc_r(0x00, rd_p, rs1_p, 6, rs1_p, 0x33);  // c.or
          default:
            return enc_r(0x00, rd_p, rs1_p, 7, rs1_p, 0x33);  // c.and
        }
      }
      case 6:
      case 7: {  // c.beqz, c.bnez
        const uint32_t imm = (bits(c, 12, 12) << 8) | (bits(c, 6, 5) << 6) | (bits(c, 2, 2) << 5) |
                             (bits(c, 11, 10) << 3) | (bits(c, 4, 3) << 1);
        return enc_b(static_cast<uint32_t>(sext(imm, 9)), 0, rs1_p, funct3 == 6 ? 0 : 1);
      }
      default:
        return kIllegalExpansion;
    }
  }

  if (quadrant == 2) {
    switch (funct3) {
      case 0:  // c.slli
        if (bits(c, 12, 12)) return kIllegalExpansion;
        return enc_r(0, bits(c, 6, 2), rd, 1, rd, 0x13);
      case 2: {  // c.lwsp
        if (rd == 0) return kIllegalExpansion;
        const uint32_t imm = (bits(c, 3, 2) << 6) | (bits(c, 12, 12) << 5) | (bits(c, 6, 4) << 2);
        return enc_i(imm, 2, 2, rd, 0x03);
      }
      case 4:
        if (bits(c, 12, 12) == 0) {
          if (rs2 == 0) {  // c.jr
            if (rd == 0) return kIllegalExpansion;
            return enc_i(0, rd, 0, 0, 0x67);
          }
          return enc_r(0, rs2, 0, 0, rd, 0x33);  // c.mv
        }
        if (rs2 == 0) {
          if (rd == 0) return 0x00100073;  // c.ebreak
          return enc_i(0, rd, 0, 1, 0x67);  // c.jalr
        }
        return enc_r(0, rs2, rd, 0, rd, 0x33);  // c.add
      case 6: {  // c.swsp
        const uint32_t imm = (bits(c, 8, 7) << 6) | (bits(c, 12, 9) << 2);
        return enc_s(imm, rs2, 2, 2, 0x23);
      }
      default:
        return kIllegalExpansion;
    }
  }
  return kIllegalExpansion;
}

}  // namespace

Hart::Hart(System &system, unsigned id, unsigned cluster, unsigned core)
    : system_(system), id_(id), cluster_(cluster), core_(core) {
  vregs.assign(32 * system.config.vlen / 8, 0);
}

void Hart::reset(uint32_t pc) {
  x_.fill(0);
  pc_ = pc;
  priv_ = kPrivM;
  mstatus_ = 0;
  mie_ = 0;
  mtvec_ = 0;
  mscratch_ = 0;
  mepc_ = 0;
  mcause_ = 0;
  mtval_ = 0;
  mcounteren_ = 0;
  mcountinhibit_ = 0;
  posted_store_irq_ = false;
  mcycle_ = 0;
  minstret_ = 0;
  pmpcfg_.fill(0);
  pmpaddr_.fill(0);
  reservation_valid_ = false;
  wfi_waiting_ = false;
  std::fill(vregs.begin(), vregs.end(), 0);
  vl = 0;
  vtype = 0x80000000u;
  vstart = 0;
  vxrm = 0;
  vxsat = 0;
}

// The external line is a level. Local interrupt 16 is an event that stays
// pending until software clears it in mip.
void Hart::set_interrupt(unsigned bit, bool level) {
  if (bit == 11) {
    external_line_ = level;
  } else if (bit == 16 && level) {
    posted_store_irq_ = true;
  }
}

uint32_t Hart::mip() const {
  uint32_t value = 0;
  if (external_line_ || system_.external_interrupt(cluster_, core_)) value |= kMeip;
  if (posted_store_irq_) value |= kPostedStoreIrq;
  return value;
}

uint32_t Hart::timed(uint32_t model_value, uint32_t bits) {
  if (!timed_value_valid_ || bits == 0) return model_value;
  timed_used_ = true;
  return (model_value & ~bits) | (timed_value_ & bits);
}

int Hart::pending_interrupt() const {
  if (hold_interrupts) return -1;
  const uint32_t pending = mip() & mie_;
  if (pending == 0) return -1;
  if (priv_ == kPrivM && !(mstatus_ & kMstatusMie)) return -1;
  if (pending & kPostedStoreIrq) return 16;
  return 11;
}

void Hart::take_trap(uint32_t cause, uint32_t tval, uint32_t epc) {
  mepc_ = epc & ~1u;
  mcause_ = cause;
  mtval_ = tval;
  const uint32_t mie_bit = (mstatus_ & kMstatusMie) ? kMstatusMpie : 0;
  mstatus_ = (mstatus_ & ~(kMstatusMpie | kMstatusMie | kMstatusMpp)) | mie_bit | (priv_ << 11);
  priv_ = kPrivM;
  pc_ = mtvec_;
}

void Hart::write_x(unsigned rd, uint32_t value, fm_commit_t &commit) {
  if (rd == 0) return;
  x_[rd] = value;
  commit.rd = static_cast<int>(rd);
  commit.rd_value = value;
}

void Hart::mark_vector_dirty() { mstatus_ |= kMstatusVs; }

fm_step_status_t Hart::step(fm_commit_t &commit) {
  const fm_step_status_t status = step_once(commit);
  commit.timed = timed_used_ ? 1 : 0;
  timed_used_ = false;
  timed_value_valid_ = false;
  return status;
}

fm_step_status_t Hart::step_once(fm_commit_t &commit) {
  std::memset(&commit, 0, offsetof(fm_commit_t, stores));
  commit.rd = -1;
  commit.hart = id_;
  commit.priv = priv_;
  commit.pc = pc_;

  if (!fetch_enable) {
    commit.status = FM_STEP_HALTED;
    return commit.status;
  }

  // Interrupts. A WFI that waited completes before the interrupt that ends
  // the wait is taken, so mepc points past it.
  const bool waking = wfi_waiting_;
  wfi_waiting_ = false;
  const int irq = waking ? -1 : pending_interrupt();
  if (irq >= 0) {
    const uint32_t cause = kInterruptFlag | static_cast<uint32_t>(irq);
    take_trap(cause, 0, pc_);
    commit.cause = cause;
    commit.status = FM_STEP_INTERRUPT;
    return commit.status;
  }

  uint32_t insn = 0;
  uint32_t length = 0;
  counters_written_ = 0;
  // A write to mcountinhibit counts its own instruction under the old setting
  const uint32_t inhibit = mcountinhibit_;
  try {
    insn = fetch(length);
    commit.insn = insn;
    commit.insn_length = length;
    next_pc_ = pc_ + length;
    if (length == 2) {
      execute_compressed(insn, commit);
    } else {
      execute(insn, length, commit);
    }
  } catch (const Trap &trap) {
    commit.cause = trap.cause;
    commit.tval = trap.tval;
    commit.vstart = vstart;
    commit.status = FM_STEP_TRAP;
    take_trap(trap.cause, trap.tval, pc_);
    if (!(inhibit & 1)) ++mcycle_;
    return commit.status;
  } catch (const Stall &) {
    commit.rd = -1;
    commit.vreg_count = 0;
    commit.store_count = 0;
    commit.status = FM_STEP_STALLED;
    return commit.status;
  }

  pc_ = next_pc_;
  const uint32_t counting = ~inhibit & ~counters_written_;
  if (counting & 1) ++mcycle_;
  if (counting & 4) ++minstret_;
  commit.status = FM_STEP_COMMIT;
  return commit.status;
}

uint32_t Hart::fetch(uint32_t &length) {
  uint16_t low = 0;
  if (!pmp_allows(pc_, 2, AccessKind::kFetch, priv_) || !system_.fetch16(*this, pc_, low)) {
    throw Trap{kFetchAccess, pc_};
  }
  if ((low & 3) != 3) {
    length = 2;
    return low;
  }
  uint16_t high = 0;
  const uint32_t upper = pc_ + 2;
  if (!pmp_allows(upper, 2, AccessKind::kFetch, priv_) || !system_.fetch16(*this, upper, high)) {
    throw Trap{kFetchAccess, upper};
  }
  length = 4;
  return static_cast<uint32_t>(low) | (static_cast<uint32_t>(high) << 16);
}

void Hart::execute_compressed(uint32_t insn, fm_commit_t &commit) {
  const uint32_t expanded = expand_compressed(insn);
  if (expanded == kIllegalExpansion) throw Trap{kIllegal, insn};
  try {
    execute(expanded, 2, commit);
  } catch (Trap &trap) {
    if (trap.cause == kIllegal) trap.tval = insn;
    throw;
  }
}

void Hart::execute(uint32_t insn, uint32_t length, fm_commit_t &commit) {
  const uint32_t opcode = bits(insn, 6, 0);
  const uint32_t rd = bits(insn, 11, 7);
  const uint32_t funct3 = bits(insn, 14, 12);
  const uint32_t rs1 = bits(insn, 19, 15);
  const uint32_t rs2 = bits(insn, 24, 20);
  const uint32_t funct7 = bits(insn, 31, 25);
  const uint32_t a = x_[rs1];
  const uint32_t b = x_[rs2];
  const uint32_t link = pc_ + length;
  const Trap illegal{kIllegal, insn};

  switch (opcode) {
    case 0x37:  // lui
      write_x(rd, insn & 0xFFFFF000u, commit);
      return;

    case 0x17:  // auipc
      write_x(rd, pc_ + (insn & 0xFFFFF000u), commit);
      return;

    case 0x6F:  // jal
      next_pc_ = pc_ + imm_j(insn);
      write_x(rd, link, commit);
      return;

    case 0x67: {  // jalr
      if (funct3 != 0) throw illegal;
      next_pc_ = (a + imm_i(insn)) & ~1u;
      write_x(rd, link, commit);
      return;
    }

    case 0x63: {  // branches
      bool taken = false;
      switch (funct3) {
        case 0:
          taken = a == b;
          break;
        case 1:
          taken = a != b;
          break;
        case 4:
          taken = static_cast<int32_t>(a) < static_cast<int32_t>(b);
          break;
        case 5:
          taken = static_cast<int32_t>(a) >= static_cast<int32_t>(b);
          break;
        case 6:
          taken = a < b;
          break;
        case 7:
          taken = a >= b;
          break;
        default:
          throw illegal;
      }
      if (taken) next_pc_ = pc_ + imm_b(insn);
      return;
    }

    case 0x03: {  // loads
      const uint32_t address = a + imm_i(insn);
      uint32_t value = 0;
      switch (funct3) {
        case 0:
          value = load(address, 1, true);
          break;
        case 1:
          value = load(address, 2, true);
          break;
        case 2:
          value = load(address, 4, false);
          break;
        case 4:
          value = load(address, 1, false);
          break;
        case 5:
          value = load(address, 2, false);
          break;
        default:
          throw illegal;
      }
      write_x(rd, value, commit);
      return;
    }

    case 0x23: {  // stores
      const uint32_t address = a + imm_s(insn);
      if (funct3 > 2) throw illegal;
      store(address, 1u << funct3, b, commit);
      return;
    }

    case 0x13: {  // immediate arithmetic
      const uint32_t imm = imm_i(insn);
      const uint32_t shamt = rs2;
      uint32_t value = 0;
      switch (funct3) {
        case 0:
          value = a + imm;
          break;
        case 1:
          if (funct7 != 0) throw illegal;
          value = a << shamt;
          break;
        case 2:
          value = static_cast<int32_t>(a) < static_cast<int32_t>(imm) ? 1 : 0;
          break;
        case 3:
          value = a < imm ? 1 : 0;
          break;
        case 4:
          value = a ^ imm;
          break;
        case 5:
          if (funct7 == 0x00) {
            value = a >> shamt;
          } else if (funct7 == 0x20) {
            value = static_cast<uint32_t>(static_cast<int32_t>(a) >> shamt);
          } else {
            throw illegal;
          }
          break;
        case 6:
          value = a | imm;
          break;
        default:
          value = a & imm;
          break;
      }
      write_x(rd, value, commit);
      return;
    }

    case 0x33: {  // register arithmetic and M
      uint32_t value = 0;
      if (funct7 == 0x01) {
        const int32_t sa = static_cast<int32_t>(a);
        const int32_t sb = static_cast<int32_t>(b);
        switch (funct3) {
          case 0:
            value = a * b;
            break;
          case 1:
            value = static_cast<uint32_t>((static_cast<int64_t>(sa) * sb) >> 32);
            break;
          case 2:
            value = static_cast<uint32_t>((static_cast<int64_t>(sa) * static_cast<int64_t>(b)) >> 32);
            break;
          case 3:
            value = static_cast<uint32_t>((static_cast<uint64_t>(a) * b) >> 32);
            break;
          case 4:
            if (b == 0) {
              value = 0xFFFFFFFFu;
            } else if (a == 0x80000000u && b == 0xFFFFFFFFu) {
              value = a;
            } else {
              value = static_cast<uint32_t>(sa / sb);
            }
            break;
          case 5:
            value = b == 0 ? 0xFFFFFFFFu : a / b;
            break;
          case 6:
            if (b == 0) {
              value = a;
            } else if (a == 0x80000000u && b == 0xFFFFFFFFu) {
              value = 0;
            } else {
              value = static_cast<uint32_t>(sa % sb);
            }
            break;
          default:
            value = b == 0 ? a : a % b;
            break;
        }
        write_x(rd, value, commit);
        return;
      }
      if (funct7 != 0x00 && !(funct7 == 0x20 && (funct3 == 0 || funct3 == 5))) throw illegal;
      switch (funct3) {
        case 0:
          value = funct7 ? a - b : a + b;
          break;
        case 1:
          value = a << (b & 31);
          break;
        case 2:
          value = static_cast<int32_t>(a) < static_cast<int32_t>(b) ? 1 : 0;
          break;
        case 3:
          value = a < b ? 1 : 0;
          break;
        case 4:
          value = a ^ b;
          break;
        case 5:
          value = funct7 ? static_cast<uint32_t>(static_cast<int32_t>(a) >> (b & 31)) : a >> (b & 31);
          break;
        case 6:
          value = a | b;
          break;
        default:
          value = a & b;
          break;
      }
      write_x(rd, value, commit);
      return;
    }

    case 0x0F:  // fence, fence.i
      if (funct3 == 0) return;
      if (funct3 == 1) return;
      throw illegal;

    case 0x73:
      execute_system(insn, commit);
      return;

    case 0x2F:
      if (!system_.atomics) throw illegal;
      execute_amo(insn, commit);
      return;

    case 0x07:
    case 0x27:
    case 0x57:
    case 0x0B:
      if ((mstatus_ & kMstatusVs) == 0) throw illegal;
      VectorUnit(*this).execute(insn, commit);
      return;

    default:
      throw illegal;
  }
}

void Hart::execute_system(uint32_t insn, fm_commit_t &commit) {
  const uint32_t rd = bits(insn, 11, 7);
  const uint32_t funct3 = bits(insn, 14, 12);
  const uint32_t rs1 = bits(insn, 19, 15);
  const unsigned csr = bits(insn, 31, 20);
  const Trap illegal{kIllegal, insn};

  if (funct3 == 0) {
    if (rd != 0 || rs1 != 0) throw illegal;
    switch (insn >> 20) {
      case 0x000:
        throw Trap{priv_ == kPrivU ? kEcallU : kEcallM, 0};
      case 0x001:
        throw Trap{kBreakpoint, pc_};
      case 0x302: {  // mret
        if (priv_ != kPrivM) throw illegal;
        const uint32_t mpp = bits(mstatus_, 12, 11);
        priv_ = mpp == kPrivM ? kPrivM : kPrivU;
        uint32_t status = mstatus_ & ~(kMstatusMie | kMstatusMpp);
        if (mstatus_ & kMstatusMpie) status |= kMstatusMie;
        status |= kMstatusMpie;
        if (priv_ != kPrivM) status &= ~kMstatusMprv;
        mstatus_ = status;
        next_pc_ = mepc_;
        return;
      }
      case 0x105: {  // wfi
        if (priv_ == kPrivU && (mstatus_ & kMstatusTw)) throw illegal;
        if ((mip() & mie_) == 0) {
          wfi_waiting_ = true;
          throw Stall{};
        }
        return;
      }
      default:
        throw illegal;
    }
  }
  if (funct3 == 4) throw illegal;

  const bool immediate = funct3 & 4;
  const uint32_t operand = immediate ? rs1 : x_[rs1];
  const unsigned op = funct3 & 3;
  const bool writes = op == 1 || rs1 != 0;

  if (!csr_accessible(csr, writes)) throw illegal;
  uint32_t old = 0;
  if (!csr_read(csr, old)) throw illegal;

  if (writes) {
    uint32_t value = operand;
    if (op == 2) value = old | operand;
    if (op == 3) value = old & ~operand;
    if (!csr_write(csr, value)) throw illegal;
  }
  write_x(rd, timed_csr(csr) ? timed(old, ~0u) : old, commit);
}

// Counters other than minstret, and mip, whose value depends on timing
bool Hart::timed_csr(unsigned csr) {
  if (csr == kMcycle || csr == kMcycleh || csr == kCycle || csr == kCycleh || csr == kMip) return true;
  return (csr >= 0xB03 && csr <= 0xB1F) || (csr >= 0xB83 && csr <= 0xB9F) || (csr >= 0xC03 && csr <= 0xC1F) ||
         (csr >= 0xC83 && csr <= 0xC9F);
}

void Hart::execute_amo(uint32_t insn, fm_commit_t &commit) {
  const uint32_t rd = bits(insn, 11, 7);
  const uint32_t funct3 = bits(insn, 14, 12);
  const uint32_t rs1 = bits(insn, 19, 15);
  const uint32_t rs2 = bits(insn, 24, 20);
  const uint32_t funct5 = bits(insn, 31, 27);
  const Trap illegal{kIllegal, insn};
  if (funct3 != 2) throw illegal;

  const uint32_t address = x_[rs1];
  AmoOp op = AmoOp::kNone;
  switch (funct5) {
    case 0x02:
      if (rs2 != 0) throw illegal;
      op = AmoOp::kLr;
      break;
    case 0x03:
      op = AmoOp::kSc;
      break;
    case 0x01:
      op = AmoOp::kSwap;
      break;
    case 0x00:
      op = AmoOp::kAdd;
      break;
    case 0x04:
      op = AmoOp::kXor;
      break;
    case 0x0C:
      op = AmoOp::kAnd;
      break;
    case 0x08:
      op = AmoOp::kOr;
      break;
    case 0x10:
      op = AmoOp::kMin;
      break;
    case 0x14:
      op = AmoOp::kMax;
      break;
    case 0x18:
      op = AmoOp::kMinu;
      break;
    case 0x1C:
      op = AmoOp::kMaxu;
      break;
    default:
      throw illegal;
  }
  write_x(rd, amo(address, op, x_[rs2], commit), commit);
}

// Memory accesses

uint32_t Hart::data_priv() const {
  if (priv_ == kPrivM && (mstatus_ & kMstatusMprv)) return bits(mstatus_, 12, 11) == kPrivM ? kPrivM : kPrivU;
  return priv_;
}

uint32_t Hart::load(uint32_t address, unsigned size, bool sign) {
  if (address & (size - 1)) throw Trap{kLoadMisaligned, address};
  if (!pmp_allows(address, size, AccessKind::kLoad, data_priv())) throw Trap{kLoadAccess, address};
  uint32_t value = 0;
  if (!system_.load(*this, address, size, value)) throw Trap{kLoadAccess, address};
  if (sign && size < 4) value = static_cast<uint32_t>(sext(value, size * 8));
  if (system_.in_race_range(address, size)) value = timed(value, ~0u);
  return value;
}

void Hart::store(uint32_t address, unsigned size, uint32_t value, fm_commit_t &commit) {
  if (address & (size - 1)) throw Trap{kStoreMisaligned, address};
  if (!pmp_allows(address, size, AccessKind::kStore, data_priv())) throw Trap{kStoreAccess, address};
  if (size < 4) value &= (1u << (size * 8)) - 1;
  if (system_.error_response(address, size)) {
    // A posted store fails after the hart has gone on. The model raises the
    // failure at once, the design some cycles later.
    posted_store_irq_ = true;
    system_.raise_event(cluster_, core_, kEventBusError);
  } else if (!system_.store(*this, address, size, value)) {
    // A peripheral block answers an unmapped offset with an error only after
    // the store has left the core, so the design's store trace shows it and
    // the commit keeps it for the match
    const bool peripheral = in_periph(address) && size == 4;
    if (peripheral && commit.store_count < FM_MAX_STORES) {
      commit.stores[commit.store_count++] = fm_store_t{address, value, size};
    }
    throw Trap{kStoreAccess, address};
  }
  if (commit.store_count < FM_MAX_STORES) {
    commit.stores[commit.store_count++] = fm_store_t{address, value, size};
  }
}

uint32_t Hart::amo(uint32_t address, AmoOp op, uint32_t operand, fm_commit_t &commit) {
  const bool is_load = op == AmoOp::kLr;
  if (address & 3) throw Trap{is_load ? kLoadMisaligned : kStoreMisaligned, address};
  const AccessKind kind = is_load ? AccessKind::kLoad : AccessKind::kAmo;
  const uint32_t fault = is_load ? kLoadAccess : kStoreAccess;
  if (!pmp_allows(address, 4, kind, data_priv())) throw Trap{fault, address};
  if (op == AmoOp::kLr || op == AmoOp::kSc) {
    if (!system_.is_local_tcdm(*this, address, 4)) throw Trap{fault, address};
  }

  if (op == AmoOp::kSc) {
    const bool success = reservation_valid_ && reservation_address_ == address;
    reservation_valid_ = false;
    if (!success) return 1;
    if (!system_.store(*this, address, 4, operand)) throw Trap{fault, address};
    commit.stores[commit.store_count++] = fm_store_t{address, operand, 4};
    return 0;
  }

  uint32_t old = 0;
  if (!system_.amo(*this, address, op, operand, old)) throw Trap{fault, address};
  if (op == AmoOp::kLr) {
    reservation_valid_ = true;
    reservation_address_ = address;
  } else {
    uint32_t stored = 0;
    system_.read_raw(address, reinterpret_cast<uint8_t *>(&stored), 4);
    commit.stores[commit.store_count++] = fm_store_t{address, stored, 4};
  }
  return old;
}

void Hart::clear_reservation_if(uint32_t address) {
  if (reservation_valid_ && (reservation_address_ & ~3u) == (address & ~3u)) {
    reservation_valid_ = false;
  }
}

// The peripheral window belongs to the scalar cores, so lanes get an access fault there
uint32_t Hart::vector_load(uint32_t address, unsigned size) {
  if (address & (size - 1)) throw Trap{kLoadMisaligned, address};
  if (!pmp_allows(address, size, AccessKind::kLoad, data_priv())) throw Trap{kLoadAccess, address};
  if (in_periph(address)) throw Trap{kLoadAccess, address};
  uint32_t value = 0;
  if (!system_.load(*this, address, size, value, FM_MASTER_LANE)) throw Trap{kLoadAccess, address};
  return value;
}

void Hart::vector_store(uint32_t address, unsigned size, uint32_t value, fm_commit_t &commit) {
  if (in_periph(address) && !(address & (size - 1))) {
    throw Trap{kStoreAccess, address};
  }
  if (system_.error_response(address, size) && !(address & (size - 1))) throw Trap{kStoreAccess, address};
  store(address, size, value, commit);
}

// PMP

bool Hart::pmp_allows(uint32_t address, unsigned size, AccessKind kind, uint32_t priv) const {
  const uint64_t low = address;
  const uint64_t high = low + size;
  for (unsigned i = 0; i < 4; ++i) {
    const uint8_t cfg = pmpcfg_[i];
    const unsigned mode = (cfg & kPmpA) >> 3;
    if (mode == kPmpOff) continue;
    uint64_t base = 0;
    uint64_t top = 0;
    if (mode == kPmpTor) {
      base = i == 0 ? 0 : static_cast<uint64_t>(pmpaddr_[i - 1]) << 2;
      top = static_cast<uint64_t>(pmpaddr_[i]) << 2;
      if (base >= top) continue;
    } else if (mode == kPmpNa4) {
      base = static_cast<uint64_t>(pmpaddr_[i]) << 2;
      top = base + 4;
    } else {
      const uint32_t value = pmpaddr_[i];
      unsigned ones = 0;
      while (ones < 32 && ((value >> ones) & 1)) ++ones;
      const uint64_t span = 1ull << (ones + 3);
      base = (static_cast<uint64_t>(value) << 2) & ~(span - 1);
      top = base + span;
    }
    const bool any = low < top && high > base;
    if (!any) continue;
    const bool all = low >= base && high <= top;
    if (!all) return false;
    if (priv == kPrivM && !(cfg & kPmpL)) return true;
    switch (kind) {
      case AccessKind::kFetch:
        return cfg & kPmpX;
      case AccessKind::kLoad:
        return cfg & kPmpR;
      case AccessKind::kStore:
        return cfg & kPmpW;
      default:
        return (cfg & kPmpR) && (cfg & kPmpW);
    }
  }
  return priv == kPrivM;
}

void Hart::pmp_write_cfg(unsigned index, uint32_t value) {
  if (pmpcfg_[index] & kPmpL) return;
  uint8_t cfg = static_cast<uint8_t>(value) & (kPmpR | kPmpW | kPmpX | kPmpA | kPmpL);
  if ((cfg & (kPmpR | kPmpW)) == kPmpW) cfg &= static_cast<uint8_t>(~kPmpW);
  pmpcfg_[index] = cfg;
}

void Hart::pmp_write_addr(unsigned index, uint32_t value) {
  if (pmpcfg_[index] & kPmpL) return;
  if (index + 1 < 4 && (pmpcfg_[index + 1] & kPmpL) &&
      ((pmpcfg_[index + 1] & kPmpA) >> 3) == kPmpTor) {
    return;
  }
  pmpaddr_[index] = value;
}

// CSRs

bool Hart::csr_accessible(unsigned csr, bool write) const {
  if (write && bits(csr, 11, 10) == 3) return false;
  if (priv_ < bits(csr, 9, 8)) return false;
  if (priv_ == kPrivU) {
    const unsigned counter = csr & 0x1F;
    if ((csr >= kCycle && csr <= 0xC1F) || (csr >= kCycleh && csr <= 0xC9F)) {
      if (!(mcounteren_ & (1u << counter))) return false;
    }
  }
  const bool vector_csr = csr == kVstart || csr == kVxsat || csr == kVxrm || csr == kVcsr ||
                          csr == kVl || csr == kVtype || csr == kVlenb;
  if (vector_csr && (mstatus_ & kMstatusVs) == 0) return false;
  return true;
}

bool Hart::csr_read(unsigned csr, uint32_t &value) {
  if (csr >= kPmpcfg0 && csr < kPmpcfg0 + 4) {
    value = 0;
    if (csr == kPmpcfg0) {
      value = pmpcfg_[0] | (pmpcfg_[1] << 8) | (pmpcfg_[2] << 16) | (static_cast<uint32_t>(pmpcfg_[3]) << 24);
    }
    return true;
  }
  if (csr >= kPmpaddr0 && csr < kPmpaddr0 + 16) {
    value = csr - kPmpaddr0 < 4 ? pmpaddr_[csr - kPmpaddr0] : 0;
    return true;
  }
  // Event counters are not modelled and read zero
  if ((csr >= 0xB03 && csr <= 0xB1F) || (csr >= 0xB83 && csr <= 0xB9F) ||
      (csr >= 0x323 && csr <= 0x33F)) {
    value = 0;
    return true;
  }
  if ((csr >= 0xC03 && csr <= 0xC1F) || (csr >= 0xC83 && csr <= 0xC9F)) {
    value = 0;
    return true;
  }

  switch (csr) {
    case kMstatus: {
      value = mstatus_;
      if ((mstatus_ & kMstatusVs) == kMstatusVs) value |= kMstatusSd;
      return true;
    }
    case kMstatush:
      value = 0;
      return true;
    case kMisa:
      value = 0x40000000u | (1u << 8) | (1u << 12) | (1u << 2) | (1u << 20) |
              (system_.atomics ? 1u : 0u);
      return true;
    case kMie:
      value = mie_;
      return true;
    case kMip:
      value = mip();
      return true;
    case kMtvec:
      value = mtvec_;
      return true;
    case kMcounteren:
      value = mcounteren_;
      return true;
    case kMcountinhibit:
      value = mcountinhibit_;
      return true;
    case kMscratch:
      value = mscratch_;
      return true;
    case kMepc:
      value = mepc_;
      return true;
    case kMcause:
      value = mcause_;
      return true;
    case kMtval:
      value = mtval_;
      return true;
    case kMcycle:
    case kCycle:
      value = static_cast<uint32_t>(mcycle_);
      return true;
    case kMcycleh:
    case kCycleh:
      value = static_cast<uint32_t>(mcycle_ >> 32);
      return true;
    case kMinstret:
    case kInstret:
      value = static_cast<uint32_t>(minstret_);
      return true;
    case kMinstreth:
    case kInstreth:
      value = static_cast<uint32_t>(minstret_ >> 32);
      return true;
    case kMvendorid:
    case kMarchid:
    case kMimpid:
    case kMconfigptr:
      value = 0;
      return true;
    case kMhartid:
      value = id_;
      return true;
    case kVstart:
      value = vstart;
      return true;
    case kVxsat:
      value = vxsat;
      return true;
    case kVxrm:
      value = vxrm;
      return true;
    case kVcsr:
      value = (vxrm << 1) | vxsat;
      return true;
    case kVl:
      value = vl;
      return true;
    case kVtype:
      value = vtype;
      return true;
    case kVlenb:
      value = system_.config.vlen / 8;
      return true;
    default:
      return false;
  }
}

bool Hart::csr_write(unsigned csr, uint32_t value) {
  if (csr >= kPmpcfg0 && csr < kPmpcfg0 + 4) {
    if (csr == kPmpcfg0) {
      for (unsigned i = 0; i < 4; ++i) pmp_write_cfg(i, value >> (8 * i));
    }
    return true;
  }
  if (csr >= kPmpaddr0 && csr < kPmpaddr0 + 16) {
    if (csr - kPmpaddr0 < 4) pmp_write_addr(csr - kPmpaddr0, value);
    return true;
  }
  if ((csr >= 0xB03 && csr <= 0xB1F) || (csr >= 0xB83 && csr <= 0xB9F) ||
      (csr >= 0x323 && csr <= 0x33F)) {
    return true;
  }

  switch (csr) {
    case kMstatus: {
      uint32_t status = (mstatus_ & ~kMstatusWritable) | (value & kMstatusWritable);
      const uint32_t mpp = bits(status, 12, 11);
      if (mpp != kPrivM && mpp != kPrivU) status = (status & ~kMstatusMpp) | (kPrivM << 11);
      mstatus_ = status;
      return true;
    }
    case kMstatush:
      return true;
    case kMisa:
      return true;
    case kMie:
      mie_ = value & kInterruptBits;
      return true;
    case kMip:
      if (!(value & kPostedStoreIrq)) posted_store_irq_ = false;
      return true;
    case kMtvec:
      mtvec_ = value & ~3u;
      return true;
    case kMcounteren:
      mcounteren_ = value & kCounterBits;
      return true;
    case kMcountinhibit:
      mcountinhibit_ = value & kCounterBits;
      return true;
    case kMscratch:
      mscratch_ = value;
      return true;
    case kMepc:
      mepc_ = value & ~1u;
      return true;
    case kMcause:
      mcause_ = value & 0x8000001Fu;
      return true;
    case kMtval:
      mtval_ = value;
      return true;
    case kMcycle:
      mcycle_ = (mcycle_ & 0xFFFFFFFF00000000ull) | value;
      counters_written_ |= 1;
      return true;
    case kMcycleh:
      mcycle_ = (mcycle_ & 0xFFFFFFFFull) | (static_cast<uint64_t>(value) << 32);
      counters_written_ |= 1;
      return true;
    case kMinstret:
      minstret_ = (minstret_ & 0xFFFFFFFF00000000ull) | value;
      counters_written_ |= 4;
      return true;
    case kMinstreth:
      minstret_ = (minstret_ & 0xFFFFFFFFull) | (static_cast<uint64_t>(value) << 32);
      counters_written_ |= 4;
      return true;
    case kVstart:
      vstart = value & (system_.config.vlen - 1);
      mark_vector_dirty();
      return true;
    case kVxsat:
      vxsat = value & 1;
      mark_vector_dirty();
      return true;
    case kVxrm:
      vxrm = value & 3;
      mark_vector_dirty();
      return true;
    case kVcsr:
      vxsat = value & 1;
      vxrm = (value >> 1) & 3;
      mark_vector_dirty();
      return true;
    case kMvendorid:
    case kMarchid:
    case kMimpid:
    case kMhartid:
    case kMconfigptr:
    case kVl:
    case kVtype:
    case kVlenb:
      return false;
    default:
      return false;
  }
}

}  // namespace fm
