Fuchu-CDU interface
===================

Fuchu-CDU (``fc_cdu``) takes time-ordered singles from up to 32 detector links, pairs them in a
prompt and a delayed coincidence window, and writes list-mode records and histogram counts to
memory through one AXI4 manager. It is configured over APB4 and raises one level interrupt. This
page gives everything that can be seen at the ports and registers. The arithmetic inside the
pipeline is given in :doc:`processing`.

Ports
-----

Every port is synchronous to ``clk_i`` (425 MHz nominal). There is one reset and no clock
crossing.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset, released inside the block through a two-stage synchronizer
   * - ``link_tvalid_i``
     - in
     - NumLinks
     - AXI4-Stream ``tvalid`` per link
   * - ``link_tready_o``
     - out
     - NumLinks
     - AXI4-Stream ``tready`` per link, a register
   * - ``link_tdata_i``
     - in
     - NumLinks x 64
     - AXI4-Stream ``tdata`` per link, link ``n`` in bits ``64n+63:64n``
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
   * - ``axi_aw*``, ``axi_w*``, ``axi_b*``, ``axi_ar*``, ``axi_r*``
     - 
     - 
     - AXI4 manager: 6-bit IDs, 40-bit addresses, 256-bit data, 32-bit strobes
   * - ``irq_o``
     - out
     - 1
     - level interrupt, the OR of the enabled pending sources

Build parameters
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``NumLinks``
     - 32
     - links (a power of two from 2 to 32). Other values exist only for layout at reduced size.
   * - ``HistEn``
     - 1
     - histogrammer present. With 0 the AXI read channel is idle (``arvalid`` low, ``rready``
       high) and the histogram enables of the banks have no effect.
   * - ``DelayedEn``
     - 1
     - delayed window present. With 0 no delayed event is ever produced.
   * - ``HistCacheLines``
     - 32
     - histogram cache lines
   * - ``HistMaxFills``
     - 24
     - histogram line fills in flight
   * - ``HistPendingDepth``
     - 32
     - entries of the histogram pending-write list
   * - ``HistInputDepth``
     - 16
     - entries of the histogram input queue
   * - ``HistQueueDepth``
     - 4
     - entries of the histogram write queue
   * - ``CoincGroupMax``
     - 16
     - singles kept in each prompt and delayed window (a power of two from 2 to 16), the take-all
       limit of counters 10 and 11
   * - ``CoincHistDepth``
     - 512
     - singles in the sorter's history ring (128, 256 or 512). The loss limit of counter 12 is
       64 less.
   * - ``CoincFovModules``
     - 32
     - modules in the FOV table (a power of two from 2 to 32). Pairs with a module at or above it
       are rejected, and the table rows and columns at or above it read as zero.
   * - ``LorSpanEntries``
     - 127
     - span table entries. Pairs whose span index is at or above it are counted in counter 15, and
       those entries read as zero.

The five histogrammer sizes, the three sorter sizes and the span table size exist only for layout
and gate-level runs at reduced size. The histogram latency and rate figures and the counter rules of this
specification hold at the defaults.

Reset
~~~~~

While ``rst_ni`` is low, and until the synchronized reset is released two clock edges after
``rst_ni`` rises, every ``link_tready_o`` is low, ``apb_pready_o`` is low, and ``axi_awvalid_o``,
``axi_wvalid_o`` and ``axi_arvalid_o`` are low. ``link_tready_o`` and ``apb_pready_o`` can first be
high in the cycle that ends with the fourth rising edge after ``rst_ni`` rises. An APB access that
is in progress while the internal reset is still asserted waits with ``apb_pready_o`` low and
completes normally in that cycle or later. Reset clears every register to the value in the register
map, clears every counter, pointer, queue and pending switch, and disables every link. Table
contents are not reset, so software reloads the calibration tables after a reset. AXI transactions
outstanding at reset are abandoned, and the memory interconnect must be reset with the block.

Links
-----

Each link carries one detector module, and the module numbers of a link's crystals equal the link
number. A beat is accepted when ``tvalid`` and ``tready`` are both high. ``tready`` is low only
while the link's 128-entry singles FIFO is full or the block is in reset. A disabled link accepts
every beat and discards it.

.. list-table:: Beat formats
   :header-rows: 1

   * - kind
     - bits 63:62
     - other fields
   * - single
     - ``00``
     - 61 pile-up flag, 60 reserved, 59:48 raw energy, 47:37 local crystal index, 36:0 timestamp
       bits 36:0
   * - heartbeat
     - ``01``
     - 61:48 reserved (zero), 47:0 module time
   * - reserved
     - ``1x``
     - dropped and counted as a format error

