// APB4 host
#include "fm_apb_host.h"

namespace fmh {

void ApbHost::start(bool write, uint32_t address, uint32_t data, uint32_t strobe) {
  if (busy()) throw TestFailure("APB transfer started while another is in progress");
  write_ = write;
  address_ = address;
  data_ = data;
  strobe_ = write ? strobe : 0;
  wait_ = 0;
  result_ = ApbResult{};
  phase_ = Phase::kSetup;
}

void ApbHost::edge(const Vfm_dut &dut) {
  if (probe_) {
    if (probe_access_ && dut.o_pready) ++probe_ready_;
    probe_access_ = true;
    return;
  }
  probe_access_ = false;
  switch (phase_) {
    case Phase::kIdle:
      break;
    case Phase::kSetup:
      phase_ = Phase::kAccess;
      break;
    case Phase::kAccess:
      if (dut.o_pready) {
        result_.data = write_ ? 0 : dut.o_prdata;
        result_.error = dut.o_pslverr;
        phase_ = Phase::kIdle;
        if (write_ && on_write) on_write(address_, data_, result_.error);
      } else if (++wait_ > kTimeout) {
        env_.error(format("APB %s of 0x%03x got no PREADY in %u cycles", write_ ? "write" : "read", address_,
                          kTimeout));
        phase_ = Phase::kIdle;
        result_.error = true;
      }
      break;
  }
}

void ApbHost::drive(Vfm_dut &dut) {
  const bool active = phase_ != Phase::kIdle;
  if (probe_) {
    dut.i_psel = 1;
    dut.i_penable = probe_access_;
    dut.i_pwrite = 0;
    dut.i_paddr = 0;
    dut.i_pwdata = 0;
    dut.i_pstrb = 0;
    dut.i_pprot = 0;
    return;
  }
  dut.i_psel = active;
  dut.i_penable = phase_ == Phase::kAccess;
  dut.i_pwrite = active && write_;
  dut.i_paddr = active ? address_ : 0;
  dut.i_pwdata = active && write_ ? data_ : 0;
  dut.i_pstrb = active ? strobe_ : 0;
  dut.i_pprot = 0;
}

}  // namespace fmh
