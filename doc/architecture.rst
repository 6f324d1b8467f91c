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
                    | hf_remap: CAM 64, pointers, repair sequencer       |
                    | March element engine: base, masks, compare         |
                    | hf_ecc: encode, syndrome, correct                  |
                    | hf_sram_wrap: 4,160 x 72, one port                 |
                    +----^-------------^-------------------+-------------+
                         |             |                   | events
                     hf_tmarch      hf_scrub               v
                         |             |            hf_diag: CAM 32, policy
                         +-------------+-----------------> |
                                                           v
   APB4 ------------------------------------------> hf_regs ---> irq_o

The table below lists the instances of the top level and what each holds.

+---------------+--------+----------------------------------------------+------------+
| Instance      | Count  | Holds                                        | State      |
+===============+========+==============================================+============+
| hf_axi_port   | 1      | AR and AW queues, W FIFO, read and write     | built      |
|               |        | issue registers, R buffer, B queue           |            |
+---------------+--------+----------------------------------------------+------------+
| hf_bank       | 8      | hf_bank_pipe, hf_ecc instances and           | built      |
|               |        | hf_sram_wrap                                 |            |
+---------------+--------+----------------------------------------------+------------+
|               |        | hf_remap and the March element engine        | planned    |
+---------------+--------+----------------------------------------------+------------+
| hf_tmarch     | 1      | initialization sweep                         | built      |
+---------------+--------+----------------------------------------------+------------+
|               |        | pass scheduler, element control, boot March  | planned    |
+---------------+--------+----------------------------------------------+------------+
| hf_scrub      | 1      | patrol timer and pointer, demand queue, one  | planned    |
|               |        | slot in flight                               |            |
+---------------+--------+----------------------------------------------+------------+
| hf_diag       | 1      | event intake, diagnosis CAM, repair policy,  | planned    |
|               |        | dispatch                                     |            |
+---------------+--------+----------------------------------------------+------------+
| hf_regs       | 1      | APB4 slave, controls, status, host error     | built      |
|               |        | counters, ``INIT_CTRL``                      |            |
+---------------+--------+----------------------------------------------+------------+
|               |        | error-log FIFO, interrupt, remap table       | planned    |
|               |        | interface                                    |            |
+---------------+--------+----------------------------------------------+------------+

The element engine and the remap sequencer are placed in each bank because
their data paths (base word, masked write data, compare) must meet the array
within one cycle. hf_tmarch chooses the words, paces the elements and
collects their reports.

-------------------------------------
2 Clock, reset and initialization
-------------------------------------

The reset clears all control state. The arrays have no reset, so after
release hf_tmarch writes the zero codeword to every logical word, which is a
valid codeword, through the bank maintenance port ``MntInit``. The eight
banks are swept in lockstep, one row per cycle, and the next row starts when
every bank has taken the current one. The AXI port is enabled by the sweep's
done flag, which is also ``STATUS.INIT_DONE``. The APB port runs from the
first cycle after release.

The strap ``init_hold_i`` parks the sweep until ``INIT_CTRL.GO`` is written.
This gives software the time to restore a saved remap table first. The
restore migrations may copy meaningless home-row contents into the spares,
and the sweep then overwrites them with zeros through the restored mappings,
so no word starts out holding the data of a bad home row (design rule, S-5).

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
4 Bank
--------

4.1 Pipeline
============

Every access of every source passes through four stages in order. The table
below gives the work of each stage.

+--------------+--------+----------------------------------------------------------------+
| Stage        | Cycle  | Work                                                           |
+==============+========+================================================================+
| L, lookup    | 1      | arbitration, lock and hazard checks, remap lookup, fault-table |
|              |        | pair selected, encode of write data, macro driven              |
+--------------+--------+----------------------------------------------------------------+
| A, array     | 2      | macro read data registered, fault-table lookup on the          |
|              |        | registered physical row                                        |
+--------------+--------+----------------------------------------------------------------+
| S, syndrome  | 3      | syndrome registered with the raw codeword, March compare       |
+--------------+--------+----------------------------------------------------------------+
| C, correct   | 4      | correction and classification, result registered by its        |
|              |        | consumer (R buffer, read-modify-write merge, maintenance       |
|              |        | owner)                                                         |
+--------------+--------+----------------------------------------------------------------+

An AR accepted in cycle 0 loads the issue register at the end of cycle 0 and
passes L in cycle 1. Its data is registered in the R buffer at the end of
cycle 4, so ``axi_rvalid_o`` rises in cycle 5 whether or not the word was
corrected. The macro input registers act as the L/A boundary.

