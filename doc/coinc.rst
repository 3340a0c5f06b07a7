Coincidence sorter
==================

The coincidence sorter (``fc_coinc``) takes the calibrated stream of singles and switch tokens in
order of calibrated time and crystal, forms prompt windows, finds the delayed members of every
window in a history of past singles, applies the multiples policy and the FOV table of the opener's
epoch, and sends one event or epoch-close token per cycle to the LOR stage. The rules that decide
every output are given in *Processing*, sections Prompt window, Delayed window and Epoch close. This
page describes how they are built.

The sorter is a chain of stages joined by valid and ready handshakes. Every stage handles one item
per cycle.

.. list-table::
   :header-rows: 1

   * - stage
     - module
     - work
   * - group former
     - ``fc_coinc_former``
     - prompt windows, member store, running top two, close time of a switch
   * - closed-group queue
     - ``fc_fifo``
     - four closed groups
   * - history
     - ``fc_coinc_history``
     - 512-entry ring of past singles, one cursor per epoch tag, delayed members of each group
   * - hold
     - ``fc_coinc_hold``
     - holds new-epoch groups in a 32-entry queue until the old epoch closes
   * - prompt engine
     - ``fc_coinc_prompt``
     - one prompt candidate per cycle
   * - delayed engine
     - ``fc_coinc_delayed``
     - one delayed candidate per cycle
   * - FOV check
     - ``fc_coinc_fov`` (one lane per engine)
     - FOV table of both banks, lookup in the opener's bank, rejected candidates counted
   * - event merge
     - ``fc_coinc``
     - joins the two event streams and the close token, output skid buffer

The internal item between the former and the engines is ``group_t``. It carries the opener's
epoch, policy, time and crystal, the member count, the history sequence number of its last member,
up to ``GroupMax`` prompt members and up to ``GroupMax`` delayed members. A member is stored as its
crystal and a 10-bit time offset from the start of its window, so every ``dt`` is a 10-bit
subtract and no engine needs a 48-bit time. The same item type also carries the switch and close
items between groups. ``fc_coinc`` declares the type for its own ``GroupMax`` with the macro
``FC_COINC_GROUP_T`` and passes it to its units as a type parameter, whose default is the type at
16 members in ``fc_coinc_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``in_valid_i``, ``in_ready_o``
     - in, out
     - 1
     - input handshake. ``in_ready_o`` is low in reset and in the first cycle after it.
   * - ``in_i``
     - in
     - ``cal_item_t``
     - calibrated single or switch token
   * - ``in_wmark_i``
     - in
     - ``wmark_t``
     - lower bound on the time of every later input item
   * - ``bank_i``
     - in
     - ``coinc_bank_t [1:0]``
     - ``window``, ``delay`` and ``policy`` of both banks
   * - ``switch_req_i``
     - in
     - ``switch_req_t``
     - only ``arm`` is read. Its rising edge starts the cursor of the armed epoch.
   * - ``active_epoch_i``
     - in
     - 1
     - the armed epoch is the other tag
   * - ``out_valid_o``, ``out_ready_i``
     - out, in
     - 1
     - output handshake, from a skid buffer
   * - ``out_o``
     - out
     - ``event_t``
     - event or epoch-close token
   * - ``count_prompt_over_o``
     - out
     - ``count_step_t``
     - take-all prompt groups over 16 singles (0 or 1)
   * - ``count_delayed_over_o``
     - out
     - ``count_step_t``
     - take-all delayed windows over 16 singles (0 or 1)
   * - ``count_history_lost_o``
     - out
     - ``count_step_t``
     - delayed windows lost to the history ring (0 or 1)
   * - ``count_fov_reject_o``
     - out
     - ``count_step_t``
     - candidates rejected by the FOV table (0 to 2)
   * - ``table_bus_i``
     - in
     - ``table_bus_t``
     - FOV and span table access from the register block
   * - ``table_copy_i``
     - in
     - ``bank_copy_t``
     - copy of one bank into the other at switch done
   * - ``fov_read_o``
     - out
     - 32 bits
     - FOV row addressed by ``table_bus_i``, in the same cycle

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``DelayedEn``
     - 1
     - history, delayed engine and second FOV lane present
   * - ``GroupMax``
     - 16
     - members kept in each prompt and each delayed window (a power of two from 2 to 16). A
       take-all group or delayed window of more singles is counted as over the limit and gives no
       event.
   * - ``HistDepth``
     - 512
     - singles in the history ring (128, 256 or 512). A delayed window is lost when its start lies
       more than ``HistDepth - 64`` singles before the last member. A rewind goes back
       ``HistDepth - 16`` singles, and a cursor is pushed forward at ``HistDepth - 4``.
   * - ``FovModules``
     - 32
     - modules in the FOV table (a power of two from 2 to 32). A candidate with a module at or
       above it is rejected. Rows and columns at or above it read as zero and ignore writes.

