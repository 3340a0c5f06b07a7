#pragma once

#include <cstdint>
#include <utility>
#include <vector>

#include "apb_requester.h"
#include "fc_model.h"
#include "harness.h"
#include "tb_regs.h"

class ApbDriver : public ApbRequester<Harness> {
 public:
  using ApbRequester::ApbRequester;

  // table rows equal to the bank already held are skipped
  void write_bank(uint16_t window, const fc::Bank& bank, const fc::Bank& held);
  void load_table(bool active_bank, const std::vector<std::pair<uint32_t, uint64_t>>& entries);
  void arm_switch(uint64_t time, uint32_t flags, uint32_t number);
  std::vector<uint32_t> snapshot_counters();
  std::vector<uint32_t> snapshot_links(uint16_t base, int count);
};
