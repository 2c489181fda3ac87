// Block state shared by the hart, vector and peripheral models
#ifndef FM_MODEL_SYSTEM_H
#define FM_MODEL_SYSTEM_H

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <unordered_map>
#include <vector>

#include "fm_model.h"

namespace fm {

// Address map
constexpr uint32_t kTcdmBase = 0x10000000u;
constexpr uint32_t kTcdmStride = 0x01000000u;
constexpr uint32_t kL2Base = 0x1C000000u;
constexpr uint32_t kPeriphBase = 0x1F000000u;
constexpr uint32_t kPeriphSize = 0x00010000u;
constexpr uint32_t kDramBase = 0x80000000u;

constexpr bool in_periph(uint32_t address) {
  return address >= kPeriphBase && address < kPeriphBase + kPeriphSize;
}

// Test mailbox in DRAM, watched by the runner and the harness
constexpr uint32_t kTestMailbox = 0x90000000u;

// Exception causes
enum Cause : uint32_t {
  kFetchMisaligned = 0,
  kFetchAccess = 1,
  kIllegal = 2,
  kBreakpoint = 3,
  kLoadMisaligned = 4,
  kLoadAccess = 5,
  kStoreMisaligned = 6,
  kStoreAccess = 7,
  kEcallU = 8,
  kEcallM = 11,
};

constexpr uint32_t kInterruptFlag = 0x80000000u;

enum Priv : uint32_t { kPrivU = 0, kPrivM = 3 };

enum class AccessKind { kFetch, kLoad, kStore, kAmo };

enum class AmoOp { kNone, kLr, kSc, kSwap, kAdd, kXor, kAnd, kOr, kMin, kMax, kMinu, kMaxu };

// A trap raised while executing one instruction. An illegal instruction
// leaves its own bits in mtval.
struct Trap {
  uint32_t cause;
  uint32_t tval;
};

// A load that cannot complete yet, such as an event wait. The instruction runs again later.
struct Stall {};

class System;

class Hart {
 public:
  Hart(System &system, unsigned id, unsigned cluster, unsigned core);

  void reset(uint32_t pc);
  fm_step_status_t step(fm_commit_t &commit);
  void set_interrupt(unsigned bit, bool level);
  bool csr_read(unsigned csr, uint32_t &value);

  unsigned id() const { return id_; }
  unsigned cluster() const { return cluster_; }
  unsigned core() const { return core_; }
  uint32_t pc() const { return pc_; }
  uint32_t xreg(unsigned index) const { return x_[index & 31]; }
  void force_x(unsigned index, uint32_t value) {
    if ((index & 31) != 0) x_[index & 31] = value;
  }
  bool fetch_enable = false;
  bool hold_interrupts = false;

  // A value from the design for the next step, and the reads that take it
  void set_timed_value(uint32_t value) {
    timed_value_ = value;
    timed_value_valid_ = true;
  }
  bool timed_value_is(uint32_t value) const { return timed_value_valid_ && timed_value_ == value; }
  uint32_t timed(uint32_t model_value, uint32_t bits);

 private:
  friend class VectorUnit;

  // Scalar execution
  fm_step_status_t step_once(fm_commit_t &commit);
  uint32_t fetch(uint32_t &length);
  void execute(uint32_t insn, uint32_t length, fm_commit_t &commit);
  void execute_compressed(uint32_t insn, fm_commit_t &commit);
  void execute_system(uint32_t insn, fm_commit_t &commit);
  void execute_amo(uint32_t insn, fm_commit_t &commit);
  static bool timed_csr(unsigned csr);
  void write_x(unsigned rd, uint32_t value, fm_commit_t &commit);

  // Traps
  void take_trap(uint32_t cause, uint32_t tval, uint32_t epc);
  int pending_interrupt() const;
  uint32_t mip() const;

