Digitizer interface
===================

The digitizer (``fc_dig``) sits in a detector module in front of a Fuchu-CDU link. It takes one
12-bit ADC sample per channel in every cycle, finds each pulse, times it with a digital
constant-fraction pickoff, integrates its energy, flags or rejects piled-up pulses, and sends the
singles of its channels and of an upstream digitizer in time order on one 64-bit AXI4-Stream link,
in the beat format of the Fuchu-CDU links, with heartbeats. Up to 16 digitizers can be chained
through the cascade input. A channel is one crystal. This page gives everything that can be seen at
the ports and registers. The arithmetic of the channel, the interpolation and the ordering is given
in :doc:`dig_processing`.

Ports
-----

Every port is synchronous to ``clk_i`` (250 MHz), which is also the sample clock. There is one
reset and no clock crossing.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk_i``
     - in
     - 1
     - clock and sample clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset, released inside the block through a two-stage synchronizer
   * - ``adc_data_i``
     - in
     - Channels x 12
     - unsigned sample of channel ``n`` in bits ``12n+11:12n``
   * - ``sync_i``
     - in
     - 1
     - one-cycle pulse of the system's time distribution
   * - ``casc_tvalid_i``, ``casc_tready_o``
     - in, out
     - 1
     - AXI4-Stream subordinate handshake of the cascade input
   * - ``casc_tdata_i``
     - in
     - 64
     - beat of the upstream digitizer
   * - ``link_tvalid_o``, ``link_tready_i``
     - out, in
     - 1
     - AXI4-Stream manager handshake of the link
   * - ``link_tdata_o``
     - out
     - 64
     - beat toward the next digitizer or a Fuchu-CDU link
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - 16
     - byte address, bits 1:0 ignored
   * - ``apb_pwdata_i``, ``apb_prdata_o``
     - in, out
     - 32
     - APB4 data
   * - ``apb_pstrb_i``
     - in
     - 4
     - byte strobes, honoured on read-write registers
   * - ``apb_pprot_i``
     - in
     - 3
     - ignored
   * - ``apb_pready_o``, ``apb_pslverr_o``
     - out
     - 1
     - APB4 response
   * - ``irq_o``
     - out
     - 1
     - level interrupt, the OR of the enabled pending sources

The parameter ``Channels`` is 8, 16, 32 or 64 (default 64).

Cycles and samples
~~~~~~~~~~~~~~~~~~

Cycle k is the clock period that ends with rising edge k. A sample is taken in cycle k when it is
on ``adc_data_i`` during cycle k, and it is registered at edge k. An APB access completes in the
cycle of its access phase (``apb_psel_i``, ``apb_penable_i`` and ``apb_pready_o`` high). A beat is
accepted in the cycle in which ``tvalid`` and ``tready`` are both high.

Reset
~~~~~

While ``rst_ni`` is low, and until the synchronized reset is released two clock edges after
``rst_ni`` rises, ``link_tvalid_o``, ``casc_tready_o`` and ``apb_pready_o`` are low. An access can
start with its setup phase in the first cycle after the release, and completes in the second. An
access whose setup phase falls while the internal reset is still asserted waits with
``apb_pready_o`` low and also completes in the second cycle after the release. Reset
sets every register, the fine-time table and the crystal map to the reset values in the register
map, clears every counter, record queue, buffer and FIFO, clears the armed time load, the cascade's
time reference and the heartbeat schedule, and sets module time to zero. The digitizer leaves reset
disabled.

Time
----

Module time is a 48-bit count of 15.625 ps (64 per ns), as on the Fuchu-CDU links, and times are
compared modulo 2^48 by the sign of their 48-bit difference. One cycle is 256 LSB, so bits 7:0 of
the time counter are always zero. The counter is zero during reset and in the first cycle after the
synchronized release, and it advances by 256 at every later clock edge. The sample taken in the
cycle that ends with the third rising edge after ``rst_ni`` rises therefore has time 0.

The time of the sample taken in cycle k is the counter value during cycle k. A single's time is
built from the time of one sample, the signed ``TIME_OFFSET`` and the fine-time table, as given in
:doc:`dig_processing`. ``TIME_OFFSET`` covers the latency of the ADC and shaper. A channel counts
the times of earlier samples back from the sample it is processing, so a pulse whose window reaches
back across a load is timed in the new base.

