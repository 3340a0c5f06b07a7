Digitizer ordering
==================

The digitizer sends its own singles and those of the upstream digitizer on one link in time order,
with heartbeats that promise a lower bound on every later beat. Order is kept by watermarks. Every
stage from the channel record queues to the sort buffer registers the minimum of its inputs'
watermarks and the time of any record it holds, so the watermark that reaches the sort is a lower
bound on every single not yet in its buffer. The sort releases its head when it is before that
watermark, the merge compares the local head with the upstream head or term, and the link takes its
heartbeat time from the output buffer and the merge floor. The local head is the sort's released
head. With none, the local side offers the sort's watermark, so an unreleased head never lets an
upstream single pass that a later local single would have to precede. The rules seen at the ports
are given in :doc:`dig_interface` and the arithmetic in :doc:`dig_processing`.

Units
-----

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``fc_dig_collect``
     - tree of four-way round-robin nodes, two levels at 8 and 16 channels, three at 32 and 64
   * - ``fc_dig_collect_node``
     - one node: grant, output register, watermark
   * - ``fc_dig_sort``
     - 32-entry buffer in order of time and local crystal index, release, overflow drop
   * - ``fc_dig_cascade``
     - cascade input (check stage, time extension, drops, 16-entry FIFO, upstream term and late
       floor) and the two-way merge with its floor
   * - ``fc_dig_link``
     - 8-entry output buffer, heartbeat schedule and time, bridging heartbeats, beat packing

A collect node takes one record per cycle into its output register. Its watermark needs two cycles,
each with one 48-bit compare level: the first registers the minimum of each pair of children, the
second the minimum of the pairs and, if the node's record stays another cycle, that record's time.
A record taken from a child is already covered by that child's earlier watermark. A record
therefore crosses the tree in one cycle per level, and its watermark in two. A missing child of a
partly used node repeats the first child's watermark. The channels are identical and their records
carry no channel number. Each node writes the number of the child it took into two bits of the
record's channel number, the lowest two at the first level, so the number is complete at the root.

The sort inserts a single by one compare per entry against the new single, which gives a
thermometer of the entries the single goes before, and shifts those entries by one. A release and
an insertion in the same cycle shift the other way. The release flag is registered from the head
of the next cycle and the watermark of this one, which a later watermark can only raise. A released
head stays released until it is taken. It is never displaced in normal operation, because every new
single is at or above the watermark. After a time step a single below a released head can reach the
input, and it waits there until that head has been taken.

The cascade input registers an accepted beat and applies the arrival rules in the next cycle, so the
beat being checked counts against the FIFO room that ``casc_tready_o`` reports. The upstream term U
and the late floor L are registered from the same copy of A (module time plus ``TIME_OFFSET`` less
``CASCADE_SKEW``, which is in single time like U), so a single that passes the late check is at or
above every local single that the merge released against U. The merge floor is registered and covers
the single in the merge output register. It is unknown in the cycle in which the input becomes
active.

The link loads its output register from the output buffer or with a heartbeat. The time of the last
beat loaded is the time of the last beat sent whenever a new beat is loaded, because the register is
then empty or being taken. When ``ENABLE`` rises the link drops that reference, so the first
heartbeat takes the merge floor as it is and no single leaves before it. Bridging heartbeats do not
depend on ``ENABLE``. After it falls no heartbeat is due, but a single that is 2^14 LSB or more
above the last beat sent is still preceded by bridging heartbeats while the output drains.

Latency
-------

.. list-table::
   :header-rows: 1

   * - path
     - cycles at 8 and 16 channels
     - cycles at 32 and 64 channels
   * - record, channel queue to interpolation
     - 2
     - 3
   * - watermark, channel to interpolation
     - 4
     - 6
   * - sort, watermark to released head
     - 1
     - 1
   * - merge, released head to merge output
     - 1
     - 1
   * - link, merge output to beat presented on an empty buffer
     - 2
     - 2

With the interpolation unit's 11 cycles, the local watermark reaches the merge floor about 20 cycles
after the channels at 64 channels. Until then the floor is unknown after reset, and after a time
load or a change of ``TIME_OFFSET`` it still carries the old times.

Time step hold
--------------

``fc_dig`` asserts ``floor_hold`` for the 32 cycles after the reset release, after a ``sync_i`` that
applies a load and after a write that changes ``TIME_OFFSET``, and holds the link's floor unknown in
those cycles. The same level goes to the sort (``hold_i``) and the cascade input (``floor_hold_i``).
The sort releases no new head while it is asserted, and the merge takes no upstream single, because
both decisions rest on a watermark that may still be of the old time base. A head released before
the hold is taken as usual, since it belongs to the old base. Without the sort's part, a backward
load with a short ``INSPECT`` and ``ENABLE`` set at once would let two new records meet a stale
watermark above both, and they would be released in arrival order rather than time order.