Times are 48-bit counts of 15.625 ps (64 per ns) and are compared modulo 2^48 by the sign of their
48-bit difference. A module must send a heartbeat when its link starts and at least once every
64 ns of module time, and a heartbeat at time h promises that every later beat on the link has a
time of at least h. Links may lag each other by up to the skew bound S (register ``SKEW``, 2 us
by default).

The local crystal index holds the ring in bits 9:4 and the transaxial offset in bits 3:0. The
global crystal index is ``link * 1024 + local``. A local index with bit 10 set is dropped and counted
as a bad crystal.

Time extension and drops on arrival
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every rule in this section is a function of what is seen at the ports: the ``tvalid``, ``tready``
and ``tdata`` of every link in every cycle and the APB writes of ``LINK_ENABLE`` and ``SKEW``.
Cycles are counted at the ports, and a beat accepted in cycle c is said to be handled in cycle c.
The internal pipeline is hidden behind one fixed lag.

.. list-table::
   :header-rows: 1

   * - symbol
     - value
   * - L
     - log2(NumLinks), 5 for 32 links
   * - Lag
     - L + 6 cycles, 11 for 32 links
   * - S(c)
     - the value of ``SKEW`` in cycle c. A write that completes in cycle w changes it from cycle
       w + 1.

Only the beats of a link that runs in cycle c (see Link enable) are handled. The beats of any other
link are discarded and counted in ``COUNT[25]`` only.

Each link keeps the full time P of its last beat that passed the order check, a time reference
flag and a count of forward jumps. P is invalid, and the link has no time reference, until its first
heartbeat after it starts running. A beat sets P when rule 4 or rule 6 below gives P a new value,
and its time is then said to be delivered.

In every cycle c in which a link runs, before its beat is handled, P becomes invalid and the link
loses its time reference if P is valid and before M(c - Lag) - 2^36. Its singles could no longer be
extended correctly, and its next heartbeat sets P. The check runs whether or not the link delivers
beats, so a link that is silent for longer than half the 2^48 time range still recovers. The first
rule that applies then decides the outcome of the beat.

#. A beat with a reserved kind is dropped as a format error.
#. A heartbeat at h before a valid P is dropped as out of order.
#. A heartbeat with a valid P is dropped as a forward jump if its 48-bit difference ``h - P``, read
   as a signed number, is 2^14 or more on a link with a time reference, or 2^40 or more on a link
   without one.
#. Any other heartbeat sets P = h and the time reference, and clears the forward-jump count. A
   heartbeat is never stored.
#. A single on a link without a time reference is dropped as having no reference.
#. A single's 37-bit difference ``d = (low - P[36:0]) mod 2^37`` is read as a signed number. A
   negative d is dropped as out of order. A d of 2^14 or more is dropped as a forward jump.
   Otherwise the single's time is ``P + d``, P takes that time and the forward-jump count is cleared.
#. A single whose local index has bit 10 set is dropped as a bad crystal.
#. A single accepted in cycle c whose time is before the floor F(c) is dropped as late.
#. Any other single is written to the link's FIFO and counted as accepted.

Out-of-order beats and forward jumps are counted together (``COUNT[4]``) and leave P unchanged. A
step of 2^14 LSB or more cannot come from a module that keeps the heartbeat contract, because its
heartbeats are at most 64 ns (2^12 LSB) apart, and the limit still holds when one of its beats is
lost. A single beat corrupted 2^14 LSB or more ahead therefore costs only itself.

The 16th forward jump since P was last set also clears the time reference, so the link's next
heartbeat that is not before P and less than 2^40 LSB ahead of it sets P. A module whose time really
jumps ahead by less than 2^40 LSB loses at most 16 beats as forward jumps, then its singles up to its
next heartbeat as having no reference. After a larger jump every beat is dropped until the other
links have moved M on by 2^36 LSB (about 1 ms) past P, so that P becomes invalid, and the next
heartbeat then sets P. A link that runs alone is recovered from such a jump only by disabling and
enabling it. The limit of 2^40 keeps the singles still stored in the link's FIFO at their own times,
because the FIFO restores their upper time bits from P. A module whose time goes backward is
recovered only by disabling and enabling its link.

M is the latest delivered time over all links. It is invalid until the first time is delivered.
In each cycle c, M(c) is the latest of every time delivered in cycle c and M(c - 1), where a valid
M(c - 1) is first advanced by 150 LSB if c is a stall cycle. A stall cycle is a cycle in which no
running link accepts a beat and at least one running link holds ``tvalid`` high against a low
``tready``. The stall advance (just under one clock period) keeps a silent link from holding the
merge while every live link's FIFO is full.

