// AXI4 DRAM controller model
#include "fm_axi_dram.h"

#include <algorithm>
#include <cstring>

namespace fmh {

namespace {

constexpr uint32_t kBurstIncr = 1;
constexpr uint32_t kCacheModifiable = 0x3;

const char *resp_name(uint32_t resp) {
  static const char *names[] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return names[resp & 3];
}

}  // namespace

void AxiSettings::randomize(Random &random) {
  static const double stalls[] = {0.0, 0.1, 0.3, 0.6};
  latency_min = random.range(1, 40);
  latency_max = random.range(latency_min, 250);
  aw_stall = stalls[random.range(0, 3)];
  w_stall = stalls[random.range(0, 3)];
  ar_stall = stalls[random.range(0, 3)];
  b_gap = stalls[random.range(0, 3)];
  r_gap = stalls[random.range(0, 3)];
  interleave = random.chance(0.75);
}

std::string AxiSettings::describe() const {
  if (in_order) {
    return format("latency %u-%u from the address, in order, stall aw %.1f w %.1f ar %.1f, gap b %.1f r %.1f",
                  latency_min, latency_max, aw_stall, w_stall, ar_stall, b_gap, r_gap);
  }
  return format("latency %u-%u, stall aw %.1f w %.1f ar %.1f, gap b %.1f r %.1f, %s read data", latency_min,
                latency_max, aw_stall, w_stall, ar_stall, b_gap, r_gap, interleave ? "interleaved" : "whole-burst");
}

bool AxiDram::Address::operator==(const Address &other) const {
  return id == other.id && addr == other.addr && len == other.len && size == other.size && burst == other.burst &&
         lock == other.lock && cache == other.cache && prot == other.prot && qos == other.qos;
}

bool AxiDram::Data::operator==(const Data &other) const {
  return data == other.data && strb == other.strb && last == other.last;
}

uint32_t AxiDram::Burst::beat_address(unsigned index) const {
  if (index == 0) return address;
  return (address & ~(bytes - 1)) + index * bytes;
}

void AxiDram::add_error_range(uint32_t base, uint32_t size, AxiResp resp) {
  error_ranges_.push_back({base, size, resp});
}

void AxiDram::add_delay_range(uint32_t base, uint32_t size, unsigned latency_min, unsigned latency_max) {
  delay_ranges_.push_back({base, size, latency_min, std::max(latency_min, latency_max)});
}

// Backdoor

void AxiDram::read(uint32_t address, void *data, size_t length) const {
  uint8_t *bytes = static_cast<uint8_t *>(data);
  for (size_t i = 0; i < length; ++i) {
    const uint32_t at = address + static_cast<uint32_t>(i);
    const auto page = memory_.find(at / kPageBytes);
    bytes[i] = page == memory_.end() ? 0 : (*page->second)[at % kPageBytes];
  }
}

void AxiDram::write(uint32_t address, const void *data, size_t length) {
  const uint8_t *bytes = static_cast<const uint8_t *>(data);
  for (size_t i = 0; i < length; ++i) {
    const uint32_t at = address + static_cast<uint32_t>(i);
    auto &page = memory_[at / kPageBytes];
    if (!page) {
      page = std::make_unique<Page>();
      page->fill(0);
    }
    (*page)[at % kPageBytes] = bytes[i];
  }
}

uint32_t AxiDram::read32(uint32_t address) const {
  uint8_t bytes[4];
  read(address, bytes, 4);
  return bytes[0] | bytes[1] << 8 | bytes[2] << 16 | static_cast<uint32_t>(bytes[3]) << 24;
}

void AxiDram::write32(uint32_t address, uint32_t value) {
  const uint8_t bytes[4] = {static_cast<uint8_t>(value), static_cast<uint8_t>(value >> 8),
                            static_cast<uint8_t>(value >> 16), static_cast<uint8_t>(value >> 24)};
  write(address, bytes, 4);
}

std::vector<uint32_t> AxiDram::pages() const {
  std::vector<uint32_t> bases;
  for (const auto &entry : memory_) bases.push_back(entry.first * kPageBytes);
  std::sort(bases.begin(), bases.end());
  return bases;
}

void AxiDram::clear_mailbox() {
  write32(kMailbox, 0);
  mailbox_written_ = false;
  mailbox_value_ = 0;
}

// Channel state

void AxiDram::clear_channels() {
  reads_.clear();
  write_data_.clear();
  write_responses_.clear();
  early_data_.clear();
  read_log_.clear();
  write_log_.clear();
  awready_ = wready_ = arready_ = false;
  bvalid_ = rvalid_ = false;
  r_active_ = false;
  aw_held_ = w_held_ = ar_held_ = false;
  cycles_out_of_reset_ = 0;
}

unsigned AxiDram::latency(const Burst &burst) {
  for (const auto &range : delay_ranges_) {
    const uint64_t base = range[0];
    if (burst.address < base + range[1] && burst.end() > base) return env_.random.range(range[2], range[3]);
  }
  return env_.random.range(settings.latency_min, settings.latency_max);
}

AxiResp AxiDram::response_for(uint32_t address, uint64_t end) const {
  for (const auto &range : error_ranges_) {
    const uint64_t base = range[0];
    const uint64_t limit = base + range[1];
    if (address < limit && end > base) return static_cast<AxiResp>(range[2]);
  }
  return kAxiOkay;
}

AxiDram::Burst AxiDram::new_burst(const Address &request) {
  Burst burst;
  burst.id = request.id;
  burst.address = request.addr;
  burst.beats = std::min<unsigned>(request.len + 1, kMaxBeats);
  burst.bytes = 1u << std::min<uint32_t>(request.size, 4);
  burst.serial = ++serial_;
  burst.resp = response_for(burst.address, burst.end());
  return burst;
}

std::vector<const AxiDram::Burst *> AxiDram::outstanding_writes() const {
  std::vector<const Burst *> list;
  for (const Burst &burst : write_data_) list.push_back(&burst);
  for (const Burst &burst : write_responses_) list.push_back(&burst);
  return list;
}

std::vector<const AxiDram::Burst *> AxiDram::outstanding_reads() const {
  std::vector<const Burst *> list;
  for (const Burst &burst : reads_) list.push_back(&burst);
  return list;
}

bool AxiDram::overlaps(const Burst &burst, const std::vector<const Burst *> &others) const {
  for (const Burst *other : others) {
    if (burst.address < other->end() && burst.end() > other->address) return true;
  }
  return false;
}

bool AxiDram::check_address(const Address &request, const char *channel) {
  bool good = true;
  const unsigned bytes = 1u << request.size;
  const uint64_t start = request.addr & ~(bytes - 1);
  const uint64_t last = start + static_cast<uint64_t>(request.len + 1) * bytes - 1;
  if (request.len + 1 > kMaxBeats) {
    env_.error(format("%s burst of %u beats at 0x%08x", channel, request.len + 1, request.addr));
    good = false;
  }
  if ((request.addr >> 12) != (last >> 12)) {
    env_.error(format("%s burst at 0x%08x of %u beats crosses a 4 KiB boundary", channel, request.addr,
                      request.len + 1));
    good = false;
  }
  if (request.burst != kBurstIncr) {
    env_.error(format("%s burst type %u at 0x%08x is not INCR", channel, request.burst, request.addr));
    good = false;
  }
  if (!(request.size == 4 || (request.size == 2 && request.len == 0))) {
    env_.error(format("%s size %u with %u beats at 0x%08x", channel, request.size, request.len + 1, request.addr));
    good = false;
  }
  if (request.cache != kCacheModifiable || request.prot != 0 || request.lock != 0 || request.qos != 0) {
    env_.error(format("%s attributes cache %u prot %u lock %u qos %u at 0x%08x", channel, request.cache,
                      request.prot, request.lock, request.qos, request.addr));
    good = false;
  }
  if (!(request.addr & 0x80000000u)) {
    env_.error(format("%s address 0x%08x is outside the DRAM window", channel, request.addr));
    good = false;
  }
  return good;
}

void AxiDram::check_stable(bool held, bool valid, bool same, const char *channel) {
  if (!held) return;
  if (!valid) {
    env_.error(format("%s valid dropped before ready", channel));
  } else if (!same) {
    env_.error(format("%s payload changed while waiting for ready", channel));
  }
}

// Requests

void AxiDram::accept_write_address(const Address &request) {
  check_address(request, "AW");
  if (writes_outstanding() >= kMaxOutstanding) {
    env_.error(format("write at 0x%08x beyond %u outstanding writes", request.addr, kMaxOutstanding));
  }
  for (const Burst *other : outstanding_writes()) {
    if (other->id == request.id) env_.error(format("AW ID %u reused while its write is outstanding", request.id));
  }
  Burst burst = new_burst(request);
  burst.address_cycle = env_.cycle;
  if (overlaps(burst, outstanding_writes())) {
    env_.error(format("write at 0x%08x overlaps an outstanding write", burst.address));
  }
  if (overlaps(burst, outstanding_reads())) {
    env_.error(format("write at 0x%08x overlaps an outstanding read", burst.address));
  }
  ++writes_accepted_;
  ++cover[format("aw_beats_%u", burst.beats)];
  if (burst.resp != kAxiOkay) ++cover[format("write_%s", resp_name(burst.resp))];
  if (request.size == 2) ++cover["aw_single_word"];
  burst.log_index = write_log_.size();
  write_log_.push_back({env_.cycle, burst.address, burst.beats});
  write_data_.push_back(burst);
  cover["writes_outstanding_max"] = std::max<uint64_t>(cover["writes_outstanding_max"], writes_outstanding());

  while (!early_data_.empty() && !write_data_.empty()) {
    const Data beat = early_data_.front();
    early_data_.pop_front();
    accept_write_data(beat);
  }
}

void AxiDram::accept_write_data(const Data &beat) {
  if (write_data_.empty()) {
    early_data_.push_back(beat);
    ++cover["w_before_aw"];
    return;
  }
  Burst &burst = write_data_.front();
  apply_write_beat(burst, beat);
  if (++burst.beat == burst.beats) {
    burst.ready_at = settings.in_order ? std::max(burst.address_cycle + latency(burst), env_.cycle + 1)
                                       : env_.cycle + latency(burst);
    write_responses_.push_back(burst);
    write_data_.pop_front();
  }
}

void AxiDram::apply_write_beat(Burst &burst, const Data &beat) {
  const uint32_t address = burst.beat_address(burst.beat);
  const uint32_t lane_base = address & ~(kBusBytes - 1);
  const unsigned first_lane = address & (kBusBytes - 1);
  const unsigned end_lane = (address & ~(burst.bytes - 1) & (kBusBytes - 1)) + burst.bytes;
  uint32_t allowed = 0;
  for (unsigned lane = first_lane; lane < end_lane; ++lane) allowed |= 1u << lane;
  if (beat.strb & ~allowed) {
    env_.error(format("W strobes 0x%04x outside the active lanes 0x%04x at 0x%08x", beat.strb, allowed, address));
  }
  const bool last = burst.beat + 1 == burst.beats;
  if (beat.last != last) {
    env_.error(format("WLAST %u on beat %u of %u at 0x%08x", beat.last, burst.beat + 1, burst.beats, burst.address));
  }
  if (burst.resp != kAxiOkay) return;
  for (unsigned lane = 0; lane < kBusBytes; ++lane) {
    if (!(beat.strb >> lane & 1)) continue;
    const uint8_t value = static_cast<uint8_t>(beat.data[lane / 4] >> (8 * (lane % 4)));
    write(lane_base + lane, &value, 1);
  }
  if (lane_base <= kMailbox && kMailbox < lane_base + kBusBytes) {
    const unsigned lane = kMailbox - lane_base;
    if (((beat.strb >> lane) & 0xF) == 0xF) {
      const uint32_t value = read32(kMailbox);
      if (value & 1) {
        mailbox_written_ = true;
        mailbox_value_ = value;
      }
    }
  }
}

void AxiDram::accept_read(const Address &request) {
  check_address(request, "AR");
  if (reads_.size() >= kMaxOutstanding) {
    env_.error(format("read at 0x%08x beyond %u outstanding reads", request.addr, kMaxOutstanding));
  }
  for (const Burst &other : reads_) {
    if (other.id == request.id) env_.error(format("AR ID %u reused while its read is outstanding", request.id));
  }
  Burst burst = new_burst(request);
  burst.ready_at = env_.cycle + latency(burst);
  if (overlaps(burst, outstanding_writes())) {
    env_.error(format("read at 0x%08x overlaps an outstanding write", burst.address));
  }
  ++reads_accepted_;
  ++cover[format("ar_beats_%u", burst.beats)];
  if (burst.resp != kAxiOkay) ++cover[format("read_%s", resp_name(burst.resp))];
  burst.log_index = read_log_.size();
  read_log_.push_back({env_.cycle, burst.address, burst.beats});
  reads_.push_back(burst);
  cover["reads_outstanding_max"] = std::max<uint64_t>(cover["reads_outstanding_max"], reads_.size());
}

// Responses

void AxiDram::finish_write() {
  bvalid_ = false;
  const auto found = std::find_if(write_responses_.begin(), write_responses_.end(),
                                  [this](const Burst &burst) { return burst.serial == b_serial_; });
  if (found == write_responses_.end()) return;
  uint64_t oldest = found->serial;
  for (const Burst *other : outstanding_writes()) oldest = std::min(oldest, other->serial);
  if (oldest != found->serial) ++cover["b_out_of_order"];
  if (found->log_index < write_log_.size()) write_log_[found->log_index].done = env_.cycle;
  write_responses_.erase(found);
}

void AxiDram::finish_read_beat() {
  rvalid_ = false;
  const auto found = std::find_if(reads_.begin(), reads_.end(),
                                  [this](const Burst &burst) { return burst.serial == r_serial_; });
  if (found == reads_.end()) return;
  if (found->beat == 0) {
    uint64_t oldest = found->serial;
    for (const Burst &other : reads_) oldest = std::min(oldest, other.serial);
    if (oldest != found->serial) ++cover["r_out_of_order"];
  }
  if (r_active_ && r_active_serial_ != found->serial) ++cover["r_interleaved"];
  r_active_ = true;
  r_active_serial_ = found->serial;
  if (++found->beat == found->beats) {
    if (found->log_index < read_log_.size()) read_log_[found->log_index].done = env_.cycle;
    reads_.erase(found);
    r_active_ = false;
  }
}

void AxiDram::pick_write_response() {
  if (bvalid_ || hold_writes || env_.random.chance(settings.b_gap)) return;
  if (settings.in_order) {
    const Burst *oldest = nullptr;
    for (const Burst *other : outstanding_writes()) {
      if (!oldest || other->serial < oldest->serial) oldest = other;
    }
    const auto found = std::find_if(write_responses_.begin(), write_responses_.end(),
                                    [oldest](const Burst &burst) { return &burst == oldest; });
    if (found == write_responses_.end() || found->ready_at > env_.cycle ||
        (hold_okay_writes && found->resp == kAxiOkay)) {
      return;
    }
    bvalid_ = true;
    b_serial_ = found->serial;
    bid_ = found->id;
    bresp_ = found->resp;
    return;
  }
  std::vector<const Burst *> ready;
  for (const Burst &burst : write_responses_) {
    if (burst.ready_at > env_.cycle || (hold_okay_writes && burst.resp == kAxiOkay)) continue;
    // Same ID stays in order
    bool older = false;
    for (const Burst *other : outstanding_writes()) older |= other->id == burst.id && other->serial < burst.serial;
    if (!older) ready.push_back(&burst);
  }
  if (ready.empty()) return;
  const Burst *chosen = ready[env_.random.range(0, static_cast<uint32_t>(ready.size() - 1))];
  bvalid_ = true;
  b_serial_ = chosen->serial;
  bid_ = chosen->id;
  bresp_ = chosen->resp;
}

void AxiDram::pick_read_beat() {
  if (rvalid_ || env_.random.chance(settings.r_gap)) return;
  const Burst *chosen = nullptr;
  if (settings.in_order) {
    for (const Burst &burst : reads_) {
      if (!chosen || burst.serial < chosen->serial) chosen = &burst;
    }
    if (!chosen || (chosen->beat == 0 && chosen->ready_at > env_.cycle)) return;
  } else if (r_active_ && !settings.interleave) {
    for (const Burst &burst : reads_) {
      if (burst.serial == r_active_serial_) chosen = &burst;
    }
  }
  if (!chosen) {
    std::vector<const Burst *> ready;
    for (const Burst &burst : reads_) {
      if (burst.ready_at > env_.cycle) continue;
      bool older = false;
      for (const Burst &other : reads_) older |= other.id == burst.id && other.serial < burst.serial;
      if (!older) ready.push_back(&burst);
    }
    if (ready.empty()) return;
    chosen = ready[env_.random.range(0, static_cast<uint32_t>(ready.size() - 1))];
  }
  const uint32_t address = chosen->beat_address(chosen->beat) & ~(kBusBytes - 1);
  uint8_t bytes[kBusBytes];
  read(address, bytes, kBusBytes);
  for (unsigned word = 0; word < 4; ++word) {
    rdata_[word] = 0;
    for (unsigned i = 0; i < 4; ++i) rdata_[word] |= static_cast<uint32_t>(bytes[4 * word + i]) << (8 * i);
  }
  rvalid_ = true;
  r_serial_ = chosen->serial;
  rid_ = chosen->id;
  rresp_ = chosen->resp;
  rlast_ = chosen->beat + 1 == chosen->beats;
}

// Ports

void AxiDram::edge(const Vfm_dut &dut) {
  if (env_.reset) {
    if (env_.reset_length > 1 && (dut.o_axi_awvalid || dut.o_axi_wvalid || dut.o_axi_arvalid)) {
      env_.error(format("AXI valid high during reset (aw %u w %u ar %u)", dut.o_axi_awvalid, dut.o_axi_wvalid,
                        dut.o_axi_arvalid));
    }
    if (reads_.size() + writes_outstanding() > 0) ++cover["reset_with_outstanding"];
    clear_channels();
    return;
  }
  ++cycles_out_of_reset_;

  if ((!dut.o_axi_bready || !dut.o_axi_rready) && !ready_rule_reported_) {
    env_.error(format("bready %u rready %u, both must stay high", dut.o_axi_bready, dut.o_axi_rready));
    ready_rule_reported_ = true;
  }

  const Address aw{dut.o_axi_awid,    dut.o_axi_awaddr,  dut.o_axi_awlen,  dut.o_axi_awsize, dut.o_axi_awburst,
                   dut.o_axi_awlock,  dut.o_axi_awcache, dut.o_axi_awprot, dut.o_axi_awqos};
  const Address ar{dut.o_axi_arid,    dut.o_axi_araddr,  dut.o_axi_arlen,  dut.o_axi_arsize, dut.o_axi_arburst,
                   dut.o_axi_arlock,  dut.o_axi_arcache, dut.o_axi_arprot, dut.o_axi_arqos};
  Data w{};
  for (unsigned word = 0; word < 4; ++word) w.data[word] = dut.o_axi_wdata[word];
  w.strb = dut.o_axi_wstrb;
  w.last = dut.o_axi_wlast;

  check_stable(aw_held_, dut.o_axi_awvalid, aw == aw_last_, "AW");
  check_stable(w_held_, dut.o_axi_wvalid, w == w_last_, "W");
  check_stable(ar_held_, dut.o_axi_arvalid, ar == ar_last_, "AR");

  if (dut.o_axi_awvalid && !awready_) ++cover["aw_stalled"];
  if (dut.o_axi_wvalid && !wready_) ++cover["w_stalled"];
  if (dut.o_axi_arvalid && !arready_) ++cover["ar_stalled"];

  // Requests are checked against what was outstanding before this edge
  if (dut.o_axi_awvalid && awready_) accept_write_address(aw);
  if (dut.o_axi_arvalid && arready_) accept_read(ar);
  if (dut.o_axi_wvalid && wready_) accept_write_data(w);
  if (bvalid_ && dut.o_axi_bready) finish_write();
  if (rvalid_ && dut.o_axi_rready) finish_read_beat();

  aw_held_ = dut.o_axi_awvalid && !awready_;
  w_held_ = dut.o_axi_wvalid && !wready_;
  ar_held_ = dut.o_axi_arvalid && !arready_;
  aw_last_ = aw;
  w_last_ = w;
  ar_last_ = ar;
}

void AxiDram::drive(Vfm_dut &dut) {
  if (env_.reset) {
    awready_ = wready_ = arready_ = false;
    bvalid_ = rvalid_ = false;
  } else if (cycles_out_of_reset_ < ready_after_reset) {
    awready_ = wready_ = arready_ = true;
  } else {
    awready_ = !env_.random.chance(std::max(settings.aw_stall, stall_floor));
    wready_ = early_data_.size() < 4 * kMaxBeats && !env_.random.chance(std::max(settings.w_stall, stall_floor));
    arready_ = !env_.random.chance(std::max(settings.ar_stall, stall_floor));
  }
  if (!env_.reset) {
    pick_write_response();
    pick_read_beat();
  }

  dut.i_axi_awready = awready_;
  dut.i_axi_wready = wready_;
  dut.i_axi_arready = arready_;
  dut.i_axi_bvalid = bvalid_;
  dut.i_axi_bid = bvalid_ ? bid_ : 0;
  dut.i_axi_bresp = bvalid_ ? bresp_ : 0;
  dut.i_axi_rvalid = rvalid_;
  dut.i_axi_rid = rvalid_ ? rid_ : 0;
  dut.i_axi_rresp = rvalid_ ? rresp_ : 0;
  dut.i_axi_rlast = rvalid_ && rlast_;
  for (unsigned word = 0; word < 4; ++word) dut.i_axi_rdata[word] = rvalid_ ? rdata_[word] : 0;
}

}  // namespace fmh
