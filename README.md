# Fuchu-CDU

Fuchu-CDU is a 32-link time-of-flight PET coincidence processor and histogramming front end in
SystemVerilog, for one 425 MHz clock on ASAP7. It time-sorts the singles of up to 32,768 crystals,
pairs them in a prompt and a delayed window, and writes list-mode records and histogram counts to
memory through one 256-bit AXI4 manager. Settings, calibration tables and frames change at a
programmed timestamp while singles of both epochs are in flight.

The repository also holds the detector-module digitizer `fc_dig`, a second top that feeds one
Fuchu-CDU link (section Digitizer).

```
 32 x AXI4-Stream                                                        APB4
      |                                                                    |
 fc_ingress x32 --> fc_merge --> fc_calib --> fc_coinc --> fc_lor --+--> fc_listmode --+
 (time extension,   (31-node     (epoch, table, (prompt and  (view,  |                  |
  drops, FIFO)       tree, M)     reorder)      delayed)     radial, +--> fc_hist ------+--> fc_axi_mux --> AXI4
                                                             TOF)                           (256-bit)
                                fc_csr: registers, banks, switch control, counters, interrupts --> irq_o
```

## Use

```
make ci         # the test command CI runs (.ci/run): lint test elab formal coverage mutants
make lint       # Verilator -Wall and slang on every shipped build configuration
make test       # model self-tests, unit and system testbenches and the regression lists
make elab       # Yosys: no latch, loop, undriven or multiply driven net
make formal     # SymbiYosys proofs
make coverage   # line, branch and cover-point coverage of rtl/ over the regression lists
make mutants    # one-line RTL mutants against their tests
make model      # Murphi models of the histogram cache and the digitizer's ordering (outside CI)
make synth      # OpenROAD flow synthesis of the full block and slow-corner timing (outside CI)
make pnr        # OpenROAD flow layout of the units and groups that fit, at two corners (outside CI)
make gls        # gate-level runs (outside CI)
```

`BLOCK=cdu` or `BLOCK=dig` restricts lint, elab, test, coverage and mutants to one block (both by
default), and `make mutants-draw BLOCK=<block> UNITS="<units>" COUNT=<n>` appends mutant rows.
`JOBS` bounds the parallel jobs of every target (default: all cores). `.ci/run` installs ccache,
which the test, coverage and mutant builds share. The specification is in `doc/`: `interface.rst`
(ports, registers, formats), `processing.rst` (arithmetic), `design_review.rst`, `verification.rst`,
one page per unit, and the digitizer's `dig_interface.rst`, `dig_processing.rst` and
`dig_order.rst`. Software uses `sw/fc_cdu_regs.h` and `sw/fc_dig_regs.h`. The identification
register of `fc_cdu` reads version 1.1, and that of `fc_dig` version 1.0.

## Features

Each feature below is wired into `fc_cdu` and exercised by the top-level tests named in
`dv/tests/cases/`.

- 32 AXI4-Stream links with time extension from the previous beat, drops on arrival (format, time
  reference, backward steps and forward jumps of singles and heartbeats, bad crystal, late),
  128-entry singles FIFOs, link enable and disable during a scan, and the backlogged-link rule.
  Every late drop is decided by what is seen at the ports, with a fixed lag of 11 cycles.
- A 31-node merge tree on raw time with watermarks, so silent links release the tree after the
  skew bound and a silent link cannot hold it while every live FIFO is full.
- Calibration from double-banked tables (time offset, energy gain and offset, energy window, dead
  mask, pile-up reject) and a 16-entry reorder buffer into calibrated-time order. Both table banks
  can be written and read during traffic, and no access is lost.
- Prompt and delayed coincidence windows with take all, kill all and highest energy, a module-pair
  FOV table, one event per cycle from two engines, and an exact rule for delayed history loss.
- LOR and TOF addressing with a span table, and a list-mode ring with lap bits, flush, frame and
  gate markers, and error accounting.
- A histogrammer with a 32-line write-combining cache, 24 fills in flight, age write-back, a
  pending-write list and frame drain. Its protocol and its increment pipeline are model-checked in
  Murphi (`make model`).
- Epoch and frame switches at a programmed time T with shadow banks, table swap, late arming,
  switch completion and cancel.
