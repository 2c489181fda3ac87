// Reference model beside the RTL
#include "fm_reference.h"

#include <cstring>

namespace fmh {

namespace {

Reference *trace_sink = nullptr;
uint64_t *trace_cycle = nullptr;

constexpr uint32_t kOpcodeAmo = 0x2F;

bool is_amo(uint32_t insn) { return (insn & 3) == 3 && (insn & 0x7F) == kOpcodeAmo; }

}  // namespace

void set_trace_sink(Reference *reference) { trace_sink = reference; }

Reference::Reference(Env &env) : env_(env) {
  fm_model_config_t config;
  fm_model_default_config(FM_SMALL ? FM_BUILD_SMALL : FM_BUILD_LARGE, &config);
  config.dma_immediate = 1;
  model_ = fm_model_create(&config);
  if (!model_) throw TestFailure("reference model refused the build configuration");
  const unsigned harts = fm_model_hart_count(model_);
  pending_.resize(harts);
  stalled_since_.assign(harts, 0);
  hart_commits_.assign(harts, 0);
  bytes_.resize(harts);
  trace_cycle = &env_.cycle;
}

Reference::~Reference() {
  if (trace_sink == this) trace_sink = nullptr;
  fm_model_destroy(model_);
}

bool Reference::trace_available() {
#ifdef FM_DV_TRACE
  return true;
#else
  return false;
#endif
}

void Reference::load(const fm::ElfImage &image) {
  for (const fm::Segment &segment : image.segments) write(segment.address, segment.data.data(), segment.data.size());
}

void Reference::write(uint32_t address, const void *data, size_t length) {
  if (fm_model_write_memory(model_, address, data, length) != 0) {
    throw TestFailure(format("reference model cannot hold 0x%08x", address));
  }
}

void Reference::read(uint32_t address, void *data, size_t length) {
  if (fm_model_read_memory(model_, address, data, length) != 0) {
    throw TestFailure(format("reference model cannot read 0x%08x", address));
  }
}

void Reference::apb_write(uint32_t offset, uint32_t value) {
  constexpr uint32_t kSbCs = 0x400 + 4 * 0x38;
  constexpr uint32_t kSbAddress0 = 0x400 + 4 * 0x39;
  constexpr uint32_t kSbData0 = 0x400 + 4 * 0x3C;
  constexpr uint32_t kSbAutoIncrement = 1u << 16;
  fm_model_apb_write(model_, offset, value);
  switch (offset & 0xFFCu) {
    case kSbCs:
      bus_increment_ = (value & kSbAutoIncrement) != 0;
      break;
    case kSbAddress0:
      bus_address_ = value;
      break;
    case kSbData0:
      fm_model_mark_written(model_, bus_address_ & ~3u, 4);
      if (bus_increment_) bus_address_ += 4;
      break;
    default:
      break;
  }
}

int Reference::apb_read(uint32_t offset, uint32_t &value) { return fm_model_apb_read(model_, offset, &value); }

uint32_t Reference::irq_lines() const { return fm_model_irq_lines(model_); }

bool Reference::add_error_range(uint32_t base, uint32_t size) {
  return fm_model_add_error_range(model_, base, size) == 0;
}

void Reference::enable_lockstep() {
  lockstep_ = true;
  for (unsigned hart = 0; hart < pending_.size(); ++hart) fm_model_hold_interrupts(model_, hart, 1);
}

void Reference::report_unwritten_reads(uint64_t cycle, bool ahead) {
  static const char *const kMasters[] = {"load", "vector load", "DMA read"};
  fm_unwritten_read_t read;
  while (fm_model_take_unwritten_read(model_, &read)) {
    const std::string when = ahead ? format("in the reference's run ahead of the RTL from cycle %llu",
                                            static_cast<unsigned long long>(cycle))
                                   : format("committed in cycle %llu", static_cast<unsigned long long>(cycle));
    env_.error(format("hart %u: %s of never-written shared memory at 0x%08x (pc 0x%08x), %s. Its contents are "
                      "undefined, so the program must write it first",
                      read.hart, kMasters[read.master], read.address, read.pc, when.c_str()));
  }
}

bool Reference::run(uint64_t max_steps, uint32_t &exit_code, std::string &reason) {
  const unsigned harts = fm_model_hart_count(model_);
  fm_commit_t commit;
  unsigned idle_rounds = 0;
  for (uint64_t step = 0; step < max_steps; ++step) {
    bool progress = false;
    for (unsigned hart = 0; hart < harts; ++hart) {
      const fm_step_status_t status = fm_model_step(model_, hart, &commit);
      report_unwritten_reads(env_.cycle, true);
      if (status != FM_STEP_STALLED && status != FM_STEP_HALTED) progress = true;
      if (fm_model_finished(model_, &exit_code)) return true;
    }
    idle_rounds = progress ? 0 : idle_rounds + 1;
    if (idle_rounds > 16) {
      reason = "every started hart of the reference model waits for good";
      return false;
    }
  }
  reason = format("reference model did not finish in %llu rounds", static_cast<unsigned long long>(max_steps));
  return false;
}

bool Reference::add_race_range(uint32_t base, uint32_t size) {
  return fm_model_add_race_range(model_, base, size) == 0;
}

// Lockstep

void Reference::commit(const CommitRecord &record) {
  if (!lockstep_) return;
  ++traced_commits_;
  if (record.hart >= pending_.size()) {
    env_.error(format("commit trace from hart %u, which the build does not have", record.hart));
    return;
  }
  if (on_commit) on_commit(record);
  pending_[record.hart].push_back(record);
}

void Reference::store(const StoreRecord &record) {
  if (!lockstep_) return;
  if (record.hart >= bytes_.size()) {
    env_.error(format("store trace from hart %u, which the build does not have", record.hart));
    return;
  }
  for (unsigned lane = 0; lane < 4; ++lane) {
    if (record.strobe >> lane & 1) {
      match_byte(record.hart, (record.address & ~3u) + lane, static_cast<uint8_t>(record.data >> (8 * lane)), true);
    }
  }
}

void Reference::match_byte(unsigned hart, uint32_t address, uint8_t value, bool from_rtl) {
  auto &queue = bytes_[hart][address];
  if (!queue.empty() && queue.front().from_rtl != from_rtl) {
    const Byte other = queue.front();
    queue.pop_front();
    const uint8_t rtl = from_rtl ? value : other.value;
    const uint8_t model = from_rtl ? other.value : value;
    if (rtl != model) {
      env_.error(format("hart %u store to 0x%08x wrote 0x%02x, reference 0x%02x", hart, address, rtl, model));
    }
    ++stores_checked_;
    if (queue.empty()) bytes_[hart].erase(address);
    return;
  }
  queue.push_back(Byte{value, from_rtl, env_.cycle, hart_commits_[hart]});
}

void Reference::compare(const CommitRecord &rtl, const fm_commit_t &model) {
  const char *what = nullptr;
  if (model.status == FM_STEP_INTERRUPT && !rtl.interrupt) {
    what = "the reference takes an interrupt here";
  } else if (rtl.pc != model.pc) {
    what = "pc differs";
  } else if (rtl.trap != (model.status == FM_STEP_TRAP || model.status == FM_STEP_INTERRUPT)) {
    what = rtl.trap ? "the RTL traps, the reference does not" : "the reference traps, the RTL does not";
  } else if (rtl.trap && rtl.cause != model.cause) {
    what = "trap cause differs";
  } else if (!rtl.trap) {
    const uint32_t mask = model.insn_length == 2 ? 0xFFFFu : 0xFFFFFFFFu;
    const bool model_writes = model.rd > 0;
    const bool rtl_writes = rtl.rd_we && rtl.rd != 0;
    if ((rtl.insn & mask) != model.insn) {
      what = "instruction differs";
    } else if (model_writes != rtl_writes || (model_writes && (static_cast<unsigned>(model.rd) != rtl.rd ||
                                                               model.rd_value != rtl.rd_value))) {
      what = "register write differs";
    }
  }
  if (what) {
    env_.error(format("hart %u %s: RTL pc 0x%08x insn 0x%08x trap %u cause 0x%x x%u=0x%08x%s, reference pc 0x%08x "
                      "insn 0x%08x status %d cause 0x%x x%d=0x%08x",
                      rtl.hart, what, rtl.pc, rtl.insn, rtl.trap, rtl.cause, rtl.rd, rtl.rd_value,
                      rtl.rd_we ? "" : " (no write)", model.pc, model.insn, model.status, model.cause, model.rd,
                      model.rd_value));
  }
}

void Reference::check() {
  if (!lockstep_) return;
  fm_commit_t model;
  for (unsigned hart = 0; hart < pending_.size(); ++hart) {
    auto &queue = pending_[hart];
    while (!queue.empty()) {
      // Interrupts are taken, and timing-dependent reads answered, as the RTL did
      const CommitRecord &rtl = queue.front();
      if (rtl.interrupt) fm_model_hold_interrupts(model_, hart, 0);
      if (!rtl.trap && rtl.rd_we && rtl.rd != 0) fm_model_set_timed_value(model_, hart, rtl.rd_value);
      const fm_step_status_t status = fm_model_step(model_, hart, &model);
      if (rtl.interrupt) fm_model_hold_interrupts(model_, hart, 1);
      if (status == FM_STEP_STALLED) {
        if (!stalled_since_[hart]) stalled_since_[hart] = env_.cycle;
        if (env_.cycle - stalled_since_[hart] > kStallLimit) {
          env_.error(format("hart %u: the RTL committed pc 0x%08x, the reference still waits there", hart,
                            queue.front().pc));
          queue.clear();
        }
        break;
      }
      stalled_since_[hart] = 0;
      report_unwritten_reads(rtl.cycle, false);
      if (status == FM_STEP_HALTED) {
        env_.error(format("hart %u commits in the RTL but is not started in the reference", hart));
        queue.clear();
        break;
      }
      compare(rtl, model);
      ++commits_checked_;
      ++hart_commits_[hart];
      if (model.timed) ++timed_values_;
      if (!is_amo(model.insn)) {
        for (uint32_t i = 0; i < model.store_count; ++i) {
          const fm_store_t &store = model.stores[i];
          for (uint32_t byte = 0; byte < store.size; ++byte) {
            match_byte(hart, store.address + byte, static_cast<uint8_t>(store.data >> (8 * byte)), false);
          }
        }
      }
      queue.pop_front();
    }
  }

  if (env_.cycle - last_age_check_ < 1000) return;
  last_age_check_ = env_.cycle;
  // The reference makes an instruction's stores when it steps its commit,
  // and a serialized vector store commits only after its last element's
  // response, which can be tens of thousands of cycles after the first
  // element reached memory. So an RTL byte starts to age only once its hart
  // has committed again.
  for (unsigned hart = 0; hart < bytes_.size(); ++hart) {
    for (auto &entry : bytes_[hart]) {
      Byte &oldest = entry.second.front();
      if (oldest.from_rtl && oldest.commits == hart_commits_[hart]) {
        oldest.cycle = env_.cycle;
        continue;
      }
      if (env_.cycle - oldest.cycle > kStoreMatchLimit) {
        env_.error(format("hart %u store to 0x%08x seen only in the %s", hart, entry.first,
                          oldest.from_rtl ? "RTL" : "reference"));
        bytes_[hart].clear();
        break;
      }
    }
  }
}

void Reference::finish() {
  if (!lockstep_) return;
  check();
  for (unsigned hart = 0; hart < pending_.size(); ++hart) {
    if (!pending_[hart].empty()) {
      env_.error(format("hart %u: %zu RTL commits left unchecked", hart, pending_[hart].size()));
    }
  }
}

}  // namespace fmh

extern "C" {

void fm_dv_commit(unsigned hart, unsigned pc, unsigned insn, unsigned char trap, unsigned char is_irq,
                  unsigned cause, unsigned char rd_we, unsigned rd, unsigned rd_value) {
  if (!fmh::trace_sink) return;
  fmh::trace_sink->commit(fmh::CommitRecord{fmh::trace_cycle ? *fmh::trace_cycle : 0, hart, pc, insn, trap != 0,
                                            is_irq != 0, cause, rd_we != 0, rd, rd_value});
}

void fm_dv_store(unsigned hart, unsigned address, unsigned strobe, unsigned data) {
  if (!fmh::trace_sink) return;
  fmh::trace_sink->store(fmh::StoreRecord{fmh::trace_cycle ? *fmh::trace_cycle : 0, hart, address, strobe, data});
}
}
