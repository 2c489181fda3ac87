// Address map and backing memory of the block
#include <cstring>

#include "fm_model_system.h"

namespace fm {

namespace {
constexpr uint32_t kPageBytes = 4096;
}

System::System(const fm_model_config_t &model_config) : config(model_config) {
  clusters.resize(config.clusters);
  for (unsigned c = 0; c < config.clusters; ++c) {
    clusters[c].tcdm.assign(config.tcdm_bytes, 0);
    clusters[c].written.assign(config.tcdm_bytes, false);
    clusters[c].event_status.assign(config.cores_per_cluster, 0);
    clusters[c].event_mask.assign(config.cores_per_cluster, 0);
    clusters[c].event_irq_mask.assign(config.cores_per_cluster, 0);
    clusters[c].staging.assign(config.cores_per_cluster, DmaDescriptor{});
    clusters[c].descriptor_status.fill(kDmaDone);
  }
  l2.assign(config.l2_bytes, 0);
  for (unsigned c = 0; c < config.clusters; ++c) {
    for (unsigned k = 0; k < config.cores_per_cluster; ++k) {
      const unsigned id = c * config.cores_per_cluster + k;
      harts.push_back(std::make_unique<Hart>(*this, id, c, k));
      harts.back()->reset(config.boot_address);
    }
  }
  boot_address = config.boot_address;
}

uint8_t *System::locate(uint32_t address, size_t length, bool allocate) {
  const uint64_t end = static_cast<uint64_t>(address) + length;
  if (address >= kDramBase) {
    if (end > 0x100000000ull) return nullptr;
    const uint32_t page = address / kPageBytes;
    if ((end - 1) / kPageBytes != page) return nullptr;
    auto found = dram_pages_.find(page);
    if (found == dram_pages_.end()) {
      static uint8_t zero_page[kPageBytes];
      if (!allocate) {
        std::memset(zero_page, 0, sizeof(zero_page));
        return zero_page + (address % kPageBytes);
      }
      auto storage = std::make_unique<uint8_t[]>(kPageBytes);
      std::memset(storage.get(), 0, kPageBytes);
      found = dram_pages_.emplace(page, std::move(storage)).first;
    }
    return found->second.get() + (address % kPageBytes);
  }
  if (address >= kL2Base && end <= static_cast<uint64_t>(kL2Base) + l2.size()) {
    return l2.data() + (address - kL2Base);
  }
  if (address >= kTcdmBase && address < kL2Base) {
    const uint32_t cluster = (address - kTcdmBase) / kTcdmStride;
    const uint32_t offset = (address - kTcdmBase) % kTcdmStride;
    if (cluster < clusters.size() && offset + length <= clusters[cluster].tcdm.size()) {
      return clusters[cluster].tcdm.data() + offset;
    }
  }
  return nullptr;
}

bool System::read_raw(uint32_t address, uint8_t *data, size_t length) {
  for (size_t i = 0; i < length; ++i) {
    const uint8_t *byte = locate(address + static_cast<uint32_t>(i), 1, false);
    if (!byte) return false;
    data[i] = *byte;
  }
  return true;
}

bool System::write_raw(uint32_t address, const uint8_t *data, size_t length) {
  for (size_t i = 0; i < length; ++i) {
    uint8_t *byte = locate(address + static_cast<uint32_t>(i), 1, true);
    if (!byte) return false;
    *byte = data[i];
  }
  write_notify(address, length);
  return true;
}

std::vector<bool> *System::written_flags(uint32_t address, size_t length, uint32_t &offset) {
  if (address < kTcdmBase || address >= kL2Base) return nullptr;
  const uint32_t cluster = (address - kTcdmBase) / kTcdmStride;
  offset = (address - kTcdmBase) % kTcdmStride;
  if (cluster >= clusters.size() || offset + length > clusters[cluster].tcdm.size()) return nullptr;
  return &clusters[cluster].written;
}

void System::mark_written(uint32_t address, size_t length) {
  for (size_t i = 0; i < length; ++i) {
    uint32_t offset = 0;
    std::vector<bool> *written = written_flags(address + static_cast<uint32_t>(i), 1, offset);
    if (written) (*written)[offset] = true;
  }
}

// One record per access, at its first byte that was never written
void System::check_written(uint32_t address, size_t length, unsigned hart, uint32_t pc, fm_master_t master) {
  constexpr size_t kQueueLimit = 64;
  for (size_t i = 0; i < length; ++i) {
    const uint32_t byte = address + static_cast<uint32_t>(i);
    uint32_t offset = 0;
    const std::vector<bool> *written = written_flags(byte, 1, offset);
    if (!written || (*written)[offset]) continue;
    if (unwritten_reads.size() < kQueueLimit) unwritten_reads.push_back(fm_unwritten_read_t{byte, hart, pc, master});
    return;
  }
}

void System::write_notify(uint32_t address, size_t length) {
  mark_written(address, length);
  for (auto &hart : harts) {
    for (uint32_t word = address & ~3u; word < address + length; word += 4) hart->clear_reservation_if(word);
  }
}

void System::add_error_range(uint32_t base, uint32_t size) {
  error_ranges_.emplace_back(base, static_cast<uint64_t>(base) + size);
}

bool System::error_response(uint32_t address, unsigned size) const {
  const uint64_t end = static_cast<uint64_t>(address) + size;
  for (const auto &range : error_ranges_) {
    if (address < range.second && end > range.first) return true;
  }
  return false;
}

void System::add_race_range(uint32_t base, uint32_t size) {
  race_ranges_.emplace_back(base, static_cast<uint64_t>(base) + size);
}

bool System::in_race_range(uint32_t address, unsigned size) const {
  const uint64_t end = static_cast<uint64_t>(address) + size;
  for (const auto &range : race_ranges_) {
    if (address < range.second && end > range.first) return true;
  }
  return false;
}

bool System::is_local_tcdm(const Hart &hart, uint32_t address, unsigned size) const {
  const uint32_t base = kTcdmBase + hart.cluster() * kTcdmStride;
  return address >= base && static_cast<uint64_t>(address) + size <= static_cast<uint64_t>(base) + config.tcdm_bytes;
}

bool System::fetch16(Hart &, uint32_t address, uint16_t &value) {
  const bool fetchable = address >= kDramBase ||
                         (address >= kL2Base && address + 2 <= kL2Base + config.l2_bytes);
  if (!fetchable || error_response(address, 2)) return false;
  const uint8_t *bytes = locate(address, 2, false);
  if (!bytes) return false;
  value = static_cast<uint16_t>(bytes[0] | (bytes[1] << 8));
  return true;
}

bool System::load(Hart &hart, uint32_t address, unsigned size, uint32_t &value, fm_master_t master) {
  if (error_response(address, size)) return false;
  if (in_periph(address)) {
    if (size != 4) return false;
    return periph_read(hart, address - kPeriphBase, value);
  }
  const uint8_t *bytes = locate(address, size, false);
  if (!bytes) return false;
  check_written(address, size, hart.id(), hart.pc(), master);
  value = 0;
  for (unsigned i = 0; i < size; ++i) value |= static_cast<uint32_t>(bytes[i]) << (8 * i);
  return true;
}

bool System::store(Hart &hart, uint32_t address, unsigned size, uint32_t value) {
  if (in_periph(address)) {
    if (size != 4) return false;
    return periph_write(hart, address - kPeriphBase, value);
  }
  uint8_t *bytes = locate(address, size, true);
  if (!bytes) return false;
  for (unsigned i = 0; i < size; ++i) bytes[i] = static_cast<uint8_t>(value >> (8 * i));
  write_notify(address, size);
  if (address == kTestMailbox && size == 4 && (value & 1)) {
    finished = true;
    exit_code = value >> 1;
  }
  return true;
}

bool System::amo(Hart &hart, uint32_t address, AmoOp op, uint32_t operand, uint32_t &old) {
  const bool tcdm = address >= kTcdmBase && address < kL2Base;
  if (!tcdm) return false;
  uint8_t *bytes = locate(address, 4, false);
  if (!bytes) return false;
  check_written(address, 4, hart.id(), hart.pc(), FM_MASTER_CORE);
  std::memcpy(&old, bytes, 4);
  if (op == AmoOp::kLr) return is_local_tcdm(hart, address, 4);
  uint32_t result = old;
  const int32_t a = static_cast<int32_t>(old);
  const int32_t b = static_cast<int32_t>(operand);
  switch (op) {
    case AmoOp::kSwap:
      result = operand;
      break;
    case AmoOp::kAdd:
      result = old + operand;
      break;
    case AmoOp::kXor:
      result = old ^ operand;
      break;
    case AmoOp::kAnd:
      result = old & operand;
      break;
    case AmoOp::kOr:
      result = old | operand;
      break;
    case AmoOp::kMin:
      result = static_cast<uint32_t>(a < b ? a : b);
      break;
    case AmoOp::kMax:
      result = static_cast<uint32_t>(a > b ? a : b);
      break;
    case AmoOp::kMinu:
      result = old < operand ? old : operand;
      break;
    case AmoOp::kMaxu:
      result = old > operand ? old : operand;
      break;
    default:
      break;
  }
  std::memcpy(bytes, &result, 4);
  write_notify(address, 4);
  return true;
}

}  // namespace fm
