Verification
============

The block is checked against one transaction-level reference model (``dv/model``), written from
this specification without reference to the RTL. In a top-level test every expected record,
histogram count, counter, interrupt and status bit comes from that model, fed with the beats the
links accepted in the cycles in which they were accepted. The merge, the coincidence sorter and the
histogrammer also have unit testbenches with references of their own. The properties that
simulation reaches least easily are proved with SymbiYosys, the histogram cache protocol and its
increment pipeline are model-checked in Murphi (*Histogrammer*, section Model checking), and
one-line mutants show that the tests notice faults.

Top-level tests
---------------

The top-level testbench (``dv/tb``) is a C++ Verilator harness around ``fc_cdu``, built by
``dv/tb/build.sh`` with assertions on. Registers start from random values. Every link has its own
module clock, skew and heartbeats, and holds ``tvalid`` against a low ``tready`` as a module does.
The memory model answers after 128 cycles (about 300 ns) plus up to 24 cycles of jitter, returns
responses of different IDs in any order, and drives ``awready``, ``wready`` and ``arready`` at
random. The scan generator places point and line sources in a cylinder of 64 rings of 512 crystals,
with blurred 511 keV photopeaks, a 200 ps coincidence timing resolution, scatter tails, randoms
drawn from the singles rates and a time and energy calibration per crystal. One run is
``fc_tb +test=<name> +seed=<n>``.

At the end of a test the testbench compares the block with the model as follows.

.. list-table::
   :header-rows: 1

   * - result
     - check
   * - list-mode ring
     - every record, under the order rules of *Fuchu-CDU interface*, section List mode
   * - histogram buffers
     - every counter the model increments, and no other nonzero counter
   * - counters
     - every global and link counter, read through one snapshot
   * - ``IRQ_RAW`` and ``STATUS``
     - every bit the model defines
   * - latency
     - every record and histogram count within 2.5 us of the beat of its later single, unless the
       test turns the check off for a stated reason
   * - skew
     - where the test requires it, the full skew bound seen at the ports and no late single within
       it

The model flags stimulus whose outcome depends on cycle timing that it does not follow, for example
a single within 200 ns of the late limit. A test fails on such stimulus unless it allows it for a
stated reason.

Each line of a list in ``dv/tests/cases`` names a test, a seed and optionally a build configuration
(``default``, ``nohist``, ``nodelayed`` or ``minimal``). ``make test`` builds each configuration
that the lists name, runs the model self-test, the unit testbenches and every line, and fails on any
failure other than a run listed as a known failure.

A run is named by its test and seed, with the configuration appended outside the default one
(``stress_mix_6``, ``epoch_switch_1_nohist``). The digitizer's runs carry the prefix ``dig:``
(``dig:pileup_pairs_3_ch8``), and the model self-test, unit testbenches and system test are named
``model_selftest``, ``unit_<name>`` and ``system``. A known failure is a run named in backquotes at
the head of an entry of the known-issues list (*Fuchu-CDU*, section Known issues). A top-level test
that has passed every other check and misses a target prints ``MISS`` in place of ``FAIL`` and
exits with code 3. A known failure is excused on that verdict only, or, for a unit testbench, which
has no such verdict, on the failure message that its entry gives. Any other failure of a known
failure's run fails ``make test``. Every other run of the same test must pass, and a listed run
that passes is reported so that its entry can go.

Blocks
------

The repository holds two blocks, ``cdu`` (top ``fc_cdu``) and ``dig`` (the digitizer, top
``fc_dig``). ``make lint``, ``elab``, ``test``, ``coverage`` and ``mutants`` run both, and
``BLOCK=cdu`` or ``BLOCK=dig`` restricts them to one. Each block has its own parts, listed below.