The singles of a link that was held off by a low ``tready`` wait in the module, and they are not
late while the link catches up. A link that runs in cycle c is backlogged in cycle c if it holds
``tvalid`` high against a low ``tready`` in cycle c, or if it was backlogged in cycle c - 1 and the
backlog did not end in cycle c - 1. A backlog ends in cycle c in either of two cases:

* The link delivers a time in cycle c that is not before M(c - Lag) - S(c), or any time while
  M(c - Lag) is invalid. The link has then caught up.
* ``tvalid`` has been low in each of the 16 cycles c - 15 to c. This keeps a dead module from
  holding the merge.

A module must keep ``tvalid`` high, apart from gaps shorter than 16 cycles, while it holds beats that
a low ``tready`` held back. Otherwise its backlog can end early and its queued singles can be dropped
as late.

Each running link has a floor F. For a link that starts running in cycle c0, F(c0 - 1) is
M(c0 - Lag). In every cycle c in which the link runs, F(c) is F(c - 1) if the link is backlogged in
cycle c, and otherwise the later of F(c - 1) and M(c - Lag) - S(c). An invalid M leaves F unchanged,
and an invalid F makes no single late. F never decreases. Lowering ``SKEW`` therefore raises the
floors of the links that are not backlogged at once, and raising it takes effect only as M moves on.

The skew of a single accepted in cycle c is the latest time delivered by any link before cycle c,
minus the single's time. A single is later than the skew bound when its skew exceeds S. While
``SKEW`` is not changed, a single whose skew is at most S is never dropped as late, with two
exceptions.

* A single of a link that started running in cycle c0 is late if it is before M(c0 - Lag), because
  the merge may already have released singles up to that time.
* Stall cycles can carry M past every delivered time. If M(x) is later than every time delivered up
  to cycle x, by an amount E, the floors that take M(x) - S in cycle x + Lag can pass the delivered
  times less S by up to E. Stall cycles need a link held off by a full FIFO while no running link
  delivers a beat, so this happens only under back-pressure from the block.

A module whose time really jumps ahead by more than S breaks the skew bound. Once its next
heartbeat sets P, M follows it, and the singles of the other links are dropped as late until they
are within S of the new M.

When a link holds no single it offers the merge the later of its floor and P (its floor alone while
P is invalid), so a silent link stops holding the merge back once it lags M by S. A single is never
accepted below a time its link has already offered.

Link enable
~~~~~~~~~~~

A write that sets a link's bit of ``LINK_ENABLE`` and completes in cycle w (the APB access phase
with ``apb_pready_o`` high) makes the link run from cycle c0, as long as the bit stays set. c0 is
the later of w + 65 and d + 194, where d is the cycle in which the last write that cleared the bit
while the link was running completed. The second term gives the block time to discard the FIFO of a
link that is enabled again soon after it was disabled. Beats of the link accepted before cycle c0
are discarded and counted in ``COUNT[25]`` only. It starts running with P invalid, no time reference
and the floor F(c0 - 1) = M(c0 - Lag), so none of its singles can be released behind singles that
the merge has already passed, and its first single needs a heartbeat.

A write that clears the bit and completes in cycle d makes cycle d the last in which the link runs.
The latest singles that it accepted and the merge has not taken, at most 131, are discarded and
counted in its loss counter, and it leaves the merge. M keeps its value.

Watermarks only move while links deliver beats. Disabling every link freezes the singles still in
the pipeline until a link is enabled again, so software ends a scan by letting the heartbeats of the
enabled links pass the last single by S plus 1 us before it disables them.

Configuration registers
-----------------------

