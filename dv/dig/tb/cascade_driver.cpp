#include "cascade_driver.h"

#include <algorithm>

void CascadeDriver::start(int64_t upstream_time) {
  running_ = true;
  need_first_ = true;
  first_done_ = false;
  presenting_ = false;
  last_sent_ = upstream_time;
  next_heartbeat_ = upstream_time;
}

bool CascadeDriver::drive(int64_t local_time, std::mt19937_64& rng) {
  if (presenting_) return true;
  if (!running_) return false;
  if (gap_fraction > 0 && std::uniform_real_distribution<double>(0, 1)(rng) < gap_fraction)
    return false;

  int64_t now = local_time + offset;
  int64_t horizon = now - latency;

  if (!injected_.empty()) {
    data_ = injected_.front();
    injected_.pop_front();
    presented_heartbeat_ = false;
    presented_injected_ = true;
    presenting_ = true;
    return true;
  }

  // heartbeat at the lowest time still to come
  bool due = need_first_ || next_heartbeat_ <= now;
  if (due) {
    int64_t value = horizon;
    if (!queue_.empty()) value = std::min(value, queue_.front().time);
    value = std::max(value, last_sent_);
    data_ = beat::heartbeat(static_cast<uint64_t>(value));
    presented_time_ = value;
    presented_heartbeat_ = true;
    presented_injected_ = false;
    presenting_ = true;
    need_first_ = false;
    next_heartbeat_ = (first_done_ ? next_heartbeat_ : now) + heartbeat_period;
    if (next_heartbeat_ <= now) next_heartbeat_ = now + heartbeat_period;
    first_done_ = true;
    return true;
  }
  if (!queue_.empty() && queue_.front().time <= horizon) {
    const CascadeSingle& single = queue_.front();
    data_ = beat::single(static_cast<uint64_t>(single.time), single.local, single.energy,
                         single.pileup);
    presented_time_ = std::max(single.time, last_sent_);
    presented_heartbeat_ = false;
    presented_injected_ = false;
    presenting_ = true;
    queue_.pop_front();
    return true;
  }
  return false;
}

void CascadeDriver::accepted(uint64_t cycle) {
  log.push_back(CascadeRecord{cycle, data_});
  presenting_ = false;
  if (presented_injected_) return;
  last_sent_ = presented_time_;
  if (presented_heartbeat_)
    sent_heartbeats++;
  else
    sent_singles++;
}
