// Top-level DMA rate at the AXI port
#include "fm_test_util.h"

#include <algorithm>

namespace fmh {

namespace {

// The AXI data width, 16 bytes per cycle, is the full rate of the port
constexpr double kPortRate = 16.0;
constexpr unsigned kSlowLatency = 200;
constexpr unsigned kFastLatency = 1;
constexpr uint32_t kRateBytes = FM_SMALL ? 12 * 1024 : 32 * 1024;

// One direction of one pass, from the first address handshake to the last
// R beat or B response of the bursts that touch [base, base + bytes)
struct PortWindow {
  uint64_t first = 0;
  uint64_t last = 0;
  uint64_t last_address = 0;
  uint64_t bytes = 0;
  unsigned bursts = 0;

  double rate() const { return last > first ? static_cast<double>(bytes) / static_cast<double>(last - first) : 0.0; }

  // Every burst waits once for the latency, so a port at full rate needs
  // the window less latency - 1 cycles to move the data. This is the figure
  // held against the target.
  double streaming_rate(unsigned latency) const {
    const uint64_t span = last - first;
    return span + 1 > latency ? static_cast<double>(bytes) / static_cast<double>(span + 1 - latency) : 0.0;
  }

  double address_interval() const {
    return bursts > 1 ? static_cast<double>(last_address - first) / static_cast<double>(bursts - 1) : 0.0;
  }
};

template <typename Record>
PortWindow port_window(const std::vector<Record> &log, uint32_t base, uint32_t bytes, uint64_t since,
                       const char *what) {
  PortWindow window;
  for (const Record &record : log) {
    if (record.cycle < since || record.address < base || record.address >= base + bytes) continue;
    if (!record.done) throw TestFailure(format("a %s burst at 0x%08x is still outstanding", what, record.address));
    if (!window.bursts || record.cycle < window.first) window.first = record.cycle;
    window.last = std::max(window.last, record.done);
    window.last_address = std::max(window.last_address, record.cycle);
    window.bytes += record.beats * AxiDram::kBusBytes;
    ++window.bursts;
  }
  if (window.bytes != bytes) {
    throw TestFailure(format("the %s bursts of the copy moved %llu bytes, expected %u", what,
                             static_cast<unsigned long long>(window.bytes), bytes));
  }
  return window;
}

std::string describe(const char *what, const PortWindow &window, unsigned latency) {
  return format("%s %.2f B/cycle (%.2f over the window less one latency, %u bursts, one every %.1f cycles)", what,
                window.rate(), window.streaming_rate(latency), window.bursts, window.address_interval());
}

void set_latency(Sim &sim, unsigned latency) {
  sim.dram.settings = AxiSettings{};
  sim.dram.settings.latency_min = latency;
  sim.dram.settings.latency_max = latency;
  sim.dram.settings.in_order = true;
}

// Core 0 copies kRateBytes from DRAM to its shared memory and back with one
// descriptor each way, first with every burst answered 200 cycles after its
// address and then after 1 cycle. Only the first pass is held to the target.
std::string test_dma_port_rate(Sim &sim, const Options &options) {
  set_latency(sim, kSlowLatency);
  sim.budget = 200000;
  sim.reset();
  ProgramRun run(sim, program_path(options, "top/dma_port_rate"));
  const uint32_t source = run.program.symbol("rate_source");
  const uint32_t first = run.program.symbol("rate_first");
  const uint32_t second = run.program.symbol("rate_second");
  const uint32_t mark = run.program.symbol("rate_mark");
  const std::vector<uint8_t> data = random_bytes(sim.env.random, kRateBytes);
  run.preload(source, data.data(), data.size());
  run.preload(run.program.symbol("rate_bytes"), &kRateBytes, sizeof(kRateBytes));

  unsigned reads_peak = 0;
  unsigned writes_peak = 0;
  sim.on_edge = [&](const Vfm_dut &) {
    reads_peak = std::max(reads_peak, sim.dram.reads_outstanding());
    writes_peak = std::max(writes_peak, sim.dram.writes_outstanding());
  };
  run.boot(1);
  sim.wait([&] { return sim.dram.read32(mark) == 1; }, 100000, "the end of the first pass");
  const PortWindow slow_read = port_window(sim.dram.reads_since_reset(), source, kRateBytes, 0, "read");
  const PortWindow slow_write = port_window(sim.dram.writes_since_reset(), first, kRateBytes, 0, "write");
  const unsigned slow_reads_peak = reads_peak;
  const unsigned slow_writes_peak = writes_peak;

  set_latency(sim, kFastLatency);
  const uint64_t second_pass = sim.env.cycle;
  sim.apb_write(apb_doorbell(0), 1);
  run.finish_passed(100000);
  sim.on_edge = nullptr;
  const PortWindow fast_read = port_window(sim.dram.reads_since_reset(), source, kRateBytes, second_pass, "read");
  const PortWindow fast_write = port_window(sim.dram.writes_since_reset(), second, kRateBytes, second_pass, "write");

  // Both copies byte by byte, and against the reference
  for (const uint32_t target : {first, second}) {
    std::vector<uint8_t> seen(kRateBytes);
    sim.dram.read(target, seen.data(), seen.size());
    const auto mismatch = std::mismatch(seen.begin(), seen.end(), data.begin());
    if (mismatch.first != seen.end()) {
      const size_t at = static_cast<size_t>(mismatch.first - seen.begin());
      throw TestFailure(format("the copy at 0x%08x differs from its source at 0x%08x (0x%02x, expected 0x%02x)", target,
                               target + static_cast<uint32_t>(at), seen[at], data[at]));
    }
  }
  run.compare("rate_first", "rate_second_end");

  const std::string figures =
      format("%u bytes, latency %u: %s, %s, most in flight %u reads %u writes; latency %u: %s, %s", kRateBytes,
             kSlowLatency, describe("read", slow_read, kSlowLatency).c_str(),
             describe("write", slow_write, kSlowLatency).c_str(), slow_reads_peak, slow_writes_peak, kFastLatency,
             describe("read", fast_read, kFastLatency).c_str(), describe("write", fast_write, kFastLatency).c_str());
  if (slow_read.streaming_rate(kSlowLatency) < kPortRate || slow_write.streaming_rate(kSlowLatency) < kPortRate) {
    throw TestFailure(format("below %.0f B/cycle at a latency of %u cycles: %s", kPortRate, kSlowLatency,
                             figures.c_str()));
  }
  return format("%s compare=%s", figures.c_str(), run.mode().c_str());
}

const RegisterTests registered({
    {"dma_port_rate", false, test_dma_port_rate},
});

}  // namespace

}  // namespace fmh