  // Memory through PMP and the address map
  uint32_t load(uint32_t address, unsigned size, bool sign);
  void store(uint32_t address, unsigned size, uint32_t value, fm_commit_t &commit);
  uint32_t amo(uint32_t address, AmoOp op, uint32_t operand, fm_commit_t &commit);
  bool pmp_allows(uint32_t address, unsigned size, AccessKind kind, uint32_t priv) const;
  uint32_t data_priv() const;

  // CSRs
  bool csr_write(unsigned csr, uint32_t value);
  bool csr_accessible(unsigned csr, bool write) const;
  void pmp_write_cfg(unsigned index, uint32_t value);
  void pmp_write_addr(unsigned index, uint32_t value);

  System &system_;
  unsigned id_;
  unsigned cluster_;
  unsigned core_;

  std::array<uint32_t, 32> x_{};
  uint32_t pc_ = 0;
  uint32_t next_pc_ = 0;
  uint32_t priv_ = kPrivM;

  uint32_t mstatus_ = 0;
  uint32_t mie_ = 0;
  bool external_line_ = false;
  bool posted_store_irq_ = false;
  uint32_t mtvec_ = 0;
  uint32_t mscratch_ = 0;
  uint32_t mepc_ = 0;
  uint32_t mcause_ = 0;
  uint32_t mtval_ = 0;
  uint32_t mcounteren_ = 0;
  uint32_t mcountinhibit_ = 0;
  uint64_t mcycle_ = 0;
  uint64_t minstret_ = 0;
  uint32_t counters_written_ = 0;
  std::array<uint8_t, 4> pmpcfg_{};
  std::array<uint32_t, 4> pmpaddr_{};

  bool timed_value_valid_ = false;
  uint32_t timed_value_ = 0;
  bool timed_used_ = false;
  bool wfi_waiting_ = false;

  // LR/SC reservation, one word per hart
  bool reservation_valid_ = false;
  uint32_t reservation_address_ = 0;

 public:
  // Vector state, element bytes in little-endian order per register
  std::vector<uint8_t> vregs;
  uint32_t vl = 0;
  uint32_t vtype = 0x80000000u;
  uint32_t vstart = 0;
  uint32_t vxrm = 0;
  uint32_t vxsat = 0;

  void clear_reservation_if(uint32_t address);

  // Interfaces used by the vector unit
  uint32_t vector_load(uint32_t address, unsigned size);
  void vector_store(uint32_t address, unsigned size, uint32_t value, fm_commit_t &commit);
  uint32_t x(unsigned index) const { return x_[index & 31]; }
  void set_x(unsigned rd, uint32_t value, fm_commit_t &commit) { write_x(rd, value, commit); }
  void mark_vector_dirty();
};

struct DmaDescriptor {
  uint32_t source = 0;
  uint32_t destination = 0;
  uint32_t length = 0;
  uint32_t source_stride1 = 0;
  uint32_t destination_stride1 = 0;
  uint32_t count1 = 0;
  uint32_t source_stride2 = 0;
  uint32_t destination_stride2 = 0;
  uint32_t count2 = 0;
  uint32_t id = 0;
  unsigned hart = 0;
};

enum DmaStatus : uint32_t { kDmaPending = 0, kDmaDone = 1, kDmaError = 2, kDmaAborted = 3 };

constexpr unsigned kDmaQueueDepth = 8;
constexpr unsigned kBarriers = 8;

// Event status bits
constexpr unsigned kEventDma = 8;
constexpr unsigned kEventDoorbell = 9;
constexpr unsigned kEventSoftware = 10;
constexpr unsigned kEventBusError = 11;
constexpr uint32_t kTimedEvents = 1u << kEventDma | 1u << kEventDoorbell | 1u << kEventBusError;

// Per-cluster peripherals: event and barrier unit, DMA, host-facing state
struct Cluster {
  std::vector<uint8_t> tcdm;
  std::vector<bool> written;

  // Event and barrier unit, per core where banked
  std::vector<uint32_t> event_status;
  std::vector<uint32_t> event_mask;
  std::vector<uint32_t> event_irq_mask;
  std::array<uint32_t, kBarriers> barrier_mask{};
  std::array<uint32_t, kBarriers> barrier_arrived{};
  uint32_t doorbell = 0;

