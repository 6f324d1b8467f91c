..
   ----------------------------------------------------------------------------
   architecture.rst : microarchitecture of the reliability controller
   ----------------------------------------------------------------------------

====================================
Heathfield-BISR architecture
====================================

----------
1 Overview
----------

Heathfield-BISR wraps 256 KiB of SRAM in eight banks. Each bank holds 4,096
logical words of 64 data bits, stored as Hsiao SEC-DED (72,64) codewords in a
4,160-row array whose top 64 rows are spares. One clock and one asynchronous
active-low reset drive the whole block, and the target is 425 MHz (2,353 ps)
in ASAP7. The ports, registers and every behaviour seen at them are specified
in the interface specification. This document describes how the block is
built to meet it.

The figure below shows the units of the top level, ``hf_bisr``.

::

   AXI4 ---> hf_axi_port ---> one read beat and one write beat per cycle
                ^             |  broadcast, bank select = addr[5:3]
                | R, B        v
                |   +-- hf_bank x8 --------------------------------------+
                +---| hf_bank_pipe  L > A > S > C                        |
                    |   lock, in-flight write table, fault table         |
                    | hf_bank_events: 2-entry event queue                |
                    | hf_remap: CAM 64, 6 lookups, repair sequencer      |
                    | hf_march_elem: base, masks, compare                |
                    | hf_ecc: encode, syndrome, correct                  |
                    | hf_sram_wrap: 4,160 x 72, one port                 |
                    +----^-------------------------------+---------------+
                         | elements, sweep, boot March   | events, reports
                     hf_tmarch <----- diagnostic pairs --+
                         |                               v
                         +-----------------------> hf_diag: CAM 32, policy,
                                                   dispatch ---> hf_remap
   APB4 ------------------------------------------> hf_regs ---> irq_o

The table below lists the instances of the top level and what each holds.

+----------------+---------+----------------------------------------------------+------------+
| Instance       | Count   | Holds                                              | State      |
+================+=========+====================================================+============+
| hf_axi_port    | 1       | AR and AW queues, W FIFO, read and write issue     | built      |
|                |         | registers, R buffer, B queue                       |            |
+----------------+---------+----------------------------------------------------+------------+
| hf_bank        | 8       | hf_bank_pipe, hf_bank_events, hf_remap,            | built      |
|                |         | hf_march_elem, hf_ecc instances and hf_sram_wrap   |            |
+----------------+---------+----------------------------------------------------+------------+
| hf_tmarch      | 1       | initialization sweep, boot March (hf_boot_march),  | built      |
|                |         | pass scheduler, diagnostic pair queue, report      |            |
|                |         | forwarding                                         |            |
+----------------+---------+----------------------------------------------------+------------+
| hf_diag        | 1       | event intake, diagnosis CAM, repair policy,        | built      |
|                |         | dispatch                                           |            |
+----------------+---------+----------------------------------------------------+------------+
| hf_regs        | 1       | APB4 slave, controls, status, counters, remap      | built      |
|                |         | read-out and allocation                            |            |
+----------------+---------+----------------------------------------------------+------------+
| hf_scrub       | 1       | patrol timer and pointer, demand queue, one slot   | built      |
|                |         | in flight                                          |            |
+----------------+---------+----------------------------------------------------+------------+

The element engine and the remap sequencer are placed in each bank because
their data paths (base word, masked write data, compare) must meet the array
within one cycle. hf_tmarch chooses the words, paces the elements and
forwards their reports.

-------------------------------------
2 Clock, reset and initialization
-------------------------------------

The reset clears all control state, the remap and diagnosis CAMs included.
The arrays have no reset. After release hf_tmarch runs the boot March when
its strap is set (section 7.4) and then writes the zero codeword to every
logical word through the bank maintenance port ``MntInit``. The eight banks
are swept in lockstep, one row per cycle, and the next row starts when every
bank has taken the current one. The AXI port is enabled by the sweep's done
flag, which is also ``STATUS.INIT_DONE``, and hf_tmarch issues no element
before it. The APB port runs from the first cycle after release.

The strap ``init_hold_i`` parks the sweep until ``INIT_CTRL.GO`` is written,
which gives software time to restore a saved remap table through
``REMAP_ALLOC``. While parked, hf_tmarch writes no home row. The remap may
test and write spare rows (its tests ahead of need and the restore
migrations), and with at most one free entry in a bank it tests the
victims' home rows and may copy a victim back. Until ``INIT_DONE`` a
logical word holds zero or nothing and no host write is taken, so a
migration or copy-back whose locked read is granted before ``INIT_DONE``
writes the zero codeword whatever it read, and an uncorrectable read stops
neither. The lock keeps the sweep off the word until the close, so the
sweep cannot end in between. The sweep then writes zeros through the new
mapping as well (design rule, S-5). The sweep start is latched in
hf_tmarch, so a later write of ``GO`` neither stops nor restarts it.

A sweep request sets neither ``first`` nor ``lock``, so it opens no
sequence, and a bank takes it in any slot that no other source claims, at
the rank of other maintenance (section 4.2). During the sweep only the remap
competes with it, because no element, scrub slot or host beat starts before
``INIT_DONE``. A remap sequence holds the bank's sweep write in each slot in
which it makes an access, since its steps, chain continuations and repair
starts rank above the sweep, and in each slot in which it holds the lock on
the row that the sweep is writing. The banks advance in lockstep, so each
such slot in any bank delays the whole sweep by one cycle, and at worst the
delays of different banks do not overlap. The interface specification
(section 3.4) allows 4,200 cycles without repairs. Repairs run during the
sweep for allocations through ``REMAP_ALLOC``, written before ``GO`` or
after it, and for rows that the boot March found failing, whose single-fault
repairs are dispatched when the boot March has finished (section 7.4). The table below
gives the delay of each sequence that a repair can cause during the sweep,
in its bank.

+------+--------------------------------------------------------------+--------+
| Term | Sequence                                                     | Cycles |
+======+==============================================================+========+
| M    | migration: locked read at slot 0 and spare write at slot 4,  | 2 or 5 |
|      | and slots 1 to 3 as well when it locks the sweep's row       |        |
+------+--------------------------------------------------------------+--------+
| P    | test of the target spare on the repair path, when the test   | 11     |
|      | of that entry had not started at the decision                |        |
+------+--------------------------------------------------------------+--------+
| N    | test of the next free spare at the pointer, off the repair   | 8      |
|      | path                                                         |        |
+------+--------------------------------------------------------------+--------+
| V    | home-row tests of victims once at most one entry is free:    | 16     |
|      | two new victims, or one new victim and a test that the       |        |
|      | command cut, 8 accesses each                                 |        |
+------+--------------------------------------------------------------+--------+
| K    | a victim skipped in a cancellation: its home-row test on the | 20     |
|      | path when it was not prepared (11), and the copy-back to its |        |
|      | close at slot 8 on a home row that fails the zeros and ones  |        |
|      | after passing that test (9)                                  |        |
+------+--------------------------------------------------------------+--------+
| C    | the victim cancelled: its home-row test (11), the copy-back  | 36     |
|      | to its home write at slot 8 with the lock held from slot 0   |        |
|      | (9), the freed-spare test (11) and the migration (5)         |        |
+------+--------------------------------------------------------------+--------+

The terms combine as follows.

* A repair that finds a free entry costs M, then N while two or more
  entries stay free or V once at most one does (section 6.3), and P ahead of
  M when its target is untested. Without a failing test, P arises only
  before the first test at a pointer after reset. The test that follows an
  earlier repair of the bank is offered within 2 cycles of the remap's
  report being taken, while the next command of the bank follows only after
  diagnosis has taken that report, updated its entry and chosen again
  (section 9.3), so the test has started by then and runs on (section 6.3).
  P and V therefore never meet, because V needs at most one free entry, and
  so many repairs after reset. The worst cases are P + M + N = 24 and
  M + V = 21 cycles.
* A cancellation in a bank with s single-fault entries costs K for each
  victim skipped, C for the one cancelled and V after it, at most
  20 (s - 1) + 36 + 16 = 20 s + 32 cycles. Before ``INIT_DONE`` a victim
  is skipped only for its home row, because the copy-back writes the zero
  codeword whatever the spare read found. A restored spare holds the
  contents of its home row until the sweep writes it, often an
  uncorrectable word.
* A spare test that fails adds the test that follows it: the next pointer
  test after a background one (8), a further target test after one on the
  repair path (11), or, for a freed spare in a cancellation, the next
  victim, which leaves the home-row test, copy-back and freed-spare test of
  the failed one behind it (11 + 9 + 11 = 31).

``sweep_with_allocations`` runs 28 repairs that were requested before
``GO`` and 40 requested during the sweep, none of them a cancellation or a
failing test, and measures sweeps of 4,261 and 4,307 cycles against the
bounds of 4,872 and 5,160 that count every request.
``restore_cancel_before_go`` and ``restore_cancel_during_sweep`` run one
cancellation on a full bank of 64 restored entries and measure 4,125
cycles against 5,512, and the ``restore_cancel_*_spare_bad`` tests add a
freed spare that fails its test and measure 4,149 cycles against 5,543.
``restore_cancel_skip_home_bad`` skips a prepared victim for its home row
and measures 4,137 cycles against 5,512, with 9 cycles for the skip.
``restore_cancel_skip_unprepared`` builds the worst case of K. Its last
restore is written just before ``GO`` and the allocation follows at once,
so the first victim's home row is tested on the path, and two cells that
stick after that test close its copy-back at slot 8. The skip holds the
bank for 20 cycles from the test's first access to the copy-back's close.
The sweep loses 16 rows in them, because the copy-back makes no access in
slots 5 to 8, and takes 4,148 cycles against 5,536, which counts the last
restore as a repair in the sweep.

-------------
3 AXI port
-------------

Accepted AR and AW requests are decoded once (burst type, size, wrap mask,
unsupported combinations) and queued, eight of each. W beats wait in an
8-entry FIFO and may arrive before their AW. Each direction has one issue
register that walks the current burst and offers one beat per cycle to all
banks. The beat carries its bank number, and the bank it names answers ready
in the same cycle. When the AR queue is empty, an accepted AR loads the read
issue register in the same cycle, which gives the five-cycle read latency.

A read beat is issued only when the 8-entry R buffer has an entry free,
counting beats in flight in the banks, so a bank never waits on
``axi_rready_i``. Because reads are issued in acceptance order and each bank
has a fixed latency, beats return to the R buffer in issue order. Beats of an
unsupported burst carry an error flag, skip the banks and take their place
in the same order.

Every accepted AW takes one of eight write slots, and its tag travels with
each of its beats. A slot counts the beats not yet accepted by a bank and the
partial beats whose read has not been checked, and it collects the error
flag from the read-modify-write responses. B responses leave in slot order,
which is AW order, when the oldest slot has no beat pending. Consecutive
narrow beats of one burst that fall in the same word are merged in the issue
register before the word is offered, and a beat that leaves the word closes
it.

--------

--------
4 Bank
--------

4.1 Pipeline
============

Every access of every source passes through four stages in order. The table
below gives the work of each stage.

+----------------+----------+--------------------------------------------------------------+
| Stage          | Cycle    | Work                                                         |
+================+==========+==============================================================+
| L, lookup      | 1        | arbitration, lock and hazard checks, choice among the        |
|                |          | looked-up physical rows, encode of write data, macro driven  |
+----------------+----------+--------------------------------------------------------------+
| A, array       | 2        | macro read data registered, fault-table lookup on the        |
|                |          | registered physical row                                      |
+----------------+----------+--------------------------------------------------------------+
| S, syndrome    | 3        | syndrome registered with the raw codeword, raw word offered  |
|                |          | on the S tap                                                 |
+----------------+----------+--------------------------------------------------------------+
| C, correct     | 4        | correction and classification, result registered by its      |
|                |          | consumer (R buffer, read-modify-write merge, maintenance     |
|                |          | owner, event queue)                                          |
+----------------+----------+--------------------------------------------------------------+

An AR accepted in cycle 0 loads the issue register at the end of cycle 0 and
passes L in cycle 1. Its data is registered in the R buffer at the end of
cycle 4, so ``axi_rvalid_o`` rises in cycle 5 whether or not the word was
corrected. The macro input registers act as the L/A boundary.

The remap CAM is not placed behind the grant. hf_remap answers six lookups
in parallel, each fed from a register: the host read row and the host write
row (the port issue registers) and the row of each of the four maintenance
requests (every source drives its request from flops). The grant then picks
one of the six physical rows with a small mux. A read-modify-write
write-back uses the physical row stored in its in-flight entry at its read,
which is safe because a row's mapping cannot change while it has an entry.
This replaced the plan's single lookup on the granted row, which left the
macro address path about 290 ps short of the clock in synthesis.

The bank decides in L whether it takes a host beat in the same cycle it is
offered. The decision uses only registered bank state, the owner's close
input (which every source drives from a flop) and 12-bit compares of the
beat row with the lock row and the in-flight write rows, and it returns to
the port issue register in the same cycle.

4.2 Arbitration
===============

One access enters L per cycle. The table below gives the priority, highest
first.

+------------+--------------------------------------------------------------------+
| Priority   | Source                                                             |
+============+====================================================================+
| 1          | the next step of the open sequence                                 |
+------------+--------------------------------------------------------------------+
| 2          | a host beat held by a lock, the read before the write (section     |
|            | 4.5)                                                               |
+------------+--------------------------------------------------------------------+
| 3          | a chain continuation (section 4.3)                                 |
+------------+--------------------------------------------------------------------+
| 4          | read-modify-write write-back                                       |
+------------+--------------------------------------------------------------------+
| 5          | the first request of a sequence on the repair path (``first`` and  |
|            | ``repair`` set)                                                    |
+------------+--------------------------------------------------------------------+
| 6          | any other maintenance request that has waited 8 cycles or more     |
+------------+--------------------------------------------------------------------+
| 7          | host read and host write beats, alternating when both want the     |
|            | bank                                                               |
+------------+--------------------------------------------------------------------+
| 8          | other maintenance requests, round robin over ``MntInit``,          |
|            | ``MntMarch``, ``MntRemap`` and ``MntScrub``                        |
+------------+--------------------------------------------------------------------+

