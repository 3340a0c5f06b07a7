#include "axi_memory.h"

#include <cstdio>

#include "harness.h"

namespace {

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

constexpr uint8_t kListModeId = 0x20;
constexpr uint8_t kHistWriteId = 0x21;
constexpr uint64_t kAddrMask = (uint64_t{1} << 40) - 1;

}  // namespace

void AxiMemory::clear() {
  aw_waiting_.clear();
  writes_.clear();
  reads_.clear();
  write_addresses_.clear();
  read_addresses_.clear();
  b_presenting_ = false;
  r_presenting_ = false;
  aw_held_ = false;
  ar_held_ = false;
  w_held_ = false;
  out = AxiSubordinatePins{};
}

uint8_t AxiMemory::response_for(uint64_t addr, bool write) const {
  for (const ErrorRange& range : error_ranges) {
    if (addr >= range.low && addr < range.high && (write ? range.writes : range.reads)) {
      return range.resp;
    }
  }
  return 0;
}

void AxiMemory::check_address(const AxiAddress& a, bool write) {
  const char* channel = write ? "AW" : "AR";
  if (a.len != 0) fail(std::string(channel) + " burst length " + std::to_string(a.len));
  if (a.size != 5) fail(std::string(channel) + " size " + std::to_string(a.size));
  if (a.burst != 1) fail(std::string(channel) + " burst type " + std::to_string(a.burst));
  if (a.addr & 31) fail(std::string(channel) + " unaligned address " + hex(a.addr));
  if (a.lock != 0 || a.cache != 3 || a.prot != 0) {
    fail(std::string(channel) + " lock, cache or prot attributes");
  }
  if (write && a.id != kListModeId && a.id != kHistWriteId) {
    fail("AWID " + hex(a.id));
  }
  if (!write && a.id > 31) fail("ARID " + hex(a.id));
  if (write && read_addresses_.count(a.addr)) {
    fail("write to " + hex(a.addr) + " while a read of it is outstanding");
  }
  if (!write && write_addresses_.count(a.addr)) {
    fail("read of " + hex(a.addr) + " while a write to it is outstanding");
  }
}

void AxiMemory::drive(uint64_t cycle, std::mt19937_64& rng) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  out.awready = uniform(rng) < aw_ready_rate;
  out.arready = uniform(rng) < ar_ready_rate;

  // data is taken only after its address, which AXI allows a subordinate to require
  out.wready = !aw_waiting_.empty() && uniform(rng) < w_ready_rate;

  if (!b_presenting_) {
    std::vector<uint8_t> ready;
    for (auto& [id, queue] : writes_) {
      if (!queue.empty() && queue.front().ready_cycle <= cycle) ready.push_back(id);
    }
    if (!ready.empty()) {
      uint8_t id = ready[rng() % ready.size()];
      b_presenting_ = true;
      out.bvalid = true;
      out.bid = id;
      out.bresp = writes_[id].front().resp;
    } else {
      out.bvalid = false;
    }
  }

  if (!r_presenting_) {
    std::vector<uint8_t> ready;
    for (auto& [id, queue] : reads_) {
      if (!queue.empty() && queue.front().ready_cycle <= cycle) ready.push_back(id);
    }
    if (!ready.empty()) {
      uint8_t id = ready[rng() % ready.size()];
      const Pending& head = reads_[id].front();
      r_presenting_ = true;
      out.rvalid = true;
      out.rid = id;
      out.rresp = head.resp;
      out.rlast = true;
      auto found = lines_.find(head.addr);
      if (head.resp != 0) {
        out.rdata.fill(0xEE);
      } else if (found == lines_.end()) {
        out.rdata.fill(0);
      } else {
        out.rdata = found->second;
      }
    } else {
      out.rvalid = false;
    }
  }
}

