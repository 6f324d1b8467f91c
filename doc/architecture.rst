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
| hf_scrub       | 1       | patrol timer and pointer, demand queue, one slot   | not built  |
|                |         | in flight                                          |            |
+----------------+---------+----------------------------------------------------+------------+
|                |         | error-log FIFO and interrupt sources in hf_regs    | not built  |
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
migrations). A restore migration copies meaningless home-row contents into a
spare, and the sweep then overwrites them with zeros through the new
mapping (design rule, S-5). The sweep start is latched in hf_tmarch, so a
later write of ``GO`` neither stops nor restarts it.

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
which is AW order, when the oldest slot has no beat pending. Narrow beats of
one burst that fall in the same word are merged in the issue register before
the word is offered.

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
offered. The decision uses only registered bank state and 12-bit compares of
the beat row with the lock row and the in-flight write rows, and it returns
to the port issue register in the same cycle.

4.2 Arbitration
===============

One access enters L per cycle. The table below gives the priority, highest
first.

+------------+--------------------------------------------------------------------+
| Priority   | Source                                                             |
+============+====================================================================+
| 1          | the next step of the open sequence, then a host beat that waited   |
|            | on a lock until it has passed (a waiting read before a waiting     |
|            | write)                                                             |
+------------+--------------------------------------------------------------------+
| 2          | read-modify-write write-back                                       |
+------------+--------------------------------------------------------------------+
| 3          | the first request of a repair sequence (``first`` and ``repair``   |
|            | set), or any maintenance request that has waited 8 cycles or more  |
+------------+--------------------------------------------------------------------+
| 4          | host read and host write beats, alternating when both want the     |
|            | bank                                                               |
+------------+--------------------------------------------------------------------+
| 5          | other maintenance requests, round robin over ``MntInit``,          |
|            | ``MntMarch``, ``MntRemap`` and ``MntScrub``                        |
+------------+--------------------------------------------------------------------+

Two rules of the plan were replaced here. The plan gave priority 3 to the
start of any remap sequence. The background spare tests then ranked above
the host and, started for all free spares at a pass start, held reads for
over 100 cycles, so only repair sequences (migration, cancellation with its
home-row test, re-home, and the test of an untested target inside a repair)
now set ``repair``, and background tests run at priority 5 and age like any
other maintenance. The plan also let a host beat that waited on a lock go at
priority 4 once the lock was released. Aged maintenance and a remap start
could then overtake it, or a waiting partial write could pass first and hold
a waiting read behind its in-flight entry, and the host was held for more
than 12 cycles (protocol models, cases 7 and 8). A held beat now ranks right
below the sequence step, the read first, and no new lock is taken on the
word until both have passed.

The host accept is decided from registered state and the host row's own
compares, so it never waits on the maintenance compares. To allow this, a
request at priority 1 or 3 claims the slot in the cycle it is offered unless
it was already waiting in the previous cycle and is still blocked. A first
request that waits on another source's open sequence never claims. The
maintenance grant itself is exact: the owner's request if eligible, else the
write-back, else a round robin over eligible priority-3 claims, else, when no
host beat passes, a round robin over all eligible requests. A claim that
turns out to be blocked therefore only holds the host off for that cycle.
From the second cycle of waiting the ranking of the table is exact.

4.3 Sequences
=============

A bank runs at most one sequence at a time (a March element, a remap
sequence or a scrub slot). A maintenance request with ``first`` set opens a
sequence for its source, whose requests then have priority 1. The sequence
ends when the owner's request with ``last`` set passes L, or when the owner
pulses its close input (``mnt_close_i``), which applies after an access of
the same cycle. The close lets a March element keep its lock past its last
read until its last compare is known, and lets a copy-back end without its
write. A request with ``first`` set from another source waits while a
sequence is open. While the owner offers nothing, other sources use L
normally. An assertion checks that no sequence is longer than 12 cycles from
its first access to its end.

