// Reference model beside the RTL: free runs for end-state checks, and lockstep
#ifndef FM_REFERENCE_H
#define FM_REFERENCE_H

#include <array>
#include <deque>
#include <functional>
#include <map>
#include <vector>

#include "fm_harness.h"
#include "fm_model.h"
#include "fm_model_elf.h"

namespace fmh {

struct CommitRecord {
  uint64_t cycle;
  unsigned hart;
  uint32_t pc;
  uint32_t insn;
  bool trap;
  bool interrupt;
  uint32_t cause;
  bool rd_we;
  unsigned rd;
  uint32_t rd_value;
};

struct StoreRecord {
  uint64_t cycle;
  unsigned hart;
  uint32_t address;
  unsigned strobe;
  uint32_t data;
};

class Reference {
 public:
  static constexpr uint64_t kStallLimit = 4000;
  static constexpr uint64_t kStoreMatchLimit = 20000;

  explicit Reference(Env &env);
  ~Reference();
  Reference(const Reference &) = delete;
  Reference &operator=(const Reference &) = delete;

  // The RTL reports commits and stores through the trace hook in this build
  static bool trace_available();

  void load(const fm::ElfImage &image);
  void write(uint32_t address, const void *data, size_t length);
  void read(uint32_t address, void *data, size_t length);
  void apb_write(uint32_t offset, uint32_t value);
  int apb_read(uint32_t offset, uint32_t &value);
  uint32_t irq_lines() const;
  bool finished(uint32_t &exit_code) const { return fm_model_finished(model_, &exit_code) != 0; }
  // False where the model cannot answer with bus errors
  bool add_error_range(uint32_t base, uint32_t size);
  // Words that harts race on by design; loads there take the RTL's value
  bool add_race_range(uint32_t base, uint32_t size);

  // Runs every started hart round robin until the test mailbox is written
  bool run(uint64_t max_steps, uint32_t &exit_code, std::string &reason);

  // Lockstep
  void commit(const CommitRecord &record);
  void store(const StoreRecord &record);
  void check();
  void finish();
  void enable_lockstep();
  bool lockstep() const { return lockstep_; }
  // Sees every commit the RTL reports in lockstep, before it is checked
  std::function<void(const CommitRecord &)> on_commit;
  uint64_t commits_checked() const { return commits_checked_; }
  uint64_t stores_checked() const { return stores_checked_; }
  uint64_t traced_commits() const { return traced_commits_; }
  // Register values the reference took from the RTL because they depend on timing
  uint64_t timed_values() const { return timed_values_; }

 private:
  struct Byte {
    uint8_t value;
    bool from_rtl;
    uint64_t cycle;
    // Commits of the hart checked when the byte arrived
    uint64_t commits;
  };

  void compare(const CommitRecord &rtl, const fm_commit_t &model);
  // Fails on every read of never-written shared memory that the last step
  // made, either at the RTL commit of that cycle or while running ahead
  void report_unwritten_reads(uint64_t cycle, bool ahead);
  void match_byte(unsigned hart, uint32_t address, uint8_t value, bool from_rtl);

  Env &env_;
  fm_model_t *model_ = nullptr;
  bool lockstep_ = false;
  std::vector<std::deque<CommitRecord>> pending_;
  std::vector<uint64_t> stalled_since_;
  std::vector<uint64_t> hart_commits_;
  std::vector<std::map<uint32_t, std::deque<Byte>>> bytes_;
  uint64_t commits_checked_ = 0;
  uint64_t stores_checked_ = 0;
  uint64_t traced_commits_ = 0;
  uint64_t timed_values_ = 0;
  uint64_t last_age_check_ = 0;

  // Where a system bus write through the DMI window lands, so that the
  // reference knows the shared memory it writes. A write that fails is
  // marked too, which only makes the record of written bytes less strict.
  uint32_t bus_address_ = 0;
  bool bus_increment_ = false;
};

// Where the DPI trace entry points deliver
void set_trace_sink(Reference *reference);

}  // namespace fmh

extern "C" {
void fm_dv_commit(unsigned hart, unsigned pc, unsigned insn, unsigned char trap, unsigned char is_irq,
                  unsigned cause, unsigned char rd_we, unsigned rd, unsigned rd_value);
void fm_dv_store(unsigned hart, unsigned address, unsigned strobe, unsigned data);
}

#endif