Registers are 32 bits wide at word addresses. Accesses complete without wait states, with two
exceptions. An accepted read of ``TABLE_DATA_LO`` holds ``apb_pready_o`` low for three cycles of its
access phase, or four when a switch is done in its setup cycle. A write of ``SWITCH_CANCEL`` holds
it low for exactly two cycles, whether it is accepted or refused. An access to an unmapped address,
a write to a read-only register and every refused access below complete with ``apb_pslverr_o`` high
and have no effect. Reserved bits read as zero. A write-only register reads as zero.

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
     - 0x4643_0101
     - 31:16 block identifier 0x4643 (ASCII "FC"), 15:8 major version 1, 7:0 minor version 1
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - 7:0 NumLinks, 8 HistEn, 9 DelayedEn
   * - 0x008
     - ``LINK_ENABLE``
     - RW
     - 0
     - bit n enables link n
   * - 0x00C
     - ``SKEW``
     - RW
     - 128000
     - 19:0 skew bound S in LSB
   * - 0x010
     - ``FLUSH``
     - RW
     - 64
     - 15:0 list-mode flush time in cycles (0 is taken as 1)
   * - 0x014
     - ``HIST_AGE``
     - RW
     - 43
     - 15:0 histogram write-back age in cycles (0 is taken as 1)
   * - 0x018
     - ``STATUS``
     - RO
     - 0
     - 0 active epoch, 1 active table bank, 2 switch armed (not yet fired), 3 switch busy (armed
       or fired, not yet done), 4 last switch was late. Bits 0 and 1 change when the switch fires.
       Bit 2 still reads one in the cycle after the firing, so for that cycle the new epoch shows
       with the switch armed.
   * - 0x020
     - ``SWITCH_TIME_LO``
     - RW
     - 0
     - switch time T bits 31:0
   * - 0x024
     - ``SWITCH_TIME_HI``
     - RW
     - 0
     - 15:0 switch time T bits 47:32
   * - 0x028
     - ``SWITCH_NUMBER``
     - RW
     - 0
     - 11:0 frame or gate number written into the markers of the next switch
   * - 0x02C
     - ``SWITCH_ARM``
     - WO
     - 
     - a write arms a switch at T with flags 0 table swap, 1 new frame, 2 gate. Refused while busy.
   * - 0x030
     - ``CUT_TIME_LO``
     - RO
     - 0
     - effective cut time of the last fired switch, bits 31:0
   * - 0x034
     - ``CUT_TIME_HI``
     - RO
     - 0
     - 15:0 effective cut time bits 47:32
   * - 0x03C
     - ``SWITCH_CANCEL``
     - WO
     - 
     - a write of any value cancels the armed switch if it has not fired, and is refused otherwise
   * - 0x040
     - ``RING_BASE_LO``
     - RW
     - 0
     - 31:5 ring base address bits 31:5 (bits 4:0 read as zero)
   * - 0x044
     - ``RING_BASE_HI``
     - RW
     - 0
     - 7:0 ring base address bits 39:32
   * - 0x048
     - ``RING_SIZE``
     - RW
     - 0
     - 30:5 ring size in bytes, a multiple of 32 from 64 to 2^30
   * - 0x04C
     - ``RING_WRITE``
     - RO
     - 0
     - 31 lap, 30:0 byte offset of the next record slot, published after the B responses
   * - 0x050
     - ``RING_READ``
     - RW
     - 0
     - 31 lap, 30:3 byte offset of the next record software will read
   * - 0x054
     - ``RING_LEVEL``
     - RW
     - 0
     - 30:3 ring level threshold in bytes (0 disables the level interrupt)
   * - 0x060
     - ``TABLE_ADDR``
     - RW
     - 0
     - 14:0 crystal index, 15 bank select (0 inactive bank, 1 active bank)
   * - 0x064
     - ``TABLE_DATA_LO``
     - RW
     - 0
     - entry bits 31:0
   * - 0x068
     - ``TABLE_DATA_HI``
     - RW
     - 0
     - entry bits 63:32
   * - 0x080
     - ``IRQ_STATUS``
     - W1C
     - 0
     - ``IRQ_RAW & IRQ_ENABLE``; writing one to a bit clears that bit of ``IRQ_RAW``
   * - 0x084
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one bit per source
   * - 0x088
     - ``IRQ_RAW``
     - RO
     - 0
     - sticky source bits, set whatever the enable
   * - 0x090
     - ``ERROR_ADDR_LO``
     - RO
     - 0
     - address bits 31:0 of the last AXI error response
   * - 0x094
     - ``ERROR_ADDR_HI``
     - RO
     - 0
     - 7:0 address bits 39:32
   * - 0x098
     - ``ERROR_INFO``
     - RO
     - 0
     - 5:0 ID, 9:8 response, 12 read channel
   * - 0x0FC
     - ``SNAPSHOT``
     - WO
     - 
     - a write copies every counter into its snapshot register in one cycle
   * - 0x100 + 4i
     - ``COUNT[i]``
     - RO
     - 0
     - snapshot of global counter i (table below)
   * - 0x200 + 4n
     - ``LINK_SINGLES[n]``
     - RO
     - 0
     - snapshot of singles accepted on link n
   * - 0x300 + 4n
     - ``LINK_LOSS[n]``
     - RO
     - 0
     - snapshot of beats lost on link n (format, no reference, bad crystal, late, out of order,
       heartbeats included, and singles discarded at disable)

