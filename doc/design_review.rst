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
come from a second review of the repair, cancellation and test sequences.
Rows R-1 to R-12 come from a review of the changes that added the lock
count, the 12-cycle hold, the diagnosis intake bound, the patrol and demand
scrub, the error log and the interrupt. Rows R2-1 to R2-5 come from a review
of the redesign that brought the repair bound within 256 cycles by
construction, held before it was built. Rows starting with V come from a
review of the changed rules of the repair path (per-bank diagnostic pairs,
merged pair reports, the repair chain and the queued bound). Rows C-1 to
C-5 come from a review of the rule that a repair made before the sweep has
ended writes the zero codeword. Row L-1 is a fault that the unit layouts
found rather than a review, kept here with its fix because the fix changed
the architecture. Rows M-1 to M-8
are the counterexamples of the protocol models, checked before the RTL of the
repair loop was written. Tests are top-level tests of
the C++ testbench unless stated, and a test that is not written yet is
marked planned.

----------
2 Findings
----------

The table below lists every review finding with its severity, its fix and
the test or run that covers it. Section numbers in the fix column refer to
the architecture document.

+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| ID     | Sev.    | Failing case                    | Fix                             | Covered by                       |
+========+=========+=================================+=================================+==================================+
| DR-1   | high    | A word has stuck bits p and q   | Each bank keeps a fault table   | ``repair_write_during_window``,  |
|        |         | and its repair is pending. A    | of rows with two known hard     | with a free CAM and with the CAM |
|        |         | host write whose bits p and q   | bits, and stage C corrects      | full and the word unrepaired.    |
|        |         | oppose the stuck values leaves  | exactly that pair. Migration    | Known-pair decoding also in the  |
|        |         | the word uncorrectable.         | reads through it (4.7).         | bank pipeline unit test.         |
|        |         | Migration copies the raw word,  |                                 |                                  |
|        |         | so every later read fails.      |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| DR-2   | high    | Bit p is stuck opposite the     | The element base is the raw     | ``march_transition_restore``,    |
|        |         | data and bit q has a            | first read, and the element     | with host reads right after      |
|        |         | rise-transition fault. The      | writes the fault table before   | release.                         |
|        |         | element loses q, the restore    | it releases the lock (7.1).     |                                  |
|        |         | cannot raise it, and after      |                                 |                                  |
|        |         | release the word reads          |                                 |                                  |
|        |         | uncorrectable.                  |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| DR-3   | high    | A March report sent only after  | Every element with a failing    | ``repair_latency``, measured     |
|        |         | the last element of a word      | bit reports, and diagnosis      | from the last read of the        |
|        |         | comes two element intervals     | merges the reports of one word  | failing element.                 |
|        |         | late and misses the 256-cycle   | (7.1, 9.2).                     |                                  |
|        |         | repair bound.                   |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| DR-4   | high    | Under contention a repair takes | The free entry at each pointer  | ``repair_latency_contention``,   |
|        |         | 265 to 287 cycles. Aged         | is tested ahead of need. Repair | under saturating partial writes  |
|        |         | maintenance waits behind        | sequences start at priority 3,  | to the bank, with a free CAM, a  |
|        |         | 13-cycle read-modify-writes,    | run at priority 1 and last at   | full CAM and a faulty next       |
|        |         | the spare test runs inline, a   | most 12 cycles, and multi-fault | spare.                           |
|        |         | failing spare repeats the work, | work is dispatched first (4.2,  |                                  |
|        |         | and a single-fault repair       | 6.3, 9.3).                      |                                  |
|        |         | blocks the bank.                |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| DR-5   | high    | A cancellation returns a word   | The home row of the victim gets | ``cancel_home_row_faulty``. The  |
|        |         | to an untested home row, or to  | the spare test before the       | not-cancellable case is planned  |
|        |         | one known to hold two faults.   | copy-back. A row with two or    | (``cancel_not_cancellable``).    |
|        |         | The copy-back read is           | more failing bits, or an entry  |                                  |
|        |         | correctable three times in      | marked not cancellable, joins   |                                  |
|        |         | four, so the entry is freed and | the multi region and the next   |                                  |
|        |         | a later opposing write is lost. | victim is tried (6.2).          |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| DR-6   | high    | Two-fault reports are dropped   | Replacement takes entries that  | ``boot_march_stuck_column``,     |
|        |         | when the diagnosis CAM is full  | need no action, then pending    | with a stuck column in one bank  |
|        |         | of pending single-fault entries | single-fault entries.           | and a two-fault word in another. |
|        |         | (a stuck bit line at boot, a    | Multi-fault rows found at boot  |                                  |
|        |         | dispatch hold, a flood of       | are dispatched at once. The     |                                  |
|        |         | demand-scrub reports). No       | March stalls instead of         |                                  |
|        |         | unrepaired record follows.      | dropping. A multi-fault finding |                                  |
|        |         |                                 | with no room is deferred, not   |                                  |
|        |         |                                 | counted unrepaired (9.2). Saves |                                  |
|        |         |                                 | use a change counter instead of |                                  |
|        |         |                                 | holding dispatch (7.4, 9.3,     |                                  |
|        |         |                                 | 10).                            |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| DR-7   | medium  | An uncorrectable event is       | An uncorrectable event          | ``ue_in_ce_flood``.              |
|        |         | dropped from the event FIFO of  | displaces a queued correctable  |                                  |
|        |         | a bank during a flood of        | one and is taken first (4.9,    |                                  |
|        |         | correctable reads.              | 9.1).                           |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| DR-8   | high    | Three masked elements miss the  | Two Gray-ordered elements per   | ``march_cov_coupling``, coverage |
|        |         | 90% coupling target. The        | word, with a read after every   | by fault type with misses        |
|        |         | aggressor returns to its base   | write, 12 cycles under lock     | printed, and                     |
|        |         | only in the final write, which  | (7.1).                          | ``march_coupling_idempotent``.   |
|        |         | also rewrites the victim, so    |                                 | Not yet run.                     |
|        |         | 75% of idempotent couplings are |                                 |                                  |
|        |         | never seen.                     |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| DR-9   | medium  | Two locks on one word back to   | One sequence per bank, and no   | ``lock_hold_back_to_back`` and   |
|        |         | back (a cancellation, then an   | sequence opens while a host     | ``march_host_hold``, with the    |
|        |         | aged March element) hold the    | beat held by a lock waits (4.2, | hold measured, and the bank      |
|        |         | host for 17 cycles.             | 4.5).                           | testbench's ``lock_stream``.     |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| DR-10  | medium  | Free spare rows are never       | The remap tests every free      | ``march_cov_stuck`` and          |
|        |         | tested, which caps stuck-at     | spare once per pass, and the    | ``march_cov_transition``, with   |
|        |         | coverage at 98.46% when faults  | boot March covers all 4,160     | faults placed in free spares.    |
|        |         | are placed over the whole       | rows (6.3, 7.4).                | Not yet run.                     |
|        |         | array.                          |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| DR-11  | medium  | Two fakeram7_2048x39 side by    | Four of them two by two, and    | ``make synth``, which reports    |
|        |         | side hold only 2,048 rows.      | three fakeram7_64x25 for the    | the macro count.                 |
|        |         |                                 | spare rows, 56 macros in all    |                                  |
|        |         |                                 | (11).                           |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| S-1    | high    | A host read, not the March,     | An uncorrectable read first     | ``repair_read_found_pair``.      |
|        |         | finds a two-fault word with no  | gets a diagnostic pair of March |                                  |
|        |         | fault-table entry. A full host  | elements, which lists the pair, |                                  |
|        |         | write lands before migration,   | so migration copies corrected   |                                  |
|        |         | migration copies an             | data (9.2).                     |                                  |
|        |         | uncorrectable raw word, and the |                                 |                                  |
|        |         | acknowledged write is lost.     |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| S-2    | high    | A cancellation whose spare read | When the spare read of the      | ``cancel_spare_uncorrectable``.  |
|        |         | is uncorrectable copies raw     | copy-back is uncorrectable,     |                                  |
|        |         | data to a home row with one     | nothing is written. The mapping |                                  |
|        |         | stuck bit. Three errors can     | stays, the entry joins the      |                                  |
|        |         | then miscorrect silently.       | multi region and the next       |                                  |
|        |         |                                 | victim is tried (6.2).          |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| S-3    | high    | One word in a spare with an     | A mapped word is re-homed only  | ``soft_ue_no_rehome``, and       |
|        |         | uncorrectable soft error is     | for cells a March element       | ``spare_turns_faulty`` for the   |
|        |         | re-homed on every read until    | proved in its spare. An         | re-home itself.                  |
|        |         | the spares of the bank are used | uncorrectable read asks for a   |                                  |
|        |         | up.                             | diagnostic pair on the spare    |                                  |
|        |         |                                 | first (6.4).                    |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| S-4    | high    | A soft flip in the raw base     | When the first read is          | ``march_correctable_restore``.   |
|        |         | plus a transition fault lets    | correctable, the element        |                                  |
|        |         | the transparent March destroy a | restores the corrected codeword |                                  |
|        |         | correctable word.               | and compares the last read with |                                  |
|        |         |                                 | it. The element keeps its       |                                  |
|        |         |                                 | length (7.1).                   |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| S-5    | medium  | Repairs restored after a power  | The strap ``init_hold_i`` holds | ``init_hold`` and ``init_ctrl``  |
|        |         | cycle copy bad home-row data    | the initialization sweep, and   | for the strap and GO,            |
|        |         | into spares.                    | with it the AXI port, until     | ``restore_before_init`` for the  |
|        |         |                                 | software writes                 | restore.                         |
|        |         |                                 | ``INIT_CTRL.GO`` after the      |                                  |
|        |         |                                 | restore. The sweep then writes  |                                  |
|        |         |                                 | zeros through the restored      |                                  |
|        |         |                                 | mappings (2).                   |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| S-6    | medium  | Repairs made during the boot    | The boot March runs completely, | ``boot_march_repair_order``, and |
|        |         | March leave spares holding data | with both backgrounds, over the | ``boot_march_stuck_column`` for  |
|        |         | that the running March reads as | spare rows first and then over  | a repair while the boot March    |
|        |         | failures, so healthy spares are | the home rows, and the remap is | runs.                            |
|        |         | retired.                        | held while the spares are       |                                  |
|        |         |                                 | tested (7.4).                   |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R-1    | high    | An element takes the lock of a  | A held read may pass in the     | The bank testbench's             |
|        |         | word with a read and a write to | owner's close cycle, which      | ``lock_stream`` and              |
|        |         | it offered in the take cycle.   | comes from a flop, so the held  | ``march_word_traffic``, hold     |
|        |         | The held write passes at slot   | read passes by slot 11 and the  | measured.                        |
|        |         | 13, one cycle past the 12-cycle | held write by slot 12 (4.5).    |                                  |
|        |         | hold.                           |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R-2    | high    | A word found by a host read is  | Only a transparent pass element | ``repair_word_traffic``, latency |
|        |         | repaired under a stream of host | waits for host beats to its     | and hold measured, and           |
|        |         | beats to it. The diagnostic     | word. Diagnostic elements and   | ``lock_stream``, which checks    |
|        |         | pair, the copy-back and the     | repair sequences set ``repair`` | the wait of every repair-path    |
|        |         | migration each wait 16 cycles   | and take the lock at once       | lock request. The budget sum of  |
|        |         | for the lock, and with two pass | (4.5, 12).                      | section 12 still passes 256 with |
|        |         | elements ahead of the pair in   |                                 | the intake steps, so the bound   |
|        |         | the element engine the worst    |                                 | is measured, not proven.         |
|        |         | case passes 256 cycles.         |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R-3    | high    | The host reads an uncorrectable | The event queue never refuses   | ``LockWaitRead_A`` and           |
|        |         | word of a bank every cycle. The | an event, so host reads and     | ``LockWaitWrite_A`` in every     |
|        |         | event queue stays full of       | partial writes never wait for   | test, ``repair_word_traffic``    |
|        |         | uncorrectable events, host      | its room, and the hold counts   | and ``march_word_traffic`` with  |
|        |         | reads wait for its room, and    | every cycle. Only a third       | every cycle counted, and         |
|        |         | the cycles without room were    | uncorrectable event that finds  | ``ue_in_ce_flood``.              |
|        |         | left out of the hold, so a held | two waiting is lost (4.5, 4.9). |                                  |
|        |         | beat and every repair of the    |                                 |                                  |
|        |         | bank wait without bound.        |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R-4    | high    | The architecture document still | Sections 4.2 to 4.9, 8, 9 and   | ``intake_flood``, and the intake |
|        |         | gave the old lock rule, an      | 10 were rewritten with the RTL. | assertion ``WaitBounded_A`` in   |
|        |         | intake in which uncorrectable   | Every intake source has a wait  | every test.                      |
|        |         | events starve the other         | count and goes first once       |                                  |
|        |         | sources, and a finding without  | overdue (9.1).                  |                                  |
|        |         | room counted as unrepaired.     |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R-5    | high    | A word with one stuck bit that  | A due patrol slot goes before   | The scrub testbench's ``demand`` |
|        |         | stays in place is read every 50 | the next demand slot (8).       | and ``random`` tests, and        |
|        |         | cycles. It is queued for a      |                                 | ``scrub_demand_stuck_bit``.      |
|        |         | demand slot each time, and      |                                 |                                  |
|        |         | while demand slots go first the |                                 |                                  |
|        |         | patrol never runs.              |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R-6    | high    | All 32 diagnosis entries wait   | None in this release. The       | ``irq_deferred`` provokes a      |
|        |         | for diagnostic pairs and the    | finding raises DEFERRED and     | deferral. The unrepaired case is |
|        |         | remap CAM of a bank is full. A  | writes a record, and it is      | not tested.                      |
|        |         | two-fault March finding in that | found again on the next pass.   |                                  |
|        |         | bank is deferred, not counted   | Listed as a known issue.        |                                  |
|        |         | as unrepaired, and found again  |                                 |                                  |
|        |         | one pass later.                 |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R-7    | medium  | A stuck column yields a stream  | An unrepaired entry is replaced | ``log_cam_full_unrepaired``. The |
|        |         | of findings that replaces the   | only while 16 or more are held, | repeat count is not tested.      |
|        |         | entry of an unrepaired word,    | and the interface specification |                                  |
|        |         | which is then counted again one | states when a word counts twice |                                  |
|        |         | pass later.                     | (8.2).                          |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R-8    | medium  | A word with one stuck bit read  | The last 4 places of the log    | The register testbench's ``log`` |
|        |         | every cycle fills the error log | are kept for uncorrectable,     | test, and ``errlog_overflow``.   |
|        |         | with corrected-read records,    | unrepaired and deferred records |                                  |
|        |         | and an UNREPAIRED record is     | (interface 9.5).                |                                  |
|        |         | then dropped.                   |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R-9    | low     | The word accepted in the scrub  | The rule now names the write    | ``scrub_rmw_race`` and           |
|        |         | rule could mean the W handshake | entering the bank's pipeline    | ``scrub_flip_during_rmw``.       |
|        |         | or the bank taking the write,   | after the scrub read (interface |                                  |
|        |         | which differ when the bank      | 7).                             |                                  |
|        |         | holds the write off.            |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R-10   | low     | The error-log order of two      | Stated in interface 9.5: the    | The register testbench's ``log`` |
|        |         | records in one cycle, a pop     | pop first, the event record     | and ``random`` tests.            |
|        |         | meeting pushes on a full log,   | before the outcome record,      |                                  |
|        |         | and the visibility of a new     | visible from the next setup     |                                  |
|        |         | record were not stated.         | phase.                          |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R-11   | low     | The patrol due time after an    | The interval in force is        | The scrub testbench's            |
|        |         | interval change or a new        | compared with the cycles since  | ``enables`` test, and            |
|        |         | PATROL_EN, and what             | the last patrol start or        | ``scrub_interval_change``.       |
|        |         | DEMAND_DROP_COUNT counts, were  | enable, and only full-queue     |                                  |
|        |         | open.                           | drops count (interface 8.6).    |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R-12   | low     | A recurring error on a mapped   | Interface 8.2 states that one   | ``spare_turns_faulty``.          |
|        |         | word whose pair proves one bit  | proven bit in the spare is      |                                  |
|        |         | in its spare could spend a      | enough for a re-home.           |                                  |
|        |         | spare or not.                   |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R2-1   | high    | Words X and W of bank 0 read    | Each bank's element engine runs | ``repair_queued_bank``,          |
|        |         | uncorrectable in cycles 0 and   | its own pairs, one at a time    | ``pairs_two_banks``.             |
|        |         | 1. W's event needs a second     | and in the order diagnosis      |                                  |
|        |         | intake grant, X's pair and      | takes their findings. The bound |                                  |
|        |         | repair go first, and pairs of   | is stated for a word with       |                                  |
|        |         | other banks run ahead of W's,   | nothing of its bank ahead, with |                                  |
|        |         | since pairs run one at a time   | a cost for each pair and repair |                                  |
|        |         | block-wide. W is served at      | ahead (7.1, 9.3, 12.2). With    |                                  |
|        |         | about 290 cycles.               | X's pair and repair ahead, W's  |                                  |
|        |         |                                 | wait is bounded at 486 cycles,  |                                  |
|        |         |                                 | which misses the 256 cycles. It |                                  |
|        |         |                                 | is a known miss.                |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R2-2   | high    | Word F reads uncorrectable      | The queue merges events of one  | ``events_three_rows``,           |
|        |         | twice and fills the 2-entry     | row, and an uncorrectable row   | ``events_three_rows_demand_full``|
|        |         | event queue, so the             | that finds two others queued is | and ``events_merge``.            |
|        |         | uncorrectable event of word W   | handed to the demand scrub,     |                                  |
|        |         | one cycle later is dropped. W   | whose report is never dropped   |                                  |
|        |         | is found only by another read   | (4.9, 8.2).                     |                                  |
|        |         | or the pass.                    |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R2-3   | high    | The CAM is full of single-fault | Two victims are prepared ahead  | ``chain_victims_home_faulty``,   |
|        |         | entries whose home rows have    | of need, and a victim that      | ``chain_freed_spare_faulty``,    |
|        |         | gained a second fault. Each     | fails joins the multi-fault     | ``chain_copy_uncorrectable``.    |
|        |         | victim costs a home-row test on | region off the path. One        |                                  |
|        |         | the repair path before it is    | failure on the chain goes on    |                                  |
|        |         | skipped, up to 54 of them.      | with the second prepared victim |                                  |
|        |         |                                 | (6.2, 12.1).                    |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R2-4   | medium  | A flagged word rewritten by     | The flag keeps the syndrome of  | ``flag_new_syndrome``,           |
|        |         | full writes gains two stuck     | the read that asked for the     | ``repair_flagged_syndrome``,     |
|        |         | cells and waits for the         | pair. Another syndrome asks at  | ``flag_same_syndrome``.          |
|        |         | hold-off before it gets a pair, | once, and the same syndrome     |                                  |
|        |         | while a short hold-off lets     | only after the hold-off, the    |                                  |
|        |         | soft double errors flood the    | one exception to the bound      |                                  |
|        |         | pairs.                          | (9.2).                          |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| R2-5   | medium  | The pass element's report takes | A pair parks a pass element     | ``pair_parks_pass``,             |
|        |         | the ordinary March lane while   | that has not started, repair    | ``pair_report_overtakes``, the   |
|        |         | an aged scrub slot and a        | starts rank above aged          | bank testbench's                 |
|        |         | background spare test win the   | maintenance, no lower class     | ``repair_aged``.                 |
|        |         | round robin, so the pair starts | opens a sequence while a repair |                                  |
|        |         | after about 25 cycles, not 12.  | start waits, and pair reports   |                                  |
|        |         |                                 | go first at the intake (4.2,    |                                  |
|        |         |                                 | 7.1, 9.1).                      |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| V-1    | medium  | A read and a partial write to W | No lower class opens a sequence | The bank testbench's ``chain``   |
|        |         | are held at element 0's first   | while a chain or a repair start | and ``chain_random``, protocol   |
|        |         | access. The write passes at     | waits, and a chain waits at     | models cases 10 and 13.          |
|        |         | slot 12 and its in-flight entry | most 6 cycles for a held        |                                  |
|        |         | keeps element 1 off W, and an   | partial write on its word       |                                  |
|        |         | aged scrub slot of another word | (``ChainWaitBound_A``). T5      |                                  |
|        |         | opens meanwhile, so element 1   | counts the 6 cycles (4.2,       |                                  |
|        |         | loses its rank and the pair     | 12.1).                          |                                  |
|        |         | takes 30 to 40 cycles.          |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| V-2    | high    | Under the base conditions of    | Within a bank, findings are     | ``repair_behind_pass``,          |
|        |         | the repair bound, a word W of   | served in the order diagnosis   | ``repair_behind_pass_idle``,     |
|        |         | bank 2 is read uncorrectable at | takes them, and a word's bound  | ``repair_behind_alloc``,         |
|        |         | cycle 0 and a scrub patrol read | counts the pairs and repairs    | ``repair_queued_bank``.          |
|        |         | finds Y of the bank at cycle 1, | taken ahead of it (interface    |                                  |
|        |         | both with two stuck cells and   | 8.1, 8.2). Y is ahead of W, so  |                                  |
|        |         | the CAM full. Y's event is      | W's case is a queued one. Its   |                                  |
|        |         | granted first, so Y's pair and  | bound of 486 cycles limits W's  |                                  |
|        |         | repair run before W's and W is  | wait but misses the 256 cycles, |                                  |
|        |         | served at 264. A pass element   | a known miss. A repair is not   |                                  |
|        |         | that W's pair waits behind, or  | dispatched while an older entry |                                  |
|        |         | a multi-fault ``REMAP_ALLOC``   | of its bank wants or runs a     |                                  |
|        |         | written during W's pair,        | pair (9.3,                      |                                  |
|        |         | likewise has its repair         | ``RepairAfterOlderPair_A``). An |                                  |
|        |         | dispatched ahead of W's, and so | idle entry woken by a finding   |                                  |
|        |         | does a word whose diagnosis     | is renewed as the youngest      |                                  |
|        |         | entry was idle and older than   | (9.2, ``RenewYoungest_A``).     |                                  |
|        |         | W's when the element proves two |                                 |                                  |
|        |         | bits in it.                     |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| V-4    | medium  | Rows A, B and C of one bank     | The bank hands the row over     | ``events_three_rows_rewrite``,   |
|        |         | each hold two stuck cells under | with the physical row and       | and the scrub testbench's        |
|        |         | 1 bits, and the intake is busy. | syndrome of its read, the       | ``handover`` test.               |
|        |         | Host reads of A, B and C answer | demand queue keeps them, and    |                                  |
|        |         | SLVERR, and C's event finds A   | the slot reports that read as   |                                  |
|        |         | and B queued and goes to the    | uncorrectable whatever its own  |                                  |
|        |         | demand scrub. A full host write | read finds. Diagnosis logs it   |                                  |
|        |         | to C with zeros at the stuck    | as HOST_UE. The scrub delay of  |                                  |
|        |         | cells passes before C's slot,   | a handed-over row is bounded    |                                  |
|        |         | which reads C clean and ends    | with no two patrol slots in a   |                                  |
|        |         | with no report. C gets no       | row while a demand word waits   |                                  |
|        |         | entry, no pair, no repair and   | (architecture 4.9, 8.2 to 8.4,  |                                  |
|        |         | no record, and no counter       | interface 8.2).                 |                                  |
|        |         | moves.                          |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| V-5    | low     | A flagged word whose two        | The exception is stated as any  | ``flag_same_syndrome`` with both |
|        |         | flipped cells become hard keeps | uncorrectable read with the     | cells pinned, and                |
|        |         | the flag's syndrome and gets no | flag's syndrome within the      | ``flag_merged_readable``.        |
|        |         | pair within the hold-off, an    | hold-off. A bank event that     |                                  |
|        |         | exception the interface did not | absorbed a readable read of its |                                  |
|        |         | state. And a corrected read of  | row is marked readable, which   |                                  |
|        |         | a rewritten flagged word that   | clears the flag and asks for a  |                                  |
|        |         | merges into its queued          | pair (architecture 4.9, 9.2,    |                                  |
|        |         | uncorrectable event never       | interface 8.2).                 |                                  |
|        |         | reaches diagnosis, so the flag  |                                 |                                  |
|        |         | stays and the next read with    |                                 |                                  |
|        |         | the flag's syndrome gets no     |                                 |                                  |
|        |         | pair.                           |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| V-3    | medium  | With the CAM full and the host  | When a command arrives, the     | ``chain_background_waiting``,    |
|        |         | saturating the bank, a victim   | chain's first request takes the | and ``RemapOfferBound_A`` in     |
|        |         | test's first request is offered | place of a background request   | every simulation.                |
|        |         | at the lowest class at cycle    | not yet granted, and the test   |                                  |
|        |         | a-1 and the repair command is   | runs again after the repair.    |                                  |
|        |         | accepted at a. The request is   | The remap part of the chain     |                                  |
|        |         | held until granted, and the     | start is 2 cycles, or 3 to a    |                                  |
|        |         | chain's first request cannot be | continuation after a test cut   |                                  |
|        |         | offered before it. An aged      | at its next access, with no     |                                  |
|        |         | scrub slot, write-backs and a   | wait for a background request   |                                  |
|        |         | parked pass element go first,   | (architecture 6.3, 6.5).        |                                  |
|        |         | and the chain starts at a+23 or |                                 |                                  |
|        |         | later (about 36 at worst).      |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| V-6    | low     | The second victim's preparation | Fixed by counting instead of    | ``chain_victim_unprepared``,     |
|        |         | test is waiting, or is cut by   | excluding. The home-row test of | which checks both on-path tests  |
|        |         | the command, so the second      | a victim that is not prepared   | and the chain against 90 cycles, |
|        |         | victim is not prepared. The     | runs on the path in front of    | and ``ChainLength_A`` in every   |
|        |         | first failure on the path then  | its copy-back, and              | simulation.                      |
|        |         | adds the second victim's        | ``ChainLength_A`` adds 13       |                                  |
|        |         | home-row test and costs 37      | cycles for each such test. The  |                                  |
|        |         | cycles instead of 24. Commands  | derived worst case with both    |                                  |
|        |         | that follow each other can      | victims unprepared is T9 49 and |                                  |
|        |         | leave the first victim          | T10 41, 223 cycles in all       |                                  |
|        |         | unprepared the same way.        | (architecture 6.5, 12.1).       |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| V-7    | high    | The converse of V-2. W's merged | A bank's pair is not picked     | ``pair_behind_repair``, which    |
|        |         | report is taken and W's repair  | while the bank has a repair     | also fails without the rule.     |
|        |         | is pending, with the CAM full,  | dispatched, or an older entry   |                                  |
|        |         | when a later uncorrectable read | of the bank runs a pair or has  |                                  |
|        |         | of Y in the same bank asks for  | a multi-fault repair pending    |                                  |
|        |         | a pair. Y's pair and the first  | (9.3, interface 8.1, 8.2). The  |                                  |
|        |         | sequence of W's repair chain    | check is registered, from the   |                                  |
|        |         | both rank as repair-path starts | next cycle's view, and          |                                  |
|        |         | at the bank port, so Y's pair   | ``PairAfterOlderRepair_A``      |                                  |
|        |         | can go first and delay W's      | checks every pick.              |                                  |
|        |         | chain by a whole pair, about 45 |                                 |                                  |
|        |         | cycles.                         |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| C-1    | high    | A full table of 64 single-fault | A migration or copy-back whose  | ``restore_cancel_before_go``,    |
|        |         | entries is restored under       | locked read is granted before   | ``restore_cancel_during_sweep``, |
|        |         | ``init_hold_i``, and a          | ``INIT_DONE`` writes the zero   | which fail without the fix.      |
|        |         | multi-fault allocation follows  | codeword whatever it read,      |                                  |
|        |         | before the sweep reaches their  | since every word then holds     |                                  |
|        |         | rows. Each victim's spare still | zero or nothing, and an         |                                  |
|        |         | holds the restored copy of its  | uncorrectable read stops        |                                  |
|        |         | home row, often uncorrectable,  | neither (2, 6.2).               |                                  |
|        |         | so the copy-back skips the      |                                 |                                  |
|        |         | victim and moves it, with the   |                                 |                                  |
|        |         | entries below it, into the      |                                 |                                  |
|        |         | multi-fault region. Up to all   |                                 |                                  |
|        |         | 64 entries are lost and the     |                                 |                                  |
|        |         | word can stay unrepaired.       |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| C-2    | medium  | During the sweep, a multi-fault | As C-1. The zero codeword is    | restore_cancel_swept_spare_bad,  |
|        |         | allocation of a row that the    | written, so the word reads      | which fails without the fix, and |
|        |         | sweep has already written,      | zero.                           | sweep_migration_swept_row_bad.   |
|        |         | whose home row has two stuck    |                                 |                                  |
|        |         | cells. The migration copies the |                                 |                                  |
|        |         | raw uncorrectable word into the |                                 |                                  |
|        |         | spare, so the word answers      |                                 |                                  |
|        |         | SLVERR until it is rewritten.   |                                 |                                  |
|        |         | The same holds for a victim     |                                 |                                  |
|        |         | whose spare fails after the     |                                 |                                  |
|        |         | sweep wrote it, which is        |                                 |                                  |
|        |         | skipped and stays flagged.      |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| C-3    | low     | A victim that was not prepared  | The skip term is 20 cycles, and | restore_cancel_skip_unprepared   |
|        |         | passes its home-row test on the | a cancellation can delay the    | builds the case and measures 20  |
|        |         | repair path and then fails the  | sweep by 20 s + 32 cycles for s | cycles for the skip.             |
|        |         | zeros and ones of its copy-back | single-fault entries (2).       | restore_cancel_skip_home_bad     |
|        |         | at slot 8. It costs 20 cycles   |                                 | skips a prepared victim (9       |
|        |         | of the sweep, against the 16    |                                 | cycles).                         |
|        |         | that the skip term allowed.     |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| C-4    | medium  | Both straps are high and 64     | The victims' home-row tests and | restore_full_during_boot_march,  |
|        |         | single-fault entries are        | cancellations wait for          | which fails without the fix on   |
|        |         | restored during the boot March. | ``boot_done``, and a decision   | seeds 1, 3 and 4, and its        |
|        |         | Once at most one entry is free, | that needs a cancellation is    | variant with the allocation      |
|        |         | the remap tests the victims'    | held until then (7.4).          | written during the boot March,   |
|        |         | home rows while the March has   |                                 | which fails without it on seed   |
|        |         | still to read them. The March   |                                 | 1.                               |
|        |         | then reports healthy rows       |                                 |                                  |
|        |         | failing with 72 bits, their     |                                 |                                  |
|        |         | entries lose the cancellable    |                                 |                                  |
|        |         | flag, and the next victims are  |                                 |                                  |
|        |         | lost the same way.              |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| C-5    | low     | The interface specification     | Text corrected (interface       | Text only.                       |
|        |         | stated that no home row is      | specification, section 3.4).    |                                  |
|        |         | written while the sweep is      | The writes are harmless,        |                                  |
|        |         | held, but the victims' home-row | because the sweep or the        |                                  |
|        |         | tests and the copy-back of a    | copy-back writes the word       |                                  |
|        |         | cancellation write home rows    | afterwards.                     |                                  |
|        |         | then.                           |                                 |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+
| L-1    | high    | Each unit is laid out alone,    | The intake grants in one cycle  | ``WaitBounded_A``,               |
|        |         | with half the clock period for  | and takes the granted source in | ``UeIntakeBound_A``,             |
|        |         | each side of a port between two | the next, and every ready is    | ``TakeOffered_A``,               |
|        |         | units. hf_diag drove every      | the take register. hf_tmarch    | ``NextHead_A``,                  |
|        |         | intake ready from the arbiter's | grants its reports the same     | ``PairAsAnnounced_A``,           |
|        |         | grant, and hf_tmarch drove the  | way. The bank queues and the    | ``RptTakeRoom_A`` and            |
|        |         | readies to the engines from     | March lane announce their offer | ``PairReportBound_A`` in every   |
|        |         | their valids and from the       | of the next cycle for both      | test, the queued bounds of       |
|        |         | intake's readies, all in the    | outcomes of the take, so they   | ``repair_queued_bank``,          |
|        |         | same cycle. These paths through | are still taken in the first    | ``pairs_eight_banks``, and the   |
|        |         | a unit had no time left under   | cycle of an offer, and          | unit layouts of ``make pnr``.    |
|        |         | the port budget and missed it   | hf_tmarch announces each pair   |                                  |
|        |         | in the unit layouts.            | report a cycle ahead, so the    |                                  |
|        |         |                                 | pair port has no ready. Sources |                                  |
|        |         |                                 | turn overdue after 7 cycles     |                                  |
|        |         |                                 | instead of 8, which keeps the   |                                  |
|        |         |                                 | intake wait at 42 (4.9, 7.2,    |                                  |
|        |         |                                 | 9.1, 9.2). T6 becomes 11, the   |                                  |
|        |         |                                 | bound 194 (224 with both        |                                  |
|        |         |                                 | victims unprepared) and a pair  |                                  |
|        |         |                                 | ahead 67 cycles (12.1, 12.2),   |                                  |
|        |         |                                 | so the 486 of rows R2-1 and V-2 |                                  |
|        |         |                                 | becomes 487 and the 223 of row  |                                  |
|        |         |                                 | V-6 becomes 224.                |                                  |
+--------+---------+---------------------------------+---------------------------------+----------------------------------+

