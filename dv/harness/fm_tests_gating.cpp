// Top-level power measurements: gated flop bits at a barrier, release to first issue, the test enable
#include <algorithm>
#include <fstream>
#include <map>
#include <set>
#include <sstream>

#include "fm_test_util.h"

namespace fmh {

namespace {

constexpr const char *kGatingTable = "syn/fm_gating_bits.tsv";
constexpr const char *kAlwaysOn = "i_clk";
constexpr double kGatedTarget = 0.95;
constexpr uint64_t kReleaseTarget = 8;
constexpr uint64_t kSleepLimit = 20000;
constexpr uint64_t kQuietCycles = 64;
constexpr uint64_t kWindowCycles = 2000;
constexpr uint64_t kTestEnableSettle = 2;
constexpr unsigned kOutside = ~0u;

// What the monitors of fm_dv_power_bind.sv report, stamped with the harness cycle
struct PowerRecord {
  const uint64_t *cycle = nullptr;
  // Events are kept only while a measurement runs, so other tests pay nothing
  bool armed = false;

  struct Gate {
    unsigned cluster;
    std::string domain;
    uint64_t ticks = 0;
  };
  std::vector<Gate> gates;

  struct Event {
    uint64_t cycle;
    unsigned cluster;
    uint32_t bits;
  };
  std::vector<Event> releases;
  std::vector<Event> wakes;
  std::vector<std::pair<uint64_t, unsigned>> issues;

  uint64_t now() const { return cycle ? *cycle : 0; }

