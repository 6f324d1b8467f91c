..
   ----------------------------------------------------------------------------
   design_review.rst : review findings on the architecture plan
   ----------------------------------------------------------------------------

=============================
Heathfield-BISR design review
=============================

--------
1 Method
--------

The architecture plan was reviewed before design work started, with only the
requirements and the plan at hand. Concrete cases were worked through it
step by step: operations that meet on one word, full queues and CAMs, errors
and resets in mid-operation. Its budgets were recomputed. Only faults that
could be shown with a failing case were kept, and the plan was fixed for each
of them.

Rows DR-1 to DR-11 come from the first review of the plan. Rows S-1 to S-6
come from a second review of the repair, cancellation and test sequences,
and their fixes are design rules of the architecture document. A row whose
test belongs to a unit that is not built yet says so, and names the planned
top-level test.

----------
2 Findings
----------

The table below lists every finding with its severity, its fix and the test
or run that covers it. Section numbers in the fix column refer to the
architecture document.

+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| ID    | Sev.   | Failing case                     | Fix                              | Covered by                       |
+=======+========+==================================+==================================+==================================+
| DR-1  | high   | A word has stuck bits p and q    | Each bank keeps a fault table of | Known-pair correction: unit test |
|       |        | and its repair is pending. A     | rows with two known hard bits,   | of the bank pipeline. Top level  |
|       |        | host write whose bits p and q    | and stage C corrects exactly     | not built yet. Planned test:     |
|       |        | oppose the stuck values leaves   | that pair. Migration reads       | ``repair_write_during_window``,  |
|       |        | the word uncorrectable.          | through it (4.7).                | also with the CAM full and the   |
|       |        | Migration copies the raw word,   |                                  | word unrepaired.                 |
|       |        | so every later read fails.       |                                  |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| DR-2  | high   | Bit p is stuck opposite the data | The element base is the raw      | Not built yet. Planned test:     |
|       |        | and bit q has a rise-transition  | first read, and the element      | ``march_transition_restore``,    |
|       |        | fault. The element loses q, the  | writes the fault table before it | with host reads right after      |
|       |        | restore cannot raise it, and     | releases the lock (7.1).         | release.                         |
|       |        | after release the word reads     |                                  |                                  |
|       |        | uncorrectable.                   |                                  |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| DR-3  | high   | A March report sent only after   | Every element with a failing bit | Not built yet. Planned test:     |
|       |        | the last element of a word comes | reports, and diagnosis merges    | ``repair_latency``, measured     |
|       |        | two element intervals late and   | the reports of one word (7.1,    | from the last read of the        |
|       |        | misses the 256-cycle repair      | 9).                              | failing element.                 |
|       |        | bound.                           |                                  |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| DR-4  | high   | Under contention a repair takes  | The free entry at each pointer   | Not built yet. Planned test:     |
|       |        | 265 to 287 cycles. Aged          | is tested ahead of need. Repair  | ``repair_latency_contention``,   |
|       |        | maintenance waits behind         | sequences run at priority 1 and  | with saturating partial writes   |
|       |        | 13-cycle read-modify-writes, the | last at most 12 cycles, a remap  | to the bank, with the CAM full,  |
|       |        | spare test runs inline, a        | start ranks above the host, and  | and with the next free spare     |
|       |        | failing spare repeats the work,  | multi-fault work is dispatched   | faulty.                          |
|       |        | and a single-fault repair blocks | first (4.2, 6, 9).               |                                  |
|       |        | the bank.                        |                                  |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| DR-5  | high   | A cancellation returns a word to | The home row of the victim gets  | Not built yet. Planned tests:    |
|       |        | an untested home row, or to one  | the spare test before the        | ``cancel_home_row_faulty`` and   |
|       |        | known to hold two faults. The    | copy-back. A row with two or     | ``cancel_not_cancellable``.      |
|       |        | copy-back read is correctable    | more failing bits, or an entry   |                                  |
|       |        | three times in four, so the      | marked not cancellable, joins    |                                  |
|       |        | entry is freed and a later       | the multi region and the next    |                                  |
|       |        | opposing write is lost.          | victim is tried (6.2).           |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| DR-6  | high   | Two-fault reports are dropped    | Replacement takes entries that   | Not built yet. Planned test:     |
|       |        | when the diagnosis CAM is full   | need no action, then pending     | ``boot_march_stuck_column``,     |
|       |        | of pending single-fault entries  | single-fault entries.            | with a stuck column in one bank  |
|       |        | (a stuck bit line at boot, a     | Multi-fault rows found at boot   | and a two-fault word in another. |
|       |        | dispatch hold, a flood of        | are dispatched at once. The      |                                  |
|       |        | demand-scrub reports). No        | March and scrub stall instead of |                                  |
|       |        | unrepaired record or interrupt   | dropping. An unavoidable drop is |                                  |
|       |        | follows.                         | logged as unrepaired and raises  |                                  |
|       |        |                                  | the interrupt. Saves use a       |                                  |
|       |        |                                  | change counter instead of        |                                  |
|       |        |                                  | holding dispatch (7.3, 9, 10).   |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| DR-7  | medium | An uncorrectable event is        | An uncorrectable event displaces | Not built yet. Planned test:     |
|       |        | dropped from the event FIFO of a | a queued correctable one and is  | ``ue_in_ce_flood``.              |
|       |        | bank during a flood of           | taken first (9).                 |                                  |
|       |        | correctable reads.               |                                  |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| DR-8  | high   | Three masked elements miss the   | Two Gray-ordered elements per    | Not built yet. Planned run:      |
|       |        | 90% coupling target. The         | word, with a read after every    | ``make campaign`` (March         |
|       |        | aggressor returns to its base    | write, 12 cycles under lock      | coverage by fault type, misses   |
|       |        | only in the final write, which   | (7.1).                           | printed).                        |
|       |        | also rewrites the victim, so 75% |                                  |                                  |
|       |        | of idempotent couplings are      |                                  |                                  |
|       |        | never seen.                      |                                  |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| DR-9  | medium | Two locks on one word back to    | One sequence per bank, and a     | Not built yet. Planned test:     |
|       |        | back (a cancellation, then an    | host access that waited on a     | ``lock_hold_back_to_back``, with |
|       |        | aged March element) hold the     | lock passes before any new lock  | the hold measured.               |
|       |        | host for 17 cycles.              | on that row (4.3, 4.5).          |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| DR-10 | medium | Free spare rows are never        | The remap tests every free spare | Not built yet. Planned run:      |
|       |        | tested, which caps stuck-at      | once per pass, and the boot      | ``make campaign`` with faults    |
|       |        | coverage at 98.46% when faults   | March covers all 4,160 rows      | placed in free spares.           |
|       |        | are placed over the whole array. | (6.2, 7.3).                      |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| DR-11 | medium | Two fakeram7_2048x39 side by     | Four of them two by two, and     | ``make synth``, which reports    |
|       |        | side hold only 2,048 rows.       | three fakeram7_64x25 for the     | the macro count.                 |
|       |        |                                  | spare rows, 56 macros in all     |                                  |
|       |        |                                  | (11).                            |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| S-1   | high   | A host read, not the March,      | A multi-fault repair whose row   | Not built yet. Planned test:     |
|       |        | finds a two-fault word with no   | has no fault-table entry first   | ``repair_read_found_pair``.      |
|       |        | fault-table entry. A full host   | runs a March element on the row. |                                  |
|       |        | write lands before migration,    | The element records the pair, so |                                  |
|       |        | migration copies an              | migration copies corrected data  |                                  |
|       |        | uncorrectable raw word, and the  | (9).                             |                                  |
|       |        | acknowledged write is lost.      |                                  |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| S-2   | high   | A cancellation whose spare read  | When the spare read of the       | Not built yet. Planned test:     |
|       |        | is uncorrectable copies raw data | copy-back is uncorrectable,      | ``cancel_spare_uncorrectable``.  |
|       |        | to a home row with one stuck     | nothing is written. The mapping  |                                  |
|       |        | bit. Three errors can then       | stays, the entry joins the multi |                                  |
|       |        | miscorrect silently.             | region and the next victim is    |                                  |
|       |        |                                  | tried (6.2).                     |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| S-3   | high   | One word in a spare with an      | A mapped word is re-homed only   | Not built yet. Planned test:     |
|       |        | uncorrectable soft error is      | for hard bits proven in its      | ``soft_ue_no_rehome``.           |
|       |        | re-homed on every read until the | spare by a March element or a    |                                  |
|       |        | spares of the bank are used up.  | scrub verify read. An            |                                  |
|       |        |                                  | uncorrectable read alone is      |                                  |
|       |        |                                  | logged and triggers a March      |                                  |
|       |        |                                  | element on that spare (6.3).     |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| S-4   | high   | A soft flip in the raw base plus | When the first read is           | Not built yet. Planned test:     |
|       |        | a transition fault lets the      | correctable, the element writes  | ``march_correctable_restore``.   |
|       |        | transparent March destroy a      | the corrected codeword as its    |                                  |
|       |        | correctable word.                | restore and compares the last    |                                  |
|       |        |                                  | read with it. The element keeps  |                                  |
|       |        |                                  | its length (7.1).                |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| S-5   | medium | Repairs restored after a power   | The strap ``init_hold_i`` holds  | Strap and GO: top-level test     |
|       |        | cycle copy bad home-row data     | the initialization sweep, and    | ``init_hold`` of this release.   |
|       |        | into spares.                     | with it the AXI port, until      | Restore not built yet. Planned   |
|       |        |                                  | software writes ``INIT_CTRL.GO`` | test: ``restore_before_init``.   |
|       |        |                                  | after the restore. The sweep     |                                  |
|       |        |                                  | then writes zeros through the    |                                  |
|       |        |                                  | restored mappings (2, 7.3).      |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
| S-6   | medium | Repairs made during the boot     | The boot March runs completely,  | Not built yet. Planned test:     |
|       |        | March leave spares holding data  | with both backgrounds, over the  | ``boot_march_repair_order``.     |
|       |        | that the running March reads as  | spare rows first and then over   |                                  |
|       |        | failures, so healthy spares are  | the home rows. Repairs and spare |                                  |
|       |        | retired.                         | tests never write a row still    |                                  |
|       |        |                                  | under March (7.3).               |                                  |
+-------+--------+----------------------------------+----------------------------------+----------------------------------+
