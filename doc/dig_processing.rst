Digitizer processing
====================

Each channel turns its samples into records, the interpolation turns records into singles, and the
sort and the merge put the singles of the digitizer and of its cascade input into one time-ordered
stream. This page gives the arithmetic of every step exactly enough to compute every single and
count from the samples driven. The ports, registers and timing are given in :doc:`dig_interface`.

Samples are numbered by the cycle in which they are taken, so x[n] is the sample of cycle n and T(n)
its time. All arithmetic is on integers of the widths given, without rounding unless stated.
``>>`` on a signed value is an arithmetic shift (it rounds toward minus infinity). The settings are
written by their register field names, with the value that applies to the sample in question.

Channel
-------

Every channel processes every sample. A channel is active for sample n when ``ENABLE`` and its
channel enable apply to sample n. Only an active channel starts pulses. After reset the delay lines
hold zeros, as if every earlier sample had s = 0, c = 0 and p below any threshold.

A channel keeps no time of its own. While it processes sample n, it counts every time it uses back
from the time of that sample, so the time of an earlier sample j is

   T(j) = T(n) - 256 (n - j), modulo 2^48,

whatever the counter held in cycle j. A crossing that lies before a time load therefore gets a time
just below ``TIME_LOAD``, in the new base, as do the channel's watermark and its pulses in progress.

Baseline
~~~~~~~~

The baseline B[n] is a 12-bit value. With baseline shift k = 0, or while the channel enable is
clear, B[n] = ``BASELINE`` and the 20-bit accumulator is set to a[n + 1] = 256 ``BASELINE``.
Otherwise the baseline is tracked:

   B[n] = (a[n] + 128) >> 8

   a[n + 1] = a[n] + ((256 x[n] - a[n]) >> k), when the channel is idle and armed at sample n and
   s[n] < ``THRESHOLD``

   a[n + 1] = a[n], otherwise

The channel is idle at sample n when no pulse was in progress before the rules of sample n apply
(see Pulses), so the sample at which a pulse completes is not idle. The accumulator stays
between its old value and 256 x[n], so B never leaves 0 to 4095. A rounded value always lies within
one LSB of a constant input for k up to 7. Tracking starts from ``BASELINE`` when it is switched on.

The baseline-corrected signal is the 13-bit signed s[n] = x[n] - B[n].

Trigger and re-arm
~~~~~~~~~~~~~~~~~~

The leading-edge trigger fires at sample n when the channel is active, armed at sample n and s[n] >=
``THRESHOLD``. It then disarms. A disarmed channel re-arms once s has stayed below the re-arm level
``THRESHOLD - HYSTERESIS``, taken as a signed value, for H + 1 samples in a row, with H =
``REARM_HOLD`` (0 to 3). With H = 0 a single sample below the level re-arms. The photoelectron noise
on a pulse's tail near the threshold (about 10 counts RMS at 50 counts for a 511 keV pulse) can then
cross a hysteresis of 16 within a sample or two and fire the trigger again on the same pulse, and
about 1 % of isolated pulses are flagged that way. H = 3 removes these re-triggers. The channel
counts the samples below the re-arm level in a 3-bit count b, which runs whether or not the channel
is active:

* b[n] = min(b[n - 1] + 1, 4), if s[n] < ``THRESHOLD - HYSTERESIS``,
* b[n] = 0, otherwise.

The armed state after sample n is:

* armed, if the channel is not active for sample n,
* disarmed, if the trigger fires at sample n,
* armed, if b[n] > H,
* unchanged, otherwise.

The channel is armed and b is 0 after reset.

Timing and pile-up signals
~~~~~~~~~~~~~~~~~~~~~~~~~~

The constant-fraction signal is the 18-bit signed

   c[n] = 16 s[n - D] - F s[n]