-----------------------------------
3 Protocol model counterexamples
-----------------------------------

The table below lists the counterexamples of the protocol models, the rule of
the specification that removed each, and its test. The numbers follow the
cases and decisions of the protocol models document. ``make model`` also
replays each case with the old rule, except case 2 and case 7.

+-------+------------------------------------+-----------------------------+-------------------------------------+
| ID    | Failing case                       | Rule                        | Covered by                          |
+=======+====================================+=============================+=====================================+
| M-1   | A read finds an unlisted two-fault | A migration never copies an | ``repair_read_found_pair``, replay  |
|       | word uncorrectable, the host       | uncorrectable word          | ``own_raw``.                        |
|       | writes data opposing both cells,   | (decision 1).               |                                     |
|       | and the migration copies the raw   |                             |                                     |
|       | word, so the write is lost.        |                             |                                     |
+-------+------------------------------------+-----------------------------+-------------------------------------+
| M-2   | A single-fault repair is queued, a | Decision 1.                 | ``model_single_meets_second``.      |
|       | second cell sticks, the host       |                             |                                     |
|       | writes data opposing both, and the |                             |                                     |
|       | migration copies the word raw.     |                             |                                     |
+-------+------------------------------------+-----------------------------+-------------------------------------+
| M-3   | A soft flip makes a single-fault   | Decision 1.                 | ``model_spare_failed_after_test``,  |
|       | word uncorrectable before its      |                             | replay ``own_element``. The test    |
|       | migration, and the raw copy lands  |                             | fails on the design and is a known  |
|       | in a spare that failed after its   |                             | issue.                              |
|       | test.                              |                             |                                     |
+-------+------------------------------------+-----------------------------+-------------------------------------+
| M-4   | A cancellation copies an           | The copy-back writes        | ``cancel_spare_uncorrectable`` and  |
|       | uncorrectable spare word home onto | nothing and the entry joins | ``cancel_races_burst``, replay      |
|       | a row with one stuck cell.         | the multi region (decisions | ``own_cancel``.                     |
|       |                                    | 2 and 6).                   |                                     |
+-------+------------------------------------+-----------------------------+-------------------------------------+
| M-5   | A soft flip between a scrub        | Re-home only for cells an   | ``soft_ue_no_rehome``, replay       |
|       | write-back and its verify read     | element proved in the spare | ``own_rehome``.                     |
|       | counts as a hard fault in a spare, | (decision 3).               |                                     |
|       | and a spare with no faulty cell is |                             |                                     |
|       | retired.                           |                             |                                     |
+-------+------------------------------------+-----------------------------+-------------------------------------+
| M-6   | An element restores a base holding | Restore the corrected       | ``march_correctable_restore``,      |
|       | a soft flip next to a no-rise      | codeword when R1 was        | replay ``own_restore``.             |
|       | cell, and the word becomes         | correctable (decision 4).   |                                     |
|       | uncorrectable.                     |                             |                                     |
+-------+------------------------------------+-----------------------------+-------------------------------------+
| M-7   | After an element releases its      | Held host beats rank right  | ``lock_hold_back_to_back`` and      |
|       | lock, an aged scrub read and a     | below the sequence step     | ``march_host_write_locked``, hold   |
|       | remap start pass ahead of the held | (decision 7).               | measured.                           |
|       | host read, which waits 14 cycles.  |                             |                                     |
+-------+------------------------------------+-----------------------------+-------------------------------------+
| M-8   | A held partial write passes first  | Decision 7, with the read   | ``lock_hold_back_to_back``, replay  |
|       | and its in-flight entry keeps a    | before the write.           | ``pipe_held``.                      |
|       | held read of the same word         |                             |                                     |
|       | waiting, while another element     |                             |                                     |
|       | keeps the write-back out.          |                             |                                     |
+-------+------------------------------------+-----------------------------+-------------------------------------+
| M-9   | A single-fault entry turns         | A repair is not dispatched  | replay                              |
|       | multi-fault with its age kept      | while any pair of its bank  | ``pipe_pair_chain_late_order``,     |
|       | after a younger pair of its bank   | runs (architecture 9.3).    | ``RepairNotBesidePair_A``. No       |
|       | was picked, is dispatched at once, |                             | top-level test builds the case.     |
|       | and its chain waits 23 cycles      |                             |                                     |
|       | behind both elements of the pair   |                             |                                     |
|       | (case 15).                         |                             |                                     |
+-------+------------------------------------+-----------------------------+-------------------------------------+