Sort overflow
-------------

A full sort buffer whose head is not released and a single waiting at its input cannot wait. The
single that holds the watermark down is then at the input or behind it in the stalled tree, so the
watermark can never rise. In that cycle the sort inserts the waiting single and drops the latest of
the 33 singles, which may be the new one, and pulses ``drop_o``. A buffer that is full only because
the merge or the link holds back a released head stalls the tree and drops nothing.

Model check
-----------

``model/dig_order.m`` is a Murphi model of the protocol, run by ``make model`` with rumur. It steps
the whole path one clock cycle per rule, at the smallest size at which records collide: two channels
with 2-entry queues, one collect node, one interpolation stage, a sort buffer of 2, a cascade FIFO
of 1, the merge, an output buffer of 1 and the heartbeat. Each stage registers the minimum of its
inputs' watermarks and the time of the record it holds, in one cycle. Times are small integers, one
per cycle. Every cycle the environment chooses for each channel whether a pulse starts (its record
completes 1 or 4 cycles later, with a table correction of 0 or -1), whether the upstream digitizer
offers a heartbeat (at module time or CASCADE_SKEW behind) or a single (at module time, or further
behind than CASCADE_SKEW), whether a heartbeat falls due, and whether the link is ready. Between
cycles the cascade input can be disabled and enabled again, twice. Input stops after three cycles,
and time then jumps far enough ahead to drain everything. One more heartbeat may fall due after that
while a single waits in the output buffer, because local singles reach the link only after the input
has stopped. Idle entries and fields are undefined, and a drained system rests in a state that
toggles a flag, so any other state without progress is a deadlock.

The model checks that every beat on the link is at or above every earlier beat, which includes the
heartbeat promise, that every record is sent exactly once or dropped and counted, that the sort
buffer and the output buffer are in order, that every stage's watermark is at or below every record
at or ahead of it, that no message arrives at a full buffer, and that nothing deadlocks.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time, two threads
     - result
   * - ``dig_order.m``
     - 1,958,542
     - 5,279,279
     - 175 s
     - no error

The model leaves out the 37-bit time extension and the cascade's backward and reserved drops (its
upstream times are whole), the bridging heartbeats and the 2^14 limit, the digitizer's own enable
and time load, reset, the exact heartbeat schedule (a heartbeat falls due when the environment
chooses), more than one collect level, and the divider stages, which only add delay. Its
correction of -1 stands for the table's largest negative entry and its CASCADE_SKEW is 4 cycles.

Findings
~~~~~~~~

The first run deadlocked on the plan's rule that a full sort buffer simply stalls the collect tree.
Channel 0 sends two records (raw times 6 and 7, correction -1) quickly while the pulse of channel 1
at raw time 5 completes last. The buffer holds 5 and 6, the record of channel 1 (time 4) waits at
its input, and the watermark stays at 5 less the correction. The overflow rule above removes it. A
channel queue loss does not help, because the waiting record has already left its channel.

The model was first run with the release at or below the watermark and with local singles ahead on
equal keys. It now follows the specification, with strict releases and upstream singles first on
equal keys, and finds no error either way.

Each remaining guard was removed from a copy of the model to see the counterexample that follows.

.. list-table::
   :header-rows: 1

   * - guard removed
     - counterexample
     - test
   * - sort overflow drop
     - deadlock, 6 steps
     - model-1 case, ``dv/dig/unit/order``
   * - table correction subtracted from the release watermark
     - a single released before a later-arriving one with a negative correction, 10 steps (with
       releases at the watermark; see below)
     - ``random_mix`` with a random fine-time table
   * - A in the upstream term
     - deadlock with a silent upstream, 6 steps
     - ``cascade_never``, ``cascade_stop``
   * - late check, or a late check against the last beat sent instead of L
     - an upstream single sent below a local single that the merge released in the same cycle,
       4 steps
     - model-2 case
   * - late check against the last single released instead of L
     - the same, 4 steps
     - model-2 case
   * - oldest buffered single in the heartbeat time (DG2)
     - a heartbeat that falls due as the one before it is sent takes a time above the single still
       in the output buffer, 9 steps
     - ``heartbeat_buffered``

