// What the stand-in borrows from the harness
#ifndef FM_STANDIN_H
#define FM_STANDIN_H

#include <cstdint>

namespace fmh {

class AxiDram;
class Env;

// Faults the stand-in can plant once, to show that the harness catches them
enum class Fault {
  kNone,
  kRegisterWrite,
  kCross4k,
  kUnstableAddress,
  kOverlap,
  kWriteLast,
  kQChannel,
  kMemory,
  kInterrupt,
  kHang
};

struct StandinHooks {
  // Programs are copied from here at boot, as if fetched
  AxiDram *dram = nullptr;
  Env *env = nullptr;
  Fault fault = Fault::kNone;
};

StandinHooks &standin_hooks();

}  // namespace fmh

#endif
