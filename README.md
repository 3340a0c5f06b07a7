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
make pileup-sweep # the digitizer's pile-up and timing measurement on the model alone (outside CI)
make synth      # OpenROAD flow synthesis of each full block and slow-corner timing (outside CI)
make pnr        # OpenROAD flow layout of the units and groups that fit, at two corners (outside CI)
make gls        # gate-level runs (outside CI)
```

`BLOCK=cdu` or `BLOCK=dig` restricts every target to one block (both by default), and `make mutants-draw BLOCK=<block> UNITS="<units>" COUNT=<n>` appends mutant rows.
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
| aggregate singles rate without loss, 32 links, full skew | 336 to 352 Mcps, of which 61 to 62 % (207 to 216 M/s) reach the sorter, no single lost, largest skew at the ports 1999.4 to 2000.7 ns | 340 Mcps with 2 us skew | `make test` (`rate_340`, seeds 1 to 4, the sorter share with `FC_TB_VERBOSE=1`) |
| list-mode latency, later single in to record written | max 2261 ns, mean 0.85 us, with 207 to 216 M singles/s into the sorter | 2.5 us | `make test` (`rate_340`, seeds 1 to 4, the sorter rate with `FC_TB_VERBOSE=1`) |
| sort at up to 380 M singles/s, 32 links, full skew, 4 ns take-all window, both list-mode kinds | 368 to 385 Mcps, of which 61 to 62 % (225 to 237 M/s) reach the sorter, no single lost, list-mode latency max 2313 to 2431 ns | 380 M singles/s, 2.5 us | `make test` (`rate_380`, seeds 1 to 4, the sorter share with `FC_TB_VERBOSE=1`) |
| list-mode and histogram latency across an epoch and a frame switch | list mode max 2217 ns, histogram max 2452 ns, at 355 to 374 Mcps with 28 to 32 M increments/s | 2.5 us | `make test` (`switch_340_rated`, seeds 1 to 4) |
| the same with the histogram overloaded 2.5 to 2.9 times (101 to 114 M increments/s) | list mode max 4727 ns, histogram max 5379 ns, within the backlog bound of the interface page, section Histogram | 2.5 us, held up to the rated 40 M increments/s | `make test` (`switch_340`, seeds 1 to 4) |
| counts after an epoch and a frame switch at full rate | equal to the model at 355 to 374 Mcps | no change | `make test` (`switch_340`) |
| histogram increments against 300 ns memory latency | 40 M/s with no link stall cycle | 40 M/s, no stall | `make test` (`hist_rate`) |
| histogram count latency, random scans | max 2094 ns at 1 M/s and 40 M/s | 2.5 us | `make test` (`hist_latency`, seeds 1 and 2) |
| histogram count latency, worst case built from the design | 2581 ns to the write beat (missed), 2808 ns derived bound | 2.5 us | `make test` (`hist_worst_latency`), *Histogrammer*, section Count latency |
| synthesis, full size, slow corner before placement | 551,354 cells, 310,896 um2, worst setup slack +446 ps and worst hold slack +47.8 ps at 2353 ps | no negative slack | `make synth` |
| layout of every module, WC and BC corners | 14 clean runs (below) cover 19 of the 34 modules of `fc_cdu` (missed) | every module in a clean layout | `make pnr` |
| layout of the whole block | not laid out (missed): 196,747 cells at 2 links with the histogrammer and the sorter at their smallest sizes, against about 40,000 that fit in memory | laid out whole at a reduced size | OpenROAD flow synthesis at that size |
| gate-level top-level test on the whole netlist, 4 links, histogrammer at 8 lines, both build options on | `smoke` passes on the 291,868-cell netlist, flattened in Yosys to 704,357 primitives and built by Verilator with the C++ at -O0 | one top-level test passes | `make gls` (Verilator) |
| gate-level reset from unknown state, the same netlist | every control output known | | `make gls` (Icarus) |
| gate-level top-level test, the laid-out units as netlists in the RTL top | `smoke` passes at 4 links | one top-level test passes | `make gls` (Verilator) |
| histogram cache models | 5.69 M and 3.81 M states, no error, 64 s and 162 s | under 5 min each | `make model` |
| line and branch coverage of the `fc_cdu` RTL | 96.7 % of lines, 97.6 % of branches; 109 of 109 cover points hit with the unit testbenches' points merged, none waived | 90 % | `make coverage` |
| formal proofs | 23 of 23 pass: 16 complete proofs, 1 bounded at 24 cycles, 6 cover runs | | `make formal` |
| mutants of `fc_cdu` | 29 killed, 3 proved equivalent, none waived, of 32 | at most 2 waived | `make mutants` |
| CI run, both blocks, clean clone, empty HOME and compiler cache, 8 cores | 16 min 36 s; 7,487 CPU seconds: tests 3,404, mutants 2,989, formal 931, lint and elab 143, coverage reports 16; every test passes but the known failures, every mutant killed or proved equivalent, every proof complete; nothing else ran on the machine | 9,000 CPU s | `.ci/run` (`make ci`) |
| CI run pinned to 2 cores | not measured on this tree | under 120 min | `taskset -c 0,1 make ci JOBS=2` |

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
| `rst_sync` | `fc_rst_sync`, fixed die of 16.2 by 16.2 um | 12 | 2 % (fixed die) | +1507.4 / +74.5 | +1584.2 / +34.3 | `fc_rst_sync` |

The `ingress` and `axi_mux` runs were made on the release 1.0 RTL and the other runs before
`rst_sync` on the release 1.1 RTL. The files of `ingress`, `axi_mux`, the merge, list mode, the
register units and `fc_hist_pending` are unchanged since. Those of `coinc_prompt`,
`coinc_delayed`, `coinc_former` and `coinc_hold` now take the group type and sizes as parameters,
whose defaults give the same logic, and they were not laid out again. `rst_sync` has a fixed die,
because a core sized by utilization around its two flip-flops is too narrow for a flip-flop row
or for the power grid, so its core utilization is 2 percent.

`make pnr` also lists runs for the modules that no clean run covers yet: `coinc4` (`fc_coinc` at
`GroupMax=4,HistDepth=128,FovModules=4`, 29,819 cells in synthesis), `lor8` (`fc_lor` with an
8-entry span table, 26,659), `lor_span` (`fc_lor_span` at 127 entries, 37,295), `hist4`
(`fc_hist` at 4 lines, 2 fills, 4 pending writes and queues of 4 and 2, 32,404), `hist_mem4`,
`hist_addr` (9,193), `calib2` (27,875) and `csr2` (17,687). The known issues say how far each
got. The logic of `fc_cdu` itself is 28 cells (buffers and tie cells) in a synthesis at 2 links
and those reduced sizes with every hierarchy kept, and no run covers it.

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
- Heartbeats every `HEARTBEAT` cycles (2 to 12) counted from the due time, a heartbeat time held
  while it waits and never below the last beat sent, bridging heartbeats, and an 8-entry output
  buffer.
- Module time loaded on `sync_i`, refused with a sticky error while enabled, and latency settings
  and `TIME_OFFSET` refused with `pslverr` while enabled.
- Per-channel counters in RAM rows read through a snapshot, global counters and interrupts.

| figure | value | target | measured by |
|---|---|---|---|
| singles bit for bit against the model, in value and order | equal in every run of the lists at 8, 16 and 64 channels, with back-pressure, stalls, resets in mid-traffic and random settings | every single | `make test` |
| no loss, 8 channels at 2 M pulses/s, cascade input at 16 M singles/s, link ready 90 % | 0 lost of 1,635 and 1,656 pulses and 1,590 and 1,533 upstream singles | no loss | `make test` (`targets_rate_hot`, seeds 1 and 2) |
| no loss, 16 M singles/s over 64 channels with the same cascade input and link | 0 lost (1,583 local and 1,590 upstream singles) | no loss | `make test` (`targets_rate_spread`) |
| time error after the correction-table procedure, noise-free pulses 100 to 700 keV | 7.1 ps RMS, mean per tenth of the range within 1.7 ps (seed 1) and 0.8 ps (seed 2) | 20 ps RMS, mean within 8 ps | `make test` (`targets_timing`, seeds 1 and 2) |
| pile-up flagging at the recommended settings, second pulse at 4 and 8 times the threshold, 16 to 48 ns and `INSPECT` apart | 99.0 to 100 % at every D of 1 to 8 (1,000 pairs a point) | 99 % | `make test` (`targets_pileup_d1` to `d8`) |
| the same, second pulse at twice the threshold | 76.1 to 85.1 % at 16 to 48 ns (missed), 99.9 to 100 % at `INSPECT` | 99 % | `make test` (`targets_pileup_d1` to `d8`) |
| the same, 30 to 41 samples apart (a second pulse after the gate on a disarming tail) | 94.7 to 100 % at twice the threshold, 100 % at 4 and 8 times (model) | 99 % | `make pileup-sweep` |
| isolated pulses of the source spectrum flagged at the recommended settings | 0.80 to 1.45 % in runs of 2,000 pulses (1.30 and 1.45 % at D of 1 and 2, missed in those runs), 1.12 % of 8,000 in the model, against 1.25 % for the previous rule | no more than before | `make test` (`targets_pileup_*`), `make pileup-sweep` |
| isolated pulses re-triggered on their own tail, `REARM_HOLD` of 3 | 0 of 2,000 flagged, 2,000 triggers (1.04 % flagged with a hold of 0 in the model) | | `make test` (`pileup_tail_retrigger`) |
| time of noisy pulses against their true time, `CFD_ARM` 256, D of 1 to 8 | 0.15 to 0.80 % of singles more than 1 ns off, none a sample early, worst 2.1 ns (62.5 to 77.2 % more than 1 ns off with `CFD_ARM` 0 in the model) | | `make test` (`targets_timing_noisy`, seeds 1 to 8) |
| latency from the crossing sample to the link, INSPECT 64 | at most 95 cycles against the bound m + I + 36 = 100 cycles of the interface page | the bound | `make test` (`targets_latency`) |
| heartbeat spacing, link ready in 90 % of cycles | at most 52 ns while the link was ready in 90 % of the gap | 64 ns | `make test` (`targets_heartbeat`, `heartbeat_spacing`) |
| chain of two digitizers into one `fc_cdu` link (2 links, no histogrammer or delayed window), 250 to 425 MHz link model | 2,789, 2,901 and 2,929 singles sent (seeds 1 to 3), every one accepted, no late, out-of-order, reference or format drop | every single accepted | `make test` (`dig:system`) |
| ordering model: 2 channels, sort of 2, cascade, heartbeats | 1,958,542 states, no error, 175 s | no error | `make model` |
| line and branch coverage of the `fc_dig` RTL, over the `ch8` runs and the unit testbenches | 93.0 % of lines (545 of 586), 99.7 % of branches (289 of 290), 60 of 61 cover points hit, 1 waived, no exclusion | 90 % | `make coverage BLOCK=dig` |
| formal proofs of the digitizer | 16 runs pass: 10 complete proofs (sort, link, cascade merge across a rise of `ENABLE`, collect tree, divider, record queue) and 6 cover runs, none bounded | | `make formal` |
| mutants of `fc_dig` | 28 killed, 2 proved equivalent by eqy, none waived, of 30 | at most 2 waived | `make mutants BLOCK=dig` |
| one channel in synthesis, slow corner | 7,750 cells, 1,002 um2 | | `make pnr BLOCK=dig PNR_RUNS=dig_channel` (its synthesis step) |
| 64-channel testbench build, no compiler cache | 914 CPU s with a channel module per channel, 363 CPU s with one channel module | | `dv/dig/tb/build.sh` with `PARAMS=-GChannels=64`, 3 jobs |
| full-size synthesis, 64 channels, slow corner before placement | 708,127 cells, 93,181 um2, worst setup slack +124.7 ps and hold +67.2 ps at 4 ns; channels 508,250, registers 64,373, collect 61,427, interpolation 30,199, sort 24,869, cascade 12,315, link 6,137, time 281 | no negative slack | `make synth BLOCK=dig` |
| layout of the channel, the link and the register block, WC and BC | `dig_channel`: 8,278 cells, 40 % core, every net routed, no DRC violation, WC +410.9 / +62.5 ps, BC +1716.9 / +26.6 ps; `dig_link`: 6,065 cells, 40 % core, every net routed, no DRC violation, WC +1187.5 / +87.0 ps, BC +1557.9 / +38.8 ps; `dig_csr8` (`fc_dig_csr` at 8 channels with its counters, interrupts and RAM wrappers): 33,457 cells, 40 % core, every net routed, no DRC violation, WC +1260.2 / +74.2 ps, BC +1449.4 / +34.2 ps | every module in a clean layout (the other units are missed, see Known issues) | `make pnr BLOCK=dig PNR_RUNS="dig_channel dig_link dig_csr8"` |
| gate-level runs at 8 channels | `smoke` passes on the 176,291-cell netlist flattened to 497,280 primitives, and the netlist leaves reset from X with every control output known (Icarus) | one top-level test passes | `make gls BLOCK=dig` |

## Known issues

Each entry is a failing test, a missed target, a weakness or a feature not yet built, with its
reason. An entry for a failing test begins with its failing runs in backquotes, each named by test
and seed, with the configuration after them outside the default one and `dig:` before a run of the
digitizer. A listed run does not fail `make test` when it ends on the verdict MISS, which a
top-level test gives for a missed target once every other check has passed, or, for a unit
testbench run, when its log holds the message that its entry gives after "fails with". Any other
failure of a listed run fails `make test`, as does a failure of any run that is not listed.

- `hist_worst_latency_1`, `hist_worst_latency_2`: the histogram count latency target is missed,
  with 2577 and 2581 ns to the write beat against 2.5 us. The merge wait (S + 64 ns) and one 300 ns
  memory latency leave about 84 ns for the rest of the path, and an increment queued behind 24 fill
  returns takes longer. The bound derived in *Histogrammer*, section Count latency, is 2808 ns for
  an isolated event, and more for take-all groups (3325 ns for a group of 8 singles, 4904 ns for
  16). A count later than 2808 ns fails the run.
- `unit_hist_latency`: the histogram unit testbench's check of the same worst case against 2.5 us
  (2624 to 2629 ns), which fails with `upstream part plus count latency above 2.5 us`. Its other
  checks are those of `latency_bound` in `unit_hist`, on the same seeds.
- `dig:targets_pileup_d1_1_ch8`, `dig:targets_pileup_d2_1_ch8`, `dig:targets_pileup_d3_1_ch8`, `dig:targets_pileup_d4_1_ch8`, `dig:targets_pileup_d5_1_ch8`, `dig:targets_pileup_d6_1_ch8`, `dig:targets_pileup_d7_1_ch8`, `dig:targets_pileup_d8_1_ch8`:
  the digitizer's pile-up flagging target is missed for a second pulse at twice the threshold.
  With the recommended settings (E 2, `PILEUP` 256, `SHAPE` 206 and 1000, `REARM_HOLD` 3) such
  pairs 16 to 48 ns apart are flagged in 76.1 to 85.1 % of cases, against 99 %. At 4 and 8 times
  the threshold every separation reaches 99.0 % or more at every D. The runs at D of 1 and 2 also
  flag 1.30 and 1.45 % of their 2,000 isolated pulses, against 1.25 % for the previous rule. Each
  run fails unless its link singles and counters equal the model's, so the miss is the rule's. Two
  rules were tried in this form, the edge alone with E of 1 and 2 and the edge with the shape
  check, and the best is the one shipped. A pulse of twice the threshold adds about 6 % to the gate
  sum of a 511 keV pulse, while the photoelectron noise spreads the ratio of that sum to the peak
  from 11.9 to 13.5 (review row DG20), so a threshold that flags 99 % of such pairs would also flag
  many isolated pulses.
- At D of 1 and `CFD_ARM` of 256, a pulse below about twice the threshold does not take c down to
  the arming level and is counted as a trigger without a crossing. A lower level lets the baseline
  noise arm the search (2 of 512,000 pulses at 128 in the model).
- The digitizer's recommended pile-up and timing settings are not its reset values. `REARM_HOLD`,
  `CFD_ARM` and `SHAPE` reset to the plain rules, under which about 1 % of isolated pulses re-trigger
  on their tail and 62 to 77 % of noisy pulses are timed more than 1 ns early.
- With the exact history-loss limit of 448 singles, delayed windows at D = 1 us are lost above
  about 380 M singles/s into the sorter (3e-4 of windows at 380 M/s, 12.6 percent at 425 M/s).
  At the rated 340 Mcps, 207 to 216 M/s reach the sorter (`rate_340`) and none is lost. A 1,024-entry ring would
  remove it.
- Rewriting the active table bank during a scan faster than one entry per 10 cycles delays the
  singles and back-pressures the links. Nothing is lost.
- Not every module of `fc_cdu` sits in a clean layout (missed). 14 clean runs cover 19 of its 34
  modules. `fc_calib`, `fc_reorder`, `fc_ram_1rw`, `fc_csr`, `fc_csr_counters`, `fc_coinc`,
  `fc_coinc_fov`, `fc_coinc_history`, `fc_lor`, `fc_lor_span`, `fc_hist`, `fc_hist_addr`,
  `fc_hist_exec`, `fc_hist_lines`, `fc_hist_mem` and the 28 cells of `fc_cdu` itself are in none.
  The first attempt at `calib2` (27,875 cells) was stopped by the out-of-memory killer in detailed
  routing at 15.4 GB, after a global route with no overflow, and was not tried again. `csr2` and
  `hist_addr` had not finished detailed routing. `coinc4`, `lor8`, `lor_span`, `hist4` and
  `hist_mem4` are listed in `make pnr` but were not run, because each past 20,000 cells must run
  alone and the machine ran at a load of 15 to 54 with the other work. Detailed routing is where
  memory peaks (about 7 GB for `csr2`, over 15 GB for `calib2`).
- The block is not laid out whole. At 2 links with the histogrammer and the sorter at their
  smallest sizes it still has 196,747 cells, and the machines that run the flow hold about 40,000
  cells.
- The gate-level run of the whole netlist is at 4 links, not 2: `smoke` drives links 0 to 3, and a
  2-link build refuses their calibration-table writes, on RTL and netlist alike.
- The Murphi model of the digitizer's ordering leaves out the enable, the time load, bridging
  heartbeats and the 2^14 LSB step limit, because its time cannot go backward. Those rules are
  checked by the ordering unit testbench and the top-level tests only.
- The digitizer is not laid out whole, and only its channel, link and register block sit in clean
  layouts (missed). `fc_dig` has 176,291 cells at its smallest size of 8 channels, against about 40,000
  that fit. The runs of `fc_dig_collect`, `fc_dig_interp`, `fc_dig_sort`, `fc_dig_cascade` and
  `fc_dig_time` were not made, because these units did not change and the machine ran the layouts,
  the synthesis and the gate-level runs of the changed ones. At 64 channels the worst path before
  placement (+124.7 ps) spends 1,741 ps on the unbuffered net from `cfd_delay_q` in the register
  block to 641 pins in the channels, which no layout has yet buffered.
- The digitizer's gate-level runs are at 8 channels only.
- At `HEARTBEAT` 2, a link that is ready only in the cycles in which heartbeats fall due carries
  only heartbeats, and the digitizer's queues overflow (review row DG32). A due heartbeat goes
  ahead of every single, so this holds at any interval for a link ready only in its due cycles.
- No digitizer register shows that its link is quiet (review row DG33). Software that ends a run
  waits until the receiving link's counters stop before it restarts that link, loads a time or sets
  `ENABLE` again.
- A write that sets `CASCADE_ENABLE` while `ENABLE` stays set is accepted, though the software
  sequence sets both bits in one write. It holds the digitizer's heartbeats and singles until the
  cascade's term has started: heartbeats up to 24 cycles (96 ns) apart with a live upstream at
  `HEARTBEAT` 12, against the 29 that `cascade_enable_running` allows, and `CASCADE_SKEW` plus 16
  cycles with a silent one. Upstream singles below the local beats sent before the write are dropped
  as late (review rows DG35 to DG37). Refusing such a write would remove these cases.
- A run of `make ci` pinned to two cores has not been made, so its time on a 2-core machine is not
  known. The eqy proofs of mutant rows 10 and 17 take about 650 CPU seconds, because eqy proves
  each of their partitions in a Yosys process of its own.
- Rows 2 and 33 of the digitizer's mutant table are the same mutant (`push = 1'b0` to `1'b1` in
  `fc_dig_cascade`), because row 33 was drawn by its recorded line number after row 2's line had
  moved. Both are killed.
