Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan.
Rows from R24 on come from a review of the design against the requirements and from the review of
the changed plan that followed it, made in the same way. Rows TB1 to TB3 come from the review of
the change that moved the banked tables into the units that read them.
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
       Active settings are written only with no single in flight. No hardware drain was added.
       Table accesses to the active bank are no longer lost (R28).
     - every top-level test ends this way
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
     - A single far ahead of the previous beat is dropped as a forward jump, because the heartbeat
       contract keeps consecutive beats within 64 ns. Heartbeats get the same rule (R25), and the
       limit is 2^14 LSB (R39).
     - ``out_of_order``, ``errors_link_jump``
   * - R23
     - Several register rules were open: a set and a clear of one interrupt in one cycle, the ring
       level after a clear, ring sizes beyond 31 bits, table index wrap, the number in a marker when
       ``SWITCH_NUMBER`` changes after arming, and a frame reusing the closed frame's buffer.
     - minor
     - Set wins and a level source sets again, ring sizes are 64 bytes to 2^30, the table index wraps
       in 15 bits, the number is captured at arming, and consecutive frames use different buffers.
     - ``csr_access``, ``irq_regs``
   * - R24
     - A late drop depended on FIFO occupancy, because a link's floor moved only while the link
       stored nothing, so one port history could keep or drop the same single and the skew bound
       could not be stated at the ports.
     - major
     - M is defined per port cycle, every running link that is not backlogged raises its floor to
       M(c - Lag) - S in every cycle, and the offered watermark is a register of its own. A single
       within S of the latest delivered time is never late, with the two stated exceptions.
     - ``skew_bound``, ``rate_340`` and ``switch_340`` at the full 2 us skew, link bench
       (``dv/unit/merge``)
   * - R25
     - A corrupted heartbeat far ahead of its link moved P and M, and every other link's good
       singles were then dropped as late.
     - critical
     - Heartbeats get the forward-jump rule of singles. The 16th forward jump clears the reference
       and the next heartbeat that is not before P, and less than 2^40 ahead, sets P.
     - ``heartbeat_ahead``, ``heartbeat_jump``, ``heartbeat_jump_far``, link bench
   * - R26
     - The end of a backlog (FIFO empty and ``tvalid`` low) could not be seen at the ports, so a
       model expected late drops that the block did not make.
     - major
     - The backlog is defined from ``tvalid``, ``tready`` and delivered times only (R36), and stall
       cycles are counted over running links in the same port cycle.
     - ``overload``, link bench
   * - R27
     - A link enabled again soon after it was disabled joined at a time that depended on how long
       its FIFO took to drain.
     - minor
     - The link runs from the later of w + 65 and d + 194, which covers the discard of a full FIFO.
     - ``link_enable``, link bench
   * - R28
     - An APB table write to the active bank during traffic met a calibration read of the single-
       port bank and was lost without a trace.
     - critical
     - Table accesses are announced a cycle ahead. A read takes one cycle from the singles stream,
       and a write waits in a one-entry register with bypass until the bank has a free cycle.
       Nothing is lost and no APB wait state is added to a write.
     - ``table_active``, ``table_hot_entry``, assertion ``table_access_kept``
   * - R29
     - A switch cancel arriving in the cycle in which the switch fires could both cancel and fire
       it.
     - major
     - The calibration stage decides the cancel against the firing in one cycle, the firing wins,
       and the APB write waits a fixed two cycles for the answer.
     - ``switch_cancel``, ``switch_cancel_race``
   * - R30
     - A table-swap switch could exchange the banks under a table access while the switch was busy.
     - major
     - Data-register accesses to either bank are refused while a switch is busy.
     - ``csr_access``
   * - R31
     - Delayed history loss near the ring limit depended on the sorter's backlog, so counter 12
       could not be predicted.
     - major
     - A window is lost exactly when its start lies more than 448 singles before the last member of
       its prompt group.
     - coincidence unit ``history_edge``, ``errors_pipeline``
   * - R32
     - Under a long output stall the history writer could overwrite entries of a window whose group
       was still waiting.
     - major
     - The sorter holds its input while the oldest waiting group's last member is 48 or more entries
       behind the writer, which bounds the distance at 56.
     - coincidence unit ``history_stall``, assertion ``backlog_work``
   * - R33
     - A histogram line that was due when its fill returned waited for the write-back choice, 211
       cycles for the last of a burst of 24 misses.
     - major
     - The line is written back in the decide cycle of its fill return.
     - histogram unit ``latency_bound`` and ``merge_write``, ``make model``
   * - R34
     - A miss evicted a dirty line while clean lines were free, so a later miss to that address
       waited for the write response before its fill.
     - major
     - Misses take clean lines first.
     - histogram unit ``clean_victims``
   * - R35
     - The histogram count latency has no bound within the 2.5 us target. The merge wait (S + 64 ns)
       and one memory latency leave about 84 ns for the rest of the path, and a burst behind 24 fill
       returns takes more.
     - major
     - None inside the histogrammer. The bound is derived in the histogrammer page and the miss is
       listed as a known issue.
     - ``hist_worst_latency`` (fails), histogram unit ``latency_target`` (fails)
   * - R36
     - A one-cycle ``tvalid`` bubble after a long back-pressure ended a backlog and dropped about 30
       queued singles within the bound as late, and a module whose ``tvalid`` never fell stayed
       backlogged for good.
     - major
     - A backlog ends when the link delivers a time not before M(c - Lag) - S, or after 16 cycles of
       low ``tvalid``. Modules keep ``tvalid`` high while they hold back-pressured beats.
     - link bench ``--hold-bubble`` and ``--filler``
   * - R37
     - After a real module time jump of 2^41 + 2^35 LSB, singles still stored were restored with
       upper time bits 2^41 too high.
     - major
     - After the 16th forward jump a heartbeat sets P only if it is less than 2^40 ahead. A larger
       jump recovers through the lag rule once the FIFO has drained.
     - link bench ``--stored-jump``
   * - R38
     - A link silent for more than 2^47 LSB kept a P that read as ahead of M and dropped every
       heartbeat for up to 36 more minutes.
     - minor
     - The lag is checked in every running cycle, and a P more than 2^36 behind M becomes invalid.
     - link bench ``--silent-wrap``
   * - R39
     - With a forward-jump limit of exactly two heartbeat intervals, one lost heartbeat made the
       next 16 good ones forward jumps.
     - minor
     - The limit is 2^14 LSB, so one lost beat at the 64 ns contract limit is tolerated.
     - link bench ``--heartbeat-gap``, ``errors_link_jump``
   * - R40
     - The interface page said that lowering ``SKEW`` waits for M and that ``LINK_ENABLE`` acts in
       the next cycle, against its own rules.
     - minor
     - Both sentences were corrected.
     - none, text only
   * - R41
     - Back-to-back active-bank table writes at 340 Mcps ask the calibration port for 1.05 cycles a
       cycle, so a full rewrite of the active table during a scan delays the singles by about 15 us.
     - major
     - No design change. The interface page gives software a rate of one active-bank entry per 10
       cycles, and faster writes are still never lost.
     - ``table_active`` (runs of 32 back-to-back writes at 340 Mcps)
   * - R42
     - The rule for which singles see a table write did not say that it holds only for the bank a
       single reads, or where a write held across a table swap lands.
     - minor
     - The rule names the bank, and a held write keeps its physical bank.
     - ``table_hot_entry``
   * - R43
     - With the exact loss limit of 448, a delayed window at D = 1 us is lost in 12.6 percent of
       cases at 425 M singles/s into the sorter and 3e-4 at 380 M/s, against the ring budget of 1 us
       at 425 M/s.
     - major
     - None yet. At the rated load (about 204 M/s reach the sorter) no window is lost. A ring of
       1,024 entries would restore the budget. The known-issues list carries it.
     - none at 425 M/s; coincidence unit ``history_edge`` checks the rule
   * - R44
     - The count-latency bound left out multiples and the fill limit. A take-all group of 16 singles
       gives 120 misses, and its last count is written about 800 cycles after its first event.
     - major
     - The bound has a group term, stated in the histogrammer page.
     - histogram unit ``latency_group``
   * - R45
     - The new write-back in the fill-return cycle was not in the Murphi pipeline model, so its
       same-cycle hazards were unchecked.
     - major
     - The pipeline model writes back in the fill-return cycle and checks one write per address in
       flight. No fault was found.
     - ``make model``, histogram unit ``merge_write``
   * - R46
     - The histogrammer page gave a default age of 42 cycles against a reset value of 43, and a
       pipeline term below the unit pages' own latencies.
     - minor
     - Both corrected (43 cycles, 30 cycles of pipeline).
     - histogram unit ``latency_bound``
   * - R47
     - A switch time more than 2^47 LSB in the past reads as the future, so the switch waits instead
       of firing late.
     - minor
     - The interface page states that T lies within 2^47 LSB of module time, and such a switch can
       be cancelled.
     - none for the range; ``switch_cancel`` for the cancel
   * - R48
     - At 368 to 385 Mcps with a 4 ns take-all window and both list-mode kinds, the scan produces 0.82
       to 0.87 records a cycle, but 32 list-mode writes in flight over a round trip of about 150
       cycles (128 of latency, up to 24 of jitter with in-order responses, and the pipeline) carry
       only about 0.82. List-mode latency grew through the scan to 3.2 to 4.8 us.
     - major
     - The outstanding queue has 64 entries in a register file, read every cycle at the next head.
       It carries about 1.7 records a cycle, so placement at one record a cycle is the limit.
     - ``rate_380``, ``list_stall`` (queue full at 64)
   * - R49
     - A response to a list-mode write issued before a ring restart was told apart by one generation
       bit. Software that writes ``RING_BASE_LO``, ``RING_BASE_HI`` and ``RING_SIZE`` in a row
       restarts the ring two or three times within one write round trip, and a response of the first
       ring then passed as current and published a pointer into the new ring past what was written.
     - major
     - The writes outstanding at a restart are counted, and that many responses are passed over.
     - ``ring_restart``
   * - R50
     - A cancel accepted in the cycles before the firing, followed at once by a new arm, might leave
       the decision stage out of idle so that the new switch never fires.
     - none
     - The arm request falls two cycles after the decision, and the decision stage is idle one
       cycle later, a cycle before the earliest new arm can reach it. Both, and the state that an
       accepted cancel leaves, are now asserted. No fault was found.
     - ``switch_cancel_rearm``, ``switch_cancel_race``
   * - TB1
     - With the FOV and span tables moved out of the register block, nothing ordered the copy
       strobe against table-bus writes. A FOV or SPAN write accepted in the access right after
       switch done could reach the FOV stage in the same cycle as a registered copy strobe. A unit
       that lets the copy win drops a write that software saw accepted, and the next epoch judges
       pairs with the old row. A strobe that lags the scalar copy also lets a shadow read return
       copied scalars beside uncopied table words.
     - major
     - Bus and strobe reach ``fc_coinc_fov`` and ``fc_lor`` unregistered, so every table word
       changes at the edge it changed at in the register block. A bus write wins over the copy for
       its own word. The strobe names the source bank, and the bus carries the physical bank
       worked out in ``fc_csr``.
     - ``bank_table_copy`` (FOV and SPAN written from arming on, the first accepted write in the
       first or second access after switch done, read back, then the next switch)
   * - TB2
     - A registered read return on the table bus would add a wait state to FOV and SPAN reads,
       which complete without one.
     - minor
     - Each unit returns the word addressed in the setup phase from a read multiplexer of its own
       in the same cycle, and the register block takes it into its read data register as before.
     - ``bank_table_copy`` (every FOV and SPAN read checked for zero wait states), ``csr_access``
   * - TB3
     - The list of settings that each unit receives per bank left out the pile-up reject enable
       and the histogram enables, so a switch that changed them could not apply at T.
     - minor
     - ``calib_bank_t`` carries the pile-up reject enable and ``lor_bank_t`` the list-mode and
       histogram enables, both per bank and selected by the item's epoch tag.
     - ``bank_unit_enables``

