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

// Random AXI timing, the cycle budget and a reset
inline void start(Sim &sim, uint64_t budget) {
  sim.dram.settings.randomize(sim.env.random);
  sim.budget = budget;
  sim.reset();
}

inline std::vector<uint8_t> random_bytes(Random &random, size_t length) {
  std::vector<uint8_t> bytes(length);
  for (uint8_t &byte : bytes) byte = static_cast<uint8_t>(random.word());
  return bytes;
}

inline void expect_exit_zero(uint32_t code) {
  if (code != 0) throw TestFailure(format("the program ended with code %u", code));
}

// Waits for the cluster's answer to QREQn, Q_STOPPED or Q_DENIED
inline QState qchannel_answer(Sim &sim, unsigned cluster, uint64_t limit) {
  sim.wait([&] { return sim.qchannel.state(cluster) != QState::kRequest; }, limit, "a Q-channel answer");
  return sim.qchannel.state(cluster);
}

// Lowers QREQn and waits for the answer
inline QState qchannel_request(Sim &sim, unsigned cluster, uint64_t limit = 20000) {
  sim.qchannel.request(cluster);
  return qchannel_answer(sim, cluster, limit);
}

// Raises QREQn after an accept or a deny and waits for Q_RUN
inline void qchannel_release(Sim &sim, unsigned cluster) {
  const bool stopped = sim.qchannel.state(cluster) == QState::kStopped;
  sim.qchannel.release(cluster);
  sim.wait([&] { return sim.qchannel.state(cluster) == QState::kRun; }, 2000,
           stopped ? "QACCEPTn to rise after QREQn" : "QDENY to fall after QREQn");
}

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

  // Random bytes from symbol begin to begin_end, which are returned
  std::vector<uint8_t> preload_random(const std::string &begin) {
    const uint32_t address = program.symbol(begin);
    const std::vector<uint8_t> bytes = random_bytes(sim_.env.random, program.symbol(begin + "_end") - address);
    preload(address, bytes.data(), bytes.size());
    return bytes;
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

  void finish_passed(uint64_t limit) { expect_exit_zero(finish(limit)); }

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

// A program across clusters that raises host interrupts, which a derived
// class answers in step(). With the commit trace the reference follows in
// lockstep and sees the same register writes. Without it, the derived class
// runs the reference on its own at boot and answers it there.
class HostedRun {
 public:
  // Resets that the reference does not model need allow_lockstep false
  HostedRun(Sim &sim, const std::string &path, bool allow_lockstep = true)
      : run(sim, path, allow_lockstep && Reference::trace_available()),
        sim_(sim),
        lockstep_(allow_lockstep && Reference::trace_available()) {}
  virtual ~HostedRun() = default;

  // One cycle, with the host's answer first where one is due
  virtual void step() = 0;

  // Plays the host until the mailbox is written. Returns the exit code.
  virtual uint32_t finish(uint64_t limit) {
    wait([this] { return sim_.dram.mailbox_written(); }, limit, "the test mailbox write");
    return exit_code();
  }

  // Plays the host until done() holds
  template <typename Done>
  void wait(Done done, uint64_t limit, const std::string &what) {
    const uint64_t start = sim_.env.cycle;
    while (!done()) {
      if (sim_.env.cycle - start >= limit) {
        throw TestFailure(format("%s did not happen within %llu cycles (%s)", what.c_str(),
                                 static_cast<unsigned long long>(limit), host_state().c_str()));
      }
      step();
    }
  }

  void finish_passed(uint64_t limit) { expect_exit_zero(finish(limit)); }

  void compare(const std::string &begin, const std::string &end) {
    compare_with_reference(sim_, run.program, begin, end);
  }

  std::string mode() const {
    if (lockstep_) {
      return format("lockstep (%llu commits, %llu store bytes)",
                    static_cast<unsigned long long>(sim_.reference.commits_checked()),
                    static_cast<unsigned long long>(sim_.reference.stores_checked()));
    }
    return "end state";
  }

  ProgramRun run;

 protected:
  // What the host has done so far, for the time-out message
  virtual std::string host_state() const = 0;

  uint32_t exit_code() {
    const uint32_t code = run.finish(1);
    if (!lockstep_ && code != model_exit_) throw TestFailure(format("exit code %u, reference %u", code, model_exit_));
    return code;
  }

  Sim &sim_;
  bool lockstep_;
  uint32_t model_exit_ = 0;
};

inline std::string program_path(const Options &options, const std::string &name) {
  return options.sw_dir + "/" + name + ".elf";
}

// A program that checks itself and leaves a region to compare with the reference
inline std::string run_compared(Sim &sim, const Options &options, const std::string &name, uint32_t fetch_mask,
                         const std::string &begin, const std::string &end, uint64_t limit) {
  start(sim, limit + 100000);
  ProgramRun run(sim, program_path(options, name));
  run.boot(fetch_mask);
  run.finish_passed(limit);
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
