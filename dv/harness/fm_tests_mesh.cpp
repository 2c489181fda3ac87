// Top-level mesh tests: every cluster busy at once
#include "fm_test_util.h"

#include <algorithm>
#include <iterator>
#include <map>
#include <random>

namespace fmh {

namespace {

constexpr uint64_t kModelSteps = 20000000;
constexpr unsigned kMaxHostBarriers = 16;

uint32_t all_clusters() { return (1u << kBuild.clusters) - 1; }
uint32_t all_harts() { return (1u << kBuild.harts()) - 1; }

uint32_t rotate_left(uint32_t value, unsigned bits) { return value << bits | value >> (32 - bits); }

// A program that synchronizes its clusters through the host: core 0 of each
// cluster raises its host interrupt and waits for a doorbell, and we ring
// every doorbell once every cluster has raised its line. Without the trace
// we play the host for the reference whenever all of its harts wait.
class MeshRun : public HostedRun {
 public:
  using HostedRun::HostedRun;

  void boot(uint32_t fetch_mask = all_harts()) {
    configure(fetch_mask);
    if (lockstep_) return;
    for (unsigned round = 0;; ++round) {
      std::string reason;
      if (sim_.reference.run(kModelSteps, model_exit_, reason)) break;
      if (round == kMaxHostBarriers || sim_.reference.irq_lines() != all_clusters()) {
        throw TestFailure("reference: " + reason);
      }
      for (unsigned c = 0; c < kBuild.clusters; ++c) sim_.reference.apb_write(apb_irq_status(c), 1);
      for (unsigned c = 0; c < kBuild.clusters; ++c) sim_.reference.apb_write(apb_doorbell(c), 1);
    }
  }

  // Host registers only, also after a block reset
  void configure(uint32_t fetch_mask = all_harts()) {
    sim_.irq.allowed = all_clusters();
    run.boot(fetch_mask, all_clusters());
  }

  // Clears what a cluster reset leaves behind in the host registers
  void clear_interrupts() {
    for (unsigned c = 0; c < kBuild.clusters; ++c) sim_.apb_write(apb_irq_status(c), 1);
  }

  // One cycle, with a host barrier first where every cluster has raised its line
  void step() override {
    bool raised = true;
    for (unsigned c = 0; c < kBuild.clusters; ++c) raised = raised && sim_.irq.level(c);
    if (raised) {
      clear_interrupts();
      for (unsigned c = 0; c < kBuild.clusters; ++c) sim_.apb_write(apb_doorbell(c), 1);
      ++host_barriers;
    }
    sim_.step();
  }

  unsigned host_barriers = 0;

