// Behavioural stand-in for fm_top, with the reference model as its harts
#include "fm_standin.h"

#include <algorithm>
#include <array>
#include <deque>
#include <map>
#include <set>
#include <vector>

#include "fm_axi_dram.h"
#include "fm_harness.h"
#include "fm_model.h"
#include "fm_reference.h"
#include "svdpi.h"

namespace fmh {

StandinHooks &standin_hooks() {
  static StandinHooks hooks;
  return hooks;
}

namespace {

constexpr uint32_t kScratchBase = 0xF0000000u;
constexpr uint32_t kScratchBytes = 64 * 1024;
constexpr unsigned kIds = 16;
constexpr unsigned kMaxOutstanding = 16;
constexpr unsigned kBootLineBytes = 32;
constexpr uint32_t kPageBytes = 4096;
constexpr uint32_t kOpcodeAmo = 0x2F;
constexpr uint32_t kApbFetchEn = 0x014;
constexpr uint32_t kApbPowerReq = 0x018;
constexpr uint32_t kApbQState = 0x080;
constexpr unsigned kStopCycles = 4;
constexpr unsigned kExerciseLimit = 4;
constexpr uint64_t kFaultCommit = 500;

struct Beat {
  std::array<uint32_t, 4> data{};
  uint32_t strobe = 0;
};

enum class Purpose { kStore, kBoot, kExercise, kProbe };

struct Transfer {
  Purpose purpose = Purpose::kStore;
  uint32_t address = 0;
  unsigned beats = 1;
  unsigned size = 4;
  std::vector<Beat> data;
  bool fence = false;
  uint32_t expected_resp = 0;
  unsigned cluster = 0;
  unsigned hart = 0;
  unsigned id = 0;
  unsigned beat = 0;
  std::vector<Beat> received;

  unsigned bytes() const { return 1u << size; }
  uint64_t end() const { return static_cast<uint64_t>(address & ~(bytes() - 1)) + beats * bytes(); }
  bool overlaps(const Transfer &other) const { return address < other.end() && end() > other.address; }
};

enum class Power { kRun, kDrain, kStopping, kStopped, kDenied };

struct Inputs {
  bool rst_n;
  bool psel;
  bool penable;
  bool pwrite;
  uint32_t paddr;
  uint32_t pwdata;
  uint32_t pstrb;
  bool awready;
  bool wready;
  uint32_t bid;
  uint32_t bresp;
  bool bvalid;
  bool arready;
  uint32_t rid;
  std::array<uint32_t, 4> rdata;
  uint32_t rresp;
  bool rlast;
  bool rvalid;
  uint32_t qreq_n;
};

class Standin {
 public:
  ~Standin() {
    if (model_) fm_model_destroy(model_);
  }

  void init(bool small) { small_ = small; }
  void edge(const Inputs &in);

  // Outputs for the next cycle
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
  bool aw_valid = false;
  bool w_valid = false;
  bool ar_valid = false;
  Transfer aw;
  Beat w;
  bool w_last = false;
  Transfer ar;
  uint32_t qaccept_n = 0xF;
  uint32_t qdeny = 0;
  uint32_t qactive = 0;
  uint32_t irq = 0;

 private:
  // True once, at the first chance to plant this fault after the given commit
  bool plant(Fault fault, uint64_t after = 0) {
    if (planted_ || standin_hooks().fault != fault || commits_ < after) return false;
    planted_ = true;
    return true;
  }

  void error(const std::string &message) {
    if (standin_hooks().env) standin_hooks().env->error("stand-in: " + message);
  }
  Random &random() { return standin_hooks().env->random; }
  unsigned clusters() const { return small_ ? 2 : 4; }
  unsigned cores() const { return small_ ? 2 : 4; }