Only the sequences on the repair path set ``repair``: the repair sequences
(migration, cancellation with its home-row test, re-home, and the test of an
untested target inside a repair), element 0 of a diagnostic pair and the
first sequence of a remap chain. Background spare tests and transparent pass
elements run at priority 8 and age like any other maintenance, because at a
higher rank the spare tests started at a pass start held host reads for over
100 cycles. Repair starts of different sources take turns by the round robin
pointer, and so do aged requests.

A chain continuation or a repair start that waits reserves the bank. While
one is offered, no request of a lower priority opens a sequence, so that the
waiting request is delayed by at most the sequence that was open when it was
first offered. A request that opens no sequence (``first`` and ``last`` both
set) is not held back, because it takes one slot and the reserved request
was not eligible in that slot. No partial write other than a held one takes
an entry of the in-flight write table while such a request is offered
(section 4.4), so the write-backs ahead of it are those of the entries it
found and of the held write.

The host accept is decided from registered state and the host row's own
compares, so it never waits on the maintenance compares. To allow this, a
request at priority 1, 3, 5 or 6 claims the slot in the cycle it is offered
unless it was already waiting in the previous cycle and is still blocked.
Whether a waiting request is still blocked is worked out one cycle ahead, so
a host beat to its word that is offered for the first time in this cycle
does not count. A first request never claims while another source's
sequence is open, while a held beat waits or while a request of a higher
class reserves the bank. The owner of a locked sequence does not claim from
slot 11 of its sequence, where it makes no access (section 4.3). A claim
holds off the host beats at priority 7, and a step claim also holds off the
held beats.

The grant itself is exact and follows this order:

1. the owner's step, if it claims and is eligible,
2. a held read, then a held write, if eligible and no step claim is made,
3. the chain continuation, if it claims and is eligible,
4. the write-back,
5. a round robin over the eligible repair-start claims,
6. a round robin over the eligible aged claims,
7. a host beat, if no claim is made and no write-back is pending,
8. a round robin over all eligible maintenance requests.

A claim that turns out to be blocked therefore holds the host off for that
cycle only, and the slot goes to the next eligible class, or to any eligible
maintenance request. In the first cycle of a claiming request a priority-8
request can therefore take the slot ahead of an eligible host beat. From the
second cycle of waiting the ranking of the table is exact. The round robin
pointer moves to the source after the one granted by steps 5, 6 and 8, and
the owner's steps and chain continuations leave it in place.

4.3 Sequences
=============

A bank runs at most one sequence at a time (a March element, a remap
sequence or a scrub slot). A maintenance request with ``first`` set opens a
sequence for its source, whose later requests are its steps. The sequence
ends when the owner's request with ``last`` set passes L, or when the owner
pulses its close input (``mnt_close_i``), which applies after an access of
the same cycle. The close lets a March element keep its lock past its last
read until its last compare is known, and lets a copy-back end without its
write. Every source drives its close input from a flop. A request with
``first`` set from another source waits while a sequence is open, and a
request that would open a sequence also waits while a host beat is held
(section 4.5). While the owner offers nothing, other sources use L normally.

Every sequence keeps the port contract: with the slot of its first access
counted as slot 0, it makes its last access by slot 10 and ends by slot 11.
Assertions check that no sequence is longer than 12 cycles from its first
access to its end (``SeqLength_A``) and that a locked sequence makes its
last access by slot 10 (``LockLastAccess_A``). The March element (accesses
at slots 2 to 9, close at slot 11) and the remap sequences (last access by
slot 4) meet both.

A chain continuation is a request with ``first`` and ``chain`` set from the
source whose sequence ended last, while no other sequence has opened since.
It runs the next sequence of the same repair (element 1 of a diagnostic
pair, or the later sequences of a remap chain) at priority 3. One chain
continuation follows each sequence, and it waits while a host beat is held,
like any request that opens a sequence. The source may offer it in the
close cycle of its own sequence, and it is then taken as the first access
of the next sequence in that cycle when no host beat is held, no host write
is refused by the old lock in it and, for a locked continuation, the table
is not full. The old sequence ends with the close and the new one opens in
the same cycle. A request with ``chain`` set that does not qualify is served
by its other fields, so the flag has no effect on sources that never set
it. A chain continuation takes the lock at once, as a repair start does
(section 4.5).

The table below gives the wait of a chain continuation, counted from the
cycle it is first offered in the close cycle, or in the cycle after the last
step, to the cycle it passes L.

+------------------------------------------------+------------------------------+
| Work ahead of the chain continuation           | Wait, cycles                 |
+================================================+==============================+
| held read, then held write of the old word     | 2 (``ChainGapBound_A``)      |
+------------------------------------------------+------------------------------+
| as above, with a held partial write on the     | 6 (``ChainWaitBound_A``)     |
| chain's row behind three older entries         |                              |
+------------------------------------------------+------------------------------+

The held read passes in the close cycle or the cycle after the last step,
and the held write in the next cycle (cycle 1). No lock is taken while the
table is full, and the last entry stays free while the lock is held
(sections 4.4 and 4.5), so the held write always finds an entry and at most
three older entries remain. While the chain is offered no other partial
write takes an entry. The older entries were taken before the close and
write back in cycles 2 to 4, the held write's read merges in cycle 4 and its
write-back passes in cycle 5, and the chain passes in cycle 6. A locked
chain that finds the table full waits for one of these write-backs, which is
within the same figure. ``ChainGapBound_A`` counts the cycles of the wait in
which the chain does not wait on the table and allows 2, and
``ChainWaitBound_A`` allows 6 in all.

4.4 Partial writes and the in-flight write table
================================================

A write beat with all eight strobes set is encoded and written in L. Any
other write beat becomes a read-modify-write. Its read passes L, A and S, and
in C the corrected word is merged with the strobed bytes and registered. The
merged word is encoded and written back in a later L slot at priority 4. If
the read was uncorrectable, or showed any error in detect-only mode, the
write-back is dropped and the beat reports SLVERR through its write slot.

Each bank keeps an in-flight write table of 4 entries, keyed by logical row,
which also stores the physical row found at the read. A read-modify-write
holds an entry from the L slot of its read until the L slot of its
write-back. An entry whose write-back is dropped is free for accesses that
enter L two cycles after its read was in C. Any logical access to a row with
an entry, from any source, waits in L, and a partial write waits while the
table is full. While a lock is held, a partial write that is not held by it
also waits when only one entry is free, so that a held partial write always
finds an entry. While a repair start or a chain continuation is offered, a
partial write that is not held waits as well. Without this rule partial
writes to other rows refill the table while such a request waits on an entry
of its own row, and their write-backs pass ahead of it. Maintenance accesses
with ``phys`` set skip the lookup, the lock and the table, which is used for
spare rows and the boot March.

4.5 Word lock
=============

A bank holds at most one lock, a logical row and an owner. The lock is taken
in the cycle the first request of a locked sequence passes L, and only when
the in-flight write table has no entry for that row. While it is held, every
access to that row from another source waits in L. The lock is released with
the end of its sequence (section 4.3), and a host read may already use the
row in the cycle of the owner's close. A chain continuation that takes the
close cycle takes its own lock in that cycle.

A transparent pass element waits to take the lock while a host beat to its
row is offered, so that beats already queued for the word go first. Every
cycle in which it waits with such a beat offered is counted, and after
``LockAgeLimit`` (16) counted cycles host beats no longer hold it back. It
then takes the lock at the rank of section 4.2, although a beat is offered.
The count belongs to the request and restarts only when the request passes
L, so a stream of beats to one word delays an element by 16 cycles at most.

A repair start or a chain continuation takes the lock without waiting for
host beats to its row, because it lies on the 256-cycle repair path. A
repair of a word found by a host read needs four locked starts (the two
diagnostic elements, a cancellation copy-back and the migration), and a wait
of 16 cycles on each would take the budget of section 12 past the bound.
Beats offered at the take are held as below. No lock is taken while the
in-flight write table is full. The table then holds at most three entries
at the take and, by the rule of section 4.4, still at most three when the
held beats pass, so a held partial write never waits for a write-back.

A host beat is held from the first cycle a lock refuses it, or from the
cycle in which a lock is taken on its row while it is offered, until it
passes L. Held beats rank right below the owner's steps, the read before the
write, and no sequence opens in the bank while a beat is held. The table
below gives the latest slot in which each held beat passes, with slot 0 the
cycle in which the lock was taken.

+----------------------------------------------+----------------+-----------------+
| End of the locked sequence                   | Held read      | Held write      |
+==============================================+================+=================+
| last access at slot 10 or earlier            | 11             | 12              |
+----------------------------------------------+----------------+-----------------+
| close pulse at slot 11                       | 11             | 12              |
+----------------------------------------------+----------------+-----------------+

A beat held from slot 0 therefore passes within 12 cycles (``HoldLimit``),
and a beat that arrives later passes sooner. Three rules keep the bound for
every pattern of maintenance requests that keeps the port contract. The
owner does not claim at slot 11, so a request it offers in its close cycle
cannot hold off the held read while a write-back takes the slot (this
pattern once held a write 13 cycles). A held partial write finds an entry
free, by the rules of section 4.4 and above. A chain continuation leaves the
close cycle to a host write that the old lock refuses, which would otherwise
be held through the next sequence. Host reads and partial writes never wait
for room in the event queue (section 4.9), so every cycle of the wait
counts. ``LockWaitRead_A`` and ``LockWaitWrite_A`` check the 12 cycles on
every held beat.

A host read may use the word in the close cycle because the close comes
from a flop, the owner makes no access after it, and the fault-table entry
that an element writes in that cycle is in place for the A-stage lookup of a
read that entered L with the close. Without this rule an element that takes
the lock with both a read and a write offered would pass the write at slot
13. Host writes and maintenance requests of other sources still wait in the
close cycle, so every host write to the word lands after the close. The
pipeline model checks the hold for beats that arrive after the lock is
taken, and does not model the lock count.

A repair start passes L at most 16 cycles after it is first offered
(``RepairStartBound_A``). The table below gives the worst case, a locked
sequence of another source that opened in the cycle before the offer with
three entries in the table. Cycle 0 is the first cycle of the offer.

+----------------------------------------------------+-----------+
| Work ahead of the repair start                     | Cycles    |
+====================================================+===========+
| slots 1 to 10 of the open sequence                 | 0 to 9    |
+----------------------------------------------------+-----------+
| close at slot 11, with the held read               | 10        |
+----------------------------------------------------+-----------+
| held partial write, into the fourth entry          | 11        |
+----------------------------------------------------+-----------+
| write-backs of the three older entries             | 12 to 14  |
+----------------------------------------------------+-----------+
| write-back of the held write, on the row of the    | 15        |
| repair start                                       |           |
+----------------------------------------------------+-----------+
| repair start passes L                              | 16        |
+----------------------------------------------------+-----------+

No other partial write takes an entry while the repair start is offered
(section 4.4), every other source is held off by the reservation of section
4.2, and host beats by the claim. A sequence without a lock has no held
beats and may leave four entries, which write back in cycles 11 to 14. A
chain continuation or a repair start of another source that passes first is
a repair-path sequence ahead, which the budget of section 12 counts as an
item of its own, so the count starts again at its grant.

SymbiYosys proves the hold of a held read for the whole bank pipeline. For
the arbiter and write table with unconstrained maintenance sources that keep
the port contract, it proves the hold of both held beats, the chain gap of
2, the chain wait of 6 and the repair-start wait of 16 (verification plan,
section 11.4).

4.6 Scrub watch
===============

A maintenance read with ``watch`` set arms a watch on its logical row and
keeps the physical row that it read. A host write accepted to that row, full
or partial, or a lock taken on it, disarms the watch. A maintenance write
with ``cond`` set is performed only while the watch is armed on its row, and
otherwise it is dropped and answered with ``dropped`` set. For a write with
``phys`` set, its row is the physical row that the watched read went to. The conditional write also disarms the watch. This is how a
scrub write-back loses to a host write (section 8).

4.7 Fault table
===============

Each bank keeps a fault table of 4 entries, each a physical row with two
known hard-fault bit positions p and q. The entry for the accessed row is
looked up in A, and C corrects a read whose syndrome equals ``H[p] ^ H[q]``
at both bits, with the status ``EccPair``. Every other syndrome is decoded as
usual. A set for a listed row updates it, and a set with the table full is
refused and reported on ``fault_full_o``.

Two units set entries. The March element engine sets one in its close cycle
when two or more bits failed, visible to any access that enters L from slot
11. hf_diag sets one when merged reports reach a second hard bit for a row,
four cycles after it takes the report, and holds the dispatch to that bank
for two more cycles. When both sets meet in one cycle the element's wins and
the other is applied a cycle later. hf_remap clears an entry: a migration
clears the old row's entry in the step that releases the lock, and a
cancellation clears the freed spare's entry in the step of its copy-back
(protocol models, decision 5).

With the table, a word found with two hard faults stays readable, and no
write to it is lost, until it is served from a spare and for as long as it
stays unrepaired. When the table is full the word is protected by flagging
alone.

4.8 Maintenance ports
=====================

Each bank has four maintenance sources (``MntInit``, ``MntMarch``,
``MntRemap`` and ``MntScrub``) and one shared response bus. ``MntInit`` and
``MntScrub`` are bank ports, and the March engine and hf_remap drive the
other two inside the bank. The table below gives the fields of a request.

