Ingress and merge
=================

Each link has its own ingress (``fc_ingress``), which checks every beat on arrival, extends the time
of each single and stores accepted singles in a 128-entry FIFO. The merge (``fc_merge``) joins the
link FIFOs into one stream in raw-time order through a binary tree of ``NumLinks - 1`` nodes
(``fc_merge_node``) and computes M, the latest delivered time over the links. The beat formats,
the drop rules and the meaning of M, S and the floor are given in *Fuchu-CDU interface*, section
Links. This page describes how they are built.

Times are compared modulo 2^48 by the sign of their difference. Every compared time (P, the floor,
M and each watermark) carries a valid bit that reset clears, and an invalid time takes part in no
compare and no maximum.

Ingress
-------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``tvalid_i``, ``tready_o``, ``tdata_i``
     - in, out, in
     - 1, 1, 64
     - AXI4-Stream subordinate, ``tready_o`` a register
   * - ``enable_i``
     - in
     - 1
     - the link's bit of ``LINK_ENABLE``
   * - ``skew_i``
     - in
     - 20
     - skew bound S in LSB
   * - ``latest_i``
     - in
     - ``wmark_t``
     - M from the merge
   * - ``last_arrival_o``
     - out
     - ``wmark_t``
     - P, valid for one cycle after each beat that sets it
   * - ``joined_o``
     - out
     - 1
     - the link takes part in the tree
   * - ``blocked_o``
     - out
     - 1
     - registered, the link ran with ``tvalid_i`` high against a low ``tready_o`` in the previous
       cycle
   * - ``arrival_o``
     - out
     - 1
     - registered, the link ran and accepted a beat in the previous cycle
   * - ``head_valid_o``, ``head_o``, ``head_ready_i``
     - out, out, in
     - 1, ``raw_single_t``, 1
     - FIFO head toward the merge
   * - ``wmark_o``
     - out
     - ``wmark_t``
     - lower bound on every single the link will still deliver
   * - ``stat_o``
     - out
     - ``link_stat_t``
     - outcome pulses

Pipeline
~~~~~~~~

A beat passes four register stages before it can be read from the FIFO. Every check is made before
the FIFO, and heartbeats never reach it. The stage names below are used with a beat accepted in
cycle c, which is in the capture register in cycle c + 1.

.. list-table::
   :header-rows: 1

   * - stage
     - cycle
     - registers
     - work
   * - capture
     - c + 1
     - ``beat_q``
     - the accepted beat
   * - extension
     - c + 1
     - ``check_*_q``, P
     - lag check of P against ``lag_limit_q`` (48-bit compare), beat kind, heartbeat step
       ``h - P`` (48-bit subtract), single step and time extension (37-bit subtract), crystal range,
       forward-jump count, update of P
   * - floor check
     - c + 2
     - ``write_word_q``, ``stat_q``
     - late check against the floor (48-bit compare), outcome pulse
   * - FIFO write
     - c + 3
     - RAM
     - write of the 64-bit ``fifo_word_t`` into ``fc_ram_1r1w`` (128 x 64)
   * - FIFO read
     - 
     - RAM output
     - one-cycle read, issued while at most two entries wait past the RAM
   * - restore
     - 
     - head and two spare entries
     - upper time bits restored from P, crystal index formed from ``LinkIndex``

The three compares of the extension stage run side by side, and each feeds only the outcome mux. The
time extension uses only the low 37 bits of P in its subtract. The upper bits of the extended time
are P[47:37] or their increment, which is computed beside the subtract, so the loop through P holds
one subtract and a mux.

A single accepted in cycle t reaches the head register in cycle t + 6 when the FIFO is empty, and
the FIFO then delivers one single per cycle. The head is a register (``head_o``), so the merge sees
no RAM output path.

The FIFO stores bits 40:0 of the time. On read, the upper seven bits are restored from the current
P as ``{P[47:41], low}``, less 2^41 when the stored low bits exceed P[40:0]. This is exact while
every stored single is at most P and less than 2^41 LSB behind it. A heartbeat that follows a run of
forward jumps moves P by less than 2^40 LSB, and a P that lags M by 2^36 LSB is dropped only long
after its singles have left, so P keeps that distance to every stored single. P keeps its value
while it is invalid, because the restore still reads it.

Flow control
~~~~~~~~~~~~

``tready_o`` is a register. While the link runs, it is high when the RAM entries plus every beat in
the capture, extension and write stages, plus a beat accepted in the current cycle, number at most
127. Beats in flight are counted whether or not they will be stored, so ``tready_o`` can fall one
or two cycles before the RAM holds 128 entries. It is low in reset and high in the first cycle after
reset. A link that does not run in the next cycle accepts every beat.

Outcomes
~~~~~~~~

``stat_o`` carries one-cycle pulses of ``link_stat_t``, three cycles after the beat is accepted.

