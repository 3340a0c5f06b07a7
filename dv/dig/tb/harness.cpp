#include "harness.h"

#include <unistd.h>
#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <cstdlib>

#include "Vfc_dig.h"

Harness::Harness(uint64_t seed) : rng(seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed & 0x7fffffff));

  // assertions wait for two edges of the power-up reset, because registers keep their random
  // value until the first edge
  context_->assertOn(false);
  top_ = std::make_unique<Vfc_dig>(context_.get(), "top");
  samples.assign(kChannels, idle_level);
  module_time = [](uint64_t) { return int64_t{0}; };

  // a falling edge on rst_ni applies the asynchronous reset before the first clock
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->eval();
  context_->timeInc(1);
  top_->rst_ni = 0;
  top_->eval();
  context_->timeInc(1);
}

Harness::~Harness() {
  top_->final();
#if VM_COVERAGE
  static int serial = 0;
  if (const char* folder = std::getenv("FC_COVERAGE_DIR")) {
    std::string name = std::string(folder) + "/cov_" + std::to_string(getpid()) + "_" +
                       std::to_string(serial++) + ".dat";
    context_->coveragep()->write(name.c_str());
  }
#endif
}

void Harness::assert_reset() {
  rst_n = false;
  cycles_since_release = 0;
  cascade.stop();
  apb_sel = false;
  apb_enable = false;
  checker.restart();
}

void Harness::release_reset() {
  rst_n = true;
  release_cycle = cycle;
}

void Harness::reset(unsigned cycles_low) {
  assert_reset();
  steps(cycles_low);
  release_reset();
}

void Harness::drive_samples(bool sync) {
  if (source)
    source->fill(cycle, samples);
  else
    samples.assign(kChannels, idle_level);

  // channel n in bits 12n+11:12n of the packed port
  constexpr int kWords = (kChannels * 12 + 31) / 32;
  uint32_t words[kWords] = {};
  for (int channel = 0; channel < kChannels; channel++) {
    uint64_t value = samples[channel] & kSampleMax;
    int bit = 12 * channel;
    words[bit / 32] |= static_cast<uint32_t>(value << (bit % 32));
    if (bit % 32 > 20) words[bit / 32 + 1] |= static_cast<uint32_t>(value >> (32 - bit % 32));
  }
  for (int word = 0; word < kWords; word++) top_->adc_data_i[word] = words[word];
  if (on_samples) on_samples(cycle, samples, sync);
}

void Harness::check_reset_outputs() {
  bool held = !rst_n || cycles_since_release < 2;
  if (!held || cycle == 0) return;
  std::string when = " at cycle " + std::to_string(cycle) + (rst_n ? " after release" : "");
  if (top_->link_tvalid_o) fail("link tvalid high during reset" + when);
  if (top_->casc_tready_o) fail("cascade tready high during reset" + when);
  if (top_->apb_pready_o) fail("pready high during reset" + when);
}

void Harness::step() {
  bool sync = sync_next_;
  sync_next_ = false;
  drive_samples(sync);
  top_->sync_i = sync;

  // cascade
  bool casc_valid = rst_n && cascade.drive(module_time(cycle), rng);
  top_->casc_tvalid_i = casc_valid;
  top_->casc_tdata_i = casc_valid ? cascade.data() : 0;

  // link
  bool ready = sink.ready(cycle, rng);
  top_->link_tready_i = ready;

  // apb
  top_->apb_psel_i = apb_sel;
  top_->apb_penable_i = apb_enable;
  top_->apb_pwrite_i = apb_write;
  top_->apb_paddr_i = apb_addr;
  top_->apb_pwdata_i = apb_wdata;
  top_->apb_pstrb_i = apb_strb;
  top_->apb_pprot_i = 0;

  top_->rst_ni = rst_n;
  top_->clk_i = 0;
  top_->eval();
  context_->timeInc(1);
  if (context_->gotError()) fail("RTL assertion or $stop at " + rtl_stop_location);

  // sample before the edge
  check_reset_outputs();
  bool link_valid = top_->link_tvalid_o;
  uint64_t link_data = top_->link_tdata_o;
  bool casc_ready = top_->casc_tready_o;
  apb_done = apb_sel && apb_enable && top_->apb_pready_o;
  if (apb_done) {
    apb_rdata = top_->apb_prdata_o;
    apb_error = top_->apb_pslverr_o;
  }
  irq = top_->irq_o;

  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  if (context_->gotError()) fail("RTL assertion or $stop at " + rtl_stop_location);

  // consequences of the edge
  if (casc_valid && casc_ready) {
    cascade.accepted(cycle);
    if (on_cascade) on_cascade(cascade.log.back());
  }
  if (rst_n && check_link) {
    size_t before = checker.log.size();
    checker.cycle(cycle, link_valid, ready, link_data);
    if (checker.log.size() != before && on_beat) on_beat(checker.log.back());
  }
  if (link_valid && ready) last_beat_cycle = cycle;
  if (rst_n) cycles_since_release++;

  cycle++;
  if (cycle == 2) context_->assertOn(true);
  if (watchdog_limit && rst_n && cycle - last_beat_cycle > watchdog_limit)
    fail("watchdog: no link beat for " + std::to_string(watchdog_limit) + " cycles at cycle " +
         std::to_string(cycle));
}
