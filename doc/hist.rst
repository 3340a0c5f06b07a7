Histogrammer
============

The histogrammer (``fc_hist``) adds one to a 16-bit counter in external memory
for every coincidence event bound for the histogram. A 32-line write-combining
cache sits between the event stream and memory. Each line is one 256-bit AXI
beat of sixteen counters, tagged by its line address and fully associative.
Increments that hit a resident line are applied in the line data array one per
cycle. A miss allocates a line at once and sends its fill, and increments that
arrive while the fill is away are kept in the line as pending counts, which are
added to the fill data when it returns. A line is written back when its oldest
unwritten increment has waited the programmed age, stays resident and clean,
and is replaced without delay when a new address needs it.

The unit is built from the following modules.

=================== ===========================================================
Module              Contents
=================== ===========================================================
``fc_hist``         input queue and the connections of the units below
``fc_hist_addr``    bin index and byte address, six pipeline stages and a
                    two-entry output
``fc_hist_lines``   tag compare, line table, victim and write-back choice,
                    decide stage, status outputs
``fc_hist_exec``    execute stage: line data array, bypass, saturating adds
``fc_hist_mem``     response buffers, write queue with AW and W, fill queue
                    with AR
``fc_hist_pending`` pending-write list of 32 entries with its address compare
=================== ===========================================================

The size of the cache is set by parameters of ``fc_hist``, which pass down to
the units. The defaults are the full size. A reduced build for layout may
lower ``Lines`` (a power of two) and ``MaxFills`` together. ``MaxFills`` must
be below ``Lines``, and ``PendingDepth`` must not be below ``Lines``.

================ ======= ======================================================
Parameter        Default Meaning
================ ======= ======================================================
``Lines``        32      cache lines, at most 32 because a fill id is its line
``MaxFills``     24      fills in flight
``PendingDepth`` 32      entries of the pending-write list
``InputDepth``   16      entries of the input queue
``QueueDepth``   4       entries of the write queue
================ ======= ======================================================

The line data array of ``fc_hist_exec`` keeps 32 rows when ``Lines`` is
smaller, because the smallest register file macro has 32 rows and a smaller
array would be built from flops. ``fc_hist_addr`` has no part that depends on
the cache size.

Ports
-----

================= ==== ================ =======================================
Port              Dir  Type             Meaning
================= ==== ================ =======================================
``in_valid_i``    in   logic            event or token offered
``in_i``          in   ``lor_event_t``  addressed event or epoch-close token
``in_ready_o``    out  logic            low only when the input queue is full,
                                        and in reset
``bank_i``        in   ``hist_bank_t``  strides and histogram bases of both
                                        banks
``cfg_i``         in   ``global_cfg_t`` ``hist_age_cycles``
``aw_*``          out  ``axi_addr_t``   write-back address, id ``HistWriteId``
``w_*``           out  ``axi_wdata_t``  write-back data, all 32 strobes, last
``b_*``           in   ``axi_bresp_t``  write response
``ar_*``          out  ``axi_addr_t``   fill address, id is the line number
``r_*``           in   ``axi_rdata_t``  fill data
``released_o``    out  pulse            the closed epoch is no longer needed
``frame_done_o``  out  pulse            the closed frame is complete in memory
``error_o``       out  ``axi_error_t``  SLVERR or DECERR seen on R or B
``count_incr_o``  out  ``count_step_t`` increments taken this cycle (0 or 1)
``count_sat_o``   out  ``count_step_t`` increments that found their counter at
                                        65,535 (0 to 7 a cycle)
``lost_amount_o`` out  32 bits          increments lost by an error this cycle
================= ==== ================ =======================================

Every burst has ``len`` 0 and size 32 bytes. W beats leave in AW order, because
address and data of a write-back are taken from one queue entry.

Bin address
-----------

