#include "harness.h"

#include <verilated.h>

#include <cstdio>

#include "Vfc_cdu.h"

void LinkDriver::start(int64_t module_time) {
  running = true;
  need_first_heartbeat_ = true;
  start_time = module_time;
  next_heartbeat_ = module_time;
}

void LinkDriver::stop() {
  running = false;
  presenting_ = false;
  held_ = false;
  bubble_ = false;
}

// heartbeats belong to the module's own stream at their module times, so a backlog behind
// back-pressure or a silent span still carries a beat at least every 64 ns
bool LinkDriver::drive(int64_t common_time, std::mt19937_64& rng) {
  if (presenting_) return true;
  if (!running) return false;
  if (bubble_) {
    bubble_ = false;
    bubbles++;
    return false;
  }

  int64_t now = module_time(common_time);
  if (now < start_time) return false;
  if (now >= silent_from && now < silent_until) return false;
  if (jump && !jumped_ && now >= jump_from + jump) {
    jumped_ = true;
    next_heartbeat_ = now;
  }

  bool heartbeat_due =
      need_first_heartbeat_ ||
      (next_heartbeat_ <= now && (queue.empty() || next_heartbeat_ <= queue.front().time));
  if (heartbeat_due) {
    int64_t value = need_first_heartbeat_ ? start_time : next_heartbeat_;
    presented_ = LinkBeat{};
    presented_.kind = BeatKind::kRaw;
    presented_.time = value;
    presented_.data = (uint64_t{1} << 62) | (static_cast<uint64_t>(value) & kTimeMask);
    presented_heartbeat_ = true;
    presenting_ = true;
    need_first_heartbeat_ = false;
    last_heartbeat_ = value;
    std::uniform_int_distribution<int64_t> gap(heartbeat_min, heartbeat_max);
    next_heartbeat_ = value + gap(rng);
    return true;
  }

  if (!queue.empty() && queue.front().time <= now) {
    presented_ = queue.front();
    queue.pop_front();
    presented_heartbeat_ = false;
    presenting_ = true;
    return true;
  }
  return false;
}

void LinkDriver::accepted(uint64_t cycle, std::vector<AcceptedBeat>& log) {
  bool timed = presented_heartbeat_ || presented_.kind == BeatKind::kSingle;
  log.push_back(AcceptedBeat{cycle, link, presented_.data, presented_.source, presented_heartbeat_,
                             timed, presented_.time});
  presenting_ = false;
  bubble_ = held_ && bubble_after_hold;
  held_ = false;
}

Harness::Harness(int links_used, uint64_t seed) : num_links(links_used), rng(seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed & 0x7fffffff));

  // registers behind the internal reset keep their random power-up value until the first clock
  // edge, because a reset that starts low has no falling edge. Assertions are turned on after
  // two edges of the power-up reset, and stay on for every later reset.
  context_->assertOn(false);
  top_ = std::make_unique<Vfc_cdu>(context_.get(), "top");
  memory.jitter_rng.seed(seed ^ 0x5eed);
  links.resize(kMaxLinks);
  for (int i = 0; i < kMaxLinks; i++) links[i].link = i;
  first_ready_cycle.assign(kMaxLinks, 0);
  // a falling edge on rst_ni applies the asynchronous reset before the first clock
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->eval();
  context_->timeInc(1);
  top_->rst_ni = 0;
  top_->eval();
  context_->timeInc(1);
}

Harness::~Harness() { top_->final(); }

void Harness::assert_reset() {
  rst_n = false;
  cycles_since_release = 0;
  memory.clear();
  for (auto& link : links) link.stop();
  apb_sel = false;
  apb_enable = false;
}

void Harness::release_reset() { rst_n = true; }

void Harness::reset(unsigned cycles_low) {
  assert_reset();
  steps(cycles_low);
  release_reset();
  steps(4);
}

void Harness::check_reset_outputs() {
  // random power-up state gives the internal reset no falling edge, so registers take the
  // asynchronous reset only at the first clock edge, and the check starts after it
  bool held = !rst_n || cycles_since_release < 2;
  if (!held || cycle == 0) return;
  std::string when = " at cycle " + std::to_string(cycle) + (rst_n ? " after release" : "");
  if (top_->link_tready_o) fail("link tready high during reset" + when);
  if (top_->apb_pready_o) fail("pready high during reset" + when);
  if (top_->axi_awvalid_o || top_->axi_wvalid_o || top_->axi_arvalid_o) {
    fail("AXI valid high during reset" + when);
  }
}