+------------+------------------------------------------------------------------+
| Field      | Meaning                                                          |
+============+==================================================================+
| write      | write ``wdata``, otherwise read                                  |
+------------+------------------------------------------------------------------+
| phys       | ``row`` is physical, with no lookup, lock or table check         |
+------------+------------------------------------------------------------------+
| row        | logical row, or physical row when ``phys`` is set                |
+------------+------------------------------------------------------------------+
| wdata      | raw 72-bit codeword, written as given                            |
+------------+------------------------------------------------------------------+
| first      | opens a sequence, and takes the lock when ``lock`` is set        |
+------------+------------------------------------------------------------------+
| last       | ends the sequence and frees its lock                             |
+------------+------------------------------------------------------------------+
| lock       | the sequence holds the word lock                                 |
+------------+------------------------------------------------------------------+
| watch      | arms the scrub watch with this read                              |
+------------+------------------------------------------------------------------+
| cond       | write only while the scrub watch is still armed                  |
+------------+------------------------------------------------------------------+
| repair     | the sequence lies on the repair path: its first request has      |
|            | priority 5 and takes the lock without waiting for host beats     |
+------------+------------------------------------------------------------------+
| chain      | the first request continues the source's repair from the end of  |
|            | its sequence before, at priority 3 (section 4.3)                 |
+------------+------------------------------------------------------------------+

Every maintenance access answers once, in C, on the response bus with its
source, physical row, raw and corrected codewords, syndrome, bit position,
status and, for a write, the ``dropped`` flag. The S tap offers the raw word
of every maintenance access in S (zero for writes) with its source, one
cycle before C, which the element engine needs for its base.

The ``MntScrub`` port takes its request into a two-entry skid buffer
(``hf_skid``) and its close into one flop, because hf_scrub drives all eight
banks from one request register. ``scrub_ready_o`` is the registered ready of
the buffer, and the arbitration sees a scrub request one cycle after it is
offered at the earliest. The scrub closes only after the answer to its last
access, so the extra cycle keeps the close behind every request of its
sequence (``ScrubCloseLast_A``). A later step of a scrub sequence addresses
a physical row and passes L in the cycle it reaches the arbitration
(``ScrubStepAtOnce_A``, section 8.1).

A path from an input port of a unit to one of its output ports leaves no
time under the port budget of the constraints, in which each unit takes
half the period on its side of a port between two units. The table below
lists the paths of this kind that remain in the four units at the ports.

+---------------+------------------------------+------------------------------+--------------------------------+
| Unit          | From                         | To                           | Reason kept                    |
+===============+==============================+==============================+================================+
| hf_bank       | ``init_valid_i``,            | ``init_ready_o``,            | the boot March and the sweep   |
|               | ``init_req_i``               | ``host_rd_ready_o``,         | count each answer three cycles |
|               |                              | ``host_wr_ready_o``          | after their grant and must     |
|               |                              |                              | issue a row a cycle            |
+---------------+------------------------------+------------------------------+--------------------------------+
| hf_bank       | ``host_rd_*``, ``host_wr_*`` | ``host_rd_ready_o``,         | the host accept is decided in  |
|               |                              | ``host_wr_ready_o``,         | the cycle the beat is offered, |
|               |                              | ``init_ready_o``             | which the 5-cycle latency needs|
+---------------+------------------------------+------------------------------+--------------------------------+
| hf_bank       | ``pair_valid_i``             | ``elem_ready_o``             | element engine (section 7.1)   |
+---------------+------------------------------+------------------------------+--------------------------------+
| hf_axi_port   | ``enable_i``                 | ``axi_awready_o``,           | block outputs, met with        |
|               |                              | ``axi_wready_o``,            | 448 ps to spare                |
|               |                              | ``axi_arready_o``            |                                |
+---------------+------------------------------+------------------------------+--------------------------------+
| hf_regs       | the APB address and controls | ``apb_prdata_o``,            | APB read without wait states,  |
|               | and the status inputs        | ``apb_pslverr_o``,           | block outputs, met with 211 ps |
|               |                              | ``apb_pready_o``             | to spare                       |
+---------------+------------------------------+------------------------------+--------------------------------+

hf_scrub has none. The figures come from synthesis of each unit as its own
top at the slow corner.

4.9 Events
==========

Each host read or read-modify-write read whose status is not clean raises an
event in C with the logical and physical row, status, syndrome and bit
position. The bank counts it at once for ``HOST_CE_COUNT`` or
``HOST_UE_COUNT`` and puts it in a 2-entry event queue (``EventDepth``)
towards hf_diag. Every row is queued once at most, and uncorrectable events
sit ahead of correctable ones. The table below gives what an event does, by
what the queue holds after the head that diagnosis takes in the same cycle.

+------------------------------------+------------------------------------------------+
| Event and queue                    | Action                                         |
+====================================+================================================+
| row queued, same class             | replaces the queued event in place, so the     |
|                                    | queue keeps the newest syndrome, and keeps its |
|                                    | ``readable`` bit                               |
+------------------------------------+------------------------------------------------+
| uncorrectable, row queued          | takes the correctable entry out and goes in    |
| correctable                        | behind the last uncorrectable event, with      |
|                                    | ``readable`` set                               |
+------------------------------------+------------------------------------------------+
| correctable, row queued            | sets ``readable`` in the uncorrectable event,  |
| uncorrectable                      | which otherwise wins                           |
+------------------------------------+------------------------------------------------+
| uncorrectable, new row             | goes in behind the last uncorrectable event,   |
|                                    | and a full queue loses its youngest            |
|                                    | correctable event                              |
+------------------------------------+------------------------------------------------+
| uncorrectable, new row, both       | handed to the demand scrub (``handover_o``)    |
| entries uncorrectable              |                                                |
+------------------------------------+------------------------------------------------+
| correctable, new row               | goes at the tail, or is lost when the queue is |
|                                    | full                                           |
+------------------------------------+------------------------------------------------+

The queue builds its next state for both outcomes of the take of this
cycle, and diagnosis's ready only selects one. Both heads that the next
state would give, valid and uncorrectable or not, leave the bank as
``event_next_o``, so that diagnosis can grant the queue in the cycle before
it takes the head (section 9.1).

The handover is decided from the registered entries and leaves out the pop
of the same cycle, which keeps the intake's ready off the path to hf_scrub.
A third uncorrectable row can therefore be handed over in a cycle in which
diagnosis takes the head. It leaves the bank on the demand tap of section
8.2 with ``demand_uncorr_o`` set, whatever ``DEMAND_EN`` says, and with the
physical row and syndrome of the read (``demand_phys_o``,
``demand_syndrome_o``), which the scrub slot reports for it (section 8.4).
Every lost correctable event pulses ``event_drop_o``, and a merged event is
not counted.

The ``readable`` bit of an event tells diagnosis that a read of the row
merged into the uncorrectable event found the row correctable, so a
flagged word that the host rewrote between the two reads loses its flag
(section 9.2). The pipeline raises every event with the bit clear.
``ReadableKept_A`` checks that the merge sets it and ``ReadableUncorr_A``
that only an uncorrectable event carries it.

An uncorrectable event with no uncorrectable event of another row queued is
at the head of the queue in the cycle after C, three cycles after its array
read in A. This is T1 of the budget of section 12. ``EventFromRead_A`` in
hf_bank ties the event to the array read, and ``UncorrAtHead_A`` in
hf_bank_events checks the head.

The queue never refuses an event, so host reads and partial writes enter L
whatever it holds. A wait for queue room would let a stream of
uncorrectable reads to the bank keep a held beat, and with it every
sequence of the bank, waiting without bound (design review, R-3).


------
5 ECC
------

hf_ecc is split into three combinational blocks: ``hf_ecc_enc`` in L, and
``hf_ecc_syndrome`` and ``hf_ecc_correct`` on either side of the S register.
The column table is a constant package generated by a short script from the
construction rule of the interface specification, section 6.2. The decoder
reports the syndrome, the bit position 0 to 71 and the corrected codeword.
The columns are chosen so that every syndrome bit is an XOR of 27
codeword bits, and because every column has odd weight, a single-bit error is
told from a double one by the parity of the syndrome.

In detect-only mode the host read and read-modify-write paths treat any
nonzero syndrome as an error and return no corrected data. The mode is
sampled per host beat in L. Sweep, scrub, test and repair keep correcting in
that mode.


--------
6 Remap
--------

6.1 Entries, pointers and lookup
================================

The hf_remap of each bank holds 64 entries. Entry i owns spare row
4,096 + i and is free, valid (logical row, class and a cancellable flag) or
retired. A free entry also carries a tested flag, and a valid single-fault
entry a prepared flag, set while its home row has passed the spare test
(section 6.3). RC2F is the next index for a multi-fault word, counting up
from 0, and RC1F the next index for a single-fault word, counting down from
63, following "Reliability of ECC-Based Memory Architectures with Online
Self-Repair Capabilities", section "Remap CAM Strategy". Both are signed
8-bit values, so RC2F reaches 64 and RC1F -1. Valid multi-fault entries lie
below RC2F and valid single-fault entries above RC1F, and the CAM is full
when RC2F exceeds RC1F. Allocation skips retired entries and moves the
pointer past them.

Each of the six lookup ports compares its row with every valid entry (one
12-bit compare per entry and port, the valid decode shared) and returns one
physical row. Entries hold logical rows only, so a lookup never leads to
another entry and no chain can form. A new entry turns valid at the edge
that ends the cycle in which its spare write passes L. An allocation for a
row that already has a valid entry is reported as ignored unless it is a
re-home. A read-out port gives one entry (registered), both pointers and a
16-bit change counter for hf_regs.

Registered selectors beside the entries name the two lowest cancellable
single-fault entries (the first and second victim) while at most one entry
is free, the lowest single-fault
entry when it is not cancellable, and the next free spare due for its retest.
The command row is searched from the command port in the cycle the command
is taken, so the decision follows in the next cycle.

6.2 Sequences
=============

hf_remap takes one command at a time from hf_diag (row, class, re-home) and
reports its outcome (repaired, unrepaired or ignored, with the entry). Its
sequences run on ``MntRemap`` with the request fields held in flops. Each
lasts at most 12 cycles and takes the lock only where it moves data. The
table below lists them, with slot 0 the cycle of the first access.

+------------------+--------------------------------------------------------------------+
| Sequence         | Steps                                                              |
+==================+====================================================================+
| Spare test       | Eight raw accesses on an unused row: write zeros, read, write      |
|                  | ones, read, write the ``0x55`` pattern, read, write its            |
|                  | complement, read. On the repair path three more reads follow, so   |
|                  | the last access (slot 10) meets the answer of the last compare     |
|                  | read and the sequence planned on a pass follows at once. Any       |
|                  | mismatch retires a spare, and two or more failing bits fail a home |
|                  | row. A target spare that fails is retired and the decision is      |
|                  | taken again on the settled table, so the next target's test starts |
|                  | 4 cycles after the failing test's last access, with no access in   |
|                  | between.                                                           |
+------------------+--------------------------------------------------------------------+
| Migration        | Lock the word, read it through the lookup and the fault table,     |
|                  | write a tested spare at slot 4, set the entry valid in the cycle   |
|                  | the spare write passes L, clear the old row's fault-table entry    |
|                  | and release. From ``INIT_DONE`` on, if the read is uncorrectable,  |
|                  | close without writing and report the word as not copied. Before    |
|                  | it, write the zero codeword, whatever the read found.              |
+------------------+--------------------------------------------------------------------+
| Copy-back        | Lock the victim's word and read its spare at slot 0, write zeros   |
|                  | to its home row at slot 1 and read them at slot 2, write ones at   |
|                  | slot 3 and read them at slot 4, then write the word home at slot 8 |
|                  | and free the entry in that cycle. The sequence closes without the  |
|                  | home write when the spare read is uncorrectable (at slot 4) or     |
|                  | the two home reads show two or more failing bits (at slot 8).      |
|                  | Before ``INIT_DONE`` the home write carries the zero codeword, and |
|                  | an uncorrectable spare read does not close the sequence.           |
+------------------+--------------------------------------------------------------------+
| Re-home          | Migrate from the old spare to a tested spare of the new class, and |
|                  | in one cycle set the new entry valid and retire the old one.       |
+------------------+--------------------------------------------------------------------+

The zeros and ones of the copy-back catch a stuck cell that appeared in the
home row after the victim was prepared. Transition and coupling faults that
appeared since are left to the next retest (section 6.3). A multi-fault word
with no victim left is reported unrepaired and keeps its fault-table entry.
A single-fault command that finds no free entry is reported unrepaired too,
and hf_diag leaves the word to ECC.

The plan's migration copied the raw word when its read was uncorrectable, so
that the error stayed flagged. The protocol models showed three ways that
loses a word (cases 1 to 3): a write that opposes two unlisted stuck cells,
a single-fault repair that meets a second cell, and a soft flip before the
copy into a spare that failed after its test. A migration now never copies
an uncorrectable word, and hf_diag keeps the entry and retries once a clean
or corrected read or a host write shows the word readable (decision 1). The
plan's cancellation only said that the victim joins the multi region, and
decisions 2 and 6 fix how the pointers move.

6.3 Spare tests ahead of need and per pass
==========================================

The sequencer keeps the free entry at each pointer tested, starting a test as
soon as an allocation or a retirement moves a pointer onto an untested
entry. Once at most one entry is free and ``boot_done`` is high, it also
keeps the first and second victim prepared: their home rows get the spare
test as soon as either victim changes (a new single-fault entry, a
cancellation, a retirement, an entry made not cancellable). Victims are not
prepared earlier, because with many free entries every single-fault repair
would bring a new first victim. A home row with two or more failing bits
makes its entry not cancellable, and while no entry is free the lowest
single-fault entry that is not cancellable joins the multi-fault region at
once, with RC1F set to it and RC2F to it plus one. All of this runs off the
repair path, and the next victim is prepared in turn.