Software writes ``TIME_LOAD`` and arms a load by writing 1 to ``TIME_ARM``. A load is armed from the
cycle after the write completes until the next ``sync_i``. When ``sync_i`` is high in cycle k with a
load armed, the arm is cleared and one of two things happens.

* If ``ENABLE`` is clear in cycle k, the counter holds ``TIME_LOAD`` in cycle k + 1 and the
  load-applied interrupt is raised. Every digitizer of a scanner therefore takes the same time at
  the same edge.
* If ``ENABLE`` is set in cycle k, the load is not applied, because a step in time would break the
  order of the link. The load-refused interrupt bit, which is also the sticky error, is set.

A ``sync_i`` without an armed load has no effect. Writing 0 to ``TIME_ARM`` clears an armed load.
A ``TIME_ARM``, ``TIME_LOAD`` or ``CONTROL`` write that completes in cycle k is not seen by a
``sync_i`` in cycle k.

A time load or a change of ``TIME_OFFSET`` moves every later time, so software changes them only
while the digitizer is disabled and the singles of the previous run have left the link, and then
restarts the Fuchu-CDU link. The watermarks need about 20 cycles to carry the new times through the
pipeline, so the merge floor is unknown in the 32 cycles after the reset release, in cycles k + 1 to
k + 32 after a ``sync_i`` in cycle k that applies a load, and in cycles w + 1 to w + 32 after a write
that changes ``TIME_OFFSET`` completes in cycle w. A write of the same ``TIME_OFFSET`` value starts no
such wait. While the floor is unknown the link presents no heartbeat, and after a rise of ``ENABLE``
no single either, so ``ENABLE`` may be set at any time. A beat already presented is still sent.

Link output
-----------

The link carries singles and heartbeats in the formats of the Fuchu-CDU links. The local crystal
index of a single of this digitizer is its channel's ``CRYSTAL`` field with bit 10 clear. Singles
that come from the cascade input keep their index, flags and energy.

.. list-table:: Beat formats
   :header-rows: 1

   * - kind
     - bits 63:62
     - other fields
   * - single
     - ``00``
     - 61 pile-up flag, 60 reserved (zero for local singles), 59:48 energy, 47:37 local crystal
       index, 36:0 time bits 36:0
   * - heartbeat
     - ``01``
     - 61:48 zero, 47:0 time

The link keeps the Fuchu-CDU link contract.

* Beats are in time order. Singles with equal times are in crystal index order. Singles with equal
  time and index leave in either order.
* A heartbeat at time h promises that every later beat has a time of at least h.
* Every beat is less than 2^14 LSB above the beat before it, so that the Fuchu-CDU never sees a
  forward jump.
* While ``ENABLE`` is set, heartbeats fall due every ``HEARTBEAT`` cycles (at most 12, which is
  48 ns), and while the link is ready consecutive heartbeats leave no more than ``HEARTBEAT`` + 1
  cycles apart. A write that sets ``CASCADE_ENABLE`` while ``ENABLE`` stays set is the exception,
  because the next heartbeat waits for the cascade's term (see Heartbeats), so software sets both
  bits in one write.
* Every rise of ``ENABLE`` starts a new reference, and the first new beat after the rise is a
  heartbeat. A beat presented before the rise that still waits for ``link_tready_i`` cannot be
  withdrawn and is sent ahead of it. That heartbeat is neither raised to nor limited by the beats
  presented before the rise, so it may be below them after a time load or a lowered
  ``TIME_OFFSET``, or 2^14 LSB or more above them after a pause. The receiving link must therefore
  be restarted before every rise, once the beats of the previous run have been accepted.

``link_tvalid_o`` is never withdrawn and ``link_tdata_o`` is held while a beat waits for
``link_tready_i``.

Heartbeats
~~~~~~~~~~

The first heartbeat falls due in the first cycle in which ``ENABLE`` is set, and the next one
``HEARTBEAT`` cycles after each due cycle, whether or not the previous one has been sent. A due
heartbeat is presented in the cycle after it falls due, or once the beat presented then has been
accepted, ahead of any buffered single. At most one heartbeat waits, so a heartbeat that falls due
while another waits is merged with it and nothing is queued behind a stalled link. Because a due
heartbeat goes first, an interval of a few cycles leaves a link under back-pressure little room for
singles, and the queues then overflow. Intervals of 8 to 12 cycles are intended, and 2 to 7 are
accepted for tests. An interval of 1 is refused, because a heartbeat would then fall due in every
cycle and leave no cycle for a single.

