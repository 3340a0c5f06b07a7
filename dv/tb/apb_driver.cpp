#include "apb_driver.h"

#include <cstdio>

ApbResult ApbDriver::transfer(bool write, uint16_t addr, uint32_t data, uint8_t strobe) {
  // setup phase
  h_.apb_sel = true;
  h_.apb_enable = false;
  h_.apb_write = write;
  h_.apb_addr = addr;
  h_.apb_wdata = write ? data : 0;
  h_.apb_strb = write ? strobe : 0;
  h_.step();

  // access phase until pready
  h_.apb_enable = true;
  do {
    h_.step();
  } while (!h_.apb_done);

  h_.apb_sel = false;
  h_.apb_enable = false;
  transfers++;
  return ApbResult{h_.apb_rdata, h_.apb_error};
}

uint32_t ApbDriver::read(uint16_t addr) {
  ApbResult result = transfer(false, addr, 0);
  if (result.error) {
    char text[64];
    std::snprintf(text, sizeof text, "pslverr on read of 0x%04x", addr);
    fail(text);
  }
  return result.data;
}

void ApbDriver::write(uint16_t addr, uint32_t data) {
  ApbResult result = transfer(true, addr, data);
  if (result.error) {
    char text[80];
    std::snprintf(text, sizeof text, "pslverr on write of 0x%08x to 0x%04x", data, addr);
    fail(text);
  }
}

void ApbDriver::write_refused(uint16_t addr, uint32_t data) {
  ApbResult result = transfer(true, addr, data);
  if (!result.error) {
    char text[80];
    std::snprintf(text, sizeof text, "write to 0x%04x was not refused", addr);
    fail(text);
  }
}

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