with D and F from ``CFD``. A pulse drives c well below zero on its rise, before its own crossing,
while the baseline noise moves c by a few tens of counts either way. The arming level
``CFD_ARM`` (A, unsigned) is the depth that c must reach before a rise through zero is taken as a
crossing (see Completion). The pile-up differentiator is the 14-bit signed p[n] = s[n] - s[n - E].
It has its own short delay E, because with the CFD delay it would stay high for D samples after
every edge and hide a second pulse.

A pile-up edge is a rise of p by at least the ``PILEUP`` threshold above a valley that follows the
lowest value of p since it last peaked, so that a second pulse is seen while p is still high from
the first one or on its falling tail. A negative valley relaxes toward zero by an eighth in every
sample, faster than the 9.5 % per sample of a 40 ns tail, so the slow recovery of a pulse's own tail
makes no edge. The detector keeps a 14-bit signed valley v and a phase, rising or falling. For each sample n:

* While the channel is not active, the detector is falling and v[n] = p[n].
* Falling, the relaxed valley is the 14-bit signed u = v[n - 1] - (v[n - 1] >> 3) when v[n - 1] is
  negative, and u = v[n - 1] otherwise, so a valley on a pulse's own rise stays put. A pile-up edge
  is at sample n when the 15-bit signed p[n] - u >= ``PILEUP``, and the detector then turns rising
  with v[n] = p[n]. Without an edge, v[n] = min(p[n], u).
* Rising, v[n] = p[n]. The detector turns falling at the first sample with p[n] < p[n - 1], and no
  edge can be at that sample.

After reset the detector is falling with v = 0.

Pulses
~~~~~~

A pulse starts at its trigger sample t. With G = ``GATE``, R = ``PRE`` and I = ``INSPECT``, its gate
is the samples t - R to g = t - R + G - 1, which includes t because R < G. The pulse is in progress
at the samples after t until it completes, at sample t + I + 3 at the latest. The three samples
beyond I cover the later trigger of a small second pulse. A large pulse triggers in the first or
second sample after its onset, and a pulse of twice the threshold as late as the third, so a pair
whose onsets are I samples apart is still inspected as one. The channel handles one pulse at
a time. For each sample n at which the channel is active, the rules below apply in order.

#. A pulse in progress whose sample t + I + 3 is n completes, and no pulse is then in progress.
#. With no pulse in progress, a pulse starts at t = n if the trigger fires at n, or if a pile-up
   edge is at n while the channel is disarmed. It is flagged as sitting on a tail if s[n - 4] >=
   ``THRESHOLD - HYSTERESIS``, because a sample that far before the trigger is normally on the
   baseline.
#. A pulse in progress with n <= g (inside its gate) that sees a pile-up edge at n, or a trigger
   firing at n, with n - t > 2, is flagged, and the edge is counted as a pile-up loss. The second
   pulse makes no record.
#. A pulse in progress with n > g (after its gate) and n - t > 2 is flagged and completes at n if
   the trigger fires at n, or if a pile-up edge or a tail edge is at n. A new pulse, also flagged,
   starts at t = n.

A tail edge is at sample n when a pulse is in progress, n > h with h the later of g and t + 4, the
channel is disarmed at sample n and

   s[n] - s_low[n] >= ``THRESHOLD``,

where s_low[n] is the lowest s of the samples h to n - 1 (a 13-bit signed value). A tail that only
decays stays near its own minimum, but a second pulse too small to raise p by ``PILEUP`` still lifts
s by its amplitude. Without this edge such a pulse, which cannot fire the disarmed trigger, would
leave neither a record nor a count. The minimum starts no earlier than t + 4, where the shape check
also takes a pulse to have peaked, because a gate that ends on the pulse's own rise would otherwise
turn that rise into a tail edge.

Pile-up edges and triggers in the two samples after the trigger are ignored, because they belong
to the pulse's own rise. A trigger inside the gate, which needs the first pulse to have fallen below
the re-arm level, counts like a pile-up edge and does not start a pulse. After the gate the trigger
is often still disarmed by the first pulse's tail, and rule 4 then lets the pile-up edge or the tail
edge start the second pulse's own record, with its own window and gate. A pulse that starts I + 3 or
more samples after the first one's trigger is not flagged by these rules, though it may sit on the
tail (rule 2).