A heartbeat takes its time when it is first presented and holds it while it waits. The time is the
lowest time the digitizer can still send: the minimum of the oldest single in the 8-entry output
buffer and the merge floor (see :doc:`dig_processing`, section Merge), raised to the time of the
last beat sent if it is lower, and limited to that time plus 2^14 - 1, where only beats first
presented since ``ENABLE`` last rose count. While the merge floor is unknown, no heartbeat is
presented and the due heartbeat waits. The floor is unknown in the waits after a reset, a load or a
``TIME_OFFSET`` change (see Time), in the cycle in which the cascade input becomes active, and while
the cascade's term has not started.

A bridging heartbeat is placed before any single that is 2^14 LSB or more above the last beat sent.
It is presented in the single's place, outside the schedule, with the limited time above, and the
link repeats this until the single can follow. A long stall of the link can cause it, and so can a
jump of the watermark when a record that held it back arrives.

Clearing ``ENABLE`` stops the schedule, so no heartbeat falls due. A heartbeat already presented is
still sent, and singles still in the pipeline are sent with bridging heartbeats where they are needed,
until the output is empty.

Cascade input
-------------

The cascade input is active while both ``ENABLE`` and ``CASCADE_ENABLE`` are set. While it is not
active it accepts every beat and discards it without counting. While it is active,
``casc_tready_o`` is low only while the singles in its 16-entry FIFO and the beat being checked
fill the 16 entries.

The input keeps the upstream time P, which is invalid until the first heartbeat after the input
becomes active and is cleared whenever it stops being active. Every accepted beat is counted by
kind (single, heartbeat or reserved), and the first rule that applies decides its outcome.

#. A beat with a reserved kind (``1x``) is dropped and counted as reserved.
#. A heartbeat at h before a valid P is dropped and counted as backward. Any other heartbeat sets
   P = h. Heartbeats are not stored.
#. A single while P is invalid is dropped and counted as having no reference.
#. A single's 37-bit difference ``d = (time_low - P[36:0]) mod 2^37`` is read as a signed number. A
   negative d is dropped and counted as backward. Otherwise the single's time is ``P + d`` and P
   takes that time.
#. A single whose time is below the late floor L is dropped and counted as late. So is a single at
   the time of the last single the merge has released, or of the last single written to the FIFO,
   whose crystal index is lower than that single's.
#. Any other single is written to the FIFO.

The upstream term U is what the merge and the heartbeat use in place of the upstream digitizer's
future singles. Let S be the value of ``CASCADE_SKEW`` and A the module time plus ``TIME_OFFSET``
less S, so that A is in single time like P. Let t_a be the value of module time plus ``TIME_OFFSET``
in the cycle the input became active. A counts only once it has reached t_a. U is the
later of P and A. While both are invalid, U is unknown and the merge waits. A dead or absent
upstream digitizer therefore holds the link for at most S of module time after the input becomes
active, and afterward the digitizer runs with U trailing module time by S.

The late floor L is the latest of A, the time of the last single the merge has released, the time
of the last heartbeat the link has presented and the time of the last single written to the FIFO. A
single below L could no longer be sent in order, and neither could one of equal time and lower
index, because singles of equal time leave in index order. The last term matters after the input is
disabled and enabled again with singles still in the FIFO, because P then starts again from the
first new heartbeat, which may be below them.

The link starts a new reference at a rise of ``ENABLE``, and times may then have moved either way,
so only heartbeats presented since the last rise count in L. A rise clears the terms of the last
single released and the last single written only if no single from before it still waits in the
FIFO, the merge output or the link. Otherwise both terms are kept and go on rising until the next
rise, so an upstream single below one that was still waiting is dropped as late rather than sent
after it, even once that single has left.

While the upstream digitizer keeps up, L stays below its singles, provided the input became active
at a rise of ``ENABLE``. An input made active while ``ENABLE`` stays set meets an L that already
holds the local beats sent before, so upstream singles below them are dropped as late, which the
software sequence avoids by setting both bits in one write. L can only be predicted exactly
from the ports while the output buffer is empty, and tests that aim at the late rule place the
upstream singles well clear of it.