The bank decides in L whether it takes a host beat in the same cycle it is
offered. The decision uses only registered bank state and 12-bit compares of
the beat row with the lock row and the in-flight write rows, and it returns
to the port issue register in the same cycle. This loop and the CAM path to
the macro address pins are the two paths to watch in L.

4.2 Arbitration
===============

One access enters L per cycle. The table below gives the priority, highest
first.

+------------+--------------------------------------------------------------+
| Priority   | Source                                                       |
+============+==============================================================+
| 1          | next step of the open sequence (requests from the source     |
|            | that owns it)                                                |
+------------+--------------------------------------------------------------+
| 2          | read-modify-write write-back                                 |
+------------+--------------------------------------------------------------+
| 3          | the start of a remap sequence, or any maintenance request    |
|            | that has waited 8 cycles or more                             |
+------------+--------------------------------------------------------------+
| 4          | host read and host write beats, alternating when both want   |
|            | the bank                                                     |
+------------+--------------------------------------------------------------+
| 5          | other maintenance requests, round robin over ``MntInit``,    |
|            | ``MntMarch``, ``MntRemap`` and ``MntScrub``                  |
+------------+--------------------------------------------------------------+

4.3 Sequences
=============

A bank runs at most one sequence at a time (a March element, a remap
sequence or a scrub slot). A maintenance request with ``first`` set opens a
sequence for its source, whose requests then have priority 1 until the
request with ``last`` set passes L. A request with ``first`` set from another
source waits while a sequence is open. A single access may carry both flags.
An assertion checks that no sequence is longer than 12 cycles.

4.4 Partial writes and the in-flight write table
================================================

A write beat with all eight strobes set is encoded and written in L. Any
other write beat becomes a read-modify-write. Its read passes L, A and S, and
in C the corrected word is merged with the strobed bytes and registered. The
merged word is encoded and written back in a later L slot at priority 2. If
the read was uncorrectable, or showed any error in detect-only mode, the
write-back is dropped and the beat reports SLVERR through its write slot.

Each bank keeps an in-flight write table of 4 entries, keyed by logical row.
A read-modify-write holds an entry from the L slot of its read until the L
slot of its write-back. Any logical access to a row with an entry, from any
source, waits in L, and a partial write waits while the table is full.
Maintenance accesses with ``phys`` set skip the lookup, the lock and the
table, which is used for spare rows and the boot March.

4.5 Word lock
=============

A bank holds at most one lock, a logical row and an owner. The lock is taken
in the cycle the first request of a locked sequence passes L, and only when
the in-flight write table has no entry for that row and no host beat to that
row is being offered. While it is held, every access to that row from another
source waits in L. A host access that waited on a lock therefore passes
before any new lock on that row is taken, so the host is held for one
sequence at most, 12 cycles. The lock is released when the request with
``last`` set passes L.

4.6 Scrub watch
===============

A maintenance read with ``watch`` set arms a watch on its logical row. A host
write accepted to that row, full or partial, or a lock taken on it, disarms
the watch. A maintenance write with ``cond`` set is performed only while the
watch is armed on its row, and otherwise it is dropped and answered with
``dropped`` set. The conditional write also disarms the watch. This is how a
scrub write-back loses to a host write.

4.7 Fault table
===============

Each bank keeps a fault table of 4 entries, each a physical row with two
known hard-fault bit positions p and q. The entry for the accessed row is
looked up in A, and C corrects a read whose syndrome equals ``H[p] ^ H[q]``
at both bits, with the status ``EccPair``. Every other syndrome is decoded as
usual. A set for a listed row updates it, a set with the table full is
refused and reported on ``fault_full_o``, and an entry is cleared when its
row leaves service through migration. The March element engine sets an entry
before it releases its lock, and hf_diag sets one when merged reports reach a
second hard bit for a row.

With the table, a word found with two hard faults stays readable, and no
write to it is lost, until it is served from a spare and for as long as it
stays unrepaired. When the table is full the word is protected by flagging
alone.

4.8 Maintenance ports
=====================

Each bank has four maintenance request ports, one per source, and one shared
response bus. The table below gives the fields of a request.