Values below the defaults exist only for layout at reduced size (``fc_cdu`` passes
``CoincGroupMax``, ``CoincHistDepth`` and ``CoincFovModules``). The figures on this page are those
of the defaults.

Group former
------------

The former keeps one open window: its opener's time, its end time ``t0 + W`` and epoch, the member
count and the first 16 members. A single before the end joins the group. Any other single closes
the group and opens the next window, with the end computed from the W of its own epoch. A window
also closes, with no single arriving, once the watermark reaches its end. Each case holds one
48-bit compare and, for a new window, one 48-bit add.

For highest energy the former keeps the two highest energies seen so far and which of the two came
first. A later single replaces an entry only with a strictly higher energy, so the earlier single
wins a tie. On close the pair is written over members 0 and 1 in stream order. The closed group
also carries the number of members the prompt engine pairs over (``prompt_count``): all members for
take all up to 16, two for any group of two and for highest energy, and none otherwise. A take-all
group of 17 or more is counted here and has no prompt or delayed events.

Every single is written into the history ring in the cycle it is accepted. ``in_ready_o`` is the
registered not-full flag of the closed-group queue, held low for the cycle in which the close item
of a switch is sent and while the history holds the input (below). The former emits at most one item per cycle.

History and cursors
-------------------

The history ring holds the last 512 singles (time, crystal, energy). It is kept as two copies, one
per epoch tag, written together, and each copy is split into even and odd banks of 256 entries in
``fc_ram_1r1w``. Entries are numbered by a 10-bit sequence count, so the entry at the cursor and the
next one always sit in different banks and are read together.

Each epoch tag has its own cursor, which only moves forward. For the group being collected, the
cursor of the group's epoch compares its two entries with the window start ``t0 - D`` and end
``t0 - D + W`` of the group's bank. In one cycle it skips up to two entries below the start, or
takes one member, and it sees the first entry at or after the end in the same cycle, so the group
leaves without an extra cycle. The entry at the end stays under the cursor for the next group,
because windows of one epoch never overlap. A group whose delayed window is empty costs one cycle.

A cursor that is not collecting walks in the background towards the latest opener time minus its
own D, which is a lower bound on every later window start of its epoch. At the rising edge of
``switch_req_i.arm`` the cursor of the armed epoch is moved back to 496 entries behind the writer
and walks from there with the new D. This is why a switch to a longer D loses no delayed member.
While fewer than 496 singles have been written since reset, the cursor moves back to entry 0
instead. The clamp looks at the writer position and not at whether the ring has wrapped, because
an arming that meets the writer between entries 496 and 511 would otherwise leave the cursor more
than 508 entries behind.

The delayed members go into the group as stored members (take all, up to 16, then a count), the
first member and a count (kill all) or the member of highest energy, the earliest of equal energies
(highest energy).

A cursor that falls 508 entries behind the writer is pushed forward one entry per cycle, so the
entry under it is never overwritten.

Every group carries the sequence number of its last member (``last_seq``), which the former takes
from the writer as that member is written. The first entry at or after ``t0 - D`` that the cursor of
the group's epoch stands on is the window start, and the window is lost when ``last_seq`` minus the
sequence number of that entry is more than 448. Both distances, for a start under the first and
under the second entry, are computed from registers, so only a mux follows the time compares. A
lost window gives no delayed event and is counted once, in place of the take-all limit. It is not
counted when its prompt group is over the take-all limit.

The former holds its input while the oldest group still waiting for its delayed members, in the
closed-group queue or being collected, has its last member 48 or more entries behind the writer.
The flag is registered and a group reaches the head of the queue a cycle after it closes, so the
writer never runs more than 56 entries past the last member of a waiting group (assertion
``backlog_work``). This makes the rule of *Fuchu-CDU interface*, section
Counters, exact:

* A window that is kept has its start at most 448 entries before its last member, so while its
  group waits, every entry from the start on lies at most 504 entries behind the writer. None of
  them is pushed out or overwritten, and the cursor finds the true start.
* When the start of a window has been pushed out, the cursor stands on the entry after the last one
  pushed, which was 508 entries behind the writer when it was pushed. If the group was waiting
  then, its last member lay at most 56 entries behind the writer, so the entry under the cursor lies
  at least 451 entries before the last member. If the group had not closed, its last member is
  newer still. Either way the distance measured is over 448 and the window is lost, as it must be.
* A rewind at arming leaves the cursor 496 entries behind the writer, and every single of the armed
  epoch is written after the arming. A window of that epoch whose start lies before the rewound
  cursor therefore measures at least 496 and is lost.

