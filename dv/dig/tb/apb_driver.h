#pragma once

#include <cstdint>

#include "harness.h"

struct ApbResult {
  uint32_t data;
  bool error;
  uint64_t cycle;
};

class ApbDriver {
 public:
  explicit ApbDriver(Harness& harness) : h_(harness) {}

  ApbResult transfer(bool write, uint16_t addr, uint32_t data, uint8_t strobe = 0xF);
  uint32_t read(uint16_t addr);
  void write(uint16_t addr, uint32_t data);
  // the access must end with pslverr
  void write_refused(uint16_t addr, uint32_t data);

  uint64_t transfers = 0;
  // cycles the last access waited for pready after its setup
  uint64_t wait_cycles = 0;

 private:
  Harness& h_;
};
