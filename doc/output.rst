LOR addressing, list mode and AXI manager
=========================================

Events leave the coincidence sorter as crystal pairs. ``fc_lor`` turns each pair into a line of
response with its TOF bin and splits the stream into a list-mode channel and a histogram channel.
``fc_listmode`` packs the list-mode channel into 64-bit records and writes them to the memory ring.
``fc_axi_mux`` shares the AXI4 write channels between list mode and the histogrammer and routes the
responses. The arithmetic is given in *Fuchu-CDU processing*, section LOR and TOF, and the record
formats, the ring and the AXI rules in *Fuchu-CDU interface*, sections List mode, Ring and AXI
usage. This page describes how the three units are built.

LOR and TOF stage
-----------------

``fc_lor`` is a six-stage pipeline that takes one event per cycle and never stalls. Every item
reads the bank of its own ``epoch`` tag in each stage, so items of both epochs can be in the
pipeline together. The scalar settings arrive as ``lor_bank_t [1:0]`` (enables, radial half, TOF
half range, reciprocal and bin count). The span table of
both banks is held in ``fc_lor_span``, inside ``fc_lor``, and written, copied and read over the
table bus, as described in *Coincidence sorter*, section FOV table. Its ``Entries`` parameter
(``LorSpanEntries`` of ``fc_cdu``, default 127) exists only for layout at reduced size. A smaller
table holds the span indexes below its size. A higher index reads as an invalid entry, so the
event is counted as outside the span table, and a bus access to such an entry reads zero and
writes nothing.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - first orientation by the key ``{transaxial, ring}``, ``ta + tb``, ``|tb - ta|``, list and
       histogram enables of the epoch
   * - 2
     - wrap when the sum is 512 or more, view, final sign of ``dt``
   * - 3
     - ``diff + h - 256``, span index ``rb - ra + 63``, ``ra + rb``, ``dt + TOF_HALF``
   * - 4
     - radial range check, span table lookup, negative TOF offset forced to 0
   * - 5
     - plane, the two 13 x 8 partial products of the reciprocal multiply, TOF bin limit
   * - 6
     - sum of the partial products, shifted by 16

The clamp to ``TOF_BINS - 1`` is made on the way into the output queues. A ``TOF_BINS`` of 0 is
taken as 1, and a value above 32 is taken as 32. A radial reject takes precedence over a span
reject, and each event is counted by at most one of ``count_radial_o``, ``count_ring_o``,
``count_prompt_o`` and ``count_delayed_o``, one cycle after it leaves stage 6. An event is counted
as accepted whatever its enables say. An accepted event without either enable is consumed there.

Each output channel has its own 16-entry queue (``fc_fifo``). Every accepted item holds one credit in
each queue until it is written into that queue or dropped, and ``in_ready_o`` is a register that is
high while both credit counts are below 16. The pipeline therefore needs no stall signal, and a
full histogram queue holds the list channel back only once the credits run out. The latency from
the input handshake to the head of a queue is 7 cycles.

A token passes through the pipeline without orientation and is written to both queues with its
crystals, ``open_time``, ``flags`` and ``late`` unchanged. Its ``to_list`` and ``to_hist`` are set,
and its addressing fields are zero.

List mode
---------

Placement
~~~~~~~~~

Items from ``fc_lor`` enter a two-entry input queue. One placement stage takes the head of that
queue and places at most one record per cycle into a beat buffer of four 64-bit slots. The slot of a
record is bits 4:3 of its ring offset, so a record always lands at the byte offset it has in memory.

The write position is a lap bit and a byte offset. The ring is full when the position is one lap
ahead of ``RING_READ`` at the same offset, which is one equality compare against the software
pointer and needs no subtraction. An event that finds the ring full is dropped in the same cycle
and counted, and ``irq_full_o`` is raised with the count. A marker that finds the ring full stays at
the head of the queue, so the events behind it wait with it.

A token is handled over one cycle per marker plus one: a frame marker when ``flags.new_frame`` is
set, a gate marker when ``flags.gate`` is set, then a flush that closes the beat buffer. Markers take
``SWITCH_NUMBER`` at placement, and the token's cut time and late flag.

A beat is closed and handed on when any of the following holds:

* a record is placed in slot 3 (this includes the last slot of the ring, because the ring size is a
  multiple of 32 bytes),
* the first record in the buffer has waited ``FLUSH`` cycles (0 is taken as 1),
* a token reaches its flush step and the buffer holds records.

A closed beat carries strobes for the slots it filled. Unfilled lanes are written as zero with their
strobes low. After a partial beat, the next record goes to the following slot of the same beat
address, which is written again with only its own strobes.

Writes and publication
~~~~~~~~~~~~~~~~~~~~~~

A closed beat goes into a two-entry issue queue, whose head drives AW and W at once. Either
handshake may complete first, and the entry leaves when both have. At the same time the beat's
response record (end position, number of event records, marker flags, address) goes into a
64-entry outstanding queue held in a RAM (``fc_ram_1r1w``). Placement stops for the cycle whenever
either queue is full, so at most 64 list-mode writes are in flight.

The RAM is read in every cycle at the entry that will be at the head in the next cycle, which lets
a response be taken in every cycle. A record written to that same entry in the same cycle reads
back as the old word, and correctly one cycle later. This needs no bypass, because the beat of that
record cannot reach the memory and be answered in the cycle after it closed.

