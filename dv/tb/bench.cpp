#include "bench.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <sstream>

uint64_t ns_to_lsb(double ns) { return static_cast<uint64_t>(std::llround(ns * kLsbPerNs)); }

void TrialHeartbeats::send(int link, int64_t time) {
  constexpr int64_t kStep = 64 * kLsbPerNs;
  auto beat = [this, link](int64_t value) {
    model_.beat(link, uint64_t{1} << 62 | (static_cast<uint64_t>(value) & kTimeMask));
  };
  auto found = last_.find(link);
  if (found != last_.end()) {
    if (time < found->second) return;
    for (int64_t next = found->second + kStep; next < time; next += kStep) beat(next);
  }
  beat(time);
  last_[link] = time;
}

uint64_t lsb_to_cycles(int64_t lsb) {
  return static_cast<uint64_t>((lsb * kCycleLsbDen + kCycleLsbNum - 1) / kCycleLsbNum);
}

Bench::Bench(uint64_t seed, int link_count)
    : h(kMaxLinks, seed), apb(h), reader(h, apb), generator(seed), links(link_count) {
  h.on_beat = [this](const AcceptedBeat& beat) {
    if (!model) return;
    beat_cycles.push_back(beat.cycle);
    note_port_time(beat);
    model->beat(beat.link, beat.data);
  };
  h.on_cycle = [this](uint64_t cycle, uint32_t tvalid, uint32_t tready) {
    if (model) model->cycle(cycle, tvalid, tready);
  };
}

void Bench::note_port_time(const AcceptedBeat& beat) {
  if (beat.cycle != delivered_cycle_) {
    if (pending_valid_ && (!delivered_valid_ || pending_ > delivered_)) delivered_ = pending_;
    delivered_valid_ |= pending_valid_;
    pending_valid_ = false;
    delivered_cycle_ = beat.cycle;
  }
  bool enabled = (link_mask >> beat.link) & 1;
  bool single = beat.timed && !beat.heartbeat;
  port_skew.push_back(enabled && single && delivered_valid_ ? delivered_ - beat.time : kNoSkew);
  if (!enabled || !beat.timed) return;
  if (!pending_valid_ || beat.time > pending_) pending_ = beat.time;
  pending_valid_ = true;
}

int64_t Bench::max_port_skew() const {
  int64_t largest = kNoSkew;
  for (int64_t skew : port_skew) largest = std::max(largest, skew);
  return largest;
}

size_t Bench::singles_lost_within_bound() const {
  size_t lost = 0;
  const auto& singles = model->singles();
  size_t next = 0;
  for (size_t seq = 0; seq < port_skew.size(); seq++) {
    while (next < singles.size() && singles[next].seq < seq) next++;
    if (next == singles.size() || singles[next].seq != seq) continue;
    if (port_skew[seq] == kNoSkew || port_skew[seq] > static_cast<int64_t>(skew_register)) continue;
    lost += singles[next].fate == fc::Fate::kLate;
  }
  return lost;
}

void Bench::new_model() {
  fc::Global global;
  global.num_links = kMaxLinks;
  global.link_enable = 0;
  global.skew = skew_register;
  model = std::make_unique<fc::Model>(global);
  if (build_register) model->set_build(build_register);
  beat_cycles.clear();
  port_skew.clear();
  delivered_valid_ = false;
  pending_valid_ = false;
  active_bank = fc::Bank();
  shadow_bank = fc::Bank();
  link_mask = 0;
  hist_regions.clear();
  preset_.clear();
}

// 127 planes of 2^20 bins fit in 256 MB
void Bench::note_hist_regions(const fc::Bank& bank) {
  constexpr uint64_t kRegion = 0x10000000;
  if (bank.hist_prompt()) hist_regions.push_back({bank.hist_prompt_base & ~uint64_t{1}, kRegion});
  if (bank.hist_delayed()) hist_regions.push_back({bank.hist_delayed_base & ~uint64_t{1}, kRegion});
}