 protected:
  std::string host_state() const override { return format("%u host barriers done", host_barriers); }
};

// Compares a DRAM region word by word with the expected words
void expect_words(Sim &sim, uint32_t address, const std::vector<uint32_t> &expected, const char *what) {
  for (size_t i = 0; i < expected.size(); ++i) {
    const uint32_t got = sim.dram.read32(address + 4 * static_cast<uint32_t>(i));
    if (got != expected[i]) {
      throw TestFailure(format("%s word %zu at 0x%08x is 0x%08x, expected 0x%08x", what, i,
                               address + 4 * static_cast<uint32_t>(i), got, expected[i]));
    }
  }
}

// Scalar traffic

constexpr unsigned kSlotWords = 16;
constexpr unsigned kCounterWords = 32;
constexpr unsigned kTargetL2 = 8;
constexpr unsigned kTargetDram = 9;
constexpr uint32_t kDmaBytes = 512;
constexpr unsigned kLrScRounds = 8;

uint32_t slot_value(unsigned hart, unsigned target, unsigned index) {
  uint32_t value = hart << 24 | target << 16 | index << 8 | 0xA5;
  if (index & 1) {
    value = (value & 0xFFFF) | (hart << 8 | index) << 16;
  } else if (index & 3) {
    value = (value & 0xFFFF00FF) | (index ^ 0x55) << 8;
  }
  return value;
}

void check_traffic(Sim &sim, MeshRun &mesh, const std::vector<uint8_t> &data);

std::string test_mesh_traffic(Sim &sim, const Options &options) {
  start(sim, 3000000);
  MeshRun mesh(sim, program_path(options, "top/mesh_traffic"));
  const std::vector<uint8_t> data = mesh.run.preload_random("mesh_input");
  mesh.boot();
  mesh.finish_passed(2500000);
  const uint64_t cycles = sim.env.cycle;
  check_traffic(sim, mesh, data);
  return format("cycles=%llu host_barriers=%u axi: %s compare=%s", static_cast<unsigned long long>(cycles),
                mesh.host_barriers, sim.dram.settings.describe().c_str(), mesh.mode().c_str());
}

void check_traffic(Sim &sim, MeshRun &mesh, const std::vector<uint8_t> &data) {
  const Program &program = mesh.run.program;
  mesh.compare("mesh_result", "mesh_result_end");

  // Independent expectations
  const unsigned clusters = kBuild.clusters;
  const unsigned cores = kBuild.cores;
  const unsigned harts = kBuild.harts();
  const uint32_t output = program.symbol("mesh_result");
  std::vector<uint32_t> moved(clusters * kDmaBytes / 4);
  for (size_t i = 0; i < moved.size(); ++i) {
    moved[i] = data[4 * i] | data[4 * i + 1] << 8 | data[4 * i + 2] << 16 | static_cast<uint32_t>(data[4 * i + 3]) << 24;
  }
  expect_words(sim, output, moved, "DMA block after four hops");

  std::vector<uint32_t> sums(16, 0);
  for (unsigned hart = 0; hart < harts; ++hart) {
    const unsigned cluster = hart / cores;
    std::vector<unsigned> targets;
    for (unsigned j = 0; j < clusters; ++j) targets.push_back((cluster + 1 + j) % clusters);
    targets.push_back(kTargetL2);
    targets.push_back(kTargetDram);
    for (unsigned target : targets) {
      for (unsigned i = 0; i < kSlotWords; ++i) sums[hart] = rotate_left(sums[hart], 5) + slot_value(hart, target, i);
    }
  }
  const uint32_t sum_address = output + 4 * kDmaBytes;
  expect_words(sim, sum_address, sums, "slot sum");

  std::vector<uint32_t> counters;
  for (unsigned target = 0; target < clusters; ++target) {
    std::vector<uint32_t> block(kCounterWords, 0);
    block[4] = 0xFFFFFFFFu;
    block[5] = 0xFFFFFFFFu;
    int32_t maximum = INT32_MIN;
    for (unsigned hart = 0; hart < harts; ++hart) {
      const int32_t signed_value = static_cast<int32_t>(hart ^ 5) - 8;
      block[0] += hart + 1;
      block[1] |= 1u << hart;
      maximum = std::max(maximum, signed_value);
      block[3] ^= 0x01010101u * hart;
      block[4] = std::min(block[4], static_cast<uint32_t>(signed_value));
      block[5] &= ~(1u << hart);
      block[8 + hart] = (hart << 8 | target) + 1;
    }
    block[2] = static_cast<uint32_t>(std::max(maximum, 0));
    for (unsigned core = 0; core < cores; ++core) block[24 + core] = kLrScRounds;
    counters.insert(counters.end(), block.begin(), block.end());
  }
  const uint32_t counter_address = sum_address + 4 * 16;
  expect_words(sim, counter_address, counters, "counter");

  std::vector<uint32_t> slots;
  for (unsigned hart = 0; hart < harts; ++hart) {
    for (unsigned i = 0; i < kSlotWords; ++i) slots.push_back(slot_value(hart, kTargetDram, i));
  }
  const uint32_t dram_slots = counter_address + 4 * 4 * kCounterWords;
  expect_words(sim, dram_slots, slots, "DRAM slot");
  slots.clear();
  for (unsigned target : {0u, 1u, 2u, 3u, kTargetL2}) {
    if (target != kTargetL2 && target >= clusters) continue;
    for (unsigned hart = 0; hart < harts; ++hart) {
      for (unsigned i = 0; i < kSlotWords; ++i) slots.push_back(slot_value(hart, target, i));
    }
  }
  expect_words(sim, dram_slots + 4 * kSlotWords * 16, slots, "slot copy");
}

// The AXI read address channel stalled in the middle of the traffic program. Requests
// for DRAM back up in the request network, and the responses of the traffic
// between clusters must still drain.
constexpr uint64_t kReadStall = 5000;

std::string test_mesh_read_stall(Sim &sim, const Options &options) {
  start(sim, 3000000);
  MeshRun mesh(sim, program_path(options, "top/mesh_traffic"));
  const std::vector<uint8_t> data = mesh.run.preload_random("mesh_input");
  mesh.boot();

  mesh.wait([&] { return mesh.host_barriers != 0; }, 1000000, "the first host barrier");
  const uint64_t stalled = sim.env.cycle;
  const uint64_t accepted = sim.dram.reads_accepted();
  const double ar_stall = sim.dram.settings.ar_stall;
  sim.dram.settings.ar_stall = 1.0;
  for (uint64_t cycle = 0; cycle < kReadStall; ++cycle) mesh.step();
  sim.dram.settings.ar_stall = ar_stall;
  if (sim.dram.reads_accepted() != accepted) throw TestFailure("an AXI read was accepted with ARREADY held low");

  mesh.finish_passed(2500000);
  const uint64_t cycles = sim.env.cycle;
  check_traffic(sim, mesh, data);
  return format("ARREADY low for %llu cycles from cycle %llu, cycles=%llu axi: %s compare=%s",
                static_cast<unsigned long long>(kReadStall), static_cast<unsigned long long>(stalled),
                static_cast<unsigned long long>(cycles), sim.dram.settings.describe().c_str(), mesh.mode().c_str());
}

// Instruction fetch from DRAM and L2 by every cluster

constexpr unsigned kFetchCalls = 4;
constexpr unsigned kFetchRounds = 63;

uint32_t fetch_routine(uint32_t value) {
  for (unsigned round = 0; round < kFetchRounds; ++round) {
    value += 3;
    value ^= value << 1;
  }
  return value + 3;
}

std::string test_mesh_fetch(Sim &sim, const Options &options) {
  start(sim, 2000000);
  MeshRun mesh(sim, program_path(options, "top/mesh_fetch"));
  mesh.boot();
  mesh.finish_passed(1500000);
  const uint64_t cycles = sim.env.cycle;
  mesh.compare("fetch_results", "fetch_results_end");
  std::vector<uint32_t> expected(16, 0);
  for (unsigned hart = 0; hart < kBuild.harts(); ++hart) {
    uint32_t value = hart;
    for (unsigned call = 0; call < 2 * kFetchCalls; ++call) value = fetch_routine(value);
    expected[hart] = value;
  }
  expect_words(sim, mesh.run.program.symbol("fetch_results"), expected, "routine result");
  return format("cycles=%llu axi: %s compare=%s", static_cast<unsigned long long>(cycles),
                sim.dram.settings.describe().c_str(), mesh.mode().c_str());
}

// DMA queue, errors and abort on every cluster at once

constexpr uint32_t kDmaSourceBytes = 8192;
constexpr uint32_t kDmaPlaneBytes = 2048;
constexpr uint32_t kDmaAbortBytes = 4096;

std::string test_dma_queue(Sim &sim, const Options &options) {
  sim.dram.add_error_range(kSlvErrBase, kErrorWindow, kAxiSlvErr);
  sim.dram.add_error_range(kDecErrBase, kErrorWindow, kAxiDecErr);
  start(sim, 3000000);
  ProgramRun run(sim, program_path(options, "top/dma_queue"), false);
  const std::vector<uint8_t> data = run.preload_random("dma_source");
  run.boot(all_harts());

  run.finish_passed(2500000);

  const uint32_t status = run.program.symbol("dma_status");
  for (unsigned c = 0; c < kBuild.clusters; ++c) {
    const uint32_t queued = sim.dram.read32(status + 64 * c);
    const uint32_t aborting = sim.dram.read32(status + 64 * c + 4);
    if ((queued & 0xF) != 8) throw TestFailure(format("cluster %u: STATUS 0x%x with the queue full", c, queued));
    if ((aborting & 0xF) != 3) throw TestFailure(format("cluster %u: STATUS 0x%x before the abort", c, aborting));
  }

  auto source_word = [&](unsigned cluster, uint32_t offset) {
    const uint32_t at = cluster * kDmaSourceBytes + offset;
    return data[at] | data[at + 1] << 8 | data[at + 2] << 16 | static_cast<uint32_t>(data[at + 3]) << 24;
  };
  const uint32_t queue_out = run.program.symbol("dma_queue_out");
  const uint32_t plane_out = run.program.symbol("dma_plane_out");
  const uint32_t abort_out = run.program.symbol("dma_abort_out");
  for (unsigned c = 0; c < kBuild.clusters; ++c) {
    std::vector<uint32_t> expected;
    for (uint32_t offset = 0; offset < kDmaSourceBytes; offset += 4) expected.push_back(source_word(c, offset));
    expect_words(sim, queue_out + c * kDmaSourceBytes, expected, "queued copy");

    // Planes go out in reverse order, rows of 32 bytes at a 48-byte pitch
    expected.assign(kDmaPlaneBytes / 4, 0);
    for (uint32_t plane = 0; plane < 8; ++plane) {
      for (uint32_t row = 0; row < 4; ++row) {
        for (uint32_t byte = 0; byte < 32; byte += 4) {
          const uint32_t packed = plane * 256 + row * 64 + byte;
          const uint32_t gathered = packed / 64 * 128 + packed % 64;
          expected[((7 - plane) * 256 + row * 48 + byte) / 4] = source_word(c, gathered);
        }
      }
    }
    expect_words(sim, plane_out + c * kDmaPlaneBytes, expected, "3D scatter");

    expected.clear();
    for (uint32_t offset = 0; offset < kDmaAbortBytes; offset += 4) expected.push_back(source_word(c, offset));
    expect_words(sim, abort_out + c * kDmaAbortBytes, expected, "copy after the abort");
  }
  return format("cycles=%llu axi: %s", static_cast<unsigned long long>(sim.env.cycle),
                sim.dram.settings.describe().c_str());
}

// Remote vector accesses

constexpr uint32_t kUnitOffset = 0x1000;
constexpr uint32_t kIndexedOffset = 0x2000;
constexpr uint32_t kL2Strided = kL2Base + 0x4000;
constexpr uint32_t kVectorHartBytes = 512;
constexpr uint32_t kRowBytes = 64;
constexpr uint32_t kVectorError = 0xA0000000u;
constexpr uint32_t kBeforeError = 64;
constexpr uint32_t kLoadAccessFault = 5;

std::string test_mesh_vector(Sim &sim, const Options &options) {
  sim.dram.add_error_range(kSlvErrBase, kErrorWindow, kAxiSlvErr);
  start(sim, 3000000);
  if (!sim.reference.add_error_range(kSlvErrBase, kErrorWindow)) {
    throw TestFailure("the reference model has no bus-error ranges (fm_model_add_error_range)");
  }
  MeshRun mesh(sim, program_path(options, "top/mesh_vector"));
  const Program &program = mesh.run.program;
  const unsigned clusters = kBuild.clusters;
  const unsigned cores = kBuild.cores;
  const unsigned harts = kBuild.harts();
  const unsigned elements = kBuild.vlen() * 2 / 32;
  auto ramp = [](unsigned hart, unsigned element) { return element + (hart << 16); };

  // Gather offsets from 0x1000_0000: element e of hart h reads element e of
  // hart h + 1 + e, every third one from its strided copy in L2
  std::vector<uint32_t> index(16 * 16, 0);
  std::vector<uint32_t> gathered(harts * elements);
  for (unsigned hart = 0; hart < harts; ++hart) {
    for (unsigned e = 0; e < elements; ++e) {
      const unsigned source = (hart + 1 + e) % harts;
      const unsigned holder = (source / cores + 1) % clusters;
      const uint32_t address = e % 3 == 2 ? kL2Strided + source * kVectorHartBytes + 8 * e
                                          : kTcdmBase + holder * kTcdmStride + kUnitOffset + source * 256 + 4 * e;
      index[16 * hart + e] = address - kTcdmBase;
      gathered[hart * elements + e] = ramp(source, e);
    }
  }
  mesh.run.preload(program.symbol("vec_index"), index.data(), 4 * index.size());
  std::vector<uint32_t> before(kBeforeError);
  for (uint32_t i = 0; i < kBeforeError; ++i) before[i] = 0xC0DE0000u + i;
  mesh.run.preload(kVectorError - 4 * kBeforeError, before.data(), 4 * before.size());

  mesh.boot();
  mesh.finish_passed(2500000);
  const uint64_t cycles = sim.env.cycle;
  mesh.compare("vec_result", "vec_result_end");

  // Independent expectations
  const unsigned restart = elements / 2;
  const uint32_t traps = program.symbol("vec_traps");
  const uint32_t rows = program.symbol("vec_rows");
  for (unsigned hart = 0; hart < harts; ++hart) {
    expect_words(sim, traps + 16 * hart, {kLoadAccessFault, kVectorError, restart, 0}, "trap record");
    std::vector<uint32_t> expected(6 * kRowBytes / 4, 0);
    for (unsigned i = 0; i < elements; ++i) {
      const uint32_t mirrored = ramp(hart, elements - 1 - i);
      expected[0 * 16 + i] = 2 * ramp(hart, i);
      expected[1 * 16 + i] = ramp(hart, i) ^ 0x5A5A;
      expected[2 * 16 + i] = 3 * mirrored;
      expected[3 * 16 + i] = mirrored + ramp(hart, i);
      expected[4 * 16 + i] = gathered[hart * elements + i] + 1;
      const uint32_t loaded = i < restart ? before[kBeforeError - restart + i] : 0x7000 + i;
      expected[5 * 16 + i] = loaded + ramp(hart, i);
    }
    expect_words(sim, rows + kVectorHartBytes * hart, expected, format("hart %u row", hart).c_str());
  }
  return format("cycles=%llu host_barriers=%u axi: %s compare=%s", static_cast<unsigned long long>(cycles),
                mesh.host_barriers, sim.dram.settings.describe().c_str(), mesh.mode().c_str());
}

// Bank contention in cluster 0

constexpr unsigned kBankDmaWords = 16;
constexpr unsigned kIncrements = 32;
constexpr uint32_t kDmaWordValue = 0x40000000u;

std::string test_mesh_bank(Sim &sim, const Options &options) {
  start(sim, 3000000);

  // The race on the contended word has no single reference outcome, so the
  // reference runs on its own and we check the race against serial orders
  MeshRun mesh(sim, program_path(options, "top/mesh_bank"), false);
  const Program &program = mesh.run.program;
  const std::vector<uint8_t> data = mesh.run.preload_random("bank_source");
  mesh.boot();
  mesh.finish_passed(2500000);
  const uint64_t cycles = sim.env.cycle;
  mesh.compare("bank_result", "bank_result_end");

  const unsigned elements = kBuild.vlen() / 32;
  std::vector<uint32_t> rows(4 * 16, 0);
  for (unsigned core = 0; core < kBuild.cores; ++core) {
    for (unsigned i = 0; i < elements; ++i) rows[16 * core + i] = 2 * (i + (core << 16));
  }
  expect_words(sim, program.symbol("bank_rows"), rows, "bank-0 vector row");
  std::vector<uint32_t> copied(kBankDmaWords);
  for (unsigned i = 0; i < kBankDmaWords; ++i) {
    copied[i] = data[4 * i] | data[4 * i + 1] << 8 | data[4 * i + 2] << 16 | static_cast<uint32_t>(data[4 * i + 3]) << 24;
  }
  expect_words(sim, program.symbol("bank_copy"), copied, "DMA word in bank 0");

  // Every increment wrote old + 1, so the logged values must be 1 to m before
  // the DMA write and D + 1 up after it, each exactly once
  std::vector<uint32_t> written;
  const uint32_t log = program.symbol("bank_log");
  for (unsigned core = 0; core < kBuild.cores; ++core) {
    for (unsigned n = 0; n < kIncrements; ++n) written.push_back(sim.dram.read32(log + 4 * (core * kIncrements + n)));
  }
  std::sort(written.begin(), written.end());
  const uint32_t before = static_cast<uint32_t>(
      std::count_if(written.begin(), written.end(), [](uint32_t value) { return value < kDmaWordValue; }));
  for (uint32_t i = 0; i < written.size(); ++i) {
    const uint32_t expected = i < before ? i + 1 : kDmaWordValue + (i - before) + 1;
    if (written[i] != expected) {
      throw TestFailure(format("increment %u of the contended word wrote 0x%08x, a serial order gives 0x%08x (%u "
                               "increments before the DMA write)",
                               i, written[i], expected, before));
    }
  }
  const uint32_t final_value = sim.dram.read32(program.symbol("bank_final"));
  const uint32_t expected_final = kDmaWordValue + static_cast<uint32_t>(written.size()) - before;
  if (final_value != expected_final) {
    throw TestFailure(format("contended word ends as 0x%08x, expected 0x%08x", final_value, expected_final));
  }
  return format("cycles=%llu increments_before_dma=%u of %zu axi: %s compare=%s",
                static_cast<unsigned long long>(cycles), before, written.size(),
                sim.dram.settings.describe().c_str(), mesh.mode().c_str());
}

// Resets under traffic

constexpr uint32_t kDmControl = 0x440;
constexpr uint32_t kDmActive = 1u << 0;
constexpr uint32_t kNdmReset = 1u << 1;
constexpr unsigned kHartSelShift = 16;
constexpr uint32_t kDmStatus = 0x444;
constexpr uint32_t kAllUnavailable = 1u << 13;
constexpr uint32_t kSbcs = 0x4E0;
constexpr uint32_t kSbAddress0 = 0x4E4;
constexpr uint32_t kSbData0 = 0x4F0;
constexpr uint32_t kSbBusy = 1u << 21;
constexpr uint32_t kSbReadOnAddr = 1u << 20;
constexpr uint32_t kSbAccess32 = 2u << 17;
constexpr uint32_t kSbErrorShift = 12;
constexpr uint32_t kSbErrorMask = 7u << kSbErrorShift;
constexpr unsigned kSbPolls = 2000;
constexpr uint32_t kAddiA0 = 0x00000513u;
constexpr uint32_t kProbeOffset = 0x7F00;

struct SbResult {
  uint32_t data = 0;
  uint32_t error = 0;
};

// One system bus access through the debug module, with sberror cleared after
SbResult sba_access(Sim &sim, bool write, uint32_t address, uint32_t data = 0) {
  sim.apb_write(kSbcs, kSbAccess32 | (write ? 0 : kSbReadOnAddr));
  sim.apb_write(kSbAddress0, address);
  if (write) sim.apb_write(kSbData0, data);
  uint32_t status = kSbBusy;
  for (unsigned poll = 0; poll < kSbPolls && (status & kSbBusy); ++poll) status = sim.apb_read(kSbcs);
  if (status & kSbBusy) throw TestFailure(format("system bus access to 0x%08x still busy after %u polls", address,
                                                 kSbPolls));
  SbResult result;
  result.error = (status & kSbErrorMask) >> kSbErrorShift;
  if (result.error) sim.apb_write(kSbcs, kSbErrorMask);
  if (!write && !result.error) result.data = sim.apb_read(kSbData0);
  return result;
}

// Waits until the harts of a cluster no longer read as unavailable, which is
// when the cluster reset and the reset hold of its network interface end
uint64_t wait_available(Sim &sim, unsigned cluster) {
  const uint64_t start = sim.env.cycle;
  sim.apb_write(kDmControl, kDmActive | cluster * kBuild.cores << kHartSelShift);
  for (unsigned poll = 0; poll < kSbPolls; ++poll) {
    if (!(sim.apb_read(kDmStatus) & kAllUnavailable)) return sim.env.cycle - start;
  }
  throw TestFailure(format("the harts of cluster %u still read as unavailable after %u polls", cluster, kSbPolls));
}

// A write and a read back into the shared memory of a cluster, right after it
// reads as available
void probe_cluster(Sim &sim, unsigned cluster, uint32_t value) {
  wait_available(sim, cluster);
  const uint32_t address = kTcdmBase + cluster * kTcdmStride + kProbeOffset;
  const SbResult written = sba_access(sim, true, address, value);
  const SbResult read = sba_access(sim, false, address);
  if (written.error || read.error || read.data != value) {
    throw TestFailure(format("system bus probe of cluster %u after its reset: write error %u, read error %u, read "
                             "0x%08x, expected 0x%08x",
                             cluster, written.error, read.error, read.data, value));
  }
}

void ndmreset(Sim &sim, bool asserted) { sim.apb_write(kDmControl, kDmActive | (asserted ? kNdmReset : 0)); }

// A system bus read into cluster 0 while it is in reset gets an error
void expect_bus_error_in_reset(Sim &sim) {
  const SbResult during = sba_access(sim, false, kTcdmBase + kProbeOffset);
  if (!during.error) {
    throw TestFailure(format("system bus read of cluster 0 during ndmreset answered 0x%08x without error",
                             during.data));
  }
}

// The core takes BOOT_ADDR as it leaves the cluster reset, so hart 0 boots
// through a first ndmreset
void boot_through_ndmreset(Sim &sim, uint32_t entry) {
  sim.apb_write(kDmControl, kDmActive);
  ndmreset(sim, true);
  sim.apb_write(kApbBootAddr, entry);
  sim.apb_write(kApbFetchEn, 1);
  ndmreset(sim, false);
}

bool fetches_line(const AxiDram::ReadRecord &read, uint32_t address) {
  return read.address <= address && address < read.address + read.beats * AxiDram::kBusBytes;
}

// ndmreset twice while the refill of the boot line is outstanding. The line
// from before the resets carries the old first instruction and must never be
// installed.
std::string test_reset_refill(Sim &sim, const Options &options) {
  sim.dram.settings = AxiSettings{};
  sim.dram.settings.latency_min = 250;
  sim.dram.settings.latency_max = 250;
  sim.budget = 200000;
  sim.reset();
  ProgramRun run(sim, program_path(options, "top/reset_refill"), false);
  const uint32_t entry = run.program.symbol("reset_entry");

  boot_through_ndmreset(sim, entry);

  auto line_reads = [&] {
    std::vector<AxiDram::ReadRecord> reads;
    for (const AxiDram::ReadRecord &read : sim.dram.reads_since_reset()) {
      if (fetches_line(read, entry)) reads.push_back(read);
    }
    return reads;
  };
  sim.wait([&] { return !line_reads().empty() || sim.env.cycle > 3000; }, 4000, "the refill of the boot line");
  if (line_reads().empty()) {
    std::string seen;
    for (const AxiDram::ReadRecord &read : sim.dram.reads_since_reset()) {
      seen += format(" 0x%08x/%u@%llu", read.address, read.beats, static_cast<unsigned long long>(read.cycle));
    }
    throw TestFailure(format("no refill of the boot line 0x%08x; AXI reads:%s", entry, seen.c_str()));
  }
  const AxiDram::ReadRecord first = line_reads().front();

  // The second ndmreset comes as soon as the refill after the first one has
  // started, with the first refill possibly still outstanding
  ndmreset(sim, true);
  ndmreset(sim, false);
  const uint64_t first_release = sim.env.cycle;
  sim.wait([&] { return line_reads().size() >= 2; }, 2000, "the refill after the first ndmreset");
  const AxiDram::ReadRecord stale = line_reads()[1];
  ndmreset(sim, true);

  expect_bus_error_in_reset(sim);
  ndmreset(sim, false);
  const uint64_t second_release = sim.env.cycle;
  if (sim.apb_read(kApbId) != kApbIdValue) throw TestFailure("ID read right after ndmreset is wrong");

  // New code once the stale line has left the AXI port
  sim.wait([&] { return sim.env.cycle >= stale.cycle + 253; }, 1000, "the stale refill's data beats");
  const size_t before_rewrite = line_reads().size();
  if (before_rewrite > 2) {
    throw TestFailure(format("a refill of the boot line at cycle %llu, before the refill started before the second "
                             "reset (cycle %llu) had returned",
                             static_cast<unsigned long long>(line_reads()[2].cycle),
                             static_cast<unsigned long long>(stale.cycle)));
  }
  sim.dram.write32(entry, kAddiA0 | 0x55u << 20);

  sim.wait([&] { return line_reads().size() > before_rewrite; }, 5000, "the first fetch after the resets");
  const uint64_t fetched = line_reads().back().cycle;
  probe_cluster(sim, 0, 0x5EED0000u | static_cast<uint32_t>(sim.env.cycle & 0xFFFF));

  const uint32_t code = run.finish(100000);
  if (code != 0x55) {
    throw TestFailure(format("the program ended with code %u, the rewritten boot line gives 85 (1 is the stale line)",
                             code));
  }
  return format("refills at %llu and %llu, releases at %llu and %llu, first fetch after them at %llu",
                static_cast<unsigned long long>(first.cycle), static_cast<unsigned long long>(stale.cycle),
                static_cast<unsigned long long>(first_release), static_cast<unsigned long long>(second_release),
                static_cast<unsigned long long>(fetched));
}

// ndmreset held for 4 to 40 cycles, then the first fetch of the boot line and a
// system bus probe of every cluster, tagged with the top bits of probe_tag
void ndmreset_and_probe(Sim &sim, MeshRun &mesh, uint32_t probe_tag) {
  ndmreset(sim, true);
  sim.run(sim.env.random.range(4, 40));
  mesh.clear_interrupts();
  const size_t reads_before = sim.dram.reads_since_reset().size();
  ndmreset(sim, false);
  if (sim.apb_read(kApbId) != kApbIdValue) throw TestFailure("ID read right after ndmreset is wrong");
  const uint32_t boot = mesh.run.program.image.entry;
  sim.wait(
      [&] {
        const auto &log = sim.dram.reads_since_reset();
        for (size_t i = reads_before; i < log.size(); ++i) {
          if (fetches_line(log[i], boot)) return true;
        }
        return false;
      },
      20000, "the first fetch after ndmreset");
  for (unsigned c = 0; c < kBuild.clusters; ++c) probe_cluster(sim, c, probe_tag | c << 16 | (sim.env.cycle & 0xFFFF));
}

// ndmreset with DMA bursts in flight on every cluster, then the whole program again
std::string test_reset_ndmreset_traffic(Sim &sim, const Options &options) {
  start(sim, 4000000);
  MeshRun mesh(sim, program_path(options, "top/mesh_traffic"), false);
  const std::vector<uint8_t> data = mesh.run.preload_random("mesh_input");
  sim.apb_write(kDmControl, kDmActive);
  mesh.boot();

  // The first burst longer than a cache line is a DMA burst
  auto dma_reads = [&] {
    unsigned count = 0;
    for (const AxiDram::ReadRecord &read : sim.dram.reads_since_reset()) count += read.beats > 2;
    return count;
  };
  mesh.wait([&] { return dma_reads() != 0; }, 1000000, "a DMA burst");
  sim.run(sim.env.random.range(0, 60));
  const unsigned reads = sim.dram.reads_outstanding();
  const unsigned writes = sim.dram.writes_outstanding();
  const uint64_t asserted = sim.env.cycle;
  ndmreset_and_probe(sim, mesh, 0xD0000000u);

  mesh.finish_passed(3000000);
  check_traffic(sim, mesh, data);
  return format("ndmreset at cycle %llu with %u reads and %u writes outstanding, cycles=%llu axi: %s",
                static_cast<unsigned long long>(asserted), reads, writes,
                static_cast<unsigned long long>(sim.env.cycle), sim.dram.settings.describe().c_str());
}

// The block reset in the middle of the traffic program, then the whole program again
std::string test_reset_block_traffic(Sim &sim, const Options &options) {
  sim.dram.settings.randomize(sim.env.random);
  sim.dram.settings.latency_max = std::max(sim.dram.settings.latency_max, 100u);
  sim.budget = 4000000;
  sim.reset();
  MeshRun mesh(sim, program_path(options, "top/mesh_traffic"), false);
  const Program &program = mesh.run.program;
  const std::vector<uint8_t> data = mesh.run.preload_random("mesh_input");
  mesh.boot();

  // Past the first host barrier, with AXI traffic in flight
  mesh.wait(
      [&] { return mesh.host_barriers != 0 && sim.dram.reads_outstanding() + sim.dram.writes_outstanding() >= 4; },
      1000000, "traffic past the first host barrier");
  const unsigned in_flight = sim.dram.reads_outstanding() + sim.dram.writes_outstanding();
  const uint64_t asserted = sim.env.cycle;
  sim.assert_reset();
  sim.run(Sim::kResetCycles);
  sim.dram.ready_after_reset = 8;
  sim.release_reset();

  // An APB access in the first cycle, then the same program again
  sim.apb.start(false, kApbId, 0);
  sim.wait([&] { return !sim.apb.busy(); }, ApbHost::kTimeout + 4, "the first APB access after the reset");
  if (sim.apb.result().error || sim.apb.result().data != kApbIdValue) {
    throw TestFailure(format("ID read right after the block reset gave 0x%08x", sim.apb.result().data));
  }
  sim.apb_write(kDmControl, kDmActive);
  mesh.configure();
  const size_t reads_before = sim.dram.reads_since_reset().size();
  sim.wait(
      [&] {
        const auto &log = sim.dram.reads_since_reset();
        for (size_t i = std::min(reads_before, log.size()); i < log.size(); ++i) {
          if (fetches_line(log[i], program.image.entry)) return true;
        }
        return false;
      },
      20000, "the first fetch after the block reset");
  for (unsigned c = 0; c < kBuild.clusters; ++c) probe_cluster(sim, c, 0xB0000000u | c << 16 | (sim.env.cycle & 0xFFFF));

  mesh.finish_passed(3000000);
  check_traffic(sim, mesh, data);
  return format("block reset at cycle %llu with %u AXI transactions in flight, cycles=%llu axi: %s",
                static_cast<unsigned long long>(asserted), in_flight, static_cast<unsigned long long>(sim.env.cycle),
                sim.dram.settings.describe().c_str());
}

// The last cluster stopped by its Q-channel while the others load from it

std::string test_reset_qchannel_traffic(Sim &sim, const Options &options) {
  start(sim, 2000000);
  ProgramRun run(sim, program_path(options, "top/mesh_stop"), false);
  const Program &program = run.program;
  const unsigned target = kBuild.clusters - 1;
  const unsigned loaders = target * kBuild.cores;
  const uint32_t records = program.symbol("stop_records");
  auto total = [&](unsigned field) {
    uint64_t sum = 0;
    for (unsigned hart = 0; hart < loaders; ++hart) sum += sim.dram.read32(records + 16 * hart + 4 * field);
    return sum;
  };
  run.boot(all_harts());

  sim.wait([&] { return sim.dram.read32(program.symbol("stop_target_ready")) != 0; }, 400000,
           "the target cluster's region");
  sim.wait([&] { return total(0) >= 64 * loaders; }, 400000, "remote loads from every loader");
  sim.run(500);

  const uint64_t requested = sim.env.cycle;
  const QState answer = qchannel_request(sim, target);
  if (answer != QState::kStopped) {
    throw TestFailure(format("cluster %u answered %s with its cores asleep and remote loads arriving", target,
                             qstate_name(answer)));
  }
  const uint64_t accepted = sim.env.cycle - requested;
  const uint64_t faults_before = total(1);
  sim.run(3000);
  const uint64_t faults_stopped = total(1) - faults_before;
  if (faults_stopped == 0) throw TestFailure("no remote load faulted while the target cluster was stopped");

  qchannel_release(sim, target);
  sim.wait([&] { return sim.dram.read32(program.symbol("stop_target_checked")) != 0; }, 400000,
           "the target cluster's check of its region after the restart");
  const uint64_t loads_after = total(0);
  sim.wait([&] { return total(0) >= loads_after + 16 * loaders; }, 100000, "remote loads after the restart");
  sim.dram.write32(program.symbol("stop_release"), 1);

  run.finish_passed(400000);
  if (total(2) != 0) throw TestFailure(format("%llu remote loads returned a wrong value", 
                                              static_cast<unsigned long long>(total(2))));
  const uint32_t boots = sim.dram.read32(program.symbol("stop_boots"));
  if (boots != 2) throw TestFailure(format("cluster %u booted %u times, expected 2", target, boots));
  return format("accepted %llu cycles after QREQn, %llu loads, %llu faults (%llu while stopped), cycles=%llu",
                static_cast<unsigned long long>(accepted), static_cast<unsigned long long>(total(0)),
                static_cast<unsigned long long>(total(1)), static_cast<unsigned long long>(faults_stopped),
                static_cast<unsigned long long>(sim.env.cycle));
}

// Two quick ndmresets with a read from before the first one still out: the
// refill of the first boot line, or a load that the first line makes. That
// read and the third boot line's refill or load answer only after a long
// delay, so the first is still outstanding when the second reset ends and
// the epoch bit has flipped back to its value. The cluster must stay in reset
// until that response has been absorbed, or it would be taken for the third
// line's read and the core would exit with 0x11 instead of 0x33.
constexpr uint32_t kEpochSlowBytes = 256;

std::string run_reset_epoch(Sim &sim, const Options &options, bool load) {
  sim.dram.settings = AxiSettings{};
  sim.dram.settings.latency_min = sim.env.random.range(4, 40);
  sim.dram.settings.latency_max = sim.env.random.range(sim.dram.settings.latency_min, 120);
  const unsigned slow = sim.env.random.range(2000, 3000);
  sim.budget = 100000;
  sim.reset();
  ProgramRun run(sim, program_path(options, "top/mesh_epoch"), false);
  const char *kind = load ? "load" : "refill";
  const uint32_t entries[3] = {run.program.symbol(load ? "epoch_load_1" : "epoch_entry_1"),
                               run.program.symbol("epoch_entry_2"),
                               run.program.symbol(load ? "epoch_load_3" : "epoch_entry_3")};
  const uint32_t targets[2] = {load ? run.program.symbol("epoch_word_1") : entries[0],
                               load ? run.program.symbol("epoch_word_3") : entries[2]};
  sim.dram.add_delay_range(targets[0], kEpochSlowBytes, slow, slow);
  sim.dram.add_delay_range(targets[1], kEpochSlowBytes, slow, slow);

  auto read_of = [&](uint32_t address, uint64_t after) -> const AxiDram::ReadRecord * {
    for (const AxiDram::ReadRecord &read : sim.dram.reads_since_reset()) {
      if (read.cycle >= after && fetches_line(read, address)) return &read;
    }
    return nullptr;
  };

  boot_through_ndmreset(sim, entries[0]);
  sim.wait([&] { return read_of(targets[0], 0) != nullptr; }, 4000, format("the first line's %s", kind));
  const size_t first_index = read_of(targets[0], 0) - sim.dram.reads_since_reset().data();
  sim.run(sim.env.random.range(0, 200));

  // Two resets back to back, the second one with a system bus read into the
  // cluster while it is in reset
  const uint64_t first_reset = sim.env.cycle;
  ndmreset(sim, true);
  sim.apb_write(kApbBootAddr, entries[1]);
  ndmreset(sim, false);
  const uint64_t first_release = sim.env.cycle;
  if (!(sim.apb_read(kDmStatus) & kAllUnavailable)) {
    throw TestFailure(format("the harts read as available right after the first ndmreset with a %s from before it out",
                             kind));
  }
  sim.run(sim.env.random.range(0, 60));
  ndmreset(sim, true);
  sim.apb_write(kApbBootAddr, entries[2]);
  expect_bus_error_in_reset(sim);
  ndmreset(sim, false);
  const uint64_t released = sim.env.cycle;
  const AxiDram::ReadRecord first = sim.dram.reads_since_reset()[first_index];
  if (first.done != 0) {
    throw TestFailure(format("the first %s (cycle %llu) returned at cycle %llu, before the second reset ended at "
                             "%llu, so nothing could alias",
                             kind, static_cast<unsigned long long>(first.cycle),
                             static_cast<unsigned long long>(first.done), static_cast<unsigned long long>(released)));
  }

  // The cluster must stay in reset while the stale read is out
  const bool held = (sim.apb_read(kDmStatus) & kAllUnavailable) != 0;
  sim.wait([&] { return sim.dram.reads_since_reset()[first_index].done != 0; }, slow + 1000,
           format("the response of the first %s", kind));
  const uint64_t stale_done = sim.dram.reads_since_reset()[first_index].done;
  unsigned stale = 0;
  for (const AxiDram::ReadRecord &read : sim.dram.reads_since_reset()) {
    stale += read.cycle < released && read.done > released;
  }
  sim.dram.cover["epoch_stale_after_second_reset"] += stale;
  const AxiDram::ReadRecord *early = read_of(targets[1], released);
  if (early && early->cycle < stale_done) {
    throw TestFailure(format("the third line's %s started at cycle %llu, while the %s from before the first reset was "
                             "still out (returned at %llu)",
                             kind, static_cast<unsigned long long>(early->cycle), kind,
                             static_cast<unsigned long long>(stale_done)));
  }
  if (!held) {
    throw TestFailure(format("the harts read as available right after the second ndmreset with a %s out", kind));
  }

  const uint64_t looked = sim.env.cycle;
  while (!read_of(targets[1], released)) {
    if (sim.env.cycle - looked >= 4000) {
      std::string seen;
      for (const AxiDram::ReadRecord &read : sim.dram.reads_since_reset()) {
        if (read.cycle < first.cycle) continue;
        seen += format(" 0x%08x/%u@%llu-%llu", read.address, read.beats, static_cast<unsigned long long>(read.cycle),
                       static_cast<unsigned long long>(read.done));
      }
      throw TestFailure(format("no %s of 0x%08x within 4000 cycles of the stale response at %llu; AXI reads:%s", kind,
                               targets[1], static_cast<unsigned long long>(stale_done), seen.c_str()));
    }
    sim.step();
  }
  const uint64_t third = read_of(targets[1], released)->cycle;
  const bool second_fetched = read_of(entries[1], first_reset) != nullptr;
  const uint32_t code = run.finish(slow + 20000);
  if (code != 0x33) {
    throw TestFailure(format("the program ended with code 0x%x, the third boot line gives 0x33 (0x11 is the stale "
                             "first %s)",
                             code, kind));
  }
  return format("first %s at %llu returned at %llu, first reset %llu to %llu, second reset until %llu, second "
                "line %s, third %s at %llu, %u stale responses after the second reset, delay %u",
                kind, static_cast<unsigned long long>(first.cycle), static_cast<unsigned long long>(stale_done),
                static_cast<unsigned long long>(first_reset), static_cast<unsigned long long>(first_release),
                static_cast<unsigned long long>(released), second_fetched ? "fetched" : "never fetched", kind,
                static_cast<unsigned long long>(third), stale, slow);
}

std::string test_reset_epoch(Sim &sim, const Options &options) { return run_reset_epoch(sim, options, false); }

std::string test_reset_epoch_load(Sim &sim, const Options &options) { return run_reset_epoch(sim, options, true); }

// Same-address ordering between clusters

constexpr unsigned kOrderRounds = 32;
constexpr uint32_t kOrderPairBytes = 64;
constexpr uint32_t kOrderFlagOffset = 0x0400;

uint32_t order_value(unsigned pair, unsigned round) { return pair << 24 | round << 8 | 0x5A; }

std::string test_mesh_order(Sim &sim, const Options &options) {
  start(sim, 1500000);
  MeshRun mesh(sim, program_path(options, "top/mesh_order"));
  const Program &program = mesh.run.program;
  const unsigned pairs = kBuild.clusters;
  const uint32_t fenced = program.symbol("order_fenced");
  const uint32_t racing = program.symbol("order_racing");

  // Flags and the racing words take the RTL's value in the reference
  for (unsigned c = 0; c < kBuild.clusters; ++c) {
    if (!sim.reference.add_race_range(kTcdmBase + c * kTcdmStride + kOrderFlagOffset, 32)) {
      throw TestFailure("the reference model has no race ranges (fm_model_add_race_range)");
    }
  }
  sim.reference.add_race_range(racing, pairs * kOrderPairBytes);

  // Long write and read latency on the two words, so that the racing load
  // reaches the AXI bridge while the store is still outstanding
  const unsigned latency_min = sim.env.random.range(60, 300);
  const unsigned latency_max = sim.env.random.range(latency_min, 600);
  sim.dram.add_delay_range(fenced, pairs * kOrderPairBytes, latency_min, latency_max);
  sim.dram.add_delay_range(racing, pairs * kOrderPairBytes, latency_min, latency_max);

  std::vector<uint32_t> delays(pairs * kOrderRounds);
  for (uint32_t &delay : delays) delay = sim.env.random.range(0, 400) << 16 | sim.env.random.range(0, 400);
  mesh.run.preload(program.symbol("order_delays"), delays.data(), 4 * delays.size());
  std::vector<uint32_t> initial(pairs * kOrderPairBytes / 4, 0);
  for (unsigned pair = 0; pair < pairs; ++pair) initial[pair * kOrderPairBytes / 4] = 0xFFFF0000u | pair;
  mesh.run.preload(racing, initial.data(), 4 * initial.size());

  mesh.boot();
  mesh.finish_passed(1400000);
  const uint64_t cycles = sim.env.cycle;

  // In lockstep the reference took the racing values from the RTL. Running
  // on its own it saw its own race, so only the guaranteed loads compare.
  const uint32_t log = program.symbol("order_log");
  if (Reference::trace_available()) {
    mesh.compare("order_result", "order_result_end");
  } else {
    for (uint32_t entry = log; entry < program.symbol("order_result_end"); entry += 32) {
      for (uint32_t offset : {8u, 12u, 20u}) {
        uint32_t model = 0;
        sim.reference.read(entry + offset, &model, 4);
        if (sim.dram.read32(entry + offset) != model) {
          throw TestFailure(format("log word at 0x%08x is 0x%08x, reference 0x%08x", entry + offset,
                                   sim.dram.read32(entry + offset), model));
        }
      }
    }
  }

  // Loads after the fenced flag see the round's value. The racing loads see
  // the old or the new value, and never the old one after the new one.
  unsigned new_before_flag = 0;
  unsigned new_after_flag = 0;
  unsigned shared_new_after_flag = 0;
  for (unsigned pair = 0; pair < pairs; ++pair) {
    for (unsigned round = 0; round < kOrderRounds; ++round) {
      const uint32_t entry = log + 32 * (pair * kOrderRounds + round);
      const uint32_t now = order_value(pair, round);
      const uint32_t before = round ? order_value(pair, round - 1) : 0xFFFF0000u | pair;
      const uint32_t early = sim.dram.read32(entry);
      const uint32_t late = sim.dram.read32(entry + 4);
      const uint32_t stored = sim.dram.read32(entry + 8);
      const uint32_t racing_late = sim.dram.read32(entry + 12);
      const uint32_t shared_early = sim.dram.read32(entry + 16);
      const uint32_t shared_late = sim.dram.read32(entry + 20);
      const std::string where = format("pair %u round %u", pair, round);
      if (stored != now) {
        throw TestFailure(format("%s: load after the fenced flag gave 0x%08x, the store before the fence wrote 0x%08x",
                                 where.c_str(), stored, now));
      }
      if (racing_late != now) {
        throw TestFailure(format("%s: racing word after the fenced flag is 0x%08x, expected 0x%08x", where.c_str(),
                                 racing_late, now));
      }
      if (shared_late != now) {
        throw TestFailure(format("%s: shared-memory word after the fenced flag is 0x%08x, expected 0x%08x",
                                 where.c_str(), shared_late, now));
      }
      for (uint32_t seen : {early, late}) {
        if (seen != now && seen != before) {
          throw TestFailure(format("%s: racing load gave 0x%08x, neither the old 0x%08x nor the new 0x%08x",
                                   where.c_str(), seen, before, now));
        }
      }
      const uint32_t shared_before = round ? before : 0;
      if (shared_early != now && shared_early != shared_before) {
        throw TestFailure(format("%s: shared-memory load after the first flag gave 0x%08x, neither the old 0x%08x nor "
                                 "the new 0x%08x",
                                 where.c_str(), shared_early, shared_before, now));
      }
      shared_new_after_flag += shared_early == now;
      if (early == now && late != now) {
        throw TestFailure(format("%s: the reader saw the new value 0x%08x and then the old 0x%08x", where.c_str(), now,
                                 late));
      }
      new_before_flag += early == now;
      new_after_flag += late == now;
    }
  }

  // Reads of the racing words that the bridge let through within a few
  // cycles of a write response to the same word: these waited for it
  unsigned held = 0;
  for (const AxiDram::ReadRecord &read : sim.dram.reads_since_reset()) {
    if (read.address < racing || read.address >= racing + pairs * kOrderPairBytes) continue;
    for (const AxiDram::WriteRecord &write : sim.dram.writes_since_reset()) {
      if (write.address == read.address && write.done && write.done <= read.cycle && read.cycle <= write.done + 8) {
        ++held;
        break;
      }
    }
  }
  sim.dram.cover["order_read_after_write_response"] += held;
  sim.dram.cover["order_new_before_flag"] += new_before_flag;
  sim.dram.cover["order_new_after_unfenced_flag"] += new_after_flag;
  sim.dram.cover["order_shared_new_after_unfenced_flag"] += shared_new_after_flag;
  return format("cycles=%llu rounds=%u new value before the flag %u, after the unfenced flag %u (shared memory %u), "
                "racing reads accepted within 8 cycles of the write response %u, word latency %u-%u axi: %s "
                "compare=%s",
                static_cast<unsigned long long>(cycles), pairs * kOrderRounds, new_before_flag, new_after_flag,
                shared_new_after_flag, held,
                latency_min, latency_max, sim.dram.settings.describe().c_str(), mesh.mode().c_str());
}

// The response network drains while the request network is blocked. DMA
// reads from every cluster wait behind a closed AXI read channel while every
// core reads cluster 0's shared memory. The reads must all finish before we
// open the channel again, which we do only once every cluster has reached the
// next barrier, and not before kDrainMinStall cycles. With loads set, the
// cores of cluster 0 wait on a DRAM load each, so cluster 0 stays away from
// the barrier and its network interface serves the reads with its own word
// requests stuck.
constexpr uint64_t kDrainMinStall = 4000;
constexpr uint64_t kDrainMaxStall = 40000;
constexpr unsigned kDrainTableWords = 64;
constexpr unsigned kDrainRounds = 4;
constexpr uint32_t kDrainDmaBytes = 2048;

uint32_t drain_fold(uint32_t sum, uint32_t word) { return rotate_left(sum, 3) + word; }

std::string run_mesh_drain(Sim &sim, const Options &options, bool loads) {
  start(sim, 1500000);
  MeshRun mesh(sim, program_path(options, "top/mesh_drain"));
  const Program &program = mesh.run.program;
  const std::vector<uint8_t> data = mesh.run.preload_random("drain_input");
  const uint32_t mode = loads ? 1 : 0;
  mesh.run.preload(program.symbol("drain_mode"), &mode, 4);
  mesh.boot();
  const unsigned first_waiting = loads ? 1 : 0;

  mesh.wait([&] { return mesh.host_barriers >= 4; }, 1000000, "the fourth host barrier");

  // Closed until every cluster that does not wait on DRAM is back at the barrier
  const uint64_t closed = sim.env.cycle;
  const uint64_t accepted = sim.dram.reads_accepted();
  const uint64_t stalled_before = sim.dram.cover["ar_stalled"];
  const double ar_stall = sim.dram.settings.ar_stall;
  sim.dram.settings.ar_stall = 1.0;
  uint64_t arrived = 0;
  while (sim.env.cycle - closed < kDrainMinStall || !arrived) {
    bool raised = true;
    for (unsigned c = first_waiting; c < kBuild.clusters; ++c) raised = raised && sim.irq.level(c);
    if (raised && !arrived) arrived = sim.env.cycle;
    if (sim.env.cycle - closed >= kDrainMaxStall) {
      unsigned lines = 0;
      for (unsigned c = first_waiting; c < kBuild.clusters; ++c) lines += sim.irq.level(c);
      throw TestFailure(format("only %u of %u clusters finished their reads of cluster 0 in %llu cycles with ARREADY "
                               "low",
                               lines, kBuild.clusters - first_waiting,
                               static_cast<unsigned long long>(kDrainMaxStall)));
    }
    if (loads && sim.irq.level(0)) {
      throw TestFailure("cluster 0 reached the barrier with ARREADY low, so its DRAM loads did not wait");
    }
    sim.step();
  }
  const uint64_t stalled = sim.dram.cover["ar_stalled"] - stalled_before;
  const uint64_t window = sim.env.cycle - closed;
  sim.dram.settings.ar_stall = ar_stall;
  if (sim.dram.reads_accepted() != accepted) throw TestFailure("an AXI read was accepted with ARREADY held low");
  if (stalled + 200 < window) {
    throw TestFailure(format("ARVALID was high in only %llu of the %llu cycles with ARREADY low, so no DMA read "
                             "waited in the request network",
                             static_cast<unsigned long long>(stalled), static_cast<unsigned long long>(window)));
  }
  sim.dram.cover["drain_reads_done_with_ar_closed"] += 1;

  mesh.finish_passed(1000000);
  const uint64_t cycles = sim.env.cycle;
  mesh.compare("drain_result", "drain_result_end");

  std::vector<uint32_t> expected(20, 0);
  for (unsigned hart = 0; hart < kBuild.harts(); ++hart) {
    uint32_t sum = 0;
    for (unsigned i = 0; i < kDrainRounds * kDrainTableWords; ++i) {
      const uint32_t index = (hart + i) % kDrainTableWords;
      sum = drain_fold(sum, (index * 0x9E3779B1u) ^ 0x00C0FFEEu);
    }
    expected[hart] = sum;
  }
  for (unsigned c = 0; c < kBuild.clusters; ++c) {
    uint32_t sum = 0;
    for (uint32_t i = 0; i < kDrainDmaBytes; i += 4) {
      const uint32_t at = c * kDrainDmaBytes + i;
      const uint32_t word =
          data[at] | data[at + 1] << 8 | data[at + 2] << 16 | static_cast<uint32_t>(data[at + 3]) << 24;
      sum = drain_fold(sum, word);
    }
    expected[16 + c] = sum;
  }
  if (loads) {
    for (unsigned hart = 0; hart < kBuild.cores; ++hart) {
      expected[hart] += data[4 * hart] | data[4 * hart + 1] << 8 | data[4 * hart + 2] << 16 |
                        static_cast<uint32_t>(data[4 * hart + 3]) << 24;
    }
  }
  expect_words(sim, program.symbol("drain_sums"), expected, "sum");
  return format("ARREADY low from cycle %llu for %llu cycles, ARVALID waiting in %llu, every cluster%s done after "
                "%llu, cycles=%llu axi: %s compare=%s",
                static_cast<unsigned long long>(closed), static_cast<unsigned long long>(window),
                static_cast<unsigned long long>(stalled), loads ? " but 0" : "",
                static_cast<unsigned long long>(arrived - closed),
                static_cast<unsigned long long>(cycles), sim.dram.settings.describe().c_str(), mesh.mode().c_str());
}

std::string test_mesh_drain(Sim &sim, const Options &options) { return run_mesh_drain(sim, options, false); }

std::string test_mesh_drain_loads(Sim &sim, const Options &options) { return run_mesh_drain(sim, options, true); }

// DMA chains on every core of every cluster at once

constexpr uint32_t kChainInput = 1024;
constexpr uint32_t kChainTcdmOffset = 0x4000;
constexpr uint32_t kChainL2 = kL2Base + 0x8000;
constexpr uint32_t kChainHartL2 = 2048;
constexpr uint32_t kChainOutput = 3072;

struct ChainDescriptor {
  uint32_t source;
  uint32_t destination;
  uint32_t length;
  uint32_t count1;
  int32_t source_stride1;
  int32_t destination_stride1;
  uint32_t count2;
  int32_t source_stride2;
  int32_t destination_stride2;
};

// Byte copy of one descriptor as the specification gives it, row (i, j) with
// i the outer index. A byte that nothing wrote before is a harness error.
void chain_copy(std::map<uint32_t, uint8_t> &memory, const ChainDescriptor &d) {
  for (uint32_t i = 0; i < d.count2; ++i) {
    for (uint32_t j = 0; j < d.count1; ++j) {
      const uint32_t from = d.source + i * d.source_stride2 + j * d.source_stride1;
      const uint32_t to = d.destination + i * d.destination_stride2 + j * d.destination_stride1;
      for (uint32_t byte = 0; byte < d.length; ++byte) {
        const auto found = memory.find(from + byte);
        if (found == memory.end()) throw TestFailure(format("harness: DMA source byte 0x%08x unknown", from + byte));
        memory[to + byte] = found->second;
      }
    }
  }
}

// Output of the chains against the same descriptors on a byte map. Returns
// the number of output bytes that the chains write.
unsigned check_dma_chains(Sim &sim, const Program &program, const std::vector<uint8_t> &data) {
  std::map<uint32_t, uint8_t> memory;
  const uint32_t input = program.symbol("dma_input");
  for (uint32_t i = 0; i < data.size(); ++i) memory[input + i] = data[i];
  const uint32_t output = program.symbol("dma_output");
  auto block = [](unsigned hart) {
    return kTcdmBase + hart / kBuild.cores * kTcdmStride + kChainTcdmOffset + hart % kBuild.cores * kChainInput;
  };
  for (unsigned hart = 0; hart < kBuild.harts(); ++hart) {
    chain_copy(memory, {input + hart * kChainInput, block(hart), kChainInput, 1, 0, 0, 1, 0, 0});
  }
  for (unsigned hart = 0; hart < kBuild.harts(); ++hart) {
    const uint32_t tcdm = block(hart);
    const uint32_t l2 = kChainL2 + hart * kChainHartL2;
    const uint32_t out = output + hart * kChainOutput;
    const unsigned next = (hart / kBuild.cores + 1) % kBuild.clusters * kBuild.cores + hart % kBuild.cores;
    chain_copy(memory, {tcdm, l2, 32, 16, 64, 32, 1, 0, 0});
    chain_copy(memory, {l2, out + 15 * 96, 16, 2, 16, 48, 16, 32, -96});
    chain_copy(memory, {tcdm + 4, l2 + 512, 12, 4, 128, 12, 8, 76, 48});
    chain_copy(memory, {l2 + 512, out + 1536 + 7 * 64, 48, 8, 48, -64, 1, 0, 0});
    chain_copy(memory, {block(next), l2 + 1024, 64, 8, 128, 64, 1, 0, 0});
    chain_copy(memory, {l2 + 1024, out + 2048, 512, 1, 0, 0, 1, 0, 0});
  }
  unsigned checked = 0;
  for (unsigned hart = 0; hart < kBuild.harts(); ++hart) {
    for (uint32_t offset = 0; offset < kChainOutput; ++offset) {
      const uint32_t address = output + hart * kChainOutput + offset;
      const auto found = memory.find(address);
      const uint8_t expected = found == memory.end() ? 0 : found->second;
      uint8_t got = 0;
      sim.dram.read(address, &got, 1);
      if (got != expected) {
        throw TestFailure(format("hart %u output byte %u at 0x%08x is 0x%02x, expected 0x%02x", hart, offset, address,
                                 got, expected));
      }
      checked += found != memory.end();
    }
  }
  return checked;
}

std::string test_mesh_dma(Sim &sim, const Options &options) {
  start(sim, 1500000);
  MeshRun mesh(sim, program_path(options, "top/mesh_dma"));
  const Program &program = mesh.run.program;
  const std::vector<uint8_t> data = mesh.run.preload_random("dma_input");
  mesh.boot();
  mesh.finish_passed(1400000);
  const uint64_t cycles = sim.env.cycle;
  mesh.compare("dma_result", "dma_result_end");
  const unsigned checked = check_dma_chains(sim, program, data);
  return format("cycles=%llu bytes checked=%u axi: %s compare=%s", static_cast<unsigned long long>(cycles), checked,
                sim.dram.settings.describe().c_str(), mesh.mode().c_str());
}

// ndmreset once the chains write to DRAM, with 2D and 3D bursts through L2 in
// flight on every cluster, then the whole program again
std::string test_reset_ndmreset_dma(Sim &sim, const Options &options) {
  start(sim, 1500000);
  MeshRun mesh(sim, program_path(options, "top/mesh_dma"), false);
  const Program &program = mesh.run.program;
  const std::vector<uint8_t> data = mesh.run.preload_random("dma_input");
  sim.apb_write(kDmControl, kDmActive);
  mesh.boot();

  const uint32_t output = program.symbol("dma_output");
  const uint32_t output_end = output + kBuild.harts() * kChainOutput;
  auto output_writes = [&] {
    unsigned count = 0;
    for (const AxiDram::WriteRecord &write : sim.dram.writes_since_reset()) {
      count += write.address >= output && write.address < output_end;
    }
    return count;
  };
  mesh.wait([&] { return output_writes() != 0; }, 1000000, "a DMA write to the output");
  sim.run(sim.env.random.range(0, 60));
  const unsigned reads = sim.dram.reads_outstanding();
  const unsigned writes = sim.dram.writes_outstanding();
  const unsigned written = output_writes();
  const uint64_t asserted = sim.env.cycle;
  ndmreset_and_probe(sim, mesh, 0xE0000000u);

  mesh.finish_passed(1400000);
  mesh.compare("dma_result", "dma_result_end");
  const unsigned checked = check_dma_chains(sim, program, data);
  return format("ndmreset at cycle %llu after %u output bursts, with %u reads and %u writes outstanding, cycles=%llu "
                "bytes checked=%u axi: %s",
                static_cast<unsigned long long>(asserted), written, reads, writes,
                static_cast<unsigned long long>(sim.env.cycle), checked, sim.dram.settings.describe().c_str());
}

// Random DMA shapes between DRAM, shared memory and L2

constexpr uint32_t kDmaRegionBytes = 4096;
constexpr uint32_t kDmaWindowBytes = 2048;
constexpr uint32_t kDmaTcdmWindow = kTcdmBase + 0x2000;
constexpr uint32_t kDmaL2Window = kL2Base + 0x10000;
constexpr unsigned kDmaRandomDescriptors = 16;
constexpr uint32_t kDmaBlockBytes = AxiDram::kMaxBeats * AxiDram::kBusBytes;
constexpr unsigned kDmaTableEntries = 48;
constexpr unsigned kDmaEntryWords = 10;
constexpr uint32_t kDescriptorDone = 1;
constexpr unsigned kDmaGroupLimit = 8;

struct DmaDescriptor {
  uint32_t source;
  uint32_t destination;
  uint32_t length;
  int32_t source_stride1;
  int32_t destination_stride1;
  uint32_t count1;
  int32_t source_stride2;
  int32_t destination_stride2;
  uint32_t count2;
};

// One memory window as the harness sees it, with its expected contents
struct DmaSpace {
  const char *name;
  uint32_t base;
  uint32_t size;
  std::vector<uint8_t> bytes;
};

int32_t random_stride(Random &random, uint32_t least, uint32_t spread, double negative) {
  const int32_t magnitude = static_cast<int32_t>(least + 4 * random.range(0, spread / 4));
  return random.chance(negative) ? -magnitude : magnitude;
}

// Lowest and highest row offset of a shape relative to its first row
std::pair<int64_t, int64_t> row_span(int32_t stride1, uint32_t count1, int32_t stride2, uint32_t count2) {
  int64_t low = 0;
  int64_t high = 0;
  for (int64_t i : {int64_t{0}, int64_t{count2} - 1}) {
    for (int64_t j : {int64_t{0}, int64_t{count1} - 1}) {
      const int64_t offset = i * stride2 + j * stride1;
      low = std::min(low, offset);
      high = std::max(high, offset);
    }
  }
  return {low, high};
}

// A first row that keeps every row of the shape inside the window, at a random word offset
bool place(Random &random, const DmaSpace &space, uint32_t length, int32_t stride1, uint32_t count1, int32_t stride2,
           uint32_t count2, uint32_t &address) {
  const auto [low, high] = row_span(stride1, count1, stride2, count2);
  const int64_t first = -low;
  const int64_t last = static_cast<int64_t>(space.size) - length - high;
  if (last < first) return false;
  address = space.base + static_cast<uint32_t>(first + 4 * random.range(0, static_cast<uint32_t>((last - first) / 4)));
  return true;
}

// Rows of up to 512 bytes in 1D, 2D and 3D shapes. Destination rows never
// overlap, so the result does not depend on the order of the bursts.
DmaDescriptor random_descriptor(Random &random, const DmaSpace &from, const DmaSpace &to) {
  for (;;) {
    DmaDescriptor d{};
    const uint32_t kind = random.range(0, 99);
    d.length = 4 * (kind < 40 ? random.range(1, 32) : random.range(33, 128));
    d.count1 = random.chance(0.8) ? random.range(2, 4) : 1;
    d.count2 = random.chance(0.5) ? random.range(2, 3) : 1;
    d.destination_stride1 = random_stride(random, d.length, 64, 0.25);
    d.destination_stride2 = random_stride(random, d.count1 * (d.length + 64), 64, 0.25);
    d.source_stride1 = random_stride(random, 0, d.length + 64, 0.25);
    d.source_stride2 = random_stride(random, 0, 2 * d.length + 64, 0.25);
    if (place(random, from, d.length, d.source_stride1, d.count1, d.source_stride2, d.count2, d.source) &&
        place(random, to, d.length, d.destination_stride1, d.count1, d.destination_stride2, d.count2, d.destination)) {
      return d;
    }
  }
}

// The copy as the interface specification defines it, on the harness's windows
void apply_descriptor(const DmaDescriptor &d, const DmaSpace &from, DmaSpace &to) {
  for (uint32_t i = 0; i < d.count2; ++i) {
    for (uint32_t j = 0; j < d.count1; ++j) {
      const uint32_t source = d.source + i * d.source_stride2 + j * d.source_stride1 - from.base;
      const uint32_t destination = d.destination + i * d.destination_stride2 + j * d.destination_stride1 - to.base;
      std::copy_n(from.bytes.begin() + source, d.length, to.bytes.begin() + destination);
    }
  }
}

std::string test_dma_random(Sim &sim, const Options &options) {
  start(sim, 3000000);
  ProgramRun run(sim, program_path(options, "top/dma_random"));
  const Program &program = run.program;

  enum : unsigned { kSource, kTarget, kTcdm, kL2, kDump };
  std::vector<DmaSpace> spaces = {
      {"DRAM source", program.symbol("dma_source"), kDmaRegionBytes, run.preload_random("dma_source")},
      {"DRAM target", program.symbol("dma_target"), kDmaRegionBytes, run.preload_random("dma_target")},
      {"shared memory", kDmaTcdmWindow, kDmaWindowBytes, std::vector<uint8_t>(kDmaWindowBytes)},
      {"L2", kDmaL2Window, kDmaWindowBytes, std::vector<uint8_t>(kDmaWindowBytes)},
      {"dump", program.symbol("dma_dump"), kDmaRegionBytes, std::vector<uint8_t>(kDmaRegionBytes)},
  };

  // Descriptors are pushed back to back in groups of at most eight that
  // neither read nor write what another of the group writes, since their
  // bursts may run in any order. A descriptor that breaks the rule waits
  // for the group before it.
  std::vector<DmaDescriptor> table;
  std::vector<uint32_t> waits;
  std::vector<std::vector<uint8_t>> read(spaces.size());
  std::vector<std::vector<uint8_t>> written(spaces.size());
  for (size_t s = 0; s < spaces.size(); ++s) {
    read[s].assign(spaces[s].size, 0);
    written[s].assign(spaces[s].size, 0);
  }
  unsigned group = 0;
  unsigned groups = 0;
  auto rows = [](const DmaDescriptor &d, bool source, const DmaSpace &space, auto visit) {
    for (uint32_t i = 0; i < d.count2; ++i) {
      for (uint32_t j = 0; j < d.count1; ++j) {
        const uint32_t row = source ? d.source + i * d.source_stride2 + j * d.source_stride1
                                    : d.destination + i * d.destination_stride2 + j * d.destination_stride1;
        for (uint32_t byte = 0; byte < d.length; ++byte) visit(row - space.base + byte);
      }
    }
  };
  auto add = [&](const DmaDescriptor &d, unsigned from, unsigned to) {
    bool clash = group == kDmaGroupLimit;
    rows(d, true, spaces[from], [&](uint32_t at) { clash = clash || written[from][at]; });
    rows(d, false, spaces[to], [&](uint32_t at) { clash = clash || written[to][at] || read[to][at]; });
    if (clash) {
      for (size_t s = 0; s < spaces.size(); ++s) {
        std::fill(read[s].begin(), read[s].end(), 0);
        std::fill(written[s].begin(), written[s].end(), 0);
      }
      group = 0;
    }
    groups += group == 0;
    ++group;
    rows(d, true, spaces[from], [&](uint32_t at) { read[from][at] = 1; });
    rows(d, false, spaces[to], [&](uint32_t at) { written[to][at] = 1; });
    apply_descriptor(d, spaces[from], spaces[to]);
    table.push_back(d);
    waits.push_back(clash);
  };

  // Both windows start from DRAM data, so that every byte read later is known
  add({spaces[kSource].base, kDmaTcdmWindow, kDmaWindowBytes, 0, 0, 1, 0, 0, 1}, kSource, kTcdm);
  add({spaces[kSource].base + kDmaWindowBytes, kDmaL2Window, kDmaWindowBytes, 0, 0, 1, 0, 0, 1}, kSource, kL2);

  // Most descriptors read or write DRAM, where their bursts are seen
  static const std::pair<unsigned, unsigned> kDramRoutes[] = {
      {kSource, kTcdm}, {kSource, kL2}, {kSource, kTarget}, {kTcdm, kTarget}, {kL2, kTarget}};
  static const std::pair<unsigned, unsigned> kLocalRoutes[] = {{kTcdm, kL2}, {kL2, kTcdm}};
  std::map<std::string, unsigned> routes;
  for (unsigned n = 0; n < kDmaRandomDescriptors; ++n) {
    Random &random = sim.env.random;
    const auto [from, to] = random.chance(0.85) ? kDramRoutes[random.range(0, std::size(kDramRoutes) - 1)]
                                                : kLocalRoutes[random.range(0, std::size(kLocalRoutes) - 1)];
    add(random_descriptor(random, spaces[from], spaces[to]), from, to);
    ++routes[format("%s to %s", spaces[from].name, spaces[to].name)];
  }

  // One row per burst length from DRAM to DRAM, each inside a 256-byte block
  // on both sides and with the same word offset in its first beat, so that
  // its read and its write take exactly that many beats
  std::vector<unsigned> lengths(AxiDram::kMaxBeats);
  for (unsigned beats = 1; beats <= AxiDram::kMaxBeats; ++beats) lengths[beats - 1] = beats;
  std::shuffle(lengths.begin(), lengths.end(), std::mt19937(sim.env.random.word()));
  for (unsigned beats : lengths) {
    Random &random = sim.env.random;
    const uint32_t first_word = random.range(0, 3);
    const uint32_t last_word = random.range(beats == 1 ? first_word : 0, 3);
    const uint32_t length = AxiDram::kBusBytes * (beats - 1) + 4 * (last_word + 1) - 4 * first_word;
    auto start = [&](const DmaSpace &space) {
      const uint32_t block = random.range(0, space.size / kDmaBlockBytes - 1) * kDmaBlockBytes;
      return space.base + block + AxiDram::kBusBytes * random.range(0, AxiDram::kMaxBeats - beats) + 4 * first_word;
    };
    add({start(spaces[kSource]), start(spaces[kTarget]), length, 0, 0, 1, 0, 0, 1}, kSource, kTarget);
  }

  // Both windows end up in DRAM, where every byte is compared
  add({kDmaTcdmWindow, spaces[kDump].base, kDmaWindowBytes, 0, 0, 1, 0, 0, 1}, kTcdm, kDump);
  add({kDmaL2Window, spaces[kDump].base + kDmaWindowBytes, kDmaWindowBytes, 0, 0, 1, 0, 0, 1}, kL2, kDump);

  if (table.size() > kDmaTableEntries) throw TestFailure("the descriptor table is longer than the program's");
  std::vector<uint32_t> words = {static_cast<uint32_t>(table.size())};
  for (size_t n = 0; n < table.size(); ++n) {
    const DmaDescriptor &d = table[n];
    const uint32_t entry[kDmaEntryWords] = {d.source,
                                            d.destination,
                                            d.length,
                                            static_cast<uint32_t>(d.source_stride1),
                                            static_cast<uint32_t>(d.destination_stride1),
                                            d.count1,
                                            static_cast<uint32_t>(d.source_stride2),
                                            static_cast<uint32_t>(d.destination_stride2),
                                            d.count2,
                                            waits[n]};
    words.insert(words.end(), std::begin(entry), std::end(entry));
  }
  run.preload(program.symbol("dma_table"), words.data(), words.size() * 4);

  run.boot(1);
  run.finish_passed(2500000);
  const uint64_t cycles = sim.env.cycle;

  const uint32_t statuses = program.symbol("dma_statuses");
  for (size_t n = 0; n < table.size(); ++n) {
    const uint32_t status = sim.dram.read32(statuses + 4 * static_cast<uint32_t>(n));
    if (status != kDescriptorDone) throw TestFailure(format("descriptor %zu completed with status %u", n, status));
  }

  auto expect_bytes = [&](const DmaSpace &space) {
    std::vector<uint8_t> seen(space.size);
    sim.dram.read(space.base, seen.data(), space.size);
    for (uint32_t i = 0; i < space.size; ++i) {
      if (seen[i] != space.bytes[i]) {
        throw TestFailure(format("%s byte at 0x%08x is 0x%02x, expected 0x%02x", space.name, space.base + i, seen[i],
                                 space.bytes[i]));
      }
    }
  };
  expect_bytes(spaces[kTarget]);
  expect_bytes(spaces[kDump]);
  run.compare("dma_statuses", "dma_statuses_end");
  run.compare("dma_target", "dma_dump_end");

  unsigned read_lengths = 0;
  unsigned write_lengths = 0;
  for (unsigned beats = 1; beats <= AxiDram::kMaxBeats; ++beats) {
    read_lengths += sim.dram.cover[format("ar_beats_%u", beats)] != 0;
    write_lengths += sim.dram.cover[format("aw_beats_%u", beats)] != 0;
  }
  std::string mix;
  for (const auto &[route, count] : routes) mix += format("%s%s %u", mix.empty() ? "" : ", ", route.c_str(), count);
  return format("cycles=%llu descriptors=%zu in %u groups (%s, and one DRAM row per burst length), %u bytes "
                "checked, burst lengths ar %u/16 aw %u/16, axi: %s compare=%s",
                static_cast<unsigned long long>(cycles), table.size(), groups, mix.c_str(), 2 * kDmaRegionBytes,
                read_lengths, write_lengths, sim.dram.settings.describe().c_str(), run.mode().c_str());
}

// AXI reads and writes in flight

// Interface specification, Top-level ports: at most 16 reads and 16 writes
// outstanding
constexpr unsigned kAxiLimit = 16;

// Core 0 of every cluster runs, and the clusters meet at a host barrier.
// Before it, cluster 0 loads 4 KiB from DRAM and cluster 1 loads 8 KiB. After
// it, cluster 0 writes its 4 KiB back four times while cluster 1 loads 8 KiB
// more and then writes all 16 KiB back. The data take 900 to 1100 cycles,
// longer than the W beats of 16 bursts, so the writes reach 16 before the
// first reads after the barrier return. Both clusters read before the
// barrier and both write at the end, which can ask for more than 16 of one
// kind at once.
std::string test_axi_outstanding(Sim &sim, const Options &options) {
  start(sim, 400000);
  MeshRun mesh(sim, program_path(options, "top/axi_outstanding"));
  struct Region {
    const char *name;
    uint32_t base;
    std::vector<uint8_t> bytes;
  };
  std::vector<Region> regions;
  for (const char *name : {"axi_first_source", "axi_first_target", "axi_second_source", "axi_second_target"}) {
    const uint32_t base = mesh.run.program.symbol(name);
    regions.push_back({name, base, mesh.run.preload_random(name)});
    sim.dram.add_delay_range(base, static_cast<uint32_t>(regions.back().bytes.size()), 900, 1100);
  }
  // Slow W and AW handshakes would stretch 16 bursts of write data past the latency
  sim.dram.settings.aw_stall = std::min(sim.dram.settings.aw_stall, 0.3);
  sim.dram.settings.w_stall = std::min(sim.dram.settings.w_stall, 0.3);

  unsigned reads_max = 0;
  unsigned writes_max = 0;
  uint64_t both_full = 0;
  sim.on_edge = [&](const Vfm_dut &) {
    const unsigned reads = sim.dram.reads_outstanding();
    const unsigned writes = sim.dram.writes_outstanding();
    reads_max = std::max(reads_max, reads);
    writes_max = std::max(writes_max, writes);
    if (reads == kAxiLimit && writes == kAxiLimit) ++both_full;
  };
  uint32_t fetch_mask = 0;
  for (unsigned c = 0; c < kBuild.clusters; ++c) fetch_mask |= 1u << (c * kBuild.cores);
  mesh.boot(fetch_mask);
  mesh.finish_passed(300000);
  sim.on_edge = nullptr;
  const uint64_t cycles = sim.env.cycle;

  // Byte by byte against the sources
  auto expect_copy = [&](const Region &source, const Region &target) {
    std::vector<uint8_t> seen(target.bytes.size());
    sim.dram.read(target.base, seen.data(), seen.size());
    size_t wrong = 0;
    size_t at = 0;
    for (size_t i = 0; i < seen.size(); ++i) {
      if (seen[i] != source.bytes[i % source.bytes.size()] && wrong++ == 0) at = i;
    }
    if (wrong) {
      throw TestFailure(format("%zu bytes of %s differ from %s, first at 0x%08x (0x%02x, expected 0x%02x)", wrong,
                               target.name, source.name, target.base + static_cast<uint32_t>(at), seen[at],
                               source.bytes[at % source.bytes.size()]));
    }
  };
  expect_copy(regions[0], regions[1]);
  expect_copy(regions[2], regions[3]);
  mesh.compare("axi_first_target", "axi_second_target_end");

  const std::string figures =
      format("most reads in flight %u, most writes %u, %llu cycles with %u of each", reads_max, writes_max,
             static_cast<unsigned long long>(both_full), kAxiLimit);
  if (reads_max != kAxiLimit || writes_max != kAxiLimit ||
      sim.dram.cover["reads_outstanding_max"] != kAxiLimit || sim.dram.cover["writes_outstanding_max"] != kAxiLimit) {
    throw TestFailure(format("%s, expected %u of each", figures.c_str(), kAxiLimit));
  }
  if (both_full == 0) throw TestFailure(format("%s, expected both at once", figures.c_str()));
  return format("cycles=%llu %s, %zu bytes checked, data latency 900-1100, axi: %s compare=%s",
                static_cast<unsigned long long>(cycles), figures.c_str(), regions[1].bytes.size() + regions[3].bytes.size(),
                sim.dram.settings.describe().c_str(), mesh.mode().c_str());
}

const RegisterTests registered({
    {"mesh_traffic", false, test_mesh_traffic},
    {"dma_queue", false, test_dma_queue},
    {"mesh_fetch", false, test_mesh_fetch},
    {"mesh_read_stall", false, test_mesh_read_stall},
    {"mesh_vector", false, test_mesh_vector},
    {"mesh_bank", false, test_mesh_bank},
    {"reset_refill", false, test_reset_refill},
    {"reset_ndmreset_traffic", false, test_reset_ndmreset_traffic},
    {"reset_block_traffic", false, test_reset_block_traffic},
    {"reset_qchannel_traffic", false, test_reset_qchannel_traffic},
    {"reset_epoch", false, test_reset_epoch},
    {"reset_epoch_load", false, test_reset_epoch_load},
    {"mesh_order", false, test_mesh_order},
    {"mesh_drain", false, test_mesh_drain},
    {"mesh_drain_loads", false, test_mesh_drain_loads},
    {"mesh_dma", false, test_mesh_dma},
    {"reset_ndmreset_dma", false, test_reset_ndmreset_dma},
    {"dma_random", false, test_dma_random},
    {"axi_outstanding", false, test_axi_outstanding},
});

}  // namespace

}  // namespace fmh