Items with ``kind == ItemSingle`` and ``to_hist`` set are increments. Other
events are taken and dropped at the input. The bin index is
``plane * stride_plane + view * stride_view + radial * stride_radial + tof``,
with the strides of ``bank_i[epoch]`` and every product and sum taken modulo
2^40. The byte address is ``base + 2 * index`` modulo 2^40, where ``base`` is
``hist_delayed_base`` for delayed events and ``hist_prompt_base`` otherwise and
its bit 0 is ignored. The line address is bits 39:5 and the counter slot bits
4:1, and a counter is a little-endian 16-bit word.

Each 32-bit stride is split into halves, so a multiply takes two stages (two
13 x 16 partial products, then one add). Two further stages add the three
products and the TOF bin, and the last adds the base. Tokens travel through
the same stages, so every item keeps its place in the stream.

Cache protocol
--------------

Line state
~~~~~~~~~~

Each line holds the following state in flops, next to its data in the line
data array (``fc_ram_1r1w``, 32 x 256 bits).

=============== ===============================================================
Field           Meaning
=============== ===============================================================
valid           the line owns its tag
filling         the fill is away and the data array holds pending counts
write busy      a write-back of this line waits for its response
drain           the line belongs to a frame being closed
frame           one bit per epoch tag: the line holds increments of that epoch
unwritten       increments held by the line and not yet in memory (32 bits)
age             cycles since the line became dirty
=============== ===============================================================

A line is dirty when its unwritten count is not zero. It is due when its age
is at least ``hist_age_cycles``, where 0 is taken as 1.

Decide stage
~~~~~~~~~~~~

The decide stage performs exactly one operation a cycle, in this order of
priority:

1. fill return (R),
2. write response (B),
3. write-back of a due line, or of a dirty line being drained,
4. the item from the compare stage.

A write-back needs room in the pending-write list and in the four-entry write
queue. The item is an increment or a token. An increment that hits a line
counts one more unwritten increment on it and reads the line for the execute
stage. An increment that misses allocates a victim and reads it. The execute
stage adds one to the counter (saturating at 65,535), writes the line back to
the array, and pushes any write-back data.

Hits therefore run one per cycle, and each fill return, write response and
write-back takes one cycle from the increment stream.

The line to write back and two victim lines are chosen one cycle ahead from
the registered line flags, and a choice is checked against the flags again
in the cycle it is used. A line changed in between is passed over, and the
second victim serves a miss right behind another miss. This keeps the
priority encoders out of the decide cycle.

Tag compare and hazards
~~~~~~~~~~~~~~~~~~~~~~~

The compare stage matches the incoming line address against all 32 tags and
registers the hit vector. In the same cycle the decide stage may allocate a
line for the item ahead. The decide stage therefore replaces the hit bit of
the line allocated in that cycle by the result of comparing the two items'
addresses, and masks the vector with the current valid bits. This covers both
an increment to the address just allocated (a hit) and an increment to the
victim's old address (a miss).

The data array returns the old word when a line is read in the cycle it is
written. The execute stage keeps the last word it wrote and uses it in place of
the array output when the lines match. A simulation-only copy of the array in
flops checks every read against the latest write.

Fills
~~~~~

A miss allocates a line only when fewer than 24 lines are filling. The fill
request goes to a queue of line numbers, and a request leaves the queue for the
AR register only when no entry of the pending-write list has its address,
because AXI does not order a read against an earlier write. The request at the
head of the queue holds back those behind it. A fill's id is its line number,
so fills return in any order.

When the fill returns, each counter becomes the fill value plus its pending
count, saturated at 65,535. A line that is already due (or being drained) is
written back with the merged data in the same decide cycle, when the
pending-write list and the write queue have room. Otherwise the line is
resident and dirty and waits for the write-back choice like any other line.
With the default age the fill always returns due, so a count in a filling
line is written one decide cycle after its fill data arrives.

Write-back and replacement
~~~~~~~~~~~~~~~~~~~~~~~~~~

A write-back moves the unwritten count of the line into a new pending-write
list entry, clears the count and sets write busy. The line stays resident and
takes further increments. A line with a write-back outstanding is not written
again until the response returns, so there is at most one write of an address
in flight.

The victim of a miss is the lowest invalid line, else the first line at or
after a round-robin pointer in the first of these sets that is not empty:

1. resident, clean, not being drained and without an outstanding write,
2. resident, dirty, not being drained and without an outstanding write,
3. resident, clean, not being drained and still waiting for its write
   response.

The last two sets are used only when no clean line can go, because their
victims leave a write of their address outstanding, and a later miss to that
address waits for the write response before its fill. The pointer moves past
every resident victim. A dirty victim is written
back at once (an eviction write). A clean victim with its write outstanding
leaves that write without an owner. Lines that are filling, being drained, or
dirty with a write outstanding are never victims, so a miss may wait for a
fill return or a write response when no line qualifies.

Pending-write list
~~~~~~~~~~~~~~~~~~

The list holds up to 32 entries in issue order, because every write-back uses
one AXI id and its responses return in order. An entry keeps the line address,
the number of increments the write carries, the line that issued it while that
line still owns the address, and the frame and drain bits.

Frame switch
------------

A token closes the epoch in its ``epoch`` field. Every item after it carries
the other tag.

A token without ``new_frame`` continues the frame under the other tag. Each
line and pending-write entry that holds increments of the closed epoch is moved
to the other epoch, and ``released_o`` pulses in the cycle after the token is
taken.

A token with ``new_frame`` starts a drain. Every valid line with increments of
the closed epoch is marked, and so is every pending-write entry with
increments of it, including eviction writes of lines already replaced. Marked
lines are written back at once when dirty, whatever their age, and a marked
line is invalidated when it is resident, clean and has no write outstanding.
When no marked line or entry is left, ``frame_done_o`` and ``released_o`` pulse
together. Clean lines of the closed frame are invalidated too, so a buffer
used again by a later frame is never hit by stale data.

Increments of the new epoch go on meanwhile in other lines. An increment that
hits a marked line waits until the line is invalidated and then misses, which
can only happen when both epochs use the same buffer. A second token waits in
the decide stage until the drain is done.

Saturation and counts
---------------------

An increment to a resident counter at 65,535 leaves it there and pulses
``count_sat_o``. A pending count in a filling line saturates in the same way.
When a fill returns, the increments that pushed a counter past 65,535 are
counted as saturated (the fill value plus the pending count, less 65,535),
summed over the line in a short adder pipeline and reported at up to six a
cycle after any saturation of the increment path. ``count_incr_o`` counts every
increment when it is decided.

Errors
------

An R or B with SLVERR or DECERR pulses ``error_o`` for one cycle with the line's
byte address (bits 4:0 zero), the id and the response, and ``read`` set for R.
The block takes a failed write as not having reached memory.

============================= =================================================
Case                          Outcome
============================= =================================================
failed fill                   the line is invalidated, and its unwritten count
                              (the pending increments) is added to
                              ``lost_amount_o``
failed write-back, owner      the carried count and the line's own unwritten
still holds the address       count are lost, and the line is invalidated,
                              because its data holds the failed increments
failed eviction write, or     the carried count is lost
owner already replaced
============================= =================================================

A later miss to the address fills from memory again, so memory plus
``lost_amount_o`` accounts for every increment taken. ``lost_amount_o`` follows
``error_o`` by one cycle. An increment that
saturated and was then lost is counted in both ``count_sat_o`` and
``lost_amount_o``.

Count latency
-------------

A count is in memory when the write beat that carries it is accepted, which is
also the point the testbenches measure. Its write response follows one memory
latency later. The bound below runs from the later single of a pair entering
its link to that beat. It assumes the default 4 ns window, the reset value of
``HIST_AGE`` (43 cycles, 101 ns) and a memory that answers every request after
300 ns (128 cycles of 2.353 ns).

The increment's own fill sets the bound. A miss sends its fill right after its
decide cycle, a hit on a filling line waits for the same fill, and the line is
written back in the decide cycle of the fill return. A hit on a resident line
is written back once it is due, or, when a write of the line is still
outstanding, once that response returns, which is at most one memory latency
after a write that left before the increment was decided. The age of 101 ns
therefore lies under the fill term and does not add to it.