+----------+----------------------------------------------------------------+
| Field    | Meaning                                                        |
+==========+================================================================+
| write    | write ``wdata``, otherwise read                                |
+----------+----------------------------------------------------------------+
| phys     | ``row`` is physical, with no lookup, lock or table check       |
+----------+----------------------------------------------------------------+
| row      | logical row, or physical row when ``phys`` is set              |
+----------+----------------------------------------------------------------+
| wdata    | raw 72-bit codeword, written as given                          |
+----------+----------------------------------------------------------------+
| first    | opens a sequence, and takes the lock when ``lock`` is set      |
+----------+----------------------------------------------------------------+
| last     | closes the sequence and frees its lock                         |
+----------+----------------------------------------------------------------+
| lock     | the sequence holds the word lock                               |
+----------+----------------------------------------------------------------+
| watch    | arms the scrub watch with this read                            |
+----------+----------------------------------------------------------------+
| cond     | write only while the scrub watch is still armed                |
+----------+----------------------------------------------------------------+

Every maintenance access answers once, in C, on the response bus with its
source, physical row, raw and corrected codewords, syndrome, bit position,
status and, for a write, the ``dropped`` flag.

4.9 Events
==========

Each host read or read-modify-write read whose status is not clean raises an
event in C with the logical and physical row, status, syndrome and bit
position. The top level counts these events in ``HOST_CE_COUNT`` and
``HOST_UE_COUNT``. Once hf_diag is built the events feed its intake.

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

----------------------
6 Remap (planned)
----------------------

6.1 Entries and pointers
========================

The hf_remap of each bank holds 64 entries. Entry i owns spare row
4,096 + i and is free, valid (logical row, class and a cancellable flag) or retired. RC2F is
the next index for a multi-fault word, counting up from 0, and RC1F the next
index for a single-fault word, counting down from 63, following "Reliability
of ECC-Based Memory Architectures with Online Self-Repair Capabilities",
section "Remap CAM Strategy". Valid multi-fault entries lie below RC2F and
valid single-fault entries above RC1F, and the CAM is full when RC2F exceeds
RC1F. Allocation skips retired entries and moves the pointer past them.

A lookup in L compares the row with every valid entry and yields one
physical row. Entries hold logical rows only, so a lookup never leads to
another entry and no chain can form. An allocation request for a row that
already has a valid entry is ignored unless it is a re-home.

6.2 Sequences
=============

The sequencer keeps the free entry at each pointer tested ahead of need, and
it tests every free spare once per transparent pass. Every sequence below
runs at priority 1 once started, lasts at most 12 cycles and takes the lock
only where it moves data. The table below lists them.

+----------------+--------------------------------------------------------------+
| Sequence       | Steps                                                        |
+================+==============================================================+
| Spare test     | Eight accesses on an unused row: write zeros, read, write    |
|                | ones, read, write ``0x55`` pattern, read, write its          |
|                | complement, read. Any mismatch in a spare retires its entry. |
+----------------+--------------------------------------------------------------+
| Migration      | Lock the word, read its current row (corrected, or raw when  |
|                | uncorrectable so that the error stays flagged), write a      |
|                | tested spare and set the entry valid in the cycle the spare  |
|                | write passes L. Clear the fault-table entry of the old row   |
|                | and release.                                                 |
+----------------+--------------------------------------------------------------+
| Cancellation   | Used when a multi-fault word needs an entry and the CAM is   |
|                | full. The victim is the valid entry with the lowest index    |
|                | above RC1F. Its home row is first given the spare test. Then |
|                | lock the victim, read its spare, write its home row, free    |
|                | the entry, move RC1F past it and release. The freed spare is |
|                | tested before reuse.                                         |
+----------------+--------------------------------------------------------------+
| Re-home        | Migrate from the old spare to a tested spare chosen by the   |
|                | new fault class, and in one cycle set the new entry valid    |
|                | and retire the old one.                                      |
+----------------+--------------------------------------------------------------+

A victim is skipped, and joins the multi region with RC2F and RC1F moved past
it, in three cases: its home row shows two or more failing bits in the spare
test, its entry is not cancellable, or the spare read of its copy-back is
uncorrectable. In the last case nothing is written and the mapping stays,
because copying an uncorrectable word onto a row with a stuck bit could
later miscorrect silently (design rule, S-2). The next victim is then tried.

A mapped word whose home row is later found multi-fault is marked not
cancellable. A multi-fault word that finds the CAM full with no entry to
cancel is not repaired. It is reported as unrepaired, which is logged and
raises the interrupt, and its fault-table entry stays.

6.3 Faults in a spare
=====================