void Harness::step() {
  const int64_t common = now_time();

  // drive links
  uint32_t tvalid = 0;
  for (int i = 0; i < kMaxLinks; i++) {
    LinkDriver& link = links[i];
    if (link.drive(common, rng)) {
      tvalid |= 1u << i;
      uint64_t data = link.data();
      top_->link_tdata_i[2 * i] = static_cast<uint32_t>(data);
      top_->link_tdata_i[2 * i + 1] = static_cast<uint32_t>(data >> 32);
    }
  }
  top_->link_tvalid_i = tvalid;

  // drive memory responses
  memory.drive(cycle, rng);
  const AxiSubordinatePins& mem = memory.out;
  top_->axi_awready_i = mem.awready;
  top_->axi_wready_i = mem.wready;
  top_->axi_arready_i = mem.arready;
  top_->axi_bvalid_i = mem.bvalid;
  top_->axi_bid_i = mem.bid;
  top_->axi_bresp_i = mem.bresp;
  top_->axi_rvalid_i = mem.rvalid;
  top_->axi_rid_i = mem.rid;
  top_->axi_rresp_i = mem.rresp;
  top_->axi_rlast_i = mem.rlast;
  for (int w = 0; w < 8; w++) {
    uint32_t word = 0;
    for (int b = 3; b >= 0; b--) word = (word << 8) | mem.rdata[4 * w + b];
    top_->axi_rdata_i[w] = word;
  }

  // drive apb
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
  uint32_t ready = top_->link_tready_o;
  uint32_t accepted = tvalid & ready;
  if (rst_n && (tvalid & ~accepted)) {
    stalled_cycles++;
    stalled_beats += static_cast<uint64_t>(__builtin_popcount(tvalid & ~accepted));
  }
  if (rst_n && cycles_since_release == 3) first_cycle_tvalid = tvalid;
  apb_done = apb_sel && apb_enable && top_->apb_pready_o;
  if (apb_done) {
    apb_rdata = top_->apb_prdata_o;
    apb_error = top_->apb_pslverr_o;
  }
  irq = top_->irq_o;
  if (rst_n && cycles_since_release == 3)
    first_cycle_responses_ready = top_->axi_bready_o && top_->axi_rready_o;
  if (rst_n && cycles_since_release >= 3) {
    std::string when = " at cycle " + std::to_string(cycle) + ", " +
                       std::to_string(cycles_since_release) + " after rst_ni rose";
    if (!top_->axi_bready_o) fail("bready low outside reset" + when);
    if (!top_->axi_rready_o) fail("rready low outside reset" + when);
  }

  AxiManagerPins pins;
  pins.awvalid = top_->axi_awvalid_o;
  pins.aw.id = top_->axi_awid_o;
  pins.aw.addr = top_->axi_awaddr_o;
  pins.aw.len = top_->axi_awlen_o;
  pins.aw.size = top_->axi_awsize_o;
  pins.aw.burst = top_->axi_awburst_o;
  pins.aw.lock = top_->axi_awlock_o;
  pins.aw.cache = top_->axi_awcache_o;
  pins.aw.prot = top_->axi_awprot_o;
  pins.wvalid = top_->axi_wvalid_o;
  for (int w = 0; w < 8; w++) {
    uint32_t word = top_->axi_wdata_o[w];
    for (int b = 0; b < 4; b++) pins.wdata[4 * w + b] = static_cast<uint8_t>(word >> (8 * b));
  }
  pins.wstrb = top_->axi_wstrb_o;
  pins.wlast = top_->axi_wlast_o;
  pins.bready = top_->axi_bready_o;
  pins.arvalid = top_->axi_arvalid_o;
  pins.ar.id = top_->axi_arid_o;
  pins.ar.addr = top_->axi_araddr_o;
  pins.ar.len = top_->axi_arlen_o;
  pins.ar.size = top_->axi_arsize_o;
  pins.ar.burst = top_->axi_arburst_o;
  pins.ar.lock = top_->axi_arlock_o;
  pins.ar.cache = top_->axi_arcache_o;
  pins.ar.prot = top_->axi_arprot_o;
  pins.rready = top_->axi_rready_o;

  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);

  if (context_->gotError()) fail("RTL assertion or $stop at " + rtl_stop_location);

  // consequences of the edge
  if (rst_n && on_cycle) on_cycle(cycle, tvalid, ready);
  for (int i = 0; i < kMaxLinks; i++) {
    if (((tvalid & ~ready) >> i) & 1) links[i].refused();
    if (!((accepted >> i) & 1)) continue;
    if (first_ready_cycle[i] == 0) first_ready_cycle[i] = cycle;
    bool heartbeat = ((links[i].data() >> 62) & 3) == 1;
    links[i].accepted(cycle, beat_log);
    if (on_beat) on_beat(beat_log.back());
    if (!heartbeat) note_progress();
  }
  if (rst_n) {
    if (memory.update(cycle, pins)) note_progress();
  }
  // register reads are software polling, so only writes count as progress
  if (apb_done && apb_write) note_progress();
  if (rst_n) cycles_since_release++;

  cycle++;
  if (cycle == 2) context_->assertOn(true);
  if (watchdog_armed && cycle - last_progress > watchdog_limit) {
    fail("watchdog: no progress for " + std::to_string(watchdog_limit) + " cycles at cycle " +
         std::to_string(cycle));
  }
}