A pass start from hf_tmarch marks every free spare and every single-fault
entry for a retest. The two victims are retested at once, and their earlier
result stands until the new one is in. The free spares are retested at most
one per 1,024 cycles, so 64 of them take 65,536 cycles, well inside the
shortest pass of about 1.05 million cycles. Every test off the repair path
carries ``repair`` clear and runs at the priority of other maintenance. A
command that arrives while the first request of such a test still waits for
its grant takes the test's place: the chain's first request is loaded over
it in the request register, as the element engine parks a pass element
(section 7.1). The test is dropped and starts again after the repair,
because its entry still asks for it. A command that arrives during a victim
test or a retest that has started ends it at its next access with ``last``
set, and its result is dropped. The test of an entry at a pointer that has
started runs on, because the command may need that entry, and the decision
follows its verdict. The input ``hold_i`` keeps new sequences from starting
while the boot March tests the spare rows.

6.4 Faults in a spare
=====================

A mapped word is re-homed only for cells that a March element proved in its
spare. An uncorrectable read of the word, or (once built) a recurring scrub
correction, asks hf_diag for a diagnostic pair on the spare first, so a soft
error cannot use up the spares of a bank one re-home at a time. The plan
also accepted a scrub verify read as proof, and the protocol models showed a
soft flip that lands between the write-back and the verify read retiring a
spare with no faulty cell (case 5, decision 3).

6.5 Repair chain
================

A repair runs as one chain of sequences on ``MntRemap``. With a tested free
spare at the pointer of its class the chain is the migration alone. With the
CAM full it is the copy-back of the first victim, the test of the freed
spare, and the migration into it. The first sequence sets ``repair`` on its
first request. Each later one sets ``chain`` (and ``repair``) and is offered
from the cycle after the last access, or the close, of the one before. The
cancellation frees the victim with both pointers moved to its entry, and the
migration then takes it from RC2F. Single-fault entries below the victim,
which are all not cancellable, join the multi-fault region in the same
cycle.

One failure on the path is absorbed by the second prepared victim. A freed
spare that fails its test is retired, and a copy-back that closes without its
home write leaves its victim in the multi-fault region (RC1F set to it and
RC2F to it plus one). Either way the copy-back of the second victim follows
back to back. A victim that a home-row report made not cancellable during
its copy-back is kept in its spare the same way. A further failure takes
the decision again.

A victim is not prepared when a command replaced or cut its preparation
test. This happens to the second victim, and to the first as well when
repair commands follow each other within a few cycles. The home row of such
a victim is tested on the path, in front of its copy-back, and two or more
failing bits there move the victim to the multi-fault region, after which
the chain goes on with the next victim. Each such test adds its 11 accesses
and a link to the chain, and ``ChainLength_A`` counts it.

The table below gives the exact figure of each part of the repair budget
that the remap owns, with the assertion that checks it. The arbiter's gap
between two sequences of one chain is counted at 2 cycles, the bound that
the arbiter keeps for a request with ``chain`` set.

+---------------------------------------------+----------+------------------------------+
| Part                                        | Cycles   | Assertion                    |
+=============================================+==========+==============================+
| command accepted to the first request of    | 2        | ``RemapOfferBound_A``        |
| the chain offered                           |          |                              |
+---------------------------------------------+----------+------------------------------+
| command accepted to the first request of    | 3        | ``RemapOfferBound_A``        |
| the chain offered as the continuation of a  |          |                              |
| background test cut at its next access      |          |                              |
+---------------------------------------------+----------+------------------------------+
| first access of the chain to the spare      | 28       | ``ChainLength_A``            |
| write of the migration: copy-back through   |          |                              |
| its home write (9), gap (2), test (11), gap |          |                              |
| (2), migration up to its spare write (4)    |          |                              |
+---------------------------------------------+----------+------------------------------+
| one failure on the path: a further          | 24       | ``ChainLength_A``            |
| copy-back (9), gap (2), test (11), gap (2)  |          |                              |
+---------------------------------------------+----------+------------------------------+
| one victim tested on the path: its home-row | 13       | ``ChainLength_A``            |
| test (11), gap (2)                          |          |                              |
+---------------------------------------------+----------+------------------------------+

The acceptance figure counts the decision cycle and the cycle in which the
request register loads. A background test whose first request still waits
adds nothing, because the chain's first request replaces it (section 6.3).
One whose first access passes L in the cycle after acceptance ends with its
next access, and the chain's first request then follows it with ``chain``
set, one cycle later but at priority 3. The acceptance figure grows by one
cycle when a home-row report or a table change lands in the cycle of
acceptance, by one cycle per retired entry that a pointer still steps past
while a free entry exists, and by the rest of a pointer test that had
started. ``RemapOfferBound_A`` leaves these cycles out of its count. None of
them occurs with the CAM full, so the remap part of the chain start is 2
cycles, or 3 cycles to a continuation. A command restored during the boot
March waits under ``hold_i`` until the spare rows are done (interface
specification, sections 8.4 and 8.5), for thousands of cycles, and the check
leaves that wait out as well.

The failure figure is the worst of the three cases: a freed spare
that fails (24), a copy-back whose home reads fail (11) and a copy-back whose
spare read is uncorrectable (7).

--------
7 Test
--------

7.1 Element engine
==================

``hf_march_elem`` in each bank runs one element at a time on ``MntMarch``,
either a transparent pass element from hf_tmarch or one of the two elements
of a diagnostic pair from hf_diag. Each element has two variants. With E the
even bits and O the odd bits of the 72-bit codeword, element 0 writes B xor
O, B xor all ones, B xor E and the restore value, and element 1 writes B xor
E, B xor all ones, B xor O and the restore value. A read follows every
write. Neighbouring bits have opposite parity, so each pair sees every
transition of either bit with the other held at either value, which
idempotent, inversion and state coupling faults need.

R1 passes L at slot 0 with ``first`` and ``lock`` set, on the row the lookup
gives. The base B is the raw R1 word taken from the S tap at slot 2, where it
feeds the first write in the same cycle through one XOR, so the masked
writes never depend on correction. The writes go at slots 2, 4, 6 and 8 and
the reads at 3, 5, 7 and 9. Each read is compared with the value written
before it, and failing bits collect into a 72-bit mask with a count per
polarity. The R1 status is known at slot 3 and registered by slot 4, in time
for the restore at slot 8. The engine closes at slot 11 after its last
compare and, when two or more bits failed, writes the fault table in the
same cycle with p < q the two lowest failing bits. The host is therefore held
12 cycles at most. The close registers the failing bits, and the counts by
polarity follow in the next cycle, so the engine can start its next element
in the close cycle. A pass element with a failing bit is reported through
the pass report register, and the engine takes no new pass element while
that register or the count stage holds a pass report, so the March stalls
rather than drops.

The restore value is the corrected codeword when R1 was correctable (single
bit or listed pair) and B otherwise (decision 4). The plan always restored B.
A soft flip in B next to a no-rise cell then left two errors in a word that
had been correctable (case 6, design rule S-4).

A diagnostic pair arrives on ``pair_valid_i`` and ``pair_row_i`` and is held
from the handshake until its report is taken, and ``pair_ready_o`` is low
for that time. The engine starts element 0 in the cycle it takes the
pair when it is idle. A pass element whose first read has not passed L is
parked: its request is replaced by element 0's, and it starts again, with a
new lock count, after the pair. A pass element that holds the lock runs to
its close, and element 0 is offered in that close cycle with ``chain`` set.
Element 1 follows element 0 in the same way, offered with ``chain`` set from
element 0's close cycle. Both elements set ``repair`` on every request.

Element 1 accumulates its failing bits on top of element 0's, so its close
sees the merged mask. Element 0 writes the fault table when it alone failed
two or more bits, and element 1 writes it from the merged mask when element
0 did not, with p < q the two lowest bits of both elements. The pair is
therefore listed before the word is released. The pair has one report, with
``diag`` and ``second`` set, the merged mask, its counts by expected
polarity, the status of element 0's R1, and ``pair_set`` when either element
wrote the table. It goes through the pair report register, separate from the
pass report register, so a pass report that waits never delays a pair.

The table below gives the cycles of a pair, counted from the pair taken by
the engine and from element 0's first access, with the assertion of each.

+------------------------------------------+-------------------+----------------------+
| Interval                                 | Cycles            | Assertion            |
+==========================================+===================+======================+
| pair taken to element 0's first request  | 1                 | ``PairStartBound_A`` |
| offered, engine idle or pass element     |                   |                      |
| parked                                   |                   |                      |
+------------------------------------------+-------------------+----------------------+
| the same, behind a pass element that     | 11 at most        | ``PairStartBound_A`` |
| holds the lock or takes it in that cycle |                   |                      |
+------------------------------------------+-------------------+----------------------+
| element 0's first access to element 1's  | 22 + chain wait   | ``PairLength_A``     |
| close                                    |                   |                      |
+------------------------------------------+-------------------+----------------------+
| element 1's close to its report offered  | 2                 | ``PairRptAtClose_A`` |
| by the engine                            |                   |                      |
+------------------------------------------+-------------------+----------------------+

The chain wait is the number of cycles from element 0's close to element
1's first access, 0 when element 1 passes L in the close cycle and 6 at most
(section 4.3). Behind a pass element the start takes longer, but that
element is then the only sequence open in the bank, so the pair's first
access follows its close as a chain.

7.2 Pass scheduler
==================

hf_tmarch starts one element every ``MARCH_CTRL.INTERVAL`` cycles (16 at the
least) while ``ENABLE`` is set and ``INIT_DONE`` has risen. Word w is row w
div 8 of bank w mod 8, computed with shifts, and each word gets element 0
and then element 1. Each pass start pulses ``pass_start`` to every hf_remap,
and the end of a pass advances ``PASS_COUNT``. Diagnostic pairs do not pass
through hf_tmarch, because hf_diag sends them to each bank's engine
directly (section 9.3), whatever ``ENABLE`` says.

Reports go to hf_diag on two ports. Pass reports and boot events share one
through a count stage of hf_tmarch's own, a register in which the counts of
a boot read are made, and the event register that diagnosis takes. Merged
pair reports take a register of their own and have the top level of the
diagnosis intake (section 9.1). On both lanes an engine's report is granted
in one cycle, round robin over the banks, and taken from the grant register
in the next, so no ready to an engine depends on a valid of the same cycle.
The report under its take is left out of the grant in that cycle, and every
engine holds its report until it is taken.

On the pass lane a report is granted only when the count stage is sure to
have room in the next cycle whatever diagnosis does then, which means that
the stage or the event register is empty after the grant cycle
(``RptTakeRoom_A``). Boot events come from ``hf_boot_march`` inside the unit
and are picked and loaded into the count stage in the same cycle. They come
before the sweep and element reports after it (``BootNoReport_A``), and a
report taken in a cycle goes ahead of a boot event. The event register
announces to diagnosis whether it will hold an event in the next cycle, for
a take in this cycle (the count stage holds one) and without a take (the
register or the stage holds one), so the intake can grant it a cycle ahead
(section 9.1).

On the pair lane at most one report is granted each cycle. The granted
report is taken into the pair register in the next cycle, and the take
announces it to diagnosis on ``pair_event_next``. The register offers it in
the cycle after, and the intake takes it then, so the pair port has no ready
and the register is free for a take in every cycle. A pair report is
therefore taken by the intake two cycles after its grant, and it is granted
in the cycle the engine offers it, or up to 7 cycles later when every other
bank offers one first. ``PairReportBound_A`` checks that the intake takes a
merged report at most 11 cycles (``PairReportMax``) after element 1's close.
Each report taken on either port drives ``MARCH_FAIL_COUNT`` and
``DIAG_LAST``, and the intake takes at most one of them in a cycle.

A transparent pass covers every logical word (home rows in service and
mapped spares) and, through the remap retests, every free spare. Retired
rows and home rows of mapped words are out of service and are tested only
when a cancellation needs them.

7.3 Fault models
================

The testbench injects single-cell stuck-at faults, transition faults (a cell
that fails to rise or to fall) and intra-word coupling faults between
neighbouring bits: inversion, idempotent and state coupling. A
write-triggered coupling acts after the word write completes. A pass must
detect 99% of the first two kinds and 90% of the third, counted over faults
placed in rows that are in service or free.

7.4 Boot March
==============

``hf_boot_march`` runs a destructive March C- on the raw 72-bit rows of all
banks at once through ``MntInit`` with ``phys`` set, with backgrounds of
zeros and the ``0x55`` pattern. It runs completely, with both backgrounds,
over the 64 spare rows first, with ``remap_hold`` keeping hf_remap idle, and
only then over the 4,096 home rows. A failing spare row is retired at once.
A failing home row goes to hf_diag as a boot event with the failing bits of
one read, hf_diag merges the reads of a row, and the March stalls while an
event waits in its 2-entry queue. Multi-fault home rows are dispatched at
once and single-fault rows when ``boot_done`` rises. Because the spares are
finished before any home row is tested, repairs and spare tests never write
a row still under March (design rule, S-6). The remap's own home-row
writes, the victims' home-row tests and the copy-back of a cancellation,
wait for ``boot_done`` as well. hf_remap_ctl starts no victim test and
holds a decision that needs a cancellation in ``CtlDecide`` while it is
low, and ``RemapOfferBound_A`` counts such a decision as held.

-------
8 Scrub
-------

hf_scrub sits at the top level and drives the ``MntScrub`` port of all eight
banks from one request register, with a valid, a ready and a close line per
bank. It runs one slot at a time over the whole block. A slot comes from a
4-entry demand queue of words that host reads found corrected or that a full
bank event queue handed over as uncorrectable, or from the patrol, which
walks every logical word at a programmed interval. The slot's report to
diagnosis waits in one output register, and no slot starts while that
register is full.

