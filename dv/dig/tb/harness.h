#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "beat.h"
#include "cascade_driver.h"
#include "link_sink.h"
#include "testbench.h"

class Vfc_dig;
class VerilatedContext;

// build.sh sets this from the Channels override of the build
#ifndef FC_DIG_CHANNELS
#define FC_DIG_CHANNELS 64
#endif
constexpr int kChannels = FC_DIG_CHANNELS;
constexpr unsigned kSampleMax = 4095;

// ADC samples of every channel for one cycle, from a SiPM model or a pulse list
class SampleSource {
 public:
  virtual ~SampleSource() = default;
  virtual void fill(uint64_t cycle, std::vector<uint16_t>& samples) = 0;
};

class Harness {
 public:
  explicit Harness(uint64_t seed);
  ~Harness();

  void step();
  void steps(uint64_t count) {
    for (uint64_t i = 0; i < count; i++) step();
  }
  // reset returns in the first cycle after rst_ni rises, so the next access starts there
  void reset(unsigned cycles_low = 8);
  void assert_reset();
  void release_reset();
  void pulse_sync() { sync_next_ = true; }

  Vfc_dig* top() { return top_.get(); }

  uint64_t cycle = 0;
  std::mt19937_64 rng;

  // stimulus
  SampleSource* source = nullptr;
  uint16_t idle_level = 200;
  std::vector<uint16_t> samples;
  CascadeDriver cascade;
  // module time as the cascade driver sees it, supplied by the bench
  std::function<int64_t(uint64_t cycle)> module_time;

  // receiving side
  LinkSink sink;
  LinkChecker checker;
  bool check_link = true;

  // per-cycle observers: samples driven in a cycle, and beats taken at its edge
  std::function<void(uint64_t cycle, const std::vector<uint16_t>& samples, bool sync)> on_samples;
  std::function<void(const LinkRecord& record)> on_beat;
  std::function<void(const CascadeRecord& record)> on_cascade;

  // apb pins, driven by the apb driver
  bool apb_sel = false;
  bool apb_enable = false;
  bool apb_write = false;
  uint16_t apb_addr = 0;
  uint32_t apb_wdata = 0;
  uint8_t apb_strb = 0xF;
  bool apb_done = false;
  uint32_t apb_rdata = 0;
  bool apb_error = false;

  bool rst_n = false;
  uint64_t cycles_since_release = 0;
  uint64_t release_cycle = 0;
  bool irq = false;

  uint64_t last_beat_cycle = 0;
  uint64_t watchdog_limit = 0;

 private:
  void drive_samples(bool sync);
  void check_reset_outputs();

  bool sync_next_ = false;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vfc_dig> top_;
};