The hold acts only when the history falls behind, for example when the output is stalled for long
or when each group of a dense stretch has a delayed window as full as its prompt window. It holds
the input rather than letting a window of a waiting group be overwritten. The overload rates below
are unchanged by it.

Hold queue and epoch close
--------------------------

A switch token entering the former sends a switch item down the chain and computes the close time,
cut time plus 256 plus the old W. The former sends the close item once the watermark, or a single,
reaches the close time and no old-epoch window is open. The close item then takes the former's
output slot ahead of the input, so a busy stream cannot starve it.

Between the switch item and the close item, the hold stage passes old-epoch groups to the engines
and writes new-epoch groups into its queue (32 entries of ``group_t`` in ``fc_ram_1r1w``). The close
item passes as a close token. Then the queue is drained, with the input stalled, before any later
group passes. At most 17 groups can be held, so the queue never fills.

Engines
-------

Both engines take every released group through a two-entry queue each, so either can run ahead.

The prompt engine steps through the pairs (i, j), i < j, over the first ``prompt_count`` members,
in order of i and then j, one per cycle. A group with no pair takes one cycle.

The delayed engine steps through the delayed members in order. For take all, each delayed member d
is paired with the opener and then with every prompt member m whose offset is below the offset of d,
which is ``t_m < t_d + D`` on the two window offsets. It looks one member ahead to see whether the
next one still qualifies, so it produces one candidate every cycle. Kill all pairs the opener with
the single delayed member when there is exactly one. Highest energy pairs the opener with the stored
member of highest energy. A delayed event carries ``dt = (t_d + D) - t_a``, which is the offset of
d in its window less the offset of a in the prompt window.

Each candidate passes a two-stage FOV check: the row and column (lower and higher module) are
registered, then the bit of the opener's bank is read. Rejected candidates are dropped and counted.
A close token passes both engines and the checks unchanged. The prompt and delayed candidates are
checked in two lanes of one ``fc_coinc_fov``, which holds the only copy of the table.

FOV table
---------

The FOV table is held in ``fc_coinc_fov`` as two banks of 32 rows of 32 flops, and the span table
in ``fc_lor_span`` (inside ``fc_lor``) as two banks of 127 entries. Both reset to the values of the bank registers. The
register block reaches them over one table bus and one copy strobe, shared by the two units.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``table_bus_t.write``
     - write of the addressed word in this cycle
   * - ``table_bus_t.bank``
     - physical bank, worked out in ``fc_csr`` from the active epoch and the window
   * - ``table_bus_t.target``
     - ``BankTableFov`` or ``BankTableSpan``
   * - ``table_bus_t.index``
     - row 0 to 31, or span entry 0 to 126
   * - ``table_bus_t.data``, ``table_bus_t.strb``
     - write data and byte strobes of the APB access
   * - ``bank_copy_t.valid``, ``bank_copy_t.source``
     - copy of bank ``source`` into the other bank

Neither the bus nor the strobe is registered on its way to the units, so a table word changes at
the same edge as the scalar settings in ``fc_csr_banks``. The copy is made at the end of the
switch-done cycle, and a write at the end of the access phase that completes it. A write that
meets the copy in the same cycle wins for its own word. The register block refuses bank writes
while a switch is busy, and busy falls only at the end of the switch-done cycle, so the two never
meet in the shipped design.

Reads complete without a wait state. The address is taken from the setup phase decode, each unit
returns the addressed word from its own read multiplexer in the same cycle, and ``fc_csr_banks``
picks the FOV or span word before the read data register. The path from ``apb_paddr_i`` through
the unit to that register is therefore one cycle, as it was when the tables were held in the
register block. During the access phase of a write, the setup decode and the registered write
address agree, because APB holds the address, and an assertion in ``fc_csr_banks`` checks it.

Event order
-----------

Each engine writes its events into a four-entry queue. The merge takes prompt and delayed events in
turn when both are waiting. A close token at the head of one queue is held until the other queue
presents its own token, and then one token leaves. So every old-epoch event of either kind leaves
before the token, and the held groups follow it. Prompt events keep the order of their openers and
the pair order within a group, and delayed events do the same, because each engine takes the groups
in order.

Decisions
---------

These cases are not fixed by the specification and are decided here:

* D must be at least W, as *Fuchu-CDU interface*, section Per-epoch banks requires. With D below W
  the history walk would wait for singles that have not arrived.
* The cursor of the armed epoch moves back on the rising edge of ``arm``, so ``arm`` may be a level
  or a one-cycle pulse.
* History loss is measured from the last member of the group and not from its opener. The former
  cannot hold back an open group, because the watermark that would close it waits on the held
  input, so the opener of a long group can fall any distance behind the writer. The last member
  is written before the group closes, and from then on the hold bounds the distance.

