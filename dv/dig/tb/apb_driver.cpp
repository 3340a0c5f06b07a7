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
  wait_cycles = 0;
  do {
    h_.step();
    wait_cycles++;
    if (wait_cycles > 1000) fail("apb access to " + std::to_string(addr) + " never completed");
  } while (!h_.apb_done);

  h_.apb_sel = false;
  h_.apb_enable = false;
  transfers++;
  return ApbResult{h_.apb_rdata, h_.apb_error, h_.cycle - 1};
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
    std::snprintf(text, sizeof text, "write of 0x%08x to 0x%04x was not refused", data, addr);
    fail(text);
  }
}
