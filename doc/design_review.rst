Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan.
Each row is a fault they showed with a worked case, the fix taken into the design, and the test or
run that covers it. Tests are named as in ``dv/tests/cases/regression.list`` or by their unit
testbench. Where a covering test does not yet pass, or a fix is not yet built, the README's
known-issues list says so.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A silent link hangs the merge. When M was taken from the leaf floors, a link that stops
       sending leaves every other link's head waiting, their heartbeats queue behind the heads, M
       stops rising, every FIFO fills and every ``tready`` stays low.
     - critical
     - Checks and time extension happen on arrival, heartbeats are not stored, M is the latest
       arrival over enabled links, and an empty leaf offers and commits ``max(P, M - S)``.
     - ``silent_link``, merge unit testbench (silent leaves)
   * - R2
     - One forward-only delayed cursor cannot serve two epochs with different D. With D going from
       100 ns to 1 us, new openers just after T need history 900 ns behind the cursor, and about 170
       delayed pairs go missing without a count.
     - critical
     - One cursor per epoch tag, the armed epoch's cursor walking from arming, and the history kept
       as two copies for two reads a cycle.
     - ``switch_delay`` (D up and down at a switch)
   * - R3
     - Reset values of floors, M and watermarks break the modulo-2^48 compare. With module time
       past 2^47 LSB at reset release, a floor of zero compares as later than every real time and
       every single is dropped as late.
     - critical
     - Every compared time register has a valid bit that reset clears, and invalid values take part
       in no compare or maximum.
     - ``time_high``, ``reset_mid``, ``reset_mid_all``
   * - R4
     - Time extension from the last heartbeat fails on a busy link, whose heartbeats may come
       milliseconds apart, and a hot link loses every single until its first heartbeat.
     - critical
     - Extension from the previous beat of either kind, a heartbeat at link start and at least
       every 64 ns, and loss of the time reference when a link lags M by more than 2^36 LSB.
     - ``hot_link_wrap``
   * - R5
     - Histogram counts had no bound on their time to reach memory. At 1 M increments/s a dirty line
       waits 20 to 32 us for eviction against the 2.5 us target.
     - critical
     - Age-based write-back after the oldest unwritten increment (100 ns by default, or at the
       fill's return if later), lines kept resident and clean, and a pending-write list of 32.
     - ``hist_latency``, and ``rate_340`` for list mode
   * - R6
     - The sorter could not carry take-all candidates at high rate: 525 M/s of prompt and delayed
       candidates against one per cycle.
     - critical
     - Prompt and delayed engines side by side with their own FOV lookups, one event per cycle out,
       a queue of closed groups ahead, targets measured with the scan's energy spectrum at the
       default window, and back-pressure beyond capacity without internal loss.
     - ``rate_340``, ``overload``, sorter unit testbench
   * - R7
     - AXI write errors in list mode either duplicate records or stop the ring, and a failed
       histogram write-back loses counts without a trace.
     - critical
     - A failed beat is published and its records counted as lost, a marker in it sets a sticky
       status, records carry a lap bit, and failed fills and write-backs count their increments as
       lost.
     - ``axi_errors``, ``errors_axi``, ``hist_fill_error``, ``hist_writeback_error``, histogram unit
       testbench
   * - R8
     - The delayed multiples rules contradicted each other, and take-all delayed counts were biased
       low (0.82 delayed against 1.15 prompt random pairs per opener at W = 4 ns).
     - major
     - Delayed rules defined per policy, take all pairing each delayed single with the opener and
       every earlier prompt member.
     - ``multiples``, ``randoms_only``, sorter unit testbench
   * - R9
     - A group limit of 8 discarded groups that highest energy and take all must keep (about 23,000
       groups a second exceed 8 at W = 8 ns).
     - major
     - Kill all and highest energy keep running statistics with no size limit, take all stores 16.
     - ``multiples`` (groups of 9 and 17)
   * - R10
     - One out-of-order single is read as 2.1 s in the future. With the upper bits incremented
       whenever the low bits are below the previous beat, a single with low bits 999 after 1000
       is extended by 2^37 - 1 LSB, passes every check, and moves M so far that every link drops
       its data as late for seconds.
     - critical
     - Extension by the signed 37-bit difference from the previous beat. A negative difference is
       out of order, and the single is dropped and counted without moving P or M.
     - ``out_of_order``
   * - R11
     - At the 340 Mcps target the sorter produces far more events than the histogrammer's 40 M/s,
       so a scan with every event histogrammed back-pressures the links for as long as the rate
       lasts.
     - major
     - Per-epoch histogram and list-mode enables for prompts and delayeds. A scan above the
       histogrammer's rate is taken in list mode only, and each output is budgeted for its own
       accepted rate.
     - ``rate_340`` (list mode), ``hist_rate``
   * - R12
     - Clean cache lines survive a frame switch. A line of buffer A stays resident through a short
       frame on buffer B, software clears A for a third frame, and the first increment of that frame
       hits the stale line and writes old counts back.
     - major
     - On a frame switch every line of the old frame, clean ones included, is invalidated after its
       last write-back and before frame-done.
     - ``hist_reuse``, histogram unit testbench (``drain``)
   * - R13
     - A late-armed switch closes the old epoch while its singles are still in the pipeline. With T
       already 4 us in the past, the sorter's close condition on T + 4 ns + W is already true, so
       the marker is written before old singles that are still in the reorder buffer.
     - major
     - The effective cut time is the later of T and the calibration stage's raw watermark at
       firing. It travels in the switch token and decides the close condition and the marker's
       time.
     - ``switch_late``, ``late_arm``
   * - R14
     - Enabling a link during a scan lets its old singles into a merged stream that has passed them,
       because its floor starts at ``M - S``.
     - major
     - An enabled link joins with its time reference cleared and, once M has settled, its floor set
       to M. Until then its beats are discarded.
     - ``link_enable``
   * - R15
     - A silent link hangs the merge when the FIFOs of all live links are full. With two links, one
       dead, the live link's head waits for ``M - S``, the full FIFO blocks its heartbeats, and M
       stops.
     - major
     - In a cycle in which no enabled link accepts a beat and at least one holds a beat against a
       low ``tready``, M advances by 150 LSB, just under one clock period, so it never runs ahead of
       real time.
     - ``all_full_silent``
   * - R16
     - Back-pressure turns good singles into late drops. With the output stalled for 20 us, a busy
       link's FIFO fills and its backlog waits in the module. When the stall ends its FIFO empties
       between beats, the empty leaf commits ``M - S``, and about 300 of its queued singles are then
       dropped as late although no module exceeded the skew bound.
     - critical
     - A link that has held ``tvalid`` against a low ``tready`` is backlogged until its FIFO is
       empty with ``tvalid`` low, and a backlogged link never offers ``M - S``.
     - ``backpressure_stall``, ``overload``
   * - R17
     - A late-armed switch could take a cut time below the raw time of a single already calibrated
       with the old tag, because the merge watermark lags the singles it has passed. The old epoch
       then closes while that single is in the reorder buffer, and its event follows the marker.
     - major
     - The cut time is the raw time of the next single to be calibrated, or the raw watermark when
       none waits, so it is at or above every old single. A token whose place has been passed goes
       to the front and still precedes every new-epoch single.
     - ``switch_late``, ``late_arm``
   * - R18
     - Switch completion was undefined for a switch with no marker and no new frame, and for a gate
       switch it came while old events were still queued in the histogrammer, which then counted
       them at the next frame's base.
     - major
     - Every switch sends an epoch-close token. Done needs list mode and the histogrammer to have
       taken it behind every earlier event, and the frame drain for a new frame.
     - ``switch_table_only``, ``switch_gate``
   * - R19
     - M and the floors could fall. Disabling the link that held M lowered ``M - S`` and let a
       silent link's next single in behind singles already merged, and enabling a link after the
       only live link was disabled found M invalid.
     - major
     - M and every floor are registers that never decrease, and M stays valid once valid.
     - ``link_enable``, merge unit testbench
   * - R20
     - With every link disabled, the singles left in the pipeline have no watermark to release them,
       and active-bank writes accepted in that state can meet a calibration read on the single-port
       table bank.
     - major
     - Scans end with heartbeats passing the last single by S plus 1 us before links are disabled.
       Active settings are written only with no single in flight, and a table access that meets a
       pipeline read is lost, which an assertion reports. No hardware drain was added.
     - every top-level test ends this way; the collision assertion in the calibration stage
   * - R21
     - The histogram latency budget left out the read-after-write wait. A line chosen as a victim
       before its write-back's B response returns makes the next miss to it wait up to 300 ns for B
       and 300 ns for the fill, 720 ns past the skew bound against 500 ns.
     - major
     - A line whose write-back is not yet acknowledged is not chosen as a victim while another line
       can be.
     - ``hist_latency``, histogram unit testbench (victim order)
   * - R22
     - A corrupted single with a large forward step (bit 35 of its time flipped) passes the
       out-of-order check and moves M by 0.54 s, so every other link's singles become late.
     - major
     - A single more than 2^13 LSB after the previous beat is dropped as out of order, because the
       heartbeat contract keeps consecutive beats within 64 ns. A corrupted heartbeat is still
       accepted, which the known-issues list records.
     - ``out_of_order``, ``errors_link_jump``
   * - R23
     - Several register rules were open: a set and a clear of one interrupt in one cycle, the ring
       level after a clear, ring sizes beyond 31 bits, table index wrap, the number in a marker when
       ``SWITCH_NUMBER`` changes after arming, and a frame reusing the closed frame's buffer.
     - minor
     - Set wins and a level source sets again, ring sizes are 64 bytes to 2^30, the table index wraps
       in 15 bits, the number is captured at arming, and consecutive frames use different buffers.
     - ``csr_access``, ``irq_regs``