- APB registers with counters read through a snapshot, interrupts, and AXI error capture.
- Banked settings kept in the units that read them: each unit receives per bank only its own
  settings, the FOV table sits in `fc_coinc_fov` and the span table in `fc_lor`, and the register
  block reaches both over a narrow table bus with a copy strobe. FOV and SPAN reads have no wait
  state.
- Build options `HistEn` and `DelayedEn`, each tested at 0, and reduced-size parameters for layout
  and gate-level runs: the histogrammer's (`HistCacheLines`, `HistMaxFills`, `HistPendingDepth`,
  `HistInputDepth`, `HistQueueDepth`), the sorter's (`CoincGroupMax`, `CoincHistDepth`,
  `CoincFovModules`) and the span table's (`LorSpanEntries`, in its own module `fc_lor_span`). The
  `reduced` configuration of `make lint` and `make elab` sets them. Their defaults are the sizes
  that the tests run at.

## Measured results

Each target of the requirements is listed beside its figure. Figures are from this tree, except
four unit layouts made on the release 1.0 RTL of those units, as the layout table says.

| figure | value | target | measured by |
|---|---|---|---|
| aggregate singles rate without loss, 32 links, full skew | 336 to 352 Mcps, no single lost, largest skew at the ports 1999.4 to 2000.7 ns | 340 Mcps with 2 us skew | `make test` (`rate_340`, seeds 1 to 4) |
| list-mode latency, later single in to record written | max 2261 ns, mean 0.85 us | 2.5 us | `make test` (`rate_340`) |
| sort at up to 380 M singles/s, 32 links, full skew, 4 ns take-all window, both list-mode kinds | 368 to 385 Mcps, no single lost, list-mode latency max 2313 to 2431 ns | 380 M singles/s, 2.5 us | `make test` (`rate_380`, seeds 1 to 4) |
| list-mode and histogram latency across an epoch and a frame switch | list mode max 2217 ns, histogram max 2452 ns, at 355 to 374 Mcps with 28 to 32 M increments/s | 2.5 us | `make test` (`switch_340_rated`, seeds 1 to 4) |
| the same with the histogram overloaded 2.5 to 2.9 times (101 to 114 M increments/s) | list mode max 4727 ns, histogram max 5379 ns, within the backlog bound of the interface page, section Histogram | 2.5 us, held up to the rated 40 M increments/s | `make test` (`switch_340`, seeds 1 to 4) |
| counts after an epoch and a frame switch at full rate | equal to the model at 355 to 374 Mcps | no change | `make test` (`switch_340`) |
| histogram increments against 300 ns memory latency | 40 M/s with no link stall cycle | 40 M/s, no stall | `make test` (`hist_rate`) |
| histogram count latency, random scans | max 2094 ns at 1 M/s and 40 M/s | 2.5 us | `make test` (`hist_latency`, seeds 1 and 2) |
| histogram count latency, worst case built from the design | 2581 ns to the write beat (missed), 2808 ns derived bound | 2.5 us | `make test` (`hist_worst_latency`), `doc/hist.rst` |
| synthesis, full size, slow corner before placement | 551,354 cells, 310,896 um2, worst setup slack +446 ps and worst hold slack +47.8 ps at 2353 ps | no negative slack | `make synth` |
| layout of every module, WC and BC corners | 13 clean runs (below) cover 18 of the 33 modules of `fc_cdu` (missed) | every module in a clean layout | `make pnr` |
| layout of the whole block | not laid out (missed): 273,764 cells at 2 links with the histogrammer at 8 lines, against about 40,000 that fit in memory | laid out whole at a reduced size | `make synth` at 2 links |
| gate-level top-level test on the whole netlist, 4 links, histogrammer at 8 lines, both build options on | `smoke` passes on the 291,868-cell netlist, flattened in Yosys to 704,357 primitives and built by Verilator with the C++ at -O0 | one top-level test passes | `make gls` (Verilator) |
| gate-level reset from unknown state, the same netlist | every control output known | | `make gls` (Icarus) |
| gate-level top-level test, the laid-out units as netlists in the RTL top | `smoke` passes at 4 links | one top-level test passes | `make gls` (Verilator) |
| histogram cache models | 5.69 M and 3.81 M states, no error, 64 s and 162 s | under 5 min each | `make model` |
| line and branch coverage of the `fc_cdu` RTL | 96.7 % of lines, 97.9 % of branches; 109 of 109 cover points hit with the unit testbenches' points merged, none waived | 90 % | `make coverage` |
| formal proofs | 23 of 23 pass: 16 complete proofs, 1 bounded at 24 cycles, 6 cover runs | | `make formal` |
| mutants of `fc_cdu` | 29 killed, 3 proved equivalent, none waived, of 32 | at most 2 waived | `make mutants` |
| CI run, both blocks, clean clone, empty HOME and compiler cache, 8 cores | 21 min 39 s; 9,908 CPU seconds (missed): tests 4,006, mutants 4,798, formal 971, lint and elab 119; every test passes but the known failures, every mutant killed or proved equivalent | 9,000 CPU s, 7,000 of them for `fc_cdu` | `.ci/run` (`make ci`) |
| CI run pinned to 2 cores | not measured on this tree: a 2-core run needs the machine otherwise idle for over an hour, which this tree's work did not leave | under 120 min | `taskset -c 0,1 make ci JOBS=2` |