The bound for an isolated event, the only event of its group, is the sum of
the terms below.

=============================== ============ =================================
Term                            Bound        Basis
=============================== ============ =================================
merge wait                      2,064 ns     S + 64 ns, the skew bound and the
                                             heartbeat interval
group close                     12 ns        W + 8 ns
merge to the histogrammer       30 cycles    merge bound lag (6), calibration
                                             to the reorder buffer (8), sorter
                                             stages (9), ``fc_lor`` to its
                                             queue head (7)
input queue and address stages  24 cycles    16 entries and 8 stages ahead,
                                             one decide cycle each
decide cycles of other work     88 cycles    one per fill in flight (24), per
                                             outstanding write (32) and per
                                             line write-back (32)
fixed path                      14 cycles    11 cycles from the input
                                             handshake to AR, 3 from R to W
AXI multiplexer                 4 cycles     AR 1, R 1, AW 2
read channel order              23 cycles    other fill returns ready first
memory latency                  128 cycles   one fill round trip
total                           2,808 ns     2,076 ns and 311 cycles
=============================== ============ =================================

The merge releases a single once its bound, which lags the leaves by
log2(NumLinks) + 1 cycles, has passed it. The 9 cycles of the sorter are its
register stages from the closing single to its output buffer: the closed-group
queue, two in the history stage, the engine queue, the engine, two in the FOV
check, the event queue and the output buffer.

Fill returns, write responses and write-backs all come before an increment in
the decide stage. The wait of an increment is shorter than the memory latency,
so only the operations outstanding when it arrives can take its cycles, and
each of them takes one.

Multiples add two terms. A take-all group of n singles gives m = n(n - 1)/2
events, which the sorter sends one per cycle, so the last of them leaves m - 1
cycles after the first. Delayed events of the group share the sorter's output
and count towards m in the same way. A take-all group of more than 16 singles
sends no events, so n is at most 16. The events of a group normally fall on
different lines, so each of them misses. Past 24 misses the fill limit holds
the rest back, and each further 24 misses wait until the fill returns ahead of
them have been decided. That adds up to 24 decide cycles and one more fill
round trip (fixed path, AXI multiplexer, read channel order and memory
latency), 193 cycles for each further 24 misses. The histogrammer's part of
the bound for the last event of a group is therefore 281 + (m - 1) + 193k
cycles, where k = floor((m - 1) / 24).

======= ====== ================= ========== ===========
Singles Events Histogrammer      Measured   Total bound
               part of the bound
======= ====== ================= ========== ===========
2       1      281 cycles        209 cycles 2,808 ns
8       28     501 cycles        304 cycles 3,325 ns
16      120    1,172 cycles      804 cycles 4,904 ns
======= ====== ================= ========== ===========

For a pair the measured column is the worst case of the unit test
``latency_bound``. For a group it is the time from the first event entering
the histogrammer to the write beat of the last count in ``latency_group``,
which starts with no other work in the cache. Both have the 4 cycles of the
AXI multiplexer added.

The count latency target of the specification is missed. The target is the
skew bound plus 500 ns (2.5 us), and the bound for an isolated event is 308 ns
above it. The path of an increment that meets no queue sums to 2,490 ns, which
leaves 4 cycles for the three queueing terms. The memory model of the
top-level testbench adds up to 24 cycles of jitter to each response, which
uses up that margin. A group of 8 is bounded at 3,325 ns and a group of 16 at
4,904 ns.

The bound holds while every miss takes an invalid or clean line. A miss that
has to take a dirty line, or a line still waiting for its write response,
leaves a write of that address outstanding, and a later miss to it waits up to
one more memory latency before its fill. Such writes can also fill the
pending-write list, and a write-back then waits for the oldest response, up to
one more memory latency.

Reset
-----

Reset clears the line table, the queues, the pending-write list and every
pipeline valid bit, and holds ``in_ready_o``, ``r_ready_o`` and ``b_ready_o``
low. No AXI valid is driven in reset. The data array is not reset. The first
item is taken in the first cycle after reset.