Checks
------

Assertions in the sorter cover the output epoch order around the close token, valid and payload
stability on the output and on every internal handshake, a held input valid, every queue against
overflow, the hold queue holding only new-epoch groups, and each cursor moving forward by at most
two entries and staying within the ring, including right after a rewind, and the writer staying
within 56 entries of the last member of every waiting group.

The unit testbench (``dv/unit/coinc``) is a C++ Verilator harness around ``fc_coinc`` with its own
reference of the prompt and delayed rules. It drives clustered, bursty and Poisson streams in order
with random input gaps and output stalls (``long_stalls`` adds stalls of 600 cycles). Directed
window-edge pairs (gap W and W - 1), triples, groups of 9 and 17, and delayed members at
``t0 - D - 1``, ``t0 - D``, ``t0 - D + W - 1`` and ``t0 - D + W`` run under each policy
(``multiples_*``, ``edges_*``). Switch tests cut up to four epochs
into the stream with old and new singles interleaved over the 8 ns band, and check the position
and fields of every token. ``hold_fill`` packs new-epoch openers into the band, and
``switch_delay`` rewrites the delay of a tag before each arming, moving D between 47 ns and 1 us.
Time starts near 2^48 in some tests to cross the wrap. Five tests run the history past its depth,
and the reference applies the loss rule exactly, to empty and occupied windows alike.
``history_edge`` places its windows around the limit and requires windows kept at exactly 448 and
lost at exactly 449. ``history_stall`` follows a dense block of singles with a second one a delay
later, so the history falls behind the writer, and requires the input to be held. ``reset_traffic`` resets the sorter
in mid-traffic and offers an item in the first cycle after the reset. ``arm_wrap`` raises ``arm``
after exactly 510 singles, so the rewind meets the first wrap of the ring. ``arm_far`` arms one item ahead of
the token and places 700 singles 4 LSB apart just after the start of the first new-epoch windows
(D = 1 us), so those windows start behind the rewound cursor and are certainly lost. ``dv/unit/coinc/run.sh`` builds the default build and the
build without the delayed window (into ``build/coinc`` unless given a folder) and runs 26 tests with
fixed seeds on each. One test runs alone with ``+test=`` and its name.

Every cover point of the sorter is reached by the unit testbench, read from a build with Verilator
user coverage over the 26 tests. The switch flags reach the sorter only on its close item, so they
are covered there.

.. list-table::
   :header-rows: 1

   * - cover
     - case
   * - ``cov_window_edge``
     - a single exactly W after the opener
   * - ``cov_triple_take_all``, ``cov_triple_kill_all``, ``cov_triple_highest``
     - a prompt group of three under each policy
   * - ``cov_delayed_three_take_all``, ``cov_delayed_three_kill_all``,
       ``cov_delayed_three_highest``
     - a delayed window of three or more under each policy
   * - ``cov_group_two_epochs``
     - a group whose members carry different epoch tags
   * - ``cov_close_table_swap``, ``cov_close_frame``, ``cov_close_gate``
     - a close item with each switch flag
   * - ``cov_prompt_over``, ``cov_delayed_over``
     - take-all prompt and delayed groups over 16
   * - ``cov_history_lost``, ``cov_history_forced``, ``cov_history_backlog``
     - a lost window, a cursor pushed forward, the input held for the history
   * - ``cov_history_rewind``, ``cov_history_rewind_wrap``
     - a rewind at arming, and one at the first wrap of the ring

The rate was measured on Poisson streams at W = 4 ns and D = 100 ns with no output stall. The two
overload tests offer one single every cycle whatever its time, so the held-back cycles show the
sorter's capacity. ``rate_340`` offers each single once the clock has reached its time (one cycle is
150.6 LSB), at the qualified rate of a 340 Mcps scan, and records how long a single waited.

.. list-table::
   :header-rows: 1

   * - test
     - stream
     - build
     - result
   * - ``overload_204``
     - 20,000 singles, 4.9 ns mean spacing, kill all
     - with delayed window
     - input held back 842 cycles (0.96 singles per cycle)
   * - ``overload_204``
     - as above
     - without delayed window
     - input never held back
   * - ``overload_425``
     - 20,000 singles, 2.35 ns mean spacing, highest energy
     - with delayed window
     - input held back 435 cycles (0.98 singles per cycle)
   * - ``overload_425``
     - as above
     - without delayed window
     - input never held back
   * - ``rate_340``
     - 30,000 singles, 4.9 ns mean spacing (204 M/s), take all
     - with delayed window
     - longest wait 20 cycles
   * - ``rate_340``
     - as above
     - without delayed window
     - longest wait 17 cycles