The crossing window of a pulse starts at w = t - 3. For a pulse started by rule 4 it starts at the
later of t - 3 and m1 + 1, where m1 is the crossing of the pulse that rule 4 completed, so the second
pulse never takes the first one's crossing. If the completed pulse had no crossing, w = t - 3.

.. list-table:: Second edge or trigger at sample t2 after a pulse starts at t
   :header-rows: 1

   * - t2
     - first pulse
     - second pulse
   * - t + 1 or t + 2
     - not affected
     - ignored
   * - t + 3 to g
     - flagged
     - no record, counted as a pile-up loss
   * - g + 1 to t + I + 2, and t + 3 at the earliest
     - flagged, completes at t2
     - starts at t2, flagged
   * - t + I + 3 and later
     - complete
     - starts at t2 on the trigger, or on a pile-up edge while disarmed, and is flagged only if on
       a tail

Each started pulse counts a trigger. Clearing the channel enable or ``ENABLE`` abandons a pulse in
progress without a record or a count.

Shape check
~~~~~~~~~~~

The edge rule cannot see a second pulse that arrives while the first is still near its peak,
because the first pulse's differentiator then falls faster than the second one raises it. Such a
pulse still adds its charge to the gate, so a pulse that completes by rule 1 without a flag, and is
not saturated, is flagged when its energy sum is too large for its peak. A saturated pulse is left
out because clipping lowers its peak far more than its sum. With the energy sum S (see below), the
peak

   P = max(s[t], s[t + 1], s[t + 2], s[t + 3], s[t + 4]),

R = ``SHAPE_RATIO`` and M = ``SHAPE_MARGIN``, both unsigned, the pulse is flagged if R is not zero
and

   16 S > R P + 16 M.

Both sides are computed exactly as signed values (24 bits suffice, with S of 19 bits, P of 13 bits
and R of 9 bits). R is set near the ratio of the energy sum to the peak of an isolated pulse, in
sixteenths, and M covers the spread of that ratio, which is larger in small pulses. The check uses the R and M that apply to the sample at which the pulse completes. A pulse
that completes by rule 4 is already flagged, and the check does not apply to it.

Recommended settings
~~~~~~~~~~~~~~~~~~~~

The pile-up settings depend on the pulse shape and the photoelectron statistics of the detector.
The values below are recommended for a pulse of 8 ns rise (10 to 90 %) and 40 ns decay with about
8 photoelectrons per keV and 2000 counts at 511 keV, with a threshold of 64 counts, ``GATE`` of 32
and ``PRE`` of 2. A lower ``PILEUP``, ratio or margin flags more pairs, and also more isolated
pulses through the photoelectron noise of their own decay.

.. list-table::
   :header-rows: 1

   * - setting
     - value
   * - E
     - 2
   * - ``REARM_HOLD``
     - 3
   * - ``PILEUP`` threshold
     - 256
   * - ``SHAPE_RATIO``
     - 206 (12.875)
   * - ``SHAPE_MARGIN``
     - 1000
   * - F
     - 8, at any D
   * - ``CFD_ARM``
     - 256

E of 2 spans the whole rise of the pulse in one difference, so the edge of a small second pulse is
about twice as high as with E of 1 for little more noise.

The noise of s on the baseline (about 2.5 counts RMS in the testbench's detector model, slow drift
included) gives c a noise of about 30 counts RMS at F of 8, so ``CFD_ARM`` of 256 lies eight times
that below zero. On its rise a pulse of the reference shape at the threshold takes c to about -120
at D of 1 and below -320 at D of 2 or more, at any sample phase, and a pulse at twice the threshold
to about -240 and below -640. At D of 2 or more every pulse that triggers therefore reaches
``CFD_ARM`` of 256. At D of 1 a pulse below about twice the threshold does not, and counts as a
trigger without a crossing. A level of 128 keeps those pulses, but in the sweep below with
``--arm 128`` the noise armed the search before one pulse at D of 2 and one at D of 6, of 64,000 at
each D, and they were timed 19 and 38 ns early. With A of 0, c changes
sign on the baseline noise in the samples before the pulse, and most singles are timed one or two
samples early.

