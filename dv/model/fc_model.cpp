#include "fc_model.h"

#include <algorithm>
#include <cstdio>
#include <set>
#include <sstream>

namespace fc {

namespace {

constexpr int64_t kLow37 = int64_t(1) << 37;
constexpr int64_t kLag = int64_t(1) << 36;
constexpr int64_t kForwardLimit = int64_t(1) << 14;
constexpr int64_t kFarLimit = int64_t(1) << 40;
constexpr unsigned kIdleEnd = 16;
constexpr int64_t kCalSlack = 256;
constexpr size_t kHistoryReach = 448;
constexpr size_t kTakeAllLimit = 16;

int64_t sign_extend(uint64_t value, int bits) {
  uint64_t mask = (uint64_t(1) << bits) - 1;
  value &= mask;
  if (value >> (bits - 1)) return int64_t(value) - int64_t(mask) - 1;
  return int64_t(value);
}

unsigned transaxial(unsigned crystal) { return 16 * (crystal >> 10) + (crystal & 15); }
unsigned ring(unsigned crystal) { return (crystal >> 4) & 63; }
unsigned module_of(unsigned crystal) { return crystal >> 10; }

}  // namespace

// configuration

Bank::Bank() {
  fov.fill(0xFFFFFFFFu);
  span.fill(0x80000000u);
}

unsigned Bank::tof_bin_count() const {
  unsigned bins = tof_bins & 0x3F;
  return bins == 0 ? 1 : bins;
}

bool Bank::fov_accepts(unsigned module_a, unsigned module_b) const {
  unsigned low = std::min(module_a, module_b);
  unsigned high = std::max(module_a, module_b);
  return (fov[low] >> high) & 1;
}

uint32_t span_entry(bool valid, unsigned segment, int plane_base) {
  return (valid ? 0x80000000u : 0) | ((segment & 31u) << 16) | (uint32_t(plane_base) & 0x1FFFu);
}

CalEntry CalEntry::from_u64(uint64_t word) {
  CalEntry entry;
  entry.time_offset = int(sign_extend(word, 9));
  entry.gain = unsigned((word >> 9) & 0x3FFF);
  entry.energy_offset = int(sign_extend(word >> 23, 10));
  entry.energy_lower = unsigned((word >> 33) & 0xFFF);
  entry.energy_upper = unsigned((word >> 45) & 0xFFF);
  entry.dead = (word >> 57) & 1;
  entry.reserved = unsigned(word >> 58);
  return entry;
}

uint64_t CalEntry::to_u64() const {
  uint64_t word = uint64_t(time_offset) & 0x1FF;
  word |= uint64_t(gain & 0x3FFF) << 9;
  word |= (uint64_t(energy_offset) & 0x3FF) << 23;
  word |= uint64_t(energy_lower & 0xFFF) << 33;
  word |= uint64_t(energy_upper & 0xFFF) << 45;
  word |= uint64_t(dead ? 1 : 0) << 57;
  word |= uint64_t(reserved & 0x3F) << 58;
  return word;
}

const char* fate_name(Fate fate) {
  switch (fate) {
    case Fate::kKept: return "kept";
    case Fate::kNoReference: return "no reference";
    case Fate::kOutOfOrder: return "out of order";
    case Fate::kForwardJump: return "forward jump";
    case Fate::kBadCrystal: return "bad crystal";
    case Fate::kLate: return "late";
    case Fate::kDisabled: return "disabled";
    case Fate::kDead: return "dead";
    case Fate::kPileup: return "pile-up";
    case Fate::kEnergyWindow: return "energy window";
  }
  return "?";
}

Global Global::from_build(uint32_t build_register) {
  Global global;
  global.num_links = std::clamp(int(build_register & 0xFF), 1, kMaxLinks);
  global.hist_en = (build_register >> 8) & 1;
  global.delayed_en = (build_register >> 9) & 1;
  return global;
}

bool Warnings::clean() const {
  return late_ambiguous == 0 && epoch_ambiguous == 0 && !reorder_overflow_possible &&
         !history_near_limit && !reference_loss_ambiguous && !late_arm_ambiguous &&
         !enable_change_mid_run && unwritten_table_entries == 0;
}

// records

uint64_t encode_event(RecordKind kind, unsigned tof, unsigned crystal_a, unsigned crystal_b,
                      uint64_t open_time, bool lap) {
  uint64_t word = uint64_t(kind & 3) << 62;
  word |= uint64_t(lap ? 1 : 0) << 61;
  word |= uint64_t(tof & 31) << 56;
  word |= uint64_t(crystal_a & 0x7FFF) << 41;
  word |= uint64_t(crystal_b & 0x7FFF) << 26;
  word |= (open_time >> 6) & 0x3FFFFFF;
  return word;
}

uint64_t encode_marker(RecordKind kind, bool late, unsigned number, uint64_t cut_time, bool lap) {
  uint64_t word = uint64_t(kind & 3) << 62;
  word |= uint64_t(lap ? 1 : 0) << 61;
  word |= uint64_t(late ? 1 : 0) << 60;
  word |= uint64_t(number & 0xFFF) << 48;
  word |= cut_time & kTimeMask;
  return word;
}

DecodedRecord decode_record(uint64_t word) {
  DecodedRecord record;
  record.kind = RecordKind(word >> 62);
  record.lap = (word >> 61) & 1;
  if (record.kind == kRecPrompt || record.kind == kRecDelayed) {
    record.tof = unsigned((word >> 56) & 31);
    record.crystal_a = unsigned((word >> 41) & 0x7FFF);
    record.crystal_b = unsigned((word >> 26) & 0x7FFF);
    record.time_ns = uint32_t(word & 0x3FFFFFF);
  } else {
    record.late = (word >> 60) & 1;
    record.number = unsigned((word >> 48) & 0xFFF);
    record.cut_time = word & kTimeMask;
  }
  return record;
}

std::string record_string(uint64_t word) {
  static const char* kinds[] = {"prompt", "delayed", "frame", "gate"};
  DecodedRecord record = decode_record(word);
  char text[160];
  if (record.kind == kRecPrompt || record.kind == kRecDelayed)
    std::snprintf(text, sizeof text, "%s a=%u b=%u tof=%u time_ns=%u lap=%d (0x%016llx)",
                  kinds[record.kind], record.crystal_a, record.crystal_b, record.tof,
                  record.time_ns, record.lap, static_cast<unsigned long long>(word));
  else
    std::snprintf(text, sizeof text, "%s number=%u late=%d cut=0x%012llx lap=%d (0x%016llx)",
                  kinds[record.kind], record.number, record.late,
                  static_cast<unsigned long long>(record.cut_time), record.lap,
                  static_cast<unsigned long long>(word));
  return text;
}

// model state while beats are fed

Model::Model(const Global& global) : global_(global) {
  epoch_banks_.push_back({Version{0, Bank()}});
  epoch_table_.push_back(0);
  for (auto& table : tables_) table.resize(kCrystals);
  for (int link = 0; link < kMaxLinks; ++link) {
    links_[link].enabled = (global_.link_enable >> link) & 1;
    links_[link].running = links_[link].enabled;
  }
  skew_ = global_.skew;
  counters_.known.fill(true);
  for (int i : {kCntRecordsDrop, kCntRecordsLost, kCntAxiError}) counters_.known[i] = false;
  apply_build();
}

void Model::set_build(uint32_t build_register) {
  Global build = Global::from_build(build_register);
  if (seq_ > 0) warnings_.notes.push_back("build options changed after the first beat");
  global_.num_links = build.num_links;
  global_.hist_en = build.hist_en;
  global_.delayed_en = build.delayed_en;
  apply_build();
}

// without the histogrammer no increment can be lost, so COUNT[23] is known to stay zero
void Model::apply_build() {
  global_.num_links = std::clamp(global_.num_links, 1, kMaxLinks);
  for (int link = global_.num_links; link < kMaxLinks; ++link) {
    links_[link].enabled = false;
    links_[link].running = false;
  }
  counters_.known[kCntHistLost] = !global_.hist_en;
}

int64_t Model::unwrap(uint64_t time48) const {
  if (!ref_valid_) return int64_t(time48 & kTimeMask);
  return ref_unwrapped_ + sign_extend(time48 - uint64_t(ref_unwrapped_), 48);
}

// link timing

void Model::cycle(uint64_t cycle, uint32_t tvalid, uint32_t tready) {
  if (!timed_) {
    timed_ = true;
    unsigned levels = 0;
    while ((1 << levels) < global_.num_links) ++levels;
    lag_ = levels + 6;
    if (opened_) close_cycle();
    cycle_ = cycle;
  } else {
    close_cycle();
    while (cycle_ < cycle) {
      open_cycle(0, ~0u);
      close_cycle();
    }
  }
  open_cycle(tvalid, tready);
}

// applies the enables, skew, backlogs, floors and stall of the current cycle
void Model::open_cycle(uint32_t tvalid, uint32_t tready) {
  opened_ = true;
  if (skew_pending_ && cycle_ >= skew_from_) {
    skew_ = skew_next_;
    skew_pending_ = false;
  }
  int64_t lagged = 0;
  bool lagged_valid = cycle_ >= lag_ && m_at(cycle_ - lag_, &lagged);
  lagged_ = lagged;
  lagged_valid_ = lagged_valid;

  bool accepted = false;
  bool held = false;
  for (int link = 0; link < global_.num_links; ++link) {
    LinkState& state = links_[link];
    if (state.enabled && !state.running && cycle_ >= state.start_cycle) {
      state.running = true;
      state.reference = false;
      state.p_valid = false;
      state.forward_jumps = 0;
      state.backlogged = false;
      state.backlog_ended = false;
      state.floor_valid = lagged_valid;
      state.floor = lagged;
    }
    bool valid = (tvalid >> link) & 1;
    bool ready = (tready >> link) & 1;
    state.idle_cycles = valid ? 0 : std::min(state.idle_cycles + 1, kIdleEnd);
    if (!state.running) continue;

    // lost reference
    if (state.p_valid && lagged_valid) {
      if (state.p < lagged - kLag) {
        state.p_valid = false;
        state.reference = false;
      }
      if (!timed_ && std::llabs(lagged - state.p - kLag) < kAmbiguousBand)
        warnings_.reference_loss_ambiguous = true;
    }

    // backlog
    bool carried = state.backlogged && !state.backlog_ended;
    state.backlogged = (valid && !ready) || carried;
    state.backlog_ended = state.idle_cycles >= kIdleEnd;
    accepted |= valid && ready;
    held |= valid && !ready;
    if (state.backlogged || !lagged_valid) continue;
    int64_t candidate = lagged - int64_t(skew_);
    if (!state.floor_valid || candidate > state.floor) state.floor = candidate;
    state.floor_valid = true;
  }

  stall_ = !accepted && held;
  if (stall_) ++stall_cycles_;
  if (stall_ && m_valid_) m_ += kStallAdvance;
}

void Model::close_cycle() {
  m_history_.push_back(MSample{cycle_, m_valid_, m_});
  while (m_history_.size() > lag_ + 2) m_history_.pop_front();
  if (cycle_delivered_valid_ && (!delivered_valid_ || cycle_delivered_ > delivered_))
    delivered_ = cycle_delivered_;
  delivered_valid_ |= cycle_delivered_valid_;
  cycle_delivered_valid_ = false;
  ++cycle_;
}

bool Model::m_at(uint64_t cycle, int64_t* time) const {
  for (auto it = m_history_.rbegin(); it != m_history_.rend(); ++it) {
    if (it->cycle > cycle) continue;
    *time = it->time;
    return it->valid;
  }
  return false;
}

void Model::deliver(LinkState& state, int64_t time) {
  if (!lagged_valid_ || time >= lagged_ - int64_t(skew_)) state.backlog_ended = true;
  state.p = time;
  state.p_valid = true;
  state.forward_jumps = 0;
  if (!cycle_delivered_valid_ || time > cycle_delivered_) cycle_delivered_ = time;
  cycle_delivered_valid_ = true;
  if (!m_valid_ || time > m_) m_ = time;
  m_valid_ = true;
  ref_valid_ = true;
  ref_unwrapped_ = m_;
}

void Model::forward_jump(LinkState& state, int link) {
  ++counters_.global[kCntOutOfOrder];
  ++counters_.link_loss[link];
  state.forward_jumps = std::min(state.forward_jumps + 1, kForwardJumpLimit);
  if (state.forward_jumps == kForwardJumpLimit) state.reference = false;
}

void Model::set_bank(int select, const Bank& bank) {
  if (select == kShadow) {
    shadow_ = bank;
    return;
  }
  auto& versions = epoch_banks_.back();
  while (!versions.empty() && versions.back().seq == seq_) versions.pop_back();
  versions.push_back(Version{seq_, bank});
}

int Model::active_table_bank() const { return epoch_table_.back(); }

void Model::set_table(int select, unsigned crystal, uint64_t entry) {
  int physical = select == kActive ? active_table_bank() : 1 - active_table_bank();
  if (crystal >= unsigned(global_.num_links) * 1024) return;
  tables_[physical][crystal].push_back(TableWrite{seq_, entry});
}

// a write completed in the current cycle, or before the next beat without cycles
void Model::set_link_enable(uint32_t mask) {
  for (int link = 0; link < global_.num_links; ++link) {
    LinkState& state = links_[link];
    bool enable = (mask >> link) & 1;
    if (enable == state.enabled) continue;
    if (!enable && seq_ > 0) warnings_.enable_change_mid_run = true;
    if (!enable && state.running) {
      state.stopped = true;
      state.stop_cycle = cycle_;
    }
    state.enabled = enable;
    state.running = false;
    state.start_cycle = cycle_ + 1;
    if (timed_) {
      state.start_cycle = cycle_ + kStartCycles;
      if (state.stopped)
        state.start_cycle = std::max(state.start_cycle, state.stop_cycle + kRestartCycles);
    }
  }
}

void Model::set_skew(uint32_t skew) {
  global_.skew = skew & 0xFFFFF;
  skew_pending_ = true;
  skew_next_ = skew & 0xFFFFF;
  skew_from_ = cycle_ + 1;
  if (!opened_) {
    skew_ = skew_next_;
    skew_pending_ = false;
  }
}

void Model::set_hist_initial(uint64_t addr, uint16_t value) {
  hist_initial_[addr & kAddrMask & ~uint64_t(1)] = value;
}

void Model::arm_switch(uint64_t time, bool table_swap, bool new_frame, bool gate,
                       unsigned number) {
  Switch sw;
  sw.seq = seq_;
  sw.time = time & kTimeMask;
  sw.table_swap = table_swap;
  sw.new_frame = new_frame;
  sw.gate = gate;
  sw.number = number & 0xFFF;
  int64_t cut = unwrap(sw.time);

  // the merge cannot have passed max(M - S, slowest link) without backpressure
  if (m_valid_ && cut <= m_) {
    int64_t slowest = m_;
    for (int link = 0; link < global_.num_links; ++link)
      if (links_[link].running && links_[link].p_valid) slowest = std::min(slowest, links_[link].p);
    int64_t merged = std::max(m_ - int64_t(skew_), slowest);
    if (cut <= merged) {
      sw.late = true;
      cut = merged;
    }
    if (std::llabs(unwrap(sw.time) - merged) < kAmbiguousBand) {
      sw.late_ambiguous = true;
      warnings_.late_arm_ambiguous = true;
    }
    if (sw.late)
      warnings_.notes.push_back("switch " + std::to_string(switches_.size()) +
                                " armed late, cut time assumed at the merge watermark");
  }
  sw.cut_time = uint64_t(cut) & kTimeMask;
  switches_.push_back(sw);
  cut_unwrapped_.push_back(cut);

  epoch_banks_.push_back({Version{seq_, shadow_}});
  epoch_table_.push_back(table_swap ? 1 - epoch_table_.back() : epoch_table_.back());
}

void Model::set_late_cut(size_t switch_index, uint64_t cut_time) {
  if (switch_index >= switches_.size()) return;
  Switch& sw = switches_[switch_index];
  sw.cut_given = true;
  sw.cut_time = cut_time & kTimeMask;
  cut_unwrapped_[switch_index] = unwrap(cut_time);
}

void Model::reset() {
  Global global = global_;
  global.link_enable = 0;
  Model fresh(global);
  for (int physical = 0; physical < 2; ++physical)
    for (int crystal = 0; crystal < kCrystals; ++crystal)
      if (!tables_[physical][crystal].empty())
        fresh.tables_[physical][crystal].push_back(
            TableWrite{0, tables_[physical][crystal].back().entry});
  *this = std::move(fresh);
}

void Model::beat(int link, uint64_t tdata) {
  uint64_t seq = seq_++;
  if (!timed_) {
    close_cycle();
    open_cycle(0, ~0u);
  }
  if (link < 0 || link >= global_.num_links) return;
  LinkState& state = links_[link];
  unsigned kind = unsigned(tdata >> 62);

  Single single;
  single.seq = seq;
  single.cycle = cycle_;
  single.link = link;
  single.low_time = tdata & ((uint64_t(1) << 37) - 1);
  single.local = unsigned((tdata >> 37) & 0x7FF);
  single.crystal = unsigned(link) * 1024 + (single.local & 0x3FF);
  single.energy = unsigned((tdata >> 48) & 0xFFF);
  single.pileup = (tdata >> 61) & 1;

  if (!state.running) {
    ++counters_.global[kCntLinkDisabled];
    if (kind == 0) {
      single.fate = Fate::kDisabled;
      singles_.push_back(single);
      raw_unwrapped_.push_back(0);
    }
    return;
  }

  if (kind >= 2) {
    ++counters_.global[kCntFormat];
    ++counters_.link_loss[link];
    return;
  }

  if (kind == 1) {
    uint64_t heartbeat = tdata & kTimeMask;
    int64_t time = unwrap(heartbeat);
    if (state.p_valid) {
      int64_t step = sign_extend(heartbeat - uint64_t(state.p), 48);
      if (step < 0) {
        ++counters_.global[kCntOutOfOrder];
        ++counters_.link_loss[link];
        return;
      }
      if (step >= (state.reference ? kForwardLimit : kFarLimit)) {
        forward_jump(state, link);
        return;
      }
      time = state.p + step;
    }
    state.reference = true;
    deliver(state, time);
    return;
  }

  int64_t raw = 0;
  if (!state.reference) {
    single.fate = Fate::kNoReference;
  } else {
    int64_t step = sign_extend(single.low_time - uint64_t(state.p), 37);
    if (step < 0) {
      single.fate = Fate::kOutOfOrder;
    } else if (step >= kForwardLimit) {
      single.fate = Fate::kForwardJump;
    } else {
      raw = state.p + step;
      single.raw_time = uint64_t(raw) & kTimeMask;
      single.skew_valid = delivered_valid_;
      single.skew = delivered_ - raw;
      deliver(state, raw);
      if (single.local >> 10) {
        single.fate = Fate::kBadCrystal;
      } else if (state.floor_valid) {
        single.late_margin = raw - state.floor;
        if (raw < state.floor) single.fate = Fate::kLate;
        single.late_ambiguous = !timed_ && std::llabs(single.late_margin) < kAmbiguousBand;
        if (single.late_ambiguous) ++warnings_.late_ambiguous;
      }
    }
  }

  switch (single.fate) {
    case Fate::kNoReference: ++counters_.global[kCntNoReference]; break;
    case Fate::kOutOfOrder: ++counters_.global[kCntOutOfOrder]; break;
    case Fate::kBadCrystal: ++counters_.global[kCntBadCrystal]; break;
    case Fate::kLate: ++counters_.global[kCntLate]; break;
    default: break;
  }
  if (single.fate == Fate::kForwardJump) {
    forward_jump(state, link);
  } else if (single.fate == Fate::kKept) {
    ++counters_.link_singles[link];
  } else {
    ++counters_.link_loss[link];
  }
  singles_.push_back(single);
  raw_unwrapped_.push_back(raw);
}

// lookups

const Bank& Model::bank_for(unsigned epoch, uint64_t seq) const {
  const auto& versions = epoch_banks_[epoch];
  const Version* chosen = &versions.front();
  for (const Version& version : versions)
    if (version.seq <= seq) chosen = &version;
  return chosen->bank;
}

uint64_t Model::table_for(int physical, unsigned crystal, uint64_t limit, bool* written) const {
  const auto& writes = tables_[physical][crystal];
  for (auto it = writes.rbegin(); it != writes.rend(); ++it) {
    if (it->seq <= limit) {
      *written = true;
      return it->entry;
    }
  }
  *written = false;
  return 0;
}

// finish

void Model::finish() {
  if (finished_) return;
  finished_ = true;
  calibrate();
  sort_stream();
  pair();
  build_records();
  build_hist();
}

void Model::calibrate() {
  for (size_t i = 0; i < singles_.size(); ++i)
    if (singles_[i].fate == Fate::kKept) merge_order_.push_back(i);
  std::stable_sort(merge_order_.begin(), merge_order_.end(),
                   [&](size_t a, size_t b) { return raw_unwrapped_[a] < raw_unwrapped_[b]; });
  counters_.global[kCntMerged] = merge_order_.size();

  // a switch fires once the merge reaches its cut
  int64_t final_watermark = m_;
  if (m_valid_) {
    int64_t slowest = m_;
    for (int link = 0; link < global_.num_links; ++link)
      if (links_[link].running && links_[link].p_valid) slowest = std::min(slowest, links_[link].p);
    final_watermark = std::max(m_ - int64_t(skew_), slowest);
  }
  int64_t last_raw = merge_order_.empty() ? final_watermark : raw_unwrapped_[merge_order_.back()];
  for (size_t k = 0; k < switches_.size(); ++k)
    switches_[k].fired = cut_unwrapped_[k] <= std::max(final_watermark, last_raw);
  for (size_t k = 1; k < switches_.size(); ++k)
    if (cut_unwrapped_[k] < cut_unwrapped_[k - 1])
      warnings_.notes.push_back("switch " + std::to_string(k) + " cut before the previous cut");

  cal_unwrapped_.assign(singles_.size(), 0);
  for (size_t index : merge_order_) {
    Single& single = singles_[index];
    int64_t raw = raw_unwrapped_[index];

    unsigned epoch = 0;
    for (size_t k = 0; k < switches_.size(); ++k) {
      const Switch& sw = switches_[k];
      int64_t cut = cut_unwrapped_[k];
      if (raw >= cut) epoch = unsigned(k + 1);
      if (sw.cut_given && raw == cut) single.epoch_ambiguous = true;
      if ((sw.late || sw.late_ambiguous) && !sw.cut_given) {
        int64_t time = unwrap(sw.time);
        int64_t low = std::min(time, cut);
        int64_t high = std::max(time, cut) + kAmbiguousBand;
        if (raw >= low && raw < high) single.epoch_ambiguous = true;
      }
    }
    if (single.epoch_ambiguous) ++warnings_.epoch_ambiguous;
    single.epoch = epoch;

    const Bank& bank = bank_for(epoch, single.seq);
    uint64_t arm_seq = epoch == 0 ? 0 : switches_[epoch - 1].seq;
    bool written = false;
    uint64_t word = table_for(epoch_table_[epoch], single.crystal, std::max(arm_seq, single.seq),
                              &written);
    if (!written) ++warnings_.unwritten_table_entries;
    CalEntry entry = CalEntry::from_u64(word);

    int64_t cal = raw + entry.time_offset;
    cal_unwrapped_[index] = cal;
    single.cal_time = uint64_t(cal) & kTimeMask;
    int64_t energy = int64_t((uint64_t(single.energy) * entry.gain) >> 12) + entry.energy_offset;
    single.cal_energy = unsigned(std::clamp<int64_t>(energy, 0, 4095));

    if (entry.dead) {
      single.fate = Fate::kDead;
      ++counters_.global[kCntDead];
    } else if (bank.pileup_reject() && single.pileup) {
      single.fate = Fate::kPileup;
      ++counters_.global[kCntPileup];
    } else if (single.cal_energy < entry.energy_lower || single.cal_energy > entry.energy_upper) {
      single.fate = Fate::kEnergyWindow;
      ++counters_.global[kCntEnergyWindow];
    }
  }
}

void Model::sort_stream() {
  for (size_t index : merge_order_)
    if (singles_[index].fate == Fate::kKept) stream_.push_back(index);
  std::stable_sort(stream_.begin(), stream_.end(), [&](size_t a, size_t b) {
    if (cal_unwrapped_[a] != cal_unwrapped_[b]) return cal_unwrapped_[a] < cal_unwrapped_[b];
    return singles_[a].crystal < singles_[b].crystal;
  });
  for (size_t pos = 0; pos < stream_.size(); ++pos) singles_[stream_[pos]].stream_index = long(pos);

  // replay the 16-entry buffer with the watermark lagging by a few singles, which is the
  // worst case the pipeline allows; a forced release that a later single would precede
  // means the design may drop it
  constexpr size_t kLagSingles = 8;
  constexpr size_t kReorderDepth = 16;
  using Key = std::pair<int64_t, unsigned>;
  std::set<Key> held;
  bool released = false;
  Key last_released{};
  for (size_t position = 0; position < merge_order_.size(); ++position) {
    size_t index = merge_order_[position];
    int64_t watermark = raw_unwrapped_[merge_order_[position >= kLagSingles ? position - kLagSingles : 0]];
    while (!held.empty() && held.begin()->first < watermark - kCalSlack) {
      last_released = *held.begin();
      released = true;
      held.erase(held.begin());
    }
    if (singles_[index].fate != Fate::kKept) continue;
    Key key{cal_unwrapped_[index], singles_[index].crystal};
    if (released && key < last_released) warnings_.reorder_overflow_possible = true;
    held.insert(key);
    if (held.size() > kReorderDepth) {
      last_released = *held.begin();
      released = true;
      held.erase(held.begin());
    }
  }
  if (warnings_.reorder_overflow_possible) counters_.known[kCntReorderDrop] = false;
}

// sorter

void Model::pair() {
  size_t count = stream_.size();
  stream_time_.resize(count);
  for (size_t pos = 0; pos < count; ++pos) stream_time_[pos] = cal_unwrapped_[stream_[pos]];

  size_t pos = 0;
  while (pos < count) {
    size_t opener = stream_[pos];
    unsigned epoch = singles_[opener].epoch;
    const Bank& bank = bank_for(epoch, singles_[opener].seq);
    int64_t end = stream_time_[pos] + bank.window_lsb();

    std::vector<size_t> group{pos};
    size_t next = pos + 1;
    while (next < count && stream_time_[next] < end) group.push_back(next++);

    bool discarded = prompt_events(group, bank, epoch);
    if (global_.delayed_en && !discarded) delayed_events(group, bank, epoch);
    pos = next;
  }
}

bool Model::prompt_events(const std::vector<size_t>& group, const Bank& bank, unsigned epoch) {
  size_t opener = stream_[group[0]];
  auto emit = [&](size_t i, size_t j) {
    size_t a = stream_[group[i]];
    size_t b = stream_[group[j]];
    candidate(false, a, b, cal_unwrapped_[b] - cal_unwrapped_[a], opener, epoch, bank);
  };

  if (group.size() < 2) return false;
  if (group.size() == 2) {
    emit(0, 1);
    return false;
  }

  switch (bank.policy()) {
    case kKillAll:
      return false;
    case kHighestEnergy: {
      size_t first = 0;
      for (size_t i = 1; i < group.size(); ++i)
        if (singles_[stream_[group[i]]].cal_energy > singles_[stream_[group[first]]].cal_energy)
          first = i;
      size_t second = first == 0 ? 1 : 0;
      for (size_t i = 0; i < group.size(); ++i)
        if (i != first &&
            singles_[stream_[group[i]]].cal_energy > singles_[stream_[group[second]]].cal_energy)
          second = i;
      emit(std::min(first, second), std::max(first, second));
      return false;
    }
    default:
      if (group.size() > kTakeAllLimit) {
        ++counters_.global[kCntPromptOver];
        return true;
      }
      for (size_t i = 0; i < group.size(); ++i)
        for (size_t j = i + 1; j < group.size(); ++j) emit(i, j);
      return false;
  }
}

void Model::delayed_events(const std::vector<size_t>& group, const Bank& bank, unsigned epoch) {
  size_t opener_pos = group[0];
  size_t opener = stream_[opener_pos];
  int64_t delay = bank.delay_lsb();
  int64_t low = stream_time_[opener_pos] - delay;
  int64_t high = low + bank.window_lsb();
  size_t first = size_t(std::lower_bound(stream_time_.begin(), stream_time_.end(), low) -
                        stream_time_.begin());
  size_t last = size_t(std::lower_bound(stream_time_.begin(), stream_time_.end(), high) -
                       stream_time_.begin());

  // window start, the first member or else the first single at or after t0 - D, counted back
  // from the last member of the prompt group
  size_t last_member = group.back();
  size_t distance = first < last_member ? last_member - first : 0;
  if (distance > kHistoryReach) {
    ++counters_.global[kCntHistoryLost];
    return;
  }
  if (first >= last) return;

  auto emit = [&](size_t member, size_t delayed) {
    candidate(true, member, delayed, cal_unwrapped_[delayed] + delay - cal_unwrapped_[member],
              opener, epoch, bank);
  };
  size_t members = last - first;

  switch (bank.policy()) {
    case kKillAll:
      if (members == 1) emit(opener, stream_[first]);
      return;
    case kHighestEnergy: {
      size_t best = first;
      for (size_t pos = first + 1; pos < last; ++pos)
        if (singles_[stream_[pos]].cal_energy > singles_[stream_[best]].cal_energy) best = pos;
      emit(opener, stream_[best]);
      return;
    }
    default:
      if (members > kTakeAllLimit) {
        ++counters_.global[kCntDelayedOver];
        return;
      }
      for (size_t pos = first; pos < last; ++pos) {
        size_t delayed = stream_[pos];
        emit(opener, delayed);
        for (size_t i = 1; i < group.size(); ++i) {
          size_t member = stream_[group[i]];
          if (cal_unwrapped_[member] < cal_unwrapped_[delayed] + delay) emit(member, delayed);
        }
      }
      return;
  }
}

// fov, lor and tof

void Model::candidate(bool delayed, size_t a, size_t b, int64_t dt, size_t opener, unsigned epoch,
                      const Bank& bank) {
  Event event;
  event.delayed = delayed;
  event.epoch = epoch;
  event.opener = opener;
  event.open_time = singles_[opener].cal_time;

  unsigned crystal_a = singles_[a].crystal;
  unsigned crystal_b = singles_[b].crystal;
  event.single_a = a;
  event.single_b = b;
  event.crystal_a = crystal_a;
  event.crystal_b = crystal_b;
  event.dt = dt;

  if (!bank.fov_accepts(module_of(crystal_a), module_of(crystal_b))) {
    event.reject = Reject::kFov;
    ++counters_.global[kCntFovReject];
    events_.push_back(event);
    return;
  }

  int64_t trans_a = transaxial(crystal_a);
  int64_t trans_b = transaxial(crystal_b);
  int64_t ring_a = ring(crystal_a);
  int64_t ring_b = ring(crystal_b);
  auto swap_ends = [&]() {
    std::swap(a, b);
    std::swap(crystal_a, crystal_b);
    std::swap(trans_a, trans_b);
    std::swap(ring_a, ring_b);
    dt = -dt;
  };

  if (trans_a > trans_b || (trans_a == trans_b && ring_a > ring_b)) swap_ends();
  int64_t sum = trans_a + trans_b;
  int64_t diff = trans_b - trans_a;
  if (sum >= 512) {
    sum -= 512;
    diff = 512 - diff;
    swap_ends();
  }
  event.single_a = a;
  event.single_b = b;
  event.crystal_a = crystal_a;
  event.crystal_b = crystal_b;
  event.dt = dt;
  event.view = unsigned(sum >> 1);

  int64_t half = bank.radial_half();
  int64_t radial = diff + half - 256;
  if (trans_a == trans_b || radial < 0 || radial >= 2 * half) {
    event.reject = Reject::kRadial;
    ++counters_.global[kCntRadialReject];
    events_.push_back(event);
    return;
  }
  event.radial = unsigned(radial);

  uint32_t span = bank.span[size_t(ring_b - ring_a + 63)];
  if (!(span >> 31)) {
    event.reject = Reject::kSpan;
    ++counters_.global[kCntSpanReject];
    events_.push_back(event);
    return;
  }
  event.segment = (span >> 16) & 31;
  event.plane = unsigned((sign_extend(span, 13) + ring_a + ring_b) & 0x1FFF);

  int64_t x = dt + int64_t(bank.tof_half_lsb());
  if (x < 0)
    event.tof = 0;
  else
    event.tof = unsigned(std::min<int64_t>((x * int64_t(bank.tof_recip_value())) >> 16,
                                           int64_t(bank.tof_bin_count()) - 1));

  ++counters_.global[delayed ? kCntDelayeds : kCntPrompts];
  event.to_list = delayed ? bank.list_delayed() : bank.list_prompt();
  event.to_hist = global_.hist_en && (delayed ? bank.hist_delayed() : bank.hist_prompt());
  uint64_t base = (delayed ? bank.hist_delayed_base : bank.hist_prompt_base) & kAddrMask;
  uint64_t index = uint64_t(event.plane) * bank.stride_plane +
                   uint64_t(event.view) * bank.stride_view +
                   uint64_t(event.radial) * bank.stride_radial + event.tof;
  event.hist_addr = ((base & ~uint64_t(1)) + 2 * index) & kAddrMask;
  events_.push_back(event);
}

// outputs

void Model::build_records() {
  unsigned epochs = unsigned(epoch_banks_.size());
  std::vector<std::vector<size_t>> by_epoch(epochs);
  for (size_t i = 0; i < events_.size(); ++i)
    if (events_[i].reject == Reject::kNone) by_epoch[events_[i].epoch].push_back(i);

  for (unsigned epoch = 0; epoch < epochs; ++epoch) {
    if (epoch > 0) {
      size_t k = epoch - 1;
      const Switch& sw = switches_[k];
      if (!sw.fired) break;
      for (RecordKind kind : {kRecFrame, kRecGate}) {
        if ((kind == kRecFrame && !sw.new_frame) || (kind == kRecGate && !sw.gate)) continue;
        Record record;
        record.kind = kind;
        record.switch_index = long(k);
        record.word = encode_marker(kind, sw.late, sw.number, sw.cut_time);
        records_.push_back(record);
      }
    }
    for (size_t i : by_epoch[epoch]) {
      const Event& event = events_[i];
      event_order_.push_back(i);
      if (!event.to_list) continue;
      Record record;
      record.kind = event.delayed ? kRecDelayed : kRecPrompt;
      record.event = long(i);
      record.word =
          encode_event(record.kind, event.tof, event.crystal_a, event.crystal_b, event.open_time);
      records_.push_back(record);
    }
  }
  counters_.global[kCntRecords] = records_.size();
}

void Model::build_hist() {
  for (size_t i : event_order_) {
    const Event& event = events_[i];
    if (!event.to_hist) continue;
    ++counters_.global[kCntHistIncr];
    auto found = hist_.find(event.hist_addr);
    if (found == hist_.end()) {
      auto initial = hist_initial_.find(event.hist_addr);
      uint16_t start = initial == hist_initial_.end() ? 0 : initial->second;
      found = hist_.emplace(event.hist_addr, start).first;
    }
    if (found->second == 0xFFFF)
      ++counters_.global[kCntHistSat];
    else
      ++found->second;
  }
}

uint32_t Model::irq_raw() const {
  uint32_t raw = 0;
  for (const Switch& sw : switches_) {
    if (!sw.fired) continue;
    raw |= 1u << 0;
    if (sw.new_frame && global_.hist_en) raw |= 1u << 1;
    if (sw.late) raw |= 1u << 2;
  }
  for (int link = 0; link < kMaxLinks; ++link)
    if (counters_.link_loss[link]) raw |= 1u << 7;
  return raw;
}

uint32_t Model::status() const {
  uint32_t value = 0;
  int table = 0;
  bool late = false;
  unsigned fired = 0;
  for (const Switch& sw : switches_) {
    if (!sw.fired) break;
    ++fired;
    if (sw.table_swap) table ^= 1;
    late = sw.late;
  }
  value |= fired & 1;
  value |= uint32_t(table) << 1;
  if (fired < switches_.size()) value |= 0xC;
  value |= uint32_t(late) << 4;
  return value;
}

// comparison

namespace {

struct Segment {
  std::vector<uint64_t> prompts;
  std::vector<uint64_t> delayeds;
};

constexpr uint64_t kLapBit = uint64_t(1) << 61;

void split(const std::vector<uint64_t>& words, std::vector<Segment>* segments,
           std::vector<uint64_t>* markers) {
  segments->assign(1, Segment());
  for (uint64_t word : words) {
    word &= ~kLapBit;
    unsigned kind = unsigned(word >> 62);
    if (kind >= 2) {
      markers->push_back(word);
      segments->push_back(Segment());
    } else if (kind == kRecPrompt) {
      segments->back().prompts.push_back(word);
    } else {
      segments->back().delayeds.push_back(word);
    }
  }
}

void compare_list(const char* what, size_t segment, const std::vector<uint64_t>& expected,
                  const std::vector<uint64_t>& actual, std::ostringstream& report, int* lines) {
  size_t common = std::min(expected.size(), actual.size());
  for (size_t i = 0; i < common; ++i) {
    if (expected[i] == actual[i]) continue;
    if ((*lines)++ < 20)
      report << "epoch segment " << segment << " " << what << " " << i << ": expected "
             << record_string(expected[i]) << ", got " << record_string(actual[i]) << "\n";
    return;
  }
  if (expected.size() != actual.size() && (*lines)++ < 20)
    report << "epoch segment " << segment << " " << what << " count: expected "
           << expected.size() << ", got " << actual.size() << "\n";
}

}  // namespace

std::string compare_records(const std::vector<Record>& expected,
                            const std::vector<uint64_t>& actual) {
  std::vector<uint64_t> expected_words;
  for (const Record& record : expected) expected_words.push_back(record.word);

  std::vector<Segment> want, got;
  std::vector<uint64_t> want_markers, got_markers;
  split(expected_words, &want, &want_markers);
  split(actual, &got, &got_markers);

  std::ostringstream report;
  int lines = 0;
  if (want_markers.size() != got_markers.size())
    report << "markers: expected " << want_markers.size() << ", got " << got_markers.size()
           << "\n";
  for (size_t i = 0; i < std::min(want_markers.size(), got_markers.size()); ++i)
    if (want_markers[i] != got_markers[i] && lines++ < 20)
      report << "marker " << i << ": expected " << record_string(want_markers[i]) << ", got "
             << record_string(got_markers[i]) << "\n";
  for (size_t i = 0; i < std::min(want.size(), got.size()); ++i) {
    compare_list("prompt", i, want[i].prompts, got[i].prompts, report, &lines);
    compare_list("delayed", i, want[i].delayeds, got[i].delayeds, report, &lines);
  }
  if (lines > 20) report << (lines - 20) << " more differences\n";
  return report.str();
}

std::string compare_hist(const std::map<uint64_t, uint16_t>& expected,
                         const std::function<uint16_t(uint64_t)>& read) {
  std::ostringstream report;
  int lines = 0;
  for (const auto& [addr, value] : expected) {
    uint16_t actual = read(addr);
    if (actual == value) continue;
    if (lines++ < 20)
      report << "histogram 0x" << std::hex << addr << std::dec << ": expected " << value
             << ", got " << actual << "\n";
  }
  if (lines > 20) report << (lines - 20) << " more differences\n";
  return report.str();
}

std::string compare_counters(const Counters& expected, const std::vector<uint32_t>& global,
                             const std::vector<uint32_t>& link_singles,
                             const std::vector<uint32_t>& link_loss) {
  std::ostringstream report;
  for (size_t i = 0; i < global.size() && i < size_t(kNumCounters); ++i)
    if (expected.known[i] && uint32_t(expected.global[i]) != global[i])
      report << "COUNT[" << i << "]: expected " << uint32_t(expected.global[i]) << ", got "
             << global[i] << "\n";
  for (size_t n = 0; n < link_singles.size() && n < size_t(kMaxLinks); ++n)
    if (uint32_t(expected.link_singles[n]) != link_singles[n])
      report << "LINK_SINGLES[" << n << "]: expected " << uint32_t(expected.link_singles[n])
             << ", got " << link_singles[n] << "\n";
  for (size_t n = 0; n < link_loss.size() && n < size_t(kMaxLinks); ++n)
    if (uint32_t(expected.link_loss[n]) != link_loss[n])
      report << "LINK_LOSS[" << n << "]: expected " << uint32_t(expected.link_loss[n])
             << ", got " << link_loss[n] << "\n";
  return report.str();
}

}  // namespace fc
