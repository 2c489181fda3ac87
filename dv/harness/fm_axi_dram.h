// AXI4 DRAM controller model on the block's manager port
#ifndef FM_AXI_DRAM_H
#define FM_AXI_DRAM_H

#include <array>
#include <deque>
#include <map>
#include <memory>
#include <unordered_map>
#include <vector>

#include "fm_harness.h"

namespace fmh {

enum AxiResp : uint8_t { kAxiOkay = 0, kAxiExOkay = 1, kAxiSlvErr = 2, kAxiDecErr = 3 };

struct AxiSettings {
  unsigned latency_min = 4;
  unsigned latency_max = 40;
  // Chance per cycle that a ready is low, or that a response that could go
  // out is held back
  double aw_stall = 0.0;
  double w_stall = 0.0;
  double ar_stall = 0.0;
  double b_gap = 0.0;
  double r_gap = 0.0;
  bool interleave = true;
  // Responses leave in the order of their address handshakes, each burst's
  // beats back to back, and a write's latency counts from its AW
  bool in_order = false;

  void randomize(Random &random);
  std::string describe() const;
};

class AxiDram : public Agent {
 public:
  static constexpr unsigned kMaxOutstanding = 16;
  static constexpr unsigned kMaxBeats = 16;
  static constexpr unsigned kBusBytes = 16;
  static constexpr uint32_t kPageBytes = 4096;

  explicit AxiDram(Env &env) : Agent(env) {}

  AxiSettings settings;
  // B responses wait while set, so writes stay outstanding. The second holds
  // only the OKAY ones, so that an error response can go out first.
  bool hold_writes = false;
  bool hold_okay_writes = false;
  // AW, W and AR stay ready for this many cycles after a reset
  unsigned ready_after_reset = 0;
  // Lowest stall chance on AW, W and AR, whatever the settings say
  double stall_floor = 0.0;

  void add_error_range(uint32_t base, uint32_t size, AxiResp resp);
  const std::vector<std::array<uint32_t, 3>> &error_ranges() const { return error_ranges_; }

  // Bursts that touch the range take a latency from [latency_min,
  // latency_max] instead of the settings' one, for reads from AR and for
  // writes from the last W beat. The first matching range counts.
  void add_delay_range(uint32_t base, uint32_t size, unsigned latency_min, unsigned latency_max);
  void clear_delay_ranges() { delay_ranges_.clear(); }

  // Backdoor
  void read(uint32_t address, void *data, size_t length) const;
  void write(uint32_t address, const void *data, size_t length);
  uint32_t read32(uint32_t address) const;
  void write32(uint32_t address, uint32_t value);
  std::vector<uint32_t> pages() const;

  bool mailbox_written() const { return mailbox_written_; }
  uint32_t mailbox_value() const { return mailbox_value_; }
  void clear_mailbox();

  // Cycles of the address handshake and of the last R beat or the B
  // handshake, 0 while outstanding
  struct ReadRecord {
    uint64_t cycle;
    uint32_t address;
    unsigned beats;
    uint64_t done = 0;
  };
  const std::vector<ReadRecord> &reads_since_reset() const { return read_log_; }
  struct WriteRecord {
    uint64_t cycle;
    uint32_t address;
    unsigned beats;
    uint64_t done = 0;
  };
  const std::vector<WriteRecord> &writes_since_reset() const { return write_log_; }
  unsigned reads_outstanding() const { return static_cast<unsigned>(reads_.size()); }
  unsigned writes_outstanding() const {
    return static_cast<unsigned>(write_data_.size() + write_responses_.size());
  }
  uint64_t writes_accepted() const { return writes_accepted_; }
  uint64_t reads_accepted() const { return reads_accepted_; }
  bool idle() const { return reads_.empty() && write_data_.empty() && write_responses_.empty(); }

  std::map<std::string, uint64_t> cover;

  void edge(const Vfm_dut &dut) override;
  void drive(Vfm_dut &dut) override;

 private:
  struct Address {
    uint32_t id;
    uint32_t addr;
    uint32_t len;
    uint32_t size;
    uint32_t burst;
    uint32_t lock;
    uint32_t cache;
    uint32_t prot;
    uint32_t qos;
    bool operator==(const Address &other) const;
  };

  struct Data {
    std::array<uint32_t, 4> data;
    uint32_t strb;
    bool last;
    bool operator==(const Data &other) const;
  };

  struct Burst {
    uint32_t id = 0;
    uint32_t address = 0;
    unsigned beats = 0;
    unsigned bytes = 0;
    AxiResp resp = kAxiOkay;
    uint64_t serial = 0;
    uint64_t ready_at = 0;
    uint64_t address_cycle = 0;
    unsigned beat = 0;
    size_t log_index = 0;

    uint32_t beat_address(unsigned index) const;
    uint64_t end() const { return static_cast<uint64_t>(address & ~(bytes - 1)) + beats * bytes; }
  };

  using Page = std::array<uint8_t, kPageBytes>;

  void clear_channels();
  bool check_address(const Address &request, const char *channel);
  bool overlaps(const Burst &burst, const std::vector<const Burst *> &others) const;
  AxiResp response_for(uint32_t address, uint64_t end) const;
  // A burst of the request with its serial number and response
  Burst new_burst(const Address &request);
  unsigned latency(const Burst &burst);
  void accept_write_address(const Address &request);
  void accept_write_data(const Data &beat);
  void apply_write_beat(Burst &burst, const Data &beat);
  void accept_read(const Address &request);
  void finish_write();
  void finish_read_beat();
  void pick_write_response();
  void pick_read_beat();
  std::vector<const Burst *> outstanding_writes() const;
  std::vector<const Burst *> outstanding_reads() const;
  void check_stable(bool held, bool valid, bool same, const char *channel);

  std::unordered_map<uint32_t, std::unique_ptr<Page>> memory_;
  std::vector<std::array<uint32_t, 3>> error_ranges_;
  std::vector<std::array<uint32_t, 4>> delay_ranges_;

  std::vector<Burst> reads_;
  std::deque<Burst> write_data_;
  std::vector<Burst> write_responses_;
  std::deque<Data> early_data_;
  uint64_t serial_ = 0;
  uint64_t reads_accepted_ = 0;
  uint64_t writes_accepted_ = 0;
  std::vector<ReadRecord> read_log_;
  std::vector<WriteRecord> write_log_;
  unsigned cycles_out_of_reset_ = 0;

  bool mailbox_written_ = false;
  uint32_t mailbox_value_ = 0;

  // Inputs driven this cycle
  bool awready_ = false;
  bool wready_ = false;
  bool arready_ = false;
  bool bvalid_ = false;
  uint64_t b_serial_ = 0;
  uint32_t bid_ = 0;
  uint32_t bresp_ = 0;
  bool rvalid_ = false;
  uint64_t r_serial_ = 0;
  uint32_t rid_ = 0;
  uint32_t rresp_ = 0;
  bool rlast_ = false;
  std::array<uint32_t, 4> rdata_{};
  uint64_t r_active_serial_ = 0;
  bool r_active_ = false;

  // Payloads offered without ready in the last cycle
  bool aw_held_ = false;
  bool w_held_ = false;
  bool ar_held_ = false;
  Address aw_last_{};
  Data w_last_{};
  Address ar_last_{};
  bool ready_rule_reported_ = false;
};

}  // namespace fmh

#endif
