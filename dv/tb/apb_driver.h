#pragma once

#include <cstdint>
#include <vector>

#include "fc_model.h"
#include "harness.h"
#include "tb_regs.h"

struct ApbResult {
  uint32_t data;
  bool error;
};

class ApbDriver {
 public:
  explicit ApbDriver(Harness& harness) : h_(harness) {}

  ApbResult transfer(bool write, uint16_t addr, uint32_t data, uint8_t strobe = 0xF);
  uint32_t read(uint16_t addr);
  void write(uint16_t addr, uint32_t data);
  // expects the access to be refused
  void write_refused(uint16_t addr, uint32_t data);

  // table rows equal to the bank already held are skipped
  void write_bank(uint16_t window, const fc::Bank& bank, const fc::Bank& held);
  void load_table(bool active_bank, const std::vector<std::pair<uint32_t, uint64_t>>& entries);
  void arm_switch(uint64_t time, uint32_t flags, uint32_t number);
  std::vector<uint32_t> snapshot_counters();
  std::vector<uint32_t> snapshot_links(uint16_t base, int count);

  uint64_t transfers = 0;

 private:
  Harness& h_;
};