Latency
-------

The table gives the largest latency of each unit that the bound below relies on, for a record or
single that is not held back by another one. I is ``INSPECT`` in samples.

.. list-table::
   :header-rows: 1

   * - unit
     - latency in cycles
   * - channel, from the last sample of a record to the record in its queue
     - 3
   * - collect tree, from queue to interpolation
     - 4
   * - collect tree watermark
     - 6
   * - interpolation, record and watermark
     - 12
   * - sort, from the watermark that releases the head to the head offered
     - 1
   * - cascade, from an upstream beat accepted to P, and from the sort to the merge output
     - 2
   * - link, from the merge output to the beat presented on an empty output buffer
     - 2

A pulse whose crossing is at sample m (taken in cycle m) has its record complete no later than
sample m + 6 + I, because its trigger is at most 3 samples after m and it completes 3 samples after
t + I. Its single can leave the sort once the watermark covers every record whose single could be
earlier, which are the records of pulses with crossings up to sample m + 3, and therefore triggers
up to sample m + 6, complete by sample m + 9 + I. With the latencies above, the single is presented
on the link of a digitizer with its cascade input inactive by cycle

   m + I + 36,

and on the link of the k-th digitizer of a chain (the first one having its cascade input inactive) by
cycle

   m + I + 36 + 16 (k - 1).

Each further digitizer adds 12 cycles of heartbeat interval, one cycle for a beat that is being
presented when the heartbeat falls due, and 3 cycles from the upstream heartbeat to the merge.
Singles that pass through a digitizer from its cascade input take at most 7 of those 16 cycles, so
the bound covers the singles of every digitizer in the chain. The bound holds while the link is
ready. Every record that leaves the collect tree ahead of the single, every beat sent ahead of it
and every cycle with ``link_tready_i`` low adds one cycle. So does the cycle in which a write that
sets ``ENABLE`` completes, because the link loads no beat in it. A write that makes the cascade input
active while ``ENABLE`` stays set adds the cycles until the cascade's term has started.

With the largest ``INSPECT`` of 127 a chain of 16 digitizers presents every single within 403
cycles (1.612 us) of its crossing sample. The upstream term of the k-th digitizer then trails module
time plus ``TIME_OFFSET`` by at most (I + 49 + 16 (k - 2)) x 256 LSB, which the default
``CASCADE_SKEW`` of 128,000 LSB covers for every chain of up to 16 digitizers at any ``TIME_OFFSET``.

Configuration registers
-----------------------

Registers are 32 bits wide at word addresses, and every access completes without wait states. An
access to an unmapped address, a write to a read-only register and every refused access below
complete with ``apb_pslverr_o`` high and have no effect. Reserved bits read as zero. A write-only
register reads as zero. Byte strobes apply to read-write registers, and a write is checked on the
value that it would leave.