8.1 Slot
========

A slot is one bank sequence on ``MntScrub`` that never takes the lock. Its
read carries ``first`` and ``watch`` and addresses the logical row through
the remap lookup, so a mapped word is scrubbed in its spare. The write-back
and the verify read address the physical row that the read returned. The
table below gives the steps, with cycle 0 the cycle in which the read passes
L. Each request of hf_scrub reaches the arbitration one cycle after it is
offered (section 4.8).

+----------------------+-------+-------------------------------------------------------+
| Step                 | Cycle | Action                                                |
+======================+=======+=======================================================+
| read                 | 0     | ``first``, ``watch``, logical row                     |
+----------------------+-------+-------------------------------------------------------+
| read answer          | 3     | status, corrected codeword, syndrome and bit taken    |
+----------------------+-------+-------------------------------------------------------+
| close                | 5     | when the read was clean, a known pair or              |
|                      |       | uncorrectable, pulsed in cycle 4                      |
+----------------------+-------+-------------------------------------------------------+
| write-back           | 5     | corrected codeword with ``cond`` and ``phys``, when   |
|                      |       | the read was corrected at one bit, offered in cycle 4 |
+----------------------+-------+-------------------------------------------------------+
| verify read          | 6     | ``last`` and ``phys``, offered in cycle 5             |
+----------------------+-------+-------------------------------------------------------+
| answers              | 8, 9  | write-back (``dropped``), then verify read            |
+----------------------+-------+-------------------------------------------------------+
| report and counters  | 10    | the slot ends                                         |
+----------------------+-------+-------------------------------------------------------+

A slot on a handed-over word closes in cycle 5 whatever its read shows and
writes nothing. The read is kept so that the slot has the same shape as any
other, and the pair that follows restores a correctable word.

The write-back and the verify read never wait in L. They skip the lookup,
the lock and the in-flight write table, and they rank as steps of the open
sequence. The row cannot be remapped while the slot holds the bank's
sequence, because every remap sequence would have to open its own. A
conditional write to a physical row is performed only while the watch is
armed and the row is the one that the watched read went to (section 4.6).
A host write to the word accepted after the read disarms the watch, so a
partial write that still holds a table entry for the row when the
write-back passes has always made it a dropped write. A write-back whose
answer shows ``dropped`` ends the slot with no report, and the answer of its
verify read is ignored. The table below gives the length of each kind of
slot.

+-------------------------------------------+----------------+-----------------+
| Slot                                      | Sequence ends  | Slot ends       |
+===========================================+================+=================+
| clean, known pair or uncorrectable read   | cycle 5        | cycle 4         |
+-------------------------------------------+----------------+-----------------+
| corrected read, with write-back           | cycle 6        | cycle 10        |
+-------------------------------------------+----------------+-----------------+

The read itself waits like any other maintenance request. It ranks at
priority 5 until it has waited 8 cycles and at priority 3 after that, waits
for a sequence open in its bank and for a lock on its word, and waits for a
partial write in flight to the word, which therefore completes before the
read. ``SlotLength_A`` in hf_scrub checks that the close or the verify read
follows within 2 cycles of the read's answer.

8.2 Demand queue
================

Each bank raises ``demand_valid_o`` with the logical row in stage C for a
host read or partial-write read corrected at one bit, and also for an
uncorrectable one that its event queue hands over (section 4.9), with
``demand_uncorr_o`` set. The corrected tap is taken ahead of the bank's event
queue, so a full event queue hides no word. hf_scrub registers the eight
pulses, corrected ones only while ``DEMAND_EN`` is set and uncorrectable ones
always, and queues them in the next cycle. At most one host read and one
partial-write read finish in a cycle, so the lowest and the highest pulsing
bank cover every word, and the lower bank is queued first.

The queue is a 4-entry shift register with the oldest word at entry 0 and
the uncorrectable words ahead of the corrected ones. An uncorrectable entry
also holds the physical row and syndrome of the host read that handed it
over. A corrected word equal to the head that a slot takes in the same cycle
is not added, because that slot reads the word after this read. An
uncorrectable word in that case is queued again, because its slot reports
the host read rather than its own. The table below gives how the other
words are queued, after that cycle's pop.

+------------------------------------+------------------------------------------------+
| Word and queue                     | Action                                         |
+====================================+================================================+
| corrected and queued with either   | nothing                                        |
| class                              |                                                |
+------------------------------------+------------------------------------------------+
| uncorrectable, queued              | keeps its place and takes the newer row and    |
| uncorrectable                      | syndrome                                       |
+------------------------------------+------------------------------------------------+
| uncorrectable, queued corrected    | takes the corrected entry out and goes in      |
|                                    | behind the last uncorrectable word             |
+------------------------------------+------------------------------------------------+
| uncorrectable, new                 | goes in behind the last uncorrectable word,    |
|                                    | and a full queue loses its youngest corrected  |
|                                    | word                                           |
+------------------------------------+------------------------------------------------+
| uncorrectable, new, four           | lost                                           |
| uncorrectable words queued         |                                                |
+------------------------------------+------------------------------------------------+
| corrected, new                     | goes at the tail, or is dropped when the queue |
|                                    | is full                                        |
+------------------------------------+------------------------------------------------+

Each lane loses one word at most, so hf_scrub reports the corrected words
dropped or displaced as a count of 0 to 2 (``demand_drop_o``) and the
uncorrectable words lost as another (``demand_lost_o``). A displaced word can
belong to any bank, which is why the counts replace the per-bank pulses.
``LostOnlyFull_A`` checks that a word is lost only to four uncorrectable
words, and ``UncorrStay_A`` that no uncorrectable word leaves the queue
except by a slot.

8.3 Patrol
==========

hf_scrub counts the cycles since the last patrol start, or since the
patrol turned on, and compares the count with the interval less one, where
values of ``SCRUB_CTRL.INTERVAL`` below 16 count as 16. The compare is made
on the next count and the next limit and registered, so a new
``SCRUB_CTRL.INTERVAL`` applies one cycle after hf_regs takes it. This keeps
the interval register of hf_regs and the compare off the path to the demand
queue. The patrol is on while ``PATROL_EN`` is set and ``INIT_DONE`` reads
1. A slot is due when the count has reached the limit, so the first slot
comes one interval after the patrol turns on and each further slot one
interval after the previous patrol start. A due
slot waits while a slot runs or a report is held, and then goes before the
next demand word, except right after another patrol slot. A patrol slot can
outlast the interval when its read waits or its report waits at the
intake, and the patrol would then be due at every start and hold the demand
queue back for good. ``PatrolOnceAhead_A`` checks that a queued demand word
follows every patrol slot.

The 15-bit word pointer gives the bank in bits 2 to 0 and the row in bits
14 to 3. It advances at each patrol start, and the start of word 32,767 adds
one to ``PASS_COUNT``, which wraps at 16 bits.

8.4 Reports and counters
========================

A slot reports to diagnosis through ``event_o``, which is held until
``event_ready_i``. The table below gives the reports and pulses, with the
read whose syndrome and bit the report carries.

+-------------------------------+--------------------+--------------+----------+
| Outcome                       | Report             | Read         | Pulse    |
+===============================+====================+==============+==========+
| verify read clean             | ``ScrubCorrected`` | slot read    | ``ce_o`` |
+-------------------------------+--------------------+--------------+----------+
| verify read corrected again   | ``ScrubRecur``     | verify read  |          |
+-------------------------------+--------------------+--------------+----------+
| slot read uncorrectable       | ``ScrubUncorr``    | slot read    | ``ue_o`` |
+-------------------------------+--------------------+--------------+----------+
| handed-over word, any slot    | ``ScrubUncorr``    | host read    | ``ue_o`` |
| read                          | with ``handover``  |              | when the |
|                               |                    |              | slot     |
|                               |                    |              | read is  |
|                               |                    |              | uncorr.  |
+-------------------------------+--------------------+--------------+----------+
| verify read uncorrectable     | ``ScrubUncorr``    | verify read  | ``ue_o`` |
+-------------------------------+--------------------+--------------+----------+
| verify read at a known pair,  | none               |              |          |
| write-back dropped, clean or  |                    |              |          |
| known-pair slot read          |                    |              |          |
+-------------------------------+--------------------+--------------+----------+

``ue_o`` also sets ``IRQ_STATUS.SCRUB_UE``. The report carries the bank, the
logical row and the physical row that was read.

A word handed over by a bank event queue is reported as the host read that
found it, with that read's physical row and syndrome and ``handover`` set,
whatever its slot read finds. The intake takes it at the uncorrectable
level, diagnosis treats it as an uncorrectable host read of the word, and
the error log records it as ``HOST_UE``, so the diagnostic pair follows. The
slot read alone is not enough, because a full host write between the host
read and the slot can store data that matches both stuck cells, and the
word then reads clean although only the pair can prove its faults.
``HandoverReported_A`` checks the report.

The delay from the array read of a handed-over word to its report taken by
diagnosis is at most 9 R + 9 W + 105 cycles, where R is the wait of a scrub
read at its bank from its offer to L, at least 1 because of the port
register, and W the intake wait bound (section 9.1). The word is queued 4
cycles after its read. At most 8 slots start before its own, the one
running, the three uncorrectable words ahead and a patrol slot before each
demand slot. A slot turn lasts at most R + W + 12 cycles (start, read, 10
cycles to the report or to the end of a slot without one, the intake wait
and the next start), and its own slot ends with its report taken at most
R + W + 5 cycles after its start. The interface specification (section
8.2) prices the two rows queued ahead in the bank as items ahead.

8.5 Connections
===============

The table below gives the nets of hf_scrub at the top level.

+-----------------------------------+-----------------------------------------------+
| Net                               | Connects                                      |
+===================================+===============================================+
| ``scrub_patrol_en``,              | ``SCRUB_CTRL`` fields to hf_scrub             |
| ``scrub_demand_en``,              |                                               |
| ``scrub_interval``                |                                               |
+-----------------------------------+-----------------------------------------------+
| ``demand_valid``,                 | bank demand taps to the queue                 |
| ``demand_uncorr``, ``demand_row`` |                                               |
+-----------------------------------+-----------------------------------------------+
| ``scrub_valid``, ``scrub_req``,   | the ``MntScrub`` port of every bank           |
| ``scrub_ready``, ``scrub_close``  |                                               |
+-----------------------------------+-----------------------------------------------+
| ``scrub_event_valid``,            | reports to diagnosis                          |
| ``scrub_event``,                  |                                               |
| ``scrub_event_ready``             |                                               |
+-----------------------------------+-----------------------------------------------+
| ``scrub_pass_count``,             | ``SCRUB_STATUS``, ``SCRUB_CE_COUNT``,         |
| ``scrub_ce``, ``scrub_ue``,       | ``SCRUB_UE_COUNT``, ``DEMAND_DROP_COUNT`` and |
| ``demand_drop``, ``demand_lost``  | ``EVENT_DROP_COUNT``                          |
+-----------------------------------+-----------------------------------------------+

-------------------------------
9 Diagnosis and repair policy
-------------------------------

9.1 Intake
==========

hf_diag takes one event per cycle from 20 sources: the eight bank event
queues, hf_tmarch (pass reports and boot events on one port, merged pair
reports on another), the eight remap completions, the software allocation
from hf_regs and hf_scrub. Every source except the bank queues holds its
offer until it is taken, and a bank queue keeps a head until it is taken,
so the intake itself drops nothing.

The arbiter grants a source in one cycle, and the grant is registered in the
take register. In the next cycle the granted source is taken, and every
ready output of the intake is a bit of the take register. Each unit is laid
out alone, with half the clock period for each side of a port between two
units, so a ready must not depend on a valid of the same cycle.

The bank event queues and the pass lane of hf_tmarch announce their offer
of the next cycle, once for a take in this cycle and once without
(``event_next``), from registers and from their own next-state logic, and
the intake requests for them on the announcement that its take register
selects. Such a source is therefore granted in the cycle before its offer
and taken in the first cycle of the offer, as with a grant in the cycle of
the offer, and it can be taken in every cycle. A bank queue computes its
next state for both outcomes of the take, and the ready only selects one
(``NextHead_A``). The announcement gives the head's class, so an
uncorrectable head ranks at level 2 from its first cycle. The head's
content can change before the take, when an uncorrectable event passes a
corrected one or a later event of its row merges into it, and it is taken as
it stands in the take cycle (``HeadHeld_A``, ``TakeOffered_A``).

The remap completions, the software allocation and hf_scrub hold their
offer until it is taken, and the intake requests for them on the offer
itself. A granted one still offers when it is taken. One under its take
offers the event that leaves, so it does not request in that cycle and can
be taken every other cycle at most. These sources offer far less often than
that.

The pair report port has no ready. hf_tmarch announces each merged pair
report one cycle before it offers it (``pair_event_next``, section 7.2), the
intake grants level 0 on the announcement, and it takes the report in the
cycle it is offered (``PairAsAnnounced_A``).

Each source has a wait counter that counts the cycles in which it requests
without a grant. It saturates at 7 and clears on a grant or when the offer
goes away, which includes the take cycle. The levels below are served in
order, and the first level with a member wins. Levels 1 to 3 each have a
round-robin arbiter with its own pointer.

=====  ====================================================================
Level  Members
=====  ====================================================================
0      the announced pair report of hf_tmarch
1      overdue sources, whose counter stands at 7
2      uncorrectable events: bank heads with an uncorrectable status and
       scrub reads found uncorrectable
3      every request
=====  ====================================================================

A pair report is granted on its announcement and taken in the cycle it is
offered, so it never waits at the intake. Each bank runs one pair at a
time, and its next pair is requested only after the intake has taken the
report of the one before, so two pair reports of one bank are at least 24
cycles apart (``PairSpacing_A``). Level 0 therefore makes at most 8 grants
in any 24 cycles, and at most 16 in any 48.