Full-size synthesis divides by unit as follows (`make synth`): ingress 169,099 (31 %), sorter
87,027 (16 %), histogrammer 81,876 (15 %), merge 66,915 (12 %), LOR 61,650 (11 %), registers and
banks 37,376, calibration 31,142, list mode 6,887, AXI manager 5,969, top level 3,413. Before the
banked settings moved into their units it was 565,731 cells (registers and banks 87,215, sorter
76,045, LOR 34,382). `fc_csr_banks` fell from 53,844 to 3,799 cells, while the FOV stage (20,832)
and `fc_lor` (40,338 with its 127-entry span table, 61,650 with its queues) grew by the tables they
now hold. The worst synthesized path ends in the sorter's `second_valid_q`. The timing before
placement gives the reset net behind the synchronizer the library's 320 ps slew limit, which
placement enforces, because its unbuffered 40,000-pin slew would otherwise pass through the cut
reset paths into the logic that the reset gates.

The layouts below ran with `syn/config.mk` and `syn/constraint.sdc` at 425 MHz and at least a 25
percent core. Every run listed as clean has every net routed, no router DRC violation, no negative
setup or hold slack at WC and BC, and minimum and maximum delays on every port, taken against the
clock at one of the unit's own flops. Slack is in ps.

| run | top and parameters | cells | core | WC setup / hold | BC setup / hold | modules covered |
|---|---|---|---|---|---|---|
| `merge4` | `fc_merge` at 4 links | 9,224 | 40 % | +287.9 / +58.7 | +642.4 / +23.7 | `fc_merge`, `fc_merge_node`, `fc_skid` |
| `listmode` | `fc_listmode` | 7,695 | 40 % | +569.5 / +65.0 | +1128.1 / +13.3 | `fc_listmode`, `fc_fifo`, `fc_ram_1r1w` |
| `ingress` | `fc_ingress` | 5,939 | 40 % | +787 / +58.2 | +1250 / +3.4 | `fc_ingress`, `fc_fifo`, `fc_ram_1r1w` |
| `coinc_prompt` | `fc_coinc_prompt` | 3,645 | 40 % | +708 / +100.5 | +836 / +51.6 | `fc_coinc_prompt` |
| `coinc_delayed` | `fc_coinc_delayed` | 5,496 | 40 % | +581 / +98.7 | +868 / +51.4 | `fc_coinc_delayed` |
| `axi_mux` | `fc_axi_mux` | 7,433 | 40 % | +1056 / +102.8 | +1361 / +50.4 | `fc_axi_mux`, `fc_skid`, `fc_fifo` |
| `coinc_former` | `fc_coinc_former` | 5,744 | 40 % | +320.2 / +92.0 | +660.4 / +41.6 | `fc_coinc_former` |
| `coinc_hold` | `fc_coinc_hold` | 5,419 and 20 register file macros | 25 % | +572.0 / +65.2 | +770.6 / +17.7 | `fc_coinc_hold` |
| `csr_banks` | `fc_csr_banks` | 4,410 | 40 % | +269.2 / +87.0 | +615.9 / +40.1 | `fc_csr_banks` |
| `hist_pending8` | `fc_hist_pending` at 8 entries and 8 lines | 3,645 | 40 % | +538.8 / +103.6 | +758.3 / +49.3 | `fc_hist_pending` |
| `csr_switch`, `csr_irq`, `csr_table` | those units | 887, 598, 872 | 40 % | every slack positive | every slack positive | `fc_csr_switch`, `fc_csr_irq`, `fc_csr_table` |

