// Cluster peripherals (event and barrier unit, DMA, cache control) and host registers
#include "fm_model_system.h"

namespace fm {

namespace {

// Peripheral windows
constexpr uint32_t kEbpBase = 0x0000;
constexpr uint32_t kDmaBase = 0x1000;
constexpr uint32_t kIcacheBase = 0x2000;
constexpr uint32_t kWindowSize = 0x1000;

// Event and barrier unit
constexpr uint32_t kCoreId = 0x000;
constexpr uint32_t kClusterId = 0x004;
constexpr uint32_t kEventMask = 0x010;
constexpr uint32_t kEventStatus = 0x014;
constexpr uint32_t kEventIrqMask = 0x018;
constexpr uint32_t kEventWait = 0x01C;
constexpr uint32_t kSoftwareEvent = 0x020;
constexpr uint32_t kBarrierMask = 0x040;
constexpr uint32_t kBarrierArrive = 0x060;
constexpr uint32_t kHostIrq = 0x080;
constexpr uint32_t kDoorbell = 0x084;
constexpr uint32_t kActivity = 0x100;
constexpr uint32_t kActivityCounters = 11;
// Cores are units 0 to 3 and vector units 4 to 7, then DMA, cache and memory
constexpr uint32_t kActivityCoreSlots = 4;
constexpr uint32_t kActivityDma = 8;
constexpr uint32_t kEventBits = 0xFFF;

// DMA
constexpr uint32_t kDmaSource = 0x00;
constexpr uint32_t kDmaDestination = 0x04;
constexpr uint32_t kDmaLength = 0x08;
constexpr uint32_t kDmaSourceStride1 = 0x0C;
constexpr uint32_t kDmaDestinationStride1 = 0x10;
constexpr uint32_t kDmaCount1 = 0x14;
constexpr uint32_t kDmaSourceStride2 = 0x18;
constexpr uint32_t kDmaDestinationStride2 = 0x1C;
constexpr uint32_t kDmaCount2 = 0x20;
constexpr uint32_t kDmaPush = 0x24;
constexpr uint32_t kDmaStatusReg = 0x28;
constexpr uint32_t kDmaAbort = 0x2C;
constexpr uint32_t kDmaDescriptorStatus = 0x40;

// Instruction cache control
constexpr uint32_t kIcacheFlush = 0x00;
constexpr uint32_t kIcacheMisses = 0x04;

// Host registers
constexpr uint32_t kApbId = 0x000;
constexpr uint32_t kApbConfig = 0x004;
constexpr uint32_t kApbBootAddress = 0x010;
constexpr uint32_t kApbFetchEnable = 0x014;
constexpr uint32_t kApbPowerRequest = 0x018;
constexpr uint32_t kApbDoorbell = 0x020;
constexpr uint32_t kApbIrqStatus = 0x040;
constexpr uint32_t kApbIrqMask = 0x060;
constexpr uint32_t kApbQstate = 0x080;
constexpr uint32_t kBlockId = 0x464D0100u;

}  // namespace

// Event and barrier unit

void System::raise_event(unsigned cluster, unsigned core, unsigned bit) {
  clusters[cluster].event_status[core] |= 1u << bit;
}

bool System::external_interrupt(unsigned cluster, unsigned core) const {
  const Cluster &unit = clusters[cluster];
  return (unit.event_status[core] & unit.event_irq_mask[core]) != 0;
}

void System::barrier_arrive(unsigned cluster, unsigned core, unsigned barrier) {
  Cluster &unit = clusters[cluster];
  const uint32_t participants = unit.barrier_mask[barrier];
  if (!(participants & (1u << core))) return;
  unit.barrier_arrived[barrier] |= 1u << core;
  if ((unit.barrier_arrived[barrier] & participants) != participants) return;
  unit.barrier_arrived[barrier] = 0;
  for (unsigned k = 0; k < config.cores_per_cluster; ++k) {
    if (participants & (1u << k)) raise_event(cluster, k, barrier);
  }
}

// DMA

bool System::dma_reachable(uint32_t address) const {
  if (error_response(address, 4)) return false;
  if (address >= kDramBase) return true;
  if (address >= kL2Base && address + 4 <= kL2Base + config.l2_bytes) return true;
  if (address >= kTcdmBase && address < kL2Base) {
    const uint32_t cluster = (address - kTcdmBase) / kTcdmStride;
    const uint32_t offset = (address - kTcdmBase) % kTcdmStride;
    return cluster < config.clusters && offset + 4 <= config.tcdm_bytes;
  }
  return false;
}

// Moves the data of one descriptor word by word and returns its completion status
uint32_t System::dma_transfer(const DmaDescriptor &d) {
  const bool aligned = ((d.source | d.destination | d.length | d.source_stride1 | d.destination_stride1 |
                         d.source_stride2 | d.destination_stride2) & 3) == 0;
  const bool sized = d.length >= 4 && d.length <= 65532 && d.count1 >= 1 && d.count1 <= 65535 &&
                     d.count2 >= 1 && d.count2 <= 65535;
  if (!aligned || !sized) return kDmaError;

  for (uint32_t i = 0; i < d.count2; ++i) {
    for (uint32_t j = 0; j < d.count1; ++j) {
      const uint32_t source = d.source + i * d.source_stride2 + j * d.source_stride1;
      const uint32_t destination = d.destination + i * d.destination_stride2 + j * d.destination_stride1;
      for (uint32_t offset = 0; offset < d.length; offset += 4) {
        uint8_t word[4];
        if (!dma_reachable(source + offset) || !dma_reachable(destination + offset)) return kDmaError;
        check_written(source + offset, 4, d.hart, harts[d.hart]->pc(), FM_MASTER_DMA);
        read_raw(source + offset, word, 4);
        write_raw(destination + offset, word, 4);
      }
    }
  }
  return kDmaDone;
}

void System::dma_complete(unsigned cluster, uint32_t id, uint32_t status) {
  clusters[cluster].descriptor_status[id] = status;
  for (unsigned k = 0; k < config.cores_per_cluster; ++k) raise_event(cluster, k, kEventDma);
}

uint32_t System::dma_push(unsigned cluster, unsigned core) {
  Cluster &unit = clusters[cluster];
  if (unit.queue.size() >= kDmaQueueDepth) return 0xFFFFFFFFu;
  DmaDescriptor descriptor = unit.staging[core];
  descriptor.id = unit.next_id;
  descriptor.hart = cluster * config.cores_per_cluster + core;
  unit.next_id = (unit.next_id + 1) % kDmaQueueDepth;
  unit.descriptor_status[descriptor.id] = kDmaPending;
  unit.queue.push_back(descriptor);
  if (config.dma_immediate) dma_retire(cluster, -1);
  return descriptor.id;
}

bool System::dma_retire(unsigned cluster, int id) {
  if (cluster >= clusters.size()) return false;
  Cluster &unit = clusters[cluster];
  if (unit.queue.empty()) return false;
  auto selected = unit.queue.begin();
  if (id >= 0) {
    while (selected != unit.queue.end() && selected->id != static_cast<uint32_t>(id)) ++selected;
    if (selected == unit.queue.end()) return false;
  }
  const DmaDescriptor descriptor = *selected;
  unit.queue.erase(selected);
  dma_complete(cluster, descriptor.id, dma_transfer(descriptor));
  return true;
}

// Peripheral registers, seen by the cores of one cluster

bool System::periph_read(Hart &hart, uint32_t offset, uint32_t &value) {
  Cluster &unit = clusters[hart.cluster()];
  const unsigned core = hart.core();
  value = 0;

  if (offset >= kEbpBase && offset < kEbpBase + kWindowSize) {
    const uint32_t reg = offset - kEbpBase;
    if (reg >= kActivity && reg < kActivity + 4 * kActivityCounters) {
      // Counters of cores and vector units that the build lacks read zero
      const uint32_t unit = (reg - kActivity) / 4;
      const bool present = unit >= kActivityDma || unit % kActivityCoreSlots < config.cores_per_cluster;
      if (present) value = hart.timed(0, ~0u);
      return true;
    }
    if (reg >= kBarrierMask && reg < kBarrierMask + 4 * kBarriers) {
      value = unit.barrier_mask[(reg - kBarrierMask) / 4];
      return true;
    }
    if (reg >= kBarrierArrive && reg < kBarrierArrive + 4 * kBarriers) return true;
    switch (reg) {
      case kCoreId:
        value = core;
        return true;
      case kClusterId:
        value = hart.cluster();
        return true;
      case kEventMask:
        value = unit.event_mask[core];
        return true;
      case kEventStatus:
        value = hart.timed(unit.event_status[core], kTimedEvents);
        return true;
      case kEventIrqMask:
        value = unit.event_irq_mask[core];
        return true;
      case kEventWait:
        value = hart.timed(unit.event_status[core] & unit.event_mask[core], unit.event_mask[core] & kTimedEvents);
        if (value == 0) throw Stall{};
        return true;
      case kSoftwareEvent:
      case kHostIrq:
        return true;
      case kDoorbell:
        value = hart.timed(unit.doorbell, ~0u);
        return true;
      default:
        return false;
    }
  }

  if (offset >= kDmaBase && offset < kDmaBase + kWindowSize) {
    const uint32_t reg = offset - kDmaBase;
    const DmaDescriptor &staged = unit.staging[core];
    if (reg >= kDmaDescriptorStatus && reg < kDmaDescriptorStatus + 4 * kDmaQueueDepth) {
      value = unit.descriptor_status[(reg - kDmaDescriptorStatus) / 4];
      if (hart.timed_value_is(kDmaPending)) value = hart.timed(value, ~0u);
      return true;
    }
    switch (reg) {
      case kDmaSource:
        value = staged.source;
        return true;
      case kDmaDestination:
        value = staged.destination;
        return true;
      case kDmaLength:
        value = staged.length;
        return true;
      case kDmaSourceStride1:
        value = staged.source_stride1;
        return true;
      case kDmaDestinationStride1:
        value = staged.destination_stride1;
        return true;
      case kDmaCount1:
        value = staged.count1;
        return true;
      case kDmaSourceStride2:
        value = staged.source_stride2;
        return true;
      case kDmaDestinationStride2:
        value = staged.destination_stride2;
        return true;
      case kDmaCount2:
        value = staged.count2;
        return true;
      case kDmaPush:
        value = hart.timed(dma_push(hart.cluster(), core), ~0u);
        return true;
      case kDmaStatusReg: {
        const uint32_t queued = static_cast<uint32_t>(unit.queue.size());
        value = hart.timed(queued | (queued > 0 ? 1u << 8 : 0u), ~0u);
        return true;
      }
      case kDmaAbort:
        return true;
      default:
        return false;
    }
  }

  if (offset >= kIcacheBase && offset < kIcacheBase + kWindowSize) {
    const uint32_t reg = offset - kIcacheBase;
    if (reg == kIcacheFlush) return true;
    if (reg == kIcacheMisses) {
      value = hart.timed(0, ~0u);
      return true;
    }
    return false;
  }
  return false;
}

bool System::periph_write(Hart &hart, uint32_t offset, uint32_t value) {
  Cluster &unit = clusters[hart.cluster()];
  const unsigned core = hart.core();

  if (offset >= kEbpBase && offset < kEbpBase + kWindowSize) {
    const uint32_t reg = offset - kEbpBase;
    if (reg >= kActivity && reg < kActivity + 4 * kActivityCounters) return true;
    if (reg >= kBarrierMask && reg < kBarrierMask + 4 * kBarriers) {
      const unsigned barrier = (reg - kBarrierMask) / 4;
      unit.barrier_mask[barrier] = value & ((1u << config.cores_per_cluster) - 1);
      unit.barrier_arrived[barrier] = 0;
      return true;
    }
    if (reg >= kBarrierArrive && reg < kBarrierArrive + 4 * kBarriers) {
      barrier_arrive(hart.cluster(), core, (reg - kBarrierArrive) / 4);
      return true;
    }
    switch (reg) {
      case kCoreId:
      case kClusterId:
      case kEventWait:
        return true;
      case kEventMask:
        unit.event_mask[core] = value & kEventBits;
        return true;
      case kEventStatus:
        unit.event_status[core] &= ~value;
        if (unit.doorbell != 0) unit.event_status[core] |= 1u << kEventDoorbell;
        return true;
      case kEventIrqMask:
        unit.event_irq_mask[core] = value & kEventBits;
        return true;
      case kSoftwareEvent:
        for (unsigned k = 0; k < config.cores_per_cluster; ++k) {
          if (value & (1u << k)) raise_event(hart.cluster(), k, kEventSoftware);
        }
        return true;
      case kHostIrq:
        unit.irq_status |= value;
        return true;
      case kDoorbell:
        unit.doorbell &= ~value;
        return true;
      default:
        return false;
    }
  }

  if (offset >= kDmaBase && offset < kDmaBase + kWindowSize) {
    const uint32_t reg = offset - kDmaBase;
    DmaDescriptor &staged = unit.staging[core];
    if (reg >= kDmaDescriptorStatus && reg < kDmaDescriptorStatus + 4 * kDmaQueueDepth) return true;
    switch (reg) {
      case kDmaSource:
        staged.source = value;
        return true;
      case kDmaDestination:
        staged.destination = value;
        return true;
      case kDmaLength:
        staged.length = value;
        return true;
      case kDmaSourceStride1:
        staged.source_stride1 = value;
        return true;
      case kDmaDestinationStride1:
        staged.destination_stride1 = value;
        return true;
      case kDmaCount1:
        staged.count1 = value;
        return true;
      case kDmaSourceStride2:
        staged.source_stride2 = value;
        return true;
      case kDmaDestinationStride2:
        staged.destination_stride2 = value;
        return true;
      case kDmaCount2:
        staged.count2 = value;
        return true;
      case kDmaPush:
      case kDmaStatusReg:
        return true;
      case kDmaAbort:
        if (value & 1) {
          while (!unit.queue.empty()) {
            const uint32_t id = unit.queue.front().id;
            unit.queue.pop_front();
            dma_complete(hart.cluster(), id, kDmaAborted);
          }
        }
        return true;
      default:
        return false;
    }
  }

  if (offset >= kIcacheBase && offset < kIcacheBase + kWindowSize) {
    const uint32_t reg = offset - kIcacheBase;
    if (reg == kIcacheFlush) {
      ++unit.icache_flushes;
      return true;
    }
    return reg == kIcacheMisses;
  }
  return false;
}

// Host register block

bool System::apb_read(uint32_t offset, uint32_t &value) {
  offset &= 0xFFC;
  value = 0;
  const uint32_t cluster_count = config.clusters;
  if (offset >= kApbDoorbell && offset < kApbDoorbell + 0x20) return (offset - kApbDoorbell) / 4 < cluster_count;
  if (offset >= kApbIrqStatus && offset < kApbIrqStatus + 0x20) {
    const uint32_t cluster = (offset - kApbIrqStatus) / 4;
    if (cluster >= cluster_count) return false;
    value = clusters[cluster].irq_status;
    return true;
  }
  if (offset >= kApbIrqMask && offset < kApbIrqMask + 0x20) {
    const uint32_t cluster = (offset - kApbIrqMask) / 4;
    if (cluster >= cluster_count) return false;
    value = clusters[cluster].irq_mask;
    return true;
  }
  switch (offset) {
    case kApbId:
      value = kBlockId;
      return true;
    case kApbConfig: {
      const uint32_t lanes = config.vlen / 64;
      const uint32_t columns = 2;
      const uint32_t rows = config.clusters > 2 ? 2 : 1;
      value = cluster_count | (config.cores_per_cluster << 4) | (lanes << 8) | (columns << 12) | (rows << 16);
      return true;
    }
    case kApbBootAddress:
      value = boot_address;
      return true;
    case kApbFetchEnable:
      value = fetch_enable;
      return true;
    case kApbPowerRequest:
      value = power_request;
      return true;
    case kApbQstate:
      return true;
    default:
      return false;
  }
}

bool System::apb_write(uint32_t offset, uint32_t value) {
  offset &= 0xFFC;
  const uint32_t cluster_count = config.clusters;
  if (offset >= kApbDoorbell && offset < kApbDoorbell + 0x20) {
    const uint32_t cluster = (offset - kApbDoorbell) / 4;
    if (cluster >= cluster_count) return false;
    Cluster &unit = clusters[cluster];
    unit.doorbell |= value & 0xFF;
    if (unit.doorbell != 0) {
      for (unsigned k = 0; k < config.cores_per_cluster; ++k) raise_event(cluster, k, kEventDoorbell);
    }
    return true;
  }
  if (offset >= kApbIrqStatus && offset < kApbIrqStatus + 0x20) {
    const uint32_t cluster = (offset - kApbIrqStatus) / 4;
    if (cluster >= cluster_count) return false;
    clusters[cluster].irq_status &= ~value;
    return true;
  }
  if (offset >= kApbIrqMask && offset < kApbIrqMask + 0x20) {
    const uint32_t cluster = (offset - kApbIrqMask) / 4;
    if (cluster >= cluster_count) return false;
    clusters[cluster].irq_mask = value;
    return true;
  }
  switch (offset) {
    case kApbBootAddress:
      boot_address = value & ~3u;
      return true;
    case kApbFetchEnable: {
      const uint32_t started = value & ~fetch_enable;
      fetch_enable = value & ((1u << harts.size()) - 1);
      for (unsigned h = 0; h < harts.size(); ++h) {
        if (started & (1u << h)) {
          harts[h]->reset(boot_address);
          harts[h]->fetch_enable = true;
        }
      }
      return true;
    }
    case kApbPowerRequest:
      power_request = value & ((1u << cluster_count) - 1);
      return true;
    case kApbId:
    case kApbConfig:
    case kApbQstate:
      return true;
    default:
      return false;
  }
}

}  // namespace fm
