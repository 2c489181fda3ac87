// Q-channel power controller and interrupt monitor
#include "fm_power.h"

namespace fmh {

const char *qstate_name(QState state) {
  switch (state) {
    case QState::kRun:
      return "Q_RUN";
    case QState::kRequest:
      return "Q_REQUEST";
    case QState::kStopped:
      return "Q_STOPPED";
    case QState::kExit:
      return "Q_EXIT";
    case QState::kDenied:
      return "Q_DENIED";
    case QState::kContinue:
      return "Q_CONTINUE";
  }
  return "?";
}

void QChannel::request(unsigned cluster) {
  if (channel_[cluster].state != QState::kRun) {
    throw TestFailure(format("QREQn of cluster %u lowered in %s", cluster, qstate_name(channel_[cluster].state)));
  }
  channel_[cluster].qreq_n = false;
  enter(cluster, QState::kRequest);
}

void QChannel::release(unsigned cluster) {
  const QState state = channel_[cluster].state;
  if (state != QState::kStopped && state != QState::kDenied) {
    throw TestFailure(format("QREQn of cluster %u raised in %s", cluster, qstate_name(state)));
  }
  channel_[cluster].qreq_n = true;
  enter(cluster, state == QState::kStopped ? QState::kExit : QState::kContinue);
}

void QChannel::enter(unsigned cluster, QState next) {
  channel_[cluster].state = next;
  channel_[cluster].changed_at = env_.cycle;
}

void QChannel::edge(const Vfm_dut &dut) {
  for (unsigned c = 0; c < kBuild.clusters; ++c) {
    Channel &channel = channel_[c];
    const bool accept_n = dut.o_qaccept_n >> c & 1;
    const bool deny = dut.o_qdeny >> c & 1;
    channel.active = dut.o_qactive >> c & 1;

    if (env_.reset) {
      if (env_.reset_length > 1 && (!accept_n || deny)) {
        env_.error(format("cluster %u QACCEPTn %u QDENY %u during reset, expected Q_RUN", c, accept_n, deny));
      }
      channel.qreq_n = true;
      channel.state = QState::kRun;
      continue;
    }

    if (!accept_n && deny) {
      env_.error(format("cluster %u drives QACCEPTn low and QDENY high together in %s", c, qstate_name(channel.state)));
      continue;
    }
    switch (channel.state) {
      case QState::kRun:
        if (!accept_n || deny) env_.error(format("cluster %u left Q_RUN without a request", c));
        break;
      case QState::kRequest:
        if (!accept_n) {
          ++channel.accepts;
          enter(c, QState::kStopped);
        } else if (deny) {
          ++channel.denies;
          enter(c, QState::kDenied);
        }
        break;
      case QState::kStopped:
        if (accept_n) env_.error(format("cluster %u raised QACCEPTn while QREQn is low", c));
        break;
      case QState::kExit:
        if (accept_n) enter(c, QState::kRun);
        break;
      case QState::kDenied:
        if (!deny) env_.error(format("cluster %u dropped QDENY while QREQn is low", c));
        break;
      case QState::kContinue:
        if (!deny) enter(c, QState::kRun);
        break;
    }
  }
}

void QChannel::drive(Vfm_dut &dut) {
  uint32_t qreq_n = 0;
  for (unsigned c = 0; c < kBuild.clusters; ++c) {
    if (env_.reset || channel_[c].qreq_n) qreq_n |= 1u << c;
  }
  dut.i_qreq_n = qreq_n;
}

void IrqMonitor::edge(const Vfm_dut &dut) {
  const uint32_t lines = dut.o_irq & ((1u << kBuild.clusters) - 1);
  if (env_.reset) {
    if (env_.reset_length > 1 && lines) env_.error(format("o_irq 0x%x during reset", lines));
    level_ = 0;
    return;
  }
  for (unsigned c = 0; c < kBuild.clusters; ++c) {
    const bool now = lines >> c & 1;
    if (now && !level(c)) {
      if (!rises_[c]) first_rise_[c] = env_.cycle;
      ++rises_[c];
      if (!(allowed >> c & 1)) env_.error(format("unexpected interrupt from cluster %u", c));
    } else if (!now && level(c)) {
      ++falls_[c];
    }
  }
  level_ = lines;
}

}  // namespace fmh