Outside reset ``r_ready_o`` and ``b_ready_o`` are high, and every response is
taken in the cycle it is offered. Fill returns have the first claim on the
decide stage, so the two-entry R buffer never fills, and the B buffer has an
entry for every pending write.

Model checking
--------------

Two Murphi models check the protocol at the smallest size at which requests
collide: two lines, three line addresses (so that a miss must evict),
counters that saturate at 2, a pending-write list and write queue of two
entries, two tokens and up to two errors. ``make model`` runs both with rumur
(compiled with ``-O2 -mcx16``). Fields of idle lines, entries and messages are
undefined. A finished run rests in a state that toggles a flag, so that any
other state without progress is reported as a deadlock.

======================== =========================== ============================
Model                    Contents                    States and run time (two
                                                     threads)
======================== =========================== ============================
``hist_messages.m``      cache against memory:       5.7 million, 56 to 60 s
                         fills, reordered read
                         data, writes and in-order
                         responses, error
                         responses, eviction of any
                         qualifying line, age
                         write-back, the
                         pending-write list and two
                         frame tokens
``hist_pipeline.m``      the compare, decide and     3.8 million, 134 to 200 s,
                         execute stages cycle by     both start states
                         cycle, tags, line states,
                         data array with its
                         bypass, write-back in the
                         fill return cycle with
                         the merged data, the
                         write-back and victims
                         chosen a cycle ahead with
                         the clean-first order and
                         the round-robin pointer,
                         fill queue, pending-write
                         list, frame and drain
                         bits, unwritten counts,
                         one error, two tokens
======================== =========================== ============================

Both models check that valid lines have distinct tags, that at most one write
of an address is in flight, that no fill of an address is sent while a write
of it is outstanding, that a response always finds the state that expects it,
that at frame done the closed frame's addresses are neither cached nor being
written and hold every counted increment, that memory holds exactly the
increments taken less those counted lost whenever the system is quiet, and
that nothing deadlocks. The pipeline model also checks that at most one line
hits, that the fill count matches the filling lines, that only resident lines
wait for a write response and that saturations are counted exactly. Software
is modelled as clearing a closed frame's buffer before it is used again, so
stale data would show as a wrong count.

The models leave out the bin address stages (pure delay), the sixteen slots of
a line (they never interact), the age counter (one start state makes a dirty
line due at once, the other lets only drains and evictions write), AXI ready
back-pressure (the queues are modelled instead), the 24-fill limit at full
size (one fill at a time in the pipeline model), the adder pipeline that
reports merged saturations, and reset. The message model takes any qualifying
line as a victim, which covers the order of the design, and lets a line be
written back at any time after its fill, which covers the write-back in the
fill return cycle. It joins AW and W into one message, since both come from
one queue entry.

Findings
~~~~~~~~

The first version of the message model found that frame done could be raised
while an eviction write of the closed frame was still unanswered. This
happens when the closed frame's only dirty line is evicted and the fill that
replaced it fails, so no marked line is left to wait for. The first sizing
(two lines, two addresses) never evicted, so the models use three addresses.
With two tokens, the pipeline model's source must follow the rule of the
register block that a switch is armed only after the last one was released.
The design still holds a token in the decide stage while a drain is in
progress, so an early token cannot mix two drains.

The pipeline model follows the write-back in the fill return cycle with its
data formed in the execute stage. It found no fault in it. Both same-cycle
hazards are reached: an increment in the execute stage while its line's fill
return is decided, which reaches the merged data through the bypass and is
carried by the merged write, and a hit in the next cycle on the line that has
just become write busy, which counts towards the next write of the line. An
earlier version of the model counted a write in the execute stage twice
against the write-queue room, so it never decided write-backs in two
consecutive cycles, and it invalidated drained lines, raised frame done and
sent fills from the state after the decide stage. The model now does all of
these as the design does.

Every other guard of the design was checked by removing it from a model and
seeing the counterexample that follows. Each counterexample is a directed
unit test.