The table gives the reference model's results at these settings for F of 8, D of 1 to 8 and E of 1
and 2, measured by ``make pileup-sweep SWEEP="--isolated 64000"`` (seed 1, 64,000 isolated pulses
of the source spectrum and 1,000 pairs a point, the fine-time table at its identity). The column
for A of 0 adds ``--arm 0``. A pair counts as detected when the first pulse's single is flagged or
its window counts a pile-up loss.

.. list-table::
   :header-rows: 1

   * - result
     - ``CFD_ARM`` 256
     - ``CFD_ARM`` 0
   * - isolated singles more than 1 ns from the true time
     - 0.12 to 0.78 %
     - 62.5 to 77.2 %
   * - isolated singles more than 6 ns early
     - none
     - 62.2 to 77.2 %
   * - largest time error of an isolated single
     - 2.8 ns
     - 50.7 ns
   * - isolated pulses without a single
     - none
     - none
   * - isolated pulses flagged
     - 1.01 to 1.05 %
     - 1.01 to 1.05 %
   * - pairs 30 to 41 samples apart detected, smaller pulse at 2, 4 and 8 times the threshold
     - 94.7 to 100 %, 100 %, 100 %
     - 94.7 to 100 %, 100 %, 100 %

Completion
~~~~~~~~~~

When a pulse completes, the channel finds its crossing, its energy and its saturation.

* The crossing is the first sample m in the window w <= m <= g with c[m - 1] <= 0 < c[m] and
  c[j] <= -A for some j with w - 1 <= j <= m - 1. The fraction derived from it is therefore always
  below one. With A = 0 the second condition always holds.
* The energy sum S is the signed sum of s[j] over the gate, t - R <= j <= g.
* The pulse is saturated, and counted once, if some x[j] of its gate is 4095.

A pulse without a crossing makes no record. If it is flagged (by a second edge, a tail or the
shape check), it is counted as a pile-up loss, because a second pulse inside the first one's window
can remove the crossing. Otherwise it is counted as a trigger without a crossing.

A pulse with a crossing makes a record of c[m - 1], c[m], T(m - 1), the energy sum, the pile-up flag
and the ``ESHIFT`` and reject mode that applied to its trigger sample. A flagged record is counted as
flagged. In reject mode it is then dropped. Any other record enters the channel's 2-entry queue, or
is dropped and counted as a queue loss if both entries are taken. A record leaves the queue, and is
counted as sent, when the collect tree takes it.

The records of one channel are in strict order of T(m - 1).

Channel watermark
~~~~~~~~~~~~~~~~~

Beside its queue each channel offers a watermark, a lower bound on the time T(m - 1) of every record
it can still offer. It is the minimum of the times of the records in the queue, T(m - 1) of a pulse
in progress whose crossing has been found, and a bound for crossings still to come. When the rules
have been applied up to sample n, a crossing still to come lies at sample n - 2 or later, because no
window starts more than 3 samples before its trigger, so T(n - 3) bounds it. The channel uses
T(n - 5), which leaves two cycles for its own pipeline. The watermark is always valid out of reset.
It is not seen at the ports, and a lower watermark would only delay singles.

Interpolation
-------------

The collect tree takes one record per cycle from the channel queues by round robin. The
interpolation computes the 8-bit fraction of the crossing

   f = floor(256 (-c[m - 1]) / (c[m] - c[m - 1]))