bool AxiMemory::update(uint64_t cycle, const AxiManagerPins& in) {
  bool progress = false;
  std::uniform_int_distribution<unsigned> jitter(0, response_jitter);

  // held requests keep their payload
  if (aw_held_ && (!in.awvalid || in.aw != aw_last_)) fail("AW request changed before awready");
  if (ar_held_ && (!in.arvalid || in.ar != ar_last_)) fail("AR request changed before arready");
  if (w_held_ && (!in.wvalid || in.wdata != w_last_ || in.wstrb != wstrb_last_)) {
    fail("W beat changed before wready");
  }

  if (in.awvalid && out.awready) {
    AxiAddress a = in.aw;
    a.addr &= kAddrMask;
    check_address(a, true);
    aw_waiting_.push_back(a);
    write_addresses_.insert(a.addr);
    progress = true;
  }

  if (in.wvalid && out.wready) {
    if (!in.wlast) fail("W beat without wlast on a single-beat burst");
    AxiAddress a = aw_waiting_.front();
    aw_waiting_.pop_front();
    Pending p;
    p.id = a.id;
    p.addr = a.addr;
    p.w_cycle = cycle;
    p.ready_cycle = cycle + latency + jitter(jitter_rng);
    p.resp = response_for(a.addr, true);
    p.data = in.wdata;
    p.strb = in.wstrb;
    if (p.strb == 0) fail("W beat with no strobe at " + hex(a.addr));

    // same-id responses stay in order, so a later write never overtakes an earlier one
    auto& queue = writes_[a.id];
    if (!queue.empty() && queue.back().ready_cycle > p.ready_cycle) {
      p.ready_cycle = queue.back().ready_cycle;
    }

    if (a.id == kListModeId) {
      list_writes.push_back({cycle, a.addr, p.strb, p.data});
      for (int k = 0; k < 4; k++) {
        if (((p.strb >> (8 * k)) & 0xFF) == 0) continue;
        if (((p.strb >> (8 * k)) & 0xFF) != 0xFF) fail("list-mode strobe splits a record");
        SlotWrite& slot = slots_[a.addr + 8 * k];
        slot.w_cycle = cycle;
        slot.resp = p.resp;
        slot.seen = true;
      }
    }
    if (a.id == kHistWriteId) {
      for (int i = 0; i < 32; i += 2) {
        if (((p.strb >> i) & 3) == 0) continue;
        uint16_t value = static_cast<uint16_t>(p.data[i] | (p.data[i + 1] << 8));
        counter_writes[a.addr + i].push_back({cycle, value});
      }
    }
    queue.push_back(p);
    progress = true;
  }

  if (out.bvalid && in.bready) {
    auto& queue = writes_[out.bid];
    Pending p = queue.front();
    queue.pop_front();
    if (p.resp == 0) {
      Line& line = lines_[p.addr];
      for (int i = 0; i < 32; i++) {
        if ((p.strb >> i) & 1) line[i] = p.data[i];
      }
    } else {
      error_responses++;
      last_error_addr = p.addr;
      last_error_id = p.id;
      last_error_resp = p.resp;
      last_error_read = false;
    }
    write_addresses_.erase(write_addresses_.find(p.addr));
    write_count++;
    b_presenting_ = false;
    progress = true;
  }

  if (in.arvalid && out.arready) {
    AxiAddress a = in.ar;
    a.addr &= kAddrMask;
    check_address(a, false);
    Pending p;
    p.id = a.id;
    p.addr = a.addr;
    p.w_cycle = cycle;
    p.ready_cycle = cycle + latency + jitter(jitter_rng);
    p.resp = response_for(a.addr, false);
    p.strb = 0;
    auto& queue = reads_[a.id];
    if (!queue.empty() && queue.back().ready_cycle > p.ready_cycle) {
      p.ready_cycle = queue.back().ready_cycle;
    }
    queue.push_back(p);
    read_addresses_.insert(a.addr);
    progress = true;
  }

  if (out.rvalid && in.rready) {
    auto& queue = reads_[out.rid];
    Pending p = queue.front();
    queue.pop_front();
    if (p.resp != 0) {
      error_responses++;
      last_error_addr = p.addr;
      last_error_id = p.id;
      last_error_resp = p.resp;
      last_error_read = true;
    }
    read_addresses_.erase(read_addresses_.find(p.addr));
    read_count++;
    r_presenting_ = false;
    progress = true;
  }

  aw_held_ = in.awvalid && !out.awready;
  aw_last_ = in.aw;
  ar_held_ = in.arvalid && !out.arready;
  ar_last_ = in.ar;
  w_held_ = in.wvalid && !out.wready;
  w_last_ = in.wdata;
  wstrb_last_ = in.wstrb;
  return progress;
}

uint8_t AxiMemory::read_byte(uint64_t addr) const {
  auto found = lines_.find(addr & ~uint64_t{31});
  return found == lines_.end() ? 0 : found->second[addr & 31];
}

uint64_t AxiMemory::read_u64(uint64_t addr) const {
  uint64_t value = 0;
  for (int i = 7; i >= 0; i--) value = (value << 8) | read_byte(addr + i);
  return value;
}

uint16_t AxiMemory::read_u16(uint64_t addr) const {
  return static_cast<uint16_t>(read_byte(addr) | (read_byte(addr + 1) << 8));
}

void AxiMemory::write_u64(uint64_t addr, uint64_t value) {
  Line& line = lines_[addr & ~uint64_t{31}];
  for (int i = 0; i < 8; i++) line[(addr & 31) + i] = static_cast<uint8_t>(value >> (8 * i));
}

bool AxiMemory::idle() const {
  if (!aw_waiting_.empty() || b_presenting_ || r_presenting_) return false;
  for (auto& [id, queue] : writes_) {
    if (!queue.empty()) return false;
  }
  for (auto& [id, queue] : reads_) {
    if (!queue.empty()) return false;
  }
  return true;
}

const SlotWrite* AxiMemory::slot(uint64_t addr) const {
  auto found = slots_.find(addr);
  return found == slots_.end() ? nullptr : &found->second;
}