The `ingress`, `coinc_prompt`, `coinc_delayed` and `axi_mux` runs were made on the release 1.0 RTL,
whose files for those units and the package types they use are unchanged. The others ran on this
tree. `hist8` (the histogrammer at 8 lines, 53,803 cells) was stopped at placement because it is
past the size that fits, `calib2` (calibration at 2 links, 27,875 cells) was stopped at macro
placement for time, and `fc_rst_sync` alone failed twice (a core too narrow for a flip-flop, then
a power grid that does not fit a thin core).

## Digitizer

`fc_dig` is the detector-module digitizer that sits in front of a Fuchu-CDU link: 64 channels
(`Channels` is 8, 16, 32 or 64) at one 250 MHz clock on ASAP7, one 12-bit ADC sample per channel
per cycle. Each channel finds its pulses, times them with a digital constant-fraction pickoff,
integrates their energy and flags or rejects pile-up. The singles of all channels and of an upstream
digitizer leave in time order on one 64-bit AXI4-Stream link in the Fuchu-CDU beat format, with
heartbeats, so up to 16 digitizers chain into one module link.

```
 adc_data_i (Channels x 12)                       casc_* (AXI4-Stream in)        APB4
      |                                                 |                          |
 fc_dig_channel x Channels --> fc_dig_collect --> fc_dig_interp --> fc_dig_sort --+
 (baseline, trigger, CFD,      (round-robin      (divider, fine     (32 entries, |
  energy, pile-up, queue,       tree, minimum     time, crystal      released by  +--> fc_dig_cascade --> fc_dig_link --> link_* (AXI4-Stream out)
  watermark)                    watermark)        map, offset)       watermark)        (time extension,     (heartbeats,
                                                                                        drops, FIFO, merge)  output buffer)
 sync_i --> fc_dig_time (module time, load on sync)
            fc_dig_csr: registers, per-channel settings, fine-time table, counters, interrupts --> irq_o
```

Each feature below is wired into `fc_dig` and exercised by the top-level tests in
`dv/tests/cases/dig/`, against a transaction-level model that computes every single bit for bit
from the samples driven.

- Per-channel baseline (fixed or tracked), a leading-edge trigger that re-arms after `REARM_HOLD`
  + 1 samples below its hysteresis, a CFD crossing with the delay D of 1 to 8 and fraction F/16
  that is taken only once c has reached the arming level `CFD_ARM`, and gated energy with clamp,
  shift and 12-bit saturation.
- Pile-up detection by a separate 1- or 2-sample differentiator with a valley-relative edge, a tail
  edge after the gate for a second pulse too small for that edge, and a shape check of the gate sum
  against the pulse's peak (`SHAPE`). A pulse on a tail gets a record of its own, a second pulse's
  window opens after the first one's crossing, flag and reject modes are available, and every edge
  that cannot become a record and every flagged pulse without a crossing is counted as a pile-up
  loss. `REARM_HOLD`, `CFD_ARM` and `SHAPE` reset to the plain rules, and *Digitizer processing*
  gives the recommended settings.
- Every channel is the same module. The collect tree adds the channel number, and `fc_dig` keeps
  the one copy of the module time that the channels count back from.
- A 2-entry record queue and a watermark per channel, and a watermark through every stage to the
  sort, so a record waiting behind a stall is never overtaken. A full sort buffer that cannot
  release drops its latest single and counts it, which the Murphi model of the ordering showed is
  needed to avoid a deadlock.
- Pipelined divider to an 8-bit fraction, a 256-entry fine-time correction table written over APB
  at any time, a crystal map, and `TIME_OFFSET`.
- Cascade input with time extension, drops by reason, a 16-entry FIFO, the `CASCADE_SKEW` rule for
  a silent or absent upstream, and a late drop, merged 2-way with the local singles.
