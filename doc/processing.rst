Processing
==========

Singles pass through one pipeline: ingress on each link, a merge into one stream in raw-time order,
calibration, a reorder into calibrated-time order, the coincidence sorter, LOR and TOF addressing,
and the two outputs. This page gives the arithmetic of each step exactly enough to compute every
record, count and counter from the singles that enter. Times are 48-bit counts of 15.625 ps, and
``a < b`` between times means that the 48-bit difference ``a - b`` is negative.

Crystals
--------

For global crystal index c, the link (module) is ``c[14:10]``, the ring is ``c[9:4]`` (0 to 63) and
the transaxial crystal is ``16 * c[14:10] + c[3:0]`` (0 to 511).

Merge
-----

The merge releases singles in raw-time order. Singles with equal raw times may leave in either
order. Every single that is accepted at a link leaves the merge exactly once.

Calibration
-----------

Each single uses the calibration entry of its crystal in the table bank of its epoch, and the bank
registers of its epoch. The epoch is decided by its raw time as given in :doc:`interface`.

* Calibrated time: ``raw time + time_offset`` (sign-extended, modulo 2^48).
* Calibrated energy: ``E = ((raw_energy * gain) >> 12) + energy_offset``, with the product unsigned
  and the sum signed, then clamped to 0 to 4095.
* The single is dropped and counted by the first rule that applies: the dead bit is set, pile-up
  reject is on in its epoch and the pile-up flag is set, E is below ``energy_lower`` or above
  ``energy_upper``.

Reorder
-------

Singles leave the calibration stage in the total order used everywhere downstream: calibrated time,
then global crystal index. A single is held until no later single can precede it, which is when its
calibrated time is below the raw-time watermark minus 4 ns (256 LSB). The buffer holds 16 singles.
When it is full it releases its earliest entry, and a later single that would precede an entry
already released is dropped and counted as a reorder overflow. This can only happen when more than
16 singles fall within 8 ns.

The switch token of an epoch switch takes its place in this order at its effective cut time minus
4 ns, ahead of any single with that calibrated time, so the sorter sees it before any single of the
new epoch.

Prompt window
-------------

Windows are non-paralyzable and half-open. The first single not inside an open window opens a window
``[t0, t0 + W)`` with the W of its own epoch, and every later single with a calibrated time before
``t0 + W`` joins the group. A single exactly W after the opener is outside and opens the next
window. Members are numbered in stream order, the opener being member 0.

* A group of one single gives no prompt event.
* A group of two gives the pair (member 0, member 1) under every policy.
* A group of three or more is a multiple and goes to the policy of the opener's epoch.

.. list-table::
   :header-rows: 1

   * - policy
     - prompt events of a multiple
   * - take all
     - every pair (i, j) with i < j, in order of i and then j. A group of more than 16 singles is
       discarded with its delayed events and counted once.
   * - kill all
     - none
   * - highest energy
     - the pair of the two highest calibrated energies, in stream order. Of equal energies the
       earlier single in stream order wins.

A prompt event carries crystal A = member i, crystal B = member j, and ``dt = t_j - t_i``.

Delayed window
--------------

For an opener at t0 with delay D of its epoch, a single s of the stream is a delayed member of the
opener's window when ``t0 - D <= t_s < t0 - D + W``. Every group, including a group of one single,
has a delayed window. D must be at least W. Delayed members are numbered in stream order.

.. list-table::
   :header-rows: 1

   * - policy
     - delayed events
   * - take all
     - for each delayed member d in order: (opener, d), then (m, d) for every prompt member m other
       than the opener with ``t_m < t_d + D``, in member order. A window of more than 16 delayed
       members gives no delayed event and is counted.
   * - kill all
     - (opener, d) when the window holds exactly one delayed member d
   * - highest energy
     - (opener, d) for the delayed member of highest calibrated energy, the earlier one of equal
       energies

A delayed event carries crystal A = the group member, crystal B = the delayed member, and
``dt = (t_d + D) - t_a``. Delayed members are found in a history of past singles, and a window that
starts too far back in the stream is lost, by the exact rule of *Fuchu-CDU interface*, section
Counters. A lost window gives no delayed event. A take-all prompt group over 16 singles is counted
only as a prompt overflow.

Every prompt and delayed candidate is checked against the FOV table of the opener's epoch: the
pair is accepted when bit ``max(ma, mb)`` of ``FOV[min(ma, mb)]`` is set, where ma and mb are the
modules of the two crystals. A rejected candidate is counted.

Every event carries the calibrated time of its opener and the opener's epoch. A switch token
neither opens nor closes a window.

LOR and TOF
-----------

Each event is addressed with the bank of its epoch. With ta, tb the transaxial crystals and ra, rb
the rings of crystals A and B:

#. If ``ta > tb``, or ``ta == tb`` and ``ra > rb``, swap A and B and negate dt.
#. Let ``sum = ta + tb`` and ``diff = tb - ta``. If sum is 512 or more, subtract 512 from sum, set
   ``diff = 512 - diff``, swap A and B and negate dt.
#. ``view = sum >> 1`` (0 to 255).
#. ``radial = diff + h - 256`` with h from ``RADIAL``. The event is dropped as out of radial range
   when ``ta == tb``, or radial is below 0 or at least 2h.
#. ``k = rb - ra + 63`` with the rings of the oriented pair. The event is dropped as out of the span
   table when ``SPAN[k]`` is not valid. Otherwise ``segment = SPAN[k].segment`` and
   ``plane = (SPAN[k].plane_base + ra + rb) mod 2^13``.
#. ``x = dt + TOF_HALF``. The TOF bin is 0 when x is negative and otherwise
   ``min((x * TOF_RECIP) >> 16, TOF_BINS - 1)``.

The oriented crystals and the TOF bin go into the event record. An event that passes is counted as
a prompt or a delayed event accepted, and goes to list mode and to the histogram as the four enables
of its epoch say.

Epoch close
-----------

When a switch fires, the sorter holds every group opened by a single of the new epoch until no
group of the old epoch can still gain a member, which is when its input watermark passes the
effective cut time plus 4 ns plus the old W. It then emits every remaining old-epoch event, an
epoch-close token, and the held groups. The token carries the switch flags and the effective cut
time. List mode writes the markers when the token arrives, and the histogrammer drains the old frame
on it.
