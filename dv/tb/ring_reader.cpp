#include "ring_reader.h"

#include <cstdio>

void RingReader::configure(uint64_t ring_base, uint32_t ring_size) {
  base = ring_base;
  size = ring_size;
  offset = 0;
  lap = false;
  freed_offset = 0;
  freed_lap = false;
  apb_.write(regs::kRingBaseLo, static_cast<uint32_t>(base));
  apb_.write(regs::kRingBaseHi, static_cast<uint32_t>(base >> 32));
  apb_.write(regs::kRingSize, size);
  uint32_t write = apb_.read(regs::kRingWrite);
  uint32_t read = apb_.read(regs::kRingRead);
  if (write != 0 || read != 0) fail("ring pointers not cleared by a RING_SIZE write");
}

size_t RingReader::poll() {
  uint32_t write = apb_.read(regs::kRingWrite);
  bool write_lap = (write >> 31) & 1;
  uint32_t write_offset = write & 0x7FFFFFFFu;
  if (write_offset >= size || (write_offset & 7)) {
    char text[80];
    std::snprintf(text, sizeof text, "RING_WRITE 0x%08x outside a ring of %u bytes", write, size);
    fail(text);
  }

  // the write position may lead the freed position by at most one ring
  auto position = [this](bool position_lap, uint32_t position_offset) {
    return (position_lap ? size : 0u) + position_offset;
  };
  uint32_t lead =
      (position(write_lap, write_offset) + 2 * size - position(freed_lap, freed_offset)) %
      (2 * size);
  if (lead > size) fail("ring write position overran the read pointer");

  size_t fresh = 0;
  while (offset != write_offset || lap != write_lap) {
    RingRecord record;
    record.slot_addr = base + offset;
    record.data = h_.memory.read_u64(record.slot_addr);
    record.read_cycle = h_.cycle;
    const SlotWrite* slot = h_.memory.slot(record.slot_addr);
    if (!slot) fail("published record slot was never written");
    record.w_cycle = slot->w_cycle;
    record.write_error = slot->resp != 0;
    if (!record.write_error && (((record.data >> 61) & 1) != (lap ? 1u : 0u))) {
      char text[96];
      std::snprintf(text, sizeof text, "record at ring offset 0x%x has lap bit %d, slot lap %d",
                    offset, static_cast<int>((record.data >> 61) & 1), lap ? 1 : 0);
      fail(text);
    }
    records.push_back(record);
    fresh++;
    offset += 8;
    if (offset == size) {
      offset = 0;
      lap = !lap;
    }
  }
  if (fresh) last_new_cycle = h_.cycle;
  if (!hold && (offset != freed_offset || lap != freed_lap)) {
    apb_.write(regs::kRingRead, (lap ? 0x80000000u : 0u) | offset);
    freed_offset = offset;
    freed_lap = lap;
  }
  return fresh;
}
