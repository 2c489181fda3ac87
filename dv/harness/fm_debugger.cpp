// Debugger on the DMI window
#include "fm_debugger.h"

namespace fmh {

namespace {

constexpr uint64_t kCommandLimit = 2000;
constexpr uint64_t kBusLimit = 4000;

}  // namespace

void Debugger::activate() {
  write(kDmControl, kDmActive);
  sim_.wait([&] { return (read(kDmControl) & kDmActive) != 0; }, 200, "dmactive to read back set");
  hart_ = 0;
  ndmreset_ = false;
}

void Debugger::select(unsigned hart) {
  hart_ = hart;
  write(kDmControl, control_bits());
}

void Debugger::request_halt(unsigned hart) {
  hart_ = hart;
  write(kDmControl, control_bits() | kHaltReq);
}

void Debugger::clear_halt(unsigned hart) { select(hart); }

void Debugger::wait_status(uint32_t bits, const std::string &what, uint64_t limit) {
  const uint64_t start = sim_.env.cycle;
  while ((status() & bits) != bits) {
    if (sim_.env.cycle - start >= limit) {
      throw TestFailure(format("hart %u: %s within %llu cycles, dmstatus 0x%08x", hart_, what.c_str(),
                               static_cast<unsigned long long>(limit), status()));
    }
    sim_.run(4);
  }
}

void Debugger::halt(unsigned hart) {
  request_halt(hart);
  wait_status(kAllHalted, "no halt");
  clear_halt(hart);
}

void Debugger::resume(unsigned hart) {
  hart_ = hart;
  write(kDmControl, control_bits() | kResumeReq);
  wait_status(kAllResumeAck, "no resume acknowledge");
}

void Debugger::step(unsigned hart) {
  hart_ = hart;
  write(kDmControl, control_bits() | kResumeReq);
  wait_status(kAllResumeAck, "no resume acknowledge for a step");
  wait_status(kAllHalted, "no halt after a step");
}

void Debugger::set_ndmreset(bool on, uint32_t flags) {
  ndmreset_ = on;
  write(kDmControl, control_bits() | flags);
}

unsigned Debugger::wait_command() {
  const uint64_t start = sim_.env.cycle;
  uint32_t cs = read(kDmAbstractCs);
  while (cs & kAbstractBusy) {
    if (sim_.env.cycle - start >= kCommandLimit) {
      throw TestFailure(format("hart %u: abstract command still busy after %llu cycles", hart_,
                               static_cast<unsigned long long>(kCommandLimit)));
    }
    cs = read(kDmAbstractCs);
  }
  return (cs & kCmdErrMask) >> kCmdErrShift;
}

unsigned Debugger::clear_cmderr() {
  const unsigned error = (read(kDmAbstractCs) & kCmdErrMask) >> kCmdErrShift;
  if (error) write(kDmAbstractCs, kCmdErrMask);
  return error;
}

unsigned Debugger::read_command(uint32_t regno, uint32_t &value, uint32_t extra) {
  write(kDmCommand, kAarSize32 | kTransfer | regno | extra);
  const unsigned error = wait_command();
  value = read(kDmData0);
  if (error) clear_cmderr();
  return error;
}

unsigned Debugger::write_command(uint32_t regno, uint32_t value, uint32_t extra) {
  write(kDmData0, value);
  write(kDmCommand, kAarSize32 | kTransfer | kCommandWrite | regno | extra);
  const unsigned error = wait_command();
  if (error) clear_cmderr();
  return error;
}

uint32_t Debugger::read_register(uint32_t regno) {
  uint32_t value = 0;
  const unsigned error = read_command(regno, value);
  if (error) throw TestFailure(format("hart %u: read of register 0x%04x failed with cmderr %u", hart_, regno, error));
  return value;
}

void Debugger::write_register(uint32_t regno, uint32_t value) {
  const unsigned error = write_command(regno, value);
  if (error) throw TestFailure(format("hart %u: write of register 0x%04x failed with cmderr %u", hart_, regno, error));
}

uint64_t Debugger::read_counter(uint32_t low, uint32_t high) {
  const uint32_t upper = read_register(high);
  const uint32_t lower = read_register(low);
  return static_cast<uint64_t>(upper) << 32 | lower;
}

void Debugger::sb_configure(uint32_t flags) { write(kDmSbCs, 2u << kSbAccessShift | flags); }

unsigned Debugger::sb_wait() {
  const uint64_t start = sim_.env.cycle;
  uint32_t cs = read(kDmSbCs);
  while (cs & kSbBusy) {
    if (sim_.env.cycle - start >= kBusLimit) {
      throw TestFailure(format("sbbusy still set after %llu cycles", static_cast<unsigned long long>(kBusLimit)));
    }
    cs = read(kDmSbCs);
  }
  if (cs & kSbBusyError) throw TestFailure("sbbusyerror set by an access that waited for sbbusy");
  return (cs & kSbErrorMask) >> kSbErrorShift;
}

unsigned Debugger::sb_clear_error() {
  const uint32_t cs = read(kDmSbCs);
  const unsigned error = (cs & kSbErrorMask) >> kSbErrorShift;
  write(kDmSbCs, cs | kSbErrorMask | kSbBusyError);
  return error;
}

unsigned Debugger::sb_read(uint32_t address, uint32_t &value) {
  sb_configure(kSbReadOnAddr);
  write(kDmSbAddress0, address);
  const unsigned error = sb_wait();
  value = read(kDmSbData0);
  if (error) sb_clear_error();
  return error;
}

unsigned Debugger::sb_write(uint32_t address, uint32_t value) {
  sb_configure(0);
  write(kDmSbAddress0, address);
  write(kDmSbData0, value);
  const unsigned error = sb_wait();
  if (error) sb_clear_error();
  return error;
}

}  // namespace fmh
