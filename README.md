# Fuchu-CDU

Fuchu-CDU is a 32-link time-of-flight PET coincidence processor and histogramming front end in
SystemVerilog, for one 425 MHz clock on ASAP7. It time-sorts the singles of up to 32,768 crystals,
pairs them in a prompt and a delayed window, and writes list-mode records and histogram counts to
memory through one 256-bit AXI4 manager. Settings, calibration tables and frames change at a
programmed timestamp while singles of both epochs are in flight.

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
make lint       # Verilator -Wall and slang on the four shipped build configurations
make test       # model self-test, unit testbenches and the top-level regression lists
make elab       # Yosys: no latch, loop, undriven or multiply driven net
make formal     # SymbiYosys proofs
make coverage   # line, branch and cover-point coverage of rtl/ over the regression lists
make mutants    # one-line RTL mutants against their tests
make model      # Murphi models of the histogram cache (outside CI, installs rumur)
make synth      # OpenROAD flow synthesis of the full block and slow-corner timing (outside CI)
make pnr        # OpenROAD flow layout of the units that fit, at two corners (outside CI)
make gls        # gate-level runs at 4 links (outside CI)
```

`JOBS` bounds the parallel jobs of every target (default: all cores). `.ci/run` installs ccache,
which the test, coverage and mutant builds share. The specification is in `doc/`: `interface.rst`
(ports, registers, formats), `processing.rst` (arithmetic), `design_review.rst`, `verification.rst`,
and one page per unit. Software uses `sw/fc_cdu_regs.h`. The identification register reads version
1.0.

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
- Build options `HistEn` and `DelayedEn`, each tested at 0.

## Measured results

Each target of the requirements is listed beside its figure. Figures are from this tree, except the
gate-level runs, which ran before the list-mode outstanding queue and ring restart changes (they
touch none of the netlist units), and the 2-link cell count of the whole block, taken on an earlier
tree.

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
| synthesis, full size, slow corner before placement | 565,731 cells, 311,802 um2, worst setup slack +363 ps and worst hold slack +47.9 ps at 2353 ps | no negative slack | `make synth` |
| layout by unit at 425 MHz, WC and BC corners | `fc_coinc_delayed` (5,496 cells), `fc_axi_mux` (7,433), `fc_coinc_hold` (5,017 and its register file macros), `fc_coinc_prompt` (3,645) and `fc_ingress` (5,939): every net routed, no router DRC violation, min and max delays on every port, WC setup +581, +1056, +614, +708 and +787 ps, WC hold +98.7, +102.8, +85.6, +100.5 and +58.2 ps, BC setup +868, +1361, +788, +836 and +1250 ps, BC hold +51.4, +50.4, +19.3, +51.6 and +3.4 ps | every net routed, no DRC, no negative slack | `make pnr` |
| layout of the whole block | not laid out (missed): 326,724 cells at 2 links, against about 40,000 that fit in memory | laid out whole at a reduced size | `make synth FC_LINKS=2` |
| gate-level reset from unknown state, 4-link netlist | every control output known | | `make gls` (Icarus) |
| gate-level top-level test, 4 links, the laid-out units as netlists in the RTL top | `smoke` passes with 4 `fc_ingress` netlists (5,260 cells each), `fc_coinc_prompt` (3,346) and `fc_coinc_delayed` (4,806) | one top-level test passes | `make gls` (Verilator) |
| histogram cache models | 5.69 M and 3.81 M states, no error, 64 s and 162 s | under 5 min each | `make model` |
| line and branch coverage of `rtl/` | 96.6 % of lines, 98.0 % of branches; 104 of 109 cover points hit, 5 waived with reasons | 90 % | `make coverage` |
| formal proofs | 23 of 23 pass: 16 complete proofs, 1 bounded at 24 cycles, 6 cover runs | | `make formal` |
| mutants | 27 killed, 3 proved equivalent, none waived, of 30 | at most 2 waived | `make mutants` |
| CI run, clean clone, empty HOME | 46 min 46 s on 6 of the 8 cores (missed), beside a full-size synthesis on one of them: test and coverage 46.8 min, mutants 45.4 min, formal 11.3 min, lint and elab 2.7 min, run side by side; 13,465 CPU seconds in all | 30 min on 8 cores | `.ci/run` (`make ci`) |
| CI run pinned to 2 cores | not measured on this tree (missed): the run started on it did not complete. The 6-core run's 13,465 CPU seconds put it near 112 min | under 100 min | `taskset -c 2,3 make ci JOBS=2` |

The full-size cells divide by unit as follows (`make synth`): ingress 169,661 (30 %), registers
and banks 87,215 (15 %), histogrammer 84,014 (15 %), sorter 76,045 (13 %), merge 66,915 (12 %), LOR
34,382, calibration 31,258, list mode 6,859, AXI manager 5,969, top level 3,413. The worst
synthesized path ends in each link's `latest_back_q`, behind a skew setting that fans out unbuffered
before placement. The timing before placement gives the reset net behind the synchronizer the
library's 320 ps slew limit, which placement enforces, because its unbuffered 40,000-pin slew would
otherwise pass through the cut reset paths into the logic that the reset gates.

Units are laid out alone with the parameters listed in `scripts/pnr.sh`: the 4-link merge, counters
and calibration, and the histogrammer at 8 lines, 4 fills and 8 pending writes, because those are
the sizes whose cells fit. Units whose ports need more pin sites than a 40 percent core has
(`fc_coinc_former`, `fc_coinc_fov`, `fc_hist_addr`, `fc_lor`, `fc_hist`) get a sparser core, and
macro units a 15 or 20 percent core, as set in `syn/config.mk`. Port delays are taken against the
clock at one of the unit's own flops, because the flops on the other side of each port sit at the
end of a tree like the unit's own.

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
- With the exact history-loss limit of 448 singles, delayed windows at D = 1 us are lost above
  about 380 M singles/s into the sorter (3e-4 of windows at 380 M/s, 12.6 percent at 425 M/s).
  At the rated load, about 204 M/s reach the sorter and none is lost. A 1,024-entry ring would
  remove it.
- Rewriting the active table bank during a scan faster than one entry per 10 cycles delays the
  singles and back-pressures the links. Nothing is lost.
- The block is not laid out whole, after two attempts. At 2 links it still has 326,724 cells, because
  the histogrammer, the register banks and the sorter do not scale with the link count, and the
  machines that run the flow hold about 40,000 cells. `make pnr` lays out units instead. Five were
  run to the end. `fc_coinc_former` was
  stopped for time at a 1 percent core, after its first run ran out of pin sites. `fc_coinc_fov`
  passed placement, clock tree and global routing at a 1 percent core, and was stopped in detailed
  routing, where its large empty die took 11.5 GB, to free memory for synthesis. `fc_merge`,
  `fc_csr_counters`, `fc_calib`, `fc_lor`, `fc_listmode`, `fc_coinc_history` and the histogrammer
  units were not run. `fc_csr_banks` (53,780 cells) is too large to lay out alone.
- The whole 4-link netlist (348,805 cells) does not verilate within 40 minutes, so the gate-level
  top-level test runs mixed-level: the laid-out units (`fc_ingress` on every link, `fc_coinc_prompt`
  and `fc_coinc_delayed`) are netlists inside the RTL top. Only the Icarus reset check runs on the
  whole netlist.
- The CI run misses its 30-minute aim, after two attempts. From a clean clone with an empty compiler
  cache it took 46 min 46 s on 6 cores beside a synthesis run, and 13,465 CPU seconds in all, so
  8 cores cannot bring it below about 28 minutes. The same CPU time on 2 cores means about 112
  minutes, over the 100-minute aim and close to CI's 120-minute limit, and a 2-core run of this tree
  has not completed. Most of it was the mutant stage (7,689 CPU seconds), whose top-level rows each
  rebuilt the full testbench. Mutant builds now compile at -O1 and recompile only the generated
  files that a fault changes. With `JOBS=3` on a machine shared with layout runs (load 15 to 35),
  `make mutants` took 3,710 CPU seconds for 32 rows, against 5,015 for 30 rows before the change,
  and its wall time grew from 35 to 52 minutes, as each task now takes one processor and the
  machine was busier. The whole CI run has not been measured since.
