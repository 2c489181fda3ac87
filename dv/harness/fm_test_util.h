// Helpers shared by the top-level test groups
#ifndef FM_TEST_UTIL_H
#define FM_TEST_UTIL_H

#include <string>
#include <vector>

#include "fm_tests.h"

namespace fmh {

// Error windows of the AXI model that tests may use
constexpr uint32_t kSlvErrBase = 0xA0000000u;
constexpr uint32_t kDecErrBase = 0xA0001000u;
constexpr uint32_t kErrorWindow = 0x1000;

inline uint32_t cluster_harts(unsigned cluster) { return ((1u << kBuild.cores) - 1) << (cluster * kBuild.cores); }

class Program {
 public:
  explicit Program(const std::string &path) : path_(path) {
    std::string error;
    if (!image.read(path, error)) throw TestFailure(error);
  }

  uint32_t symbol(const std::string &name) const {
    uint32_t value = 0;
    if (!image.symbol(name, value)) throw TestFailure(format("%s has no symbol %s", path_.c_str(), name.c_str()));
    return value;
  }

  fm::ElfImage image;

 private:
  std::string path_;
};

// Compares the DRAM bytes from symbol begin to symbol end with the reference
inline void compare_with_reference(Sim &sim, const Program &program, const std::string &begin,
                                   const std::string &end) {
  const uint32_t first = program.symbol(begin);
  const uint32_t last = program.symbol(end);
  std::vector<uint8_t> rtl(last - first);
  std::vector<uint8_t> model(last - first);
  sim.dram.read(first, rtl.data(), rtl.size());
  sim.reference.read(first, model.data(), model.size());
  size_t differences = 0;
  size_t at = 0;
  for (size_t i = 0; i < rtl.size(); ++i) {
    if (rtl[i] != model[i] && differences++ == 0) at = i;
  }
  if (differences) {
    throw TestFailure(format("%zu bytes of %s differ from the reference, first at 0x%08x (0x%02x, reference 0x%02x)",
                             differences, begin.c_str(), first + static_cast<uint32_t>(at), rtl[at], model[at]));
  }
}

// A program on the RTL with the reference model beside it. The reference runs
// in lockstep where the RTL reports its commits, and otherwise runs freely at
// boot so that end states can be compared.
class ProgramRun {
 public:
  ProgramRun(Sim &sim, const std::string &path, bool use_reference = true, bool allow_lockstep = true)
      : program(path), sim_(sim), use_reference_(use_reference) {
    lockstep_ = use_reference && allow_lockstep && Reference::trace_available();
    if (lockstep_) sim_.reference.enable_lockstep();
    for (const fm::Segment &segment : program.image.segments) {
      sim_.dram.write(segment.address, segment.data.data(), segment.data.size());
    }
    sim_.reference.load(program.image);
    sim_.dram.clear_mailbox();
  }

  // Writes the same bytes into DRAM and the reference
  void preload(uint32_t address, const void *data, size_t length) {
    sim_.dram.write(address, data, length);
    sim_.reference.write(address, data, length);
  }

  void boot(uint32_t fetch_mask, uint32_t irq_mask = 0) {
    for (unsigned c = 0; c < kBuild.clusters; ++c) {
      if (irq_mask >> c & 1) sim_.apb_write(apb_irq_mask(c), 1);
    }
    sim_.apb_write(kApbBootAddr, program.image.entry);
    sim_.apb_write(kApbFetchEn, fetch_mask);
    if (!use_reference_ || lockstep_) return;
    std::string reason;
    if (!sim_.reference.run(kReferenceSteps, reference_exit_, reason)) throw TestFailure("reference: " + reason);
  }

  uint32_t finish(uint64_t limit) {
    sim_.wait([this] { return sim_.dram.mailbox_written(); }, limit, "the test mailbox write");
    const uint32_t code = sim_.dram.mailbox_value() >> 1;
    if (lockstep_) {
      sim_.reference.finish();
      sim_.check_errors();
      if (sim_.reference.traced_commits() == 0) throw TestFailure("lockstep: no commit trace arrived from the RTL");
      if (!sim_.reference.finished(reference_exit_)) {
        throw TestFailure("lockstep: the reference has not reached the mailbox");
      }
    }
    if (use_reference_ && code != reference_exit_) {
      throw TestFailure(format("exit code %u, reference %u", code, reference_exit_));
    }
    return code;
  }

  void compare(const std::string &begin, const std::string &end) {
    if (!use_reference_) return;
    compare_with_reference(sim_, program, begin, end);
  }

  std::string mode() const {
    if (!use_reference_) return "self-checked";
    if (lockstep_) return format("lockstep (%llu commits)", static_cast<unsigned long long>(sim_.reference.commits_checked()));
    return "end state";
  }

  Program program;

 private:
  static constexpr uint64_t kReferenceSteps = 20000000;

  Sim &sim_;
  bool use_reference_;
  bool lockstep_ = false;
  uint32_t reference_exit_ = 0;
};

inline std::string program_path(const Options &options, const std::string &name) {
  return options.sw_dir + "/" + name + ".elf";
}

// A program that checks itself and leaves a region to compare with the reference
inline std::string run_compared(Sim &sim, const Options &options, const std::string &name, uint32_t fetch_mask,
                         const std::string &begin, const std::string &end, uint64_t limit) {
  sim.dram.settings.randomize(sim.env.random);
  sim.budget = limit + 100000;
  sim.reset();
  ProgramRun run(sim, program_path(options, name));
  run.boot(fetch_mask);
  const uint32_t code = run.finish(limit);
  if (code != 0) throw TestFailure(format("the program ended with code %u", code));
  run.compare(begin, end);
  return format("cycles=%llu compare=%s", static_cast<unsigned long long>(sim.env.cycle), run.mode().c_str());
}

// Test groups in their own files add their cases through a static instance
std::vector<TestCase> &test_registry();

struct RegisterTests {
  explicit RegisterTests(std::initializer_list<TestCase> tests) {
    for (const TestCase &test : tests) test_registry().push_back(test);
  }
};

}  // namespace fmh

#endif