.. list-table:: Global registers
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4644_0100
     - 31:16 block identifier 0x4644 (ASCII "FD"), 15:8 major version 1, 7:0 minor version 0
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - 7:0 Channels
   * - 0x008
     - ``CONTROL``
     - RW
     - 0
     - 0 ``ENABLE``, 1 ``CASCADE_ENABLE``
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - 0 time load armed
   * - 0x010
     - ``TIME_LOAD_LO``
     - RW
     - 0
     - 31:8 load time bits 31:8 (bits 7:0 read as zero)
   * - 0x014
     - ``TIME_LOAD_HI``
     - RW
     - 0
     - 15:0 load time bits 47:32
   * - 0x018
     - ``TIME_ARM``
     - WO
     - 
     - bit 0 written as 1 arms a load, written as 0 clears an armed load
   * - 0x01C
     - ``TIME_OFFSET``
     - RW
     - 0
     - signed offset in LSB, sign-extended to 48 bits. Refused while ``ENABLE`` is set.
   * - 0x020
     - ``TIME_NOW_LO``
     - RO
     - 
     - module time bits 31:0 in the access cycle. The read also captures bits 47:32 for
       ``TIME_NOW_HI``.
   * - 0x024
     - ``TIME_NOW_HI``
     - RO
     - 0
     - 15:0 module time bits 47:32 captured by the last read of ``TIME_NOW_LO``
   * - 0x028
     - ``CASCADE_SKEW``
     - RW
     - 128000
     - 19:0 S in LSB
   * - 0x02C
     - ``HEARTBEAT``
     - RW
     - 12
     - 3:0 heartbeat interval in cycles, 2 to 12. Other values are refused.
   * - 0x040
     - ``CFD``
     - RW
     - 0x182
     - 3:0 delay D (1 to 8), 7:4 fraction F (1 to 15), 9:8 pile-up delay E (1 or 2), 27:16
       ``CFD_ARM``, the arming level of the crossing search. Refused while ``ENABLE`` is set or
       with a field out of range.
   * - 0x044
     - ``PULSE``
     - RW
     - 0x40_0220
     - 5:0 ``GATE`` (1 to 63), 10:8 ``PRE`` (0 to 7), 22:16 ``INSPECT`` (0 to 127). Refused while
       ``ENABLE`` is set, and refused unless ``PRE < GATE <= INSPECT``.
   * - 0x048
     - ``HYSTERESIS``
     - RW
     - 16
     - 11:0 re-arm hysteresis, 17:16 ``REARM_HOLD``
   * - 0x04C
     - ``PILEUP``
     - RW
     - 64
     - 11:0 pile-up threshold, 16 reject mode (0 flags piled-up singles, 1 drops them)
   * - 0x050
     - ``ENERGY``
     - RW
     - 4
     - 3:0 ``ESHIFT``, 10:8 baseline shift k (0 selects the fixed baseline)
   * - 0x054
     - ``SHAPE``
     - RW
     - 0
     - 8:0 ``SHAPE_RATIO`` (0 turns the shape check off), 31:16 ``SHAPE_MARGIN``
   * - 0x060
     - ``SNAPSHOT``
     - RW
     - 0
     - a write with bit 0 set starts a snapshot. Reads 1 while a snapshot is being copied.
   * - 0x070
     - ``IRQ_STATUS``
     - W1C
     - 0
     - ``IRQ_RAW & IRQ_ENABLE``. Writing one to a bit clears that bit of ``IRQ_RAW``.
   * - 0x074
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one bit per source
   * - 0x078
     - ``IRQ_RAW``
     - RO
     - 0
     - sticky source bits, set whatever the enable
   * - 0x080 + 4i
     - ``COUNT[i]``
     - RO
     - 0
     - snapshot of global counter i (i from 0 to 8)

.. list-table:: Channel registers, channel n at 0x400 + 16n
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0
     - ``THRESHOLD``
     - RW
     - 64
     - 11:0 trigger threshold on the baseline-corrected signal
   * - 0x4
     - ``BASELINE``
     - RW
     - 0
     - 11:0 fixed baseline, and the start value of the tracked baseline
   * - 0x8
     - ``BASELINE_NOW``
     - RO
     - 0
     - 11:0 baseline B used for the channel's latest processed sample
   * - 0xC
     - ``CHANNEL``
     - RW
     - n << 16
     - 0 channel enable, 25:16 ``CRYSTAL``, the 10-bit local crystal index of the channel

.. list-table:: Tables and channel counters
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x800 + 4f
     - ``FINE[f]``
     - RW
     - f
     - 9:0 signed fine-time correction in LSB for fraction f (0 to 255)
   * - 0x1000 + 32n + 4j
     - ``CHAN_COUNT[n][j]``
     - RO
     - 0
     - snapshot of counter j (0 to 6) of channel n

Channel registers and counters of channels at or above ``Channels`` are unmapped, and so is counter
j = 7 of every channel.

Settings and when they apply
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``CFD``, ``PULSE`` and ``TIME_OFFSET`` set how late a record can be and where every time lies, so
writes to them are refused while ``ENABLE`` is set (the value of ``ENABLE`` in the access cycle). A
write that clears ``ENABLE`` completes first, and the next access may then write them. The channels
keep c of the last few samples, computed with the D and F that applied then, so software writes
``CFD`` at least 8 cycles before it sets ``ENABLE``.

