#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

using Line = std::array<uint8_t, 32>;

struct AxiAddress {
  uint8_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 0;
  uint8_t burst = 0;
  uint8_t lock = 0;
  uint8_t cache = 0;
  uint8_t prot = 0;
  bool operator!=(const AxiAddress& other) const {
    return id != other.id || addr != other.addr || len != other.len || size != other.size ||
           burst != other.burst || lock != other.lock || cache != other.cache || prot != other.prot;
  }
};

struct AxiManagerPins {
  bool awvalid = false;
  AxiAddress aw;
  bool wvalid = false;
  Line wdata{};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  AxiAddress ar;
  bool rready = false;
};

struct AxiSubordinatePins {
  bool awready = false;
  bool wready = false;
  bool arready = false;
  bool bvalid = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
  bool rvalid = false;
  uint8_t rid = 0;
  Line rdata{};
  uint8_t rresp = 0;
  bool rlast = false;
};

struct ErrorRange {
  uint64_t low;
  uint64_t high;
  uint8_t resp;
  bool writes;
  bool reads;
};

// one record slot of the list-mode ring as last written
struct SlotWrite {
  uint64_t w_cycle = 0;
  uint8_t resp = 0;
  bool seen = false;
};

class AxiMemory {
 public:
  unsigned latency = 128;
  unsigned response_jitter = 24;
  double aw_ready_rate = 0.7;
  double w_ready_rate = 0.7;
  double ar_ready_rate = 0.7;
  std::vector<ErrorRange> error_ranges;
  std::mt19937_64 jitter_rng{1};

  AxiSubordinatePins out;

  void clear();
  void drive(uint64_t cycle, std::mt19937_64& rng);
  // returns true when any handshake took place
  bool update(uint64_t cycle, const AxiManagerPins& in);

  uint8_t read_byte(uint64_t addr) const;
  uint64_t read_u64(uint64_t addr) const;
  uint16_t read_u16(uint64_t addr) const;
  void write_u64(uint64_t addr, uint64_t value);
  const std::unordered_map<uint64_t, Line>& lines() const { return lines_; }

  bool idle() const;

  // histogram write-backs as W beats carried them, per 16-bit counter
  struct CounterWrite {
    uint64_t cycle;
    uint16_t value;
  };
  std::unordered_map<uint64_t, std::vector<CounterWrite>> counter_writes;
  const SlotWrite* slot(uint64_t addr) const;

  // list-mode W beats in the order they were accepted
  struct ListWrite {
    uint64_t cycle;
    uint64_t addr;
    uint32_t strb;
    Line data;
  };
  std::vector<ListWrite> list_writes;

  uint64_t write_count = 0;
  uint64_t read_count = 0;
  uint64_t error_responses = 0;
  uint64_t last_error_addr = 0;
  uint8_t last_error_id = 0;
  uint8_t last_error_resp = 0;
  bool last_error_read = false;

 private:
  struct Pending {
    uint8_t id;
    uint64_t addr;
    uint64_t ready_cycle;
    uint64_t w_cycle;
    uint8_t resp;
    Line data;
    uint32_t strb;
  };

  uint8_t response_for(uint64_t addr, bool write) const;
  void check_address(const AxiAddress& a, bool write);

  std::unordered_map<uint64_t, Line> lines_;
  std::unordered_map<uint64_t, SlotWrite> slots_;
  std::deque<AxiAddress> aw_waiting_;
  std::map<uint8_t, std::deque<Pending>> writes_;
  std::map<uint8_t, std::deque<Pending>> reads_;
  std::multiset<uint64_t> write_addresses_;
  std::multiset<uint64_t> read_addresses_;
  bool b_presenting_ = false;
  bool r_presenting_ = false;

  // stability of held requests
  bool aw_held_ = false;
  AxiAddress aw_last_;
  bool ar_held_ = false;
  AxiAddress ar_last_;
  bool w_held_ = false;
  Line w_last_{};
  uint32_t wstrb_last_ = 0;
};