.. list-table::
   :header-rows: 1

   * - bit
     - pulse
   * - ``accepted``
     - a single was written to the FIFO
   * - ``format``
     - a beat of a reserved kind
   * - ``no_reference``
     - a single on a link without a time reference
   * - ``bad_crystal``
     - a single whose local index has bit 10 set
   * - ``late``
     - a single before the floor
   * - ``out_of_order``
     - a beat before P, or a forward jump of either kind
   * - ``flushed``
     - a stored single discarded after the link stopped running, one per cycle
   * - ``disabled``
     - any beat, single or heartbeat, discarded because the link was not running when it was
       accepted

A beat gives at most one outcome. A ``flushed`` pulse can coincide with the outcome of a beat. A
single that passes the extension stage in the last running cycle is still checked and stored, and
is then flushed.

Floor and watermark
~~~~~~~~~~~~~~~~~~~

The ingress registers M from the merge (``latest_q``) and forms ``M - S`` and ``M - 2^36`` from that
copy in the next cycle. M at the merge output follows the beats of cycle c in cycle c + L + 5, so
both values reach the ingress L + 6 cycles after the beats they include, which is the lag of the
interface rules. Each stage holds one subtract or one compare.

The floor register serves the late check. While the link runs and is not backlogged, it takes
``M - S`` whenever that is later, in every cycle and whatever the FIFO holds. While the link joins
it follows M. The floor register holds F(c) in cycle c + 2, so the backlog of cycle c is formed in
cycle c + 1 (``backlogged``). It is set by ``blocked_q`` and otherwise kept from cycle c - 1
(``backlogged_q``) unless that backlog ended. Both end conditions of cycle c - 1 are ready in cycle
c + 1. ``caught_up`` compares the P written by the beat of cycle c - 1 with the M - S of cycle c - 1,
delayed once more in ``catch_up_q``. ``idle_count_q`` counts the cycles of low ``tvalid_i`` up to
cycle c - 1 and saturates at 16. The compare feeds only the enable of the floor, beside the floor's
own compare.

The watermark the link offers is a separate register (``offer_q``), because a floor raised while
singles are stored can be later than those singles. A candidate ``max(floor, P)`` is registered
each cycle, and the offer takes it when it is later, but only in a cycle in which the link stores
nothing: no single in the floor check or write stage, in the RAM, in a read or in the head. A single
still in the extension stage is not counted, because its time is at least the P in the candidate
and its late check uses a floor at least as late. P never falls while the link runs, so the offer
is a lower bound on every single the link will still store.

``wmark_o`` is the head time while there is a head and the offer otherwise. It is invalid while the
link is not joined or neither value is valid. Between singles the watermark can briefly fall back
from the last head time to the offer, which is still a lower bound, and the merge keeps its output
watermark from falling.

Time reference
~~~~~~~~~~~~~~

P is checked in every running cycle against ``lag_limit_q`` (``M - 2^36``), whether or not a beat
arrives. A P that lags is made invalid and the reference is cleared, before the beat of that cycle
is handled, so a link that stays silent past the 2^47 compare range still takes its next heartbeat.
Because ``last_arrival_o`` is valid only for the cycle after P moves, a stale P never reaches M.

The forward-jump count saturates at 16, where the reference is cleared. A heartbeat then sets P if it
is not before P and less than 2^40 LSB ahead of it (``heartbeat_far`` reads bits 46:40 of the same
subtract as the 2^14 step limit), so P never falls while it is valid.

Link enable
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - state
     - cycles
     - ``joined_o``
     - behaviour
   * - off
     - 
     - 0
     - P and reference cleared, floor and offer invalid, beats discarded, stored singles discarded
       one per cycle
   * - settle
     - 32
     - 0
     - as off, so that M settles without the link
   * - join
     - 32
     - 1
     - floor and offer follow M, watermark is the offer, beats discarded
   * - run
     - 
     - 1
     - normal operation, the first single needs a heartbeat

The settle state starts one cycle after ``enable_i`` rises, and the link runs 65 cycles after it
rises, so its beats are handled from cycle w + 65 for a write completing in cycle w. A link that
stops running starts a quiet count of 128 cycles (``quiet_q``), and leaves off for settle only once
the count is done, which gives d + 194 for a write clearing the bit in cycle d. A full FIFO needs
about 135 cycles to empty, so it is empty before the link joins again (``ingress_join_empty``). The
floor follows M throughout the join state, while the link already takes part in the tree, because
singles of other links can still pass a node on stale subtree information for a few cycles after
the link joins. Each such single was accepted before M was sampled for the last time, so it is never
later than the floor the link starts with. When ``enable_i`` falls, a link returns to off in the
next cycle.

Merge
-----

Ports
~~~~~

