#pragma once

#include <cstdint>
#include <cstdio>
#include <string>

#include "testbench.h"

struct ApbResult {
  uint32_t data;
  bool error;
  // cycle of the access phase that completed
  uint64_t cycle;
};

// APB4 requester on the apb_* fields, step() and cycle of a block's harness
template <typename Harness>
class ApbRequester {
 public:
  explicit ApbRequester(Harness& harness) : h_(harness) {}

  ApbResult transfer(bool write, uint16_t addr, uint32_t data, uint8_t strobe = 0xF) {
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
    wait_cycles = 0;
    do {
      h_.step();
      wait_cycles++;
      if (wait_cycles > kWaitLimit) fail("apb access to " + std::to_string(addr) + " never completed");
    } while (!h_.apb_done);

    h_.apb_sel = false;
    h_.apb_enable = false;
    transfers++;
    return ApbResult{h_.apb_rdata, h_.apb_error, h_.cycle - 1};
  }

  uint32_t read(uint16_t addr) {
    ApbResult result = transfer(false, addr, 0);
    if (result.error) {
      char text[64];
      std::snprintf(text, sizeof text, "pslverr on read of 0x%04x", addr);
      fail(text);
    }
    return result.data;
  }

  void write(uint16_t addr, uint32_t data) {
    ApbResult result = transfer(true, addr, data);
    if (result.error) {
      char text[80];
      std::snprintf(text, sizeof text, "pslverr on write of 0x%08x to 0x%04x", data, addr);
      fail(text);
    }
  }

  // the access must end with pslverr
  void write_refused(uint16_t addr, uint32_t data) {
    ApbResult result = transfer(true, addr, data);
    if (!result.error) {
      char text[80];
      std::snprintf(text, sizeof text, "write of 0x%08x to 0x%04x was not refused", data, addr);
      fail(text);
    }
  }

  uint64_t transfers = 0;
  // cycles the last access waited for pready after its setup
  uint64_t wait_cycles = 0;

 protected:
  static constexpr uint64_t kWaitLimit = 1000;

  Harness& h_;
};