Writes to ``LINK_ENABLE`` start and stop links in the cycles given in Link enable. ``RING_BASE_*``
and ``RING_SIZE`` are written after reset, before any link is enabled. Software writes the active
bank window only while no single is in the pipeline. The calibration table can be accessed in either
bank during traffic, as described under calibration table access.

Per-epoch banks
~~~~~~~~~~~~~~~

The settings that can change during a scan are held in two banks. The active bank serves the current
epoch and can be read at 0x2000. The shadow bank is read and written at 0x1000. Writes to the shadow
bank are refused from arming until the switch is done or cancelled. Writes to the active bank
window are accepted only while every link is disabled and no switch is busy, and are otherwise
refused. This lets software set up the first epoch after reset. Both banks reset to the values below. When a switch
is done, the new active bank is copied into the other bank, so the shadow starts as the current
settings.

.. list-table:: Bank registers (offset from 0x1000 or 0x2000)
   :header-rows: 1

   * - offset
     - name
     - reset
     - fields
   * - 0x000
     - ``WINDOW``
     - 256
     - 9:0 prompt window W in LSB, 64 to 512
   * - 0x004
     - ``DELAY``
     - 6400
     - 16:0 delay D in LSB, at least W and at most 64000
   * - 0x008
     - ``CONTROL``
     - 0x300
     - 1:0 multiples policy (0 take all, 1 kill all, 2 highest energy, 3 taken as take all), 4 pile-up reject,
       8 list-mode prompts, 9 list-mode delayeds, 10 histogram prompts, 11 histogram delayeds
   * - 0x00C
     - ``RADIAL``
     - 128
     - 8:0 half the number of radial bins h, 1 to 256
   * - 0x010
     - ``TOF_HALF``
     - 0
     - 11:0 TOF half range in LSB
   * - 0x014
     - ``TOF_RECIP``
     - 0
     - 15:0 reciprocal of the TOF bin width, 2^16 / width in LSB
   * - 0x018
     - ``TOF_BINS``
     - 1
     - 5:0 TOF bins, 1 to 32 (0 is taken as 1 and a value above 32 as 32)
   * - 0x020, 0x024
     - ``HIST_PROMPT_BASE``
     - 0
     - prompt histogram byte address, bits 31:0 then 7:0 for bits 39:32
   * - 0x028, 0x02C
     - ``HIST_DELAYED_BASE``
     - 0
     - delayed histogram byte address, as above
   * - 0x030
     - ``STRIDE_PLANE``
     - 0
     - 31:0 bins per plane
   * - 0x034
     - ``STRIDE_VIEW``
     - 0
     - 31:0 bins per view
   * - 0x038
     - ``STRIDE_RADIAL``
     - 0
     - 31:0 bins per radial bin
   * - 0x100 + 4r
     - ``FOV[r]``
     - all ones
     - bit c accepts module pair (r, c), r the lower module number
   * - 0x200 + 4k
     - ``SPAN[k]``
     - 0x8000_0000
     - ring difference k - 63: 31 valid, 20:16 segment (held for software and used by nothing else),
       12:0 signed plane base

Calibration table access
~~~~~~~~~~~~~~~~~~~~~~~~

The calibration table has one 64-bit entry per global crystal index in each of two banks. It is
reached through ``TABLE_ADDR`` and the two data registers. A write of ``TABLE_DATA_LO`` holds the low
word. A write of ``TABLE_DATA_HI`` writes the entry ``{HI, LO}`` to the addressed bank and crystal,
then increments the crystal index. A read of ``TABLE_DATA_LO`` reads the entry, returns its low word
and holds its high word, and a read of ``TABLE_DATA_HI`` returns the held word and increments the
crystal index. The index wraps within bits 14:0 and never carries into the bank select. In a
reduced build, a data access to a crystal index beyond ``NumLinks * 1024 - 1`` is refused.

Accesses to the two data registers are accepted during traffic, in either bank. They are refused
while a switch is busy, from arming until the switch is done or cancelled, because a table-swap
switch exchanges the banks at a moment that software cannot observe. A refused access leaves the
index, the held words and the table unchanged.