At this size a record waits in a collect node or in the interpolation stage only behind a full sort
buffer, and at three records that buffer releases and takes the waiting record in the same cycle, so
the held record's time in either stage's watermark (DG1) is never needed. A local-only variant of
the same file (``MaxLocal`` 5, ``MaxCascade`` 0, ``MaxToggles`` 0, four input cycles) reaches those
stalls. It passes with 901,500 states in 105 s on one thread. Without the held record's time in the
interpolation stage the watermark invariant fails in 8 steps already at four local records, and
without it in the node it fails in 8 steps at five.

Two guards were not shown necessary, and the RTL keeps both. Three input cycles are too few to
toggle the cascade between heartbeats and upstream singles, so the heartbeat term of L is never
needed. The merge heads in the heartbeat time are not needed because the sort's watermark already
covers its head and no upstream single waits in the FIFO while the term passes it. The RTL checks
these with assertions (``casc_push_above_late``, ``link_buffer_above_heartbeat``), and the ordering
unit bench checks the link contract.

The table margin shows only in the earlier version. With strict releases the model's correction of
one time unit is no larger than the step that strictness leaves, so removing the margin no longer
leads to an error.

Decisions
~~~~~~~~~

The model's writer had to decide the following, and the RTL does the same.

* The late floor L is compared in the check stage against the value registered with U, so a merge
  release in the same cycle is covered by A or P rather than by the last released single.
* The cascade FIFO keeps its singles when the input stops being active, and the upstream side stays
  present until it is empty.
* A heartbeat that falls due while another waits is merged with it, and any heartbeat presented,
  scheduled or bridging, clears the wait.
* With the cascade input inactive and its FIFO empty the upstream side is absent, so local singles
  are not held back by CASCADE_SKEW in the first digitizer of a chain.

Unit bench
----------

``dv/dig/unit/order/run.sh BUILD_DIR`` builds the sort, the cascade input with the merge and the
link as one block and runs four seeds. The bench drives local singles that reach the sort up to 24
cycles after a lag of up to 40 cycles, with a watermark that is the lowest time of any single not
yet in the sort, an upstream digitizer 24 cycles behind with heartbeats every 10 cycles, and a link
ready in 90 percent of cycles with stalls of up to 140 cycles. It holds the watermark below 35
singles to make the buffer overflow, starts the upstream side late, and stalls the link for 300
cycles while heartbeats fall due. It checks the link contract beat by beat, that every single sent
in leaves once unless it is counted as dropped, and the heartbeat count. The bench restarts its
contract check at every rise of ``ENABLE`` and plays the top's ``floor_hold`` gate on the link's
floor itself.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - check
   * - unreleased local head
     - watermark W 20 cycles behind, a local head at W + 100 LSB, then an upstream single at
       W + 50 LSB and a local single at W + 20 LSB
     - nothing leaves while the head is unreleased, then the three leave in time order
   * - drain after disable
     - link stalled for 200 cycles, a single 100 cycles of time above the held heartbeat, ``ENABLE``
       cleared 150 cycles into the stall
     - no scheduled heartbeat after the disable, at least one bridging heartbeat, no step of 2^14
       LSB or more
   * - time load
     - loads of -5,000,000 cycles and +2^40 LSB, ``ENABLE`` 0, 1, 15 and 31 cycles later, the
       watermark in the old base for 20 cycles, two singles reaching the sort in reverse order while
       it is stale
     - no beat in the 32 cycles of the hold, the first heartbeat at most 104 cycles below single
       time, singles in order
   * - lower ``TIME_OFFSET``
     - offset of -100 cycles, cascade on, an upstream single at once and local singles below it
       arriving after the stale watermark, then 3,000 cycles of traffic on both sides
     - no beat in the 32 cycles of the hold, singles in order, no late upstream drop

.. list-table::
   :header-rows: 1

   * - seed
     - local singles
     - upstream singles
     - heartbeats
     - sort drops
     - cycles with the sort full
     - late upstream drops
   * - 1
     - 3725
     - 1758
     - 2832
     - 3
     - 920
     - 77
   * - 2
     - 3731
     - 1907
     - 2860
     - 3
     - 549
     - 11
   * - 3
     - 3774
     - 1855
     - 2815
     - 3
     - 1367
     - 48
   * - 4
     - 3741
     - 1875
     - 2849
     - 3
     - 576
     - 39

The late drops are upstream singles that waited in the bench's upstream queue behind a full FIFO for
longer than CASCADE_SKEW. A cascade input without its late check and a link that leaves the oldest
buffered single out of the heartbeat time both fail the bench on its first seed. So do each of the
following faults, each applied alone to a copy: a sort that releases during the hold, a merge that
takes upstream singles during the hold (with its assertion removed), A formed without
``TIME_OFFSET``, a merge that compares an upstream single with the sort's buffer head instead of its
watermark, and bridging heartbeats that stop when ``ENABLE`` falls.
