// Top-level tests of vector memory ordering against the rest of the hart, and of lane request timing
#include "fm_test_util.h"

#include <algorithm>
#include <array>
#include <iterator>
#include <memory>

namespace fmh {

namespace {

// A posted DRAM store, a vector tile store, FENCE and a barrier arrival, after
// which the neighbour core reads the tile and the DRAM word
std::string test_fence_vector_store(Sim &sim, const Options &options) {
  return run_compared(sim, options, "top/fence_vector_store", cluster_harts(0), "fence_result", "fence_result_end",
                      600000);
}

// What fm_dv_lane_monitor reports for hart 0, stamped with the harness cycle
struct Acceptance {
  uint64_t cycle;
  uint32_t insn;
  uint32_t rs1;
};

struct LaneRequest {
  uint64_t cycle;
  unsigned lane;
  uint32_t address;
  bool write;
  bool granted;
};

struct LaneLog {
  const uint64_t *cycle = nullptr;
  bool armed = false;
  std::vector<Acceptance> accepts;
  std::vector<LaneRequest> requests;
};

LaneLog &lane_log() {
  static LaneLog log;
  return log;
}

// Windows of the program's second pass, one per access
constexpr uint32_t kTimingWindow = 0x200;
constexpr uint32_t kTimingPass = kTcdmBase + 0x4000;

// Interface specification, Vector memory timing
constexpr int64_t kFirstRequestLatency = 8;
constexpr int64_t kBackToBackGap = 0;
constexpr int64_t kMaskedFirstGap = 2;
constexpr int64_t kMaskedSecondGap = 6;
constexpr int64_t kOverlapGap = 6;
constexpr int64_t kFifthAccessDistance = 9;

// Requests of one access, found by its window
struct Span {
  int64_t first = -1;
  int64_t last = -1;
  int64_t last_grant = -1;
  unsigned cycles = 0;
  unsigned requests = 0;
  unsigned waits = 0;
  unsigned full_cycles = 0;
};

Span span_of(unsigned window, int write = -1) {
  const uint32_t low = kTimingPass + window * kTimingWindow;
  Span span;
  unsigned lanes_now = 0;
  for (const LaneRequest &request : lane_log().requests) {
    if (request.address < low || request.address >= low + kTimingWindow) continue;
    if (write >= 0 && request.write != (write == 1)) continue;
    const int64_t cycle = static_cast<int64_t>(request.cycle);
    if (cycle != span.last) {
      if (span.last >= 0 && lanes_now == kBuild.lanes) ++span.full_cycles;
      ++span.cycles;
      lanes_now = 0;
    }
    if (span.first < 0) span.first = cycle;
    span.last = cycle;
    ++lanes_now;
    ++span.requests;
    if (request.granted) {
      span.last_grant = cycle;
    } else {
      ++span.waits;
    }
  }
  if (span.last >= 0 && lanes_now == kBuild.lanes) ++span.full_cycles;
  return span;
}

int64_t gap(const Span &a, const Span &b) { return b.first - a.last - 1; }

// Core 0 of cluster 0 alone runs each case twice, and the harness measures
// the second pass, whose code is warm, at the lane ports. Unit-stride
// windows put the lanes of a batch on consecutive words and the strided load
// uses two-word steps, so every bank grants every request at once, as the
// table of the specification assumes.
std::string test_vlsu_timing(Sim &sim, const Options &options) {
  start(sim, 700000);
  ProgramRun run(sim, program_path(options, "top/vlsu_timing"));
  run.preload_random("vt_source");
  LaneLog &log = lane_log();
  log.cycle = &sim.env.cycle;
  log.accepts.clear();
  log.requests.clear();
  log.armed = true;
  run.boot(1);
  run.finish_passed(600000);
  log.armed = false;
  run.compare("vt_result", "vt_result_end");

  const unsigned lanes = kBuild.lanes;
  // LMUL 8 at SEW 32 holds 16 words per lane
  const unsigned words8 = 16 * lanes;
  std::vector<std::string> failures;
  std::string figures;
  auto note = [&](const std::string &text) { figures += (figures.empty() ? "" : ", ") + text; };
  auto expect = [&](bool good, const std::string &text) {
    if (!good) failures.push_back(text);
  };
  auto stream = [&](const char *what, const Span &span, unsigned batches, unsigned requests) {
    note(format("%s %u batches in %lld cycles", what, span.cycles,
                static_cast<long long>(span.first < 0 ? 0 : span.last - span.first + 1)));
    expect(span.first >= 0 && span.cycles == batches && span.last - span.first + 1 == batches,
           format("%s: %u cycles with a request over %lld cycles, expected %u batches back to back", what,
                  span.cycles, static_cast<long long>(span.last - span.first + 1), batches));
    if (requests) {
      expect(span.requests == requests && span.full_cycles == batches,
             format("%s: %u lane requests, %u cycles with every lane, expected %u and %u", what, span.requests,
                    span.full_cycles, requests, batches));
    }
  };
  auto pair = [&](const char *what, unsigned a_window, unsigned b_window, int64_t expected) {
    const Span a = span_of(a_window);
    const Span b = span_of(b_window);
    note(format("%s gap %lld", what, static_cast<long long>(gap(a, b))));
    expect(a.first >= 0 && b.first >= 0 && gap(a, b) == expected,
           format("%s: gap %lld, expected %lld", what, static_cast<long long>(gap(a, b)),
                  static_cast<long long>(expected)));
    expect(a.requests == words8 && b.requests == words8,
           format("%s: %u and %u lane requests, expected %u each", what, a.requests, b.requests, words8));
  };

  // Accesses that follow the FENCE of a save, so the load-store unit is
  // empty when the vector unit accepts them
  struct FirstCase {
    const char *what;
    unsigned window;
    uint32_t offset;
    int write;
  };
  const FirstCase first_cases[] = {
      {"LMUL 8 vle32.v", 0, 0, 0},
      {"vle8.v of 4 bytes", 3, 2, 0},
      {"vle8.v of 4 x LANES bytes", 4, 2, 0},
      {"first of two vle32.v", 5, 0, 0},
      {"vle32.v before a masked one", 9, 0, 0},
      {"vse32.v", 11, 0, 1},
      {"LMUL 1 vle32.v", 12, 0, 0},
  };
  std::string latencies;
  for (const FirstCase &access : first_cases) {
    const uint32_t base = kTimingPass + access.window * kTimingWindow + access.offset;
    const uint32_t opcode = access.write ? 0x27 : 0x07;
    const Span span = span_of(access.window, access.write);
    int64_t accepted = -1;
    for (const Acceptance &accept : log.accepts) {
      if (accept.rs1 != base || (accept.insn & 0x7F) != opcode) continue;
      if (span.first >= 0 && static_cast<int64_t>(accept.cycle) > span.first) break;
      accepted = static_cast<int64_t>(accept.cycle);
    }
    const int64_t latency = (accepted >= 0 && span.first >= 0) ? span.first - accepted : -1;
    latencies += format(" %lld", static_cast<long long>(latency));
    expect(latency == kFirstRequestLatency,
           format("%s into an empty load-store unit: first request %lld cycles after acceptance, expected %lld",
                  access.what, static_cast<long long>(latency), static_cast<long long>(kFirstRequestLatency)));
  }
  note(format("first request after acceptance%s", latencies.c_str()));

  // Batch counts
  stream("LMUL 8 vle32.v", span_of(0), 16, words8);
  stream("LMUL 8 vse32.v", span_of(1), 16, words8);
  stream("LMUL 8 vlse32.v stride 8", span_of(2), words8 / lanes, words8);
  for (unsigned index = 0; index < 2; ++index) {
    const unsigned bytes = index ? 4 * lanes : 4;
    const unsigned batches = (2 + bytes + 4 * lanes - 1) / (4 * lanes);
    stream(format("vle8.v of %u bytes at base mod 4 = 2", bytes).c_str(), span_of(3 + index), batches, 0);
  }

  // Gaps between two LMUL 8 loads
  pair("two vle32.v", 5, 6, kBackToBackGap);
  pair("masked vle32.v then vle32.v", 7, 8, kMaskedFirstGap);
  pair("vle32.v then masked vle32.v", 9, 10, kMaskedSecondGap);

  // A load of the words that the store before it wrote
  const Span store = span_of(11, 1);
  const Span load = span_of(11, 0);
  const int64_t overlap = load.first - store.last_grant - 1;
  note(format("overlapping vle32.v %lld cycles after the vse32.v's last grant", static_cast<long long>(overlap)));
  expect(store.last_grant >= 0 && load.first >= 0 && overlap == kOverlapGap,
         format("load behind an overlapping store: gap %lld after the last grant, expected %lld",
                static_cast<long long>(overlap), static_cast<long long>(kOverlapGap)));

  // Eight LMUL 1 loads of two batches each
  constexpr unsigned kRun = 8;
  std::vector<Span> run_spans;
  std::string run_gaps;
  for (unsigned index = 0; index < kRun; ++index) run_spans.push_back(span_of(12 + index));
  for (unsigned index = 1; index < kRun; ++index) {
    const int64_t between = gap(run_spans[index - 1], run_spans[index]);
    run_gaps += format(" %lld", static_cast<long long>(between));
    expect(run_spans[index - 1].first >= 0 && run_spans[index].first >= 0 && between == 0,
           format("LMUL 1 load %u follows load %u with gap %lld, expected 0", index, index - 1,
                  static_cast<long long>(between)));
  }
  std::string fifths;
  for (unsigned index = 0; index + 5 < kRun; ++index) {
    const int64_t distance = run_spans[index + 5].first - run_spans[index].last;
    fifths += format(" %lld", static_cast<long long>(distance));
    expect(distance >= kFifthAccessDistance,
           format("LMUL 1 load %u requests %lld cycles after the last request of load %u, expected at least %lld",
                  index + 5, static_cast<long long>(distance), index, static_cast<long long>(kFifthAccessDistance)));
  }
  for (unsigned index = 0; index < kRun; ++index) {
    expect(run_spans[index].cycles == 2, format("LMUL 1 load %u took %u batches, expected 2", index,
                                                run_spans[index].cycles));
  }
  note(format("LMUL 1 run gaps%s, fifth access after%s", run_gaps.c_str(), fifths.c_str()));

  // The figures hold only where every bank grants at once
  unsigned waits = 0;
  for (unsigned window = 0; window < 20; ++window) waits += span_of(window).waits;
  expect(waits == 0, format("%u lane requests waited for their bank", waits));

  if (!failures.empty()) {
    std::string message = failures.front();
    for (size_t index = 1; index < failures.size(); ++index) message += "; " + failures[index];
    throw TestFailure(format("%s (measured: %s)", message.c_str(), figures.c_str()));
  }
  return format("cycles=%llu %s compare=%s", static_cast<unsigned long long>(sim.env.cycle), figures.c_str(),
                run.mode().c_str());
}

// Blocking loads from L2, another cluster's shared memory and DRAM whose
// response can arrive while an older vector instruction still waits in
// write-back. The program's registers name the case, so that a hart that
// stops committing is reported with the case it stopped in.
constexpr unsigned kWaitDramLatency = 2;
constexpr uint64_t kWaitHangCycles = 3000;
constexpr unsigned kWaitPassRegister = 26;
constexpr unsigned kWaitCaseRegister = 27;
constexpr unsigned kWaitVtypeRegister = 23;
constexpr unsigned kWaitCountRegister = 22;

struct WaitProgress {
  uint64_t cycle = 0;
  uint32_t pc = 0;
  uint32_t insn = 0;
  std::array<uint32_t, 32> registers{};
};

std::string case_at(const Program &program, uint32_t pc) {
  std::string name = "outside the cases";
  uint32_t nearest = 0;
  for (const auto &[symbol, address] : program.image.symbols) {
    if (symbol.compare(0, 5, "case_") == 0 && address <= pc && address >= nearest) {
      nearest = address;
      name = format("%s+0x%x", symbol.c_str(), pc - address);
    }
  }
  return name;
}

std::string test_vector_wait_load(Sim &sim, const Options &options) {
  if (!Reference::trace_available()) throw TestFailure("this test needs the lockstep trace (TOP_TRACE=1)");
  sim.dram.settings = AxiSettings{};
  sim.dram.settings.latency_min = kWaitDramLatency;
  sim.dram.settings.latency_max = kWaitDramLatency;
  sim.budget = 250000;
  sim.reset();
  ProgramRun run(sim, program_path(options, "top/vector_wait_load"));

  auto progress = std::make_shared<WaitProgress>();
  progress->cycle = sim.env.cycle;
  sim.reference.on_commit = [progress](const CommitRecord &record) {
    if (record.hart != 0) return;
    progress->cycle = record.cycle;
    progress->pc = record.pc;
    progress->insn = record.insn;
    if (!record.trap && record.rd_we && record.rd != 0) progress->registers[record.rd] = record.rd_value;
  };
  run.boot(1);

  static const char *const kTargets[] = {"L2", "cluster 1 shared memory", "DRAM"};
  sim.wait(
      [&] {
        if (sim.env.cycle - progress->cycle > kWaitHangCycles) {
          const std::string name = case_at(run.program, progress->pc);
          const uint32_t pass = progress->registers[kWaitPassRegister];
          std::string detail = format("load target %s", pass < std::size(kTargets) ? kTargets[pass] : "none");
          if (name.compare(0, 12, "case_serial_") == 0 && name.find("vlse8") == std::string::npos) {
            detail += format(", vtype 0x%02x", progress->registers[kWaitVtypeRegister]);
          } else if (name.compare(0, 11, "case_queue_") == 0) {
            detail += format(", vtype 0x%02x, %u multiplies", progress->registers[kWaitVtypeRegister],
                             progress->registers[kWaitCountRegister]);
          }
          throw TestFailure(format("hart 0 committed nothing after cycle %llu, last pc 0x%08x insn 0x%08x (%s), "
                                   "case %u, %s",
                                   static_cast<unsigned long long>(progress->cycle), progress->pc, progress->insn,
                                   name.c_str(), progress->registers[kWaitCaseRegister], detail.c_str()));
        }
        return sim.dram.mailbox_written();
      },
      200000, "the test mailbox write");
  sim.reference.on_commit = nullptr;
  run.finish_passed(1);
  run.compare("wait_result", "wait_result_end");
  return format("cycles=%llu cases=%u compare=%s", static_cast<unsigned long long>(sim.env.cycle),
                sim.dram.read32(run.program.symbol("wait_result") + 4), run.mode().c_str());
}

const RegisterTests registered({
    {"fence_vector_store", false, test_fence_vector_store},
    {"vlsu_timing", false, test_vlsu_timing},
    {"vector_wait_load", false, test_vector_wait_load},
});

}  // namespace

}  // namespace fmh

extern "C" void fm_dv_vector_accept(unsigned hart, unsigned insn, unsigned rs1) {
  fmh::LaneLog &log = fmh::lane_log();
  if (!log.armed || hart != 0) return;
  log.accepts.push_back({log.cycle ? *log.cycle : 0, insn, rs1});
}

extern "C" void fm_dv_lane_request(unsigned hart, unsigned lane, unsigned address, unsigned char write,
                                   unsigned char granted) {
  fmh::LaneLog &log = fmh::lane_log();
  if (!log.armed || hart != 0) return;
  log.requests.push_back({log.cycle ? *log.cycle : 0, lane, address, write != 0, granted != 0});
}