A mapped word is re-homed only for hard bits proven in its spare, by a March
element or by a scrub verify read. An uncorrectable read of a spare alone is
logged and triggers a March element on that spare, so a soft error cannot
use up the spares of a bank one re-home at a time (design rule, S-3).

---------------------
7 Test (planned)
---------------------

7.1 Transparent March
=====================

hf_tmarch walks the logical words, bank-interleaved, and starts one element
every MARCH_INTERVAL cycles while enabled. Each word gets two elements, with
E the even bits and O the odd bits of the 72-bit codeword. The first writes B
xor O, B xor all ones, B xor E and then the restore value. The second writes
B xor E, B xor all ones, B xor O and then the restore value. A read follows
every write, and each read is compared in S with the value written before
it. Neighbouring bits have opposite parity, so each pair sees every
transition of either bit with the other held at either value, which
idempotent, inversion and state coupling faults need.

An element takes the word lock with its first read R1 on the physical row
the lookup gives. The base B is the raw R1 codeword, so the masked writes
never depend on correction, and an uncorrectable word keeps its error. The
restore value is B when R1 is clean or uncorrectable. When R1 is
correctable, the restore writes the corrected codeword and the last read is
compared with it, so a soft flip in B is not written back next to a
transition fault (design rule, S-4). The element keeps its length either
way.

With R1 at slot 0 the writes go at slots 2, 4, 6 and 8 and the reads at 3, 5,
7 and 9. A bit that reads wrong counts as a hard fault in the polarity that
was expected. The last compare is known in slot 11, when the engine writes
the fault table if two or more bits failed and releases the lock, so the
host is held for at most 12 cycles. After any element with a failing bit the
word mask and per-polarity counts go to hf_diag, which merges the two
elements of a word. A host write that waited on the lock lands after the
restore.

A transparent pass covers every logical word (home rows in service and
mapped spares) and, through the remap spare tests, every free spare. Retired
rows and home rows of mapped words are out of service and are not tested
until a cancellation needs them.

7.2 Fault models
================

The testbench injects single-cell stuck-at faults, transition faults (a cell
that fails to rise or to fall) and intra-word coupling faults between
neighbouring bits: inversion, idempotent and state coupling. A
write-triggered coupling acts after the word write completes. A pass must
detect 99% of the first two kinds and 90% of the third, counted over faults
placed in rows that are in service or free.

7.3 Boot March and initialization
=================================

When ``boot_march_en_i`` is high at reset release, hf_tmarch first runs a
destructive March C- on the raw 72-bit rows of all banks at once, with
backgrounds of zeros and the ``0x55`` pattern. It runs completely, with both
backgrounds, over the 64 spare rows first and only then over the 4,096 home
rows. A failing spare row is retired in the first part. A failing home row is
sent to hf_diag with its bit mask, and the March stalls while an event
waits. Multi-fault home rows are dispatched at once and single-fault rows
when the March ends. Because the spares are finished before any home row is
tested, repairs and spare tests never write a row that is still under March
(design rule, S-6).

The initialization sweep of section 2 follows. With the strap low only the
sweep runs.

------------------
8 Scrub (planned)
------------------

hf_scrub starts a patrol slot every SCRUB_INTERVAL cycles on the next logical
word, bank-interleaved, while patrol is enabled. A host read that returns a
correctable word puts the word in a 4-entry demand queue, which merges
duplicates, drops on full with a counter, and is served ahead of the patrol.
One slot is in flight at a time.

A slot reads the word with the watch armed. A clean word ends the slot. A
correctable word is written back corrected with ``cond`` set and then read
again, so the write-back is dropped if a host write to the word was accepted
or a lock on it was taken since the read. A correctable verify read means the
error came back after the write-back, and the slot reports a hard fault at
that bit. An uncorrectable read is reported and not written back.

-------------------------------------------
9 Diagnosis and repair policy (planned)
-------------------------------------------

hf_diag takes one event per cycle from a round-robin arbiter over the bank
event FIFOs (2 entries each), hf_scrub, hf_tmarch, hf_remap completions and
software restore requests. An uncorrectable event is never dropped. It
displaces a queued correctable event in a full bank FIFO and is taken first.
A correctable event that finds its FIFO full is dropped and counted, and the
other sources wait. Every event also becomes an error-log record.

The 32-entry diagnosis CAM is keyed by bank and row. An entry holds the
failing-bit mask, so the count of distinct hard faults is exact, a class
(hard single, hard multi, uncorrectable, unrepaired), whether the word lives
in a spare, and a dispatch state. A word is multi-fault when it has two or
more hard faults or was read uncorrectable. Under the policy UE_ONLY only
multi-fault words are repaired. Under SPARE_WHILE_LAST single-fault words are
also repaired while the remap CAM has room, and a multi-fault word may cancel
a single-fault one. A single-fault word that finds the remap CAM full is left
to ECC.