  void clear_events() {
    releases.clear();
    wakes.clear();
    issues.clear();
  }
};

PowerRecord &power_record() {
  static PowerRecord record;
  return record;
}

// A monitor path reads like TOP.fm_top.g_cluster[1].u_cluster.u_tcdm.g_bank[3].u_bank.u_clock_gate.u_dv_gate.
// Gates outside the clusters are kept under kOutside with their whole path,
// and only the test enable check looks at them.
bool cluster_domain(std::string path, unsigned &cluster, std::string &domain) {
  for (const auto &[from, to] : {std::pair<std::string, std::string>{"__BRA__", "["}, {"__KET__", "]"}}) {
    for (size_t at = path.find(from); at != std::string::npos; at = path.find(from, at)) path.replace(at, from.size(), to);
  }
  const std::string cluster_mark = ".g_cluster[";
  const std::string instance_mark = "].u_cluster.";
  const std::string suffix = ".u_dv_gate";
  const size_t cluster_at = path.find(cluster_mark);
  const size_t instance_at = path.find(instance_mark);
  if (cluster_at == std::string::npos || instance_at == std::string::npos) return false;
  cluster = static_cast<unsigned>(std::stoul(path.substr(cluster_at + cluster_mark.size())));
  domain = path.substr(instance_at + instance_mark.size());
  if (domain.size() > suffix.size() && domain.compare(domain.size() - suffix.size(), suffix.size(), suffix) == 0) {
    domain.resize(domain.size() - suffix.size());
  }
  return true;
}

// Flop bits of one cluster per clock domain, as syn/gating_bits.py counted them
struct DomainTable {
  std::map<std::string, uint64_t> bits;
  uint64_t unassigned = 0;
  bool unassigned_row = false;
  uint64_t total = 0;
};

DomainTable read_table(const std::string &build) {
  std::ifstream file(kGatingTable);
  if (!file) throw TestFailure(format("cannot open %s", kGatingTable));
  DomainTable table;
  std::string line;
  bool header = false;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string row_build, domain, parent;
    uint64_t bits = 0;
    if (!(fields >> row_build >> domain >> parent)) throw TestFailure(format("%s: unparsed line '%s'", kGatingTable, line.c_str()));
    if (!header) {
      if (row_build != "build") throw TestFailure(format("%s: no header line", kGatingTable));
      header = true;
      continue;
    }
    if (!(fields >> bits)) throw TestFailure(format("%s: unparsed line '%s'", kGatingTable, line.c_str()));
    if (row_build != build) continue;
    if (domain == "unassigned") {
      table.unassigned = bits;
      table.unassigned_row = true;
    } else {
      table.bits[domain] = bits;
    }
    table.total += bits;
  }
  if (table.bits.empty()) throw TestFailure(format("%s has no rows for the %s build", kGatingTable, build.c_str()));
  if (!table.unassigned_row) throw TestFailure(format("%s has no unassigned row for the %s build", kGatingTable, build.c_str()));
  if (table.unassigned != 0) {
    throw TestFailure(format("%llu flop bits of the %s cluster are on no gate and not always on",
                             static_cast<unsigned long long>(table.unassigned), build.c_str()));
  }
  if (!table.bits.count(kAlwaysOn)) throw TestFailure(format("%s has no always-on row", kGatingTable));
  return table;
}

// Every gate of the cluster has a row, and every row but the always-on one is a gate
void match_table(const DomainTable &table, unsigned cluster) {
  std::set<std::string> design;
  for (const PowerRecord::Gate &gate : power_record().gates) {
    if (gate.cluster == cluster) design.insert(gate.domain);
  }
  std::vector<std::string> missing, stale;
  for (const std::string &domain : design) {
    if (!table.bits.count(domain)) missing.push_back(domain);
  }
  for (const auto &[domain, bits] : table.bits) {
    if (domain != kAlwaysOn && !design.count(domain)) stale.push_back(domain);
  }
  if (!missing.empty() || !stale.empty()) {
    throw TestFailure(format("%s does not match the design: %zu gates without a row (first %s), %zu rows without a gate "
                             "(first %s); rerun make gating-bits",
                             kGatingTable, missing.size(), missing.empty() ? "-" : missing[0].c_str(), stale.size(),
                             stale.empty() ? "-" : stale[0].c_str()));
  }
}

struct BarrierRun {
  Program *program = nullptr;
  std::vector<size_t> gate_index;
  std::vector<uint64_t> gate_bits;
  // Positions in gate_index of the core gates
  std::vector<size_t> core_gates;
  DomainTable table;
};

std::vector<uint64_t> tick_snapshot(const BarrierRun &state) {
  std::vector<uint64_t> ticks;
  for (size_t index : state.gate_index) ticks.push_back(power_record().gates[index].ticks);
  return ticks;
}

// Boots cluster 0 into the barrier program and waits until every core sleeps
void start_barrier(Sim &sim, ProgramRun &run, BarrierRun &state) {
  const uint32_t ready = run.program.symbol("gating_ready");
  run.boot(cluster_harts(0));
  sim.wait(
      [&] {
        for (unsigned core = 0; core < kBuild.cores; ++core) {
          if (sim.dram.read32(ready + 4 * core) != 1) return false;
        }
        return true;
      },
      400000, "every core of cluster 0 to mark itself ready");

  state.table = read_table(kBuild.name);
  match_table(state.table, 0);
  const std::vector<PowerRecord::Gate> &gates = power_record().gates;
  for (size_t index = 0; index < gates.size(); ++index) {
    if (gates[index].cluster != 0) continue;
    if (gates[index].domain.find("u_core_gate") != std::string::npos) {
      state.core_gates.push_back(state.gate_index.size());
    }
    state.gate_index.push_back(index);
    state.gate_bits.push_back(state.table.bits.at(gates[index].domain));
  }
  if (state.core_gates.size() != kBuild.cores) {
    throw TestFailure(format("found %zu core gates in cluster 0, expected %u", state.core_gates.size(), kBuild.cores));
  }

  // A core can still be fetching the code of its wait from DRAM after it
  // marks itself ready, so we wait until every core gate has been shut for
  // a stretch rather than for a fixed time
  std::vector<uint64_t> last;
  uint64_t quiet = 0;
  sim.wait(
      [&] {
        const std::vector<uint64_t> now = tick_snapshot(state);
        bool shut = !last.empty();
        for (size_t k : state.core_gates) shut = shut && now[k] == last[k];
        last = now;
        quiet = shut ? quiet + 1 : 0;
        return quiet >= kQuietCycles;
      },
      kSleepLimit, "every core gate of cluster 0 to stay shut after the cores marked themselves ready");
}

// Gated flop bits in each cycle, from the gates whose clock did not rise
struct GatedFigure {
  double mean = 0.0;
  double lowest = 1.0;
  uint64_t total_bits = 0;
};

GatedFigure measure_gated(Sim &sim, const BarrierRun &state, uint64_t cycles) {
  GatedFigure figure;
  figure.total_bits = state.table.total;
  std::vector<uint64_t> before = tick_snapshot(state);
  double sum = 0.0;
  for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
    sim.step();
    const std::vector<uint64_t> after = tick_snapshot(state);
    uint64_t gated = 0;
    for (size_t k = 0; k < after.size(); ++k) {
      if (after[k] == before[k]) gated += state.gate_bits[k];
    }
    const double fraction = static_cast<double>(gated) / static_cast<double>(figure.total_bits);
    sum += fraction;
    figure.lowest = std::min(figure.lowest, fraction);
    before = after;
  }
  figure.mean = sum / static_cast<double>(cycles);
  return figure;
}