  // Host registers of this cluster
  uint32_t irq_status = 0;
  uint32_t irq_mask = 0;

  // DMA: staged descriptors per core, queue in push order
  std::vector<DmaDescriptor> staging;
  std::deque<DmaDescriptor> queue;
  std::array<uint32_t, kDmaQueueDepth> descriptor_status{};
  uint32_t next_id = 0;

  // Instruction cache control
  uint32_t icache_flushes = 0;
};

class System {
 public:
  explicit System(const fm_model_config_t &config);

  const fm_model_config_t config;
  bool atomics = true;
  std::vector<std::unique_ptr<Hart>> harts;
  std::vector<Cluster> clusters;
  std::vector<uint8_t> l2;

  // Test end: a store of (code << 1) | 1 to the mailbox word
  bool finished = false;
  uint32_t exit_code = 0;

  // Raw memory without side effects, false outside backed memory
  bool read_raw(uint32_t address, uint8_t *data, size_t length);
  bool write_raw(uint32_t address, const uint8_t *data, size_t length);

  // Bus accesses from a hart, false for an access fault
  bool fetch16(Hart &hart, uint32_t address, uint16_t &value);
  bool load(Hart &hart, uint32_t address, unsigned size, uint32_t &value,
            fm_master_t master = FM_MASTER_CORE);
  bool store(Hart &hart, uint32_t address, unsigned size, uint32_t value);
  bool amo(Hart &hart, uint32_t address, AmoOp op, uint32_t operand, uint32_t &old);
  bool is_local_tcdm(const Hart &hart, uint32_t address, unsigned size) const;

  // Shared-memory bytes that some master has written, and reads of the others
  void mark_written(uint32_t address, size_t length);
  void check_written(uint32_t address, size_t length, unsigned hart, uint32_t pc, fm_master_t master);
  std::deque<fm_unwritten_read_t> unwritten_reads;

  // Ranges whose accesses get an error response, as a testbench memory model injects them
  void add_error_range(uint32_t base, uint32_t size);
  bool error_response(uint32_t address, unsigned size) const;

  // Ranges whose loads take the design's value in lockstep
  void add_race_range(uint32_t base, uint32_t size);
  bool in_race_range(uint32_t address, unsigned size) const;

  // Event unit
  void raise_event(unsigned cluster, unsigned core, unsigned bit);
  bool external_interrupt(unsigned cluster, unsigned core) const;

  // DMA completion, where an id of -1 retires the oldest descriptor
  bool dma_retire(unsigned cluster, int id);

  // Host register block
  bool apb_read(uint32_t offset, uint32_t &value);
  bool apb_write(uint32_t offset, uint32_t value);
  uint32_t boot_address = kDramBase;
  uint32_t fetch_enable = 0;
  uint32_t power_request = 0;

 private:
  uint8_t *locate(uint32_t address, size_t length, bool allocate);
  std::vector<bool> *written_flags(uint32_t address, size_t length, uint32_t &offset);
  bool periph_read(Hart &hart, uint32_t offset, uint32_t &value);
  bool periph_write(Hart &hart, uint32_t offset, uint32_t value);
  uint32_t dma_push(unsigned cluster, unsigned core);
  uint32_t dma_transfer(const DmaDescriptor &descriptor);
  void dma_complete(unsigned cluster, uint32_t id, uint32_t status);
  void barrier_arrive(unsigned cluster, unsigned core, unsigned barrier);
  void write_notify(uint32_t address, size_t length);
  bool dma_reachable(uint32_t address) const;

  std::unordered_map<uint32_t, std::unique_ptr<uint8_t[]>> dram_pages_;
  std::vector<std::pair<uint64_t, uint64_t>> error_ranges_;
  std::vector<std::pair<uint64_t, uint64_t>> race_ranges_;
};

}  // namespace fm

#endif
