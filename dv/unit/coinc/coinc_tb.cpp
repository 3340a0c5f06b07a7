#include "Vtb_coinc.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

namespace {

constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;
constexpr int kGroupMax = 16;
constexpr int kCalSlack = 256;

enum Policy { kTakeAll = 0, kKillAll = 1, kHighest = 2 };

struct Bank {
  int window;
  int delay;
  int policy;
  uint32_t fov[32];
};

struct Single {
  uint64_t t;
  int crystal;
  int energy;
  int gen;
};

struct Switch {
  uint64_t cut;
  int flags;
  int late;
};

struct Item {
  bool token;
  Single single;
  int switch_index;
  uint64_t order_time;
};

struct Event {
  bool token;
  int epoch;
  bool delayed;
  int a;
  int b;
  int dt;
  uint64_t open_time;
  int flags;
  int late;
  int window;
};

struct Counts {
  uint64_t prompt_over = 0;
  uint64_t delayed_over = 0;
  uint64_t history_lost = 0;
  uint64_t fov_reject = 0;
};

struct TestCfg {
  std::string name;
  uint32_t seed;
  int policy[2];
  int window[2];
  int delay[2];
  int switches;
  int spacing;
  int clusters;
  int in_idle_pct;
  int out_stall_pct;
  bool fov_holes;
  uint64_t base;
  bool lossy;
  int reset_at;
  int burst_pct = 50;
  int band_new_pct = 70;
  bool paced = false;
  int later_delay[2] = {0, 0};
  int long_stall = 0;
  int first_arm_at = 0;
  int arm_lead = 40;
  int dense_block = 0;
  bool at_limit = false;
  bool backlog = false;
};

int tag_of(int gen) { return gen & 1; }

bool fov_accepts(const Bank& bank, int a, int b) {
  int ma = a >> 10;
  int mb = b >> 10;
  int row = std::min(ma, mb);
  int col = std::max(ma, mb);
  return (bank.fov[row] >> col) & 1u;
}

// reference of the prompt and delayed rules, one group at a time
struct Model {
  const std::vector<Bank>* banks;
  bool delayed_en;
  std::vector<std::vector<Event>> prompt;
  std::vector<std::vector<Event>> delayed;
  uint64_t prompt_over = 0;
  uint64_t delayed_over = 0;
  uint64_t history_lost = 0;
  uint64_t fov_reject = 0;
  uint64_t kept_at_limit = 0;
  uint64_t lost_past_limit = 0;
  int windows = 0;

  // a window whose start lies more than 448 singles before the last prompt member is lost
  static constexpr size_t kLossLimit = 448;

  void emit(std::vector<Event>& list, const Bank& bank, int epoch, bool is_delayed,
            const Single& a, const Single& b, int dt, uint64_t open_time) {
    if (!fov_accepts(bank, a.crystal, b.crystal)) {
      fov_reject++;
      return;
    }
    Event e{};
    e.epoch = epoch;
    e.delayed = is_delayed;
    e.a = a.crystal;
    e.b = b.crystal;
    e.dt = dt;
    e.open_time = open_time & kTimeMask;
    e.window = windows;
    list.push_back(e);
  }

  static size_t highest(const std::vector<Single>& list, size_t skip) {
    size_t best = SIZE_MAX;
    for (size_t k = 0; k < list.size(); k++) {
      if (k == skip) continue;
      if (best == SIZE_MAX || list[k].energy > list[best].energy) best = k;
    }
    return best;
  }

