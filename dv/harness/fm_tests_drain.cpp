// Top-level test of the Q-channel drain limit
#include "fm_test_util.h"

namespace fmh {

namespace {

constexpr unsigned kDrainMarks = 2;
constexpr uint32_t kDrainMark = 0x600D0000u;
constexpr uint64_t kDrainLimit = 4096;
constexpr uint64_t kDrainSlack = 16;

// Every core of cluster 0 posts two DRAM stores and sleeps. With every write
// response held the drain cannot end, and nothing else may deny the request,
// so the deny must come from the drain limit.
std::string test_qchannel_drain_limit(Sim &sim, const Options &options) {
  sim.dram.hold_writes = true;
  start(sim, 1000000);
  ProgramRun run(sim, program_path(options, "top/qchannel"), false);
  const uint32_t marks = run.program.symbol("power_marks");
  const uint32_t boots = run.program.symbol("power_boots");
  run.boot(cluster_harts(0));
  sim.wait(
      [&] {
        for (unsigned k = 0; k < kBuild.cores; ++k) {
          for (unsigned i = 0; i < kDrainMarks; ++i) {
            if (sim.dram.read32(marks + 4 * (kDrainMarks * k + i)) != kDrainMark + k) return false;
          }
        }
        return true;
      },
      400000, "the posted stores of every core");
  sim.run(500);

  sim.qchannel.request(0);
  const uint64_t requested = sim.env.cycle;
  if (qchannel_answer(sim, 0, kDrainLimit + 4 * kDrainSlack) != QState::kDenied) {
    throw TestFailure("a drain held by write responses ended in an accept");
  }
  const uint64_t answered = sim.qchannel.last_change(0) - requested;
  if (answered < kDrainLimit || answered > kDrainLimit + kDrainSlack) {
    throw TestFailure(format("denied %llu cycles after QREQn fell, expected %llu to %llu",
                             static_cast<unsigned long long>(answered), static_cast<unsigned long long>(kDrainLimit),
                             static_cast<unsigned long long>(kDrainLimit + kDrainSlack)));
  }
  if ((sim.apb_read(kApbQState) & 3) != 3) throw TestFailure("QSTATE does not show cluster 0 denied");

  sim.dram.hold_writes = false;
  sim.wait([&] { return sim.dram.idle(); }, 20000, "the held write responses");
  qchannel_release(sim, 0);
  sim.apb_write(apb_doorbell(0), 1);
  run.finish_passed(400000);
  if (sim.dram.read32(boots) != 1) throw TestFailure("cluster 0 rebooted after a denied request");
  return format("denied by the drain limit %llu cycles after QREQn fell", static_cast<unsigned long long>(answered));
}

const RegisterTests registered({
    {"qchannel_drain_limit", false, test_qchannel_drain_limit},
});

}  // namespace

}  // namespace fmh
