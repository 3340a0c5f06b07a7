#include "link_sink.h"

#include <cstdio>

#include "harness.h"

void LinkChecker::restart() {
  reference_ = false;
  seen_heartbeat_ = false;
  holding_ = false;
  held_across_rise_ = false;
  cycles_since_ = 0;
  not_ready_since_ = 0;
}

void LinkChecker::new_reference() {
  if (!holding_) {
    restart();
    return;
  }
  held_across_rise_ = true;
  cycles_since_ = 0;
  not_ready_since_ = 0;
}

void LinkChecker::violation(uint64_t cycle, uint64_t data, const std::string& what) {
  char text[128];
  std::snprintf(text, sizeof text, "link contract at cycle %llu, beat 0x%016llx: ",
                static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(data));
  fail(text + what);
}

void LinkChecker::cycle(uint64_t cycle, bool valid, bool ready, uint64_t data) {
  // a presented beat stays until it is taken
  if (holding_) {
    if (!valid) violation(cycle, held_data_, "tvalid dropped before the beat was taken");
    if (data != held_data_) violation(cycle, data, "tdata changed while held");
  }
  holding_ = valid && !ready;
  held_data_ = data;

  // heartbeats are only owed while the schedule runs, and the count starts when it does
  if (check_spacing) {
    cycles_since_++;
    if (!ready) not_ready_since_++;
  } else {
    cycles_since_ = 0;
    not_ready_since_ = 0;
  }
  if (valid && ready) check_beat(cycle, data);

  // a heartbeat that is overdue without enough back-pressure to excuse it
  if (check_spacing && cycles_since_ > 16 &&
      cycles_since_ > heartbeat_interval + not_ready_since_ + 1) {
    char text[96];
    std::snprintf(text, sizeof text, "no heartbeat for %llu cycles with %llu not ready",
                  static_cast<unsigned long long>(cycles_since_),
                  static_cast<unsigned long long>(not_ready_since_));
    violation(cycle, data, text);
  }
}

void LinkChecker::check_beat(uint64_t cycle, uint64_t data) {
  beats++;
  bool old_reference = held_across_rise_;
  held_across_rise_ = false;
  unsigned kind = beat::kind(data);
  if (kind >= beat::kReserved2) violation(cycle, data, "reserved beat kind");

  if (kind == beat::kHeartbeat) {
    if (beat::heartbeat_reserved(data)) violation(cycle, data, "heartbeat reserved bits set");
    uint64_t time = beat::heartbeat_time(data);
    if (reference_) {
      int64_t step = beat::diff48(time, last_time_);
      if (step < 0) violation(cycle, data, "heartbeat below the previous beat");
      if (step >= (int64_t{1} << 14)) violation(cycle, data, "heartbeat a forward jump of 2^14 LSB or more");
    }
    if (seen_heartbeat_ && check_spacing) {
      if (cycles_since_ > max_spacing) max_spacing = cycles_since_;
      int64_t heartbeat_step = beat::diff48(time, last_heartbeat_time_);
      if (heartbeat_step > max_heartbeat_step) max_heartbeat_step = heartbeat_step;
      if (cycles_since_ > 16) late_heartbeats++;
      if (not_ready_since_ * 10 <= cycles_since_ && cycles_since_ > max_spacing_ready)
        max_spacing_ready = cycles_since_;
    }
    reference_ = true;
    seen_heartbeat_ = true;
    cycles_since_ = 0;
    not_ready_since_ = 0;
    last_time_ = time;
    last_heartbeat_time_ = time;
    heartbeats++;
    log.push_back(LinkRecord{cycle, data, true, time});
    if (old_reference) restart();
    return;
  }

  if (!reference_) violation(cycle, data, "single before the first heartbeat");
  if (beat::reserved_bit(data)) violation(cycle, data, "single reserved bit set");
  int64_t step = beat::diff37(beat::low_time(data), last_time_);
  if (step < 0) violation(cycle, data, "single below the previous beat");
  if (step >= (int64_t{1} << 14)) violation(cycle, data, "single a forward jump of 2^14 LSB or more");
  last_time_ = (last_time_ + static_cast<uint64_t>(step)) & beat::kTimeMask;
  singles++;
  log.push_back(LinkRecord{cycle, data, false, last_time_});
  if (old_reference) restart();
}

void LinkChecker::finish(uint64_t cycle) {
  if (holding_) violation(cycle, held_data_, "beat still held at the end of the test");
}

bool LinkSink::ready(uint64_t cycle, std::mt19937_64& rng) {
  cycles++;
  bool value = true;
  for (const auto& [from, until] : stalls) {
    if (cycle >= from && cycle < until) value = false;
  }
  if (value) {
    switch (mode) {
      case Mode::kAlways:
        break;
      case Mode::kRandom:
        value = std::uniform_real_distribution<double>(0, 1)(rng) < fraction;
        break;
      case Mode::kBounded:
        if (phase_ == 0) low_slot_ = static_cast<unsigned>(rng() % period);
        value = phase_ != low_slot_;
        phase_ = (phase_ + 1) % period;
        break;
    }
  }
  if (value) ready_cycles++;
  return value;
}