Only a write of ``TABLE_DATA_HI`` and a read of ``TABLE_DATA_LO`` use the table. The pipeline reads
only the active bank. A table access to the active bank (``TABLE_ADDR`` bit 15 set) is never lost
and adds no wait state to the APB access. A read of the active bank takes one cycle from the singles
stream, in which no single starts its calibration. A write to the active bank is held until a cycle
in which no single reads that bank, and takes a cycle from the singles stream only when the next
write arrives before such a cycle has come. Accesses to the inactive bank take nothing from the singles stream.
Each active-bank access thus takes at most one cycle from the singles stream. At 340 Mcps the
calibration stage is busy in about 0.8 of its cycles, so software that rewrites the active bank
during a scan keeps to one entry per 10 cycles. Faster writes are still never lost, but they hold
the merge, the links are back-pressured, and the latency of the singles behind them grows.

A write takes effect two cycles after the cycle in which its ``TABLE_DATA_HI`` access completes. A
held write keeps the physical bank it was addressed to, also when a table-swap switch fires while it
is held. Every single accepted on its link after that completion cycle that reads this bank is
calibrated with the new entry. A single accepted earlier can be calibrated with either entry, but among the singles of one
crystal, taken in raw-time order, none calibrated with the old entry follows one calibrated with the
new entry. A read returns the entry as left by every write that completed before the read started.

.. list-table:: Calibration entry
   :header-rows: 1

   * - bits
     - field
   * - 8:0
     - signed time offset in LSB (within 4 ns)
   * - 22:9
     - energy gain, unsigned with 12 fraction bits
   * - 32:23
     - signed energy offset in calibrated energy units
   * - 44:33
     - lower energy window bound on calibrated energy
   * - 56:45
     - upper energy window bound on calibrated energy
   * - 57
     - dead crystal
   * - 63:58
     - reserved

Epoch switch
~~~~~~~~~~~~

Software loads the shadow bank and, for a table swap, the inactive table bank, writes
``SWITCH_TIME_*`` and ``SWITCH_NUMBER``, and writes ``SWITCH_ARM``. The switch fires at the first
single, or merge watermark, whose raw time is at or above T. From then on every single gets the new
epoch tag and uses the new bank and, with a table swap, the other table bank. Every single whose raw
time is before T uses the old settings. A coincidence uses the settings of the epoch of the single
that opened its window.

T is compared with raw times modulo 2^48, like every other time, so it must lie within 2^47 LSB of
the module time when the switch is armed. A T that is more than 2^47 LSB in the past reads as the
future and waits, and such a switch can only be cancelled.

If a single at or above T has already been calibrated when the switch is armed, the switch is late.
It fires at once, ``STATUS`` bit 4 and the late-arm interrupt are set, and the effective cut time is
the raw time of the next single to be calibrated, or the calibration stage's raw-time watermark when
no single is waiting. It is at or above the raw time of every single calibrated with the old tag,
and a later single with the same raw time as the last old one takes the new tag. Otherwise the
effective cut time is T. The effective cut time is shown in
``CUT_TIME_*`` and written into the markers. ``SWITCH_NUMBER`` is captured when the switch is armed.

Every switch sends an epoch-close token down the pipeline after the last event of the old epoch. The
switch is done when list mode has taken the token and written its markers (after their write
responses), and the histogrammer has taken the token behind every earlier increment and, for a new
frame, drained the old frame. ``STATUS`` bit 3 then falls, the switch-done interrupt is raised, and
the new bank is copied into the shadow bank in that same cycle, so a shadow write accepted later
lands on the copy. Arming again before that is refused.

A switch that has not fired can be cancelled by a write of ``SWITCH_CANCEL``. The write holds
``apb_pready_o`` low for two cycles while the calibration stage decides between the cancel and the
firing. The decision is made in the second of these cycles, and a switch that fires in that cycle or
earlier is not cancelled. The outcomes are as follows.

.. list-table::
   :header-rows: 1

   * - state at the decision
     - response
     - effect
   * - armed, not fired
     - OKAY
     - The switch is disarmed. No token, marker or interrupt is produced. The active epoch and table
       bank, both banks, ``CUT_TIME_*`` and ``STATUS`` bit 4 keep their values. ``STATUS`` bits
       2 and 3 read zero from the next access on. The shadow bank and the inactive table bank are writable again,
       and the next ``SWITCH_ARM`` write is accepted.
   * - fired in the decision cycle or earlier, not done
     - SLVERR
     - none. The switch completes normally. ``STATUS`` bit 2 reads zero and bit 3 reads one until
       the switch is done.
   * - nothing armed (idle, or the last switch already done)
     - SLVERR
     - none

A cancelled switch leaves ``SWITCH_TIME_*`` and ``SWITCH_NUMBER`` as written, so the same switch can
be armed again. ``SWITCH_TIME_*`` and ``SWITCH_NUMBER`` are captured at the arm, and can be written
for the next switch while one is armed. A ``SWITCH_ARM`` write in the access right after an accepted
cancel is accepted, and that switch fires and completes like any other.