4.4 Partial writes and the in-flight write table
================================================

A write beat with all eight strobes set is encoded and written in L. Any
other write beat becomes a read-modify-write. Its read passes L, A and S, and
in C the corrected word is merged with the strobed bytes and registered. The
merged word is encoded and written back in a later L slot at priority 2. If
the read was uncorrectable, or showed any error in detect-only mode, the
write-back is dropped and the beat reports SLVERR through its write slot.

Each bank keeps an in-flight write table of 4 entries, keyed by logical row,
which also stores the physical row found at the read. A read-modify-write
holds an entry from the L slot of its read until the L slot of its
write-back. Any logical access to a row with an entry, from any source, waits
in L, and a partial write waits while the table is full. Maintenance
accesses with ``phys`` set skip the lookup, the lock and the table, which is
used for spare rows and the boot March.

4.5 Word lock
=============

A bank holds at most one lock, a logical row and an owner. The lock is taken
in the cycle the first request of a locked sequence passes L, and only when
the in-flight write table has no entry for that row and no host beat to that
row is offered or held. While it is held, every access to that row from
another source waits in L. The lock is released with the end of its
sequence (section 4.3). With the held-host rank of section 4.2, a host beat
passes L within 12 cycles of the first cycle it waited on a lock, which the
pipeline model proves at its sizes.

4.6 Scrub watch
===============

A maintenance read with ``watch`` set arms a watch on its logical row. A host
write accepted to that row, full or partial, or a lock taken on it, disarms
the watch. A maintenance write with ``cond`` set is performed only while the
watch is armed on its row, and otherwise it is dropped and answered with
``dropped`` set. The conditional write also disarms the watch. This is how a
scrub write-back will lose to a host write. No unit drives ``MntScrub`` in
this release.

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
12. hf_diag sets one when merged reports reach a second hard bit for a row,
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
| repair     | the first request opens a repair sequence, priority 3            |
+------------+------------------------------------------------------------------+

Every maintenance access answers once, in C, on the response bus with its
source, physical row, raw and corrected codewords, syndrome, bit position,
status and, for a write, the ``dropped`` flag. The S tap offers the raw word
of every maintenance access in S (zero for writes) with its source, one
cycle before C, which the element engine needs for its base.

4.9 Events
==========

Each host read or read-modify-write read whose status is not clean raises an
event in C with the logical and physical row, status, syndrome and bit
position. The bank counts it at once for ``HOST_CE_COUNT`` or
``HOST_UE_COUNT`` and puts it in a 2-entry event queue towards hf_diag.
Uncorrectable events sit ahead of correctable ones. When the queue is full,
an uncorrectable event replaces the youngest correctable one, and a
correctable event is dropped. A third uncorrectable event is also dropped,
which takes repeated reads of failing words and loses nothing, because the
queued event of the same kind already starts the diagnosis.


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
retired, and a free entry also carries a tested flag. RC2F is the next index
for a multi-fault word, counting up from 0, and RC1F the next index for a
single-fault word, counting down from 63, following "Reliability of
ECC-Based Memory Architectures with Online Self-Repair Capabilities",
section "Remap CAM Strategy". Both are signed 8-bit values, so RC2F reaches 64
and RC1F -1. Valid multi-fault entries lie below RC2F and valid single-fault
entries above RC1F, and the CAM is full when RC2F exceeds RC1F. Allocation
skips retired entries and moves the pointer past them.

Each of the six lookup ports compares its row with every valid entry (one
12-bit compare per entry and port, the valid decode shared) and returns one
physical row. Entries hold logical rows only, so a lookup never leads to
another entry and no chain can form. A new entry turns valid at the edge
that ends the cycle in which its spare write passes L. An allocation for a
row that already has a valid entry is reported as ignored unless it is a
re-home. A read-out port gives one entry (registered), both pointers and a
16-bit change counter for hf_regs.