// The core gates of cluster 0 must stay shut over a stretch, or the cores are not asleep
void check_cores_asleep(Sim &sim, const BarrierRun &state) {
  const std::vector<uint64_t> before = tick_snapshot(state);
  sim.run(kQuietCycles);
  const std::vector<uint64_t> after = tick_snapshot(state);
  for (size_t k : state.core_gates) {
    if (after[k] != before[k]) {
      throw TestFailure(format("%s ran %llu of %llu cycles with every core waiting",
                               power_record().gates[state.gate_index[k]].domain.c_str(),
                               static_cast<unsigned long long>(after[k] - before[k]),
                               static_cast<unsigned long long>(kQuietCycles)));
    }
  }
}

// Rings the doorbell that lets the last core arrive, and returns the cycles
// from the release to the first issue after the wait, worst core first
uint64_t release_to_issue(Sim &sim, std::string &detail) {
  PowerRecord &record = power_record();
  record.clear_events();
  record.armed = true;
  sim.apb_write(apb_doorbell(0), 1);
  sim.wait([&] { return !record.releases.empty(); }, 20000, "the barrier release after the doorbell");
  const uint64_t released = record.releases.front().cycle;
  if (record.releases.front().cluster != 0 || record.releases.front().bits != 1) {
    throw TestFailure(format("release of barriers 0x%x in cluster %u, expected barrier 0 of cluster 0",
                             record.releases.front().bits, record.releases.front().cluster));
  }

  // Each core's first wake at or after the release, then its first issue after that
  std::vector<uint64_t> issued(kBuild.cores, 0);
  sim.wait(
      [&] {
        for (unsigned core = 0; core < kBuild.cores; ++core) {
          if (issued[core]) continue;
          uint64_t woke = 0;
          for (const PowerRecord::Event &wake : record.wakes) {
            if (wake.cluster == 0 && wake.cycle >= released && (wake.bits >> core & 1)) {
              woke = wake.cycle;
              break;
            }
          }
          if (!woke) continue;
          for (const auto &[cycle, hart] : record.issues) {
            if (hart == core && cycle > woke) {
              issued[core] = cycle;
              break;
            }
          }
        }
        return std::all_of(issued.begin(), issued.end(), [](uint64_t cycle) { return cycle != 0; });
      },
      2000, "the first issue after the wait on every core");

  record.armed = false;
  uint64_t worst = 0;
  for (unsigned core = 0; core < kBuild.cores; ++core) {
    const uint64_t cycles = issued[core] - released;
    worst = std::max(worst, cycles);
    detail += format("%score%u=%llu", core ? " " : "", core, static_cast<unsigned long long>(cycles));
  }
  return worst;
}

// The gating program with every core of cluster 0 asleep at its barrier
ProgramRun asleep_at_barrier(Sim &sim, const Options &options, BarrierRun &state) {
  power_record().cycle = &sim.env.cycle;
  start(sim, 1500000);
  ProgramRun run(sim, program_path(options, "top/gating"), false);
  start_barrier(sim, run, state);
  check_cores_asleep(sim, state);
  return run;
}

std::string test_gating_barrier(Sim &sim, const Options &options) {
  BarrierRun state;
  ProgramRun run = asleep_at_barrier(sim, options, state);

  const GatedFigure figure = measure_gated(sim, state, kWindowCycles);
  std::string detail;
  release_to_issue(sim, detail);
  run.finish_passed(400000);

  const std::string result = format("gated=%.2f%% lowest=%.2f%% of %llu flop bits over %llu cycles", 100.0 * figure.mean,
                                    100.0 * figure.lowest, static_cast<unsigned long long>(figure.total_bits),
                                    static_cast<unsigned long long>(kWindowCycles));
  if (figure.mean < kGatedTarget) {
    throw TestFailure(format("%s, target %.0f%%", result.c_str(), 100.0 * kGatedTarget));
  }
  return result;
}

std::string test_barrier_release(Sim &sim, const Options &options) {
  BarrierRun state;
  ProgramRun run = asleep_at_barrier(sim, options, state);

  std::string detail;
  const uint64_t worst = release_to_issue(sim, detail);
  run.finish_passed(400000);
  const std::string result = format("release to first issue %llu cycles (%s)", static_cast<unsigned long long>(worst),
                                    detail.c_str());
  if (worst > kReleaseTarget) {
    throw TestFailure(format("%s, target %llu", result.c_str(), static_cast<unsigned long long>(kReleaseTarget)));
  }
  return result;
}

std::vector<uint64_t> every_gate_ticks() {
  std::vector<uint64_t> ticks;
  for (const PowerRecord::Gate &gate : power_record().gates) ticks.push_back(gate.ticks);
  return ticks;
}