  void reset();
  void apb(const Inputs &in);
  uint32_t apb_read(uint32_t offset, bool &error);
  bool apb_write(uint32_t offset, uint32_t value);
  void boot(unsigned cluster);
  void handshakes(const Inputs &in);
  void finish_write(const Inputs &in);
  void finish_read_beat(const Inputs &in);
  void power(const Inputs &in);
  bool cluster_awake(unsigned cluster) const;
  void step_harts();
  void emit(unsigned hart, fm_commit_t &commit);
  void queue_store(unsigned hart, const fm_store_t &store);
  void flush();
  void exercise();
  bool can_issue(const Transfer &transfer, bool write) const;
  void issue();

  bool small_ = false;
  fm_model_t *model_ = nullptr;
  bool in_reset_ = true;
  bool apb_done_ = false;

  std::vector<bool> asleep_;
  std::vector<bool> booting_;
  std::vector<Power> power_;
  std::vector<unsigned> stop_count_;
  std::vector<bool> wake_cause_;
  std::set<uint32_t> touched_pages_;
  bool finished_ = false;
  uint64_t commits_ = 0;
  bool planted_ = false;

  std::deque<Transfer> write_queue_;
  std::deque<Transfer> read_queue_;
  std::map<unsigned, Transfer> writes_;
  std::map<unsigned, Transfer> reads_;
  std::deque<unsigned> w_order_;
  std::vector<uint8_t> shadow_;
};

void Standin::reset() {
  if (model_) fm_model_destroy(model_);
  fm_model_config_t config;
  fm_model_default_config(small_ ? FM_BUILD_SMALL : FM_BUILD_LARGE, &config);
  config.dma_immediate = 1;
  model_ = fm_model_create(&config);
  const unsigned harts = fm_model_hart_count(model_);
  asleep_.assign(harts, true);
  booting_.assign(clusters(), false);
  power_.assign(clusters(), Power::kRun);
  stop_count_.assign(clusters(), 0);
  wake_cause_.assign(clusters(), false);
  touched_pages_.clear();
  finished_ = false;
  write_queue_.clear();
  read_queue_.clear();
  writes_.clear();
  reads_.clear();
  w_order_.clear();
  apb_done_ = false;

  shadow_.assign(kScratchBytes, 0);
  if (standin_hooks().dram) standin_hooks().dram->read(kScratchBase, shadow_.data(), kScratchBytes);

  pready = pslverr = false;
  prdata = 0;
  aw_valid = w_valid = ar_valid = false;
  qaccept_n = (1u << clusters()) - 1;
  qdeny = qactive = irq = 0;
}

// Host registers

uint32_t Standin::apb_read(uint32_t offset, bool &failed) {
  if (offset == kApbQState) {
    static const uint32_t codes[] = {0, 1, 1, 2, 3};
    uint32_t value = 0;
    for (unsigned c = 0; c < clusters(); ++c) value |= codes[static_cast<unsigned>(power_[c])] << (2 * c);
    failed = false;
    return value;
  }
  uint32_t value = 0;
  failed = fm_model_apb_read(model_, offset, &value) != 0;
  return value;
}

bool Standin::apb_write(uint32_t offset, uint32_t value) {
  uint32_t before = 0;
  fm_model_apb_read(model_, kApbFetchEn, &before);
  const bool failed = fm_model_apb_write(model_, offset, value) != 0;
  if (failed) return false;
  if (offset == kApbFetchEn) {
    uint32_t after = 0;
    fm_model_apb_read(model_, kApbFetchEn, &after);
    const uint32_t started = after & ~before;
    for (unsigned c = 0; c < clusters(); ++c) {
      const uint32_t cluster_harts = ((1u << cores()) - 1) << (c * cores());
      if (started & cluster_harts) boot(c);
    }
  }
  if (offset >= 0x020 && offset < 0x020 + 4 * clusters() && value) wake_cause_[(offset - 0x020) / 4] = true;
  return true;
}

void Standin::apb(const Inputs &in) {
  if (apb_done_) {
    pready = false;
    apb_done_ = false;
    return;
  }
  if (in.psel && in.penable && pready) {
    pready = false;
    return;
  }
  if (!in.psel || in.penable) return;

  const uint32_t offset = in.paddr & 0xFFC;
  bool failed = false;
  prdata = 0;
  if (in.pwrite) {
    failed = in.pstrb != 0xF || !apb_write(offset, in.pwdata);
  } else {
    prdata = apb_read(offset, failed);
  }
  pslverr = failed;
  pready = true;
  apb_done_ = true;
}

void Standin::boot(unsigned cluster) {
  // A fresh copy of DRAM stands in for instruction and data fetches
  for (uint32_t page : standin_hooks().dram->pages()) {
    std::vector<uint8_t> bytes(kPageBytes);
    standin_hooks().dram->read(page, bytes.data(), kPageBytes);
    fm_model_write_memory(model_, page, bytes.data(), kPageBytes);
  }
  for (const auto &range : standin_hooks().dram->error_ranges()) {
    fm_model_add_error_range(model_, range[0], range[1]);
  }
  uint32_t boot_address = 0;
  fm_model_apb_read(model_, 0x010, &boot_address);
  Transfer fetch;
  fetch.purpose = Purpose::kBoot;
  fetch.address = boot_address & ~(kBootLineBytes - 1);
  fetch.beats = kBootLineBytes / 16;
  fetch.cluster = cluster;
  read_queue_.push_back(fetch);
  booting_[cluster] = true;
  for (unsigned k = 0; k < cores(); ++k) asleep_[cluster * cores() + k] = false;
}

// AXI manager

void Standin::finish_write(const Inputs &in) {
  const auto found = writes_.find(in.bid);
  if (found == writes_.end()) {
    error(format("B with ID %u that has no write outstanding", in.bid));
    return;
  }
  Transfer &transfer = found->second;
  if (transfer.beat != transfer.beats) error(format("B for ID %u before its last W beat", in.bid));
  if (transfer.purpose == Purpose::kExercise) {
    if (in.bresp != 0) {
      error(format("write at 0x%08x answered %u", transfer.address, in.bresp));
    } else {
      for (unsigned b = 0; b < transfer.beats; ++b) {
        const uint32_t base = (transfer.address & ~15u) + 16 * b - kScratchBase;
        for (unsigned lane = 0; lane < 16; ++lane) {
          if (transfer.data[b].strobe >> lane & 1) {
            shadow_[base + lane] = static_cast<uint8_t>(transfer.data[b].data[lane / 4] >> (8 * (lane % 4)));
          }
        }
      }
    }
  } else if (transfer.purpose == Purpose::kStore && in.bresp != 0) {
    // The failed store's interrupt is already pending in the model, but on
    // the ports it is a wake cause only now
    wake_cause_[transfer.hart / cores()] = true;
  } else if (transfer.purpose == Purpose::kProbe && in.bresp != transfer.expected_resp) {
    error(format("write probe at 0x%08x answered %u, expected %u", transfer.address, in.bresp,
                 transfer.expected_resp));
  }
  writes_.erase(found);
}

void Standin::finish_read_beat(const Inputs &in) {
  const auto found = reads_.find(in.rid);
  if (found == reads_.end()) {
    error(format("R with ID %u that has no read outstanding", in.rid));
    return;
  }
  Transfer &transfer = found->second;
  Beat beat;
  beat.data = in.rdata;
  transfer.received.push_back(beat);
  const bool last = transfer.received.size() == transfer.beats;
  if (in.rlast != last) error(format("RLAST %u on beat %zu of %u", in.rlast, transfer.received.size(), transfer.beats));
  const uint32_t expected = transfer.purpose == Purpose::kProbe ? transfer.expected_resp : 0;
  if (in.rresp != expected) {
    error(format("read at 0x%08x answered %u, expected %u", transfer.address, in.rresp, expected));
  }
  if (!last) return;

  if (transfer.purpose == Purpose::kBoot) {
    booting_[transfer.cluster] = false;
  } else if (transfer.purpose == Purpose::kExercise) {
    for (unsigned b = 0; b < transfer.beats; ++b) {
      const uint32_t line = (transfer.address & ~15u) + 16 * b;
      for (unsigned lane = 0; lane < 16; ++lane) {
        const uint8_t got = static_cast<uint8_t>(transfer.received[b].data[lane / 4] >> (8 * (lane % 4)));
        const uint8_t want = shadow_[line - kScratchBase + lane];
        if (got != want) {
          error(format("read of 0x%08x returned 0x%02x, written 0x%02x", line + lane, got, want));
          break;
        }
      }
    }
  }
  reads_.erase(found);
}

void Standin::handshakes(const Inputs &in) {
  if (aw_valid && !in.awready && plant(Fault::kUnstableAddress)) aw.address ^= 0x10;
  if (aw_valid && in.awready) {
    aw_valid = false;
    w_order_.push_back(aw.id);
  }
  if (w_valid && in.wready) {
    w_valid = false;
    Transfer &transfer = writes_.at(w_order_.front());
    if (++transfer.beat == transfer.beats) w_order_.pop_front();
  }
  if (ar_valid && in.arready) ar_valid = false;
  if (in.bvalid) finish_write(in);
  if (in.rvalid) finish_read_beat(in);
}

bool Standin::can_issue(const Transfer &transfer, bool write) const {
  const auto &own = write ? writes_ : reads_;
  if (own.size() >= kMaxOutstanding) return false;
  if (write && transfer.fence && !writes_.empty()) return false;
  for (const auto &entry : writes_) {
    if (transfer.overlaps(entry.second)) return false;
  }
  if (write) {
    for (const auto &entry : reads_) {
      if (transfer.overlaps(entry.second)) return false;
    }
  }
  return true;
}

void Standin::issue() {
  if (!aw_valid && !write_queue_.empty() && can_issue(write_queue_.front(), true)) {
    Transfer transfer = write_queue_.front();
    write_queue_.pop_front();
    for (unsigned id = 0; id < kIds; ++id) {
      if (!writes_.count(id)) {
        transfer.id = id;
        break;
      }
    }
    writes_[transfer.id] = transfer;
    aw = transfer;
    aw_valid = true;
  }
  if (!w_valid && !w_order_.empty()) {
    const Transfer &transfer = writes_.at(w_order_.front());
    w = transfer.data[transfer.beat];
    w_last = transfer.beat + 1 == transfer.beats;
    if (transfer.beats > 1 && plant(Fault::kWriteLast)) w_last = !w_last;
    w_valid = true;
  }
  if (!ar_valid && standin_hooks().fault == Fault::kOverlap) {
    for (const auto &entry : writes_) {
      if (entry.second.purpose != Purpose::kExercise || reads_.size() >= kMaxOutstanding) continue;
      if (!plant(Fault::kOverlap)) break;
      Transfer transfer;
      transfer.purpose = Purpose::kProbe;
      transfer.address = entry.second.address;
      for (unsigned id = 0; id < kIds; ++id) {
        if (!reads_.count(id)) {
          transfer.id = id;
          break;
        }
      }
      reads_[transfer.id] = transfer;
      ar = transfer;
      ar_valid = true;
      break;
    }
  }
  if (!ar_valid && !read_queue_.empty() && can_issue(read_queue_.front(), false)) {
    Transfer transfer = read_queue_.front();
    read_queue_.pop_front();
    for (unsigned id = 0; id < kIds; ++id) {
      if (!reads_.count(id)) {
        transfer.id = id;
        break;
      }
    }
    reads_[transfer.id] = transfer;
    ar = transfer;
    ar_valid = true;
  }
}

void Standin::exercise() {
  for (Power state : power_) {
    if (state != Power::kRun) return;
  }
  // A few at a time, so that held write responses never block the harts
  unsigned mine = 0;
  for (const auto &entry : writes_) mine += entry.second.purpose != Purpose::kStore;
  for (const auto &entry : reads_) mine += entry.second.purpose != Purpose::kBoot;
  for (const Transfer &queued : write_queue_) mine += queued.purpose != Purpose::kStore;
  for (const Transfer &queued : read_queue_) mine += queued.purpose != Purpose::kBoot;
  if (mine >= kExerciseLimit || !random().chance(1.0 / 16)) return;
  Transfer transfer;
  const auto &ranges = standin_hooks().dram->error_ranges();
  if (!ranges.empty() && random().chance(0.25)) {
    const auto &range = ranges[random().range(0, static_cast<uint32_t>(ranges.size() - 1))];
    transfer.purpose = Purpose::kProbe;
    transfer.address = range[0] + (random().range(0, range[1] / 16 - 1) * 16);
    transfer.expected_resp = range[2];
  } else {
    transfer.purpose = Purpose::kExercise;
    const uint32_t page = random().range(0, kScratchBytes / kPageBytes - 1) * kPageBytes;
    const unsigned first = random().range(0, kPageBytes / 16 - 1);
    transfer.address = kScratchBase + page + first * 16;
    transfer.beats = random().range(1, std::min(16u, kPageBytes / 16 - first));
    if (plant(Fault::kCross4k)) {
      transfer.address = kScratchBase + page + kPageBytes - 16;
      transfer.beats = 2;
      read_queue_.push_back(transfer);
      return;
    }
  }
  const bool write = random().chance(0.5);
  if (random().chance(0.2)) {
    transfer.size = 2;
    transfer.beats = 1;
    transfer.address += 4 * random().range(0, 3);
  }
  if (write) {
    for (unsigned b = 0; b < transfer.beats; ++b) {
      Beat beat;
      for (uint32_t &word : beat.data) word = random().word();
      beat.strobe = transfer.size == 2 ? 0xFu << (transfer.address & 0xC) : (random().chance(0.5) ? 0xFFFF : random().word() & 0xFFFF);
      if (b == 0) beat.strobe &= 0xFFFFu << (transfer.address & 15);
      transfer.data.push_back(beat);
    }
    write_queue_.push_back(transfer);
  } else {
    read_queue_.push_back(transfer);
  }
}

// Harts

void Standin::queue_store(unsigned hart, const fm_store_t &store) {
  Transfer transfer;
  transfer.hart = hart;
  transfer.address = store.address & ~3u;
  transfer.size = 2;
  Beat beat;
  const unsigned lane = store.address & 15;
  const uint32_t byte_mask = (1u << store.size) - 1;
  beat.strobe = byte_mask << lane;
  const uint64_t shifted = static_cast<uint64_t>(store.data) << (8 * (lane % 4));
  beat.data[lane / 4] = static_cast<uint32_t>(shifted);
  transfer.data.push_back(beat);
  write_queue_.push_back(transfer);
  touched_pages_.insert(store.address & ~(kPageBytes - 1));
}

void Standin::flush() {
  std::set<uint32_t> pages(touched_pages_);
  for (uint32_t page : standin_hooks().dram->pages()) pages.insert(page);
  for (uint32_t page : pages) {
    if (page >= kScratchBase && page < kScratchBase + kScratchBytes) continue;
    std::vector<uint8_t> mine(kPageBytes);
    std::vector<uint8_t> theirs(kPageBytes);
    fm_model_read_memory(model_, page, mine.data(), kPageBytes);
    standin_hooks().dram->read(page, theirs.data(), kPageBytes);
    unsigned block = 0;
    while (block < kPageBytes / 16) {
      const uint32_t address = page + 16 * block;
      const bool mailbox = (kMailbox & ~15u) == address;
      if (mailbox || std::equal(mine.begin() + 16 * block, mine.begin() + 16 * (block + 1), theirs.begin() + 16 * block)) {
        ++block;
        continue;
      }
      Transfer transfer;
      transfer.address = address;
      while (block < kPageBytes / 16 && transfer.data.size() < 16 && (kMailbox & ~15u) != page + 16 * block &&
             !std::equal(mine.begin() + 16 * block, mine.begin() + 16 * (block + 1), theirs.begin() + 16 * block)) {
        Beat beat;
        for (unsigned word = 0; word < 4; ++word) {
          std::copy_n(&mine[16 * block + 4 * word], 4, reinterpret_cast<uint8_t *>(&beat.data[word]));
        }
        beat.strobe = 0xFFFF;
        if (plant(Fault::kMemory)) beat.data[0] ^= 1;
        transfer.data.push_back(beat);
        ++block;
      }
      transfer.beats = static_cast<unsigned>(transfer.data.size());
      write_queue_.push_back(transfer);
    }
  }
}

void Standin::emit(unsigned hart, fm_commit_t &commit) {
  ++commits_;
  if (commit.status == FM_STEP_COMMIT && commit.rd > 0 && plant(Fault::kRegisterWrite, kFaultCommit)) {
    commit.rd_value ^= 1;
  }
  const bool trap = commit.status != FM_STEP_COMMIT;
  fm_dv_commit(hart, commit.pc, commit.insn, trap, commit.status == FM_STEP_INTERRUPT, commit.cause,
               commit.rd > 0, commit.rd > 0 ? commit.rd : 0, commit.rd_value);
  if ((commit.insn & 0x7F) == kOpcodeAmo) return;

  for (uint32_t i = 0; i < commit.store_count; ++i) {
    const fm_store_t &store = commit.stores[i];
    const unsigned shift = 8 * (store.address & 3);
    fm_dv_store(hart, store.address & ~3u, ((1u << store.size) - 1) << (store.address & 3), store.data << shift);
    if (store.address < kDramBase) continue;
    if (store.address == kMailbox && store.size == 4 && (store.data & 1) && !finished_) {
      finished_ = true;
      flush();
      Transfer transfer;
      transfer.address = kMailbox;
      transfer.size = 2;
      transfer.fence = true;
      Beat beat;
      beat.strobe = 0xFu << (kMailbox & 15);
      beat.data[(kMailbox & 15) / 4] = store.data;
      transfer.data.push_back(beat);
      write_queue_.push_back(transfer);
      continue;
    }
    queue_store(hart, store);
  }
}

void Standin::step_harts() {
  if (plant(Fault::kHang, kFaultCommit) || (planted_ && standin_hooks().fault == Fault::kHang)) return;
  uint32_t fetch_enable = 0;
  fm_model_apb_read(model_, kApbFetchEn, &fetch_enable);
  fm_commit_t commit;
  for (unsigned hart = 0; hart < asleep_.size(); ++hart) {
    const unsigned cluster = hart / cores();
    if (!(fetch_enable >> hart & 1) || booting_[cluster]) continue;
    if (power_[cluster] == Power::kStopping || power_[cluster] == Power::kStopped) continue;
    const fm_step_status_t status = fm_model_step(model_, hart, &commit);
    asleep_[hart] = status == FM_STEP_STALLED || status == FM_STEP_HALTED;
    if (!asleep_[hart]) emit(hart, commit);
  }
}

// Power

bool Standin::cluster_awake(unsigned cluster) const {
  if (booting_[cluster]) return true;
  for (unsigned k = 0; k < cores(); ++k) {
    if (!asleep_[cluster * cores() + k]) return true;
  }
  return false;
}

void Standin::power(const Inputs &in) {
  uint32_t power_request = 0;
  fm_model_apb_read(model_, kApbPowerReq, &power_request);
  for (unsigned c = 0; c < clusters(); ++c) {
    const bool requested = !(in.qreq_n >> c & 1);
    switch (power_[c]) {
      case Power::kRun:
        if (!requested) break;
        if ((power_request >> c & 1) || cluster_awake(c)) {
          power_[c] = Power::kDenied;
        } else {
          power_[c] = Power::kDrain;
          wake_cause_[c] = false;
        }
        break;
      case Power::kDrain:
        if (wake_cause_[c] || cluster_awake(c)) {
          power_[c] = Power::kDenied;
        } else if (write_queue_.empty() && writes_.empty() && read_queue_.empty() && reads_.empty()) {
          power_[c] = Power::kStopping;
          stop_count_[c] = kStopCycles;
        }
        break;
      case Power::kStopping:
        if (--stop_count_[c] == 0) power_[c] = Power::kStopped;
        break;
      case Power::kStopped:
        if (requested) {
          ++stop_count_[c];
          break;
        }
        power_[c] = Power::kRun;
        {
          uint32_t boot_address = 0;
          uint32_t fetch_enable = 0;
          fm_model_apb_read(model_, 0x010, &boot_address);
          fm_model_apb_read(model_, kApbFetchEn, &fetch_enable);
          for (unsigned k = 0; k < cores(); ++k) fm_model_reset_hart(model_, c * cores() + k, boot_address);
          if (fetch_enable >> (c * cores()) & ((1u << cores()) - 1)) boot(c);
        }
        break;
      case Power::kDenied:
        if (!requested) power_[c] = Power::kRun;
        break;
    }
  }
  qaccept_n = 0;
  qdeny = 0;
  for (unsigned c = 0; c < clusters(); ++c) {
    const bool settled = power_[c] == Power::kStopped && stop_count_[c] > kStopCycles;
    if (power_[c] != Power::kStopped || (settled && plant(Fault::kQChannel))) qaccept_n |= 1u << c;
    if (power_[c] == Power::kDenied) qdeny |= 1u << c;
  }
  qactive = power_request;
}

void Standin::edge(const Inputs &in) {
  if (!in.rst_n) {
    if (!in_reset_ || !model_) reset();
    in_reset_ = true;
    return;
  }
  in_reset_ = false;

  handshakes(in);
  apb(in);
  power(in);
  step_harts();
  exercise();
  issue();
  irq = fm_model_irq_lines(model_);
  if (plant(Fault::kInterrupt, kFaultCommit)) irq |= 1u << (clusters() - 1);
}

Standin standin;

}  // namespace

}  // namespace fmh

