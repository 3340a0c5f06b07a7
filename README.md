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
make coverage   # line and branch coverage of rtl/ over the regression
make mutants    # one-line RTL mutants against their tests
make model      # Murphi models of the histogram cache (outside CI, installs rumur)
make synth      # OpenROAD flow synthesis and slow-corner timing (outside CI)
```

The specification is in `doc/`: `interface.rst` (ports, registers, formats), `processing.rst`
(arithmetic), `design_review.rst`, and one page per unit. Software uses `sw/fc_cdu_regs.h`.

## Features

Each feature below is wired into `fc_cdu` and exercised by the top-level tests named in
`dv/tests/cases/`.

- 32 AXI4-Stream links with time extension from the previous beat, drops on arrival (format,
  time reference, forward and backward time jumps, bad crystal, late), 128-entry singles FIFOs,
  link enable and disable during a scan, and the backlogged-link rule.
- A 31-node merge tree on raw time with watermarks, so silent links release the tree after the
  skew bound and a silent link cannot hold it while every live FIFO is full.
- Calibration from double-banked tables (time offset, energy gain and offset, energy window, dead
  mask, pile-up reject) and a 16-entry reorder buffer into calibrated-time order.
- Prompt and delayed coincidence windows with take all, kill all and highest energy, a module-pair
  FOV table, and one event per cycle from two engines.
- LOR and TOF addressing with a span table, and a list-mode ring with lap bits, flush, frame and
  gate markers, and error accounting.
- A histogrammer with a 32-line write-combining cache, 24 fills in flight, age write-back, a
  pending-write list and frame drain. Its protocol was model-checked in Murphi first (`make model`).
- Epoch and frame switches at a programmed time T with shadow banks, table swap, late arming and
  switch completion.
- APB registers with counters read through a snapshot, interrupts, and AXI error capture.
- Build options `HistEn` and `DelayedEn`, each tested at 0.

## Measured results

| figure | value | target | measured by |
|---|---|---|---|
| aggregate singles rate without loss, 32 links, 1.9 us skew spread | 336 to 352 Mcps, no single lost | 340 Mcps | `make test` (`rate_340`, seeds 1 to 4) |
| list-mode latency, later single in to record written | max 2181 ns, mean 0.8 us | 2.5 us | `make test` (`rate_340`) |
| counts after an epoch and a frame switch at full rate | equal to the model at 355 to 374 Mcps | no change | `make test` (`switch_340`) |
| histogram increments against 300 ns memory latency | 40 M/s with no link stall cycle | 40 M/s, no stall | `make test` (`hist_rate`) |
| histogram count latency | 2012 ns at 1 M/s, 1960 ns at 40 M/s (2320 ns worst over 13 seeds) | 2.5 us | `make test` (`hist_latency`) |
| synthesis, full size, slow corner before placement | 562,087 cells, 310,716 um2, worst setup slack +290 ps at 2353 ps | no negative slack | `make synth` |
| histogram cache models | 4.02 M and 3.40 M states, no error | | `make model` |
| line and branch coverage of `rtl/` over the regression | 95.6 % of lines, 94.8 % of branches | 90 % | `make coverage` |
| formal proofs | 13 of 13 complete (10 proofs, 3 cover runs) | | `make formal` |
| mutants | 25 killed, 3 proved equivalent, 2 waived, of 30 | | `make mutants` |
| CI run on an 8-core machine, clean clone | 48 min in all: lint 32 s, test 489 s, elab 83 s, formal 53 s, coverage 210 s, mutants about 34 min | 30 min | `.ci/run` (`make ci`) |

The skew spread in the rate tests is 1.9 us rather than 2 us, because a link exactly at the bound
sits on the late boundary. The synthesis figure was taken before the last fixes to the sorter's
history cursor and the register decode, and has not been taken again since. A mutant of a unit
tested at the top level needs its own Verilator build of the block (5 to 9 minutes), so the mutant
stage is the longest part of `make ci` and keeps it above its 30-minute aim.

## Known issues

Each entry is a failing test, a missed target, a weakness or a feature not yet built, with its
reason. A test named here in backquotes does not fail `make test`.

- `overload`: the reference model applies the late rule to links held back by back-pressure,
  which the backlogged-link rule exempts, so it expects late drops that the block rightly does not
  make. The end of a backlog cannot be seen at the ports, so the model needs a rule for it.
- `errors_pipeline`: its history-loss stimulus puts some delayed windows 432 to 528 singles behind
  their openers, where the loss count depends on the sorter's backlog, so the model cannot give an
  exact count. The reorder half of the test passes.
- Coverage reports lines and branches only. The SVA cover points in the units are not collected
  into a report.
- A corrupted heartbeat far ahead of its link's time is accepted and moves M, after which good
  singles of the other links are dropped as late. Only singles are checked for forward jumps.
- A table access to the active bank that meets a calibration read is lost. Software writes the
  active bank only with no single in flight, and an assertion reports the collision.
- An armed switch can only be cancelled by reset.
- The formal proofs do not cover the histogrammer's one-line-per-address rule (only its
  pending-write list) or the merge's link join and M, which simulation alone checks.
- Coverage counted per instance point, rather than per source line, is 89.4 percent of lines.
- `make ci` takes 48 minutes against an aim of 30, mostly in the mutant stage.
- The histogram count latency has little margin: 2320 ns worst over 13 seeds of `hist_latency`
  against 2.5 us.
- Place and route (`make pnr`) and the gate-level simulation of the netlist are not built. The
  synthesized netlist has only been timed before placement.