Interrupts
~~~~~~~~~~

A source sets its bit of ``IRQ_RAW`` in every cycle in which its condition holds, whatever the
enable. A set and a write-one-to-clear in the same cycle leave the bit set, and a level source (ring
level) sets it again after a clear while its condition still holds.

.. list-table::
   :header-rows: 1

   * - bit
     - source
     - set when
   * - 0
     - switch done
     - a switch is done (a cancelled switch sets no bit)
   * - 1
     - frame done
     - the histogrammer has written every increment of a closed frame
   * - 2
     - late arm
     - a switch was late (a single at or above T was already calibrated)
   * - 3
     - ring level
     - the published ring content reaches ``RING_LEVEL``
   * - 4
     - ring full
     - an event record is dropped because the ring is full
   * - 5
     - marker lost
     - a beat holding a marker received an error response
   * - 6
     - AXI error
     - any error response (SLVERR or DECERR)
   * - 7
     - link error
     - a beat of an enabled link is dropped (beats discarded on a disabled link do not count, nor
       do singles discarded when a link is disabled)

Counters
~~~~~~~~

Counters are 32 bits and wrap. A write to ``SNAPSHOT`` copies all of them at once, and the count
registers read the copies. An event counted in the same cycle as the snapshot is not in that
snapshot and appears in the next. Two events in one cycle that belong to one counter are both
counted.

.. list-table:: Global counters
   :header-rows: 1

   * - i
     - counts
   * - 0
     - beats with a reserved kind
   * - 1
     - singles without a time reference
   * - 2
     - bad crystal indexes
   * - 3
     - late singles
   * - 4
     - out-of-order beats and forward jumps
   * - 5
     - singles out of the merge
   * - 6
     - singles outside their energy window
   * - 7
     - singles of dead crystals
   * - 8
     - pile-up singles rejected
   * - 9
     - reorder overflow drops
   * - 10
     - take-all prompt groups over 16 singles
   * - 11
     - take-all delayed groups over 16 singles
   * - 12
     - delayed history lost
   * - 13
     - pairs outside the FOV table
   * - 14
     - pairs outside the radial range
   * - 15
     - pairs outside the span table
   * - 16
     - prompt events accepted
   * - 17
     - delayed events accepted
   * - 18
     - records placed in the ring (events and markers), those of failed writes included
   * - 19
     - event records dropped at a full ring
   * - 20
     - event records lost to write errors
   * - 21
     - histogram increments, saturated ones included
   * - 22
     - histogram saturations
   * - 23
     - histogram increments lost to errors
   * - 24
     - AXI error responses
   * - 25
     - beats discarded on disabled links