- Heartbeats every `HEARTBEAT` cycles (at most 12) counted from the due time, a heartbeat time held
  while it waits and never below the last beat sent, bridging heartbeats, and an 8-entry output
  buffer.
- Module time loaded on `sync_i`, refused with a sticky error while enabled, and latency settings
  and `TIME_OFFSET` refused with `pslverr` while enabled.
- Per-channel counters in RAM rows read through a snapshot, global counters and interrupts.

| figure | value | target | measured by |
|---|---|---|---|
| singles bit for bit against the model, in value and order | equal in every run of the lists at 8, 16 and 64 channels, with back-pressure, stalls, resets in mid-traffic and random settings | every single | `make test` |
| no loss, 8 channels at 2 M pulses/s, cascade input at 16 M singles/s, link ready 90 % | 0 lost of 1,635 and 1,656 pulses and 1,590 and 1,533 upstream singles | no loss | `make test` (`targets_rate_hot`, seeds 1 and 2) |
| no loss, 16 M singles/s over 64 channels with the same cascade input and link | 0 lost (1,581 local and 1,590 upstream singles) | no loss | `make test` (`targets_rate_spread`) |
| time error after the correction-table procedure, noise-free pulses 100 to 700 keV | 7.1 ps RMS, mean per tenth of the range within 1.7 ps (seed 1) and 0.8 ps (seed 2) | 20 ps RMS, mean within 8 ps | `make test` (`targets_timing`, seeds 1 and 2) |
| pile-up flagging, pairs at the rise time plus 8 ns (16 ns) | 86.6, 86.7, 85.0, 87.2, 87.5, 79.5, 62.8 and 45.1 % for D of 1 to 8 (missed) | 99 % | `make test` (`targets_pileup_d1` to `d8`) |
| latency from the crossing sample to the link, INSPECT 64 | at most 92 cycles against the bound m + I + 33 = 97 cycles of the interface page | the bound | `make test` (`targets_latency`) |
| heartbeat spacing, link ready in 90 % of cycles | at most 52 ns while the link was ready in 90 % of the gap | 64 ns | `make test` (`targets_heartbeat`, `heartbeat_spacing`) |
| chain of two digitizers into one `fc_cdu` link (2 links, no histogrammer or delayed window), 250 to 425 MHz link model | 2,775, 2,876 and 2,909 singles sent (seeds 1 to 3), every one accepted, no late, out-of-order, reference or format drop | every single accepted | `make test` (`dig:system`) |
| ordering model: 2 channels, sort of 2, cascade, heartbeats | 1,958,542 states, no error, 175 s | no error | `make model` |
| mutants of `fc_dig` | 27 killed, 3 proved equivalent by eqy, none waived, of 30 | at most 2 waived | `make mutants BLOCK=dig` |

## Known issues

Each entry is a failing test, a missed target, a weakness or a feature not yet built, with its
reason. An entry for a failing test begins with its failing runs in backquotes, each named by test
and seed, with the configuration after them outside the default one and `dig:` before a run of the
digitizer. Those runs do not fail `make test`, and every other run of the same test does.

- `hist_worst_latency_1`, `hist_worst_latency_2`: the histogram count latency target is missed.
  The merge wait (S + 64 ns) and one 300 ns memory latency leave about 84 ns for the rest of the
  path, and an increment queued behind 24 fill returns takes longer. The bound derived in
  `doc/hist.rst` is 2808 ns for an isolated event, and more for take-all groups (3325 ns for a
  group of 8 singles, 4904 ns for 16).
- `unit_hist_latency`: the histogram unit testbench's check of the same worst case against 2.5 us
  (2624 to 2629 ns).
