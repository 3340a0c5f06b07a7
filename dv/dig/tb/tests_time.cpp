#include <cstdio>
#include <random>

#include "bench.h"
#include "tests.h"

namespace {

uint64_t read_time(Bench& bench) {
  ApbResult low = bench.apb.transfer(false, FC_DIG_TIME_NOW_LO, 0);
  uint64_t expected = bench.now_time();
  uint64_t high = bench.read(FC_DIG_TIME_NOW_HI);
  uint64_t seen = (high << 32) | low.data;
  if (seen != expected) {
    char text[96];
    std::snprintf(text, sizeof text, "TIME_NOW reads 0x%012llx, expected 0x%012llx",
                  static_cast<unsigned long long>(seen), static_cast<unsigned long long>(expected));
    fail(text);
  }
  return seen;
}

void expect(bool condition, const std::string& what) {
  if (!condition) fail(what);
}

// loads on sync while disabled, a cleared arm, and a refused load while enabled
std::string test_time_load(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  const int channels = kChannels < 8 ? kChannels : 8;
  bench.reset();
  for (int channel = 0; channel < channels; channel++) bench.setup_channel(channel);
  bench.write(FC_DIG_IRQ_ENABLE, 0xF);
  read_time(bench);

  // applied while disabled, from the cycle after sync
  const uint64_t first = 0xFFFF'FF00'0000ull;
  bench.write(FC_DIG_TIME_LOAD_LO, static_cast<uint32_t>(first));
  bench.write(FC_DIG_TIME_LOAD_HI, static_cast<uint32_t>(first >> 32));
  bench.write(FC_DIG_TIME_ARM, FC_DIG_TIME_ARM_ARM);
  expect(bench.read(FC_DIG_STATUS) & FC_DIG_STATUS_LOAD_ARMED_MASK, "load not armed");
  bench.run(5);
  bench.h.pulse_sync();
  bench.run(3);
  expect(!(bench.read(FC_DIG_STATUS) & FC_DIG_STATUS_LOAD_ARMED_MASK), "arm not cleared by sync");
  read_time(bench);
  expect(bench.h.irq, "load-applied interrupt not raised");
  bench.write(FC_DIG_IRQ_STATUS, FC_DIG_IRQ_LOAD_APPLIED);

  // a sync without an armed load, and a cleared arm, change nothing
  bench.h.pulse_sync();
  bench.run(3);
  bench.write(FC_DIG_TIME_LOAD_LO, 0x1000);
  bench.write(FC_DIG_TIME_ARM, FC_DIG_TIME_ARM_ARM);
  bench.write(FC_DIG_TIME_ARM, FC_DIG_TIME_ARM_CLEAR);
  bench.h.pulse_sync();
  bench.run(3);
  read_time(bench);

  // traffic across the 48-bit wrap
  bench.set_enable(true);
  bench.h.sink.set_random(0.85);
  bench.random_pulses(rng, channels, 120, bench.h.cycle + 30, 25);
  bench.run(200);

  // refused while enabled: time runs on and the sticky error is raised
  bench.write(FC_DIG_TIME_LOAD_LO, 0x5000);
  bench.write(FC_DIG_TIME_LOAD_HI, 0);
  bench.write(FC_DIG_TIME_ARM, FC_DIG_TIME_ARM_ARM);
  bench.run(4);
  bench.h.pulse_sync();
  bench.run(3);
  read_time(bench);
  expect(bench.read(FC_DIG_IRQ_RAW) & FC_DIG_IRQ_LOAD_REFUSED, "refused load not flagged");
  expect(bench.h.irq, "load-refused interrupt not raised");

  // a sync in the cycle of the arm write does not see it
  bench.set_enable(false);
  bench.write(FC_DIG_TIME_LOAD_LO, 0x7700);
  bench.apb.transfer(false, FC_DIG_ID, 0);
  bench.h.apb_sel = true;
  bench.h.apb_write = true;
  bench.h.apb_addr = FC_DIG_TIME_ARM;
  bench.h.apb_wdata = FC_DIG_TIME_ARM_ARM;
  bench.h.step();
  bench.h.apb_enable = true;
  bench.h.pulse_sync();
  bench.h.step();
  expect(bench.h.apb_done && !bench.h.apb_error, "arm write did not complete at once");
  bench.note_write(bench.h.cycle - 1, FC_DIG_TIME_ARM, FC_DIG_TIME_ARM_ARM);
  bench.h.apb_sel = false;
  bench.h.apb_enable = false;
  bench.run(3);
  read_time(bench);
  expect(bench.read(FC_DIG_STATUS) & FC_DIG_STATUS_LOAD_ARMED_MASK, "arm lost to an early sync");
  return bench.finish();
}

struct Refusal {
  uint16_t addr;
  uint32_t value;
  const char* what;
};

// DG4: latency settings and TIME_OFFSET refused while enabled, out-of-range values always
std::string test_settings_refused(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  const int channels = kChannels < 8 ? kChannels : 8;
  dig::Settings settings;
  settings.time_offset = 10000;
  bench.start(settings, channels);
  bench.h.sink.set_random(0.9);
  bench.random_pulses(rng, channels, 40, bench.h.cycle + 30, 30);
  bench.run(300);

  // refused while enabled, with no effect
  const Refusal enabled[] = {
      {FC_DIG_CFD, 0x0A3, "CFD"},
      {FC_DIG_PULSE, 0x300210, "PULSE"},
      {FC_DIG_TIME_OFFSET, 8000, "TIME_OFFSET"},
      {FC_DIG_TIME_OFFSET, 0, "TIME_OFFSET"},
  };
  for (const Refusal& refusal : enabled) bench.write_refused(refusal.addr, refusal.value);
  if (bench.read(FC_DIG_TIME_OFFSET) != 10000) fail("refused TIME_OFFSET write took effect");
  if (bench.read(FC_DIG_CFD) != FC_DIG_CFD_RESET) fail("refused CFD write took effect");
  if (bench.read(FC_DIG_PULSE) != FC_DIG_PULSE_RESET) fail("refused PULSE write took effect");
  if (bench.apb.transfer(true, FC_DIG_TIME_OFFSET, 0xFFFF, 0x1).error == false)
    fail("strobed TIME_OFFSET write accepted while enabled");

  // accepted while enabled
  bench.write(FC_DIG_HYSTERESIS, 24);
  bench.write(FC_DIG_ENERGY, 3);
  bench.random_pulses(rng, channels, 40, bench.h.cycle + 30, 30);
  bench.run(1300);

  // out of range, refused whatever ENABLE is
  bench.settle();
  bench.set_enable(false);
  const Refusal range[] = {
      {FC_DIG_HEARTBEAT, 0, "HEARTBEAT 0"},       {FC_DIG_HEARTBEAT, 1, "HEARTBEAT 1"},
      {FC_DIG_HEARTBEAT, 13, "HEARTBEAT 13"},     {FC_DIG_HEARTBEAT, 15, "HEARTBEAT 15"},
      {FC_DIG_CFD, 0x180, "CFD D 0"},
      {FC_DIG_CFD, 0x189, "CFD D 9"},             {FC_DIG_CFD, 0x102, "CFD F 0"},
      {FC_DIG_CFD, 0x082, "CFD E 0"},             {FC_DIG_CFD, 0x382, "CFD E 3"},
      {FC_DIG_PULSE, 0x400202, "PULSE PRE = GATE"}, {FC_DIG_PULSE, 0x100220, "PULSE GATE > INSPECT"},
      {FC_DIG_PULSE, 0x400200, "PULSE GATE 0"},
  };
  for (const Refusal& refusal : range) {
    ApbResult result = bench.apb.transfer(true, refusal.addr, refusal.value);
    if (!result.error) fail(std::string(refusal.what) + " was not refused");
  }
  if (bench.read(FC_DIG_HEARTBEAT) != FC_DIG_HEARTBEAT_RESET) fail("refused HEARTBEAT took effect");

  // accepted while disabled, then a run on the new values
  settings.cfd_delay = 4;
  settings.cfd_fraction = 10;
  settings.pileup_delay = 2;
  settings.gate = 24;
  settings.pre = 4;
  settings.inspect = 40;
  settings.time_offset = -3000;
  settings.heartbeat_interval = 7;
  settings.hysteresis = 24;
  settings.energy_shift = 3;
  bench.write_settings(settings);
  bench.set_enable(true);
  bench.random_pulses(rng, channels, 40, bench.h.cycle + 30, 30);
  bench.run(1300);
  return bench.finish();
}

TestRegistration time_load("time_load", test_time_load);
TestRegistration settings_refused("settings_refused", test_settings_refused);

}  // namespace