With a memory latency of 128 cycles (300 ns) and up to 24 cycles of jitter, a write spends about
150 cycles in the outstanding queue, because responses on one ID return in order and a late one
holds back those behind it. Full beats then allow about 1.7 records per cycle. Placement, at one
record per cycle (425 M records/s), is the limit of list mode. A take-all scan at 380 Mcps with a
4 ns window produces 0.82 to 0.87 records per cycle on average and up to 0.96 over 1,000 cycles.

Every list-mode write uses ``ListModeId``, so B responses return in issue order. Each response
pops the outstanding queue and sets ``write_lap_o`` and ``write_offset_o`` to the end position of
that write, which is the position after its last record. The published pointer therefore never
covers a record whose write has not been answered.

.. list-table:: Response outcome
   :header-rows: 1

   * - response
     - result
   * - OKAY or EXOKAY
     - pointer published
   * - SLVERR or DECERR
     - pointer published, event records of the write added to ``count_lost_o``, ``irq_marker_lost_o``
       when the write held a marker, ``error_o`` for one cycle with the write address, the ID and
       the response
   * - any, on the write holding the last marker of a token
     - ``released_o`` pulses

A token with neither flag releases when it leaves the input queue. Two releases that fall in one
cycle are issued on consecutive cycles.

``irq_level_o`` is computed from the published pointer and ``RING_READ`` over three register stages
(difference, lap correction, compare), so it follows the pointers three cycles later. It is high
while the published content is at least ``RING_LEVEL``, and never when ``RING_LEVEL`` is 0.

Ring restart and unusable rings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A change of ``RING_BASE`` or ``RING_SIZE`` restarts the ring one cycle after it is seen. Nothing is
placed in that cycle, and the write position, the published pointer and the beat buffer are cleared.
Responses to writes issued before the restart still count their errors, but they are not published.
The number of writes outstanding at the restart is kept, and because responses return in issue
order, exactly that many responses are passed over, however many restarts follow before they
return.
Note that rewriting ``RING_SIZE`` with its current value clears ``RING_READ`` in the register block
and is not seen here, so software must change the base or the size to restart the ring.

A ring smaller than 64 bytes is treated as unusable. Events are then dropped and counted as at a
full ring, and markers are skipped with an immediate release, so a switch can still complete.

AXI manager
-----------

``fc_axi_mux`` has a registered output on every top-level channel.

.. list-table::
   :header-rows: 1

   * - channel
     - path
     - latency
   * - AW
     - skid per source, round-robin grant, output skid
     - 2 cycles
   * - W
     - source selected by the order queue, output skid
     - 1 cycle
   * - AR
     - output skid
     - 1 cycle
   * - B
     - register, routed by ``bid``
     - 1 cycle
   * - R
     - register, to the histogrammer
     - 1 cycle

The AW grant alternates between the two sources when both are waiting. Each grant pushes its source
into an eight-entry order queue, and W beats are taken only from the source at the head of that
queue, so W follows AW order. A source may present W before its AW is granted, and its ``w_ready``
stays low until then. A source must not hold back the W beat of a granted address until a later
address is accepted, because at most eight granted addresses can wait for their data. Every ready
toward the sources depends on registers only.

B responses with ``ListModeId`` go to list mode and those with ``HistWriteId`` to the histogrammer.
R responses go to the histogrammer. ``bready`` and ``rready`` are high from the first cycle after
reset, and the units must accept every response in the cycle it is offered.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - unit
     - property
   * - all three
     - valid held and payload stable until ready on every stream and AXI channel
   * - ``fc_lor``
     - queue writes only with a credit, list items have ``to_list``, histogram items have
       ``to_hist``, tokens reach both queues
   * - ``fc_listmode``
     - the write position stays inside the ring and at most ``RING_SIZE`` ahead of ``RING_READ``,
       the published pointer never passes the write position, every B response has an outstanding
       write, at most 64 writes are outstanding, AW addresses are 32-byte aligned, a waiting
       marker is never popped
   * - ``fc_axi_mux``
     - W taken only from the source at the head of the order queue, per-source pending counts
       match the queue, B IDs are one of the two write IDs, R IDs are below 32, the units are
       ready for every response

Cover points
------------

The cover points below were read from a top-level testbench build with Verilator user coverage,
running the named tests on their regression seeds.

.. list-table::
   :header-rows: 1

   * - cover
     - case
     - reached by
   * - ``cov_list_full_drop``
     - an event dropped at a full ring
     - ``ring_full``
   * - ``cov_list_marker_waits``
     - a marker waiting for ring space
     - ``ring_full``
   * - ``cov_list_slverr``, ``cov_list_decerr``
     - a list-mode write answered with SLVERR or DECERR
     - ``axi_errors``, ``errors_axi``
   * - ``cov_list_marker_lost``
     - a marker in a write that failed
     - ``errors_axi``
   * - ``cov_mux_fill_slverr``, ``cov_mux_fill_decerr``
     - a histogram fill answered with SLVERR or DECERR
     - ``errors_axi``
   * - ``cov_mux_writeback_slverr``, ``cov_mux_writeback_decerr``
     - a histogram write-back answered with SLVERR or DECERR
     - ``errors_axi``
