Calibration and reorder
=======================

``fc_calib`` takes the merged stream of raw singles, decides the epoch of every single, looks up
its calibration entry, computes the calibrated time and energy, drops the singles that fail their
checks, and puts the rest back into calibrated-time order in ``fc_reorder``. It fires the epoch
switch and inserts the switch token into the stream. It accepts and delivers one item per cycle.
The arithmetic is given in :doc:`processing` and the ports in :doc:`interface`.

Pipeline
--------

A single is accepted into a two-entry skid buffer, so ``in_ready_o`` is a register. The epoch
stage takes the single at the head of the skid buffer and loads it into stage 1. From stage 1 to
stage 6 the pipeline moves every cycle and never stalls. Kept items are written into an 8-entry
staging FIFO that feeds the reorder buffer.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - epoch
     - switch compares, epoch tag and table bank, switch token insertion, cancel decision
   * - 1
     - table read issued to the bank of the single
   * - 2
     - table read in progress
   * - 3
     - table entry registered
   * - 4
     - calibrated time (one 48-bit add), two 14 x 6 partial products of the energy
   * - 5
     - 26-bit product
   * - 6
     - energy offset and clamp, then the dead, pile-up and window checks on the way out
   * - staging FIFO
     - 8 entries, each with the raw watermark of its slot
   * - reorder
     - 16 sorted entries

Every item loaded into stage 1 takes one of 8 credits and returns it when it leaves the staging
FIFO or is dropped at stage 6. The epoch stage loads only while a credit is free, so the staging
FIFO never overflows and the pipeline needs no stall signal. Eight credits cover the round trip,
so the stage sustains one single per cycle. A single accepted at the input reaches the reorder
buffer 8 cycles later at the earliest, and it leaves once its release condition holds.

The only banked setting read here is the pile-up reject enable. Both banks of it arrive as
``calib_bank_t [1:0]``, and a single at stage 6 reads the bit of its own epoch tag.

Each pipeline slot also carries a raw-time watermark, which is a lower bound on the raw time of
its own item and every item behind it. Because the merged stream is in raw-time order, the bound
at the epoch stage is the raw time of the single at the head of the skid buffer, or of the single
offered at the input when the buffer is empty. With neither, it is the later of the merge
watermark and the raw time of the last single loaded. The raw watermark R given to the reorder
buffer is the watermark of the head of the staging FIFO, or of the slot leaving stage 6 when the
FIFO is empty, held so that it never falls.

Epoch switch
------------

The epoch stage holds the active epoch tag and table bank, both 0 after reset. A switch is armed
while ``switch_req_i.arm`` is high. An armed switch fires in the first cycle in which one of the
following holds and a credit is free:

* a single at or above T has already been loaded (the switch is late),
* the single at the head of the skid buffer is at or above T,
* no single is held or offered and the merge watermark is at or above T.

In the cycle in which it fires, the head single is not loaded. The switch token takes its slot,
the epoch tag flips, and with ``table_swap`` the table bank flips. Every single loaded from then on
carries the new tag and reads the new bank. ``switch_ack_o.fired`` pulses in the next cycle with
the effective cut time, the late flag, and the new tag and bank. The switch does not fire again
until ``arm`` has fallen.

The register block asks for a cancel with a one-cycle pulse on ``switch_req_i.cancel``. The epoch
stage decides it in that cycle. If the switch is armed and does not fire in that cycle, it is
cancelled and ``switch_ack_o.cancelled`` pulses in the next cycle. The stage then ignores ``arm``
until it has fallen, exactly as after a firing. A cancel that meets the firing, or that finds no
armed switch, is dropped, and no ``cancelled`` pulse follows. Because the register block reads the
answer a fixed two cycles after it sent the pulse, the firing and the cancel can never both take
effect.

The effective cut time is T, except for a late switch. A late switch cuts at the raw watermark of
the epoch stage at that moment (the bound described above), which is never below the raw time of
the last single loaded. Every single of the old epoch then has a raw time at or below the cut, and
every single of the new epoch a raw time at or above it.

The token carries the old tag, the switch flags, the late flag and the cut time. It passes through
the pipeline with a sort time of the cut time minus 256 LSB, takes no table read and is never
dropped. It leaves the reorder buffer with ``cal_time`` set to the cut time. At most one token is
inside the unit, because the register block arms the next switch only after the sorter has
closed the old epoch.

Table access
------------

Each table bank is a single-port RAM of ``NumLinks * 1024`` entries. In every cycle a bank serves
the pipeline read of stage 1, a table read, or the held table write, in that order of priority. A
table read answers with ``table_valid_o`` and ``table_data_o`` two cycles after the request.