void Bench::start(unsigned reset_cycles) {
  skew_register = 128000;
  flush_register = 64;
  new_model();
  h.reset(reset_cycles);
  if (apb.read(regs::kId) != regs::kIdValue) fail("ID register");
  uint32_t build = apb.read(regs::kBuild);
  if ((build & 0xFF) != kMaxLinks) fail("BUILD register does not show the links this testbench drives");
  build_register = build;
  model->set_build(build);
  if (apb.read(regs::kLinkEnable) != 0) fail("links enabled after reset");
  if (apb.read(regs::kSkew) != 128000) fail("SKEW reset value");
}

void Bench::set_globals(uint32_t skew, uint32_t flush, uint32_t hist_age) {
  apb.write(regs::kSkew, skew);
  apb.write(regs::kFlush, flush);
  apb.write(regs::kHistAge, hist_age);
  flush_register = flush;
  skew_register = skew;
  model->set_skew(skew);
}

void Bench::write_active_bank(const fc::Bank& bank) {
  apb.write_bank(regs::kActiveBank, bank, active_bank);
  active_bank = bank;
  model->set_bank(fc::kActive, bank);
  note_hist_regions(bank);
}

void Bench::write_shadow_bank(const fc::Bank& bank) {
  apb.write_bank(regs::kShadowBank, bank, shadow_bank);
  shadow_bank = bank;
  model->set_bank(fc::kShadow, bank);
  note_hist_regions(bank);
}

void Bench::load_table(const std::vector<ScanSingle>& singles, bool active) {
  auto entries = generator.table_for(singles);
  apb.load_table(active, entries);
  for (const auto& [crystal, entry] : entries) {
    model->set_table(active ? fc::kActive : fc::kShadow, crystal, entry);
  }
}

void Bench::preset_hist(uint64_t addr, uint16_t value) {
  uint64_t word = h.memory.read_u64(addr & ~uint64_t{7});
  int shift = static_cast<int>(addr & 6) * 8;
  word = (word & ~(uint64_t{0xFFFF} << shift)) | (static_cast<uint64_t>(value) << shift);
  h.memory.write_u64(addr & ~uint64_t{7}, word);
  model->set_hist_initial(addr, value);
  preset_[addr] = value;
}

void Bench::setup_ring(uint64_t base, uint32_t size) { reader.configure(base, size); }

void Bench::set_link_enable(uint32_t mask, int64_t first_heartbeat_delay) {
  uint32_t was = link_mask;
  apb.write(regs::kLinkEnable, mask);
  model->set_link_enable(mask);
  link_mask = mask;
  for (int i = 0; i < kMaxLinks; i++) {
    bool now_on = (mask >> i) & 1;
    bool before = (was >> i) & 1;
    LinkDriver& link = h.links[i];
    if (now_on && !before && !link.running) {
      link.start(link.module_time(h.now_time()) + first_heartbeat_delay);
    }
  }
}

void Bench::arm_switch(uint64_t time, uint32_t flags, uint32_t number) {
  apb.write(regs::kSwitchTimeLo, static_cast<uint32_t>(time));
  apb.write(regs::kSwitchTimeHi, static_cast<uint32_t>(time >> 32) & 0xFFFF);
  apb.write(regs::kSwitchNumber, number);
  apb.write(regs::kSwitchArm, flags);
  model->arm_switch(time & kTimeMask, flags & regs::kArmTableSwap, flags & regs::kArmNewFrame,
                    flags & regs::kArmGate, number);
}

// skews are spread evenly, so the largest gap between links is the spread itself
void Bench::set_skews(int64_t spread, int64_t lagging_extra, int lagging_link) {
  std::vector<int> order(kMaxLinks);
  for (int i = 0; i < kMaxLinks; i++) order[i] = i;
  std::shuffle(order.begin(), order.end(), h.rng);
  for (int i = 0; i < kMaxLinks; i++) {
    h.links[order[i]].skew = spread * i / (kMaxLinks - 1);
  }
  if (lagging_link >= 0) h.links[lagging_link].skew += lagging_extra;
}

int64_t Bench::max_skew() const {
  int64_t largest = 0;
  for (const auto& link : h.links) largest = std::max(largest, link.skew);
  return largest;
}

int64_t Bench::scan_start(int64_t margin_ns) const {
  return h.now_time() + cycles_to_lsb(kEnableCycles) + max_skew() +
         static_cast<int64_t>(ns_to_lsb(margin_ns));
}

