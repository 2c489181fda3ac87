// Q-channel power controller and interrupt monitor, one channel and one line per cluster
#ifndef FM_POWER_H
#define FM_POWER_H

#include <array>

#include "fm_harness.h"

namespace fmh {

enum class QState { kRun, kRequest, kStopped, kExit, kDenied, kContinue };

const char *qstate_name(QState state);

class QChannel : public Agent {
 public:
  static constexpr unsigned kMaxClusters = 4;

  explicit QChannel(Env &env) : Agent(env) {}

  // Lowers QREQn. Only legal in Q_RUN.
  void request(unsigned cluster);
  // Raises QREQn. Only legal in Q_STOPPED or Q_DENIED.
  void release(unsigned cluster);

  QState state(unsigned cluster) const { return channel_[cluster].state; }
  bool active(unsigned cluster) const { return channel_[cluster].active; }
  uint64_t accepts(unsigned cluster) const { return channel_[cluster].accepts; }
  uint64_t denies(unsigned cluster) const { return channel_[cluster].denies; }
  uint64_t last_change(unsigned cluster) const { return channel_[cluster].changed_at; }

  void edge(const Vfm_dut &dut) override;
  void drive(Vfm_dut &dut) override;

 private:
  struct Channel {
    QState state = QState::kRun;
    bool qreq_n = true;
    bool active = false;
    uint64_t accepts = 0;
    uint64_t denies = 0;
    uint64_t changed_at = 0;
  };

  void enter(unsigned cluster, QState next);

  std::array<Channel, kMaxClusters> channel_{};
};

class IrqMonitor : public Agent {
 public:
  explicit IrqMonitor(Env &env) : Agent(env) {}

  // A rise on a cluster outside this mask is an error
  uint32_t allowed = 0;

  bool level(unsigned cluster) const { return level_ >> cluster & 1; }
  uint64_t rises(unsigned cluster) const { return rises_[cluster]; }
  uint64_t falls(unsigned cluster) const { return falls_[cluster]; }
  uint64_t first_rise(unsigned cluster) const { return first_rise_[cluster]; }

  void edge(const Vfm_dut &dut) override;
  void drive(Vfm_dut &) override {}

 private:
  uint32_t level_ = 0;
  std::array<uint64_t, QChannel::kMaxClusters> rises_{};
  std::array<uint64_t, QChannel::kMaxClusters> falls_{};
  std::array<uint64_t, QChannel::kMaxClusters> first_rise_{};
};

}  // namespace fmh

#endif