6.2 Sequences
=============

hf_remap takes one command at a time from hf_diag (row, class, re-home) and
reports its outcome (repaired, unrepaired or ignored, with the entry). Its
sequences run on ``MntRemap`` with the request fields held in flops. Each
lasts at most 12 cycles and takes the lock only where it moves data. The
table below lists them.

+------------------+--------------------------------------------------------------------+
| Sequence         | Steps                                                              |
+==================+====================================================================+
| Spare test       | Eight raw accesses on an unused row: write zeros, read, write      |
|                  | ones, read, write the ``0x55`` pattern, read, write its            |
|                  | complement, read. Any mismatch retires the entry.                  |
+------------------+--------------------------------------------------------------------+
| Migration        | Lock the word, read it through the lookup and the fault table,     |
|                  | write a tested spare, set the entry valid in the cycle the spare   |
|                  | write passes L, clear the old row's fault-table entry and release. |
|                  | If the read is uncorrectable, release without writing and report   |
|                  | the word as not copied.                                            |
+------------------+--------------------------------------------------------------------+
| Cancellation     | The victim is the valid entry with the lowest index above RC1F.    |
|                  | Spare-test its home row, then lock the word, read the spare, write |
|                  | the home row, free the entry with RC1F moved to it, clear the      |
|                  | spare's fault-table entry and release. The freed spare is tested   |
|                  | before reuse.                                                      |
+------------------+--------------------------------------------------------------------+
| Re-home          | Migrate from the old spare to a tested spare of the new class, and |
|                  | in one cycle set the new entry valid and retire the old one.       |
+------------------+--------------------------------------------------------------------+

A victim is skipped, and joins the multi-fault region with RC1F set to it and
RC2F to it plus one, in three cases: its home row shows two or more failing
bits in the test, its entry is not cancellable, or the spare read of the
copy-back is uncorrectable. In the last case nothing is written, the mapping
stays and the sequence ends by the close input (design rule, S-2). The next
victim is then tried. A multi-fault word with no victim left is reported
unrepaired and keeps its fault-table entry. A single-fault command that finds
no free entry is reported unrepaired too, and hf_diag leaves the word to ECC.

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
entry. These tests are not paced. A pass start from hf_tmarch marks every
free spare for a retest, and the retests are started at most one per 1,024
cycles, so 64 of them take 65,536 cycles, well inside the shortest pass of
about 1.05 million cycles. Background tests carry ``repair`` clear and run at
priority 5, while the test of an untested target inside a repair carries it,
because it lies on the 256-cycle path. The input ``hold_i`` keeps new
sequences from starting while the boot March tests the spare rows.

6.4 Faults in a spare
=====================

A mapped word is re-homed only for cells that a March element proved in its
spare. An uncorrectable read of the word, or (once built) a recurring scrub
correction, asks hf_diag for a diagnostic pair on the spare first, so a soft
error cannot use up the spares of a bank one re-home at a time. The plan
also accepted a scrub verify read as proof, and the protocol models showed a
soft flip that lands between the write-back and the verify read retiring a
spare with no faulty cell (case 5, decision 3).

--------
7 Test
--------

7.1 Element engine
==================

``hf_march_elem`` in each bank runs one element at a time on ``MntMarch``.
Each element has two variants. With E the even bits and O the odd bits of
the 72-bit codeword, element 0 writes B xor O, B xor all ones, B xor E and
the restore value, and element 1 writes B xor E, B xor all ones, B xor O and
the restore value. A read follows every write. Neighbouring bits have
opposite parity, so each pair sees every transition of either bit with the
other held at either value, which idempotent, inversion and state coupling
faults need.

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
12 cycles at most. The engine then offers its report and takes no new
element until it is taken, so the March stalls rather than drops.

The restore value is the corrected codeword when R1 was correctable (single
bit or listed pair) and B otherwise (decision 4). The plan always restored B.
A soft flip in B next to a no-rise cell then left two errors in a word that
had been correctable (case 6, design rule S-4).