Any other source becomes overdue after 7 cycles of waiting for a grant. The
overdue round robin then grants at most the 18 other sources of levels 1 to
3 once each before it. Counting the pair reports granted in between, it is
granted within 35 cycles counted from the one in which it became overdue,
because 35 cycles hold at most 16 pair grants (two per bank) and leave 19
grants for the overdue sources. A source that requests in every cycle of
its wait therefore waits no more than 7 + 18 + 16 = 41 cycles for its grant
(``WaitMax``), and it is taken in the cycle after, at most 42 cycles after
it first offered (``TakeWaitMax``). This is
the bound of the interface specification (section 8.2), and an overdue
source is taken ahead of the rest once it has waited 8 cycles. The same
holds for an uncorrectable event at the head of a bank queue, whose level 2
can only shorten its wait. The overdue flags come from registered counters
compared with a constant, so the bound adds one gate level ahead of the take
register.

The March and the software allocation request only while the room flags of
the CAM allow (section 9.2). Their counters hold while they are held back,
but a source held back leaves the overdue round robin, whose pointer can
pass it, so the bound above holds for them only in a wait in which they are
never held back. A wait in which one is held back has no bound, as the
interface specification (section 8.2) states.

``WaitBounded_A`` checks the grant wait of 41 cycles with a counter of its
own for every source, in every wait in which the source is never held back,
and ``UeIntakeBound_A`` checks, for every bank, that an uncorrectable event
is taken at most 42 cycles after the first cycle in which it is at the head
of the queue.

The taken event is normalized into one record with a bank, logical and
physical row, mask of failing bits and a kind, as the table below gives.

==============  ==========================================================
Kind            Source
==============  ==========================================================
``EvReadable``  corrected host or partial-write read
``EvUncorr``    uncorrectable host, partial-write or scrub read
``EvElement``   transparent element with a failing bit
``EvPair``      merged report of a diagnostic pair
``EvBoot``      failing boot read of a home row
``EvDone``      remap completion
``EvAlloc``     software allocation
``EvRecur``     scrub verify read corrected again
``EvLogOnly``   scrub write-back with a clean verify read
==============  ==========================================================

9.2 Diagnosis CAM
=================

The 32-entry CAM is keyed by bank and row and works in two stages. The
lookup stage compares the registered event with every entry and, for an event
that needs a new entry, chooses the entry to take. The update stage reads the
chosen entry, merges the event into it and writes it back. A slot that the
update stage allocates or frees answers the next lookup with its new
contents, so back-to-back events on one word never make two entries.

An entry holds the physical row, the mask of distinct failing bits proven on
it (so the count is exact), a class (hard single, hard multi, pair owed,
unrepaired) and a state (idle, diagnostic pair wanted, pair running, repair
pending, repair dispatched, held until readable). Reports of the two
transparent elements of a word merge into one mask, and a diagnostic pair
arrives already merged. When a merge reaches a second bit and the report has
not listed the pair, hf_diag sets the bank's fault table with the two lowest
bits.

An uncorrectable read of a word without a fault-table entry, from the host or
the scrub, puts the entry in the pair-wanted state (design rule S-1,
integrated as the diagnostic pair). A recurring scrub error does the same for
a new or idle entry, and releases a repair held until the word is readable.
The merged pair report ends the pair-running state, and the class comes
from the bits the pair proves: two or more make a
multi-fault repair with the pair already listed, one a single-fault repair
once the word is readable, and none no repair. For a mapped word the pair
runs on the spare, and proven bits make a re-home. A completion that reports
a word not copied sends the entry to the held state until a clean or
corrected read or a host write of the word arrives.