=========================== ====================================== ====================
Guard removed               Counterexample                         Unit test
=========================== ====================================== ====================
drain bits of pending-write frame done with a closed-frame write   ``drain_evicted``
entries                     outstanding
frame bits moved on a       lines of the frame left under the old  ``remap``,
token without a new frame   tag are not drained                    ``drain_remap``
hit bit replaced for the    an increment right behind an           ``victim_bypass``
line just allocated         allocation of its own address takes a
                            second line
last-write bypass of the    an increment read through the array    ``hits``,
data array                  loses its predecessor's update         ``in_flight``,
                                                                   ``merge_write``
merged data as the write    the write of a fill return lacks the   ``merge_write``
data of a fill return       fill value
unwritten count cleared by  a failed write loses more increments   ``merge_write``
the fill return write-back  than were taken
fill waits on the           a fill overtakes the write of its      ``fill_after_write``
pending-write list          address
dirty lines with an         two writes of one address in flight,   ``errors``,
outstanding write are not   so a failed write is counted lost      ``drain_errors``
victims                     though a later write carries it
ownership of an outstanding a failed write drops the line now      ``errors``
write given up when its     holding another address
clean line is replaced
=========================== ====================================== ====================

The pipeline model also showed that the wait of a new-epoch increment on a
marked line is not needed for correctness. The wait is kept because without
it a stream of hits to a shared buffer could keep the line dirty and delay
frame done without bound.

Formal proofs
-------------

The rule of one line per address is proved with SymbiYosys on
``fc_hist_lines``, ``fc_hist_mem`` and ``fc_hist_pending`` together, at 4
lines, 2 fills in flight, a write queue of 2 and a pending-write list of 2 or
4 entries. Line addresses have 3 free bits, because tags are only compared for
equality. The wrapper ``formal/fc_hist_lines_check.sv`` drives the compare
stage freely and answers as a memory would: a fill returns once for each
accepted AR, with or without an error, and a write response follows once the
address and data of a write are both taken, in order. The response buffers
are left out, and responses go straight to the decide stage.

The proved properties are:

- no two valid lines hold the same address, and every filling line is valid,
- no pending-write entry holds the address of a line whose fill has been sent
  and not yet decided,
- an AR is sent only for a valid filling line,
- the corrected hit vector of the decide stage is the exact compare.

The induction also needs invariants of the fill queue, the pending-write list
and the ownership of writes, which are asserted and proved with them. Each
proof is a k-induction of depth 12 with ``smtbmc`` and yices. A cover run
reaches both fills in flight with every line valid, a fill held by a full
pending-write list, and an eviction write at the head of the list while a line
fills.

============================= ===========================================
Proof                         Result
============================= ===========================================
``hist_lines_pending2``       full proof, 56 s
``hist_lines_pending4``       full proof, 119 s
``hist_lines_pending2_cover`` every cover reached by step 13, 428 s
============================= ===========================================

The same properties run in every simulation as concurrent assertions of the
units (``hist_unique_tag``, ``hist_filling_valid``, ``hist_hit_exact``,
``hist_write_not_filling`` and ``hist_fill_clear``). The last two together
give the second property, since a write is never queued for the address of a
filling line and a fill never leaves while its address is in the list.

Unit testbench
--------------

``dv/unit/hist/run.sh`` builds a Verilator harness around ``fc_hist`` (in
``build/hist``, or the folder given as its argument) and runs it on three
fixed seeds, with assertions on. The harness has its own memory model with
random latency (110 to 150 cycles, about 300 ns), read data returned in any
order, random ready on AR, AW and W, error injection on R and B, and a
reference model of the bin arithmetic and the counters written from this
page. Every test also checks that a read and a write of one address are never
outstanding together, that every response is taken in the cycle it is
offered, and that no AXI valid or ready is high in reset. A mismatch fails the
test, and the script exits non-zero. A second argument to the harness binary
runs one test by name.

