#pragma once

#include <cstdint>

#include "dig_model.h"

namespace beat {

using dig::kLowMask;
using dig::kTimeMask;
constexpr int64_t kLsbPerNs = 64;

enum Kind { kSingle = 0, kHeartbeat = 1, kReserved2 = 2, kReserved3 = 3 };

inline unsigned kind(uint64_t data) { return static_cast<unsigned>(data >> 62); }
inline bool pileup(uint64_t data) { return (data >> 61) & 1; }
inline unsigned reserved_bit(uint64_t data) { return (data >> 60) & 1; }
inline unsigned energy(uint64_t data) { return (data >> 48) & 0xFFF; }
inline unsigned local_index(uint64_t data) { return (data >> 37) & 0x7FF; }
inline uint64_t low_time(uint64_t data) { return data & kLowMask; }
inline uint64_t heartbeat_time(uint64_t data) { return data & kTimeMask; }
inline unsigned heartbeat_reserved(uint64_t data) { return (data >> 48) & 0x3FFF; }

inline uint64_t single(uint64_t time, unsigned local, unsigned energy, bool pileup) {
  return (uint64_t{pileup} << 61) | (uint64_t{energy & 0xFFFu} << 48) |
         (uint64_t{local & 0x7FFu} << 37) | (time & kLowMask);
}

inline uint64_t heartbeat(uint64_t time) { return (uint64_t{1} << 62) | (time & kTimeMask); }

inline int64_t diff48(uint64_t a, uint64_t b) { return dig::time_diff(a, b); }

// signed difference of a 37-bit low time and the low bits of a full time
inline int64_t diff37(uint64_t low, uint64_t full) {
  return static_cast<int64_t>(((low - full) & kLowMask) << 27) >> 27;
}

}  // namespace beat