Counter 12 follows an exact rule that does not depend on rate, back-pressure or cycle timing.
Number the singles that reach the coincidence sorter (those left after calibration and reorder) in
their stream order. The start of a delayed window is its first delayed member or, for a window with
no member, the first single at or after ``t0 - D``. The window is lost when its start lies more than
448 singles before the last member of its prompt group, that is when ``r - s > 448`` for start
position s and last-member position r (r is the opener's own position in a group of one). A lost
window gives no delayed event and adds one to counter 12 and nothing to counter 11. A window of a
take-all group over 16 singles is never counted here, because the group is counted in counter 10.

List mode
---------

Records are 64 bits, little-endian, four to a 32-byte beat. Record k of a beat sits at byte offset
8k.

.. list-table:: Event record
   :header-rows: 1

   * - bits
     - field
   * - 63:62
     - kind (0 prompt, 1 delayed)
   * - 61
     - lap bit
   * - 60:56
     - TOF bin
   * - 55:41
     - crystal A (global index)
   * - 40:26
     - crystal B
   * - 25:0
     - time of the opening single, calibrated, in ns (time bits 31:6)

.. list-table:: Marker record
   :header-rows: 1

   * - bits
     - field
   * - 63:62
     - kind (2 frame, 3 gate)
   * - 61
     - lap bit
   * - 60
     - late switch
   * - 59:48
     - ``SWITCH_NUMBER``
   * - 47:0
     - effective cut time

Crystals A and B are in the order that the LOR stage gives them, and the TOF bin is measured from A
to B. A switch with the new-frame flag writes a frame marker, a switch with the gate flag writes a
gate marker, and a switch with both writes the frame marker first. Markers sit exactly between the
last event of the old epoch and the first event of the new one. Within an epoch, prompt records
appear in the order of their opening singles, and within one group in the order given in
:doc:`processing`. Delayed records follow the same rule among themselves. The interleaving of prompt
and delayed records is free.

Ring
~~~~

Records are written in sequence into the ring at ``RING_BASE``, of ``RING_SIZE`` bytes, wrapping to
the base. The lap bit starts at zero and flips each time the write position wraps, and every record
carries the lap of its slot. ``RING_WRITE`` holds the lap and offset of the next slot and is moved
only when the B responses of every write before it have returned. Software reads records from
``RING_READ`` up to ``RING_WRITE`` and then writes ``RING_READ``. The ring holds ``RING_SIZE`` bytes
of records, and it is full when the write position is one lap ahead of ``RING_READ`` at the same
offset.

An event record that finds the ring full is dropped, counted, and raises the ring-full interrupt. A
marker is never dropped. It waits for space, and so do the events behind it.

A beat is written once it holds four records, or once its first record has waited ``FLUSH`` cycles,
or right after a marker. A partial beat is written with strobes on its records only, and the next
records fill the rest of the same beat with another write. One beat address can therefore be
written up to four times.

If a write receives an error response, its records are still published. Its event records are
counted as lost. A marker in it sets the marker-lost interrupt, and is not written again, because it
would be out of place. The ring never stops on an error.

AXI usage
~~~~~~~~~

Every transaction is one 32-byte beat (``len`` 0, ``size`` 5, INCR, ``cache`` 0011, ``prot`` 000,
``lock`` 0) at a 32-byte aligned address, so none crosses a 4 KB boundary. List-mode writes use
AWID 0x20, histogram write-backs AWID 0x21, and histogram fills use the line number (0 to 31) as
ARID. W beats follow the order of their AW. Every write response and read response is accepted at
once (``bready`` and ``rready`` are high outside reset). The memory may return responses of
different IDs in any order, as AXI allows. An error response is recorded in ``ERROR_*`` and counted.
List-mode writes are issued in ring order. Reads and writes of the same address are never
outstanding together.

Histogram
---------

The histogram is kept in memory as 16-bit little-endian counters. An event with the histogram enable
of its epoch and kind set adds one to the counter at byte address
``base + 2 * (plane * STRIDE_PLANE + view * STRIDE_VIEW + radial * STRIDE_RADIAL + tof)`` modulo
2^40, where base is the prompt or delayed base of the event's epoch (its bit 0 ignored). A counter at
65,535 stays there and the increment is counted as a saturation. A count reaches memory within the
latency target after its event. Counts of a frame are complete in memory once the frame-done
interrupt of the switch that closed it is raised, and no line of a closed frame stays cached after
that, so software may clear and reuse the buffer. A failed fill or write-back counts the increments
it held as lost. Two consecutive frames must use different buffers, because the lines of the old
frame are invalidated when it closes.

The latency target holds while histogram increments arrive at no more than the rated 40 M/s (R)
and list-mode records at no more than 425 M/s (Rl), and an epoch or frame switch adds no wait of its
own. The sorter evaluates one prompt and one delayed candidate per cycle and passes on at most one
event per cycle. List mode places at most one record per cycle, which is Rl. Faster increments fill
the histogrammer's input and faster records fill the list-mode input. The LOR stage then holds back
the sorter, and once the link FIFOs are full the links are back-pressured. Records and counts wait,
and no event is lost. Back-pressure can still make a single late through stall cycles, as given in
section Time extension and drops on arrival.

Number the accepted events in output order. Let h(p) be the number of histogram increments among the
events before event p, n(p) the number of list-mode records before event p, markers included, plus
one for each switch, and e(p) the time at which the later single of event p is accepted on its link.
Events reach the histogrammer and list mode in output order, so event q is offered no later than any
event behind it would be without back-pressure. The histogrammer takes at least R increments per
second while one is waiting, and list mode places Rl records per second while one is waiting and
the ring has space. Event p is therefore delayed by at most B(p) + Bl(p), where::

   B(p)  = max over q <= p of ( (h(p) - h(q)) / R  - (e(p) - min of e(r) for q <= r <= p) )
   Bl(p) = max over q <= p of ( (n(p) - n(q)) / Rl - (e(p) - min of e(r) for q <= r <= p) )

Its list-mode record is written (its W beat accepted) within S + 500 ns + B(p) + Bl(p) of e(p), and
``RING_WRITE`` covers it one memory latency later, when the write response returns. Its count is in
memory within the bound for an isolated event in *Fuchu-CDU histogrammer*, section Count latency,
plus B(p) + Bl(p).