==================== ==========================================================
Test                 Checks
==================== ==========================================================
``in_flight``        increments to a line whose fill is in flight
``hits``             hot lines take one increment a cycle
``rate``             random misses at 40 M/s, no stall back
``rate_ready``       as ``rate``, with random AR, AW and W ready
``saturation``       saturation on hits and in merged fills, exact count
``victim_bypass``    misses followed at once by the victim's old address
``fill_after_write`` refills of evicted lines while write responses are held
``drain``            frame done only with the closed frame in memory, buffers
                     cleared and used again
``drain_remap``      tokens without a new frame before the frame switch
``drain_errors``     as ``drain_remap``, with errors on fills and write-backs
``drain_evicted``    the closed frame's only dirty line evicted with its write
                     unanswered and the new fill failed, then the frame switch
``remap``            a token without a new frame directly before the frame
                     switch
``shared_buffer``    both epochs on one buffer
``arithmetic``       strides and bases at the 2^40 wrap, ignored events
``age``              counts reach memory by age alone at a low rate
``errors``           SLVERR and DECERR on fills and write-backs, lost amount
                     equal to what memory lacks, every error reported
``reset``            reset in mid-traffic, AXI valid low in reset, new traffic
                     from the first cycle after
``clean_victims``    misses take clean lines while dirty lines wait for their
                     age, so no eviction write is issued
``merge_write``      increments decided one cycle before and one cycle after
                     the fill return that writes their line back, the first
                     carried by the merged write and the second by the next
``latency_bound``    the count latency against the bound of 277 cycles, with
                     the memory answering after exactly 128 cycles: a burst of
                     24 misses, a hit on a line whose write has just left, and
                     a burst queued behind the fill returns of another
``latency_group``    take-all groups of 8 and 16 singles (28 and 120 misses on
                     consecutive cycles) against the bound for a group
``latency_target``   the same cases as ``latency_bound`` with the upstream
                     part of 2,147 ns added, against 2.5 us
==================== ==========================================================

``latency_target`` fails, because the derived bound is above the target. It
runs only when named, and ``dv/unit/hist_latency/run.sh`` runs it as a
regression entry of its own, so that the other tests keep their verdict.

The unit assertions include the cover points below. All of them are reached by
the three seeds of the unit testbench.

============================ ==================================================
Cover point                  Case
============================ ==================================================
``cov_incr_in_flight``       an increment to a line whose fill is in flight
``cov_saturation``           an increment that finds its counter at 65,535
``cov_merge_saturation``     a fill return whose merge saturates
``cov_pending_full``         the pending-write list full
``cov_fills_max``            24 fills in flight
``cov_fill_error``           a fill that returns SLVERR or DECERR
``cov_writeback_error``      a write-back that returns SLVERR or DECERR
``cov_drain_old_frame``      a frame switch that marks lines of the old frame
``cov_merge_write``          a write-back in the cycle of its fill return
``cov_dirty_victim``         a dirty line replaced by a miss
============================ ==================================================

Measured results
~~~~~~~~~~~~~~~~

===================================== =========================================
Measurement                           Result (three seeds)
===================================== =========================================
hits                                  4,000 in 4,000 cycles, no stall
random misses at 40 M/s, 300 ns       no stall cycle, up to 24 fills in flight
as above, with random AXI ready       no stall cycle, up to 24 fills in flight
increment taken to count in memory    at most 824 ns at 40 M/s and 732 ns at a
                                      low rate, with an age of 43 cycles
increment taken to write beat,        143 cycles (burst), 151 cycles (write
``latency_bound`` cases               outstanding), 205 cycles (queue behind
                                      fill returns), against 277
first event to last write beat,       300 cycles (group of 8, bound 493) and
``latency_group``                     800 cycles (group of 16, bound 1,152)
===================================== =========================================

The fill limit of 24 is reached at the peaks of the random arrivals, and the
16-entry input queue absorbs them. The first latency is measured to the moment
the memory model applies the write, and it includes one fill and one write
round trip. With the upstream part added, the worst ``latency_bound`` case is
2,629 ns. The bounds of ``latency_group`` leave out the 4 cycles of the AXI
multiplexer, which the unit testbench does not have.