.. list-table::
   :header-rows: 1

   * - part
     - ``cdu``
     - ``dig``
   * - file list
     - ``rtl/fc_cdu.f``
     - ``rtl/fc_dig.f``
   * - lint and elaboration configurations
     - ``default``, ``nohist``, ``nodelayed``, ``minimal``
     - ``dig_default`` (``Channels`` 64), ``dig_ch8`` (``Channels`` 8)
   * - test lists and their configurations
     - ``dv/tests/cases/*.list``
     - ``dv/tests/cases/dig/*.list``, with ``default``, ``ch8`` and ``ch16``
   * - top-level testbench
     - ``dv/tb/build.sh``, binary ``fc_tb``
     - ``dv/dig/tb/build.sh``, binary ``fc_dig_tb``
   * - model self-test, unit and system testbenches
     - ``dv/model``, ``dv/unit/<name>/run.sh``
     - ``dv/dig/model``, ``dv/dig/unit/<name>/run.sh``, ``dv/dig/system/run.sh``
   * - mutant table
     - ``dv/mutants/table.tsv``
     - ``dv/mutants/dig/table.tsv``

A block whose file list is missing fails every target.

.. list-table::
   :header-rows: 1

   * - list
     - contents
   * - ``regression.list``
     - scans and rates from the links to list mode, skew, silent, joining and jumping links, reset
       in mid-traffic
   * - ``status.list``
     - drops and their counters, interrupts, registers, table access during traffic, list-mode
       output under stalls, and the reduced builds
   * - ``switch.list``
     - epoch, frame and gate switches, late arming and cancel
   * - ``hist.list``
     - histogram totals, in-flight merges, saturation, errors, rate and latency
   * - ``release.list``
     - the window range ends, the rated sort rate, and switches in the reduced builds
   * - ``stress.list``
     - random scans with links that drop out, fall silent and stall, write-channel stalls, active
       table writes, and random epoch, frame and gate switches, late arms and cancels
   * - ``banks.list``
     - FOV and SPAN writes in the first accesses after switch done with zero-wait reads, and per-epoch
       pile-up reject and histogram enables changed at T

Some banks of ``stress_mix`` ask the histogrammer for more increments than it takes, and the links
are then held back. A switch must be done 40 us after its slot plus the largest backlog B(p) of the
events below its T, with B(p) as given in *Fuchu-CDU interface*, section Histogram, and computed
from the model. The T of a late arm goes below the floor by that backlog as well, because an
overloaded histogrammer holds back calibration and a switch is late only once a single at or
above T has been calibrated.

The tests of ``release.list`` cover requirements that no other top-level test reached.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``window_range``
     - W of 64 and 512 LSB (1 and 8 ns), each with D equal to W and with a long D (6,400 and 64,000
       LSB). Prompt pairs are 0, 1, W - 1, W and W + 1 apart, and single probes sit at t0 - D - 1,
       t0 - D, t0 - D + W - 1 and t0 - D + W before an opener at t0. The model must give three
       prompt events per case and two delayed events, or one when D equals W, because the pair
       exactly W apart then forms a delayed event.
   * - ``rate_380``
     - 380 Mcps over 32 links with the full 2 us skew, list mode only. No single is late or dropped,
       and every record meets the latency target. The peak output of the merge, of calibration and
       of list mode over 1,000-cycle windows is reported.
   * - ``epoch_switch``
     - the table-swap, frame and gate switch of ``regression.list`` in the ``nohist``,
       ``nodelayed`` and ``minimal`` builds

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - unit
     - testbench
     - described in
   * - links and merge
     - ``dv/unit/merge``
     - *Ingress and merge*, section Unit testbench
   * - coincidence sorter
     - ``dv/unit/coinc``
     - *Coincidence sorter*, section Checks
   * - histogrammer
     - ``dv/unit/hist``, ``dv/unit/hist_latency``
     - *Histogrammer*, section Unit testbench

Each script builds its own Verilator harness with assertions on and runs fixed seeds. They run as
entries of ``make test``. With ``FC_COVERAGE_DIR`` set, the link bench of ``dv/unit/merge``, the
coincidence bench and the histogram bench are built with ``--coverage-user`` and write the hits of
the RTL cover points into that folder, one file per run.

Digitizer
---------

The digitizer is checked the same way against its own transaction-level model (``dv/dig/model``),
written from *Digitizer interface* and *Digitizer processing* without reference to the RTL. The
top-level testbench (``dv/dig/tb``) drives every channel in every cycle from pulse generators or
from the SiPM, shaper and ADC model (a 40 ns scintillation decay, photoelectron statistics, a
two-pole shaper with an 8 ns rise, noise, dark counts, baseline drift and clipping), plays upstream
digitizer streams with their own heartbeats into the cascade input, and applies random back-pressure
on the link. It shares the APB requester, the test main and the failure hooks in ``dv/common`` with
the top-level testbench of ``fc_cdu``. The model is fed the exact samples driven and gives every
single, counter and interrupt bit. A checker on every link beat enforces the Fuchu-CDU link
contract: format, time order with the 37-bit extension, the heartbeat promise, no step of 2^14 LSB
or more, and heartbeat spacing.

.. list-table::
   :header-rows: 1

   * - list in ``dv/tests/cases/dig``
     - contents
   * - ``basic.list``
     - register access in the first cycle after reset, reset in mid-traffic, time load on sync and
       its refusal, settings refused while enabled
   * - ``pileup.list``
     - each row of the pile-up table, pairs swept from 0 to twice ``INSPECT`` over every D and E,
       reject mode, a crossing with c exactly 0, channel errors and extreme settings
   * - ``cascade.list``
     - merge and tie order, errors, stalls that make upstream singles late, an upstream that stops,
       never starts, or is re-enabled after more than 2^37 LSB
   * - ``link.list``
     - long link stalls with correlated hits, heartbeats due while singles are buffered, heartbeat
       spacing and schedule
   * - ``model.list``
     - the counterexamples of the ordering model (sort overflow, late floor, heartbeat floor)
   * - ``review.list``
     - the design review cases DG9 to DG15 and DG23 to DG27
   * - ``random.list``
     - random settings, fine-time tables, cascade traffic, back-pressure, stalls and resets
   * - ``targets.list``
     - the target measurements, each printing its figure
   * - ``coverage.list``
     - snapshots, refused counter reads and interrupt clears in the middle of traffic, and reads of
       unmapped holes of the register space

The channel (``dv/dig/unit/channel``), the interpolation (``dv/dig/unit/interp``) and the sort,
cascade and link together (``dv/dig/unit/order``) have unit testbenches with references of their
own. The system test (``dv/dig/system``) chains two 8-channel digitizers into one link of a
``fc_cdu`` of 2 links without histogrammer or delayed window, through a module-link model from the
250 MHz to the 425 MHz clock, and checks that the CDU accepts every single sent and that its
counters agree. The ordering protocol is model-checked in Murphi (*Digitizer ordering*).

Run on this tree for the digitizer: ``make lint``, ``make elab``, ``make test``, ``make coverage``,
``make formal``, ``make mutants``, ``make synth BLOCK=dig``, ``make gls BLOCK=dig`` and the layouts
of the channel, the link and the register block. The Murphi model of the ordering was not run again, because the
protocol it models has not changed.

Continuous integration
----------------------

``.ci/run`` installs ccache when it is missing, checks that every other tool it needs is on the
path, and runs ``make ci``. Its stages run side by side in four lanes, the longest first.

.. list-table::
   :header-rows: 1

   * - lane
     - stages
   * - mutants
     - ``make mutants``
   * - tests
     - ``make test``, with one configuration of each block built for coverage (the default one of
       ``fc_cdu`` and ``ch8`` of ``fc_dig``), then the coverage report of both blocks from the data
       those runs wrote
   * - formal
     - ``make formal``
   * - lint
     - ``make lint``, then ``make elab``

The test and mutant lanes run at the lowest priority, so that the proofs, which have wall-clock
limits, get the processors first. A failing stage fails ``make ci`` once every lane has ended.
Every stage takes ``JOBS`` as the number of parallel jobs for its own builds and runs.

``make ci`` writes the wall, user and system seconds of every stage and of the whole run to
``build/ci_times.txt``. ``make test`` leaves the CPU seconds of every testbench build and run in a
``.cpu`` file beside its log in ``build/results`` and ends with the sum for each block, in which a
unit or system testbench counts its own build as a run. Each mutant row prints its CPU seconds.

Every testbench build reads its compile levels from ``dv/common/verilator.f``: ``-O1`` for the code
that runs every cycle, which runs as fast as at ``-O2`` and compiles in half the time, and ``-O0``
for constructors and initial blocks, which run once. Every Verilator build of the test, coverage and
mutant stages goes through one ccache store in ``build/ccache``. In a clean clone the store starts
empty, so it serves only the reuse within the run: the testbench objects that the configurations of
a block share, the objects that a mutant leaves unchanged, and the model of ``dv/unit/hist`` that
``hist_latency`` builds again. The unit testbenches of a block run one after another for that
reason.

Release
-------

Release 1.1 of ``fc_cdu`` and the digitizer on this tree are checked by the runs below. ``make ci``
runs the first six, for both blocks, from a clean clone. The others ran outside CI, on the RTL that
the README's results and layout tables name for each.

.. list-table::
   :header-rows: 1

   * - method
     - target
     - result
   * - Verilator ``-Wall`` and slang on every build configuration
     - ``make lint``
     - clean on the five configurations of ``fc_cdu`` (``reduced`` sets every size parameter) and
       the two of ``fc_dig``
   * - Yosys elaboration of the same configurations
     - ``make elab``
     - no latch, loop, undriven or multiply driven net in any configuration
   * - model self-tests, unit and system testbenches and top-level lists
     - ``make test``
     - every run passes except the known failures of the README, section Known issues
   * - SymbiYosys proofs
     - ``make formal``
     - ``fc_cdu`` 23 of 23 pass: 16 complete proofs, 1 bounded at 24 cycles, 6 cover runs.
       ``fc_dig`` 16 of 16 pass: 10 complete proofs, 6 cover runs
   * - line, branch and cover-point coverage of ``fc_cdu``
     - ``make coverage BLOCK=cdu``
     - 96.7 % of lines (1,353 of 1,399), 97.6 % of branches (693 of 710), 109 of 109 cover points
       hit with the unit testbenches' points merged, none waived
   * - one-line mutants
     - ``make mutants``
     - ``fc_cdu``: 29 killed and 3 proved equivalent of 32. ``fc_dig``: 28 killed and 2 proved
       equivalent of 30. None waived.
   * - Murphi models
     - ``make model``
     - histogram cache 5.69 M and 3.81 M states, no error, 64 s and 162 s (release 1.0 tree, models
       unchanged); digitizer ordering 1,958,542 states, no error, 175 s
   * - full-size synthesis and timing before placement
     - ``make synth``
     - 551,354 cells, 310,896 um2, worst setup slack +446 ps and hold slack +47.8 ps at the slow
       corner
   * - gate-level simulation of ``fc_cdu`` at 4 links, histogrammer at 8 lines, both build options
       on
     - ``make gls BLOCK=cdu``
     - ``smoke`` passes with the laid-out units as netlists in the RTL top and on the whole netlist
       flattened to Liberty functions (Verilator), and the whole netlist leaves reset from X with
       every control output known (Icarus)
   * - line, branch and cover-point coverage of ``fc_dig``
     - ``make coverage BLOCK=dig``
     - 93.0 % of lines (545 of 586), 99.7 % of branches (289 of 290), 60 of 61 cover points hit,
       1 waived
   * - synthesis of ``fc_dig`` at 64 channels
     - ``make synth BLOCK=dig``
     - 708,127 cells, worst setup slack +124.7 ps and hold +67.2 ps at the slow corner
   * - gate-level simulation of ``fc_dig`` at 8 channels
     - ``make gls BLOCK=dig``
     - ``smoke`` passes on the whole netlist flattened to Liberty functions (Verilator), and the
       netlist leaves reset from X with every control output known (Icarus)
   * - layout at the WC and BC corners
     - ``make pnr``
     - ``fc_cdu``: 14 runs clean, covering 19 of its 34 modules. ``fc_dig``: the channel, the link
       and the register block (README, section Measured results)

The following were not run or did not pass.

.. list-table::
   :header-rows: 1

   * - check
     - reason
   * - layout of ``fc_cdu`` whole, ``fc_coinc``, ``fc_lor``, ``fc_lor_span``, ``fc_hist``,
       ``fc_calib`` and ``fc_csr`` and the units inside them that have no run of their own
     - ``calib2`` ran out of memory in detailed routing, ``csr2`` and ``hist_addr`` did not finish,
       and ``coinc4``, ``lor8``, ``lor_span``, ``hist4`` and ``hist_mem4`` were not run, on a
       machine shared with the other work (README, section Known issues).
   * - layout of ``fc_dig`` whole and of its units other than the channel, the link and the
       register block
     - ``fc_dig`` has 176,291 cells at 8 channels, and the unit runs were not made for time.
   * - ``make ci`` pinned to two cores
     - Not run on this tree.

Mutant analysis
---------------

A mutant is a one-line fault placed in a copy of ``rtl/`` to show that a test notices it. The
product files are never changed. The mutants are kept in ``dv/mutants/table.tsv``, one row each,
with the following columns.

========== ====================================================================================
Column     Meaning
========== ====================================================================================
``id``     row number, never reused
``unit``   unit whose file holds the line
``file``   RTL file, relative to the repository root
``line``   line number in that file
``class``  ``control`` or ``data``
``old``    line as drawn, without its indent
``new``    line with the fault applied
``test``   ``unit:<name>`` runs ``dv/unit/<name>/run.sh``, ``top:<test>`` runs ``fc_tb +test=<test>
           +seed=1`` (``top:<test>:<seed>`` picks another seed)
``status`` ``killed``, ``proved-equivalent``, ``waived`` or ``survived``, with the reason where needed
========== ====================================================================================

Drawing
~~~~~~~

``scripts/mutants.py draw`` collects every line of the unit files that one of a fixed list of
operators can change. Reset branches, declarations, preprocessor lines and lines that hold an
assertion, a cover or a system task are left out. The candidates are shuffled by ``shuf`` with a
fixed random source and taken round robin over the units, alternating control and data lines, so
that half of the rows are control logic. The first operator of the list that applies to a line
gives its fault:

=============== ===========================================
Operator        Replacement
=============== ===========================================
``==``          ``!=``
``!=``          ``==``
``&&``          ``||``
``||``          ``&&``
``1'b1``        ``1'b0``
``1'b0``        ``1'b1``
``>=``          ``>``
``>``           ``>=``
``+ 1'b1``      ``- 1'b1``
binary ``+``    ``-``
binary ``-``    ``+``
``!`` prefix    removed
``~`` prefix    removed
``'0``          ``'1``
=============== ===========================================

The table was committed before any run. It only grows. A row leaves it only when its mutant does
not build or its line no longer holds the old text, and a later draw adds rows after the last one.

Running
~~~~~~~

``scripts/mutants.py run --block <block> --units "<units>"`` takes the rows of those units from the
block's table (``--ids`` adds rows by number). For every row it copies ``rtl/``, ``dv/``,
``scripts/`` and ``sw/`` into the build folder, applies the fault, builds the row's test and runs
it. A failing test kills the mutant, and this includes an assertion and the testbench watchdog. A
build error and a time-out (``--timeout``, 1,800 CPU seconds by default) are never kills, and
neither is a row whose unit testbench does not exist. A unit testbench script fails alike on a build
error and on a failing test, so a row that runs one is first elaborated in the block's top with
Verilator. A top-level build stops on any error that elaboration would find.

Before the top-level rows run, the unmodified testbench is built in a copy laid out like a mutant's,
and each top-level test named in the rows must pass on it. A top-level row is built and run at the
smallest size at which the block's test lists run its test and seed, with one unmodified build per
size. Every top-level row of ``dig`` runs at ``Channels`` 8, because each of its tests runs in a
``ch8`` entry of the lists. The lists of ``fc_cdu`` run every test at 32 links, so its rows run at
the full size. A top-level run takes a few seconds (``scan_random`` about 2.5 s), so a mutant's cost
is almost all in its build.

Mutant builds take the compile levels of every testbench build, and Verilator splits its output into
files of about 4,000 statements (``--output-split 4000 --output-split-cfuncs 1000``) with output
grouping off and leaves out case tables (``-fno-table``). The unit testbench scripts take the same
options through ``EXTRA_VERILATOR_ARGS``. Every build goes through ccache, which ``.ci/run``
installs, with its store in the build folder. The testbench build gives Verilator paths relative to
the repository and turns output grouping off, so a mutant generates the same C++ as the unmodified
design wherever its line does not reach, and only those files are compiled again. A case table is
named after its contents and declared in the header that every generated file includes, which is why
tables are left out. A fault that changes another declaration in that header still recompiles every
file.

Every task of a run takes one processor, and ``--jobs`` (``JOBS`` under ``make mutants``) of them
run at once: the equivalence proofs, the unmodified builds, and the rows. Each row's line gives its
outcome and CPU seconds. The run ends with the numbers of killed, proved equivalent, waived and not
killed rows, its wall time, and the CPU seconds of the rows, the unmodified builds and the proofs.
``--record`` writes ``killed`` into the status column.

``--survey`` runs, after the row's own test, every default-configuration entry of the block's
regression list against each top-level mutant at the full size and lists the tests that kill it.
It is used to choose a row's test and is not part of CI.

``make mutants-draw BLOCK=<block> UNITS="<units>" COUNT=<n>`` draws n rows from the lines of those
units and appends them to the block's table, for a unit whose share joins CI. A unit of ``dig`` maps
to the files ``rtl/fc_dig_<unit>*.sv``. Rows of the channel and the interpolation run against their
unit testbenches, rows of the sort, the cascade and the link against the ordering testbench
(``dv/dig/unit/order``), and rows of the collect tree, the time base and the registers against
top-level tests at ``Channels`` 8. A row whose test misses its fault points at a top-level test that
checks what the fault breaks, such as the cascade's drop counters or the heartbeat format.

Survivors
~~~~~~~~~

A surviving mutant gets a new or stronger test that kills it, or is proved equivalent with ``eqy``.
``scripts/mutants.py prove --ids <id>`` runs the proof set up in ``dv/mutants/m<id>.eqy``, with the
product in ``gold/`` and the mutant in ``gate/``, and every ``run`` proves its equivalent rows
again. At most two rows may be waived without a proof, each with its reason in the status column.

Results
~~~~~~~

The table of ``cdu`` holds 32 rows. Rows 5, 6, 11, 26 and 27 left it when their lines were changed
or no longer held their text exactly once, and rows 31 to 37 were drawn in their place. Rows 13 and
21 had been taken out with them although their text still stands in ``rtl/fc_ingress.sv``, and they
are back at the lines that now hold it. Rows 10, 17 and 22 are proved equivalent. No row is waived.
Every other row is killed by the test named in its row. ``make mutants`` runs the rows of the units
named in ``MUTANT_UNITS_cdu`` and ``MUTANT_UNITS_dig``, which hold every unit of each block.

The table of ``dig`` holds 30 rows. Rows 1, 8 and 30 left it when their lines changed, and row 21
because its mutant did not elaborate. Rows 31 to 34 were drawn in their place. Rows 13, 20 and 27 tie
off slots of the collect tree's level arrays that no node reads, and are proved equivalent with
``eqy`` after unused wires are purged. No row is waived.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof in ``formal/``, most of them with ``abc pdr`` and the
histogram line proofs with k-induction (``smtbmc`` and yices, depth 12). Every proof is complete
except ``merge_join_links4``, which is bounded at a depth of 24 cycles. An undecided or timed-out
proof fails the target. Each run has a wall-clock limit of 1,200 s, because the longest proofs
take about 330 s alone and ran past 600 s beside the test and mutant lanes of ``make ci``. The
cover run of the histogram lines uses bitwuzla, which reached its deepest cover (13 steps) within
356 s on a loaded machine, where yices had not reached it after 600 s. The properties are written
as immediate assertions in the small wrappers ``formal/*_check.sv``, and each has a concurrent
counterpart in its unit that runs in every simulation.

.. list-table::
   :header-rows: 1

   * - unit
     - sizes
     - properties
   * - ``fc_fifo``, ``fc_skid``
     - depth 3 and 4
     - no overflow or underflow, output held until taken, a tagged item leaves once, in order and
       unchanged, with reset and flush at any time
   * - ``fc_merge``
     - 2 and 4 links
     - output in time order and never before the output watermark, watermark never falls, a tagged
       single is held once and leaves once unchanged, an output within 8 cycles while every leaf
       has a head or a valid watermark
   * - ``fc_merge`` with links that join and leave
     - 2 links, and 4 links to a depth of 24 cycles
     - output in time order and never before the output watermark, watermark and M never fall,
       while links join, run and are disabled at any time and a joining link offers M for at least
       6 cycles (10 with 4 links) before it runs
   * - ``fc_merge``, M alone
     - 2 and 4 links
     - M never falls, with arrivals, blocked links and stall steps free
   * - ``fc_ingress``
     - one link, 128-entry FIFO
     - the floor never falls while the link stays joined, with M rising and the beats free
   * - ``fc_hist_pending``
     - depth 2 and 3
     - an address is found exactly while a write of it is outstanding, entries leave in order with
       their fields intact
   * - ``fc_hist_lines`` with ``fc_hist_mem`` and ``fc_hist_pending``
     - 4 lines, 2 fills in flight, a pending-write list of 2 and 4
     - no two valid lines hold one address, every filling line is valid, no pending write holds the
       address of a fill that has been sent and not yet decided, a read address is sent only for a
       valid filling line, and the hit vector is the exact tag compare
   * - ``fc_reorder``
     - 2 and 3 entries
     - singles leave in (time, crystal) order, a tagged single is held once and leaves once or is
       dropped

Times in the ordering proofs share one upper part above 2^47 and have 2 to 4 free low bits. The
proofs of M and of the floor keep every time within 2^46 of one free time, so the modulo compare is
never ambiguous. The ingress takes 32 cycles to join, more than the 6 and 10 cycles the join proof
needs. Each property also runs as a concurrent assertion in the testbenches (``merge_out_order``,
``merge_latest_monotone``, ``ingress_floor_joined_monotone`` and the join offers of the ingress).

Digitizer proofs
~~~~~~~~~~~~~~~~

The runs named ``dig_*`` prove the ordering path of ``fc_dig`` unit by unit. Every proof is
complete and runs with ``abc pdr``, and every cover run with ``smtbmc`` and yices. The FIFOs of the cascade input and the link are ``fc_fifo``, whose proof is
above. Every environment gives the contract of the stage before it: a record or single is held
until it is taken, and it is never below a watermark, floor or heartbeat time already given. The
sort, cascade and link take their buffer depths as parameters (``Depth``, ``FifoDepth``), which
default to the sizes of the specification, so the proofs run small. Times share one upper part
above 2^47 and have 2 or 3 free low bits. In the link proof the free bits count in steps of 2^13
LSB, so steps of 2^14 LSB and more, and with them bridging heartbeats, can occur. Channel times
are whole cycles.

.. list-table::
   :header-rows: 1

   * - run
     - unit and size
     - properties
     - concurrent assertions
   * - ``dig_sort_depth2``, ``dig_sort_depth3``
     - ``fc_dig_sort``, 2 and 3 entries
     - a released head is strictly below every watermark given so far, and so below every single
       still upstream (DG1), singles leave in key order, the output watermark is at or below the
       head and every watermark given, a tagged single is held once and leaves once unchanged or
       is dropped as the latest of a full buffer
     - ``sort_release_below_upstream``, ``sort_in_above_floor``, ``sort_out_order``,
       ``sort_wmark_below_floor``, ``sort_wmark_bounds_head``
   * - ``dig_link_depth2``
     - ``fc_dig_link``, 2-entry output buffer
     - every beat is at or above the beat before it and less than 2^14 LSB above it, no beat is
       below a heartbeat presented since ``ENABLE`` last rose, the first new beat after reset or a
       rise of ``ENABLE`` is a heartbeat, singles of equal time leave in index order, a beat is held
       until taken, a tagged single leaves once unchanged
     - ``link_in_order``, ``link_legal_step``, ``link_above_heartbeat``, ``link_heartbeat_first``,
       ``link_beat_held``, ``link_beat_stable``
   * - ``dig_cascade_fifo2``
     - ``fc_dig_cascade``, 2-entry FIFO
     - merge output in time order, and in crystal index order on equal times, since ``ENABLE``
       last rose, never below the heartbeat that the link presents and never below the merge
       floor, with upstream beats of every kind in any order and ``ENABLE``, ``CASCADE_ENABLE``
       and the hold free
     - ``merge_order``, ``merge_above_heartbeat``, ``merge_floor_bound``,
       ``casc_push_not_below_release``
   * - ``dig_collect_channels2``, ``dig_collect_channels5``
     - ``fc_dig_collect``, 2 channels (one level) and 5 channels (two levels)
     - a tagged record is held in at most one node and leaves once, unchanged and with the number
       of the channel that offered it, the output watermark is at or below the record in the root
       and every watermark the channels have given
     - ``collect_conserved``, ``collect_out_bound``, ``node_wmark_bound``
   * - ``dig_collect_channels2_ready``
     - 2 channels, output always ready
     - a record leaves the tree at most 2 cycles after the cycle in which its channel first offers
       it
     - none
   * - ``dig_interp_div_cfd4``
     - ``fc_dig_interp_div``, 4-bit CFD samples, 3 fraction bits (4 stages)
     - the fraction is 2^3 times -c[m-1] / (c[m] - c[m-1]), rounded down, a tagged record leaves once with its
       time and payload, the output watermark is at or below every record in the stages and every
       watermark given
     - ``remainder_below_divisor``, ``wmark_bounds_stage``, ``wmark_bounds_output``
   * - ``dig_interp_div_cfd4_ready``
     - the same, output always ready
     - a record leaves 4 cycles after it is taken
     - none
   * - ``dig_queue``
     - record queue of ``fc_dig_channel``
     - at most 2 records, no push to a full queue, the head held until taken, a tagged record
       leaves once and in order, the watermark at or below both queued records
     - ``queue_count_range``, ``queue_no_overflow``, ``queue_head_bound``, ``queue_tail_bound``,
       ``record_held``, ``record_stable``

Every unit has a cover run (``dig_*_cover``, depth 8 to 16) that reaches its tagged record
leaving, a drop or overflow, and the other cases its properties are about. The task
``channels5_ready`` of ``formal/dig_collect.sby`` is left out of ``make formal`` for CPU time. Run
alone, it proves that at 5 channels a record leaves the tree at most 10 cycles after the cycle in
which its channel first offers it, and that a record can take exactly 10.

The sort's concurrent assertions track the highest watermark since the last hold and leave out a
head released before the hold ended, because a time load or a new ``TIME_OFFSET`` can bring
singles below both. The proofs have no such step. In the cascade proof ``CASCADE_SKEW`` and
``TIME_OFFSET`` are zero, so A is module time, which never falls. The heartbeat time never falls
while ``ENABLE`` stays set, and a new one is at most the merge floor of the cycle before, the last
single taken or the heartbeat before it, as the link forms it. ``ENABLE`` rises only while the
merge register and the FIFO are empty, as in the software sequence that waits for the link to go
quiet. Without that assumption a single of the run before, still in the merge register, is not
covered by L and can leave above an upstream single of the new run. The record queue proof cuts
the pulse logic off at ``keep``, ``found_q``, ``found_time_q`` and ``finish_flag``, so that any
record can be pushed in any cycle. Whether a channel's watermark bounds its later records depends
on that pulse logic and is not proved. The interpolation unit's fine-time table stage and crystal
map, the sort with the collect tree and divider together, and the collect tree at three levels are
not proved.

The cascade proof found two cases that the specification allowed and the RTL got wrong. In the
first, the cascade input was disabled and enabled again while its FIFO held a single at time 6,
the upstream digitizer went on with a heartbeat at 4 and a single at 4, and that single reached the
check stage in the cycle after the 6 had left the merge. L still held the release before, so the
4 was written to the FIFO and sent after the 6. In the second, a local single at time t with index
1 was released while the cascade input was disabled, the input was enabled, and an upstream single
at t with index 0 passed L, which compared times only, and left after it. An upstream digitizer
that sends two singles of equal time out of index order across such a gap did the same through the
FIFO. L now also covers the last single written to the FIFO, and on equal times a single is late
if its index is below that of the last single released or written (see :doc:`dig_interface`,
section Cascade input).

The table gives a run of the ``dig_*`` entries of ``formal/run.sh``, the script of ``make formal``,
alone and one at a time (``FORMAL_JOBS=1``), with the CPU time that SymbiYosys reports for each.
All 16 pass, and the whole run took 271 CPU seconds.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - CPU seconds
   * - ``dig_sort_depth2``
     - complete proof
     - 3
   * - ``dig_sort_depth3``
     - complete proof
     - 8
   * - ``dig_link_depth2``
     - complete proof
     - 43
   * - ``dig_cascade_fifo2``
     - complete proof
     - 148
   * - ``dig_collect_channels2``
     - complete proof
     - 2
   * - ``dig_collect_channels2_ready``
     - complete proof
     - 2
   * - ``dig_collect_channels5``
     - complete proof
     - 11
   * - ``dig_interp_div_cfd4``
     - complete proof
     - 18
   * - ``dig_interp_div_cfd4_ready``
     - complete proof
     - 10
   * - ``dig_queue``
     - complete proof
     - 6
   * - the six ``dig_*_cover`` runs
     - every cover reached
     - 6

Coverage
--------

``make coverage`` builds the top-level testbench of each block with Verilator line, branch and user
coverage in the block's measured configuration (``default`` for ``fc_cdu``, ``ch8`` for the
digitizer), runs the entries of the block's regression lists in that configuration and its unit
testbenches, and reports line and branch coverage of the files in the block's file list, counted per
source line with all instances merged. It fails below 90 percent, when a run leaves no coverage
data, or when a line of the merged data cannot be parsed. Exclusions are listed with their reasons
in ``scripts/coverage_exclusions.txt``, which holds none. In ``make ci`` the test stage builds the
measured configuration of each block with coverage and its runs write the data, which the coverage
stage then reports for both blocks (``COVERAGE_STAGE=--report-only``).

The report also lists every SVA cover point written in the block's files (``FC_COVER`` or a
labelled ``cover property``) as ``module.name``, with the number of its instances that were hit
and its count summed over all instances. The unit testbenches add their hits and instances to those
of the top-level runs, so a point that only the link bench reaches (a lag of 2^36 LSB, or a real
module jump of 2^40 LSB) is counted there. A point that no run hits, or that the measured build
does not contain, fails the target unless ``scripts/cover_waivers.txt`` names it with its reason. A
waiver that names no cover point of the block, or a point that is hit, fails it too.

Digitizer coverage
~~~~~~~~~~~~~~~~~~

The digitizer's figure is taken over the ``ch8`` entries of ``dv/tests/cases/dig`` and its three
unit testbenches. Its ``default`` (64 channels) and ``ch16`` entries run on plain builds and are not
counted. A Verilator build of 64 channels holds exactly the line, branch and cover points of an
8-channel build, by file and line, because the channel count only changes the number of instances,
so the 64-channel runs could add hits but no point. A failing ``ch8`` run still ends normally and
leaves its data, so it is counted. The passing runs alone give the same line and branch figures and
miss one more cover point, ``fc_dig_cascade.casc_restart_waiting``, which only the failing
``cascade_reenable_fifo`` runs reach. The unit testbenches add cover points only: the channel
bench, the 8-channel build of the interpolation bench and the order bench (sort, cascade and link)
write them, and the 64-channel interpolation bench and the divider bench do not.

.. list-table::
   :header-rows: 1

   * - measure
     - result
     - target
   * - lines of ``rtl/fc_dig.f``
     - 93.0 % (545 of 586)
     - 90 %
   * - branches
     - 99.7 % (289 of 290)
     - 90 %
   * - cover points
     - 60 of 61 hit, 1 waived
     - every point hit or waived

The figures were measured with ``make coverage BLOCK=dig``. The lines and the branch that no run
hits are listed below. None of them is excluded, so the figure counts them as missed.

.. list-table::
   :header-rows: 1

   * - file
     - missed
     - reason
   * - ``fc_dig_csr.sv``
     - 28 lines of the functions ``global_reg`` and ``read_only``
     - Verilator 5.052 counts no hit on a statement that returns from a function, although every
       register access passes through both. The same case written with an assignment in place of
       the return is counted.
   * - ``fc_dig_cascade.sv``
     - 2 lines and 1 branch of ``wmark_later``
     - the same return statements
   * - ``fc_dig_collect.sv``
     - 6 lines of ``width_at``
     - a constant function, evaluated only during elaboration
   * - ``fc_fifo.sv``
     - 5 lines of the flush branch
     - ``flush_i`` is tied low at every instance

The test plan's cover points are the following.

.. list-table::
   :header-rows: 1

   * - case
     - cover points
   * - each channel state
     - ``fc_dig_channel.cov_state_idle``, ``cov_state_gate``, ``cov_state_tail``
   * - each pile-up table row
     - ``fc_dig_channel.cov_pileup_in_gate``, ``cov_trigger_in_gate``, ``cov_pileup_after_gate``,
       ``cov_trigger_after_gate``, ``cov_tail_edge``, ``cov_pileup_after_inspect``,
       ``cov_start_on_tail``, ``cov_shape_flag``
   * - trigger without a crossing, queue full, pile-up loss, reject mode
     - ``fc_dig_channel.cov_no_crossing``, ``cov_flagged_no_crossing``, ``cov_queue_full``,
       ``cov_pileup_loss``, ``cov_reject``
   * - sort full
     - ``fc_dig_sort.sort_full``, ``sort_full_stall``, ``sort_overflow``
   * - collect stall
     - ``fc_dig_collect.cov_collect_stall``, ``fc_dig_collect_node.cov_node_stall``
   * - cascade beat reserved, before the first heartbeat, backward, late
     - ``fc_dig_cascade.casc_reserved_drop``, ``casc_no_reference_drop``,
       ``casc_backward_heartbeat_drop``, ``casc_backward_single_drop``, ``casc_late_drop``
   * - cascade timeout
     - ``fc_dig_cascade.casc_timeout``
   * - link back-pressure
     - ``fc_dig_link.link_full_at_stall``, ``link_heartbeat_merged``
   * - heartbeat at a stall
     - ``fc_dig_link.link_heartbeat_at_stall``
   * - load met by ``sync_i`` while enabled
     - ``fc_dig_time.cov_load_refused``
   * - latency setting or ``TIME_OFFSET`` written while enabled
     - ``fc_dig_csr.cov_refused_enabled``

One point is waived. ``fc_dig_sort.sort_wait_behind_release`` needs a single below a head that the
sort has already released. Only a time load or a lowered ``TIME_OFFSET`` made while singles of the
previous run are still in the sort can bring one, and the software sequence of *Digitizer
interface* (section Time) rules that out, because the link would then go backward.

In ``make ci`` the digitizer's coverage adds about 70 CPU seconds to the test lane over plain builds
of the same runs: 22 for the instrumented ``ch8`` build, 27 for the ``ch8`` runs (79 of them when
measured), 19 for the cover points of the unit testbenches and 2 for the report. Each part was
measured alone, with the compiler cache off.

Gate-level simulation
---------------------

``make gls`` synthesizes each block with the OpenROAD flow at a reduced size and simulates its
netlist. ``fc_cdu`` is built with 4 links, ``HistCacheLines`` 8, ``HistMaxFills`` 4,
``HistPendingDepth`` 8, ``HistInputDepth`` 8 and both build options on, and the digitizer with
``Channels`` 8. The test is ``smoke`` with seed 1 in both blocks. ``GLS_LINKS``, ``GLS_PARAMS``,
``GLS_TEST``, ``GLS_CHANNELS`` and ``GLS_DIG_TEST`` change these settings. The steps below run in
the order of the table, and the first failing step ends the run.

.. list-table::
   :header-rows: 1

   * - step
     - blocks
     - simulator and models
     - pass condition
   * - laid-out units as netlists in the RTL top
     - ``fc_cdu``
     - Verilator, with the ASAP7 Verilog models of the combinational cells, the project's flip-flop
       models in ``dv/gls`` and the RAM macro models in ``syn/macros``
     - the test passes
   * - reset of the whole netlist from unknown state
     - both
     - Icarus, with the ASAP7 Verilog models of every cell, flip-flops included, and the RAM macro
       models
     - every control output known in each of the 32 cycles after the release of reset
   * - whole netlist, flattened
     - both
     - Verilator, with every combinational cell replaced by the function of its TT Liberty file,
       every flip-flop by the project's models and the RAM macros by their models
     - the test passes

In the first step every ``fc_ingress`` instance (one netlist per link, because ``LinkIndex`` is a
constant inside it), ``fc_coinc_prompt`` and ``fc_coinc_delayed`` are replaced by their netlists,
synthesized at the parameters that the top gives them. The rest of the block is RTL. The modules of
each unit netlist take the unit's run name as a prefix, so that the netlists of the links do not
clash.

The other two steps take the netlist of the whole block. The reset check holds ``rst_ni`` low for 8
cycles from unknown state, with every data input unknown. The control outputs are the link
handshakes, ``apb_pready_o``, ``apb_pslverr_o``, ``irq_o`` and, in ``fc_cdu``, the valid and ready
outputs of the AXI4 manager. In the digitizer ``link_tvalid_o``, ``casc_tready_o`` and
``apb_pready_o`` must also be low in every cycle of the reset.

For the last step Yosys flattens the netlist into one module. Verilator builds the block's
top-level testbench around it with the generated C++ compiled at ``-O0`` and runs the test. The
testbench's probes of internal signals are left out, because the netlist does not keep those
signals. The cells are replaced by their functions because Verilator did not finish the 4-link
netlist of ``fc_cdu`` as cell instances within 40 minutes on two cores.

The flattened run checks the synthesized logic cycle by cycle, as the Liberty functions, the
flip-flop models and the macro models give it. It does not run the ASAP7 Verilog cell models, which
only the first step (combinational cells) and the reset check (every cell) use, and it has no
unknown values. No step models delays. Timing is checked only by the static timing analysis of
``make synth`` and ``make pnr``.