std::string gate_name(size_t index) {
  const PowerRecord::Gate &gate = power_record().gates[index];
  if (gate.cluster == kOutside) return gate.domain;
  return format("cluster %u %s", gate.cluster, gate.domain.c_str());
}

// With cluster 0 asleep at its barrier and the DMA idle, i_test_en must
// open every gate of the block, and the gates that were shut before must
// shut again once it falls. The router buffers load link flits while
// i_test_en is high, so the mesh must stay idle over that stretch, which the
// sleeping cluster and the unbooted ones ensure.
std::string test_gating_test_enable(Sim &sim, const Options &options) {
  BarrierRun state;
  ProgramRun run = asleep_at_barrier(sim, options, state);
  const size_t gate_count = power_record().gates.size();
  size_t outside = 0;
  for (const PowerRecord::Gate &gate : power_record().gates) outside += gate.cluster == kOutside;

  // Gates shut in function
  std::vector<uint64_t> before = every_gate_ticks();
  sim.run(kQuietCycles);
  std::vector<uint64_t> after = every_gate_ticks();
  std::vector<size_t> shut;
  for (size_t k = 0; k < gate_count; ++k) {
    if (after[k] == before[k]) shut.push_back(k);
  }
  for (size_t k : state.core_gates) {
    if (std::find(shut.begin(), shut.end(), state.gate_index[k]) == shut.end()) {
      throw TestFailure(format("%s ran before i_test_en rose", gate_name(state.gate_index[k]).c_str()));
    }
  }

  // Every gate open
  sim.test_en = true;
  sim.run(kTestEnableSettle);
  before = every_gate_ticks();
  sim.run(kQuietCycles);
  after = every_gate_ticks();
  size_t closed = 0;
  size_t first_closed = 0;
  for (size_t k = 0; k < gate_count; ++k) {
    if (after[k] - before[k] != kQuietCycles && closed++ == 0) first_closed = k;
  }
  if (closed) {
    throw TestFailure(format("%zu of %zu gates missed clock edges with i_test_en high, first %s with %llu of %llu", closed,
                             gate_count, gate_name(first_closed).c_str(),
                             static_cast<unsigned long long>(after[first_closed] - before[first_closed]),
                             static_cast<unsigned long long>(kQuietCycles)));
  }

  // The same gates shut again
  sim.test_en = false;
  sim.run(kTestEnableSettle);
  before = every_gate_ticks();
  sim.run(kQuietCycles);
  after = every_gate_ticks();
  for (size_t k : shut) {
    if (after[k] != before[k]) {
      throw TestFailure(format("%s ran %llu of %llu cycles after i_test_en fell, and was shut before it rose",
                               gate_name(k).c_str(), static_cast<unsigned long long>(after[k] - before[k]),
                               static_cast<unsigned long long>(kQuietCycles)));
    }
  }

  std::string detail;
  release_to_issue(sim, detail);
  run.finish_passed(400000);
  return format("%zu gates open with i_test_en high (%zu outside the clusters), %zu shut before and after, cycles=%llu",
                gate_count, outside, shut.size(), static_cast<unsigned long long>(sim.env.cycle));
}

const RegisterTests registered({
    {"gating_barrier", false, test_gating_barrier},
    {"barrier_release", false, test_barrier_release},
    {"gating_test_enable", false, test_gating_test_enable},
});

}  // namespace

}  // namespace fmh

extern "C" {

int fm_dv_gate_register(const char *path) {
  unsigned cluster = 0;
  std::string domain;
  if (!fmh::cluster_domain(path, cluster, domain)) {
    cluster = fmh::kOutside;
    domain = path;
  }
  fmh::power_record().gates.push_back({cluster, domain, 0});
  return static_cast<int>(fmh::power_record().gates.size() - 1);
}

void fm_dv_gate_tick(int handle) { ++fmh::power_record().gates[static_cast<size_t>(handle)].ticks; }

void fm_dv_release(unsigned cluster, unsigned barriers) {
  fmh::PowerRecord &record = fmh::power_record();
  if (!record.armed) return;
  record.releases.push_back({record.now(), cluster, barriers});
}

void fm_dv_wake(unsigned cluster, unsigned cores) {
  fmh::PowerRecord &record = fmh::power_record();
  if (!record.armed) return;
  record.wakes.push_back({record.now(), cluster, cores});
}

void fm_dv_issue(unsigned hart) {
  fmh::PowerRecord &record = fmh::power_record();
  if (!record.armed || record.releases.empty() || hart >= fmh::kBuild.cores) return;
  record.issues.emplace_back(record.now(), hart);
}
}