A pair that proves no bit leaves the entry idle with its ``flagged`` bit set,
and the entry keeps the syndrome of the uncorrectable read that asked for the
pair (the syndrome of the event's log record). An uncorrectable read of a
flagged entry with that syndrome changes nothing, so a word read
uncorrectable again and again gets one pair, not one per read. A read with
another syndrome asks for a pair at once, because the word has changed since
its pair. A corrected read, a verified scrub write-back, a recurring error or
a report with a failing bit clears the flag. A full write of the word raises
no event, which is why the syndrome is kept. An uncorrectable host event
whose ``readable`` bit is set (section 4.9) has absorbed a corrected read of
the word in its bank queue, so it is handled as if the flag were already
cleared and asks for a pair whatever its syndrome. The intake normalizes
bank events without the bit, so hf_diag registers it beside the intake
register from the take of the same cycle and sets ``readable`` in the event
for the lookup stage. ``ReadableOfEvent_A`` checks that the mark belongs to
the uncorrectable host event in the intake register.

Any other uncorrectable read with the flag's syndrome that diagnosis takes
within the hold-off asks for no pair, whatever has happened to the word
since, including two flipped cells that have become hard faults. This is
an exception to the repair bound, and the interface specification
(section 8.2) states it.

The flag also ends with a hold-off. A free-running 16-bit counter divides
time into epochs of 65,536 cycles, and an entry stores the epoch bit of the
cycle after its flag was set. When an epoch ends, every flag set in the
epoch before is cleared, so a flag lasts between 65,537 and 131,072 cycles.
One epoch bit per entry replaces a 16-bit counter per entry. The flag is
held only by idle entries (``FlagIdle_A``), so its clearing never meets a
dispatch or a pair pick, and ``HoldOffShort_A`` and ``HoldOffLong_A`` check
both ends of the window with a counter of their own for every entry.

Findings (element and boot reports with a failing bit, uncorrectable reads,
recurring errors) and software allocations need an entry when their word has
none. The lookup stage takes, in this order, a free entry, the oldest idle
entry that does not hold an unrepaired word, the oldest pending or held
single-fault entry that is not a software allocation, and, while 16 or more
unrepaired entries are held besides the one under update, the oldest of
those. A register beside the entries counts the unrepaired entries, so this
choice needs no adder tree. An event that finds none of these is deferred,
and the update stage raises ``deferred`` for it.

The age of an entry runs from its allocation, from its latest request for a
diagnostic pair, from the finding that took it out of the idle state, or
from the event that released its held repair, whichever came last. Each of
these makes the entry the youngest, so an idle entry woken by a March
report with a new failing bit, or by a software allocation, ranks as a new
entry would, and so does a held repair that a readable read, a recurring
error or a report releases. For the replacement this keeps the
word with the most recent finding longest among the pending single-fault
entries, and an idle entry never gains or loses places among the idle
entries, which are the ones replaced first. ``RenewYoungest_A`` checks that
a renewed entry is younger than every other entry.

A multi-fault repair that the remap reports unrepaired turns its entry into an
unrepaired entry, idle, and raises ``unrepaired`` once. The entry keeps a
flag that it was counted, so a software allocation of the word that fails
again does not count it a second time. Later findings of the word merge into
the entry and change nothing else.

The March and the software allocation are held back at the intake while the
CAM lacks room, rather than deferred. The CAM registers two room flags for
the intake. ``room`` is set while more than 4 entries are free, idle or
waiting single-fault repairs (pending or held) that are not software
allocations, unrepaired entries left out, or while 16 or more unrepaired
entries are held. The intake grants with the flags registered in the cycle
before the grant and takes the granted source in the cycle after it. An
event granted in cycle t is written into the entries at the end of cycle
t + 3, so the entries that the flag of cycle t was built from leave out the
events granted in cycles t - 4 to t - 1. With the event itself these are 5
events, and more than 4 open entries (``EventsInFlight``) leave an entry
for each as long as only those events close entries. Two other changes in
those cycles are not counted. A waiting single-fault repair dispatched
closes an open entry. While 16 or more unrepaired entries are held the flag
is set whatever the open entries, but the events on their way replace
unrepaired entries only until 15 are left, and a later one can find none
open. A March report or a software allocation taken then finds no entry and
is deferred (interface specification, section 8.2). ``march_room`` is also
set while a multi-fault repair is held, because the report it needs can sit
behind the stalled one. A March report can then find no room, and it is
deferred. Pair reports always find their entry, which waits for them and
cannot be replaced, so they never wait for room.

9.3 Policy and dispatch
=======================

Under UE_ONLY only multi-fault entries are dispatched. Under
SPARE_WHILE_LAST single-fault entries are dispatched too, and a
single-fault word that the remap reports unrepaired is left to ECC without a
count. Software allocations are dispatched whatever the policy and never as a
re-home. The policy and ``boot_done`` are registered, so a change acts from
the decision after the next cycle. hf_diag dispatches one repair per bank at
a time, multi-fault entries first and then by age, and frees the entry on
completion. Banks dispatch independently, so up to eight commands can leave
in one cycle. A completion for a word whose home row meanwhile proved
multi-fault marks the remap entry not cancellable.

Dispatch takes two cycles. In the first, each bank chooses among its
candidates (pending, allowed by the policy, bank free, not held by the
update stage and not open to replacement by the event in lookup) the oldest
one, multi-fault first, and the choice is registered. In the second, the
registered choice is dispatched if it is still a candidate, and its row and
class are multiplexed into the bank's command register. A choice that lost
its place in between is dropped, and the entry being dispatched is left out
of the choice made in the same cycle. This keeps the age compare and the
command multiplexer, which together made the longest path of the design, in
separate cycles. Entries are compared by age only with entries of their own
bank. The update stage holds an entry back only while it merges an event
that can rewrite a pending entry (a March report, a software allocation, or
an uncorrectable read of a single-fault word), so the corrected reads of a
word listed in the fault table never delay its repair.

Within a bank, findings are served in the order in which the intake takes
them. A repair is therefore not a candidate while an older entry of its bank
wants a diagnostic pair or runs one. Without this rule a later finding whose
repair needs no pair, such as the report of a pass element that the pair
waits behind or a software allocation, would be dispatched ahead of the
word in diagnosis and add a whole repair chain to its bound (design review,
V-2). The check is an age compare of its own, so it is registered to keep
it off the choice. An entry that wants a pair has asked for it at its
allocation or by a new request, both of which make it the youngest, so an
entry never becomes older than a pending entry while it wants or runs a
pair. The registered check can therefore only be stale for an entry renewed
at the last edge, and such an entry is kept out for that one cycle.
``RepairAfterOlderPair_A`` checks every dispatch against the unregistered
compare.

A repair also waits while any pair of its bank runs, from the pick of the
pair until the intake takes its merged report. A single-fault entry holds
no pair back, and when a later report proves a second cell in its word it
turns multi-fault with its age kept, so it can be older than a pair picked
in between. Without the rule its repair would be dispatched at once, and its
chain's first request would wait behind both elements of that pair, past
the 16 cycles of T8 (protocol models, case 15). The bank's pair flag is a
register, so the rule adds nothing to the choice, and
``RepairNotBesidePair_A`` checks it. Such an entry waits at most for one
pair and the 5 cycles to its pick, because no further pair of its bank is
picked while it is pending with two failing bits. The multi-fault entry whose pair report has just been merged is
older than every repair that waited behind it, so it is chosen first. An
idle entry that a later finding makes pending is renewed (section 9.2), so
it waits behind every older entry of its bank in diagnosis, as a new entry
would. A held repair that is released is renewed in the same way. If it
kept its age, a release taken by the intake one cycle before another word's
merged report would make it pending and older just as that word's repair
is chosen, and it would go first and add a whole repair to that word's
bound. Only an entry whose pair or repair is already under way keeps its
age through a later finding, and ``SettleNotHeld_A`` checks that no held
entry turns pending with its age kept.

The converse rule holds for pairs. A bank's pair is not picked while the
bank has a repair dispatched, from the pick until the update stage takes its
completion, nor while an older entry of the bank runs a pair or has a
multi-fault repair pending. Without it the pair of a later finding and the
first sequence of an earlier word's repair chain would both rank as
repair-path starts at the bank port, and the pair could go first and delay
the chain by a whole pair (design review, V-7). A repair that is dispatched
is always older than every entry of its bank that wants a pair, because the
rule above let it go, and later requests renew their entries, so the busy
flag of the bank stands for it without an age compare. The age check for
pending multi-fault repairs and running pairs is registered like the one for
repairs and takes the next cycle's view, so that it is never stale. A
renewed entry counts every such entry of its bank, since all of them become
older. An entry that turns pending as multi-fault at the edge with its age
kept (a pending single-fault entry that becomes multi-fault, or an entry
waiting for its pair whose March reports prove two bits) is counted for the
younger entries of its bank through a compare of the update slot alone,
which uses registers only. A pending single-fault
repair holds no pair, because every multi-fault repair goes before it and it
can wait for room or for the policy for long. ``PairAfterOlderRepair_A``
checks every pair pick against the bank's busy flag and the unregistered
compare. The two rules together serve the pairs and multi-fault repairs of a
bank in the order of the ages of their entries, and the oldest of them is
never held by either rule, so neither can wait for the other without end.

The pair of a later finding starts, at the earliest, 5 cycles after the
intake takes the completion of the repair ahead of it: the update stage
clears the bank's busy flag, then come the choice, the pick and the request
register. The completion is offered in the cycle after the spare write of
the migration and waits for the intake like every other source.

Diagnostic pairs are requested per bank, one at a time, on ``pair_valid_o``
and ``pair_row_o`` with ``pair_ready_i`` from the bank's element engine. A
bank's pair is running from its pick until the intake takes its merged
report, and no other pair of that bank is picked meanwhile. Each bank
chooses the oldest of its entries that want a pair, a cycle ahead of the
pick, in the same way as for repairs. An entry that asks for a pair again
after its allocation becomes the youngest in the same cycle, as a new entry
does, so the age order is the order of the requests and an entry is picked
before 31 others of its bank. Only a March report merged into the entry in
the cycle of the pick can change its state at the same edge, so only that
passes it over. ``PairWaitBounded_A`` counts, for every entry that wants a
pair, the pairs of other entries of its bank picked while it waits, leaving
out those that passed it over, and fails when the count reaches
``PairWaitBound`` (32). ``PairPickNotRewritten_A`` and
``DispatchNotRewritten_A`` check that no pick meets a write of its entry.

The table below gives the cycles from the intake's take of an event to the
request it leads to. The first row holds for a bank with no pair pending, no
repair dispatched and no older entry with a multi-fault repair pending, and
``PairIssueBound_A`` stops counting if such a repair appears while the entry
waits. The second holds when no older entry of the bank wants or runs a
pair and no repair of the bank is ahead (an older pending entry, or a repair
dispatched or offered).

+--------------------------------------+--------+---------+----------------------+
| From, to                             | Cycles | At most | Assertion            |
+======================================+========+=========+======================+
| take of the event that asks for a    | 5      | 6       | ``PairIssueBound_A`` |
| pair to the pair offered to its bank |        |         |                      |
+--------------------------------------+--------+---------+----------------------+
| take of a merged pair report with    | 5      | 9       | ``DispatchBound_A``  |
| two or more bits to the repair       |        |         |                      |
| command accepted                     |        |         |                      |
+--------------------------------------+--------+---------+----------------------+

Both paths take the intake register, the lookup and the update stage, the
registered choice and the pick, and the request register. A pair pick loses
one cycle when a March report of the word is merged in the cycle of the
pick. A repair loses two cycles when its entry is held in the cycle of the
pick, because the entry is left out of the next choice, and two more when a
fault-table set of the bank from diagnosis is under way.

9.4 Error-log records
=====================

The intake builds an error-log record beside every event, with the kind,
bank, row, spare flag, bit and syndrome of the interface specification
(section 9.5). The lowest failing bit of a March or boot report is found
after the intake register, from the event mask, to keep the priority tree
out of the arbiter. A diagnostic pair has one record, with the merged count.
The record then follows its event through the lookup and update stages. A
scrub report with ``handover`` set stands for the host read that a bank
queue handed over, and hf_diag writes its record as ``HOST_UE`` instead of
the ``SCRUB_UE`` of the intake, from a mark registered beside the intake
register in the same way as ``readable`` (``HandoverOfEvent_A``). In the
cycle after the update stage, port 0 carries the record of the event, and
port 1 the record of its outcome (``REPAIRED`` with the remap entry,
``UNREPAIRED`` or ``DEFERRED``). One event has at most one outcome, so the
two ports never need to wait, and records leave in intake order with port 0
ahead of port 1 in a cycle. Completions and software allocations have no
record of their own and only an outcome. The counter pulses ``repair_done``,
``unrepaired`` and ``deferred`` leave in the same cycle as the records.

------------------------------------------
10 Registers, error log and interrupt
------------------------------------------

hf_regs is an APB4 slave with 32-bit data and no wait states. It holds the
registers of the interface specification, section 9.1. The table below
lists its modules.

===================  ===============================================================
Module               Contents
===================  ===============================================================
``hf_regs``          address decode, controls, allocation request, response, ``irq_o``
``hf_reg_counters``  event pulse registers, the eleven counters, interrupt events
``hf_reg_counter``   one 32-bit saturating counter with clear
``hf_reg_rdata``     read-data multiplexer and error-log record layout
``hf_reg_log``       error-log FIFO
``hf_reg_irq``       interrupt status
===================  ===============================================================

The decode is one flag per register, which ``hf_reg_pkg`` packs into
``reg_hit_t`` for the counters and the multiplexer. Read data is a
multiplexer on registered state and on the registered answers of other
units, so a read never waits. ``apb_pready_o`` and
``apb_pslverr_o`` are gated by ``rst_ni``, so no transfer completes in
reset.

10.1 Controls
=============

Every read-write control is a flop with byte-lane merge of the write data.
The table below lists the controls that leave hf_regs and their users.

=========================  ========================  ===================================
Register field             Output                    User
=========================  ========================  ===================================
``ECC_CTRL.DETECT_ONLY``   ``detect_only_o``         every bank pipeline
``INIT_CTRL.GO``           ``init_go_o``             hf_tmarch, held initialization sweep
``REPAIR_CTRL.POLICY``     ``policy_o``              hf_diag
``MARCH_CTRL``             ``march_enable_o``,       hf_tmarch
                           ``march_interval_o``
``REMAP_INDEX``            ``remap_bank_o``,         read-out multiplexer of the eight
                           ``remap_index_o``         hf_remap tables
``SCRUB_CTRL``             ``scrub_patrol_en_o``,    hf_scrub
                           ``scrub_demand_en_o``,
                           ``scrub_interval_o``
``REMAP_ALLOC``            ``alloc_valid_o``,        hf_diag
                           ``alloc_o``
=========================  ========================  ===================================

``REMAP_ALLOC`` holds one allocation request until hf_diag takes it, and a
write while it is held is refused with PSLVERR. The registered answer of the
remap read-out is ready for the APB transfer that follows the write of
``REMAP_INDEX``.

10.2 Event pulses and counters
==============================

Every event input is registered once in hf_reg_counters before it is used,
and the per-bank pulses (``host_ce_i``, ``host_ue_i``, ``event_drop_i``) are
summed by a population count ahead of that register. This keeps the long top-level
wires and the adders out of one path. The counters and the interrupt status
take the same registered pulses, so an event updates its counter and sets
its status bit at the same clock edge, two edges after its pulse. Each of
the eleven counters is one hf_reg_counter, a 32-bit saturating adder whose
clearing write restarts the count from the step of its own cycle. The table
below gives the source of each new counter.

=====================  ============================================  =========
Counter                Input                                         Step
=====================  ============================================  =========
``SCRUB_CE_COUNT``     ``scrub_ce_i`` from hf_scrub                  0 or 1
``SCRUB_UE_COUNT``     ``scrub_ue_i`` from hf_scrub                  0 or 1
``DEMAND_DROP_COUNT``  ``demand_drop_i``, a count from hf_scrub      0 to 2
``EVENT_DROP_COUNT``   ``event_drop_i``, one pulse per bank queue,   0 to 10
                       and ``demand_lost_i``, a count from hf_scrub
``DEFERRED_COUNT``     ``deferred_i`` from hf_diag                   0 or 1
``ERRLOG_DROP_COUNT``  records dropped by hf_reg_log                 0 to 2
=====================  ============================================  =========

10.3 Error log
==============

hf_reg_log is a 32-entry FIFO of ``log_rec_t`` records in flops, with a read
pointer, a write pointer and a level counter. The record storage has no
reset, and the head reads zero while the level is zero. The two push ports
(``log_valid_i`` and ``log_i``) take up to two records a cycle without
backpressure. Records take places in port order, so with one place left the
port-0 record enters and the port-1 record is dropped. The dropped count of
the cycle goes to ``ERRLOG_DROP_COUNT`` and to ``LOG_OVERFLOW`` through the
event register of section 10.2.

A read of ``ERRLOG_DATA1`` pops the head in its access phase, while the read
data still shows the record. The pop is counted in the room of the same
cycle, so a full log that is read while a record arrives takes that record
and the level stays at 32. The new record is written into the place of the
record being read, which the read has already returned. A read of an empty
log pops nothing. ``ERRLOG_DATA0`` and ``ERRLOG_DATA1`` take the record
fields in the layout of the interface specification, section 9.5, and
``log_rec_t`` lists the fields in that order. Assertions check the level
bound, pointer and level agreement, room for every accepted record, a still
read pointer on an empty log, and drops only on a full log.

10.4 Interrupt
==============

hf_reg_irq holds the eight sticky bits of ``IRQ_STATUS``. A bit is set by
its registered event pulse and cleared by a write of one in an enabled byte
lane, and a set wins over a clear at the same edge. ``LOG_PENDING`` has no
flop and is the level of the log being nonzero. ``FAULT_FULL`` is set by any
bank's ``fault_full_i`` pulse, and ``HOST_UE`` by any bank's ``host_ue_i``.
``IRQ_ENABLE`` resets to ``UNREPAIRED`` only. ``irq_o`` is a flop of the OR
of status and enable, so it follows both registers one cycle later and is
low in reset.

----------------
11 SRAM macros
----------------

hf_sram_wrap presents one 4,160 x 72 single-port array with a one-cycle read.
ASAP7 has no macro of that shape, so each bank maps it onto seven macros as
the table below shows, 56 macros in all.

+----------------+------------------+---------+------------------------------------+
| Rows           | Macro            | Count   | Arrangement                        |
+================+==================+=========+====================================+
| 0 to 2,047     | fakeram7_2048x39 | 2       | side by side, codeword bits 0 to   |
|                |                  |         | 38 and 39 to 71, six pad bits      |
+----------------+------------------+---------+------------------------------------+
| 2,048 to 4,095 | fakeram7_2048x39 | 2       | the same, selected by row bit 11   |
+----------------+------------------+---------+------------------------------------+
| 4,096 to 4,159 | fakeram7_64x25   | 3       | side by side, bits 0 to 24, 25 to  |
|                |                  |         | 49 and 50 to 71, three pad bits    |
+----------------+------------------+---------+------------------------------------+

Pad bits are written as zero and never read. The macros have no write mask,
which the design never needs because every write carries a whole codeword.
Simulation uses a behavioural model of the wrapper whose cell array lives in
the C++ testbench, which can pin bits stuck, fail transitions, couple
neighbouring cells and flip bits between accesses.

-----------

-----------
12 Budgets
-----------

The table below gives each target and how the design meets it.

+----------------------------------+----------------------------------------------------+
| Target                           | Design                                             |
+==================================+====================================================+
| 425 MHz in ASAP7                 | at most one CAM compare, one ECC tree or one       |
|                                  | 12-bit compare loop per stage, and the CAM fed     |
|                                  | from registers beside the arbitration              |
+----------------------------------+----------------------------------------------------+
| Read latency exactly 5 cycles    | the stages of section 4.1, fixed in every case     |
| without contention               |                                                    |
+----------------------------------+----------------------------------------------------+
| 0.9 beats per cycle or more      | one read and one write beat per cycle over 8       |
| under uniform random full-word   | banks, maintenance under 1% of bank slots at the   |
| traffic                          | default rates                                      |
+----------------------------------+----------------------------------------------------+
| March pass detects 99% of        | two Gray-ordered elements per word, free spares    |
| stuck-at and transition faults   | retested every pass                                |
| and 90% of intra-word coupling   |                                                    |
| faults                           |                                                    |
+----------------------------------+----------------------------------------------------+
| Two-fault word served from a     | fault table, per-bank diagnostic pairs with one    |
| spare within 256 cycles, no      | merged report taken first at the intake, repair    |
| write lost                       | starts above aged maintenance, chains back to      |
|                                  | back, victims and spares prepared ahead, every     |
|                                  | term asserted (12.1). Met for a word found by a    |
|                                  | read with nothing of its bank ahead. A word queued |
|                                  | behind pairs or repairs of its bank misses it      |
|                                  | (12.2)                                             |
+----------------------------------+----------------------------------------------------+
| Host held on a locked word 12    | one sequence per bank of 12 cycles at most, held   |
| cycles at most                   | host beats right below the sequence, a held read   |
|                                  | in the close cycle, no sequence opening while a    |
|                                  | beat is held, chains only behind held beats (4.5)  |
+----------------------------------+----------------------------------------------------+

At the default interval a bank sees one element every 2,048 cycles, 12 of its
slots, and at most one spare retest every 1,024 cycles, so maintenance takes
under 1% of its slots. A pass of 65,536 elements takes about 16.8 million
cycles (40 ms at 425 MHz).

12.1 Repair bound
=================

A word found with two hard faults must be served from a spare within 256
cycles of the array read that found it (interface specification, section
8.1). For a word found by a read with no pair or repair of its bank pending
or ahead of it, the bound holds by construction. Section 12.2 gives the miss
of a word queued behind them. The table below gives the worst case of every
step for a word W found by an uncorrectable host read, together with the
assertion that fails any simulation in which that step alone takes longer.
The case is the longest one: W has no fault-table entry, so it needs a
diagnostic pair, and the remap CAM is full, so its repair needs a
cancellation. W's finding event is taken by the intake with no pair or
repair of its bank pending or ahead of it (section 9.3). Host traffic and
every other source, in every bank, are at their worst. Time 0 is the array
read of the finding read in stage A.

+------+-------------------------------------------+--------+-----------------------------+---------+
| Term | Step                                      | Cycles | Assertion                   | Section |
+======+===========================================+========+=============================+=========+
| T1   | array read to the event at the head of    | 3      | ``EventFromRead_A``,        | 4.9     |
|      | the bank's event queue                    |        | ``UncorrAtHead_A``          |         |
+------+-------------------------------------------+--------+-----------------------------+---------+
| T2   | intake wait of the uncorrectable event,   | 42     | ``UeIntakeBound_A``         | 9.1     |
|      | from the head of the queue to its take    |        |                             |         |
+------+-------------------------------------------+--------+-----------------------------+---------+
| T3   | intake take of the event to the pair      | 6      | ``PairIssueBound_A``        | 9.3     |
|      | offered to the bank's element engine      |        |                             |         |
+------+-------------------------------------------+--------+-----------------------------+---------+
| T4   | pair offered to element 0's first access  | 17     | ``PairStartBound_A``,       | 4.2,    |
|      | passing L                                 |        | ``RepairStartBound_A``      | 7.1     |
+------+-------------------------------------------+--------+-----------------------------+---------+
| T5   | element 0's first access to element 1's   | 28     | ``PairLength_A``,           | 4.2,    |
|      | close                                     |        | ``ChainWaitBound_A``        | 7.1     |
+------+-------------------------------------------+--------+-----------------------------+---------+
| T6   | element 1's close to the merged report    | 11     | ``PairReportBound_A``       | 7.2,    |
|      | taken by the intake                       |        |                             | 9.1     |
+------+-------------------------------------------+--------+-----------------------------+---------+
| T7   | report taken to the remap command         | 9      | ``DispatchBound_A``         | 9.3     |
|      | accepted                                  |        |                             |         |
+------+-------------------------------------------+--------+-----------------------------+---------+
| T8   | command accepted to the chain's first     | 18     | ``RemapOfferBound_A``,      | 4.2,    |
|      | access passing L                          |        | ``RepairStartBound_A``      | 6.2     |
+------+-------------------------------------------+--------+-----------------------------+---------+
| T9   | copy-back, freed-spare test and migration | 32     | ``ChainLength_A``,          | 4.2,    |
|      | back to back, to the spare write          |        | ``ChainGapBound_A``,        | 6.2     |
|      |                                           |        | ``ChainWaitBound_A``        |         |
+------+-------------------------------------------+--------+-----------------------------+---------+
| T10  | one failure on the chain (a freed spare   | 28     | ``ChainLength_A``,          | 6.2     |
|      | that fails its test, an uncorrectable     |        | ``ChainWaitBound_A``        |         |
|      | copy-back read or a failed home check),   |        |                             |         |
|      | which cancels the second prepared victim  |        |                             |         |
+------+-------------------------------------------+--------+-----------------------------+---------+
|      | total                                     | 194    |                             |         |
+------+-------------------------------------------+--------+-----------------------------+---------+

The terms are derived as follows.

* T2. A source becomes overdue after 7 cycles of waiting for a grant, and
  the overdue round robin then grants each of the 18 other sources once
  before it. Pair reports rank above every other source, and each bank runs
  one pair at a time, 24 cycles at least, so the 35 cycles from the one in
  which the event becomes overdue hold at most 16 pair grants. The event is
  granted at most 41 cycles after it reached the head and taken in the
  cycle after.
* T3 is 5 cycles (intake register, update, per-bank choice, pick, offer),
  and one more when a March report of the same word is merged in the pick
  cycle.
* T4. The engine takes the pair in the cycle it is offered and offers
  element 0 in the next, parking a pass element that has not started. In the
  arbiter the request then waits at most 16 cycles: the rest of one open
  sequence of any source with the held read in its close cycle (11), the
  held write (1), and the write-backs of the three entries left at the take
  and of the held write (4), as derived in section 4.5. No aged request or
  other lower class may open a sequence while it waits, and no partial write
  but the held one takes an entry (sections 4.2 and 4.4). Behind a pass element that holds the lock, element 0
  follows that element's close as a chain within the same figure.
* T5. Each element closes 11 cycles after its first access. Element 1
  continues element 0 as a chain, offered in element 0's close cycle, and
  waits at most 6 cycles, when a held partial write to the word passes in
  the gap behind three older entries and its write-back follows (section
  4.3). With no held beat it passes in the close cycle.
* T6 is 2 cycles in the engine, at most 7 behind other banks' pair reports
  for the grant of hf_tmarch's pair lane, 1 from the grant to the take into
  the pair register, which announces the report, and 1 in the register,
  where the intake takes the report in the cycle it is offered.
* T7 is 5 cycles (lookup, update, choice, pick, command accepted), 2 more
  when the entry is under update in the pick cycle and 2 more while a
  fault-table set of diagnosis is under way in the bank. No entry of the
  bank can turn pending ahead of W in between. An entry that wants or runs
  a pair, or is pending, when W's report is taken is ahead of W, which this
  case rules out, and an idle entry that wakes or a held repair that is
  released becomes younger than W (section 9.3).
* T8 is the remap's 2 cycles from the command to its first request and the
  arbiter's 16 of T4. The remap offers its chain in place of a background
  request that has not been granted yet.
* T9. The copy-back makes its home write at slot 8 (9 cycles), the test of
  the freed spare takes 11 accesses and the migration writes the spare at
  slot 4, 4 cycles after its first access. The link into the spare test, which addresses a
  physical row, waits at most 2 cycles for held beats. The link into the
  migration, which locks W, waits at most 6.
* T10. A failure is found by the test's verdict or by the copy-back, and the
  chain goes on with the second prepared victim: a link of 6 (section
  4.3), its copy-back of 9, a link of 2 and the test of 11.
* A victim left unprepared. Repair commands back to back can cut the
  preparation of a victim (section 6.5), and its home-row test of 11
  accesses then runs on the path in front of its copy-back. The link from
  that test into the copy-back locks the victim's word and waits at most 6
  cycles. For the first victim this adds 17 cycles to T9, which becomes 49.
  For the second victim the test and its link of 2 add 13 cycles to T10,
  which becomes 41, because the link of 6 into its copy-back is already
  counted there. The sum with both victims unprepared is 224, still under
  the bound. ``ChainLength_A`` adds 13 cycles for each victim tested on the
  path (section 6.5), and ``chain_victim_unprepared`` builds T9 and T10 of
  this case.

The sum is 194 cycles, 62 under the bound. A word found by a March element
with two or more failing bits needs no pair, and the element lists the pair
in the fault table before it releases the word. Its repair then costs T7 to
T10 (87 cycles) after its report is taken. The report waits in the March's
pass lane behind pair reports and earlier pass reports of every bank, and at
the intake it ranks with the other sources. A count of that wait, with up to
ten reports ahead of it in the lane and each taken within the intake wait of
section 9.1, exceeds 500 cycles, so this case does not meet the bound by
construction. It is a known issue, and the repair-latency tests measure it
under their traffic only.

Of the arbiter's terms, the proofs at small sizes cover the hold bounds,
the chain gap, the chain wait of 6 and the repair-start wait of 16 for every
reachable state (verification plan, section 11.4). The figures hold by
construction because no lock is taken while the in-flight write table is
full and no partial write but the held one takes an entry while a repair
start or a chain continuation is offered. The assertions of the table check
every simulation. ``repair_worst_case`` builds the case of the table in one bank,
``pair_reports_crowded`` builds T6 at its worst with eight banks,
and ``repair_queued_bank``, ``repair_behind_pass`` and
``repair_behind_alloc`` build the queued cases below.

12.2 Words queued in one bank
=============================

Within a bank, findings are served in the order diagnosis takes them
(section 9.3). A pair is not picked while an older pair runs or an older
repair is pending or dispatched, and a repair is not dispatched while an
older entry wants a pair or any pair of its bank runs. Each item ahead of W
therefore delays W by its whole run and by the cycles until diagnosis sees
it end. A pair ahead
costs at most T3 + T4 + T5 + T6 and the 5 cycles to the next pick, 67
cycles. A repair ahead costs at most T7, T8 to T10 with both victims
unprepared, the intake wait of its completion (42) and the 5 cycles to the
next pick, 164 cycles. A word with p pairs and r repairs of its bank ahead
of it is therefore served within 256 + 67 p + 164 r cycles. No word waits
without bound, since every item ahead ends and the number ahead is at most
the 32 entries of the diagnosis CAM.

This bound misses the 256-cycle target whenever p + r is greater than zero.
The miss grows with the queue, because a bank serves its pairs and repairs
one after another, and with the CAM full a single repair ahead can cost 164
cycles. Four two-fault words of one bank found in consecutive beats with the
CAM full have 0, 1, 2 and 3 pairs and repairs ahead, and their derived worst
cases are 256, 487, 718 and 949 cycles. ``repair_queued_bank`` measures 65,
131, 197 and 263 cycles for them in ``make test``. The first three words
are within the target and the fourth misses it.

The exceptions are stated in the interface specification, section 8.2. A
word flagged by a pair that proved no bit, and read uncorrectable again with
the flag's syndrome within the hold-off, gets no pair until the hold-off
ends. A row that finds the bank's event queue holding two other
uncorrectable rows is handed to the demand scrub, and its delay adds the
scrub's slot wait to the queued bound, with the two rows ahead counted as
two pairs and two repairs.

----------------------------------------
13 Rules changed since the plan
----------------------------------------

The protocol models, synthesis and the first top-level runs changed some
rules of the plan. The protocol models' decisions 1 to 8 replace the plan
wherever the two differ. The table below lists every rule that changed and
the section that now holds it.

+--------------------------------+--------------------------------+------------------------+
| Plan rule                      | Now                            | Reason                 |
+================================+================================+========================+
| Migration copies the raw word  | never copies an uncorrectable  | models, cases 1 to 3   |
| when its read is uncorrectable | word, retried once the word is |                        |
| (6)                            | readable (6.2)                 |                        |
+--------------------------------+--------------------------------+------------------------+
| Cancellation skips a victim    | writes nothing, RC1F to the    | models, decisions 2    |
| with an uncorrectable spare    | victim and RC2F one above      | and 6                  |
| and moves the pointers past it | (6.2)                          |                        |
| (6)                            |                                |                        |
+--------------------------------+--------------------------------+------------------------+
| A restore copies the home-row  | a migration or copy-back whose | restored spares read   |
| contents into its spare, and   | locked read is granted before  | uncorrectable until    |
| the sweep overwrites them      | ``INIT_DONE`` writes the zero  | the sweep writes them, |
| (S-5)                          | codeword, whatever it read (2, | and copy-backs skipped |
|                                | 6.2)                           | such victims           |
+--------------------------------+--------------------------------+------------------------+
| Re-home on hard bits shown by  | only on cells an element       | models, case 5         |
| an element or a scrub verify   | proved in the spare (6.4)      |                        |
| read (6.3)                     |                                |                        |
+--------------------------------+--------------------------------+------------------------+
| Element restores the base B    | restores the corrected word    | models, case 6         |
| (7.1)                          | when R1 was correctable (7.1)  |                        |
+--------------------------------+--------------------------------+------------------------+
| Fault-table entry cleared when | migration clears at release,   | models, decision 5     |
| the row leaves service         | cancellation at the copy-back  |                        |
|                                | (4.7)                          |                        |
+--------------------------------+--------------------------------+------------------------+
| Remap start at priority 3      | only repair sequences at       | host starved after a   |
| (4.2)                          | priority 3, background spare   | pass start             |
|                                | tests at 5 and paced (4.2,     |                        |
|                                | 6.3)                           |                        |
+--------------------------------+--------------------------------+------------------------+
| Host beat that waited on a     | right below the sequence step, | models, cases 7 and 8, |
| lock at priority 4 after the   | read first, no sequence opens  | aged lock take with a  |
| release (4.2)                  | while a beat is held, a held   | read and a write       |
|                                | read may pass in the close     | offered                |
|                                | cycle (4.2, 4.5)               |                        |
+--------------------------------+--------------------------------+------------------------+
| Lock taken only while no host  | a pass element takes it after  | host beats to one word |
| beat to the word is offered    | 16 cycles of waiting on host   | starved its element or |
| (4.5)                          | beats, a diagnostic element or | repair, and the lock   |
|                                | repair sequence at once (4.5)  | count broke the repair |
|                                |                                | bound (R-2)            |
+--------------------------------+--------------------------------+------------------------+
| One lookup on the granted row  | six lookups from registered    | synthesis, macro       |
| in L (4.1)                     | rows, grant mux after the CAM  | address path           |
|                                | (4.1)                          |                        |
+--------------------------------+--------------------------------+------------------------+
| Lock released by the ``last``  | ``last`` or the owner's close  | element close at slot  |
| request                        | input (4.3)                    | 11                     |
+--------------------------------+--------------------------------+------------------------+
| Multi-fault repair of an       | both elements as a diagnostic  | class taken from the   |
| unlisted row starts with one   | pair, for every uncorrectable  | proven cells           |
| element (S-1)                  | read (9.2)                     |                        |
+--------------------------------+--------------------------------+------------------------+
| Uncorrectable event never      | displaces a correctable one,   | 2-entry queue          |
| dropped (DR-7)                 | only a third uncorrectable     |                        |
|                                | event in a full queue is lost  |                        |
|                                | (4.9)                          |                        |
+--------------------------------+--------------------------------+------------------------+
| Uncorrectable events always    | sources that waited 7 cycles   | completions and the    |
| first at the intake (9.1)      | for a grant go first, 42-cycle | March starved by a     |
|                                | bound (9.1)                    | flood of uncorrectable |
|                                |                                | reads                  |
+--------------------------------+--------------------------------+------------------------+
| Multi-fault finding without a  | deferred and counted apart,    | unrepaired means no    |
| diagnosis entry counted        | unrepaired only on the remap's | spare can take the     |
| unrepaired (9.3)               | report (9.2)                   | word                   |
+--------------------------------+--------------------------------+------------------------+
| Dispatch in the cycle of the   | choice registered, dispatch    | synthesis, longest     |
| choice (9.3)                   | one cycle later (9.3)          | path                   |
+--------------------------------+--------------------------------+------------------------+
| Every uncorrectable read of an | a word whose pair proved no    | a flood of soft double |
| idle word asks for a pair, the | bit asks again only once seen  | errors took every pair |
| oldest entry first (9.2)       | readable, pairs in request     | from a two-fault word  |
|                                | order (9.2, 9.3)               |                        |
+--------------------------------+--------------------------------+------------------------+
| A lock waits on a full table   | no lock on a full table, and   | proofs, repair start   |
| only for a partial write to    | no partial write but the held  | waiting 17 and 18      |
| its row, partial writes wait   | one takes an entry while a     | cycles and a chain     |
| on the table alone (4.4, 4.5)  | repair start or chain          | link 7                 |
|                                | continuation is offered (4.4,  |                        |
|                                | 4.5)                           |                        |
+--------------------------------+--------------------------------+------------------------+
| Scrub request taken by the     | taken into a registered port   | scrub request reached  |
| arbitration as offered, write- | buffer, write-back and verify  | the readies of other   |
| back and verify read to the    | read to the physical row of    | sources in one cycle   |
| logical row (8.1)              | the read (4.8, 8.1)            |                        |
+--------------------------------+--------------------------------+------------------------+