A write to ``CONTROL``, ``HYSTERESIS``, ``PILEUP``, ``ENERGY``, ``SHAPE`` or a channel register that
completes in cycle w applies to every sample taken in cycle w and later. The settings that belong to a pulse
(reject mode and ``ESHIFT``) are those that apply to its trigger sample, and the shape check uses
the ``SHAPE`` value of the sample at which the pulse completes. Every other setting applies sample
by sample. A ``CRYSTAL`` or ``FINE`` write that completes in cycle w is seen by every record
that reaches the crystal map or the table in cycle w + 1 or later. Software that needs a clean cut
writes them while no pulse is in flight. A write to ``CONTROL`` or ``CASCADE_SKEW`` changes the
cascade input and the link from cycle w + 1, so a cascade beat accepted in cycle w is handled under
the old state. When a ``CONTROL`` write sets ``ENABLE`` while it is clear, the link loads no beat in
cycle w. No beat is then first presented in cycle w + 1, and the heartbeat of the new reference is
presented in cycle w + 2 at the earliest. A write that makes the cascade input active likewise loads
no heartbeat in cycle w, because its time would leave out the upstream side. A write to ``HEARTBEAT`` applies from the next due cycle
after cycle w.

A channel's samples are processed whether or not the channel or the digitizer is enabled, so that its
baseline, delay lines and re-arm state follow the signal. A channel makes pulses only while both
``ENABLE`` and its channel enable are set. Clearing either abandons a pulse in progress without a
record or a count. Records already made are still sent.

Counters
~~~~~~~~

Counters are 32 bits and wrap. Each counts at most one event per cycle. A write that starts a
snapshot cuts every counter, global and per channel, at the cycle in which it completes. An event
that reaches the counters in that cycle is in the next snapshot. The global copies are readable in
the next cycle. The per-channel counters are copied channel by channel, and ``SNAPSHOT`` reads 1 for
at most Channels + 4 cycles. While it reads 1, a read of ``CHAN_COUNT`` and a write that would start
another snapshot are refused. Events reach the counters a few cycles after the port activity that
causes them, so tests take a snapshot once the pipeline is quiet.

.. list-table:: Global counters
   :header-rows: 1

   * - i
     - counts
   * - 0
     - cascade singles accepted
   * - 1
     - cascade heartbeats accepted
   * - 2
     - cascade beats of a reserved kind accepted
   * - 3
     - cascade beats dropped as reserved
   * - 4
     - cascade singles dropped as having no reference
   * - 5
     - cascade beats dropped as backward
   * - 6
     - cascade singles dropped as late
   * - 7
     - heartbeats sent on the link (accepted)
   * - 8
     - singles dropped by a full sort buffer

.. list-table:: Channel counters
   :header-rows: 1

   * - j
     - counts
   * - 0
     - triggers (pulses started)
   * - 1
     - singles sent (records taken from the channel's queue)
   * - 2
     - flagged pulses with a crossing, in flag and reject mode
   * - 3
     - pile-up losses (edges that could not become a record, and flagged pulses without a crossing)
   * - 4
     - queue losses (records that found the queue full)
   * - 5
     - unflagged pulses without a crossing in their window
   * - 6
     - saturated pulses (a sample of the gate at 4095)

Interrupts
~~~~~~~~~~

A source sets its bit of ``IRQ_RAW`` in every cycle in which its event occurs, whatever the enable.
A set and a write-one-to-clear in the same cycle leave the bit set. ``irq_o`` is high while
``IRQ_RAW & IRQ_ENABLE`` is not zero.

.. list-table::
   :header-rows: 1

   * - bit
     - source
     - set when
   * - 0
     - load refused
     - ``sync_i`` met an armed load while ``ENABLE`` was set. This bit is the sticky time error.
   * - 1
     - load applied
     - an armed load was applied
   * - 2
     - queue loss
     - a record of any channel found its queue full, or the sort buffer dropped a single
   * - 3
     - cascade drop
     - a cascade beat was dropped for any reason

Software sequence
~~~~~~~~~~~~~~~~~

After reset, software writes the global settings, loads the fine-time table (see
:doc:`dig_processing`, section Fine-time table), sets each channel's threshold, baseline, crystal
index and enable, and arms a time load. After the common ``sync_i`` it sets ``ENABLE``, and
``CASCADE_ENABLE`` on every digitizer that has an upstream neighbour, in the same write. To end a
run it clears ``ENABLE`` and waits for the link to go quiet. Before it sets ``ENABLE`` again it
restarts the receiving link.