7.2 Pass scheduler
==================

hf_tmarch starts one element every ``MARCH_CTRL.INTERVAL`` cycles (16 at the
least) while ``ENABLE`` is set and ``INIT_DONE`` has risen. Word w is row
w div 8 of bank w mod 8, computed with shifts, and each word gets element 0
and then element 1. Diagnostic pairs from hf_diag wait in a one-entry queue
and go ahead of the pass, both elements back to back on one word, whatever
``ENABLE`` says. Each pass start pulses ``pass_start`` to every hf_remap,
and the end of a pass advances ``PASS_COUNT``. Element reports go to hf_diag
in order, and each taken report drives ``MARCH_FAIL_COUNT`` and
``DIAG_LAST``.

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
a row still under March (design rule, S-6).

---------------------
8 Scrub (not built)
---------------------

hf_scrub will start a patrol slot every SCRUB_INTERVAL cycles on the next
logical word, bank-interleaved, and serve a 4-entry demand queue of words
that host reads found correctable ahead of the patrol. A slot reads the word
with the watch armed, writes a correctable word back with ``cond`` set and
reads it again. A correctable verify read will ask hf_diag for a diagnostic
pair, not count as a hard fault by itself. The bank already provides the
watch, the conditional write and the ``MntScrub`` port with its close input.

-------------------------------
9 Diagnosis and repair policy
-------------------------------

9.1 Intake
==========

hf_diag takes one event per cycle from 19 sources: the eight bank event
queues, hf_tmarch (element reports and boot events), the eight remap
completions, the software allocation from hf_regs and hf_scrub. Every source
except the bank queues holds its offer until it is taken, so the intake
itself drops nothing.

Each source has a wait counter that counts the cycles in which it requests
without a grant. It saturates at 8 and clears on a grant or when the offer
goes away. The levels below are served in order, and the first level with a
member wins. Each level has a round-robin arbiter with its own pointer.

=====  ====================================================================
Level  Members
=====  ====================================================================
1      overdue sources, whose counter stands at 8, the March first
2      uncorrectable events: bank heads with an uncorrectable status and
       scrub reads found uncorrectable
3      every request
=====  ====================================================================

The March is taken as soon as it is overdue, so it waits 8 cycles at most,
which keeps the reports of a diagnostic pair within the repair budget of
section 12. Any other source becomes overdue after 8 cycles. The overdue
round robin then serves at most the 17 other sources before it, and the
March, which needs 8 cycles of waiting between two overdue grants, at most 3
times in that window. No source therefore waits more than 28 cycles, within
the 40 of the interface specification (section 8.2). The overdue flags come
from registered counters compared with a constant, so the bound adds one
gate level ahead of the intake register. ``WaitBounded_A`` checks the bound
with a counter of its own for every source.

The March and the software allocation request only while the room flags of
the CAM allow (section 9.2). Their counters hold while they are held back,
which is the reading of the bound that the interface specification gives.

The selected event is normalized into one record with a bank, logical and
physical row, mask of failing bits and a kind, as the table below gives.

==============  ==========================================================
Kind            Source
==============  ==========================================================
``EvReadable``  corrected host or partial-write read, or a diagnostic
                element without failing bits
``EvUncorr``    uncorrectable host, partial-write or scrub read
``EvElement``   transparent element with a failing bit
``EvDiag``      first element of a diagnostic pair
``EvDiagLast``  second element of a diagnostic pair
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
pending, repair dispatched, held until readable). Reports of the two elements
of a word merge into one mask. When a merge reaches a second bit and the
element has not listed the pair, hf_diag sets the bank's fault table with the
two lowest bits.