  void run(const std::vector<Single>& stream, int generations) {
    prompt.assign(generations, {});
    delayed.assign(generations, {});
    size_t i = 0;
    while (i < stream.size()) {
      const Single& opener = stream[i];
      int epoch = tag_of(opener.gen);
      const Bank& bank = (*banks)[opener.gen];
      uint64_t t0 = opener.t;
      size_t j = i + 1;
      while (j < stream.size() && stream[j].t < t0 + bank.window) j++;
      std::vector<Single> group(stream.begin() + i, stream.begin() + j);
      auto& plist = prompt[opener.gen];
      auto& dlist = delayed[opener.gen];
      size_t n = group.size();
      bool over = false;
      windows++;

      // prompt
      if (n == 2) {
        emit(plist, bank, epoch, false, group[0], group[1], int(group[1].t - group[0].t), t0);
      } else if (n >= 3) {
        if (bank.policy == kTakeAll) {
          if (n > kGroupMax) {
            over = true;
            prompt_over++;
          } else {
            for (size_t x = 0; x < n; x++)
              for (size_t y = x + 1; y < n; y++)
                emit(plist, bank, epoch, false, group[x], group[y],
                     int(group[y].t - group[x].t), t0);
          }
        } else if (bank.policy == kHighest) {
          size_t first = highest(group, SIZE_MAX);
          size_t second = highest(group, first);
          size_t x = std::min(first, second);
          size_t y = std::max(first, second);
          emit(plist, bank, epoch, false, group[x], group[y], int(group[y].t - group[x].t),
               t0);
        }
      }

      // delayed
      if (delayed_en && !over) {
        // signed, so that a window before the first single of the stream starts at position 0
        int64_t start = int64_t(t0) - bank.delay;
        int64_t stop = start + bank.window;
        auto by_time = [](const Single& x, int64_t t) { return int64_t(x.t) < t; };
        size_t first = size_t(std::lower_bound(stream.begin(), stream.end(), start, by_time) -
                              stream.begin());
        size_t last = size_t(std::lower_bound(stream.begin(), stream.end(), stop, by_time) -
                             stream.begin());
        size_t distance = j - 1 - first;
        bool lost = distance > kLossLimit;
        if (lost) history_lost++;
        if (distance == kLossLimit) kept_at_limit++;
        if (distance == kLossLimit + 1) lost_past_limit++;
        if (first == last || lost) {
          i = j;
          continue;
        }
        std::vector<Single> members(stream.begin() + first, stream.begin() + last);
        auto delayed_dt = [&](const Single& a, const Single& d) {
          return int(int64_t(d.t + bank.delay) - int64_t(a.t));
        };
        if (bank.policy == kTakeAll) {
          if (members.size() > size_t(kGroupMax)) {
            delayed_over++;
          } else {
            for (const Single& d : members) {
              emit(dlist, bank, epoch, true, opener, d, delayed_dt(opener, d), t0);
              for (size_t m = 1; m < n; m++) {
                if (group[m].t < d.t + bank.delay)
                  emit(dlist, bank, epoch, true, group[m], d, delayed_dt(group[m], d), t0);
              }
            }
          }
        } else if (bank.policy == kKillAll) {
          if (members.size() == 1)
            emit(dlist, bank, epoch, true, opener, members[0], delayed_dt(opener, members[0]),
                 t0);
        } else {
          size_t best = highest(members, SIZE_MAX);
          emit(dlist, bank, epoch, true, opener, members[best],
               delayed_dt(opener, members[best]), t0);
        }
      }
      i = j;
    }
  }
};

struct Stimulus {
  std::vector<Single> singles;
  std::vector<Switch> switches;
  std::vector<Item> items;
};

// clustered or dense singles, with epoch switches cut into the stream
Stimulus make_stimulus(const TestCfg& cfg, std::mt19937_64& rng) {
  Stimulus stim;
  auto uniform = [&](int lo, int hi) { return int(rng() % uint64_t(hi - lo + 1)) + lo; };
  auto crystal = [&]() { return uniform(0, 31) * 1024 + uniform(0, 1023); };
  auto energy = [&]() { return 300 + uniform(0, 7); };
  std::vector<Single> raw;
  uint64_t t = cfg.base;
  int max_window = std::max(cfg.window[0], cfg.window[1]);
  int max_delay = std::max(cfg.delay[0], cfg.delay[1]);
  t += uint64_t(max_delay) + 4096;
  for (int c = 0; c < cfg.clusters; c++) {
    if (cfg.spacing > 1) {
      std::exponential_distribution<double> gap(1.0 / cfg.spacing);
      t += uint64_t(gap(rng));
      raw.push_back({t, crystal(), energy(), 0});
    } else if (cfg.spacing == 1) {
      t += uint64_t(uniform(0, 100) < 30 ? uniform(0, 8) : uniform(0, max_window));
      raw.push_back({t, crystal(), energy(), 0});
    }
    // bursty and lossy streams also carry groups over the take-all limit
    if ((cfg.spacing == 1 || (cfg.spacing > 1 && cfg.lossy)) && uniform(0, 99) < 2) {
      for (int k = 0; k < 17; k++)
        raw.push_back({t + uint64_t(uniform(0, std::min(cfg.window[0], cfg.window[1]) - 1)),
                       crystal(), energy(), 0});
    }
    if (cfg.spacing > 0) continue;
    t += uint64_t(uniform(2 * max_window, 12 * max_window));
    int window = cfg.window[0];
    int delay = cfg.delay[0];
    if (uniform(0, 1)) {
      window = cfg.window[1];
      delay = cfg.delay[1];
    }
    auto cluster = [&](uint64_t at, int size, int span) {
      for (int k = 0; k < size; k++) {
        uint64_t offset = (k == 0) ? 0 : uint64_t(uniform(0, span - 1));
        raw.push_back({at + offset, crystal(), energy(), 0});
      }
    };
    switch (uniform(0, 9)) {
      case 0:
        raw.push_back({t, crystal(), energy(), 0});
        raw.push_back({t + uint64_t(window), crystal(), energy(), 0});
        break;
      case 1:
        raw.push_back({t, crystal(), energy(), 0});
        raw.push_back({t + uint64_t(window) - 1, crystal(), energy(), 0});
        break;
      case 2:
        cluster(t, 3, window);
        break;
      case 3:
        cluster(t, 9, window);
        break;
      case 4:
        cluster(t, 17, window);
        break;
      case 5:
        cluster(t, uniform(1, 2), window);
        raw.push_back({t - uint64_t(delay), crystal(), energy(), 0});
        raw.push_back({t - uint64_t(delay) + uint64_t(window) - 1, crystal(), energy(), 0});
        raw.push_back({t - uint64_t(delay) + uint64_t(window), crystal(), energy(), 0});
        break;
      case 6:
        cluster(t, uniform(1, 4), window);
        cluster(t - uint64_t(delay), uniform(1, 3), window);
        break;
      case 7:
        cluster(t, uniform(2, 5), window);
        cluster(t - uint64_t(delay), 17, window);
        break;
      case 8:
        cluster(t, uniform(1, 3), window);
        raw.push_back({t - uint64_t(delay) - 1, crystal(), energy(), 0});
        break;
      default:
        cluster(t, uniform(1, 6), window);
        break;
    }
  }
  std::sort(raw.begin(), raw.end(), [](const Single& x, const Single& y) {
    return x.t != y.t ? x.t < y.t : x.crystal < y.crystal;
  });
  raw.erase(std::unique(raw.begin(), raw.end(),
                        [](const Single& x, const Single& y) {
                          return x.t == y.t && x.crystal == y.crystal;
                        }),
            raw.end());

  // singles 4 LSB apart, placed just after the start of the first new-epoch windows, so that those
  // with switches, windows start behind the cursor rewound at arming; without, a second block
  // one delay later has its own delayed windows full, so the history falls behind the writer
  if (cfg.dense_block > 0 && !raw.empty()) {
    uint64_t cut = raw.front().t + (raw.back().t - raw.front().t) / uint64_t(cfg.switches + 1);
    uint64_t at = cut - uint64_t(cfg.delay[1]) + 500;
    for (int k = 0; k < cfg.dense_block; k++) {
      raw.push_back({at + 4 * uint64_t(k), crystal(), energy(), 0});
      if (cfg.switches == 0)
        raw.push_back({at + uint64_t(cfg.delay[0]) + 4 * uint64_t(k), crystal(), energy(), 0});
    }
    std::sort(raw.begin(), raw.end(), [](const Single& x, const Single& y) {
      return x.t != y.t ? x.t < y.t : x.crystal < y.crystal;
    });
    raw.erase(std::unique(raw.begin(), raw.end(),
                          [](const Single& x, const Single& y) {
                            return x.t == y.t && x.crystal == y.crystal;
                          }),
              raw.end());
  }

  // switch cuts, far apart
  if (cfg.switches > 0 && !raw.empty()) {
    uint64_t first = raw.front().t;
    uint64_t last = raw.back().t;
    uint64_t span = last - first;
    for (int k = 0; k < cfg.switches; k++) {
      uint64_t cut = first + span * uint64_t(k + 1) / uint64_t(cfg.switches + 1);
      stim.switches.push_back({cut, uniform(0, 7), uniform(0, 1)});
    }
  }

  // openers as close as the new window allows across the band, to fill the hold queue
  int min_window = std::min(cfg.window[0], cfg.window[1]);
  for (const Switch& sw : stim.switches) {
    if (uniform(0, 99) >= cfg.burst_pct) continue;
    for (uint64_t at = sw.cut - kCalSlack; at < sw.cut + kCalSlack + uint64_t(max_window);
         at += uint64_t(min_window + uniform(0, 8)))
      raw.push_back({at, crystal(), energy(), 0});
  }
  std::sort(raw.begin(), raw.end(), [](const Single& x, const Single& y) {
    return x.t != y.t ? x.t < y.t : x.crystal < y.crystal;
  });
  raw.erase(std::unique(raw.begin(), raw.end(),
                        [](const Single& x, const Single& y) {
                          return x.t == y.t && x.crystal == y.crystal;
                        }),
            raw.end());
  for (Single& s : raw) {
    int gen = 0;
    for (size_t k = 0; k < stim.switches.size(); k++) {
      uint64_t cut = stim.switches[k].cut;
      bool fresh;
      if (s.t + kCalSlack < cut + 0) {
        fresh = false;
      } else if (s.t >= cut + kCalSlack - 1) {
        fresh = true;
      } else {
        fresh = uniform(0, 99) < cfg.band_new_pct;
      }
      if (fresh) gen = int(k) + 1;
    }
    s.gen = gen;
  }
  stim.singles = raw;

  size_t next_switch = 0;
  for (const Single& s : raw) {
    while (next_switch < stim.switches.size() &&
           s.t >= stim.switches[next_switch].cut - kCalSlack) {
      Item token{};
      token.token = true;
      token.switch_index = int(next_switch);
      token.order_time = stim.switches[next_switch].cut - kCalSlack;
      stim.items.push_back(token);
      next_switch++;
    }
    Item item{};
    item.single = s;
    item.order_time = s.t;
    stim.items.push_back(item);
  }
  return stim;
}

void set_bit(VlWide<64>& wide, int bit, bool value) {
  uint32_t mask = 1u << (bit & 31);
  if (value)
    wide[bit >> 5] |= mask;
  else
    wide[bit >> 5] &= ~mask;
}

int run_test(const TestCfg& cfg, bool delayed_en) {
  std::mt19937_64 rng(cfg.seed);
  auto uniform = [&](int lo, int hi) { return int(rng() % uint64_t(hi - lo + 1)) + lo; };

  Bank banks[2];
  for (int e = 0; e < 2; e++) {
    banks[e].window = cfg.window[e];
    banks[e].delay = cfg.delay[e];
    banks[e].policy = cfg.policy[e];
    for (int r = 0; r < 32; r++) {
      banks[e].fov[r] = 0xffffffffu;
      if (cfg.fov_holes) {
        for (int c = 0; c < 32; c++) {
          if (uniform(0, 99) < 15) banks[e].fov[r] &= ~(1u << c);
        }
      }
    }
  }

  Stimulus stim = make_stimulus(cfg, rng);
  int generations = int(stim.switches.size()) + 1;

  // each generation uses its tag's bank, with a new delay from the second use of a tag on
  std::vector<Bank> gen_bank;
  for (int g = 0; g < generations; g++) {
    Bank bank = banks[tag_of(g)];
    if (g >= 2 && cfg.later_delay[tag_of(g)] != 0) bank.delay = cfg.later_delay[tag_of(g)];
    gen_bank.push_back(bank);
  }
  Model model{&gen_bank, delayed_en, {}, {}, 0, {}, {}, {}, 0};
  model.run(stim.singles, generations);

  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  auto dut = std::make_unique<Vtb_coinc>(context.get());

  // software writes the bank of a tag while the tag is idle
  auto load_bank = [&](int tag, const Bank& bank) {
    dut->window_i =
        (dut->window_i & ~(0x3ffu << (10 * tag))) | (uint32_t(bank.window) << (10 * tag));
    dut->delay_i = (dut->delay_i & ~(uint64_t(0x1ffff) << (17 * tag))) |
                   (uint64_t(bank.delay) << (17 * tag));
    dut->policy_i = uint8_t((dut->policy_i & ~(3u << (2 * tag))) | (bank.policy << (2 * tag)));
    for (int r = 0; r < 32; r++)
      for (int c = 0; c < 32; c++)
        set_bit(dut->fov_i, tag * 1024 + r * 32 + c, (bank.fov[r] >> c) & 1u);
  };
  dut->window_i = 0;
  dut->delay_i = 0;
  dut->policy_i = 0;
  load_bank(0, gen_bank[0]);
  load_bank(1, generations > 1 ? gen_bank[1] : banks[1]);

  dut->clk_i = 0;
  dut->rst_ni = 0;
  dut->in_valid_i = 0;
  dut->out_ready_i = 0;
  dut->wmark_valid_i = 0;
  dut->wmark_time_i = 0;
  dut->arm_i = 0;
  dut->active_epoch_i = 0;
  dut->eval();

  auto tick = [&]() {
    dut->clk_i = 1;
    dut->eval();
    context->timeInc(1);
    dut->clk_i = 0;
    dut->eval();
    context->timeInc(1);
  };
  for (int k = 0; k < 5; k++) tick();
  dut->rst_ni = 1;
  int errors = 0;

  // traffic that a reset cuts off, then the checked stream from the first cycle after it
  if (cfg.reset_at > 0) {
    TestCfg first_cfg = cfg;
    first_cfg.switches = 1;
    Stimulus first = make_stimulus(first_cfg, rng);
    size_t sent = 0;
    for (int k = 0; k < cfg.reset_at && sent < first.items.size(); k++) {
      const Item& item = first.items[sent];
      dut->in_valid_i = 1;
      dut->in_token_i = item.token;
      dut->in_epoch_i = item.token ? 0 : tag_of(item.single.gen);
      dut->in_time_i = (item.token ? first.switches[0].cut : item.single.t) & kTimeMask;
      dut->in_crystal_i = item.single.crystal;
      dut->in_energy_i = item.single.energy;
      dut->wmark_valid_i = sent > 0;
      dut->wmark_time_i = (sent > 0 ? first.items[sent - 1].order_time : 0) & kTimeMask;
      dut->arm_i = item.token ? 0 : 1;
      dut->out_ready_i = uniform(0, 99) >= cfg.out_stall_pct;
      dut->eval();
      if (dut->in_ready_o) sent++;
      tick();
    }
    dut->rst_ni = 0;
    dut->eval();
    for (int k = 0; k < 4; k++) {
      if (dut->in_ready_o || dut->out_valid_o) {
        std::printf("%s: transfer offered in reset\n", cfg.name.c_str());
        errors++;
      }
      tick();
    }
    dut->in_valid_i = 0;
    dut->arm_i = 0;
    dut->wmark_valid_i = 0;
    dut->rst_ni = 1;
    dut->eval();
    if (dut->in_ready_o || dut->out_valid_o) {
      std::printf("%s: transfer offered in the first cycle after reset\n", cfg.name.c_str());
      errors++;
    }
  } else {
    for (int k = 0; k < 2 || !dut->fov_loaded_o; k++) tick();
  }

  size_t next_item = 0;
  bool presenting = false;
  uint64_t wmark = 0;
  bool wmark_valid = false;
  uint64_t last_order = 0;
  int gen_out = 0;
  size_t prompt_pos = 0;
  size_t delayed_pos = 0;
  Counts seen;
  uint64_t cycle = 0;
  uint64_t idle = 0;
  int active_epoch = 0;
  uint64_t prompt_events = 0;
  uint64_t delayed_events = 0;
  uint64_t in_stalls = 0;
  uint64_t backlog_cycles = 0;
  double backlog_max = 0;
  int stall_left = 0;

  // arm each switch a few items ahead of its token
  std::vector<size_t> token_index;
  for (size_t k = 0; k < stim.items.size(); k++)
    if (stim.items[k].token) token_index.push_back(k);
  size_t next_arm = 0;
  int loaded_for = -1;

  auto fail = [&](const char* what) {
    if (errors < 10)
      std::printf("%s: cycle %llu gen %d prompt %zu delayed %zu: %s\n", cfg.name.c_str(),
                  (unsigned long long)cycle, gen_out, prompt_pos, delayed_pos, what);
    errors++;
  };

  while (true) {
    cycle++;
    // drive inputs
    // a paced stream offers each item once the clock (150.6 LSB per cycle) has reached its time
    bool due = true;
    if (cfg.paced && next_item < stim.items.size()) {
      uint64_t elapsed = stim.items[next_item].order_time - stim.items.front().order_time;
      due = double(elapsed) <= double(cycle) * 150.6;
      if (due) backlog_max = std::max(backlog_max, double(cycle) - double(elapsed) / 150.6);
    }
    if (!presenting && next_item < stim.items.size() && due &&
        uniform(0, 99) >= cfg.in_idle_pct) {
      const Item& item = stim.items[next_item];
      presenting = true;
      dut->in_valid_i = 1;
      dut->in_token_i = item.token;
      if (item.token) {
        const Switch& sw = stim.switches[item.switch_index];
        dut->in_epoch_i = tag_of(item.switch_index);
        dut->in_time_i = sw.cut & kTimeMask;
        dut->in_crystal_i = 0;
        dut->in_energy_i = 0;
        dut->in_flags_i = sw.flags;
        dut->in_late_i = sw.late;
      } else {
        dut->in_epoch_i = tag_of(item.single.gen);
        dut->in_time_i = item.single.t & kTimeMask;
        dut->in_crystal_i = item.single.crystal;
        dut->in_energy_i = item.single.energy;
        dut->in_flags_i = 0;
        dut->in_late_i = 0;
      }
    } else if (!presenting) {
      dut->in_valid_i = 0;
    }
    if (next_arm < token_index.size()) {
      size_t lead = token_index[next_arm] > size_t(cfg.arm_lead)
                        ? token_index[next_arm] - size_t(cfg.arm_lead)
                        : 0;
      // the first arming may be placed on an exact input count, to meet the history wrap
      if (next_arm == 0 && cfg.first_arm_at > 0) lead = size_t(cfg.first_arm_at);
      if (next_item + 5 >= lead && loaded_for != int(next_arm)) {
        load_bank(tag_of(int(next_arm) + 1), gen_bank[next_arm + 1]);
        loaded_for = int(next_arm);
      }
      dut->arm_i = next_item >= lead;
    } else {
      dut->arm_i = 0;
    }

    // watermark: the last order time sent, or the next one while idle
    if (next_item > 0) {
      uint64_t candidate = last_order;
      if (next_item >= stim.items.size()) {
        candidate = last_order + 100000;
      } else if (!presenting && uniform(0, 1)) {
        candidate = stim.items[next_item].order_time;
      }
      if (!wmark_valid || candidate > wmark) wmark = candidate;
      wmark_valid = true;
    }
    dut->wmark_valid_i = wmark_valid;
    dut->wmark_time_i = wmark & kTimeMask;
    dut->active_epoch_i = active_epoch;
    // occasional long output stalls back up every queue
    if (stall_left == 0 && cfg.long_stall > 0 && uniform(0, 1999) == 0) stall_left = cfg.long_stall;
    if (stall_left > 0) stall_left--;
    dut->out_ready_i = stall_left == 0 && uniform(0, 99) >= cfg.out_stall_pct;
    dut->eval();

    bool in_fire = dut->in_valid_i && dut->in_ready_o;
    if (dut->in_valid_i && !dut->in_ready_o) in_stalls++;
    if (dut->backlog_o) backlog_cycles++;
    bool out_fire = dut->out_valid_o && dut->out_ready_i;
    if (out_fire) {
      Event got{};
      got.token = dut->out_token_o;
      got.epoch = dut->out_epoch_o;
      got.delayed = dut->out_delayed_o;
      got.a = dut->out_crystal_a_o;
      got.b = dut->out_crystal_b_o;
      got.dt = int(dut->out_dt_o & 0xfff);
      if (got.dt & 0x800) got.dt -= 0x1000;
      got.open_time = dut->out_time_o;
      got.flags = dut->out_flags_o;
      got.late = dut->out_late_o;
      if (got.token) {
        if (gen_out >= int(stim.switches.size())) {
          fail("unexpected close token");
        } else {
          const Switch& sw = stim.switches[gen_out];
          if (prompt_pos != model.prompt[gen_out].size()) fail("token before the last prompt event");
          if (delayed_pos != model.delayed[gen_out].size())
            fail("token before the last delayed event");
          if (got.epoch != tag_of(gen_out) || got.open_time != (sw.cut & kTimeMask) ||
              got.flags != sw.flags || got.late != sw.late)
            fail("token fields");
          gen_out++;
          prompt_pos = 0;
          delayed_pos = 0;
        }
      } else {
        auto& list = got.delayed ? model.delayed[gen_out] : model.prompt[gen_out];
        size_t& pos = got.delayed ? delayed_pos : prompt_pos;
        if (got.delayed) delayed_events++; else prompt_events++;
        if (pos >= list.size()) {
          char text[200];
          std::snprintf(text, sizeof text, "extra %s event a=%d b=%d dt=%d epoch=%d",
                        got.delayed ? "delayed" : "prompt", got.a, got.b, got.dt, got.epoch);
          fail(text);
        } else {
          const Event& want = list[pos];
          if (got.epoch != want.epoch || got.a != want.a || got.b != want.b || got.dt != want.dt ||
              got.open_time != want.open_time) {
            char text[300];
            std::snprintf(text, sizeof text,
                          "%s event got a=%d b=%d dt=%d t=%llx e=%d want a=%d b=%d dt=%d t=%llx e=%d",
                          got.delayed ? "delayed" : "prompt", got.a, got.b, got.dt,
                          (unsigned long long)got.open_time, got.epoch, want.a, want.b, want.dt,
                          (unsigned long long)want.open_time, want.epoch);
            fail(text);
          }
          pos++;
        }
      }
    }
    seen.prompt_over += dut->count_prompt_over_o;
    seen.delayed_over += dut->count_delayed_over_o;
    seen.history_lost += dut->count_history_lost_o;
    seen.fov_reject += dut->count_fov_reject_o;

    if (in_fire) {
      const Item& item = stim.items[next_item];
      last_order = item.order_time;
      if (item.token) {
        active_epoch = tag_of(item.switch_index + 1);
        next_arm++;
      }
      next_item++;
      presenting = false;
      idle = 0;
    }
    idle = out_fire ? 0 : idle + 1;
    tick();

    bool finished = next_item >= stim.items.size() && gen_out == int(stim.switches.size()) &&
                    prompt_pos == model.prompt[gen_out].size() &&
                    delayed_pos == model.delayed[gen_out].size() && idle > 200;
    if (finished) {
      for (int k = 0; k < 200; k++) {
        dut->out_ready_i = 1;
        dut->eval();
        if (dut->out_valid_o) fail("event after the expected stream");
        seen.prompt_over += dut->count_prompt_over_o;
        seen.delayed_over += dut->count_delayed_over_o;
        seen.history_lost += dut->count_history_lost_o;
        seen.fov_reject += dut->count_fov_reject_o;
        tick();
      }
      break;
    }
    if (idle > 20000) {
      fail("no progress");
      break;
    }
    if (errors >= 10) break;
  }

  if (seen.prompt_over != model.prompt_over) fail("prompt over count");
  if (seen.delayed_over != model.delayed_over) fail("delayed over count");
  if (seen.history_lost != model.history_lost) fail("history lost count");
  if (seen.fov_reject != model.fov_reject) fail("fov reject count");
  if (cfg.lossy && delayed_en && model.history_lost == 0) fail("no history loss");
  if (!cfg.lossy && model.history_lost != 0) fail("stream reaches the history limit");
  if (cfg.backlog && delayed_en) {
    std::printf("%-18s cycles with the input held for the history %llu\n", cfg.name.c_str(),
                (unsigned long long)backlog_cycles);
    if (backlog_cycles == 0) fail("the history never held the input");
  }
  if (cfg.at_limit && delayed_en) {
    std::printf("%-18s windows kept at the limit %llu, lost one past it %llu\n", cfg.name.c_str(),
                (unsigned long long)model.kept_at_limit, (unsigned long long)model.lost_past_limit);
    if (model.kept_at_limit == 0 || model.lost_past_limit == 0) fail("no window at the limit");
  }
  if (cfg.paced) {
    std::printf("%-18s most cycles an item waited past its time: %.0f\n", cfg.name.c_str(),
                backlog_max);
    if (backlog_max > 64) fail("the sorter falls behind the paced stream");
  }
  dut->final();
#if VM_COVERAGE
  context->coveragep()->write(("coverage_" + cfg.name + ".dat").c_str());
#endif
  std::printf("%-18s %s singles %zu switches %zu prompt %llu delayed %llu over %llu/%llu "
              "lost %llu fov %llu cycles %llu stalls %llu\n",
              cfg.name.c_str(), errors ? "FAIL" : "pass", stim.singles.size(), stim.switches.size(),
              (unsigned long long)prompt_events, (unsigned long long)delayed_events,
              (unsigned long long)seen.prompt_over, (unsigned long long)seen.delayed_over,
              (unsigned long long)seen.history_lost, (unsigned long long)seen.fov_reject,
              (unsigned long long)cycle,
              (unsigned long long)in_stalls);
  return errors;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  bool delayed_en = true;
  std::string only;
  for (int k = 1; k < argc; k++) {
    if (std::strcmp(argv[k], "+no_delayed") == 0) delayed_en = false;
    if (std::strncmp(argv[k], "+test=", 6) == 0) only = argv[k] + 6;
  }

  const uint64_t wrap_base = (uint64_t{1} << 48) - 200000;
  std::vector<TestCfg> tests = {
      {"multiples_take_all", 11, {kTakeAll, kTakeAll}, {256, 256}, {6400, 6400}, 0, 0, 400, 20, 30, true, 1000, false, 0},
      {"multiples_kill_all", 12, {kKillAll, kKillAll}, {256, 256}, {6400, 6400}, 0, 0, 400, 20, 30, true, 1000, false, 0},
      {"multiples_highest", 13, {kHighest, kHighest}, {256, 256}, {6400, 6400}, 0, 0, 400, 20, 30, true, 1000, false, 0},
      {"edges_w64", 14, {kTakeAll, kHighest}, {64, 64}, {64, 128}, 0, 0, 400, 0, 0, false, wrap_base, false, 0},
      {"edges_w512", 15, {kKillAll, kTakeAll}, {512, 512}, {512, 64000}, 0, 0, 300, 10, 50, true, wrap_base, false, 0},
      {"dense_ta", 16, {kTakeAll, kTakeAll}, {256, 256}, {6400, 6400}, 0, 1, 3000, 0, 20, true, 5000, false, 0},
      {"dense_he", 17, {kHighest, kKillAll}, {384, 128}, {3000, 9000}, 0, 1, 3000, 5, 40, true, 5000, false, 0},
      {"switch_ta_ka", 18, {kTakeAll, kKillAll}, {256, 512}, {6400, 3000}, 3, 0, 600, 10, 30, true, 9000, false, 0},
      {"switch_he_ta", 19, {kHighest, kTakeAll}, {512, 128}, {1000, 12000}, 3, 0, 600, 10, 30, true, wrap_base, false, 0},
      {"switch_ka_he", 23, {kKillAll, kHighest}, {128, 448}, {20000, 700}, 3, 0, 600, 15, 20, true, 9000, false, 0},
      {"switch_delay", 29, {kTakeAll, kKillAll}, {256, 256}, {6400, 64000}, 4, 313, 6000, 0, 10, true, 70000, false, 0, 50, 70, false, {40000, 3000}},
      {"switch_dense", 20, {kTakeAll, kHighest}, {256, 320}, {6400, 2000}, 4, 1, 4000, 5, 30, true, 7000, false, 0},
      {"switch_rate", 24, {kHighest, kTakeAll}, {256, 512}, {3000, 12000}, 4, 150, 8000, 0, 0, true, wrap_base, false, 0},
      {"hold_fill", 27, {kTakeAll, kHighest}, {512, 64}, {3000, 700}, 4, 0, 500, 0, 10, true, 9000, false, 0, 100, 95},
      {"rate_340", 30, {kTakeAll, kTakeAll}, {256, 256}, {6400, 6400}, 0, 313, 30000, 0, 0, true, 5000, false, 0, 50, 70, true},
      {"overload_204", 21, {kKillAll, kKillAll}, {256, 256}, {6400, 6400}, 0, 313, 20000, 0, 0, true, 5000, false, 0},
      {"overload_425", 22, {kHighest, kHighest}, {256, 256}, {6400, 6400}, 0, 150, 20000, 0, 0, true, 5000, false, 0},
      {"history_lost", 25, {kKillAll, kHighest}, {256, 256}, {56000, 56000}, 1, 158, 6000, 0, 0, true, 5000, true, 0},
      {"history_far", 28, {kTakeAll, kHighest}, {256, 256}, {64000, 64000}, 0, 100, 5000, 0, 10, true, 5000, true, 0},
      {"history_over", 31, {kTakeAll, kTakeAll}, {512, 512}, {64000, 64000}, 0, 1, 3000, 0, 10, true, 5000, true, 0},
      {"long_stalls", 32, {kTakeAll, kHighest}, {256, 320}, {6400, 2000}, 3, 1, 4000, 0, 5, true, 7000, false, 0, 50, 70, false, {0, 0}, 600},
      {"arm_wrap", 33, {kTakeAll, kHighest}, {256, 256}, {6400, 64000}, 1, 313, 1400, 0, 0, true, 5000, false, 0, 50, 70, false, {0, 0}, 0, 510},
      {"arm_far", 34, {kKillAll, kHighest}, {256, 256}, {64000, 64000}, 1, 313, 3000, 0, 0, true, 5000, true, 0, 0, 70, false, {0, 0}, 0, 0, 1, 700},
      {"history_edge", 35, {kKillAll, kTakeAll}, {256, 256}, {56000, 56000}, 2, 167, 12000, 0, 10, true, 5000, true, 0, 50, 70, false, {0, 0}, 0, 0, 40, 0, true},
      {"history_stall", 36, {kHighest, kHighest}, {256, 256}, {56000, 56000}, 0, 2000, 3000, 0, 5, true, 5000, false, 0, 50, 70, false, {0, 0}, 600, 0, 40, 300, false, true},
      {"reset_traffic", 26, {kTakeAll, kHighest}, {256, 320}, {6400, 2000}, 2, 1, 3000, 5, 30, true, 7000, false, 700},
  };
  int failures = 0;
  int runs = 0;
  for (const TestCfg& cfg : tests) {
    if (!only.empty() && cfg.name != only) continue;
    failures += run_test(cfg, delayed_en) ? 1 : 0;
    runs++;
  }
  if (runs == 0) {
    std::printf("no test named %s\n", only.c_str());
    return 1;
  }
  std::printf("%s: %d of %d tests failed\n", delayed_en ? "delayed" : "prompt only", failures,
              runs);
  return failures ? 1 : 0;
}
