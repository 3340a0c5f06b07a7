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
make lint test elab    # the test command CI runs (.ci/run)
make model             # Murphi models of the histogram cache (outside CI, installs rumur)
make mutants           # one-line RTL mutants against their tests
make synth             # OpenROAD flow synthesis and slow-corner timing
```

The specification is in `doc/`: `interface.rst` (ports, registers, formats), `processing.rst`
(arithmetic), `design_review.rst`, and one page per unit. Software uses `sw/fc_cdu_regs.h`.

## Features

The list below states what is built and tested at the top level.

## Measured results

No figure has been measured yet.

## Known issues

Each entry is a failing test, a missed target or a feature not yet built, with its reason. A test
named here in backquotes does not fail `make test`.

- `overload`: the reference model applies the late rule to links held back by back-pressure,
  which the backlogged-link rule exempts, so it expects late drops that the block rightly does not
  make. The end of a backlog cannot be seen at the ports, so the model needs a rule for it.
- `errors_pipeline`: checks the history-loss counter against the earlier rule, which counted only
  windows with a member beyond the history.