Every per-link port is a packed array with link k in element k.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``joined_i``
     - in
     - per link
     - the link takes part in the tree
   * - ``last_arrival_i``, ``blocked_i``, ``arrival_i``
     - in
     - per link
     - from each ingress, for M and the stall advance
   * - ``latest_o``
     - out
     - ``wmark_t``
     - M, a register
   * - ``leaf_valid_i``, ``leaf_i``, ``leaf_ready_o``, ``leaf_wmark_i``
     - in, in, out, in
     - per link
     - link heads and watermarks. ``leaf_ready_o`` depends on the heads and watermarks in the same
       cycle.
   * - ``out_valid_o``, ``out_o``, ``out_ready_i``
     - out, out, in
     - 1, ``raw_single_t``, 1
     - merged stream in raw-time order, valid and data from registers
   * - ``out_wmark_o``
     - out
     - ``wmark_t``
     - lower bound on every single the merge will still emit, a register

Tree
~~~~

Nodes are numbered in heap order. Node 1 is the root, node n has children 2n and 2n + 1, and link k
is leaf ``NumLinks + k``. Each node compares the heads of its two children and pushes the earlier
one into a two-entry output buffer (``fc_skid``). The buffer's ready is a register, so the ready a
node gives its children depends only on its own compare and no ready path crosses a level. A node takes its left head when:

* both children have a head and the right head is not earlier, or
* only the left child has a head and the right subtree has no joined leaf, or
* only the left child has a head and the right lower bound is valid and not earlier.

The right head is taken by the mirror rules, and equal heads leave left first. A single rises one
level per cycle, so it leaves the root ``log2(NumLinks)`` cycles after it reaches its leaf head
(five cycles for 32 links) when the watermarks allow it.

Lower bounds
~~~~~~~~~~~~

Every node registers a lower bound on everything it will still emit, and an active bit that is set
while its subtree has a joined leaf or a buffered single. The bound is the buffered head when the
buffer holds one, because the buffer is in time order and never later than anything below it.
Otherwise it is the earlier of the two child bounds, leaving out a child that is not active. The
bound is invalid when an active child bound is invalid. For a leaf the bound is ``wmark_o`` and the
active bit is ``joined_o``.

``out_wmark_o`` takes the root bound whenever it is valid and later than its current value, so it
never falls even though a leaf watermark can. It lags the leaves by ``log2(NumLinks) + 1`` cycles,
which only costs latency.

M
~

The maximum over the valid ``last_arrival_i`` values is a pipelined tree of registers, one compare
and one mux per level, followed by one stage that also forms ``peak - 150``. Each value is valid for
one cycle, so the tree gives the latest new P of a cycle. M is then updated in one cycle from three
results made side by side:

.. list-table::
   :header-rows: 1

   * - condition
     - new M
   * - M invalid
     - the peak, valid or not
   * - stall
     - the peak when it is later than M + 150, otherwise M + 150
   * - otherwise
     - the peak when it is later than M, otherwise M

A stall is a cycle in which no link had ``arrival_i`` and at least one link had ``blocked_i``. The
stall bit passes ``log2(NumLinks) + 3`` registers, so that it meets the peak of the P values set by
beats accepted in the same cycle at the ports. M never falls and stays valid once valid. It follows
the values on ``last_arrival_i`` after ``log2(NumLinks) + 3`` cycles, and the beats at the link
ports after ``log2(NumLinks) + 5``.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - name
     - checks
   * - ``merge_out_order``
     - each output single is not before the previous one
   * - ``merge_out_above_wmark``
     - each output single is not before ``out_wmark_o``
   * - ``merge_wmark_monotone``, ``merge_latest_monotone``
     - ``out_wmark_o`` and M never fall or lose their valid bit
   * - ``merge_leaf_joined``
     - no ready to a link that is not joined
   * - ``node_left_order``, ``node_right_order``
     - a node takes the earlier head, left on a tie
   * - ``ingress_fifo_no_overflow``, ``ingress_fifo_no_underflow``, ``ingress_spare_room``
     - RAM and spare entries never overflow or underflow
   * - ``ingress_tready_reset``
     - ``tready_o`` is low in reset
   * - ``ingress_head_held``, ``ingress_head_stable``, ``*_out_held``, ``*_out_stable``
     - valid is held and payload is stable until ready (the ingress head only while running)
   * - ``ingress_floor_monotone``, ``ingress_accept_above_floor``
     - the floor never falls while running, and no single is stored below it
   * - ``ingress_offer_monotone``, ``ingress_accept_above_offer``
     - the offer never falls while running, and no single is stored below it
   * - ``ingress_join_empty``
     - the link stores nothing when it joins
   * - ``ingress_wmark_at_head``
     - the watermark equals the head time while there is a head

Cover points
------------