Detector-module digitizer
-------------------------

The plan of the digitizer was reviewed in the same way before its design began. Rows from DG9 on
come from the review of the changed plan, which is the specification in :doc:`dig_interface`,
:doc:`dig_processing` and :doc:`dig_order`. Rows DG20 to DG22 come from the measurements that chose
the reworked pile-up rule, and rows DG23 to DG27 from the review of that rule, of the single
channel module and of the FIFO term of the cascade's late floor. Rows DG28 to DG30 are faults seen
at the ports of the finished block, and rows from DG31 on come from the review of their fixes. Tests are named as in
``dv/tests/cases/dig/`` or by their unit testbench.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DG1
     - The local watermark left out records inside the collect tree and the divider. With the link
       stalled, the sort full and a record held in a tree node, a channel's watermark rises past it
       and the sort releases a later single first, so the link goes backward.
     - serious
     - Every stage from the channel queue to the sort registers the minimum of its inputs'
       watermarks and the times of the records it holds.
     - ``stall_correlated``, ordering unit testbench, channel unit testbench (watermark bound)
   * - DG2
     - The heartbeat time left out the output buffer. Singles buffered behind a stalled link lie below
       a heartbeat taken from the watermarks, and the receiver extends them a whole wrap late.
     - serious
     - The heartbeat takes the minimum of the oldest buffered single, the merge heads and both
       watermarks when presented, holds it while it waits, and never goes below the last beat sent.
     - ``heartbeat_buffered``, link-contract checker on every test
   * - DG3
     - A silent or absent cascade froze the heartbeats or stopped the link, and a re-enable extended
       singles from a stale time.
     - serious
     - After ``CASCADE_SKEW`` of lag, or of no first heartbeat, the upstream term follows module time
       less the skew. Disabling clears the cascade's time reference.
     - ``cascade_stop``, ``cascade_never``, ``cascade_reenable``
   * - DG4
     - ``TIME_OFFSET`` could be written while enabled, and a lowered offset sent a single below an
       earlier heartbeat.
     - serious
     - ``TIME_OFFSET`` is refused with ``pslverr`` while enabled, with ``CFD`` and ``PULSE``.
     - ``settings_refused``
   * - DG5
     - A pulse on the tail of another never triggered, because the trigger re-arms only when the tail
       has fallen below the re-arm level.
     - serious
     - After the gate a pile-up edge ends the first pulse and starts the second pulse's own record.
       An edge that cannot become a record is counted.
     - ``pileup_pairs`` (0 to twice ``INSPECT``), ``pileup_tail_pair``, channel unit testbench
       (``pairs``, ``tails``)
   * - DG6
     - The pile-up differentiator shared the CFD delay, so for D of 3 or more it hid a second pulse
       for D samples after every edge.
     - serious
     - The differentiator has its own delay E of 1 or 2.
     - ``pileup_pairs`` over every D and E, ``targets_pileup_d1`` to ``targets_pileup_d8``
   * - DG7
     - A heartbeat interval of 16 cycles left no slack, so one stall cycle put heartbeats 68 ns apart.
     - minor
     - The interval is at most 12 cycles and is counted from the due time.
     - ``heartbeat_spacing``
   * - DG8
     - The fraction could reach 1.0 when c is exactly 0 at a sample, which 8 bits cannot hold.
     - minor
     - The crossing is the first m with c[m - 1] <= 0 < c[m].
     - ``cfd_zero``, channel unit testbench (``zero``)
   * - DG9
     - The valley-relative pile-up edge fired on the recovery of a pulse's own 40 ns tail, so every
       isolated pulse above about 10 ``PILEUP`` was flagged, or dropped in reject mode, and a real
       second pulse on that tail was then missed.
     - critical
     - A negative valley relaxes toward zero by an eighth every sample, faster than the tail
       recovers. A positive valley is held, because relaxing it turned the flat top of a pulse near
       full scale into a second edge (11 of 80,000 isolated pulses of 3,810 to 3,930 counts at E 1).
     - ``pileup_isolated``, ``pileup_isolated_reject``, ``pileup_tail_pair``, channel unit testbench
   * - DG10
     - A trigger that fired inside the gate, with no pile-up edge, was dropped without a trace, so the
       first pulse was sent unflagged with the second pulse in its energy.
     - minor
     - A trigger inside the gate counts like a pile-up edge, flags the pulse and counts a loss.
     - ``pileup_retrigger``, channel unit testbench
   * - DG11
     - Setting ``ENABLE`` in the cycle of a load's ``sync_i`` or soon after it sent a first heartbeat
       of the old time base, and the receiving link dropped the new singles as backward.
     - minor
     - The merge floor is unknown for 32 cycles after an applied load or a ``TIME_OFFSET`` change, as
       after reset, so no heartbeat or single leaves before the new times have reached it.
     - ``enable_after_load``, ``enable_after_offset``
   * - DG12
     - Singles draining after ``ENABLE`` fell were sent without bridging heartbeats, so a stall across
       the disable gave a forward step of 2^14 LSB or more.
     - minor
     - Bridging heartbeats continue while singles drain after a disable.
     - ``stall_across_disable``
   * - DG13
     - The page tied bridging heartbeats to long stalls, but a watermark jump also causes them, so a
       model written from it predicted the heartbeat count wrongly.
     - minor
     - The page states the rule itself: a bridging heartbeat goes before any single 2^14 LSB or more
       above the last beat sent.
     - ``bridge_after_jump``
   * - DG14
     - The upstream term compared single time with module time less ``CASCADE_SKEW``, so a negative
       ``TIME_OFFSET`` below about -26,000 LSB put a chain of 16 past the default skew and live
       upstream singles were dropped as late.
     - minor
     - A is module time plus ``TIME_OFFSET`` less ``CASCADE_SKEW``, in single time like P.
     - ``cascade_offset_skew``
   * - DG15
     - The merge rules did not say that the local head is the sort's released head. A model using the
       buffer head released an upstream single ahead of a local single still to come.
     - minor
     - The local head is the sort's released head, and with none the local side offers the sort's
       watermark.
     - ``merge_unreleased_head``, ordering unit testbench
   * - DG16
     - The trigger re-armed after one sample below the re-arm level. About 40 samples after a
       511 keV pulse its tail sits near the threshold with photoelectron noise of about 10 counts
       RMS, crosses a hysteresis of 16 within a sample or two and fires the trigger again after the
       gate, so about 1 % of isolated pulses were flagged with one trigger too many.
     - minor
     - ``REARM_HOLD`` re-arms only after H + 1 samples in a row below the level. H = 3 is recommended
       and leaves every isolated pulse with one trigger.
     - ``pileup_tail_retrigger``, ``pileup_pairs`` (seeds from 16 on)
   * - DG17
     - A pair whose onsets are ``INSPECT`` samples apart was flagged in about half of the cases. A
       large first pulse triggers in the first or second sample after its onset and a small second
       pulse up to the third, so the second edge often fell at or after t + I, when the first pulse
       had already completed.
     - minor
     - A pulse completes at t + I + 3, and the latency bound grows by three cycles.
     - ``targets_pileup_d1`` to ``d8`` (``INSPECT`` separation), ``targets_latency``
   * - DG18
     - Within about 24 ns of a large pulse, the first pulse's differentiator falls faster than a
       second one raises it, so no valley-relative edge appears. A second pulse of 8 times the
       threshold 16 ns after a 511 keV pulse was flagged in 58 % of pairs at E 2 and ``PILEUP`` 192.
     - serious
     - A shape check flags a pulse whose energy sum exceeds its peak times ``SHAPE_RATIO`` plus
       ``SHAPE_MARGIN``.
     - ``targets_pileup_d1`` to ``d8``, ``pileup_pairs`` (seeds from 64 on)
   * - DG19
     - A second pulse inside the first pulse's CFD window can remove its crossing. The flagged first
       pulse then made no record and was counted as a trigger without a crossing, so 78, 330 and
       571 of 1,200 pairs at D of 6, 7 and 8 left no single and no pile-up count of their own.
     - minor
     - A flagged pulse without a crossing is counted as a pile-up loss.
     - ``pileup_no_crossing``, ``targets_pileup_d6`` to ``d8``
   * - DG20
     - A pulse of twice the threshold 16 to 48 ns behind a 511 keV pulse cannot be told from the
       photoelectron noise of the first one. The energy-to-peak ratio of isolated 511 keV pulses
       spreads from 11.9 to 13.5 (0.5 to 99.5 percentile) and such a second pulse moves it to a
       median of 13.5. About half of those pairs stay unflagged at the recommended settings, and a
       lower ratio or margin flags more isolated pulses than the edge rule alone did.
     - serious
     - None in the channel. The pile-up target is missed for the smaller pulse at twice the
       threshold, and the README lists it.
     - ``targets_pileup_d1`` to ``d8``
   * - DG21
     - A second edge in the two samples after the trigger is ignored as the pulse's own rise. A
       pulse of twice the threshold triggers up to two samples after its onset, so a large pulse 16 ns
       behind it falls in those samples and goes unflagged (about 5 % of such pairs).
     - minor
     - None. Ignoring an edge until the differentiator has turned down instead flagged isolated
       pulses through the noise on their own rise, and the shape check does not see a second pulse
       that sets the peak.
     - ``targets_pileup_d1`` to ``d8`` (16 ns, twice the threshold)
   * - DG22
     - The crossing window starts at t - 3, where a fast pulse has not yet left the baseline. There
       the noise of s (1.5 counts RMS) makes c change sign at random, and a rise through zero at
       t - 2 or t - 1 is taken as the crossing. In the model, 62 % of isolated pulses of the source
       spectrum at D of 2, 5 and 8 get a time more than 6 ns early, and none of the same pulses
       without noise. A large D then moves such singles more than 40 ns before the pulse, which is
       where the pairs that seemed to leave no single at D of 6 to 8 had gone.
     - serious
     - The crossing search arms only once c has reached the programmable level -``CFD_ARM`` in
       the window. The reset value 0 keeps the old search, and 256 is recommended. In the model
       sweep at F of 8 the share of isolated singles more than 1 ns from the true time falls from
       62.5 to 77.2 % to 0.12 to 0.78 % over D of 1 to 8, none is more than 2.8 ns off, and every
       pulse keeps its single. A level of 128 still let the noise arm the search before 2 of
       512,000 pulses.
     - ``targets_timing_noisy`` (one seed for each D), ``make pileup-sweep``, model self-test
   * - DG23
     - A crossing window reaches back into the old time base after a time load. A load is applied
       by the ``sync_i`` of cycle k and ``ENABLE`` is set in cycle k + 1, which the plan allows. A
       1,000-count pulse that rises over 3 samples from sample k - 3 triggers at k + 1, and at the
       reset D of 2 and F of 8 its first crossing is at k + 1, so its record carries T(k), a time of
       the old base. After a load 2^40 LSB forward the single leaves 2^40 LSB below the new times,
       its crossing holds the watermark and the first heartbeat in the old base past the 32-cycle
       hold, and the link then climbs to the new base in 2^26 bridging heartbeats.
     - serious
     - A channel counts every time it uses (T(m - 1) of a record and the times in its watermark)
       back from the time of its current sample, as T(n) - 256 (n - j). A crossing taken before a
       load then gets a time just below ``TIME_LOAD``, in the new base.
     - ``load_pulse_in_flight``, model self-test
   * - DG24
     - The late floor forgets the cascade FIFO at a rise of ``ENABLE``. An upstream single x lies
       ahead of the local watermark and waits in the FIFO while ``ENABLE`` is cleared and set
       again, which is the case that the FIFO term of L is for. The restarted upstream digitizer
       sends a heartbeat and a single y below x. Only singles since the rise count, and A does not
       count for ``CASCADE_SKEW`` after the activation, so L is the first new heartbeat and y is
       written behind x. The link sends y after x, below x and below the heartbeats sent while it
       waited. A local single held in the output buffer across the rise by a stalled link meets
       the same with an upstream digitizer that lags by more than ``CASCADE_SKEW``.
     - serious
     - A rise of ``ENABLE`` clears the released and written terms of L only if no single from
       before the rise still waits in the FIFO, the merge output or the link. Otherwise they are
       kept until the next rise, so a single below one that waited is dropped as late. Clearing
       them once the waiting singles had left still let an upstream single pass below a local one
       that a stall had held across the rise.
     - ``cascade_reenable_fifo``, proof ``dig_cascade_fifo2``
   * - DG25
     - The shape check flags a clipped pulse. An isolated pulse of the testbench shape at 5,000
       counts over a baseline of 200 is clipped at 3,895, which lowers P by a fifth and S by a few
       percent, and 16 S > R P + 16 M holds at the recommended R of 206 and M of 1,000. Every
       isolated pulse clipped that far is flagged, counted as flagged beside saturated, and
       dropped in reject mode as piled up.
     - minor
     - The shape check does not apply to a saturated pulse, whose peak is clipped. It is still
       counted as saturated, and the edge rules still flag it.
     - ``shape_saturated``, model self-test
   * - DG26
     - A small second pulse after the gate is lost without a count. At the recommended settings a
       pulse of 2 or 3 times the threshold comes 30 to 41 samples after a 2,000-count pulse. It
       lands after the gate (g = t + 29), while the first pulse's tail keeps the trigger disarmed
       (above 48 counts until about 40 samples after its onset, then ``REARM_HOLD``). Its
       differentiator rises by less than its own amplitude, below the ``PILEUP`` of 256, so
       neither rule 2 nor rule 4 starts it, and the shape check sums only the gate. The first
       pulse completes unflagged and the second counts neither a trigger nor a pile-up loss, in
       every such pair. The target test uses separations of 4 to 12 samples and ``INSPECT`` only,
       so it does not see this range.
     - serious
     - After the gate of a pulse in progress, while the trigger is disarmed, a rise of s by
       ``THRESHOLD`` or more above its lowest value since the later of the gate end and t + 4 is a
       tail edge, which rule 4 takes like a pile-up edge. A tail that only decays does not rise
       above its own minimum. In the model sweep the rule flags no more isolated pulses than
       before (1.10 % at E of 1 and 1.12 % at E of 2, of 8,000), and at separations of 30 to 41
       samples it raises the detected share from 52.5 to 72.1 % to 94.7 to 100 % with the smaller
       pulse at twice the threshold, and to 100 % at 4 and 8 times, where it was as low as 53.3 %.
       On the tail the second pulse's c often stays above zero, so it then ends without a crossing
       and is counted as a pile-up loss.
     - ``pileup_tail_small``, ``tail_edge_short_gate``, ``make pileup-sweep`` (separations of 30
       to 41 samples), model self-test
   * - DG27
     - A pulse started by rule 4 can take the crossing of the pulse it ends. Its window starts at
       n - 3, and with a short gate the first pulse's crossing m1 can lie at n - 3 or later. With
       ``GATE`` 8, ``PRE`` 2, D 2 and F 8, a 1,000-count pulse triggers at t and crosses at t + 3,
       its gate ends at t + 5, and a 1,200-count pulse 5 to 7 samples behind it gives an edge at
       t + 6. The second window runs from t + 3 and finds the same crossing first, so both singles
       carry one time and a coincidence partner sees a triple. Because m1 is the first crossing of
       a window that covers n - 3 to m1 - 1, a later pulse of a channel never gets an earlier
       crossing, and the two records that the plan says can leave out of time order are in fact
       this duplicate.
     - minor
     - The window of a pulse started by rule 4 begins at the later of n - 3 and m1 + 1. The
       records of a channel are then in strict time order, and the sentence on records out of
       order is dropped.
     - ``pileup_shared_crossing``, model self-test
   * - DG28
     - A ``HEARTBEAT`` of 1 stops every single. With four channels making isolated pulses about 300
       cycles apart and the link always ready, a heartbeat falls due in every cycle and goes ahead
       of every buffered single, so over 1,900 cycles the link sent 1,957 heartbeats and none of
       the 20 singles, and no loss was counted.
     - serious
     - ``HEARTBEAT`` takes 2 to 12, and a write of 1 is refused like 0 and 13.
     - ``heartbeat_shortest``, ``settings_refused``
   * - DG29
     - A single of the previous run goes ahead of the first heartbeat after a rise of ``ENABLE``.
       Singles wait behind a stalled link while ``ENABLE`` is cleared, the link becomes ready, and
       0 to 7 cycles later a write that sets ``ENABLE`` completes in cycle w. With ``ENABLE`` still
       low in cycle w the link loaded an old single, which was presented in w + 1 and dropped by a
       restarted Fuchu-CDU link for having no reference. The new heartbeat followed in w + 2.
     - serious
     - The link loads no beat in the cycle in which a write that sets ``ENABLE`` completes. A beat
       presented before the rise cannot be withdrawn and is still sent first.
     - ``enable_while_draining``
   * - DG30
     - Rule 4 let a trigger in the two samples after a pulse's start begin another pulse. With
       ``GATE`` 1, ``PRE`` 0, D 8, F 11, E 2, ``HYSTERESIS`` 55, ``REARM_HOLD`` 2 and ``PILEUP``
       84, a pulse started by a pile-up edge below the threshold at t and triggering at t + 1 or
       t + 2 was completed by its own trigger, which counted a second trigger and a pile-up loss
       and started a third pulse. Rule 3 already ignored such a trigger inside a longer gate.
     - minor
     - n - t > 2 applies to the trigger in rule 4 as it does to the edges.
     - ``pileup_edge_trigger``, channel unit testbench, model self-test
   * - DG31
     - A rise of ``ENABLE`` without a restart of the receiving link gives it a forward jump. The
       last beat is at X and ``ENABLE`` is set again 100 cycles after it was cleared. The first
       heartbeat takes the floor, about X + 25,600, and a Fuchu-CDU link that was not restarted
       drops it and every later beat as forward jumps until its reference is cleared, so the
       singles of the new run up to about w + 194 are lost. The fix of DG29 adds a second case: a
       single 20,000 LSB above X whose bridging heartbeat would have been loaded in cycle w now
       follows an unlimited first heartbeat.
     - serious
     - The receiving link is restarted before every rise of ``ENABLE``, once the beats of the
       previous run have been accepted, as *Digitizer interface*, sections Link output and
       Software sequence, now require.
     - ``enable_while_draining``
   * - DG32
     - At ``HEARTBEAT`` 2 a link that is ready only in the cycles in which heartbeats fall due
       carries only heartbeats. Each heartbeat is accepted in the cycle in which the next one falls
       due, so the next is presented at once, no single leaves, and the queues overflow. The same
       holds at any interval for a link ready only in its due cycles.
     - major
     - None. A due heartbeat goes ahead of every single by design, and a link that accepts one beat
       per interval has room for nothing else. Random back-pressure of 50 % still carries singles.
       The README lists it.
     - none
   * - DG33
     - No register shows that the link is quiet, while the software sequence waits for it before a
       time load, a ``TIME_OFFSET`` write and a new rise of ``ENABLE``. A single held by a stalled
       link across a fixed wait becomes the first beat at a restarted link, which drops it, while
       the digitizer counts it as sent.
     - major
     - None in the digitizer. Software waits until the receiving link's counters stop. The README
       lists the missing status bit.
     - none
   * - DG34
     - The latency bound missed the cycle that the fix of DG29 leaves empty. A single of the
       previous run due at its bound in w + 1 is presented in w + 3, one cycle past the bound with
       the heartbeat ahead of it counted.
     - minor
     - The cycle in which a write that sets ``ENABLE`` completes is added to the bound.
     - ``enable_rise_latency``
   * - DG35
     - A write that sets ``CASCADE_ENABLE`` while ``ENABLE`` stays set holds the heartbeats. The
       floor is unknown until the cascade's term has started, so with a live upstream at
       ``HEARTBEAT`` 12 two heartbeats leave up to 24 cycles (96 ns) apart, and with a silent one
       ``CASCADE_SKEW`` plus 16 cycles. The test written for this row also found that a heartbeat
       falling due in the cycle of the write was loaded with the local floor alone and presented in
       the first cycle of the new input, so upstream singles below it were dropped as late.
     - serious
     - The link loads no heartbeat in the cycle in which a write that makes the cascade input
       active completes. *Digitizer interface*, section Link output, states the exception to the
       spacing, and the software sequence sets both bits in one write.
     - ``cascade_enable_running``
   * - DG36
     - The fix of DG35 covers only the heartbeat loaded in the cycle of the write. A heartbeat at h
       presented in cycle w, before the input is active in w + 1, still sets L, so an upstream
       single at h - 3,000 accepted in w + 5 is dropped as late, as it is below a beat already sent.
       A local single released in w - 1 or w does the same through the term of the last single
       released.
     - serious
     - None in the RTL. The drop is the late rule of the cascade input, which the section Cascade
       input now states for an input made active while ``ENABLE`` stays set, and the software
       sequence sets both bits in one write. Refusing such a write would remove the case, and the
       README lists it.
     - ``cascade_enable_running`` (upstream within 8 cycles of module time, no late drop)
   * - DG37
     - The latency bound leaves out singles held by an input made active while ``ENABLE`` stays
       set. A local single due at w + 5 waits until the cascade's term has started, about w + 17
       with a live upstream and w + 502 with a silent one at the reset ``CASCADE_SKEW``.
     - minor
     - *Digitizer interface*, section Latency, adds the cycles until the cascade's term has
       started.
     - none