void Bench::queue(const std::vector<ScanSingle>& singles) {
  queue_singles(h, singles);
  queued_.insert(queued_.end(), singles.begin(), singles.end());
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) {
    h.step();
    if (h.cycle >= next_poll_ && reader.size != 0) {
      reader.poll();
      next_poll_ = h.cycle + poll_interval;
    }
  }
}

void Bench::run_until_sent() {
  auto pending = [this]() {
    for (const auto& link : h.links) {
      if (link.running && !link.queue.empty()) return true;
    }
    return false;
  };
  while (pending()) run(32);
}

void Bench::drain() {
  run_until_sent();

  // every window closes once the slowest link's heartbeats pass it
  run(lsb_to_cycles(max_skew() + static_cast<int64_t>(ns_to_lsb(3000))));

  uint64_t quiet = 0;
  size_t seen = reader.records.size();
  while (quiet < 2000) {
    run(200);
    if (reader.size) reader.poll();
    if (h.memory.idle() && reader.records.size() == seen) {
      quiet += 200;
    } else {
      quiet = 0;
    }
    seen = reader.records.size();
  }
}

std::vector<uint32_t> Bench::snapshot_counters() {
  apb.write(regs::kSnapshot, 1);
  last_global = apb.snapshot_counters();
  last_link_singles = apb.snapshot_links(regs::kLinkSingles, kMaxLinks);
  last_link_loss = apb.snapshot_links(regs::kLinkLoss, kMaxLinks);
  return last_global;
}

namespace {

std::string warning_text(const fc::Warnings& w) {
  std::ostringstream text;
  if (w.late_ambiguous) text << " late_ambiguous=" << w.late_ambiguous;
  if (w.epoch_ambiguous) text << " epoch_ambiguous=" << w.epoch_ambiguous;
  if (w.reorder_overflow_possible) text << " reorder_overflow_possible";
  if (w.history_near_limit) text << " history_near_limit";
  if (w.reference_loss_ambiguous) text << " reference_loss_ambiguous";
  if (w.late_arm_ambiguous) text << " late_arm_ambiguous";
  if (w.enable_change_mid_run) text << " enable_change_mid_run";
  if (w.unwritten_table_entries) text << " unwritten_table_entries=" << w.unwritten_table_entries;
  return text.str();
}

std::string first_lines(const std::string& report, int count) {
  std::istringstream in(report);
  std::string line, out;
  for (int i = 0; i < count && std::getline(in, line); i++) {
    if (!out.empty()) out += "; ";
    out += line;
  }
  return out;
}

}  // namespace