A multi-fault repair whose row has no fault-table entry starts with a March
element on the row. The element records the pair in the fault table before
the migration reads the word, so the migration copies corrected data even
when a full host write has landed since the read that found the word (design
rule, S-1).

hf_diag dispatches one repair per bank at a time, multi-fault words before
single-fault ones, and frees the entry when the remap reports completion.
When a new event needs an entry and the CAM is full, it replaces the oldest
entry that needs no action, then the oldest pending single-fault entry. A
multi-fault event that still finds no room is logged as unrepaired and
raises the interrupt.

------------------------------------------
10 Registers, error log and interrupt
------------------------------------------

hf_regs is an APB4 slave with 32-bit data and no wait states. This release
holds the registers of the interface specification, section 9.1. The planned
part adds the controls (repair policy, patrol enable and interval, demand
enable, March enable and interval), status (boot March done, March pass
count), event counters, the interrupt enable and W1C status registers, a
32-record error-log FIFO read in two words with the second read popping it,
and the remap table interface.

Software saves a table by reading each bank's entries and pointers through an
index register, with a change counter read before and after, so that it can
retry a save that a repair overlapped. It restores a table by writing
allocation requests (bank, row, class), which go through hf_diag and the
normal repair path, so the CAM invariants hold throughout. ``irq_o`` is the
OR of the enabled status bits.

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
12 Budgets
-----------

The table below gives each target and how the plan meets it.

+--------------------------------+----------------------------------------------+
| Target                         | Plan                                         |
+================================+==============================================+
| 425 MHz in ASAP7               | at most one CAM compare, one ECC tree or one |
|                                | 12-bit compare loop per stage                |
+--------------------------------+----------------------------------------------+
| Read latency exactly 5 cycles  | the stages of section 4.1, fixed in every    |
| without contention             | case                                         |
+--------------------------------+----------------------------------------------+
| 0.9 beats per cycle or more    | one read and one write beat per cycle over 8 |
| under uniform random full-word | banks, maintenance under 1% of bank slots at |
| traffic                        | the default rates                            |
+--------------------------------+----------------------------------------------+
| March pass detects 99% of      | two Gray-ordered elements per word, free     |
| stuck-at and transition faults | spares tested every pass                     |
| and 90% of intra-word coupling |                                              |
| faults                         |                                              |
+--------------------------------+----------------------------------------------+
| Two-fault word served from a   | fault table, spares tested ahead, repair     |
| spare within 256 cycles, no    | sequences at priority 1, multi-fault work    |
| write lost                     | first                                        |
+--------------------------------+----------------------------------------------+
| Host held on a locked word 12  | one sequence per bank of 12 cycles at most,  |
| cycles at most                 | host first after release                     |
+--------------------------------+----------------------------------------------+

At the default intervals a bank sees one March element every 2,048 cycles
and one scrub slot every 8,192 cycles, so maintenance takes well under 1% of
its slots. A transparent pass of 65,536 elements takes about 16.8 million
cycles (40 ms at 425 MHz).

The repair bound is met with a wide margin. The table below adds up the
worst case of a read-found two-fault word, with the remap CAM full and under
saturating host traffic, from the bounds of the sections above.

+------------------------------------------------------+----------+
| Step                                                 | Cycles   |
+======================================================+==========+
| event FIFO and intake arbitration, uncorrectable     | 14       |
| first                                                |          |
+------------------------------------------------------+----------+
| diagnosis CAM update and dispatch                    | 4        |
+------------------------------------------------------+----------+
| wait for the open sequence in the bank               | 12       |
+------------------------------------------------------+----------+
| March element on the row (S-1)                       | 12       |
+------------------------------------------------------+----------+
| spare test of the victim home row                    | 12       |
+------------------------------------------------------+----------+
| cancellation copy-back                               | 12       |
+------------------------------------------------------+----------+
| spare test of the freed spare                        | 12       |
+------------------------------------------------------+----------+
| migration into the spare                             | 12       |
+------------------------------------------------------+----------+
| delay of 5 sequence starts by aging or queued        | 60       |
| write-backs, 12 each                                 |          |
+------------------------------------------------------+----------+
| total                                                | 150      |
+------------------------------------------------------+----------+
