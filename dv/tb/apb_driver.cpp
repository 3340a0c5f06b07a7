#include "apb_driver.h"

void ApbDriver::write_bank(uint16_t window, const fc::Bank& bank, const fc::Bank& held) {
  write(window + regs::kBankWindow, bank.window);
  write(window + regs::kBankDelay, bank.delay);
  write(window + regs::kBankControl, bank.control);
  write(window + regs::kBankRadial, bank.radial);
  write(window + regs::kBankTofHalf, bank.tof_half);
  write(window + regs::kBankTofRecip, bank.tof_recip);
  write(window + regs::kBankTofBins, bank.tof_bins);
  write(window + regs::kBankHistPromptLo, static_cast<uint32_t>(bank.hist_prompt_base));
  write(window + regs::kBankHistPromptHi, static_cast<uint32_t>(bank.hist_prompt_base >> 32));
  write(window + regs::kBankHistDelayedLo, static_cast<uint32_t>(bank.hist_delayed_base));
  write(window + regs::kBankHistDelayedHi, static_cast<uint32_t>(bank.hist_delayed_base >> 32));
  write(window + regs::kBankStridePlane, bank.stride_plane);
  write(window + regs::kBankStrideView, bank.stride_view);
  write(window + regs::kBankStrideRadial, bank.stride_radial);
  for (int r = 0; r < 32; r++) {
    if (bank.fov[r] != held.fov[r]) write(window + regs::kBankFov + 4 * r, bank.fov[r]);
  }
  for (int k = 0; k < 127; k++) {
    if (bank.span[k] != held.span[k]) write(window + regs::kBankSpan + 4 * k, bank.span[k]);
  }
}

// entries sorted by crystal so that auto-increment covers runs of neighbours
void ApbDriver::load_table(bool active_bank,
                           const std::vector<std::pair<uint32_t, uint64_t>>& entries) {
  uint32_t bank_bit = active_bank ? regs::kTableActiveBank : 0;
  int64_t next = -1;
  for (const auto& [crystal, entry] : entries) {
    if (static_cast<int64_t>(crystal) != next) write(regs::kTableAddr, crystal | bank_bit);
    write(regs::kTableDataLo, static_cast<uint32_t>(entry));
    write(regs::kTableDataHi, static_cast<uint32_t>(entry >> 32));
    next = crystal + 1;
  }
}

void ApbDriver::arm_switch(uint64_t time, uint32_t flags, uint32_t number) {
  write(regs::kSwitchTimeLo, static_cast<uint32_t>(time));
  write(regs::kSwitchTimeHi, static_cast<uint32_t>(time >> 32) & 0xFFFF);
  write(regs::kSwitchNumber, number);
  write(regs::kSwitchArm, flags);
}

std::vector<uint32_t> ApbDriver::snapshot_counters() {
  std::vector<uint32_t> values(regs::kNumCounters);
  for (unsigned i = 0; i < regs::kNumCounters; i++) values[i] = read(regs::kCount + 4 * i);
  return values;
}

std::vector<uint32_t> ApbDriver::snapshot_links(uint16_t base, int count) {
  std::vector<uint32_t> values(count);
  for (int i = 0; i < count; i++) values[i] = read(base + 4 * i);
  return values;
}
