// A debugger on the DMI window of the host registers
#ifndef FM_DEBUGGER_H
#define FM_DEBUGGER_H

#include "fm_sim.h"

namespace fmh {

// DMI register numbers
constexpr uint32_t kDmData0 = 0x04;
constexpr uint32_t kDmControl = 0x10;
constexpr uint32_t kDmStatus = 0x11;
constexpr uint32_t kDmHartInfo = 0x12;
constexpr uint32_t kDmAbstractCs = 0x16;
constexpr uint32_t kDmCommand = 0x17;
constexpr uint32_t kDmSbCs = 0x38;
constexpr uint32_t kDmSbAddress0 = 0x39;
constexpr uint32_t kDmSbData0 = 0x3C;
constexpr uint32_t kDmHaltSum0 = 0x40;
constexpr uint32_t kApbDmiBase = 0x400;

// dmcontrol
constexpr uint32_t kHaltReq = 1u << 31;
constexpr uint32_t kResumeReq = 1u << 30;
constexpr uint32_t kAckHaveReset = 1u << 28;
constexpr uint32_t kNdmReset = 1u << 1;
constexpr uint32_t kDmActive = 1u << 0;
constexpr unsigned kHartSelShift = 16;

// dmstatus
constexpr uint32_t kAllHaveReset = 1u << 19;
constexpr uint32_t kAnyHaveReset = 1u << 18;
constexpr uint32_t kAllResumeAck = 1u << 17;
constexpr uint32_t kAllNonexistent = 1u << 15;
constexpr uint32_t kAllUnavail = 1u << 13;
constexpr uint32_t kAllRunning = 1u << 11;
constexpr uint32_t kAllHalted = 1u << 9;

// abstractcs and command
constexpr uint32_t kAbstractBusy = 1u << 12;
constexpr unsigned kCmdErrShift = 8;
constexpr uint32_t kCmdErrMask = 7u << kCmdErrShift;
constexpr uint32_t kAarSize32 = 2u << 20;
constexpr uint32_t kAarSize64 = 3u << 20;
constexpr uint32_t kPostIncrement = 1u << 19;
constexpr uint32_t kTransfer = 1u << 17;
constexpr uint32_t kCommandWrite = 1u << 16;

enum CmdErr : unsigned { kCmdErrNone = 0, kCmdErrBusy = 1, kCmdErrNotSupported = 2, kCmdErrException = 3,
                         kCmdErrHaltResume = 4 };

// sbcs
constexpr uint32_t kSbBusyError = 1u << 22;
constexpr uint32_t kSbBusy = 1u << 21;
constexpr uint32_t kSbReadOnAddr = 1u << 20;
constexpr unsigned kSbAccessShift = 17;
constexpr uint32_t kSbAutoIncrement = 1u << 16;
constexpr uint32_t kSbReadOnData = 1u << 15;
constexpr unsigned kSbErrorShift = 12;
constexpr uint32_t kSbErrorMask = 7u << kSbErrorShift;

// Register numbers for abstract access
constexpr uint32_t kRegGpr = 0x1000;
constexpr uint32_t kCsrMstatus = 0x300;
constexpr uint32_t kCsrMtvec = 0x305;
constexpr uint32_t kCsrMcountinhibit = 0x320;
constexpr uint32_t kCsrMscratch = 0x340;
constexpr uint32_t kCsrMepc = 0x341;
constexpr uint32_t kCsrMcause = 0x342;
constexpr uint32_t kCsrDcsr = 0x7B0;
constexpr uint32_t kCsrDpc = 0x7B1;
constexpr uint32_t kCsrMcycle = 0xB00;
constexpr uint32_t kCsrMinstret = 0xB02;
constexpr uint32_t kCsrMhpmcounter3 = 0xB03;
constexpr uint32_t kCsrMcycleh = 0xB80;
constexpr uint32_t kCsrMinstreth = 0xB82;
constexpr uint32_t kCsrVstart = 0x008;
constexpr uint32_t kCsrVl = 0xC20;
constexpr uint32_t kCsrVtype = 0xC21;
constexpr uint32_t kCsrVlenb = 0xC22;
constexpr uint32_t kCsrMhartid = 0xF14;

// dcsr
constexpr uint32_t kDcsrStep = 1u << 2;
constexpr unsigned kDcsrCauseShift = 6;
constexpr uint32_t kDcsrCauseMask = 7u << kDcsrCauseShift;
constexpr unsigned kCauseHaltReq = 3;
constexpr unsigned kCauseStep = 4;

class Debugger {
 public:
  static constexpr uint64_t kHaltLimit = 4000;

  explicit Debugger(Sim &sim) : sim_(sim) {}

  uint32_t read(uint32_t reg) { return sim_.apb_read(kApbDmiBase + 4 * reg); }
  void write(uint32_t reg, uint32_t value) { sim_.apb_write(kApbDmiBase + 4 * reg, value); }

  // Run control
  void activate();
  void select(unsigned hart);
  void set_control(uint32_t flags) { write(kDmControl, control_bits() | flags); }
  uint32_t status() { return read(kDmStatus); }
  void request_halt(unsigned hart);
  void clear_halt(unsigned hart);
  void halt(unsigned hart);
  void resume(unsigned hart);
  void step(unsigned hart);
  void wait_status(uint32_t bits, const std::string &what, uint64_t limit = kHaltLimit);
  void set_ndmreset(bool on, uint32_t flags = 0);

  // Abstract register access. The *_command forms return cmderr and clear it.
  unsigned read_command(uint32_t regno, uint32_t &value, uint32_t extra = 0);
  unsigned write_command(uint32_t regno, uint32_t value, uint32_t extra = 0);
  unsigned wait_command();
  unsigned clear_cmderr();
  uint32_t read_register(uint32_t regno);
  void write_register(uint32_t regno, uint32_t value);
  uint64_t read_counter(uint32_t low, uint32_t high);

  // System bus access. sb_* return sberror and clear it.
  void sb_configure(uint32_t flags);
  unsigned sb_wait();
  unsigned sb_read(uint32_t address, uint32_t &value);
  unsigned sb_write(uint32_t address, uint32_t value);
  unsigned sb_clear_error();

 private:
  uint32_t control_bits() const {
    return kDmActive | (ndmreset_ ? kNdmReset : 0) | hart_ << kHartSelShift;
  }

  Sim &sim_;
  unsigned hart_ = 0;
  bool ndmreset_ = false;
};

}  // namespace fmh

#endif