void Bench::check(const CheckOptions& options) {
  model->finish();

  if (std::getenv("FC_TB_VERBOSE")) {
    std::map<std::string, size_t> fates;
    for (const auto& single : model->singles()) fates[fc::fate_name(single.fate)]++;
    std::fprintf(stderr, "stalled cycles %llu, stalled link beats %llu\n",
                 static_cast<unsigned long long>(h.stalled_cycles),
                 static_cast<unsigned long long>(h.stalled_beats));
    std::fprintf(stderr, "beats %zu singles %zu events %zu records %zu:", beat_cycles.size(),
                 model->singles().size(), model->events().size(), model->records().size());
    for (const auto& [name, count] : fates) std::fprintf(stderr, " %s=%zu", name.c_str(), count);
    std::fprintf(stderr, "\n");
    for (const auto& note : model->warnings().notes)
      std::fprintf(stderr, "note: %s\n", note.c_str());
    for (const auto& single : model->singles()) {
      if (single.late_ambiguous) {
        std::fprintf(stderr, "ambiguous single link %d seq %llu margin %lld fate %s\n", single.link,
                     static_cast<unsigned long long>(single.seq),
                     static_cast<long long>(single.late_margin), fc::fate_name(single.fate));
      }
    }
  }

  // the block's M and floors lag the model's, so a single the model keeps with a positive
  // margin is kept by the block too. A stalled link can push M ahead by 150 LSB a cycle, so
  // after stalls the margin must also cover a few cycles of that.
  fc::Warnings warnings = model->warnings();
  const int64_t needed = h.stalled_cycles ? 64 * kLsbPerNs : 0;
  warnings.late_ambiguous = 0;
  for (const auto& single : model->singles()) {
    warnings.late_ambiguous +=
        single.late_ambiguous && (single.fate == fc::Fate::kLate || single.late_margin <= needed);
  }
  if (options.require_clean_model && !warnings.clean()) {
    fail("stimulus outside what the model can predict:" + warning_text(warnings));
  }

  // the full bound must reach the ports, and a single within it is never late
  int64_t skew_seen = max_port_skew();
  if (options.full_skew) {
    const int64_t bound = static_cast<int64_t>(skew_register);
    if (skew_seen == kNoSkew || skew_seen < bound - 5 * kLsbPerNs) {
      fail("skew at the ports reached " + std::to_string(skew_seen) + " LSB, not the bound " +
           std::to_string(bound) + " LSB");
    }
    size_t lost = singles_lost_within_bound();
    if (lost) fail(std::to_string(lost) + " singles within the skew bound are late");
  }

  // list mode
  actual_records.clear();
  for (const RingRecord& record : reader.records) actual_records.push_back(record.data);
  if (options.records) {
    std::string report = fc::compare_records(model->records(), actual_records);
    if (!report.empty()) {
      std::fprintf(stderr, "%s", report.c_str());
      fail("list mode: " + first_lines(report, 2));
    }
  }

  // histogram, including counters the model does not expect
  if (options.hist) {
    std::string report =
        fc::compare_hist(model->hist(), [this](uint64_t addr) { return h.memory.read_u16(addr); });
    if (!report.empty()) {
      std::fprintf(stderr, "%s", report.c_str());
      fail("histogram: " + first_lines(report, 2));
    }
    const auto& expected = model->hist();
    for (const auto& [line_addr, line] : h.memory.lines()) {
      bool inside = false;
      for (const auto& [base, size] : hist_regions) {
        inside |= line_addr >= (base & ~uint64_t{31}) && line_addr < base + size;
      }
      if (!inside) continue;
      for (int i = 0; i < 32; i += 2) {
        uint16_t value = static_cast<uint16_t>(line[i] | (line[i + 1] << 8));
        uint64_t addr = line_addr + i;
        if (value != 0 && !expected.count(addr) && !preset_.count(addr)) {
          char text[96];
          std::snprintf(text, sizeof text, "histogram count %u at 0x%llx that the model has not",
                        value, static_cast<unsigned long long>(addr));
          fail(text);
        }
      }
    }
  }

  // counters
  if (options.counters) {
    snapshot_counters();
    fc::Counters expected = model->counters();
    for (unsigned skip : options.skip_counters) expected.known[skip] = false;
    std::string report =
        fc::compare_counters(expected, last_global, last_link_singles, last_link_loss);
    for (const auto& [index, value] : options.extra_counters) {
      if (last_global[index] != value) {
        report += "COUNT[" + std::to_string(index) + "]: expected " + std::to_string(value) +
                  ", got " + std::to_string(last_global[index]) + "\n";
      }
    }
    if (!report.empty()) {
      std::fprintf(stderr, "%s", report.c_str());
      fail("counters: " + first_lines(report, 3));
    }
  }

  // interrupt sources and status the model defines
  if (options.status) {
    uint32_t raw = apb.read(regs::kIrqRaw);
    uint32_t expected_raw = model->irq_raw();
    if ((raw ^ expected_raw) & fc::Model::kIrqKnown) {
      char text[80];
      std::snprintf(text, sizeof text, "IRQ_RAW 0x%02x, expected 0x%02x in mask 0x%02x", raw,
                    expected_raw, fc::Model::kIrqKnown);
      fail(text);
    }
    uint32_t status = apb.read(regs::kStatus);
    if (status != model->status()) {
      char text[64];
      std::snprintf(text, sizeof text, "STATUS 0x%x, expected 0x%x", status, model->status());
      fail(text);
    }
  }

  // latency from the later single's beat to the W beat carrying the record
  std::map<uint64_t, std::vector<long>> by_word;
  const auto& expected_records = model->records();
  for (size_t i = 0; i < expected_records.size(); i++) {
    if (expected_records[i].event >= 0)
      by_word[expected_records[i].word].push_back(static_cast<long>(i));
  }
  std::map<uint64_t, size_t> used;
  double total = 0;
  latency_ = LatencyStats{};
  constexpr uint64_t kLapBit = uint64_t{1} << 61;
  for (const RingRecord& record : reader.records) {
    uint64_t word = record.data & ~kLapBit;
    auto found = by_word.find(word);
    if (found == by_word.end() || record.write_error) continue;
    size_t& next = used[word];
    if (next >= found->second.size()) continue;
    const fc::Record& expected = expected_records[found->second[next++]];
    const fc::Event& event = model->events()[expected.event];
    uint64_t seq =
        std::max(model->singles()[event.single_a].seq, model->singles()[event.single_b].seq);
    if (seq >= beat_cycles.size()) continue;
    double ns = cycles_to_ns(static_cast<double>(record.w_cycle - beat_cycles[seq]));
    if (std::getenv("FC_TB_VERBOSE") && ns > 2500.0) {
      std::fprintf(stderr, "latency %.0f ns: %s accepted at cycle %llu, written at %llu\n", ns,
                   fc::record_string(record.data).c_str(),
                   static_cast<unsigned long long>(beat_cycles[seq]),
                   static_cast<unsigned long long>(record.w_cycle));
    }
    latency_.count++;
    latency_.max_ns = std::max(latency_.max_ns, ns);
    total += ns;
  }
  if (latency_.count) latency_.mean_ns = total / latency_.count;

  // the k-th increment of a counter is in memory once a write-back carries at least
  // its initial value plus k
  hist_latency_ = LatencyStats{};
  double hist_total = 0;
  std::map<uint64_t, unsigned> increments;
  for (size_t index : model->event_order()) {
    const fc::Event& event = model->events()[index];
    if (event.reject != fc::Reject::kNone || !event.to_hist) continue;
    unsigned k = ++increments[event.hist_addr];
    auto initial = preset_.find(event.hist_addr);
    unsigned target = (initial == preset_.end() ? 0u : initial->second) + k;
    if (target > 0xFFFF) continue;
    uint64_t seq =
        std::max(model->singles()[event.single_a].seq, model->singles()[event.single_b].seq);
    auto writes = h.memory.counter_writes.find(event.hist_addr);
    if (writes == h.memory.counter_writes.end() || seq >= beat_cycles.size()) continue;
    for (const auto& write : writes->second) {
      if (write.value < target || write.cycle < beat_cycles[seq]) continue;
      double ns = cycles_to_ns(static_cast<double>(write.cycle - beat_cycles[seq]));
      hist_latency_.count++;
      hist_latency_.max_ns = std::max(hist_latency_.max_ns, ns);
      hist_total += ns;
      break;
    }
  }
  if (hist_latency_.count) hist_latency_.mean_ns = hist_total / hist_latency_.count;
  if (options.latency_target && hist_latency_.max_ns > 2500.0) {
    char text[96];
    std::snprintf(text, sizeof text, "histogram latency %.0f ns over the 2500 ns target",
                  hist_latency_.max_ns);
    fail(text);
  }
  if (options.latency_target && latency_.max_ns > 2500.0) {
    char text[96];
    std::snprintf(text, sizeof text, "latency %.0f ns over the 2500 ns target", latency_.max_ns);
    fail(text);
  }

  char text[240];
  int length = std::snprintf(text, sizeof text,
                             "singles=%zu events=%zu records=%zu latency max %.0f ns mean %.0f ns",
                             model->singles().size(), model->events().size(), actual_records.size(),
                             latency_.max_ns, latency_.mean_ns);
  if (hist_latency_.count) {
    length += std::snprintf(text + length, sizeof text - length,
                            ", histogram max %.0f ns mean %.0f ns", hist_latency_.max_ns,
                            hist_latency_.mean_ns);
  }
  if (skew_seen != kNoSkew) {
    std::snprintf(text + length, sizeof text - length, ", port skew max %.3f ns",
                  static_cast<double>(skew_seen) / kLsbPerNs);
  }
  summary = text;
}