which lies in 0 to 255 because 0 <= -c[m - 1] < c[m] - c[m - 1]. It is computed by restoring division
with one quotient bit per stage. The single then gets:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - time
     - T(m - 1) + ``TIME_OFFSET`` + ``FINE[f]``, both sign-extended, modulo 2^48
   * - energy
     - the energy sum clamped at zero, shifted right by ``ESHIFT``, and saturated to 4095
   * - local crystal index
     - ``CRYSTAL`` of the record's channel, bit 10 clear
   * - pile-up flag
     - the record's flag (always set here in flag mode, never set in reject mode)
   * - bit 60
     - zero

Fine-time table
~~~~~~~~~~~~~~~

The table has 256 signed 10-bit entries in LSB, one per fraction, so a correction can reach from
-512 to +511 LSB (two samples either way). Its reset value is the identity, ``FINE[f] = f``, which
gives linear interpolation between the two samples.

Linear interpolation of a real pulse shape has an error that depends on the phase of the crossing
within the sample period, and because c scales with the amplitude, the fraction depends on that
phase only. Software removes the error by mapping fractions to phases through their distribution.

#. With the identity table loaded, collect N singles (at least 100,000) of pulses that arrive at
   random phase to the sample clock, from one channel or from all channels of a uniform detector.
   Each single's fraction is f = (time - ``TIME_OFFSET``) mod 256.
#. Histogram the fractions into h[0] to h[255] and form the cumulative count C(f) = h[0] + ... +
   h[f - 1].
#. Load ``FINE[f] = floor((256 (2 C(f) + h[f]) + N) / (2 N))``, which is 256 (C(f) + h[f] / 2) / N
   rounded to the nearest integer, and lies in 0 to 256.

The fine time is then the estimated phase of the crossing within the sample period. The fixed delay
between a pulse's start and its crossing is the same for every amplitude, and is absorbed in
``TIME_OFFSET``.

Order
-----

Watermarks
~~~~~~~~~~

Every stage from the channel queues to the sort buffer registers, beside any record it holds, a
watermark that is the minimum of its inputs' watermarks and the times of the records it holds. That
includes the nodes of the collect tree, every stage of the divider and every skid register. The
watermark that reaches the sort is therefore a lower bound on every single that is not yet in its
buffer, wherever the record is. Up to the fine-time table the watermarks are in raw time (the time
T(m - 1) of the records). The table stage turns them into single time as W_in + ``TIME_OFFSET`` -
512, because no table entry can move a single earlier than that, and takes the minimum with the final
times of the singles it holds.

Sort
~~~~

The sort buffer holds up to 32 singles in order of time, then local crystal index. Its head is
released when its time is strictly before the watermark W that reaches the sort, so a single with an
equal time and a lower index can still arrive and precede it. The release decision is registered,
so a head leaves when it is before the W of the previous cycle. The sort's own watermark toward the
merge is the minimum of W and its head's time.

A full buffer whose head has been released but is held by the merge or the link stops the collect
tree. The channel queues then fill, and further records are lost as queue losses. A full buffer whose
head is not released cannot wait, because the single that holds W down may be the one at its input,
and nothing would move again. In that case the buffer takes the single at its input in order and
drops the latest of the 33, which may be the new one. The drop is counted in ``COUNT[8]``.

Merge
~~~~~

The merge takes the local stream from the sort and the upstream stream from the cascade FIFO. The
local head is the sort's released head, and an unreleased buffer head is not a head of the merge.
Each side offers its head, or with no head its term: the sort's watermark on the local side, and U (see
:doc:`dig_interface`, section Cascade input) on the upstream side. The upstream side is absent while
the cascade input is not active and its FIFO is empty. Keys compare by time, then local crystal
index, and an upstream single goes first on equal keys.

* The local head is released if the upstream side is absent, or if it is before the upstream head,
  or, with no upstream head, if its time is strictly before U.
* The upstream head is released if it is not after the local head, or, with no local head, if its
  time is strictly before the sort's watermark.

While U is unknown neither rule releases a local single. The merge floor that the link uses for its
heartbeats is the minimum of both sides' offers (the upstream one only while that side is present)
and of any single between the merge and the output buffer. It is unknown while U is unknown and the
upstream side is present without a head.