- `dig:targets_pileup_d1_1_ch8`, `dig:targets_pileup_d2_1_ch8`, `dig:targets_pileup_d3_1_ch8`, `dig:targets_pileup_d4_1_ch8`, `dig:targets_pileup_d5_1_ch8`, `dig:targets_pileup_d6_1_ch8`, `dig:targets_pileup_d7_1_ch8`, `dig:targets_pileup_d8_1_ch8`:
  the digitizer's pile-up flagging target is missed after two attempts. With pairs 16 ns apart
  (the reference rise of 8 ns plus 8 ns) and the smaller pulse at 3.7 times the threshold, the
  plan's rule (p rising through `PILEUP`) flagged about 54 % of pairs, and the valley-relative edge
  that replaced it flags 79.5 to 87.5 % for D of 1 to 6, 62.8 % at D 7 and 45.1 % at D 8, against
  99 %. The RTL equals the model in every run, so the miss is the rule's. A lower `PILEUP` flags
  more pairs but also isolated pulses, through the photoelectron noise of their own decay. From D
  of 6 on, some pairs leave no single at all, because the CFD window of the first pulse holds no
  crossing once the second pulse lands in it (78, 330 and 571 of 1,200 pairs at D 6, 7 and 8).
- About 1 % of isolated pulses of the source spectrum are flagged at every `PILEUP` (0.8 to 1.6 %
  in `targets_pileup_*`), most of them with one trigger more than pulses, from a re-trigger on the
  tail. It was not traced further.
- With the exact history-loss limit of 448 singles, delayed windows at D = 1 us are lost above
  about 380 M singles/s into the sorter (3e-4 of windows at 380 M/s, 12.6 percent at 425 M/s).
  At the rated load, about 204 M/s reach the sorter and none is lost. A 1,024-entry ring would
  remove it.
- Rewriting the active table bank during a scan faster than one entry per 10 cycles delays the
  singles and back-pressures the links. Nothing is lost.
- Not every module of `fc_cdu` sits in a clean layout (missed). The machine ran at a load of 13 to
  35 for most of the work, so a 9,000-cell run took about 75 minutes, and `fc_cdu`, `fc_coinc`, `fc_coinc_fov`, `fc_coinc_history`,
  `fc_lor`, `fc_hist`, `fc_hist_addr`, `fc_hist_exec`, `fc_hist_lines`, `fc_hist_mem`, `fc_calib`,
  `fc_reorder`, `fc_ram_1rw`, `fc_csr`, `fc_csr_counters` and `fc_rst_sync` are in no clean layout. `fc_coinc` has no size parameter (the sorter's sizes are package constants) and is about
  75,000 cells, `fc_csr` (about 19,000 cells at 2 links) was not run for time, the histogrammer
  is 53,803 cells at its smallest sizes, because the register array of `fc_hist_exec` and the
  address and line units do not shrink with its parameters, and `fc_lor` with its queues is 61,650
  cells. `fc_rst_sync` alone (9 cells) failed detailed placement twice in a core too narrow for a
  flip-flop.
- The block is not laid out whole. At 2 links with the histogrammer at 8 lines it still has 273,764
  cells, because the histogrammer, the sorter and the registers do not scale with the link count,
  and the machines that run the flow hold about 40,000 cells.
- The gate-level run of the whole netlist is at 4 links, not 2: `smoke` drives links 0 to 3, and a
  2-link build refuses their calibration-table writes, on RTL and netlist alike.
- The Murphi model of the digitizer's ordering leaves out the enable, the time load, bridging
  heartbeats and the 2^14 LSB step limit, because its time cannot go backward. Those rules are
  checked by the ordering unit testbench and the top-level tests only.
- The digitizer has no coverage target, formal proofs, synthesis, layout or gate-level run yet. A
  single channel synthesized alone at the slow corner has 6,144 cells and +1.41 ns setup slack at
  4 ns before placement, which puts 64 channels near 393,000 cells.
- `make ci` took 9,908 CPU seconds for both blocks on a quiet 8-core machine, against 9,000, so
  the share of `fc_cdu` is also past its 7,000. Mutant builds now compile at -O1 with split output
  and no case tables, and top-level rows build at the lowest link count at which their test runs,
  but the mutant stage still took 4,798 CPU seconds for 62 rows. A run of the digitizer's tests
  alone took about 1,040 CPU seconds and of its mutants about 700, on a loaded machine. The
  CDU's `scan_random` rows need all 32 links. A 2-core run was not made on this tree, so its time
  is not known.
- `make ci` reports the coverage of `fc_cdu` only. The digitizer's unit testbenches write no
  coverage data yet, and its coverage target and cover points are not built.
- The 64-channel digitizer testbench takes 8 to 13 minutes to build on 3 cores, most of it in the
  channel code, which is most of the digitizer's CI time.