.. list-table::
   :header-rows: 1

   * - name
     - covers
   * - ``cov_ingress_silent_floor``
     - the floor of a silent link rises from M - S past its P
   * - ``cov_ingress_format``, ``cov_ingress_no_reference``, ``cov_ingress_bad_crystal``,
       ``cov_ingress_late``
     - a beat dropped for that reason
   * - ``cov_ingress_backward``
     - a beat before P
   * - ``cov_ingress_single_jump``, ``cov_ingress_heartbeat_jump``
     - a forward jump of a single or of a heartbeat
   * - ``cov_ingress_jump_limit``
     - the 16th forward jump clears the reference
   * - ``cov_ingress_far_jump``
     - a heartbeat 2^40 LSB or more ahead after the 16th forward jump
   * - ``cov_ingress_lag_lost``, ``cov_ingress_lag_lost_silent``
     - P falls more than 2^36 LSB behind M in a cycle with a beat, and in one without
   * - ``cov_ingress_backlog_caught_up``, ``cov_ingress_backlog_idle``
     - a backlog ends when the link catches up with M - S, and after 16 cycles of low ``tvalid_i``
   * - ``cov_ingress_join``, ``cov_ingress_join_held``
     - a link starts running, and an enabled link waits for its quiet count
   * - ``cov_merge_stall_advance``
     - M advances by a stall

The link bench hits every cover point (measured with ``--coverage-user`` and its ``--coverage=``
option on seeds 1, 2, 3, the run past 2^36 and the directed runs).

Unit testbench
--------------

``dv/unit/merge/run.sh`` builds two benches into ``build/merge/``, or into the folder given as its
argument, and runs them on fixed seeds with assertions on and a random initial state. It exits with
a non-zero status on any failure.

The merge bench drives ``fc_merge`` alone, with ``NumLinks`` of 2, 4 and 32. Its C++ harness models
each link as the merge sees it: a small FIFO of varying depth, the floor raised from M - S unless the
link is backlogged, a backlog that ends with a cycle without a beat, an offer that moves only while
the leaf is empty, arrivals, blocking and heartbeats. Links have random skews, random gaps, coarse
times that give ties across links, silent spells, links that never join and links that are disabled
and enabled again. The output is back-pressured at random and held for long spells, so that every
link blocks and M advances by stalls. Further runs start just below the 2^48 wrap and above 2^47,
reset the merge in mid-traffic with a head offered in the first cycle after the reset, and keep every
link busy with the output always ready.

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - order
     - each output single is not before the previous one
   * - nothing lost or duplicated
     - each link's singles leave exactly once and in the order they were handed over, and all of
       them leave once the links only send heartbeats
   * - watermark
     - ``out_wmark_o`` never falls, and no later output single is before it
   * - M
     - equals in every cycle the value computed by the rule above from the inputs
       ``log2(NumLinks) + 3`` cycles earlier, stall advance included
   * - reset
     - no output, watermark or M is valid in reset
   * - rate
     - with every link busy, at least 98 singles leave per 100 cycles

The link bench (``tb_links``) joins ``NumLinks`` ingresses to the merge, with 4 and 32 links, and
checks every outcome pulse and M against the rules of *Fuchu-CDU interface*, section Time extension
and drops on arrival, computed from the link ports alone. Its modules send heartbeats and singles
with random skews up to 1.5 S, beats of a reserved kind, bad crystals, singles behind P, forward
jumps of both kinds and, rarely, real jumps of their module time. Links are enabled and disabled at
random, and the output is held for long spells, so that links are backlogged and stall cycles occur.
One run moves a module time ahead by more than 2^36 LSB, so that the other links lose their
reference by lag.

Directed runs at S = 2 us use clean traffic at 42.5 Mcps per link, with modules that queue their
beats while ``tready_o`` is low. Each run also checks that the singles of every link leave the merge
in the order and with the times they were accepted.

.. list-table::
   :header-rows: 1

   * - option
     - case
     - check
   * - ``--hold-bubble``
     - link 0 lags by 1.9 us, the output is held for 4 us, and the link that filled first drops
       ``tvalid_i`` for one cycle three times while it drains
     - no single is late
   * - ``--filler``
     - link 0 keeps ``tvalid_i`` high with heartbeats, is held off once, then slows until it lags
       by 3 us
     - its singles are late, and every single leaves before M passes it by more than S + 2^14 LSB
   * - ``--stored-jump``
     - link 0 holds 70 or more singles behind the lagging links when its module time jumps by
       2^41 + 2^35 LSB
     - the stored singles leave with their own times
   * - ``--silent-wrap``
     - link 0 is silent while link 1 moves ahead by 130 real jumps of just under 2^40 LSB, more
       than 2^47 + 2^40 LSB in all
     - the first heartbeat of link 0 afterwards sets P
   * - ``--heartbeat-gap``
     - a heartbeat-only link at exactly 64 ns, with one beat of a reserved kind
     - exactly one beat is dropped
