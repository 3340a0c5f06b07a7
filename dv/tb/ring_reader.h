#pragma once

#include <cstdint>
#include <vector>

#include "apb_driver.h"
#include "harness.h"

struct RingRecord {
  uint64_t data = 0;
  uint64_t slot_addr = 0;
  uint64_t w_cycle = 0;
  uint64_t read_cycle = 0;
  bool write_error = false;
};

class RingReader {
 public:
  RingReader(Harness& harness, ApbDriver& apb) : h_(harness), apb_(apb) {}

  void configure(uint64_t base, uint32_t size);
  // reads every published record, and frees the space unless held
  size_t poll();

  bool hold = false;
  uint64_t base = 0;
  uint32_t size = 0;
  uint32_t offset = 0;
  bool lap = false;
  uint32_t freed_offset = 0;
  bool freed_lap = false;
  std::vector<RingRecord> records;
  uint64_t last_new_cycle = 0;

 private:
  Harness& h_;
  ApbDriver& apb_;
};