An uncorrectable read of a word without a fault-table entry, from the host or
the scrub, puts the entry in the pair-wanted state (design rule S-1,
integrated as the diagnostic pair). A recurring scrub error does the same for
a new or idle entry, and releases a repair held until the word is readable.
The class then comes from the bits the pair proves: two or more make a
multi-fault repair with the pair already listed, one a single-fault repair
once the word is readable, and none no repair. For a mapped word the pair
runs on the spare, and proven bits make a re-home. A completion that reports
a word not copied sends the entry to the held state until a clean or
corrected read or a host write of the word arrives.

Findings (element and boot reports with a failing bit, uncorrectable reads,
recurring errors) and software allocations need an entry when their word has
none. The lookup stage takes, in this order, a free entry, the oldest idle
entry that does not hold an unrepaired word, the oldest pending or held
single-fault entry that is not a software allocation, and, while 16 or more
unrepaired entries are held besides the one under update, the oldest of
those. A register beside the entries counts the unrepaired entries, so this
choice needs no adder tree. An event that finds none of these is deferred,
and the update stage raises ``deferred`` for it.

A multi-fault repair that the remap reports unrepaired turns its entry into an
unrepaired entry, idle, and raises ``unrepaired`` once. The entry keeps a
flag that it was counted, so a software allocation of the word that fails
again does not count it a second time. Later findings of the word merge into
the entry and change nothing else.

The March and the software allocation wait rather than be deferred. The CAM
registers two room flags for the intake. ``room`` is set while more than 4
entries are free, idle or pending single-fault repairs that are not software
allocations, unrepaired entries left out, or while 16 or more unrepaired
entries are held. The margin covers the events already between the
arbiter and the update stage. ``march_room`` is also set while a diagnostic
pair runs or a multi-fault repair is held, because the report that either
needs can sit behind the stalled one. A March report can then find no room,
and it is deferred.

9.3 Policy and dispatch
=======================

Under UE_ONLY only multi-fault entries are dispatched. Under
SPARE_WHILE_LAST single-fault entries are dispatched too, and a
single-fault word that the remap reports unrepaired is left to ECC without a
count. Software allocations are dispatched whatever the policy and never as a
re-home. The policy and ``boot_done`` are registered, so a change acts from
the decision after the next cycle. hf_diag dispatches one repair per bank at
a time, multi-fault entries first, and frees the entry on completion. A
completion for a word whose home row meanwhile proved multi-fault marks the
remap entry not cancellable.

Dispatch takes two cycles. In the first, the candidates (pending, allowed by
the policy, bank free, not under update and not open to replacement by the
event in lookup) give the oldest one, multi-fault first, and it is
registered. In the second, the registered choice is dispatched if it is
still a candidate, and its row and class are multiplexed into the bank's
command register. A choice that lost its place in between is dropped, and
the entry being dispatched is left out of the choice made in the same cycle.
This keeps the age compare and the command multiplexer, which together made
the longest path of the design, in separate cycles, at the cost of one cycle
against the 256-cycle repair bound. Diagnostic pair requests are chosen a cycle ahead in
the same way.

9.4 Error-log records
=====================

The intake builds an error-log record beside every event, with the kind,
bank, row, spare flag, bit and syndrome of the interface specification
(section 9.5). The lowest failing bit of a March or boot report is found
after the intake register, from the event mask, to keep the priority tree
out of the arbiter. The record then follows its event through the lookup and
update stages. In the cycle after the update stage, port 0 carries the record
of the event, and port 1 the record of its outcome (``REPAIRED`` with the
remap entry, ``UNREPAIRED`` or ``DEFERRED``). One event has at most one
outcome, so the two ports never need to wait, and records leave in intake
order with port 0 ahead of port 1 in a cycle. Completions and software
allocations have no record of their own and only an outcome. The counter
pulses ``repair_done``, ``unrepaired`` and ``deferred`` leave in the same
cycle as the records.

------------------------------------------
10 Registers, error log and interrupt
------------------------------------------