extern "C" {

void fm_standin_init(svBit small) { fmh::standin.init(small != 0); }

void fm_standin_edge(svBit rst_n, svBit psel, svBit penable, svBit pwrite, unsigned paddr, unsigned pwdata,
                     unsigned pstrb, svBit awready, svBit wready, unsigned bid, unsigned bresp, svBit bvalid,
                     svBit arready, unsigned rid, const svBitVecVal *rdata, unsigned rresp, svBit rlast,
                     svBit rvalid, unsigned qreq_n, svBit *pready, unsigned *prdata, svBit *pslverr, unsigned *awid,
                     unsigned *awaddr, unsigned *awlen, unsigned *awsize, svBit *awvalid, svBitVecVal *wdata,
                     unsigned *wstrb, svBit *wlast, svBit *wvalid, unsigned *arid, unsigned *araddr,
                     unsigned *arlen, unsigned *arsize, svBit *arvalid, unsigned *qaccept_n, unsigned *qdeny,
                     unsigned *qactive, unsigned *irq) {
  fmh::Inputs in{rst_n != 0, psel != 0,  penable != 0, pwrite != 0, paddr, pwdata, pstrb,
                 awready != 0, wready != 0, bid, bresp, bvalid != 0, arready != 0, rid,
                 {rdata[0], rdata[1], rdata[2], rdata[3]}, rresp, rlast != 0, rvalid != 0, qreq_n};
  fmh::Standin &s = fmh::standin;
  s.edge(in);

  *pready = s.pready;
  *prdata = s.prdata;
  *pslverr = s.pslverr;
  *awvalid = s.aw_valid;
  *awid = s.aw.id;
  *awaddr = s.aw.address;
  *awlen = s.aw.beats - 1;
  *awsize = s.aw.size;
  *wvalid = s.w_valid;
  for (unsigned word = 0; word < 4; ++word) wdata[word] = s.w_valid ? s.w.data[word] : 0;
  *wstrb = s.w_valid ? s.w.strobe : 0;
  *wlast = s.w_valid && s.w_last;
  *arvalid = s.ar_valid;
  *arid = s.ar.id;
  *araddr = s.ar.address;
  *arlen = s.ar.beats - 1;
  *arsize = s.ar.size;
  *qaccept_n = s.qaccept_n;
  *qdeny = s.qdeny;
  *qactive = s.qactive;
  *irq = s.irq;
}
}