The register block announces every table access one cycle ahead on ``table_notice_i``, with its
bank and direction. When a read is announced for the active table bank, the epoch stage loads no
single in that cycle, so stage 1 holds no single of that bank when the read arrives. A token may
still be loaded, because it reads no table. The bank of the next single is the active table bank of
the notice cycle, and a firing in that cycle changes it only for singles loaded later.

A table write is placed in a one-entry held register and reaches its bank in the first cycle in
which neither the pipeline nor a table read uses that bank. Until then a pipeline read or a table
read of the same bank and entry takes the held data through a bypass, so the write is seen from the
cycle after its request. When a write is announced while the register is still occupied by a write
to the active bank, the epoch stage loads no single in that cycle, so the old write leaves in the
cycle in which the new one arrives. The register block issues at most one access per APB transfer.

A read of the active bank therefore costs one cycle of the epoch stage, and a write costs one only
when the stream has left no free cycle since the previous write. Accesses to the inactive bank cost
nothing. The assertions ``table_access_kept`` and ``table_held_free`` check that no access meets a
pipeline read and that no write arrives at an occupied register, so no access is lost.

Reorder buffer
--------------

The buffer holds up to 16 items sorted by calibrated time and then global crystal index. A token
sorts ahead of any single with its sort time. An item from the staging FIFO is compared with all
16 entries in parallel, and the entries at or after its place shift up by one as it is written in.
The head leaves in the same cycle if it is released, in which case the other entries shift down.

The head is released once its calibrated time is below R - 256. The comparison uses the threshold
of the previous cycle, which only delays release. When the buffer is full and an item waits in
the staging FIFO, the head is released without waiting for the threshold. Once the head is offered
on ``out_valid_o`` it stays offered and unchanged until it is taken.

A single from the staging FIFO is dropped and counted on ``count_reorder_o`` when it would precede
a single already released, or the head that is on offer. A token in that position is not dropped.
It waits until the offered head has left and is then placed at the front, so the sorter always
sees it before any single of the new epoch.

``out_wmark_o`` is the earlier of the head's calibrated time and R - 256, registered and held so
that it never falls. It is valid once R is valid. Every single leaves at or above the watermark.
A token can leave below it when the switch fired after the merge watermark had already passed its
cut time, or when a full buffer forced a release past its place. Such a token still precedes every
single of the new epoch, and the singles of the old epoch behind it are all below the cut time
plus 256 LSB.

Counters
--------

.. list-table::
   :header-rows: 1

   * - output
     - counts
   * - ``count_merged_o``
     - singles accepted at the input
   * - ``count_dead_o``
     - singles of dead crystals
   * - ``count_pileup_o``
     - pile-up singles dropped with pile-up reject set in their epoch
   * - ``count_window_o``
     - singles outside their energy window
   * - ``count_reorder_o``
     - singles dropped by the reorder buffer

Every output is registered and is 0 or 1 in a cycle. A single is counted under the first drop rule
that applies.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - assertion
     - checks
   * - ``calib_in``, ``calib_out``, ``reorder_out``
     - valid is held and the payload stable until ready
   * - ``table_access_kept``, ``table_held_free``
     - no table read meets a pipeline read on one bank, and no write arrives while the held write
       cannot leave, so no access is lost
   * - ``table_notice_first``
     - every table access was announced in the cycle before, with the same bank
   * - ``calib_cancel_pulse``, ``calib_cancel_or_fire``
     - ``cancelled`` lasts one cycle and never comes with ``fired``
   * - ``calib_credit_bound``, ``calib_staging_in_credit``, ``calib_staging_room``
     - credits and staging FIFO occupancy agree, so the FIFO never overflows
   * - ``calib_one_token``, ``calib_token_first``
     - one token at a time, and no single of the new epoch leaves before it
   * - ``calib_ack_pulse``
     - ``fired`` lasts one cycle
   * - ``reorder_sorted``, ``reorder_single_order``
     - entries stay sorted and singles leave in order of calibrated time and crystal
   * - ``reorder_no_overflow``
     - nothing is written into a full buffer

Cover points
------------

.. list-table::
   :header-rows: 1

   * - cover point
     - reached when
   * - ``cov_switch_cancel_firing``
     - a cancel request meets the firing of its switch
   * - ``cov_table_yield``
     - a single waits one cycle for a table access to the active bank
   * - ``cov_table_held_wait``
     - the held write waits because the pipeline reads its bank
   * - ``cov_table_pipe_bypass``, ``cov_table_read_bypass``
     - a pipeline read or a table read takes its entry from the held write
   * - ``cov_table_active_write``
     - a table write reaches the active bank