hf_regs is an APB4 slave with 32-bit data and no wait states. It holds the
registers of the interface specification, section 9.1. The event counters
are one saturating counter module each, fed by per-bank pulses that are
summed in the cycle. ``REMAP_INDEX`` drives the read-out of one bank's
hf_remap, whose registered answer is ready for the next APB transfer.
``REMAP_ALLOC`` holds one allocation request until hf_diag takes it, and a
write while it is held is refused with PSLVERR. The error-log FIFO and the
interrupt sources are not built, and ``irq_o`` is tied low.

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
| Two-fault word served from a     | fault table, spares tested ahead, repair sequences |
| spare within 256 cycles, no      | at priority 1 once started and at priority 3 to    |
| write lost                       | start, multi-fault work first                      |
+----------------------------------+----------------------------------------------------+
| Host held on a locked word 12    | one sequence per bank of 12 cycles at most, held   |
| cycles at most                   | host beats right below the sequence                |
+----------------------------------+----------------------------------------------------+

At the default interval a bank sees one element every 2,048 cycles, 12 of its
slots, and at most one spare retest every 1,024 cycles, so maintenance takes
under 1% of its slots. A pass of 65,536 elements takes about 16.8 million
cycles (40 ms at 425 MHz). A scrub verify read, or the write-back of a
partial write to another word, can wait up to 8 cycles behind the priority-1
steps of an element (protocol models, decision 8), which adds to the B
latency of that write but to no bound of the interface.

The repair bound is met. The table below adds up the
worst case of a two-fault word found by a host read, with no fault-table
entry, the remap CAM full and saturating host traffic, from the bounds of
the sections above.

+--------------------------------------------------------+----------+
| Step                                                   | Cycles   |
+========================================================+==========+
| event queue and intake, two grants of the bank within  | 58       |
| 29 cycles each                                         |          |
+--------------------------------------------------------+----------+
| diagnosis update and pair request                      | 5        |
+--------------------------------------------------------+----------+
| wait for the open sequence in the bank                 | 12       |
+--------------------------------------------------------+----------+
| diagnostic pair, two elements and their reports        | 28       |
+--------------------------------------------------------+----------+
| intake wait of the two reports, 8 cycles each          | 16       |
+--------------------------------------------------------+----------+
| fault-table set and dispatch                           | 7        |
+--------------------------------------------------------+----------+
| spare test of the victim home row                      | 12       |
+--------------------------------------------------------+----------+
| cancellation copy-back                                 | 12       |
+--------------------------------------------------------+----------+
| spare test of the freed spare                          | 12       |
+--------------------------------------------------------+----------+
| migration into the spare                               | 12       |
+--------------------------------------------------------+----------+
| delay of 6 sequence starts by held host beats,         | 72       |
| write-backs or aged maintenance, 12 each               |          |
+--------------------------------------------------------+----------+
| total                                                  | 246      |
+--------------------------------------------------------+----------+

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
| Host beat that waited on a     | right below the sequence step, | models, cases 7 and 8  |
| lock at priority 4 after the   | read first (4.2)               |                        |
| release (4.2)                  |                                |                        |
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
| Uncorrectable events always    | sources waiting 8 cycles go    | completions and the    |
| first at the intake (9.1)      | first, 40-cycle bound (9.1)    | March starved by a     |
|                                |                                | flood of uncorrectable |
|                                |                                | reads                  |
+--------------------------------+--------------------------------+------------------------+
| Multi-fault finding without a  | deferred and counted apart,    | unrepaired means no    |
| diagnosis entry counted        | unrepaired only on the remap's | spare can take the     |
| unrepaired (9.3)               | report (9.2)                   | word                   |
+--------------------------------+--------------------------------+------------------------+
| Dispatch in the cycle of the   | choice registered, dispatch    | synthesis, longest     |
| choice (9.3)                   | one cycle later (9.3)          | path                   |
+--------------------------------+--------------------------------+------------------------+
