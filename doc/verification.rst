..
   ----------------------------------------------------------------------------
   verification.rst : verification plan of the reliability controller
   ----------------------------------------------------------------------------

==============================
Heathfield-BISR verification
==============================

----------------
1 Approach
----------------

The block is verified against the interface specification by one C++
testbench around the whole top level, ``hf_bisr``, and by unit testbenches
for the hardest units. Expected values come from a transaction-level
reference model and from an independent Hsiao implementation built from the
construction rule of the interface specification, section 6.2, never from the
design. The model and the tests are written from the specification alone,
and the tests observe the block only at its ports, its registers and the
cell arrays of the SRAM model. Where the model and the RTL disagree, the
specification decides which one is fixed.

The same testbench builds with the simulator and with Verilator. The
simulator runs the tests with assertions on, and Verilator measures line and
branch coverage. Every test starts from a random initial state, runs on a
fixed seed and ends with one line, ``PASS <name> seed=<n>`` or
``FAIL <name> seed=<n>: <reason>``. A cycle watchdog fails a test that
exceeds its budget, and measured figures are printed as
``METRIC <name> <value>``.

-------------------
2 Reference model
-------------------

The model holds the logical contents of all 32,768 words, the fault map of
the cell arrays and the repair state. It decodes each word as the array
holds it with its own Hsiao decoder, so the expected response of a read
follows from the faults in the cells and not from the RTL. The row that
serves a word comes from the remap read-out (``REMAP_ENTRY``) and from the
spare writes seen in the cell arrays.

A write takes effect in the model at one instant between its handshakes and
its response, and a read is accepted when its data matches the word at some
instant in its own window (interface specification, section 7). For a word
with faulty cells the model accepts the last written value with OKAY, or
SLVERR where two or more faulty cells of a row that may serve the word, or a
soft error, allow it. A silently wrong value always fails. A partial write
whose outcome depends on a repair is resolved by its B response, and the
error counters are checked as ranges where a repair may change the class of
a read. The model also checks the AR and AW order of responses, the
outstanding limits, the B response of every burst and the read latency of
uncontended reads.

The model also predicts what the repair path shows for findings, at
transaction level and without timing. An uncorrectable host read event of a
row already waiting in its bank's 2-entry queue merges into it. An event of
a new row that finds two rows waiting is handed to the scrub's demand queue
as an uncorrectable demand, and it is lost only when the demand queue holds
four uncorrectable words. Each diagnostic pair gives one merged report. A
word whose pair proved no bit is flagged with the syndrome of the read that
asked for the pair, and a later uncorrectable read asks for a new pair at
once when its syndrome differs or its event absorbed a readable read of the
word, and after 65,536 cycles when it is the same.

While either scrub source is on, a word that reads correctable at one bit
may be written back corrected at any instant. The model therefore keeps, for
each word, every cell state that a write-back may have left since the word
was last written, and a read or a partial write is accepted when its
response matches one of them. A soft flip is applied to each of these
states, so a word with two flips may read uncorrectable or, when the scrub
cleaned the first flip in between, corrected. The data returned with OKAY is
always the last written value.

Tests that need a quiet bank or exact error counts clear
``MARCH_CTRL.ENABLE`` first, because the transparent March is on after
reset. Tests of the scrub also set ``SCRUB_CTRL`` before the sweep ends, so
that no slot runs that the test did not ask for.

-----------
3 Testbench
-----------

The testbench drives the AXI and APB ports from C++ and owns the cell arrays
of the SRAM. The table below lists its parts.

+--------------------+--------------------------------------------------------------+
| Part               | Function                                                     |
+====================+==============================================================+
| AXI master         | Random bursts of every supported and unsupported kind, 16    |
|                    | IDs, W beats before or after their AW, random valid delays,  |
|                    | random ``axi_rready_i`` and ``axi_bready_i`` backpressure.   |
+--------------------+--------------------------------------------------------------+
| APB master         | Register reads and writes with random ``apb_pstrb_i``, back  |
|                    | to back or idle between transfers, with the PSLVERR of every |
|                    | transfer.                                                    |
+--------------------+--------------------------------------------------------------+
| Reset driver       | Asserts ``rst_ni`` at a random cycle under traffic, checks   |
|                    | every ready and valid output low during reset, and starts an |
|                    | access in the first cycle after release on both ports.       |
+--------------------+--------------------------------------------------------------+
| SRAM cell model    | One 4,160 x 72 array per bank behind the DPI-C calls of the  |
|                    | behavioural ``hf_sram_wrap``, with the fault effects of      |
|                    | section 4 and a log of every row access, so that a test can  |
|                    | find the reads of an element and the spare write of a        |
|                    | migration.                                                   |
+--------------------+--------------------------------------------------------------+
| Scoreboard         | Compares every R beat, B response and register read with the |
|                    | reference model.                                             |
+--------------------+--------------------------------------------------------------+
| Cover              | Counts the cover points of section 9 and prints them with    |
|                    | ``+cover``.                                                  |
+--------------------+--------------------------------------------------------------+
| Watchdog           | Fails the test when its cycle budget runs out.               |
+--------------------+--------------------------------------------------------------+

-------------------------------------
4 SRAM cell model and fault injection
-------------------------------------

The behavioural wrapper calls the testbench for every read and write of a
row, and the testbench applies the faults of that row. The table below lists
the fault kinds and how each acts.

+------------------------+----------------------------------------------------------+
| Fault                  | Effect                                                   |
+========================+==========================================================+
| Stuck-at 0 or 1        | The cell always reads the stuck value.                   |
+------------------------+----------------------------------------------------------+
| Transition             | The cell fails to rise, or fails to fall, and keeps its  |
|                        | old value on that write.                                 |
+------------------------+----------------------------------------------------------+
| Inversion coupling     | A transition of the aggressor bit inverts the victim     |
|                        | bit, after the word write completes.                     |
+------------------------+----------------------------------------------------------+
| Idempotent coupling    | A given transition of the aggressor forces the victim to |
|                        | a given value, after the word write completes.           |
+------------------------+----------------------------------------------------------+
| State coupling         | The victim reads a given value while the aggressor holds |
|                        | a given state.                                           |
+------------------------+----------------------------------------------------------+
| Soft flip              | A cell is inverted between two accesses, once.           |
+------------------------+----------------------------------------------------------+

Coupling faults are placed between neighbouring bits of one word. The model
knows every fault, so a test can place exactly the errors it needs (for
example two stuck bits opposing the data of the next write).

----------------------
5 Unit testbenches
----------------------

The table below gives the units with testbenches of their own and what each
checks. hf_remap, hf_march_elem, hf_tmarch and hf_diag are verified at the
top level only.

+----------------+------------------------------------------------------------------+
| Unit           | Checks                                                           |
+================+==================================================================+
| hf_ecc         | The column table against the construction rule, the reference    |
|                | encodings, every single-bit error at all 72 positions, every one |
|                | of the 2,556 double-bit errors detected, known-pair correction   |
|                | for random pairs, a pair with p equal to q, and random words     |
|                | against the independent implementation.                          |
+----------------+------------------------------------------------------------------+
| hf_bank_pipe   | The grant of every cycle against the priority table and the      |
|                | claim rule, one sequence per bank and its 12-cycle limit, the    |
|                | close input, chain continuations in and after the close cycle    |
|                | with their 2-cycle gap and 6-cycle wait, the reservation by      |
|                | waiting chains and repair starts and the 16-cycle repair-start   |
|                | wait, lock taking with the 16-cycle lock count for pass elements |
|                | and at once on the repair path, held host beats against the      |
|                | 12-cycle hold under a stream of reads and partial writes to one  |
|                | word and in the pattern that once held a write 13 cycles, the    |
|                | in-flight write table and its hazards, the scrub watch and       |
|                | conditional writes, the fault table with known-pair correction,  |
|                | events, reset in mid-traffic, and the fixed latency of stage C.  |
+----------------+------------------------------------------------------------------+
| hf_axi_port    | Address generation for INCR and WRAP at every size, narrow-write |
|                | merging, unsupported bursts, the outstanding limits, AR and AW   |
|                | ordering, W beats ahead of AW, and backpressure, against bank    |
|                | models with fixed latency and random stalls.                     |
+----------------+------------------------------------------------------------------+
| hf_sram_wrap   | The synthesis wrapper on models of the ASAP7 macros: every row   |
|                | and bit, and read data held until the next read.                 |
+----------------+------------------------------------------------------------------+
| hf_skid        | Beat order against a queue, a ready that follows the beats held  |
|                | whatever the output side does in the same cycle, one beat a      |
|                | cycle under full flow, a stalled output held steady, and reset   |
|                | in mid-traffic with a beat in the first cycle after it.          |
+----------------+------------------------------------------------------------------+
| hf_regs        | Every APB response and ``irq_o`` against a cycle model of the    |
|                | register map: reset values and lanes of the new controls, the    |
|                | error log filled, overflowed and drained, two records with one   |
|                | place, a pop meeting a push on a full log, every interrupt       |
|                | source with its lane clear and an event meeting its clear, the   |
|                | counters with summed bank pulses, reset with a transfer in       |
|                | flight, an allocation request held by diagnosis with a second    |
|                | write refused and the request kept, and a random mix of these.   |
+----------------+------------------------------------------------------------------+
| hf_scrub       | Every slot outcome against behavioural banks with an array and   |
|                | fault model (clean, corrected, recurring, uncorrectable, known   |
|                | pair, write-back lost to a host write), request fields and       |
|                | holds, steps to the physical row of the read, the interval one   |
|                | cycle late, the sequence closed within 2 cycles of the read's    |
|                | answer, demand merge and                                         |
|                | drops with two pulses a cycle, uncorrectable demand words with   |
|                | ``DEMAND_EN`` clear, ahead of corrected ones, displacing or      |
|                | replacing a corrected word and lost to four uncorrectable ones,  |
|                | handed-over words reported with their host read's row and        |
|                | syndrome whatever the slot read finds, refreshed when handed     |
|                | over again, demand ahead of the patrol and after every patrol    |
|                | slot,                                                            |
|                | patrol order, pacing and wrap, report hold, enable changes,      |
|                | reset in every phase of a slot, and nothing before               |
|                | ``INIT_DONE``.                                                   |
+----------------+------------------------------------------------------------------+

hf_diag has no testbench of its own. Its concurrent assertions run in every
top-level test, and the table below lists those that check the intake, the
rules of the interface specification, section 8.2, and the error-log rules
of section 9.5.

+--------------------------+------------------------------------------------------------+
| Assertion                | Rule                                                       |
+==========================+============================================================+
| ``WaitBounded_A``        | every intake source is granted after at most 41 cycles of  |
|                          | a wait in which it is never held back for room, counted    |
|                          | apart from the design's counters, and taken in the cycle   |
|                          | after                                                      |
+--------------------------+------------------------------------------------------------+
| ``UeIntakeBound_A``      | an uncorrectable event is taken at most 42 cycles after    |
|                          | the first cycle in which it is at the head of its bank     |
|                          | queue                                                      |
+--------------------------+------------------------------------------------------------+
| ``PairFirst_A``,         | an announced pair report is granted ahead of every other   |
| ``PairAsAnnounced_A``,   | source and offered exactly in the cycle of its take, and   |
| ``PairFromElement_A``    | it comes from an element                                   |
+--------------------------+------------------------------------------------------------+
| ``OverdueFirst_A``,      | after pair reports, overdue sources go first, and then     |
| ``UncorrFirst_A``        | uncorrectable events                                       |
+--------------------------+------------------------------------------------------------+
| ``MarchHeld_A``,         | every source but the bank queues holds its offer until it  |
| ``ScrubHeld_A``,         | is taken, and a bank queue keeps a head until it is taken  |
| ``DoneHeld_A``,          |                                                            |
| ``AllocHeld_A``,         |                                                            |
| ``HeadHeld_A``           |                                                            |
+--------------------------+------------------------------------------------------------+
| ``TakeOffered_A``,       | a source granted in one cycle still offers when it is      |
| ``TakeKnown_A``          | taken in the next, and the take register is never unknown  |
+--------------------------+------------------------------------------------------------+
| ``FindingKept_A``        | a finding merges, takes an entry or is deferred            |
+--------------------------+------------------------------------------------------------+
| ``UnrepairedOnlyDone_A`` | only a remap completion counts a word unrepaired           |
+--------------------------+------------------------------------------------------------+
| ``RecordReplacedMany_A`` | an unrepaired entry is replaced only while 16 or more are  |
|                          | held                                                       |
+--------------------------+------------------------------------------------------------+
| ``SettleNotHeld_A``      | a held repair that is released is renewed in age, never    |
|                          | made pending with its old age                              |
+--------------------------+------------------------------------------------------------+
| ``PairWaitBounded_A``    | every word that wants a diagnostic pair gets it before 32  |
|                          | pairs of other words, not counting those chosen while an   |
|                          | event of the word was being merged                         |
+--------------------------+------------------------------------------------------------+
| ``KeyOnce_A``,           | one entry a word, one repair a bank                        |
| ``OneRepairPerBank_A``   |                                                            |
+--------------------------+------------------------------------------------------------+
| ``OneOutcome_A``,        | one outcome record an event, in the cycle of the event's   |
| ``OutcomeOfEvent_A``,    | own record and for the same word                           |
| ``OutcomeWord_A``        |                                                            |
+--------------------------+------------------------------------------------------------+

The covers ``OverdueGrant_C``, ``Deferred_C`` and ``RecordReplaced_C`` mark
an overdue source granted during uncorrectable events, a deferred finding
and a replaced unrepaired entry.

hf_tmarch has no testbench of its own either. The table below lists the
assertions of its two report lanes to diagnosis (architecture
specification, section 7.2), which run in every top-level test.

+------------------------------+--------------------------------------------------------+
| Assertion                    | Rule                                                   |
+==============================+========================================================+
| ``RptGrantOneHot_A``,        | at most one engine's report is granted in a cycle on   |
| ``PairGrantOneHot_A``        | each lane                                              |
+------------------------------+--------------------------------------------------------+
| ``RptTakeOffered_A``,        | a granted report is still offered by its engine when   |
| ``PairTakeOffered_A``        | it is taken in the next cycle                          |
+------------------------------+--------------------------------------------------------+
| ``RptTakeRoom_A``            | a pass report is taken only when the count stage has   |
|                              | room for it                                            |
+------------------------------+--------------------------------------------------------+
| ``BootNoReport_A``           | a boot event and an element report are never offered   |
|                              | in the same cycle                                      |
+------------------------------+--------------------------------------------------------+
| ``PairReportBound_A``        | diagnosis takes a merged report within                 |
|                              | ``PairReportMax`` cycles of element 1's close (T6 of   |
|                              | the architecture specification, section 12.1)          |
+------------------------------+--------------------------------------------------------+

The cover ``RptWaitRoom_C`` marks an engine's report that is not granted
because the count stage may have no room in the next cycle.

Each bank event queue checks with ``NextHead_A`` that its head in every
cycle is the one it announced to diagnosis for the take outcome of the cycle
before, on which the intake's grants rely.

---------------------
6 Top-level tests
---------------------

6.1 Port, ECC and register tests
================================

The table below lists the tests of ``dv/tb/top.mk`` that check the ports,
the ECC and the registers. Each runs in ``make test`` on the seeds listed
there.

+------------------------+--------------------------------------------------+------------+
| Test                   | Checks                                           | Spec       |
+========================+==================================================+============+
| ``reset_init``         | reset, sweep, every word zero with OKAY, an      | 3          |
|                        | access in the first cycle                        |            |
+------------------------+--------------------------------------------------+------------+
| ``reset_mid_init``     | reset during the sweep, then a boot March with   | 3, 8.4     |
|                        | the strap high, ``MARCH_STATUS``                 |            |
+------------------------+--------------------------------------------------+------------+
| ``init_hold``          | no AXI handshake and no home-row write before    | 3.4        |
|                        | ``GO``, APB served while held, sweep after       |            |
|                        | ``GO``                                           |            |
+------------------------+--------------------------------------------------+------------+
| ``init_ctrl``          | ``GO`` as a read-write bit, without effect when  | 9.3        |
|                        | the strap is low                                 |            |
+------------------------+--------------------------------------------------+------------+
| ``reset_mid_traffic``  | reset at random points under traffic, outputs    | 3          |
|                        | during reset, memory zero afterwards             |            |
+------------------------+--------------------------------------------------+------------+
| ``random_traffic``     | long random traffic with backpressure            | all        |
+------------------------+--------------------------------------------------+------------+
| ``id_order``,          | AR and AW order over IDs, outstanding limits, 8  | 5.1, 5.2   |
| ``limits``,            | W beats ahead of AW, AxLOCK, early WLAST         |            |
| ``lock_early_last``    |                                                  |            |
+------------------------+--------------------------------------------------+------------+
| ``narrow``,            | narrow and unaligned bursts, merging, 4 KiB      | 5.1        |
| ``narrow_merge``,      | crossing, wrap at the top of memory              |            |
| ``address_edges``      |                                                  |            |
+------------------------+--------------------------------------------------+------------+
| ``unsupported``        | every unsupported burst on reads and writes,     | 5.5        |
|                        | beats consumed, order kept                       |            |
+------------------------+--------------------------------------------------+------------+
| ``partial_race``,      | strobe patterns, all-zero strobes, in-flight     | 5.1, 7     |
| ``zero_strobe``        | table full, reads racing partial writes          |            |
+------------------------+--------------------------------------------------+------------+
| ``latency``            | exactly 5 + k cycles for uncontended reads,      | 5.3        |
|                        | clean and corrected                              |            |
+------------------------+--------------------------------------------------+------------+
| ``throughput_read``,   | beats per cycle of section 10, and one bank      | 5.3        |
| ``throughput_write``,  | shared by reads and writes                       |            |
| ``throughput_mixed``,  |                                                  |            |
| ``bank_share``         |                                                  |            |
+------------------------+--------------------------------------------------+------------+
| ``corrected_reads``,   | single-bit faults in data and check bits,        | 6          |
| ``backdoor``           | codewords written behind the port,               |            |
|                        | ``HOST_CE_COUNT``                                |            |
+------------------------+--------------------------------------------------+------------+
| ``ue_read``,           | uncorrectable reads and partial writes answered  | 5.4, 6     |
| ``ue_partial_write``   | SLVERR, ``HOST_UE_COUNT``                        |            |
+------------------------+--------------------------------------------------+------------+
| ``detect_only``        | mode on and off, a change under traffic,         | 6.5, 7     |
|                        | counters in both modes                           |            |
+------------------------+--------------------------------------------------+------------+
| ``registers``,         | reset values, lanes, read-only writes, unmapped  | 9          |
| ``counter_clear``      | addresses, counter clears and a clear racing an  |            |
|                        | event, the remap read-out after reset,           |            |
|                        | ``REMAP_ALLOC`` with its BUSY rule               |            |
+------------------------+--------------------------------------------------+------------+
| ``fault_random``       | random traffic with random single and double     | all        |
|                        | faults                                           |            |
+------------------------+--------------------------------------------------+------------+

6.2 Repair-loop tests
=====================

The tests below check sections 7 and 8 of the interface specification and
are listed in ``dv/tb/top.mk``. The last column names the review finding or
protocol model case of the design review document.

+---------------------------------------+----------------------------------------+-------------+
| Test                                  | Case                                   | Finding     |
+=======================================+========================================+=============+
| ``repair_latency``                    | two stuck cells found by the March,    | DR-3        |
|                                       | time to the spare write                |             |
+---------------------------------------+----------------------------------------+-------------+
| ``repair_read_found_pair``            | uncorrectable read of an unlisted      | S-1, M-1    |
|                                       | two-fault word, full write before the  |             |
|                                       | migration                              |             |
+---------------------------------------+----------------------------------------+-------------+
| ``repair_latency_contention``         | saturating partial writes to the bank, | DR-4        |
|                                       | free CAM, full CAM and faulty next     |             |
|                                       | spare                                  |             |
+---------------------------------------+----------------------------------------+-------------+
| ``repair_write_during_window``        | opposing write in the repair window,   | DR-1        |
|                                       | free CAM and full CAM                  |             |
+---------------------------------------+----------------------------------------+-------------+
| ``march_host_write_locked``           | host reads and writes on the word      | 7           |
|                                       | under an element                       |             |
+---------------------------------------+----------------------------------------+-------------+
| ``lock_hold_back_to_back``            | element and migration back to back     | DR-9, M-7,  |
|                                       | with a read and a write waiting        | M-8         |
+---------------------------------------+----------------------------------------+-------------+
| ``cam_full_unrepaired``               | multi-fault word, CAM full, nothing to | 8.1         |
|                                       | cancel, ``UNREPAIRED_COUNT``           |             |
+---------------------------------------+----------------------------------------+-------------+
| ``cancel_home_row_faulty``            | victim home row with two stuck cells   | DR-5        |
+---------------------------------------+----------------------------------------+-------------+
| ``cancel_spare_uncorrectable``        | copy-back whose spare read is          | S-2, M-4    |
|                                       | uncorrectable                          |             |
+---------------------------------------+----------------------------------------+-------------+
| ``cancel_races_burst``                | cancellation under bursts to the       | M-4         |
|                                       | victim                                 |             |
+---------------------------------------+----------------------------------------+-------------+
| ``soft_ue_no_rehome``                 | soft double error in a spare           | S-3, M-5    |
+---------------------------------------+----------------------------------------+-------------+
| ``spare_turns_faulty``                | two stuck cells appear in a mapped     | 8.1         |
|                                       | spare, re-home                         |             |
+---------------------------------------+----------------------------------------+-------------+
| ``restore_before_init``               | table restored under ``init_hold_i``,  | S-5         |
|                                       | then ``GO``                            |             |
+---------------------------------------+----------------------------------------+-------------+
| ``sweep_with_allocations``            | 28 allocations placed under            | 3.4, 8.1,   |
|                                       | ``init_hold_i`` (20 in one bank) and   | 8.5, 9.2    |
|                                       | ``GO`` at once, then after a second    |             |
|                                       | reset 40 placed while the sweep runs.  |             |
|                                       | ``INIT_DONE`` within 4,200 cycles plus |             |
|                                       | 24 for each allocation, memory zero,   |             |
|                                       | each allocation in a valid entry of    |             |
|                                       | its class, pointers, ``REMAP_CHANGES`` |             |
|                                       | and ``REPAIR_COUNT``                   |             |
+---------------------------------------+----------------------------------------+-------------+
| ``restore_cancel_before_go``,         | 64 single-fault entries restored in    | 3.4, 8.1,   |
| ``restore_cancel_during_sweep``       | bank 1 under ``init_hold_i``, the      | 9.2, C-1    |
|                                       | victim's spare reading uncorrectable,  |             |
|                                       | then a multi-fault allocation just     |             |
|                                       | before ``GO`` or early in the sweep.   |             |
|                                       | Exactly entry 0 cancelled, 63 entries  |             |
|                                       | kept cancellable, the two counts,      |             |
|                                       | ``INIT_DONE`` within the bound of 3.4  |             |
|                                       | and memory zero                        |             |
+---------------------------------------+----------------------------------------+-------------+
| ``restore_cancel_unswept_spare_bad``, | the same in bank 6 with two stuck      | 3.4, 8.1,   |
| ``restore_cancel_swept_spare_bad``    | cells in the first victim's spare,     | C-2         |
|                                       | pinned before ``GO`` or after the      |             |
|                                       | sweep wrote the spare. The victim is   |             |
|                                       | cancelled with zeros written home, its |             |
|                                       | freed spare retired, the second victim |             |
|                                       | cancelled, memory zero with OKAY       |             |
+---------------------------------------+----------------------------------------+-------------+
| ``sweep_migration_swept_row_bad``,    | a multi-fault allocation during the    | 3.4, C-2    |
| ``sweep_migration_unswept_row_bad``   | sweep of a home row with two stuck     |             |
|                                       | cells, written after or before the     |             |
|                                       | sweep reached the row. The spare gets  |             |
|                                       | the zero codeword, one entry, one      |             |
|                                       | REPAIRED record, memory zero with OKAY |             |
+---------------------------------------+----------------------------------------+-------------+
| ``restore_cancel_skip_home_bad``      | a full restored bank, two stuck cells  | 3.4, 8.1,   |
|                                       | in the prepared first victim's home    | C-3         |
|                                       | row, a multi-fault allocation early in |             |
|                                       | the sweep. The first victim skipped    |             |
|                                       | with nothing written home, the second  |             |
|                                       | cancelled, the sweep within its bound, |             |
|                                       | memory zero with OKAY                  |             |
+---------------------------------------+----------------------------------------+-------------+
| ``restore_cancel_skip_unprepared``    | a full restored bank whose last        | 3.4, 8.1,   |
|                                       | restore is written just before ``GO``, | C-3         |
|                                       | and a multi-fault allocation once that |             |
|                                       | restore has read its word, so the new  |             |
|                                       | first victim is tested on the path.    |             |
|                                       | Two cells of its home row stick right  |             |
|                                       | after that test. The first victim      |             |
|                                       | skipped with nothing written home, the |             |
|                                       | second cancelled, the sweep within its |             |
|                                       | bound, memory zero with OKAY, and the  |             |
|                                       | cycles from the test to the            |             |
|                                       | copy-back's close within the 20 of the |             |
|                                       | skip term                              |             |
+---------------------------------------+----------------------------------------+-------------+
| ``ue_in_ce_flood``                    | uncorrectable read in a flood of       | DR-7        |
|                                       | corrected reads                        |             |
+---------------------------------------+----------------------------------------+-------------+
| ``boot_march_stuck_column``           | stuck column in one bank and a         | DR-6        |
|                                       | two-fault word in another at boot      |             |
+---------------------------------------+----------------------------------------+-------------+
| ``march_transition_restore``          | stuck cell and rise-transition cell in | DR-2        |
|                                       | one word                               |             |
+---------------------------------------+----------------------------------------+-------------+
| ``march_correctable_restore``         | soft flip in the base and a no-rise    | S-4, M-6    |
|                                       | cell                                   |             |
+---------------------------------------+----------------------------------------+-------------+
| ``model_single_meets_second``         | second cell sticks before a            | M-2         |
|                                       | single-fault migration                 |             |
+---------------------------------------+----------------------------------------+-------------+
| ``model_spare_failed_after_test``     | spare fails after its test, word turns | M-3         |
|                                       | uncorrectable, known to fail           |             |
+---------------------------------------+----------------------------------------+-------------+
| ``repair_random``                     | random traffic with random hard faults | all         |
|                                       | and the March at interval 16           |             |
+---------------------------------------+----------------------------------------+-------------+
| ``fault_set_collision``               | an element's fault-table write and a   | 6.4         |
|                                       | diagnosis set for one bank in one      |             |
|                                       | cycle, both words unrepaired, read     |             |
|                                       | through their pairs and rewritten      |             |
+---------------------------------------+----------------------------------------+-------------+

6.3 March tests
===============

The tests below are listed in ``dv/tb/march.mk``, which adds them and their
source to the top-level build.

+-------------------------------------------+----------------------------------------+-------------+
| Test                                      | Case                                   | Finding     |
+===========================================+========================================+=============+
| ``march_cov_stuck``,                      | the coverage window of section 7.1     | DR-8, DR-10 |
| ``march_cov_transition``,                 |                                        |             |
| ``march_cov_coupling``                    |                                        |             |
+-------------------------------------------+----------------------------------------+-------------+
| ``march_pass_stuck``,                     | one whole pass of section 7.2, in      | 8.3         |
| ``march_pass_transition``,                | ``make march-pass`` only               |             |
| ``march_pass_coupling``                   |                                        |             |
+-------------------------------------------+----------------------------------------+-------------+
| ``march_pass_wrap``                       | one whole fault-free pass at interval  | 8.3         |
|                                           | 16 with the host idle, in ``make       |             |
|                                           | march-pass`` only: ``PASS_COUNT``      |             |
|                                           | steps once, no faster than one element |             |
|                                           | per interval, after both elements of   |             |
|                                           | the last word, and the next pass       |             |
|                                           | starts at word 0                       |             |
+-------------------------------------------+----------------------------------------+-------------+
| ``march_coupling_idempotent``             | idempotent couplings that force the    | DR-8        |
|                                           | victim to its base as the aggressor    |             |
|                                           | returns to its base                    |             |
+-------------------------------------------+----------------------------------------+-------------+
| ``boot_march_repair_order``               | spare rows marched with both           | S-6         |
|                                           | backgrounds before any home row, no    |             |
|                                           | healthy spare retired                  |             |
+-------------------------------------------+----------------------------------------+-------------+
| ``boot_march_stuck_column``               | stuck column at boot with two-fault    | DR-6        |
|                                           | words in another bank                  |             |
+-------------------------------------------+----------------------------------------+-------------+
| ``boot_march_cam_overflow``               | more two-fault home rows at boot than  | 8.1         |
|                                           | spares, the rest counted unrepaired    |             |
|                                           | once each                              |             |
+-------------------------------------------+----------------------------------------+-------------+
| ``boot_march_cam_records``                | 104 two-fault home rows at boot, so    | 8.2         |
|                                           | that more unrepaired words arrive than |             |
|                                           | diagnosis has entries: 64 in spares,   |             |
|                                           | and every other word counted           |             |
|                                           | unrepaired at least once or deferred   |             |
+-------------------------------------------+----------------------------------------+-------------+
| ``restore_during_boot_march``             | a multi-fault entry of bank 3 restored | 3.4, 8.4,   |
|                                           | in cycle 20 with both straps high.     | 8.5         |
|                                           | ``BUSY`` clears within the intake      |             |
|                                           | wait, the entry takes RC2F once the    |             |
|                                           | spare rows are marched, no home row is |             |
|                                           | written from ``BOOT_DONE`` to ``GO``,  |             |
|                                           | and after the sweep the word reads     |             |
|                                           | zero and is written and read in its    |             |
|                                           | spare                                  |             |
+-------------------------------------------+----------------------------------------+-------------+
| ``restore_full_during_boot_march``        | 64 single-fault entries of one bank    | 3.4, 8.1,   |
|                                           | restored from cycle 20 with both       | 8.4, C-4    |
|                                           | straps high. No BOOT record, all 64    |             |
|                                           | entries cancellable after the boot     |             |
|                                           | March, no home-row write from          |             |
|                                           | ``BOOT_DONE`` to ``GO`` but the        |             |
|                                           | victims' tests, then a multi-fault     |             |
|                                           | allocation cancels entry 0, within the |             |
|                                           | sweep bound, memory zero               |             |
+-------------------------------------------+----------------------------------------+-------------+
| ``restore_full_cancel_during_boot_march`` | the same with the multi-fault          | 8.1, 8.4,   |
|                                           | allocation written during the boot     | 9.3, C-4    |
|                                           | March. ``BUSY`` clears within the      |             |
|                                           | intake wait, no remap home-row write   |             |
|                                           | before ``BOOT_DONE``, the cancellation |             |
|                                           | after it, entry 0 cancelled            |             |
+-------------------------------------------+----------------------------------------+-------------+
| ``march_transition_restore``,             | the restore cases of section 6.2 on    | DR-2, S-4   |
| ``march_correctable_restore``             | chosen words                           |             |
+-------------------------------------------+----------------------------------------+-------------+
| ``march_host_hold``                       | host beats at every offset around an   | DR-9        |
|                                           | element, hold measured                 |             |
+-------------------------------------------+----------------------------------------+-------------+
| ``march_throughput``                      | mixed random traffic with the March at | 5.3         |
|                                           | its reset interval and at 16           |             |
+-------------------------------------------+----------------------------------------+-------------+

6.4 Bound tests
===============

The tests below are listed in ``dv/tb/repair.mk``. They drive the host
traffic that the bounds of the interface specification are stated against
and check each bound at the ports. The last column gives the section of the
interface specification.

+------------------------------+---------------------------------------------+-------------+
| Test                         | Case                                        | Section     |
+==============================+=============================================+=============+
| ``repair_word_traffic``      | reads, partial writes and full writes to a  | 7, 8.1      |
|                              | two-fault word without gaps from its        |             |
|                              | finding to its migration, found by a read   |             |
|                              | and by the March, with the CAM full, with   |             |
|                              | the first spare faulty from reset, and with |             |
|                              | the CAM full and the freed spare failing    |             |
|                              | its test                                    |             |
+------------------------------+---------------------------------------------+-------------+
| ``march_word_traffic``       | the same traffic to a fault-free and to a   | 7, 8.1, 8.3 |
|                              | single-fault word under the March, with the |             |
|                              | CAM full (word left to ECC) and with the    |             |
|                              | last spare faulty from reset (word repaired |             |
|                              | into entry 62)                              |             |
+------------------------------+---------------------------------------------+-------------+
| ``intake_flood``             | uncorrectable reads and failing partial     | 8.1, 8.2    |
|                              | writes on banks 6 and 7, two repairs one    |             |
|                              | after the other in bank 2 and an element    |             |
|                              | report in bank 3                            |             |
+------------------------------+---------------------------------------------+-------------+
| ``pairs_eight_banks``        | one two-fault word in each bank, read back  | 8.1, 8.2    |
|                              | to back as one burst and as eight single    |             |
|                              | reads, so that eight diagnostic pairs run   |             |
|                              | together and their merged reports meet in   |             |
|                              | the pair register, each word within 256     |             |
|                              | cycles                                      |             |
+------------------------------+---------------------------------------------+-------------+
| ``pair_reports_crowded``     | eight two-fault words of one row index, one | 8.1, 8.2    |
|                              | a bank, read as one burst, with host beats  |             |
|                              | and a pass element holding the earlier      |             |
|                              | pairs back so that the element-1 closes     |             |
|                              | fall within one cycle and the last report   |             |
|                              | waits 7 cycles in the pair lane (T6 at its  |             |
|                              | worst on seed 1, six banks in step on seed  |             |
|                              | 2), each word within 256 cycles             |             |
+------------------------------+---------------------------------------------+-------------+
| ``march_reports_busy``       | 24 consecutive single-fault words under     | 8.2, 8.3    |
|                              | UE_ONLY with uncorrectable reads and        |             |
|                              | diagnostic pairs keeping diagnosis busy,    |             |
|                              | every element report counted                |             |
+------------------------------+---------------------------------------------+-------------+
| ``repair_untested_target``   | two multi-fault words of a bank with free   | 8.1         |
|                              | spares found back to back, then three       |             |
|                              | cancelling single-fault entries, each freed |             |
|                              | spare tested inside the repair and one of   |             |
|                              | them failing, all under saturating host     |             |
|                              | traffic to the bank                         |             |
+------------------------------+---------------------------------------------+-------------+
| ``repair_worst_case``        | the worst case of the repair budget in one  | 8.1         |
|                              | bank, section 8.1 of this plan              |             |
+------------------------------+---------------------------------------------+-------------+
| ``repair_queued_bank``       | four two-fault words of one bank read       | 8.1, 8.2    |
|                              | uncorrectable in consecutive beats with the |             |
|                              | CAM full, each within the queued bound and  |             |
|                              | in the order diagnosis took the findings,   |             |
|                              | no event lost, one merged report per pair   |             |
+------------------------------+---------------------------------------------+-------------+
| ``repair_queued_bank_target``| the same case with every word held to 256   | 8.1         |
|                              | cycles without queue terms, known to fail   |             |
|                              | on the fourth word                          |             |
+------------------------------+---------------------------------------------+-------------+
| ``repair_flagged_syndrome``  | a word flagged by a pair that proved no     | 8.1, 8.2    |
|                              | bit, rewritten, then read uncorrectable     |             |
|                              | with two stuck cells and a new syndrome,    |             |
|                              | served within 256 cycles, and a second      |             |
|                              | flagged word read again with its own        |             |
|                              | syndrome getting no pair                    |             |
+------------------------------+---------------------------------------------+-------------+
| ``chain_victims_home_faulty``| a CAM full of single-fault words whose      | 8.1, R2-3   |
|                              | first three victims' home rows gain two     |             |
|                              | stuck cells after they were prepared: the   |             |
|                              | retest of the pass moves them to the multi  |             |
|                              | region before the repair, and the repair    |             |
|                              | under traffic cancels the fourth entry      |             |
|                              | without a home-row test on its path         |             |
+------------------------------+---------------------------------------------+-------------+
| ``chain_freed_spare_faulty`` | the freed spare of the first victim fails   | 8.1         |
|                              | its test inside the chain, is retired, and  |             |
|                              | the second prepared victim is cancelled     |             |
+------------------------------+---------------------------------------------+-------------+
| ``chain_copy_uncorrectable`` | the copy-back read of the first victim is   | 8.1         |
|                              | uncorrectable inside the chain, nothing is  |             |
|                              | written home, and the second prepared       |             |
|                              | victim is cancelled                         |             |
+------------------------------+---------------------------------------------+-------------+
| ``chain_background_waiting`` | multi-fault allocations follow each other   | 8.1         |
|                              | with the CAM full and the bank saturated,   |             |
|                              | so each chain after the first meets the     |             |
|                              | next victim's home-row test waiting at the  |             |
|                              | lowest class, no access of that test comes  |             |
|                              | ahead of the chain, and the copy-back       |             |
|                              | starts within 31 cycles of the spare write  |             |
|                              | before                                      |             |
+------------------------------+---------------------------------------------+-------------+
| ``repair_behind_pass``       | a two-fault word read uncorrectable just    | 8.1, 8.2    |
|                              | before a pass element takes the lock of     |             |
|                              | another two-fault word of its bank, with    |             |
|                              | the CAM full. The pair waits behind the     |             |
|                              | element, whose report is taken between the  |             |
|                              | word's finding and its pair report. The     |             |
|                              | word is served within 256 cycles and ahead  |             |
|                              | of the element's word, which meets the      |             |
|                              | queued bound                                |             |
+------------------------------+---------------------------------------------+-------------+
| ``repair_behind_alloc``      | a multi-fault ``REMAP_ALLOC`` of another    | 8.1, 8.2    |
|                              | word of the bank written while the pair of  |             |
|                              | a two-fault word runs, with the CAM full.   |             |
|                              | The word is served within 256 cycles and    |             |
|                              | ahead of the allocation                     |             |
+------------------------------+---------------------------------------------+-------------+
| ``repair_behind_pass_idle``  | as ``repair_behind_pass``, with the         | 8.1, 8.2    |
|                              | element's word already held by diagnosis in |             |
|                              | an idle entry older than the word's, from   |             |
|                              | an earlier pair that proved nothing on two  |             |
|                              | soft flips. The element wakes that entry,   |             |
|                              | which must still be served after the word   |             |
+------------------------------+---------------------------------------------+-------------+
| ``pair_behind_repair``       | a two-fault word W read uncorrectable with  | 8.1, 8.2    |
|                              | the CAM full, and another two-fault word Y  |             |
|                              | of its bank read around the close of W's    |             |
|                              | pair, so that Y's finding is taken while    |             |
|                              | W's repair waits. W is served within 256    |             |
|                              | cycles, Y's pair starts after W's spare     |             |
|                              | write, and Y meets the queued bound         |             |
+------------------------------+---------------------------------------------+-------------+
| ``chain_victim_unprepared``  | two single-fault allocations fill the CAM   | 8.1         |
|                              | and a multi-fault allocation follows them   |             |
|                              | back to back with the bank saturated, so    |             |
|                              | neither victim is prepared. The freed spare |             |
|                              | of the first victim fails its test. Both    |             |
|                              | home rows get a full test on the path, and  |             |
|                              | the chain ends within 90 cycles of its      |             |
|                              | first access (T9 and T10 with both victims  |             |
|                              | unprepared)                                 |             |
+------------------------------+---------------------------------------------+-------------+
| ``lock_full_table``          | partial writes to four other rows of the    | 7, 8.1      |
|                              | bank keep the in-flight write table as full |             |
|                              | as the arbitration allows while a two-fault |             |
|                              | word W is read uncorrectable, with one read |             |
|                              | and partial writes to W always offered.     |             |
|                              | Element 1 of W's pair follows element 0's   |             |
|                              | close past a held read, a held partial      |             |
|                              | write and the write-backs within 6 cycles,  |             |
|                              | and the migration meets a full table and    |             |
|                              | starts within 38 cycles (T6 to T8) of       |             |
|                              | element 1's close                           |             |
+------------------------------+---------------------------------------------+-------------+
| ``repair_held_resumes``      | a two-fault word H whose repair comes back  | 8.1, 8.2    |
|                              | aborted on two soft flips, rewritten so     |             |
|                              | that it reads corrected, and read again     |             |
|                              | while a later two-fault word L of its bank  |             |
|                              | waits for or runs its pair, or right after  |             |
|                              | L's merged report, in 8 trials. L is served |             |
|                              | within 256 cycles and ahead of H, and H     |             |
|                              | within the queued bound of one pair and one |             |
|                              | repair from its corrected read              |             |
+------------------------------+---------------------------------------------+-------------+
| ``pair_behind_recur``        | a word X with an idle entry from a pair     | 8.1, 8.2    |
|                              | that proved nothing, rewritten over one     |             |
|                              | stuck cell and read corrected, and a        |             |
|                              | two-fault word W of its bank read           |             |
|                              | uncorrectable at a growing offset after it, |             |
|                              | in 8 trials. Where diagnosis takes X's      |             |
|                              | recurring error after W's finding, X's pair |             |
|                              | starts after W's spare write, and W is      |             |
|                              | served within 256 cycles                    |             |
+------------------------------+---------------------------------------------+-------------+
| ``repair_target_test_chain`` | a repair whose target spare is untested: a  | 8.1, 8.4,   |
|                              | single-fault allocation placed in cycle 1   | 8.5, 9.2    |
|                              | under ``init_hold_i``, the same with a      |             |
|                              | stuck cell in the spare of entry 63, a      |             |
|                              | multi-fault allocation placed during the    |             |
|                              | boot March, and two multi-fault allocations |             |
|                              | under host reads and full and partial       |             |
|                              | writes to other rows of the bank with a     |             |
|                              | stuck cell in the spare of entry 1. Each    |             |
|                              | target spare gets 11 accesses on the path   |             |
|                              | and no test before them since reset, the    |             |
|                              | migration's locked read comes in the cycle  |             |
|                              | after the last of them (within the link     |             |
|                              | wait of 6 cycles under traffic), its spare  |             |
|                              | write at slot 4, and the word reads back    |             |
|                              | from the spare and counts in                |             |
|                              | ``REPAIR_COUNT``. After the failing target  |             |
|                              | the next target's test starts 4 cycles      |             |
|                              | after the failing test's last access        |             |
+------------------------------+---------------------------------------------+-------------+
| ``repair_target_retest_link``| the failing target of                       | 8.1         |
|                              | ``repair_target_test_chain``, with the      |             |
|                              | further target test held to the close cycle |             |
|                              | of the failing one, known to fail           |             |
+------------------------------+---------------------------------------------+-------------+
| ``repair_pass_found_worst``  | a two-fault word W of bank 7, the last      | 8.1, 8.2,   |
|                              | word of its row, found by its first pass    | 8.3         |
|                              | element while the other banks' elements     |             |
|                              | on the three rows up to W's fail at one or  |             |
|                              | two cells, new uncorrectable words start    |             |
|                              | pairs in every other bank, corrected reads  |             |
|                              | keep every bank queue waiting, the patrol   |             |
|                              | writes back flipped words, allocations run  |             |
|                              | and host beats to W never stop. A second    |             |
|                              | round also keeps diagnosis without room     |             |
|                              | for the March, and is known to fail         |             |
+------------------------------+---------------------------------------------+-------------+
| ``repair_pass_found_crowd``  | the first round of                          | 8.1, 8.2,   |
|                              | ``repair_pass_found_worst`` alone, with all | 8.3         |
|                              | its checks and W served within 256 cycles   |             |
+------------------------------+---------------------------------------------+-------------+

``lock_full_table`` runs 4 rounds and fails unless some round shows each
ingredient: a held read and a held partial write passing between the
elements, a write-back between them, and a full table between element 1's
close and the migration. Element 0 is seen to meet a full table in no
round, because write-backs rank above host writes, so the filler writes
fill the table in only one cycle of every 8 and the pair arrives at a fixed
distance from the finding read. The test reports these rounds as a metric
and leaves the case of element 0 to the proofs. The exact waits are checked
by ``RepairStartBound_A`` and ``ChainWaitBound_A``, and the hold of each
beat by ``LockWaitRead_A`` and ``LockWaitWrite_A``, because the filler
writes ahead of a beat hide the cycle it reached its bank.

``repair_target_test_chain`` finds each target test in the array log as
the 11 accesses to the spare row that end right before the migration's
locked read: the four patterns written at slots 0, 2, 4 and 6, each read in
the next slot, and three more reads. An 8-access test of that row earlier
since reset fails the test, because the repair then found its target
tested. The single-fault allocation in cycle 1 finds entry 63 untested only
because the test of entry 0 runs first after reset, which the
specification leaves open, so a design that tests entry 63 first fails this
check rather than passing on a tested target. The boot March accesses the
spare rows before the target test, but never in the order of a spare test.
In the traffic case the patrol is off, so that the migration's read is the
only read of the word's home row, and the test of entry 1 may run in the
background or on the second word's path. The cycles between a failing test
on the path and the further target test must be 4 in the quiet bank, as
the architecture specification (section 6.2) now states: the decision is
taken again on the settled table. That section said before that the next
sequence follows any test on the repair path at once, and
``repair_target_retest_link``, written from that text, holds the gap to
one cycle. The design starts the further test 4 cycles after the failing
test's last access, and that test stays a known failure.

Every write to the word under test carries data that agrees with its stuck
cells, so that its host reads are clean and its bank's event queue stays
empty. The March-found words come earlier in the pass with each phase,
because cell faults outlive the reset between phases.

``intake_flood`` checks the intake bound through what it implies at the
ports. The second repair in bank 2 can only start once diagnosis has taken
the completion of the first, and both words must be served within 256
cycles of their finding reads. The element report in bank 3 must be counted
in ``MARCH_FAIL_COUNT``, and shown in ``DIAG_LAST``, within 52 cycles of the
element's fifth read: 2 cycles to its close, the intake bound of 42 cycles,
and 8 cycles for the report register, the counter and the APB read, which
the interface specification leaves open. Every flood word must get its
diagnostic pair during the flood, since its events merge in its bank's
queue or go to the demand scrub, and are lost only to four uncorrectable
demand words.

6.5 Scrub, error log, interrupt and mode tests
==============================================

The tests below are listed in ``dv/tb/scrub.mk``, which adds them and their
source to the top-level build. Each test finds the slots it checks in the
SRAM access log. With the March off and no host traffic every home-row read
is a patrol read, and a demand slot is the read, write-back and verify read
of its row that follow a corrected host read. Where the March runs too, an
element is told apart by its first write, which is the word it read with
the odd or the even bits inverted, two cycles after the read.

The order of a host write and a slot is taken at the bank, from the array
read of the partial write, and not from its AXI handshakes, because a beat
may wait in the port after its handshakes.

+-------------------------------+--------------------------------------------------+------------+
| Test                          | Checks                                           | Spec       |
+===============================+==================================================+============+
| ``scrub_flip_during_rmw``     | a second bit flips right after a demand slot's   | 7, 8.6     |
|                               | read while a partial write to the word is        |            |
|                               | offered at every offset around the slot. An OKAY |            |
|                               | write leaves the merged data, a failed one       |            |
|                               | leaves both flips in the cells, so the           |            |
|                               | write-back lost. No write-back follows the array |            |
|                               | read of the partial write, and at least two      |            |
|                               | rounds take that read between the slot read and  |            |
|                               | the write-back. ``HOST_UE_COUNT`` equals the     |            |
|                               | SLVERR responses.                                |            |
+-------------------------------+--------------------------------------------------+------------+
| ``scrub_rmw_race``            | random reads, full and partial writes on 12      | 7, 8.6     |
|                               | words next to the patrol at interval 16, soft    |            |
|                               | flips between accesses in the row that serves    |            |
|                               | each word, every read checked by the model, the  |            |
|                               | serving rows and the contents checked at the     |            |
|                               | end. Seeds 1, 28 and 33 move a word into a spare |            |
|                               | during the race.                                 |            |
+-------------------------------+--------------------------------------------------+------------+
| ``scrub_patrol_order``        | one whole pass at interval 16 in word order from | 8.6, 9.3   |
|                               | word 0, 16 cycles apart, ``PASS_COUNT`` at the   |            |
|                               | wrap, intervals 5 and 40, byte lanes of          |            |
|                               | ``SCRUB_CTRL``                                   |            |
+-------------------------------+--------------------------------------------------+------------+
| ``scrub_demand_queue``        | a duplicate not queued, a burst of eight         | 7, 8.6     |
|                               | corrected reads dropping into                    |            |
|                               | ``DEMAND_DROP_COUNT``, a demand slot ahead of    |            |
|                               | the patrol, which skips no word                  |            |
+-------------------------------+--------------------------------------------------+------------+
| ``scrub_writeback``           | a single flip written back by a demand slot and  | 8.6, 9.5   |
|                               | by the patrol, clean cells, ``SCRUB_CE_COUNT``,  |            |
|                               | ``HOST_CE`` and ``SCRUB_CE`` records             |            |
+-------------------------------+--------------------------------------------------+------------+
| ``scrub_recur``               | a stuck bit found again by the verify read,      | 8.2, 8.6   |
|                               | ``SCRUB_RECUR``, diagnostic pair and             |            |
|                               | single-fault repair, the word then read from its |            |
|                               | spare                                            |            |
+-------------------------------+--------------------------------------------------+------------+
| ``scrub_ue``                  | two flips found by the patrol,                   | 8.6, 9.6   |
|                               | ``SCRUB_UE_COUNT``, the record and the           |            |
|                               | interrupt, cells unchanged                       |            |
+-------------------------------+--------------------------------------------------+------------+
| ``scrub_known_pair``          | a listed pair read by the patrol is not written  | 8.6        |
|                               | back, a ``HOST_CE`` record with BIT zero         |            |
+-------------------------------+--------------------------------------------------+------------+
| ``scrub_mapped_word``         | a flip in the spare of a mapped word written     | 8.6        |
|                               | back there, the home row untouched, SPARE set in |            |
|                               | the records                                      |            |
+-------------------------------+--------------------------------------------------+------------+
| ``scrub_locked_word``         | flipped words read by the host as the March at   | 7, 8.6     |
|                               | interval 16 reaches them, no slot finds a test   |            |
|                               | pattern                                          |            |
+-------------------------------+--------------------------------------------------+------------+
| ``log_ue_in_ce_flood``        | an uncorrectable read in a flood of corrected    | DR-7       |
|                               | reads logged as ``HOST_UE`` and repaired, every  |            |
|                               | host event a record, a log drop or an event drop |            |
+-------------------------------+--------------------------------------------------+------------+
| ``log_boot_stuck_column``     | boot records of a stuck column fill the 28 plain | DR-6, 9.5  |
|                               | places of the log and count their drops, nothing |            |
|                               | is deferred, the two-fault word of another bank  |            |
|                               | is repaired and ``irq_o`` stays low. The scrub   |            |
|                               | is off, so no element is counted.                |            |
+-------------------------------+--------------------------------------------------+------------+
| ``log_cam_full_unrepaired``   | multi-fault words with the CAM full and no       | 8.1, 9.6   |
|                               | victim, one ``UNREPAIRED`` record and count      |            |
|                               | each, ``irq_o`` raised after reset, the fifth    |            |
|                               | word raising ``FAULT_FULL``                      |            |
+-------------------------------+--------------------------------------------------+------------+
| ``irq_sources``,              | every source of the interrupt set, seen on       | 9.6, 7     |
| ``irq_deferred``              | ``irq_o`` only when enabled, cleared by a write  |            |
|                               | on its byte lane, ``LOG_PENDING`` as a level, a  |            |
|                               | clear at every offset around an event            |            |
+-------------------------------+--------------------------------------------------+------------+
| ``errlog_overflow``           | 42 records of known order, the first 28 kept     | 9.5        |
|                               | with their fields, ``HOST_UE`` records filling   |            |
|                               | the last 4 places, a corrected read dropped and  |            |
|                               | an uncorrectable one taken with one place free,  |            |
|                               | DATA0 left in place, DATA1 popping, the empty    |            |
|                               | log reading zero                                 |            |
+-------------------------------+--------------------------------------------------+------------+
| ``save_restore``              | table saved between equal ``REMAP_CHANGES``,     | 8.5, 3.4   |
|                               | reset with the sweep held, restored through      |            |
|                               | ``REMAP_ALLOC``, the words read from their       |            |
|                               | spares while the home rows stay faulty           |            |
+-------------------------------+--------------------------------------------------+------------+
| ``reset_mid_scrub``           | reset under traffic with the patrol, the demand  | 3          |
|                               | queue and the March running, registers at reset  |            |
|                               | value in the first cycle                         |            |
+-------------------------------+--------------------------------------------------+------------+
| ``mode_policy_switch``        | UE_ONLY and SPARE_WHILE_LAST switched in         | 7, 8.2     |
|                               | mid-traffic with a finding under way, earlier    |            |
|                               | repairs kept                                     |            |
+-------------------------------+--------------------------------------------------+------------+
| ``mode_detect_only_switch``   | detect-only switched with corrected reads in     | 6.5, 7     |
|                               | flight and the scrub cleaning them               |            |
+-------------------------------+--------------------------------------------------+------------+
| ``mode_scrub_off``            | no patrol slot after ``PATROL_EN`` is cleared,   | 7          |
|                               | queued words served after ``DEMAND_EN`` is       |            |
|                               | cleared and no word queued afterwards            |            |
+-------------------------------+--------------------------------------------------+------------+
| ``mode_march_change``,        | element and patrol pace after an interval        | 7, 8.3     |
| ``mode_scrub_interval``       | change, no element after ``ENABLE`` is cleared   |            |
+-------------------------------+--------------------------------------------------+------------+
| ``scrub_throughput``          | beats per cycle with the patrol and the March at | 5.3        |
|                               | their reset settings                             |            |
+-------------------------------+--------------------------------------------------+------------+
| ``scrub_interval_change``     | a slot waiting at interval 1,024 due at once     | 8.6        |
|                               | when 16 is written, 1,024 then 64 written        |            |
|                               | between two slots giving 64 from the previous    |            |
|                               | start, ``PATROL_EN`` set again waiting a whole   |            |
|                               | interval and resuming at the next word           |            |
+-------------------------------+--------------------------------------------------+------------+
| ``scrub_demand_stuck_bit``    | a stuck word left to ECC (UE_ONLY on even seeds, | 8.2, 8.3,  |
|                               | a full CAM on odd seeds) read every 50 cycles    | 8.6        |
|                               | for 40,000 cycles, the patrol at interval 64 in  |            |
|                               | word order at its pace, every soft flip ahead of |            |
|                               | it written back by its slot, pass elements in    |            |
|                               | order at most two intervals apart, a new         |            |
|                               | diagnostic pair for recurring errors of a word   |            |
|                               | left to ECC                                      |            |
+-------------------------------+--------------------------------------------------+------------+

6.6 Event queue and flagged-word tests
======================================

The tests below are listed in ``dv/tb/events.mk``. The last column gives the
section of the interface specification.

+-----------------------------------+----------------------------------------------+---------+
| Test                              | Case                                         | Section |
+===================================+==============================================+=========+
| ``events_three_rows``             | three two-fault rows of bank 2 read in three | 8.2,    |
|                                   | consecutive cycles while a read and a        | 8.6     |
|                                   | partial write of a flagged word in every     |         |
|                                   | other bank keep the intake busy, the scrub   |         |
|                                   | off                                          |         |
+-----------------------------------+----------------------------------------------+---------+
| ``events_three_rows_demand_full`` | the same with partial writes to words with   | 8.2,    |
|                                   | one soft flip in bank 0 keeping the demand   | 8.6     |
|                                   | queue full of corrected words                |         |
+-----------------------------------+----------------------------------------------+---------+
| ``events_three_rows_rewrite``     | as ``events_three_rows``, with a full write  | 8.2,    |
|                                   | to the third row right after its read, whose | 8.6     |
|                                   | data matches both stuck cells, so its slot   |         |
|                                   | reads it clean                               |         |
+-----------------------------------+----------------------------------------------+---------+
| ``events_merge``                  | a corrected read and then two uncorrectable  | 8.2     |
|                                   | reads with different syndromes of one row,   |         |
|                                   | behind a corrected read of another row of    |         |
|                                   | the bank, with the intake kept busy as above |         |
+-----------------------------------+----------------------------------------------+---------+
| ``flag_new_syndrome``             | a flagged word rewritten by two full writes  | 8.1,    |
|                                   | gains two stuck cells, and its next read     | 8.2     |
|                                   | shows another syndrome                       |         |
+-----------------------------------+----------------------------------------------+---------+
| ``flag_same_syndrome``            | a flagged word whose two flipped cells are   | 8.2     |
|                                   | pinned, read uncorrectable 21 times with its |         |
|                                   | own syndrome up to 65,441 cycles after its   |         |
|                                   | pair's last access, then once 131,136 cycles |         |
|                                   | after it                                     |         |
+-----------------------------------+----------------------------------------------+---------+
| ``flag_merged_readable``          | a flagged word read uncorrectable, written   | 8.2     |
|                                   | with data that one pinned flipped cell       |         |
|                                   | opposes and read corrected, the two events   |         |
|                                   | merged, then the other flipped cell pinned   |         |
|                                   | and read again, under UE_ONLY                |         |
+-----------------------------------+----------------------------------------------+---------+

The ``events_three_rows`` tests check that the array reads of the three
rows fall in consecutive cycles, and that every row gets one ``HOST_UE``
record with the syndrome of the row's cells and no ``SCRUB_UE`` record, also
when it was handed to the scrub, a ``REPAIRED`` record, a multi-fault remap
entry and its data back. A try in which diagnosis took the first row's event
at once hands nothing over, and the next try starts its reads a little
later, up to 12 tries. The test passes only once a try hands the third row
over, and with the demand queue full only once the third row has passed at
least three corrected words that were queued before it and
``DEMAND_DROP_COUNT`` has grown. ``events_three_rows_rewrite`` passes only
once a try shows the first read of the third row after its write with no
element write two cycles later and a clean decode, which is the slot read of
a handed-over row made after the write. ``events_merge`` passes once a try leaves
the row a single ``HOST_UE`` record with the newest syndrome, the other row
its ``HOST_CE`` record and ``EVENT_DROP_COUNT`` at zero. ``flag_new_syndrome`` checks that the
``HOST_UE`` record carries the new syndrome and that the word is written to
a spare within 256 cycles of its array read. ``flag_same_syndrome`` checks
that no element touches the word within the hold-off, that every read's
record carries the flag's syndrome, and that the pair after the longest
hold-off proves both pinned cells, so that the word is written to a spare
within 256 cycles of that read. ``flag_merged_readable`` passes once a try
shows the read, the write and the second read in that order at the bank
with a single ``HOST_UE`` record of the word, which is the merge. It then
checks, as the model predicts, that the merged event asks for a pair that
proves one bit (``DIAG_LAST``), and that the read after the second pin gets
a pair and a spare within 256 cycles.

6.7 Cover-property tests
========================

The tests below are listed in ``dv/tb/cover.mk``. Each builds a case that a
cover property of the RTL marks and that no other test reached, and checks
its outcome at the ports. The last column gives the section of the
interface specification.

+-----------------------------------+----------------------------------------------+---------+
| Test                              | Case                                         | Section |
+===================================+==============================================+=========+
| ``cover_march_reports_held``      | 32 two-fault words of bank 0 read            | 8.1,    |
|                                   | uncorrectable take every diagnosis entry, so | 8.2,    |
|                                   | the March is held back at the intake while   | 8.3     |
|                                   | pass elements from word 7 on find one stuck  |         |
|                                   | cell in each word. Every element and pair    |         |
|                                   | report is counted, and every two-fault word  |         |
|                                   | is served within its queued bound            |         |
+-----------------------------------+----------------------------------------------+---------+
| ``cover_pair_passed_over``        | a word with one stuck cell and one soft flip | 8.2     |
|                                   | read uncorrectable behind two soft double    |         |
|                                   | errors of its bank, just before its pass     |         |
|                                   | element locks it, while soft double errors   |         |
|                                   | of the seven other banks are read around the |         |
|                                   | merge of the element's report. 24 trials     |         |
+-----------------------------------+----------------------------------------------+---------+
| ``cover_chain_cut_victim_test``   | multi-fault ``REMAP_ALLOC`` writes with the  | 8.1     |
|                                   | CAM of bank 3 full of single-fault entries   |         |
|                                   | and the bank saturated, each a growing delay |         |
|                                   | after the spare write of the one before, so  |         |
|                                   | that the chain lands before, during and      |         |
|                                   | after the home-row test of the new second    |         |
|                                   | victim                                       |         |
+-----------------------------------+----------------------------------------------+---------+
| ``cover_chain_waits``             | multi-fault ``REMAP_ALLOC`` writes in pairs  | 8.1     |
|                                   | with the CAM of bank 3 full of single-fault  |         |
|                                   | entries and the bank saturated by full-word  |         |
|                                   | beats. The second write of a pair follows    |         |
|                                   | the first one's spare write by 0 to 9        |         |
|                                   | cycles, so that its command is accepted      |         |
|                                   | before, in and after the cycle in which the  |         |
|                                   | aged home-row test of the new second victim  |         |
|                                   | is granted                                   |         |
+-----------------------------------+----------------------------------------------+---------+

``cover_march_reports_held`` passes only when a pass report is seen in
``DIAG_LAST`` more than 52 cycles after the fifth read of its element and at
least three pass elements closed before the first pass report was seen. The
two reports of word 7 then wait in hf_tmarch, and the report of word 8, in
bank 0, waits in its engine, so the test also requires a pair of bank 0 to
close between word 8's element and its report. The March stalls meanwhile,
because an engine whose report waits takes no new pass element.
``MARCH_FAIL_COUNT`` must rise by two for each stuck word and by one for
each pair, and no finding may be deferred or event dropped.

``cover_pair_passed_over`` moves the offset of the word's reads and of the
other banks' reads from trial to trial, because the cycle in which the
report merges is not seen at the ports. A trial counts as built when the
element closed more than 52 cycles before the word's own pair started, and
the test fails when no trial is built. Every trial checks that the pairs of
the word's bank run in the order of the reads, that every word gets its
pair and that the pairs of one bank never overlap. The word is rewritten
after each trial, and ``MARCH_FAIL_COUNT`` must rise by three for each trial
(two pass elements and the pair).

``cover_chain_cut_victim_test`` counts the accesses of the victim test
ahead of the copy-back that opens the chain. A test the chain lands in must
have made at least two accesses, since it ends at its next access, and at
least one test must end with fewer than eight. Every allocation must end in
the entry of the victim it cancelled, with its data.

``cover_chain_waits`` counts the cycles from each second ``REMAP_ALLOC``
write to the first access of its copy-back. A test that is granted in the
cycle after its command was accepted has started when the decision is made,
so it ends at its next access, and the chain waits for it and follows as its
continuation one cycle later than in the other trials (3 cycles from
acceptance against 2, architecture specification, section 6.5). The test
passes only when at least one trial shows that extra cycle behind a test of
exactly two accesses and no trial takes longer. In every trial the accesses
ahead of the chain must be the first steps of the spare test, one a cycle,
with the chain in the next cycle, the spare write must follow the copy-back
within 32 cycles (T9 of the architecture specification, section 12.1), and
the two repairs must leave two ``REPAIRED`` records. At the end each
allocation holds the entry of the victim it cancelled, every cancelled word
is back in its home row, the pointers stand at 20 and 19 and every word
reads back.

----------------------------------
7 Coverage and fault campaigns
----------------------------------

7.1 Coverage window
===================

The coverage window checks the coverage target of the interface
specification, section 8.3, inside ``make test``. It runs as three
top-level tests, ``march_cov_stuck``, ``march_cov_transition`` and
``march_cov_coupling``, one per fault family. Each test resets the block
with the March and both scrub sources off, sets the policy by the seed (odd
seeds SPARE_WHILE_LAST, even seeds UE_ONLY), maps 2 words per bank into
spares through ``REMAP_ALLOC`` and then places faults.

The scrub stays off because the target is what one transparent pass
detects. With the scrub at its reset setting, a demand slot on a faulty word
that the host reads finds a recurring error and starts a diagnostic pair,
whose reports count the fault before its pass element, and under
SPARE_WHILE_LAST the single-fault repair that follows moves the word out of
its faulty home row. The pairs also run ahead of the pass and hold its
elements back. The table below gives the placement.

+--------------------------------------+------------------------------------------+
| Item                                 | Value                                    |
+======================================+==========================================+
| words covered                        | the first 7,168 words of the pass        |
+--------------------------------------+------------------------------------------+
| faults                               | at most one per slot of 8 words, in 95%  |
|                                      | of the slots                             |
+--------------------------------------+------------------------------------------+
| rows                                 | home rows in service, the spares of      |
|                                      | mapped words, and 6 free spares per bank |
|                                      | other than the two pointer entries       |
+--------------------------------------+------------------------------------------+
| March interval                       | 16 cycles, the shortest                  |
+--------------------------------------+------------------------------------------+
| host traffic                         | random reads and writes during the pass, |
|                                      | a fifth of them just ahead of the March  |
+--------------------------------------+------------------------------------------+
| scrub                                | off (``SCRUB_CTRL`` written before the   |
|                                      | sweep ends)                              |
+--------------------------------------+------------------------------------------+

The pass then runs over the window, and the window stays open until every
faulty word has had an element, because scrub slots and held lock waits
let the elements fall behind one per interval. Each element report is read from
``MARCH_FAIL_COUNT`` and ``DIAG_LAST`` and matched to the fault of its word,
and a free spare counts as detected when its retest retires it. The test
prints a ``MISS`` line for every fault that was not detected, marked as
sensitized or not by the element patterns, and the coverage per family and
per region as metrics. It fails when a family is below its target (99% for
stuck-at and transition, 90% for the three coupling kinds together and for
each), when a fault-free word is reported, when a report has the wrong count
or class, or when a sensitized fault is missed. The contents of every word
are checked after the pass.

The window closes 200 cycles after the second element of its last word not
mapped to a spare is seen at the array, and at the latest after twice the
nominal 229,376 cycles (two elements of 16 cycles for each of 7,168 words),
because an element may start later than its interval (lock age, open
sequences of other sources). A fault on a word that saw no element then
fails the test. The window cycles and the mean element period are printed
as metrics.

A full pass at interval 16 takes about 1.05 million cycles, and the window
keeps each test inside its cycle budget of 700,000. The window holds every
fault kind at every bit position many times over, and the free spares are
covered through the per-pass retest, which is paced over the whole pass.

7.2 Whole pass
==============

``make -j4 march-pass`` runs the same test over one whole transparent pass,
once per family, as ``march_pass_stuck``, ``march_pass_transition`` and
``march_pass_coupling`` on seed 1 (SPARE_WHILE_LAST). It is not part of CI.
The scope differs from the window as the table below gives.

+--------------------------------------+------------------------------------------+
| Item                                 | Value                                    |
+======================================+==========================================+
| words covered                        | all 32,768 words, one fault at most per  |
|                                      | slot of 8 words as in the window         |
+--------------------------------------+------------------------------------------+
| rows                                 | home rows in service, the spares of      |
|                                      | mapped words, and every free spare of    |
|                                      | all eight banks                          |
+--------------------------------------+------------------------------------------+
| end of the pass                      | ``MARCH_STATUS.PASS_COUNT`` steps by one |
+--------------------------------------+------------------------------------------+

The two pointer entries of each bank are tested ahead of need before the
faults are placed, and the specification retests only the other free
spares in each pass. A fault placed in a pointer entry therefore counts in
the figures and is printed as a miss, but it is not expected to be found.

The target prints every ``MISS`` line, the coverage per family and region
as ``METRIC`` lines and one result line per test. A test fails only when a
family is below its target, when the pass does not complete, or when a
faulty word saw no element, so that its detection cannot be judged, or
when a read disagrees with the reference model. Reports
on fault-free words, wrong report classes and missed faults that the
patterns sensitize are printed as ``FINDING`` lines and counted in
``pass_<family>_findings``. Each test takes about 1.15 million cycles, and
the three ran side by side in 13 minutes of wall clock on a shared
machine. The results are given in section 10.

The same target runs ``march_pass_wrap``, the fault-free pass of section
6.3, which checks the end of the pass and the wrap to word 0 and so
reaches ``hf_tmarch.PassWrap_C``. It ran in ``make test`` and ``make
coverage`` until its run time came too close to their test time-out of
1,200 s. The table below gives its run on seed 1 in each build, taken on a
shared machine of 8 cores with the load average shown.

+----------------------------+------------+------------+----------+--------------+
| Build                      | Cycles     | Wall clock | CPU time | Load average |
+============================+============+============+==========+==============+
| simulator (``make test``)  | 1,053,027  | 1,599 s    | 631 s    | 12 to 39     |
+----------------------------+------------+------------+----------+--------------+
| Verilator with coverage    | 1,053,027  | 1,111 s    | 391 s    | 20 to 39     |
| (``make coverage``)        |            |            |          |              |
+----------------------------+------------+------------+----------+--------------+

Both runs passed, and the two ran at the same time. The load average is the
one-minute figure read during each run. The simulator run would have been
stopped by the time-out, and the coverage run ended 89 s short of it.

A profile of each build put less than 0.5% of the run in the testbench and
the rest in the evaluation of the design, so no cheaper check in the
testbench can shorten it. The pass already runs at the shortest interval,
and the specification starts every pass at word 0, so no shorter test
reaches the end of a pass.

7.3 Fault campaign
==================

``make -j3 campaign`` follows the reliability evaluation of "Reliability of
ECC-Based Memory Architectures with Online Self-Repair Capabilities",
section "Reliability Evaluation", at compressed time. Hard errors arrive at
λh of 10^-10 or 10^-11 and soft errors at λs of 10^-7, per cell and time
unit, as Poisson processes. The document names no time unit, and the
campaign takes one unit as 16 clock cycles, so a cell sees λ/16 arrivals
per cycle and the document's ratio of λh to λs is kept. The table below
gives the resulting arrivals over the 2,396,160 cells of the eight banks,
home and spare rows together.

==========================  ======================  =========================
Arrivals                    Mean interval (cycles)  Mean count per exposure
==========================  ======================  =========================
soft, λs = 10^-7            66.8                    15,703
hard, λh = 10^-10           66,774                  15.7
hard, λh = 10^-11           667,740                 1.57
==========================  ======================  =========================

Four tests run the two policies at the two hard rates, as
``campaign_ue_only_h10``, ``campaign_spare_while_last_h10``,
``campaign_ue_only_h11`` and ``campaign_spare_while_last_h11``. The table
below gives the conditions, which are the same in all four.

+--------------------------------------+------------------------------------------+
| Item                                 | Value                                    |
+======================================+==========================================+
| exposure                             | 1,048,576 cycles, one transparent pass   |
|                                      | at interval 16 (``CAMPAIGN_CYCLES``      |
|                                      | replaces it)                             |
+--------------------------------------+------------------------------------------+
| contents                             | every word written with random data      |
|                                      | before the exposure                      |
+--------------------------------------+------------------------------------------+
| hard arrival                         | a stuck-at cell of random value on a     |
|                                      | random cell                              |
+--------------------------------------+------------------------------------------+
| soft arrival                         | one random cell inverted                 |
+--------------------------------------+------------------------------------------+
| March and scrub                      | March at interval 16, patrol scrub at    |
|                                      | interval 16 and demand scrub on, where   |
|                                      | built                                    |
+--------------------------------------+------------------------------------------+
| host traffic                         | random INCR bursts of 1 to 8 beats, half |
|                                      | of them writes, 10% of the write beats   |
|                                      | with partial strobes, up to 8            |
|                                      | outstanding                              |
+--------------------------------------+------------------------------------------+
| end                                  | 20,000 quiet cycles, then every word is  |
|                                      | read through the reference model         |
+--------------------------------------+------------------------------------------+

The arrivals are drawn ahead of the run from generators of their own, so
the soft arrivals are the same in all four tests of one seed and the hard
arrivals the same under both policies. An arrival waits while the model
has a write pending on its word. An arrival that would give a row serving
a word a third bad cell is skipped and counted, because SEC-DED promises
nothing past two bad bits and a miscorrection there says nothing about the
repair policy. Faulty cells count whatever their value, together with the
cells that differ from the word's codeword. The mapping that decides which
row serves a word is read through ``REMAP_ENTRY`` whenever
``REMAP_CHANGES`` has moved.

The compressed time keeps the ratio of the rates, not the ratio of the
rates to the scrub and test periods. The document scrubs every 6 minutes
and tests every 10 days, while a patrol pass here takes 32,768 time units
and a March pass 65,536. Two soft errors in one word between two scrubs of
it are therefore common here and rare in the document, and the flagged
reads are split by whether the word's home row holds a hard cell.

The campaign prints its figures as ``METRIC campaign_<configuration>_<figure>``
lines and the target collects them into one table. A figure whose register
is not built is named on a line of its own. The test fails on any response
with silently wrong data, on a flagged response that the faulty and
flipped cells of the word do not explain, when ``UNREPAIRED_COUNT`` is not
zero but ``IRQ_STATUS.UNREPAIRED`` or ``irq_o`` is low (once the interrupt
is built), and when the run applies no soft arrival or checks fewer reads
than the memory holds. All other figures are printed, not gated. The table
below lists them.

+--------------------------------+----------------------------------------------------+
| Figure                         | Meaning                                            |
+================================+====================================================+
| ``hard_arrivals``,             | arrivals applied, of which in spare rows           |
| ``hard_arrivals_in_spares``    |                                                    |
+--------------------------------+----------------------------------------------------+
| ``soft_arrivals``,             | the same for soft arrivals                         |
| ``soft_arrivals_in_spares``    |                                                    |
+--------------------------------+----------------------------------------------------+
| ``*_skipped``                  | arrivals that would have made a third bad cell     |
+--------------------------------+----------------------------------------------------+
| ``arrivals_row_busy``          | arrivals dropped after 400 cycles of waiting       |
+--------------------------------+----------------------------------------------------+
| ``silent_wrong_data``          | responses OKAY with data the model does not allow  |
+--------------------------------+----------------------------------------------------+
| ``flags_beyond_model``         | SLVERR responses the cells do not explain          |
+--------------------------------+----------------------------------------------------+
| ``flagged_read_beats``,        | R beats answered SLVERR, those of words whose home |
| ``flagged_reads_hard_cell``,   | row holds a hard cell, and the distinct words      |
| ``flagged_words``              |                                                    |
+--------------------------------+----------------------------------------------------+
| ``refused_partial_writes``     | write bursts answered SLVERR                       |
+--------------------------------+----------------------------------------------------+
| ``repairs``, ``spares_valid``, | ``REPAIR_COUNT`` and the remap entries valid and   |
| ``spares_retired``             | retired at the end, over all banks                 |
+--------------------------------+----------------------------------------------------+
| ``unrepaired_count``,          | the counters of the same names, and the            |
| ``deferred_count``,            | ``UNREPAIRED``, ``DEFERRED`` and ``REPAIRED``      |
| ``log_*_records``              | records read from the error log                    |
+--------------------------------+----------------------------------------------------+
| ``host_ce_count``,             | the host, March and scrub counters                 |
| ``host_ue_count``,             |                                                    |
| ``march_fail_count``,          |                                                    |
| ``scrub_*_count``              |                                                    |
+--------------------------------+----------------------------------------------------+

-------------------------------
8 Repair latency measurement
-------------------------------

The repair bound of the interface specification, section 8.1, is measured
from the SRAM access log. The start is the array read that found the second
fault: the fifth read of the row by the failing element, or the array read
of the host beat. The end is the spare write of the migration, after which
the word is served from the spare. The table below lists the measuring tests
and their metrics. Each test fails above 256 cycles.

+--------------------------------+----------------------------------------------------+
| Test                           | Metric                                             |
+================================+====================================================+
| ``repair_latency``             | ``repair_latency_march_cycles``                    |
+--------------------------------+----------------------------------------------------+
| ``repair_read_found_pair``     | ``repair_latency_read_cycles``                     |
+--------------------------------+----------------------------------------------------+
| ``repair_latency_contention``  | ``repair_latency_contention_free_cycles``,         |
|                                | ``..._cam_full_cycles``,                           |
|                                | ``..._spare_faulty_cycles``                        |
+--------------------------------+----------------------------------------------------+
| ``cancel_home_row_faulty``     | ``repair_latency_cancel_skip_cycles``              |
+--------------------------------+----------------------------------------------------+
| ``cancel_spare_uncorrectable`` | ``repair_latency_cancel_spare_ue_cycles``          |
+--------------------------------+----------------------------------------------------+
| ``cancel_races_burst``         | ``repair_latency_cancel_burst_cycles``             |
+--------------------------------+----------------------------------------------------+
| ``ue_in_ce_flood``             | ``repair_latency_ce_flood_cycles``                 |
+--------------------------------+----------------------------------------------------+
| ``spare_turns_faulty``         | ``rehome_latency_cycles``                          |
+--------------------------------+----------------------------------------------------+

The host hold is measured the same way, from the first cycle a beat waits on
a locked word to its pass, as ``host_hold_march_cycles`` and
``host_hold_back_to_back_cycles``, and each test fails above 12 cycles.

The tests of section 6.4 measure the hold of every beat to the word under
test. A read beat passes its bank in the cycle of its array read, which is
the cycle of its first RVALID less 4 while ``axi_rready_i`` stays high. A
full write passes with its array write and a partial write with the last
array read of its row before its write-back. A beat is offered from the
later of its handshake, shifted by the offset measured on a quiet word, and
the cycle after the previous beat of its channel passed. The array accesses
of the word's rows that belong to no host beat are grouped into the
sequences that held the word. A sequence holds the lock until its last access when that is
a write, until two slots after its last read for an element, and until four
cycles after its last read otherwise. The hold of a beat offered while a
sequence held the word runs from the later of its offer and the sequence's
first access to its pass, so a wait on the in-flight write of a partial
write to the word, after a lock has ended, is not counted. Every other cycle
counts, whatever the bank's event queue holds. A held beat that waited while
the queue may have been full (two host reads of the bank that found an error
within the last 80 cycles, twice the intake bound) is reported with a
``NOTE`` line. The table below lists the metrics of these tests.

+------------------------------+----------------------------------------------------+
| Test                         | Metric                                             |
+==============================+====================================================+
| ``repair_word_traffic``      | ``repair_word_traffic_latency_cycles``,            |
|                              | ``..._hold_cycles``, ``..._held_beats``            |
+------------------------------+----------------------------------------------------+
| ``march_word_traffic``       | ``march_word_traffic_hold_cycles``,                |
|                              | ``..._element_gap_cycles``                         |
+------------------------------+----------------------------------------------------+
| ``intake_flood``             | ``intake_flood_first_repair_cycles``,              |
|                              | ``..._second_repair_cycles``,                      |
|                              | ``..._report_cycles``, ``..._event_drops``         |
+------------------------------+----------------------------------------------------+
| ``pairs_eight_banks``        | ``pairs_eight_banks_burst_cycles``,                |
|                              | ``pairs_eight_banks_scattered_cycles``, and one    |
|                              | figure for each bank of each round                 |
+------------------------------+----------------------------------------------------+
| ``pair_reports_crowded``     | ``pair_reports_crowded_cycles``,                   |
|                              | ``..._close_spread_cycles``,                       |
|                              | ``..._aligned_banks``,                             |
|                              | ``..._close_to_spare_spread_cycles``, and one      |
|                              | figure for each bank                               |
+------------------------------+----------------------------------------------------+
| ``repair_untested_target``   | ``repair_untested_target_cycles``,                 |
|                              | ``repair_back_to_back_cycles``                     |
+------------------------------+----------------------------------------------------+
| ``chain_victims_home_faulty``| ``chain_victims_home_faulty_cycles``               |
+------------------------------+----------------------------------------------------+
| ``chain_freed_spare_faulty`` | ``chain_freed_spare_faulty_cycles``                |
+------------------------------+----------------------------------------------------+
| ``chain_copy_uncorrectable`` | ``chain_copy_uncorrectable_cycles``                |
+------------------------------+----------------------------------------------------+
| ``chain_background_waiting`` | ``chain_background_waiting_cycles``                |
+------------------------------+----------------------------------------------------+
| ``repair_target_test_chain`` | ``repair_target_test_chain_<case>_gap_cycles``     |
|                              | for the cases ``before_go``, ``failed_target``,    |
|                              | ``boot_march`` and ``traffic``,                    |
|                              | ``..._failed_test_gap_cycles``,                    |
|                              | ``..._traffic_failed_test_gap_cycles``,            |
|                              | ``..._traffic_host_accesses``                      |
+------------------------------+----------------------------------------------------+
| ``repair_pass_found_worst``  | ``repair_pass_found_worst_<round>_cycles`` for     |
|                              | the rounds ``crowd`` and ``room``,                 |
|                              | ``..._lane_ahead``, ``..._report_wait_cycles``,    |
|                              | ``..._pair_banks``, ``..._row_spread_cycles``,     |
|                              | ``..._deferred``, ``..._log_drops``,               |
|                              | ``..._hold_estimate_cycles``                       |
+------------------------------+----------------------------------------------------+

``march_word_traffic`` also bounds the start of each element under
traffic. An element starts 16 cycles after the one before, and it may wait
for one open sequence of another source (12 cycles) and for the lock age
(16 cycles), so two element starts must lie at most 44 cycles apart.

8.1 Worst case
==============

``repair_worst_case`` builds in bank 2 the case that the repair budget of
the specification adds up, and checks that each part of it took place, so
that it cannot pass on a quieter case. The SRAM cell model logs every macro
access in the cycle its request is presented, which is stage L. The array
read of a host beat is therefore the cycle after its logged read, and the
latency runs from there to the logged spare write of the migration, at the
end of which the entry turns valid. The test prints the latency beside the
derived bound (``repair_bound::kDerived``, 224 cycles) and fails above 256.
The table below gives the parts of the case and how each is observed.

+--------------------------------------+----------------------------------------------------+
| Part                                 | Observed                                           |
+======================================+====================================================+
| CAM full of single-fault entries     | RC2F above RC1F before the read, and one victim's  |
| with their own data                  | data written back to its home row between the      |
|                                      | finding read and the spare write                   |
+--------------------------------------+----------------------------------------------------+
| pass element holding the lock        | the read of the word offered to the bank (its AR   |
|                                      | handshake plus the quiet offset) between the first |
|                                      | access and the close of the first element of a     |
|                                      | pass word of the bank, which waits for its lock    |
|                                      | count on host beats to its word                    |
+--------------------------------------+----------------------------------------------------+
| another pass element queued          | the second element of that word due (two intervals |
|                                      | after the element before the first) and not yet    |
|                                      | started at the finding read                        |
+--------------------------------------+----------------------------------------------------+
| aged scrub slot                      | the demand slot of a word read corrected at one    |
|                                      | bit reads its word 8 cycles or more later than in  |
|                                      | a quiet bank, after the finding read               |
+--------------------------------------+----------------------------------------------------+
| background spare test                | spare-test patterns written in the bank to a row   |
|                                      | other than the victim's home row and the target    |
|                                      | spare, up to 48 cycles after the spare write       |
+--------------------------------------+----------------------------------------------------+
| back-to-back beats to the word and   | reads and full and partial writes to the word, the |
| the bank                             | pass word and 48 other words of the bank, every    |
|                                      | one kept waiting at the port, and host beats to    |
|                                      | the word held by a lock                            |
+--------------------------------------+----------------------------------------------------+
| write-backs pending                  | 4 or more partial writes to the bank in flight     |
|                                      | between the finding read and the spare write       |
+--------------------------------------+----------------------------------------------------+
| floods and pairs on two other banks  | uncorrectable reads and failing partial writes on  |
|                                      | banks 6 and 7, and a diagnostic element on a flood |
|                                      | word of each bank overlapping the repair           |
+--------------------------------------+----------------------------------------------------+

A host read of another row cannot pass the bank while an element steps, so
the finding read passes once the element has closed. The read is placed a
little later in each round, for up to 8 rounds, until one round shows every
part. Every round is checked against 256 cycles, the words are read back
through the model, and ``REPAIR_COUNT``, ``UNREPAIRED_COUNT`` and the
cancelled entries are checked at the end. The metrics are
``repair_worst_case_cycles`` and ``repair_worst_case_derived_bound_cycles``.

8.2 Words queued in one bank
============================

``repair_queued_bank`` reads four two-fault words of bank 3 uncorrectable in
consecutive beats with the CAM full. A word with p pairs and r repairs of
its bank ahead of it must be served within 256 + 67 p + 164 r cycles
(``repair_bound`` in ``dv/tb/bench.h``). This is the design's derived worst
case, not the target, and it misses the 256 cycles of the interface
specification (section 8.1) whenever p + r is greater than zero. The order
in which diagnosis took the findings is read from the error log, whose
records leave in that order.
The words taken earlier and served after the finding read count as one pair
and one repair each, and the words must be served in the order taken. The
test also checks that ``EVENT_DROP_COUNT`` does not rise, that
``SCRUB_UE_COUNT`` is within the hand-off the model predicts, and that
``MARCH_FAIL_COUNT`` rises by one merged report per pair. The metrics are
``repair_queued_bank_word<k>_cycles`` and ``repair_queued_bank_cycles``.

``repair_queued_bank_target`` runs the same case with the same checks, but
holds every word to the target of 256 cycles (interface specification,
section 8.1). The words of one bank are served one
after another, so the fourth word, with three pairs and three repairs ahead
of it, misses that bound, and the test is listed as a known failure. Its
metrics are ``repair_queued_bank_target_word<k>_cycles`` and
``repair_queued_bank_target_cycles``.

8.3 Random seeds
================

``repair_random`` prints the longest repair and the longest host hold of
its run. A word with two or more faulty cells that ends in a multi-fault
entry is found at the array read after its first uncorrectable read of its
home row outside an element, or after the fifth read of its first element
with a failing bit. It is served at the first write to its spare that is
not part of a spare test, where a spare-test write is one of the four test
patterns written in their order. A migrated word can hold all zeros, which
is also the first pattern, so a lone zero write counts as the migration.
Every such word must meet the queued bound of the interface specification
(section 8.1), with each multi-fault word of its bank found before it and
served after its finding counted as one pair and one repair ahead. A word
past its bound is printed and fails the test. The hold of a first read beat
runs from the later of its offer and the start of an element on its row to
its array read, where the offer is the latest of its AR handshake, the pass
of the beat before it and the R handshake eight beats before it. The hold
is printed and not gated, because it is an upper estimate, while the
design's assertions check the exact hold. A random word with two bad cells
may be proven single-fault and is then left out. The metrics are
``random_repair_worst_latency_cycles``, ``random_repair_over_queued_bound``,
``random_host_hold_worst_cycles`` and ``random_host_held_beats``, and a line
names the longest repair.

``make -j4 repair-seeds`` runs ``repair_random`` on seeds 1 to 16
(``REPAIR_SEEDS``) and prints the worst repair latency and the longest host
hold over all of them. CI runs seeds 1 and 2 in ``make test``. The test
also prints ``DEFERRED_COUNT`` as ``random_deferred_findings``.

On this build all 16 seeds passed with no word past its bound. The longest
repair was 111 cycles (seed 4) and the longest host hold 11 cycles (seed 4),
with no finding deferred. Before the test told a migrated all-zeros word
from the spare test, seed 1 printed seven words above the queued bound, the
latest at 1,483 cycles. Each was traced through the events of diagnosis and
the array writes of its spare. Each had been migrated 27 to 37 cycles after
its finding read with all-zeros data, and the test had taken a later host
write of the spare for its migration.

8.4 Words found by a pass element
=================================

``repair_pass_found_worst`` measures the repair of a two-fault word W found
by a transparent pass element. The interface specification (section 8.1)
gives such a word no bound within 256 cycles, and the test holds it to the
256 cycles of the requirement all the same. W is the last word of its row
in bank 7, so the elements of the other seven banks on that row run in the
14 intervals before W's own, as close together as the pass scheduler places
them. No other word of bank 7 has a finding, so nothing of W's bank is ahead
of it in diagnosis. The latency runs from the fifth read of the element that
found W to the spare write of its migration.

Each of the two rounds starts from a reset, with ``MARCH_CTRL.INTERVAL`` at
16, the patrol at an interval of 16 and the demand scrub off. The table
below gives what the other banks do around W.

+---------------------+--------------------------------------+--------------------------------------+
| Source              | Round ``crowd`` (W on row 28)        | Round ``room`` (W on row 12)         |
+=====================+======================================+======================================+
| pass lane           | banks 0 to 6 on the three rows up to W's, one or two stuck cells a          |
|                     | word. On W's row the cells are placed after each word's first element,      |
|                     | so that only the second element reports                                     |
+---------------------+--------------------------------------+--------------------------------------+
| diagnostic pairs    | new words with two soft flips in     | the same, after 5 new words four     |
|                     | each other bank, one every 30 cycles | cycles apart and 2 more for each     |
|                     | from the start of the bank's second  | bank whose lane word comes later     |
|                     | element on W's row                   |                                      |
+---------------------+--------------------------------------+--------------------------------------+
| uncorrectable reads | flagged words of banks 5 and 6, read | the new words above, read and        |
|                     | and given failing partial writes     | written the same way                 |
+---------------------+--------------------------------------+--------------------------------------+
| corrected reads     | three flipped words in each of the eight banks, read in turn                |
+---------------------+--------------------------------------+--------------------------------------+
| scrub               | the patrol over flipped words of rows 0 to 9 of banks 0 to 6                |
+---------------------+--------------------------------------+--------------------------------------+
| allocations         | 21 single-fault allocations in banks 0 to 6, each written once              |
|                     | ``REMAP_ALLOC`` reads free                                                  |
+---------------------+--------------------------------------+--------------------------------------+
| host beats to W     | reads and full and partial writes from 100 cycles before W's element is     |
|                     | due to its spare write                                                      |
+---------------------+--------------------------------------+--------------------------------------+

A round fails unless every part was seen: a failing element of each other
bank on W's row started before W's, pair elements in four other banks or
more from the first element on W's row to W's spare write, an allocation
written from 200 cycles before the finding on, and a rise of
``SCRUB_CE_COUNT``, ``HOST_CE_COUNT`` and ``HOST_UE_COUNT``. The room round
also needs a report of another bank in the lane at W's close.
``MARCH_FAIL_COUNT`` must rise by the failing elements that the array log
shows, and ``REPAIR_COUNT`` by the words found in a spare. W, every
multi-fault lane word and every allocation must be in a spare,
``UNREPAIRED_COUNT`` must stay 0, and so must ``DEFERRED_COUNT`` in the
crowd round. A finding that meets diagnosis without room may replace the
entry of a single-fault lane word, so the room round counts those words and
does not require them. The error log is popped throughout, and each
``MARCH`` record of a lane word or of W that was not dropped must give its
count of stuck cells and its lowest one, and W's ``REPAIRED`` record its
entry. A host write to W must pass between the finding and the spare write,
and every word is read back through the model.

The reports ahead of W in the lane are the failing elements of other banks
closed by W's close less the reports counted in ``MARCH_FAIL_COUNT`` at the
last poll before it, an upper estimate by the reports taken in the few
cycles between. No element after W's fails before W's report has left the
lane, and the pairs of the flood words prove no bit, so W's report has been
taken once the counter passes all of them. The intake grants of other
sources are not seen at the ports. The hold of host beats to W is printed
and not gated, because a beat to W can wait at the port behind reads of
other banks and reach bank 7 later than its handshake shows.
``LockWaitRead_A`` and ``LockWaitWrite_A`` check the exact hold.

The table below gives the results on this build. Latencies are in cycles.

=====  ====  =======  =============  ====================  ========
Round  Seed  Latency  Lane reports   W's report taken      Findings
                      ahead at the   after its element's   deferred
                      close          close
=====  ====  =======  =============  ====================  ========
crowd  1     23       0              8                     0
crowd  2     24       1              16                    0
room   1     795      2              788                   109
room   2     1,361    3              1,347                 168
=====  ====  =======  =============  ====================  ========

In the crowd round the lane held at most one report at W's close, the
intake took W's report within 16 cycles of the close, and W was served
within 24 cycles. The crowd did not keep the
intake busy enough to slow the March's port below one report per interval.
With pairs in six banks and elements stepping, the floods reached about
330 corrected and 70 uncorrectable reads and 300 failing partial writes in
930 cycles, and events of one row merge in their bank queue. The lane
cannot be filled by failing both elements of the lane words either,
because an engine takes no new pass element while its report waits, so
such words stall the March ahead of W instead.

In the room round the March is held back while diagnosis lacks room
(interface specification, section 8.2), and the specification gives no
wait bound to a source held back for room, so nothing bounds the hold. New
words ahead of a bank's lane element would park that element, so each
bank's stream starts after its element on W's row, and the lane held 2 and
3 reports at W's close. Words of the stream whose idle entries were replaced
asked for pairs again when read (more pair elements ran than two per new
word), so the hold lasted as long as the floods, and W waited 788 and 1,347
cycles for its report. The round misses the 256 cycles of the requirement,
and the test is a known failure.

---------------------------------
9 Code coverage and cover points
---------------------------------

``make coverage`` builds every testbench under Verilator with line, branch
and user coverage, runs every test of ``make test`` on it with ``+cover``,
and checks three gates over all the runs together. The lines and branches of
``rtl/`` must each reach 90%, every cover property of the RTL must be hit,
and every cover point of the top-level testbench must be hit. All three are
checked and reported before the target fails. A run that leaves no coverage
data fails the target as well.

9.1 Lines and branches
======================

Verilator counts one point for each block of straight code and one for each
arm of a branch, in every instance. The lcov file of the merged runs gives a
line as hit when any point on it was hit, and lists every point of a line
that holds more than one point as a branch. A branch of a module with eight
instances therefore counts eight times, once for each instance, and a cover
property of such a module counts as one line and eight branches.

Exclusions are kept in ``dv/coverage/exclusions.txt``, one a line with its
reason, and ``dv/coverage/gate.py`` applies them. The kinds are given in the
table below.

+--------------+---------------------------+-----------------------------------------+
| Kind         | Target                    | Effect                                  |
+==============+===========================+=========================================+
| ``function`` | ``<file>:<function>``     | the lines and branches of the function  |
|              |                           | body leave the figures                  |
+--------------+---------------------------+-----------------------------------------+
| ``cover``    | ``<module>.<label>``      | the cover property leaves the cover     |
|              |                           | gate and its line leaves the figures,   |
|              |                           | and a hit on it fails the target        |
+--------------+---------------------------+-----------------------------------------+

An exclusion that matches nothing fails the target, so a renamed function or
cover property cannot leave a stale exclusion behind. A point is excluded
only when no input can reach it, or when only a whole transparent pass
reaches it. A whole pass takes about 1.05 million cycles, over 600 s of
processor time in the simulator, which is too long for one test of CI, so
such a point is left to a test of ``make march-pass``, outside CI, and its
exclusion names that test. Every other point that the tests miss gets a
test. The exclusions of this release are listed in the table below.

+-----------------------------------------+------------------------------------------+
| Exclusion                               | Reason                                   |
+=========================================+==========================================+
| ``hf_ecc_enc.sv:row_mask``,             | The functions compute the check-row and  |
| ``hf_ecc_syndrome.sv:row_mask``,        | index masks of the ``localparam``        |
| ``hf_ecc_correct.sv:index_mask``        | constants, so they run at elaboration    |
|                                         | only. Verilator still counts their loop  |
|                                         | bodies, and no input reaches them.       |
+-----------------------------------------+------------------------------------------+
| ``hf_bank_arb.StaleClaim_C``            | Each arm of the host grant grants a beat |
|                                         | that may go while ``host_go`` is set.    |
|                                         | The held-beat arm grants the held read   |
|                                         | or write, and the turn arm grants the    |
|                                         | read unless the write may go and has the |
|                                         | turn, and the write otherwise.           |
+-----------------------------------------+------------------------------------------+
| ``hf_tmarch.PassWrap_C``                | The last element of a pass is offered    |
|                                         | after 65,536 elements, about 1.05        |
|                                         | million cycles at interval 16. It is     |
|                                         | left to ``march_pass_wrap`` in ``make    |
|                                         | march-pass`` (section 7.2).              |
+-----------------------------------------+------------------------------------------+

Without these exclusions, hf_ecc_enc and hf_ecc_syndrome show no branch hit
and hf_ecc_correct shows 45 of 63. Every miss of the three files lies in the
bodies of these functions, and every other branch of the ECC is hit.

9.2 Cover properties of the RTL
===============================

Every ``HF_COVER`` of the RTL is a ``cover property`` that Verilator counts
as one user point in each instance, under the module's name and the cover
label. The gate takes the list of cover properties from the sources in
``rtl/``, so a new one joins the gate without any list to update, and one
that no coverage build contains fails. Each must be hit in at least one
instance in one run, or be excluded with its reason.

The table below lists the cover properties that the tests left unhit when
this gate was added, and what was done for each. Every other cover property
of the RTL is hit.

+----------------------------------+--------------------------------------------------+
| Cover property                   | Outcome                                          |
+==================================+==================================================+
| ``hf_tmarch.PassWrap_C``         | Hit by ``march_pass_wrap``, which runs a whole   |
|                                  | transparent pass. The test took most of its      |
|                                  | time-out in CI, so it moved to ``make            |
|                                  | march-pass`` and the property is excluded from   |
|                                  | the gate (sections 7.2 and 9.1).                 |
+----------------------------------+--------------------------------------------------+
| ``hf_bank_arb.StaleClaim_C``     | Excluded, as no input can reach it (section 9.1).|
+----------------------------------+--------------------------------------------------+
| ``hf_bank.SetCollision_C``       | Hit by ``fault_set_collision``. Diagnosis lists  |
|                                  | word A from the merged reports of its two        |
|                                  | elements, and the diagnostic pair of word B of   |
|                                  | the same bank follows A's element 1 and lists B  |
|                                  | at the close of its element 0. A burst of        |
|                                  | uncorrectable reads in the other banks holds A's |
|                                  | report at the intake and moves one cycle a       |
|                                  | trial until the two sets meet. The test sees the |
|                                  | meeting from B's element reads and the           |
|                                  | ``MARCH_FAIL`` interrupt of A's report, and      |
|                                  | fails when no trial meets. Both words stay       |
|                                  | unrepaired, because every spare fails its test,  |
|                                  | and must read back corrected at their pairs. In  |
|                                  | the coverage build the property is hit once, in  |
|                                  | the trial at which the test reports the meeting. |
+----------------------------------+--------------------------------------------------+
| ``hf_diag_cam.RecordReplaced_C`` | Hit by ``boot_march_cam_records``. A finding     |
|                                  | replaces an unrepaired record only when no entry |
|                                  | is free, idle or a waiting single-fault word and |
|                                  | 16 or more records are held.                     |
+----------------------------------+--------------------------------------------------+
| ``hf_march_elem.ReportStall_C``  | Hit by ``cover_march_reports_held`` (section     |
|                                  | 6.7). The March is held back at the intake while |
|                                  | diagnosis has no room, so pass reports queue     |
|                                  | behind each other and an engine's report is      |
|                                  | refused.                                         |
+----------------------------------+--------------------------------------------------+
| ``PairWithPassReport_C`` of      | Hit by ``cover_march_reports_held``. The report  |
| ``hf_march_elem``                | of word 8 waits in bank 0's engine while the     |
|                                  | engine runs the pair of a two-fault word.        |
+----------------------------------+--------------------------------------------------+
| ``PairPassedOver_C`` of          | Hit by ``cover_pair_passed_over`` (section 6.7), |
| ``hf_diag_dispatch``             | in the trials whose reads of the other banks     |
|                                  | make a pair choice in the cycle the word's       |
|                                  | element report merges.                           |
+----------------------------------+--------------------------------------------------+
| ``hf_remap_ctl.ChainWaits_C``    | Hit by ``cover_chain_waits`` (section 6.7). The  |
|                                  | first sequence of a chain waits when a           |
|                                  | background test is granted in the cycle after    |
|                                  | the command, which is the decision cycle. The    |
|                                  | test is then cut at its next access and the      |
|                                  | chain follows it. ``cover_chain_cut_victim_test``|
|                                  | moves its command one cycle a trial under        |
|                                  | partial writes, whose write-backs move the       |
|                                  | test's grant, and none of its trials met that    |
|                                  | cycle.                                           |
+----------------------------------+--------------------------------------------------+

9.3 Cover points of the testbench
=================================

The cover points below are collected by the top-level tests and printed
with ``+cover``. Each one must be hit at least once in ``make coverage``.

+--------------------------------+--------------------------------------------------+
| Cover point                    | Event                                            |
+================================+==================================================+
| ``burst_*``                    | each burst type, length class and size, on reads |
|                                | and writes                                       |
+--------------------------------+--------------------------------------------------+
| ``narrow_merge``               | two or more narrow beats merged into one word    |
|                                | access                                           |
+--------------------------------+--------------------------------------------------+
| ``strobe_zero``                | a write beat with all strobes low                |
+--------------------------------+--------------------------------------------------+
| ``ar_limit``, ``aw_limit``     | 8 reads or 8 writes outstanding with another     |
|                                | waiting                                          |
+--------------------------------+--------------------------------------------------+
| ``w_before_aw``                | 8 W beats held ahead of their AW                 |
+--------------------------------+--------------------------------------------------+
| ``unsupported_*``              | each unsupported case, on reads and writes       |
+--------------------------------+--------------------------------------------------+
| ``ecc_clean``,                 | each read class at the R channel                 |
| ``ecc_corrected``,             |                                                  |
| ``ecc_uncorrectable``          |                                                  |
+--------------------------------+--------------------------------------------------+
| ``rmw_error``                  | a partial write dropped on an uncorrectable read |
+--------------------------------+--------------------------------------------------+
| ``detect_only_switch``         | a mode change with beats in flight               |
+--------------------------------+--------------------------------------------------+
| ``reset_busy_*``               | reset with each AXI channel and the APB port     |
|                                | busy                                             |
+--------------------------------+--------------------------------------------------+
| ``first_cycle_access``         | an APB transfer and an AXI valid in the first    |
|                                | cycle after reset                                |
+--------------------------------+--------------------------------------------------+
| ``counter_clear_race``         | a counter clear in a cycle with an event         |
+--------------------------------+--------------------------------------------------+
| ``apb_error_read``,            | PSLVERR on a read and on a write                 |
| ``apb_error_write``            |                                                  |
+--------------------------------+--------------------------------------------------+
| ``remap_alloc_refused``        | a ``REMAP_ALLOC`` write refused while busy       |
+--------------------------------+--------------------------------------------------+
| ``scrub_writeback_dropped``    | a partial write read by the bank between a       |
|                                | slot's read and its write-back, the write-back   |
|                                | dropped                                          |
+--------------------------------+--------------------------------------------------+
| ``demand_duplicate``,          | a word already queued, a full demand queue and a |
| ``demand_drop``,               | demand slot ahead of the patrol                  |
| ``demand_ahead_of_patrol``     |                                                  |
+--------------------------------+--------------------------------------------------+
| ``irq_*``                      | each interrupt source raised and cleared         |
+--------------------------------+--------------------------------------------------+
| ``irq_clear_race``             | an ``IRQ_STATUS`` clear swept over the cycle of  |
|                                | its event                                        |
+--------------------------------+--------------------------------------------------+
| ``restore_alloc``              | a saved entry restored through ``REMAP_ALLOC``   |
+--------------------------------+--------------------------------------------------+
| ``policy_switch_repaired``     | a single-fault finding repaired across a switch  |
|                                | to SPARE_WHILE_LAST                              |
+--------------------------------+--------------------------------------------------+

The cover points below are hit by the tests of section 6.4.

+--------------------------------+--------------------------------------------------+
| Cover point                    | Event                                            |
+================================+==================================================+
| ``lock_over_offered_beat``     | a sequence took a word's lock while a host beat  |
|                                | to it was offered                                |
+--------------------------------+--------------------------------------------------+
| ``hold_event_queue_full``      | a held beat waited through cycles in which its   |
|                                | bank's event queue may have been full            |
+--------------------------------+--------------------------------------------------+
| ``freed_spare_retired``        | a spare freed by a cancellation failed its test  |
|                                | inside the repair                                |
+--------------------------------+--------------------------------------------------+
| ``report_under_flood``         | an element report counted during a flood of      |
|                                | uncorrectable reads                              |
+--------------------------------+--------------------------------------------------+

The other cases of the repair loop (victim skipped, re-home, unrepaired
word, copy not made) are each reached by a directed test of section 6.2.

-------------------------------
10 Targets and measurement
-------------------------------

The table below gives each measured target and the make target that
measures it.

+----------------------------------+----------------------------------+------------------------+
| Target                           | Measured by                      | State                  |
+==================================+==================================+========================+
| read latency exactly 5 cycles    | ``latency`` in ``make test``     | measured, March off    |
| without contention               |                                  |                        |
+----------------------------------+----------------------------------+------------------------+
| 0.9 beats per cycle or more      | ``throughput_*``,                | measured, March at its |
|                                  | ``march_throughput`` and         | reset setting, scrub   |
|                                  | ``scrub_throughput`` in ``make   | at its reset setting   |
|                                  | test``                           | in the last test       |
+----------------------------------+----------------------------------+------------------------+
| host held 12 cycles at most on a | ``march_host_write_locked``,     | measured               |
| locked word                      | ``lock_hold_back_to_back``,      |                        |
|                                  | ``march_host_hold``              |                        |
+----------------------------------+----------------------------------+------------------------+
| two-fault word served from a     | tests of section 8 in ``make     | measured, missed for a |
| spare within 256 cycles, no      | test``                           | word queued behind     |
| write lost                       |                                  | pairs or repairs of    |
|                                  |                                  | its bank (section 8.2) |
|                                  |                                  | and for a word found   |
|                                  |                                  | by a pass element      |
|                                  |                                  | while diagnosis lacks  |
|                                  |                                  | room (section 8.4)     |
+----------------------------------+----------------------------------+------------------------+
| March pass detects 99% of        | ``march_pass_*`` in ``make       | measured on one whole  |
| stuck-at and transition and 90%  | march-pass``, ``march_cov_*`` in | pass, no scrub         |
| of coupling faults               | ``make test`` on the window      |                        |
+----------------------------------+----------------------------------+------------------------+
| failures under both repair       | ``campaign_*`` in ``make         | measured, printed only |
| policies                         | campaign``                       |                        |
+----------------------------------+----------------------------------+------------------------+

The throughput tests run uniform random full-word traffic, single beats and
bursts of up to 16 beats, for 20,000 cycles after the first response: reads
only, writes only, and reads and writes together. ``axi_rready_i`` and
``axi_bready_i`` stay high. The figure is the number of R and W beat
handshakes divided by the cycles, and every mix must reach 0.9.

The table below gives the figures measured on seed 1 of each test, with the
simulator, in one run of every test of ``make test`` on this release, which
all passed.

+------------------------------------------------------+------------+
| Metric                                               | Value      |
+======================================================+============+
| ``read_latency_clean``, ``read_latency_corrected``   | 5          |
+------------------------------------------------------+------------+
| ``throughput_mixed_single_read_beats_per_cycle``     | 0.9133     |
+------------------------------------------------------+------------+
| ``throughput_mixed_single_write_beats_per_cycle``    | 0.9156     |
+------------------------------------------------------+------------+
| ``repair_latency_march_cycles``                      | 23         |
+------------------------------------------------------+------------+
| ``repair_latency_read_cycles``                       | 50         |
+------------------------------------------------------+------------+
| ``repair_latency_contention_free_cycles``            | 51         |
+------------------------------------------------------+------------+
| ``repair_latency_contention_cam_full_cycles``        | 96         |
+------------------------------------------------------+------------+
| ``repair_latency_contention_spare_faulty_cycles``    | 51         |
+------------------------------------------------------+------------+
| ``repair_latency_cancel_skip_cycles``                | 105        |
+------------------------------------------------------+------------+
| ``repair_latency_cancel_spare_ue_cycles``            | 110        |
+------------------------------------------------------+------------+
| ``repair_latency_cancel_burst_cycles``               | 89         |
+------------------------------------------------------+------------+
| ``repair_latency_ce_flood_cycles``                   | 212        |
+------------------------------------------------------+------------+
| ``rehome_latency_cycles``                            | 50         |
+------------------------------------------------------+------------+
| ``host_hold_march_cycles``                           | 9          |
+------------------------------------------------------+------------+
| ``host_hold_back_to_back_cycles``                    | 9          |
+------------------------------------------------------+------------+
| ``repair_untested_target_cycles``                    | 151        |
+------------------------------------------------------+------------+
| ``intake_flood_first_repair_cycles``                 | 61         |
+------------------------------------------------------+------------+
| ``intake_flood_second_repair_cycles``                | 57         |
+------------------------------------------------------+------------+
| ``intake_flood_report_cycles``                       | 21         |
+------------------------------------------------------+------------+
| ``march_coverage_stuck_at_pct``                      | 100        |
+------------------------------------------------------+------------+
| ``march_coverage_transition_pct``                    | 100        |
+------------------------------------------------------+------------+
| ``march_coverage_coupling_pct``                      | 99.2       |
+------------------------------------------------------+------------+
| ``march_coverage_coupling_idempotent_pct``           | 97.7       |
+------------------------------------------------------+------------+
| ``cov_stuck_element_period_cycles``                  | 16         |
+------------------------------------------------------+------------+
| ``flip_during_rmw_writeback_dropped``                | 6          |
+------------------------------------------------------+------------+
| ``interval_change_due_at_once_cycles``               | 1          |
+------------------------------------------------------+------------+
| ``demand_stuck_bit_patrol_spacing_cycles``           | 65.9       |
+------------------------------------------------------+------------+
| ``demand_stuck_bit_element_gap_cycles``              | 93         |
+------------------------------------------------------+------------+

The table below gives the coverage of one whole transparent pass, from
``make march-pass`` on seed 1 (section 7.2). Each test placed 4,214 faults:
3,718 in home rows and the spares of mapped words, and 496 in free spares.

+----------------------+---------------+--------+---------+-------------------------------+
| Family               | Detected      | Target | Misses  | Missed faults                 |
+======================+===============+========+=========+===============================+
| stuck-at             | 99.86%        | 99%    | 6       | free pointer entries          |
+----------------------+---------------+--------+---------+-------------------------------+
| transition           | 99.86%        | 99%    | 6       | free pointer entries          |
+----------------------+---------------+--------+---------+-------------------------------+
| coupling, all kinds  | 98.69%        | 90%    | 55      | as below                      |
+----------------------+---------------+--------+---------+-------------------------------+
| inversion            | 99.65%        | 90%    | 5       | free pointer entries          |
+----------------------+---------------+--------+---------+-------------------------------+
| idempotent           | 96.65%        | 90%    | 48      | 45 in free spares that the    |
|                      |               |        |         | spare test cannot sensitize,  |
|                      |               |        |         | 3 free pointer entries        |
+----------------------+---------------+--------+---------+-------------------------------+
| state                | 99.85%        | 90%    | 2       | free pointer entries          |
+----------------------+---------------+--------+---------+-------------------------------+

Every fault in a home row or in the spare of a mapped word was found, and
no test printed a finding. The idempotent couplings missed in free spares
force the victim to 1 on a transition of the aggressor that the four
spare-test patterns only make while the victim is 1 already.

The table below gives the campaign of section 7.3 on seed 1, with the
scrub, the error log and the interrupt built, under UE_ONLY and
SPARE_WHILE_LAST (SWL) at both hard rates.

============================  ============  ============  ============  ============
Figure                        UE_ONLY       SWL           UE_ONLY       SWL
                              10^-10        10^-10        10^-11        10^-11
============================  ============  ============  ============  ============
hard arrivals applied         14            14            2             2
of which in spare rows        1             1             0             0
hard arrivals skipped         0             0             0             0
soft arrivals applied         15,569        15,578        15,582        15,574
soft arrivals skipped         42            33            29            37
silent wrong data             0             0             0             0
flags beyond the model        0             0             0             0
flagged read beats            483           480           459           403
of which with a hard cell     3             0             0             0
words with a flagged read     250           271           247           233
refused partial writes        41            23            34            31
HOST_UE_COUNT                 524           503           493           434
MARCH_FAIL_COUNT              23            19            3             2
REPAIR_COUNT                  0             13            0             2
entries valid                 0             13            0             2
entries retired               1             1             0             0
UNREPAIRED_COUNT              0             0             0             0
UNREPAIRED records            0             0             0             0
DEFERRED_COUNT                0             0             0             0
SCRUB_CE_COUNT                8,137         8,114         8,205         8,215
SCRUB_UE_COUNT                185           179           163           141
records dropped               8,881         8,731         8,787         8,719
============================  ============  ============  ============  ============

No configuration returned silently wrong data, and every flagged response
was explained by the cells of its word. SPARE_WHILE_LAST moved 13 words to
spares at 10^-10 and 2 at 10^-11. UE_ONLY moved none, because diagnosis
found no word with two hard cells. Nearly all
flagged reads are double soft errors in words without a hard cell, which
the compressed time produces (section 7.3) and which are the same under
both policies. No multi-fault word was left unrepaired. The log figures
are lower bounds, because corrected-read records fill the log between two
readings of it and later records are dropped.

-----------------
11 Formal proofs
-----------------

``make formal`` proves the remap CAM rules and the races of the bank
pipeline with SymbiYosys at small sizes. Yosys reads the RTL through its
slang front end with ``HF_FORMAL`` and ``HF_NO_SVA`` defined, so the
concurrent assertions of the RTL are left out and every property is read in
the one-expression form that the proof tools take. Each proved property is
also written as a concurrent assertion, either in the RTL or in one of the
two checkers of ``dv/formal`` that are bound into the design
(``hf_remap_cam_sva`` and ``hf_bank_race_sva``). The simulation file lists
include both checkers, so every top-level test and the bank pipeline
testbench run them with assertions on.

Each proof is a harness in ``dv/formal`` and one ``.sby`` file with its
proof tasks and a cover task. The table below gives the jobs of the target,
with the run times measured on one core each, those of ``bank_arb`` with
the machine loaded about three times over and that of ``remap_ctl:cover``
in a CI run.

+------------------------+--------------------------+-----------------------+---------+
| Job                    | Engine                   | Result                | Time    |
+========================+==========================+=======================+=========+
| ``remap_cam:prove``    | smtbmc, Yices            | complete, k-induction | 14 s    |
|                        |                          | at depth 4            |         |
+------------------------+--------------------------+-----------------------+---------+
| ``remap_cam:cover``    | smtbmc, Yices            | every cover reached   | 3 s     |
|                        |                          | within 16 cycles      |         |
+------------------------+--------------------------+-----------------------+---------+
| ``remap_ctl:prove``    | smtbmc, Bitwuzla         | complete, k-induction | 56 s    |
|                        |                          | at depth 4            |         |
+------------------------+--------------------------+-----------------------+---------+
| ``remap_ctl:cover``    | smtbmc, Yices            | every cover reached   | 602 s   |
|                        |                          | within 40 cycles      |         |
+------------------------+--------------------------+-----------------------+---------+
| ``bank_race:safety``   | smtbmc, Yices            | complete, k-induction | 4 s     |
|                        |                          | at depth 3            |         |
+------------------------+--------------------------+-----------------------+---------+
| ``bank_race:progress`` | smtbmc, Yices            | complete, k-induction | 3 s     |
|                        |                          | at depth 4            |         |
+------------------------+--------------------------+-----------------------+---------+
| ``bank_race:cover``    | smtbmc, Yices            | every cover reached   | 7 s     |
|                        |                          | within 20 cycles      |         |
+------------------------+--------------------------+-----------------------+---------+
| ``bank_arb:hold``      | smtbmc, Yices            | complete, k-induction | 14 s    |
|                        |                          | at depth 3            |         |
+------------------------+--------------------------+-----------------------+---------+
| ``bank_arb:gap``       | smtbmc, Yices            | complete, k-induction | 17 s    |
|                        |                          | at depth 3            |         |
+------------------------+--------------------------+-----------------------+---------+
| ``bank_arb:repair``    | smtbmc, Yices            | complete, k-induction | 20 s    |
|                        |                          | at depth 3            |         |
+------------------------+--------------------------+-----------------------+---------+
| ``bank_arb:chain``     | smtbmc, Yices            | complete, k-induction | 17 s    |
|                        |                          | at depth 3            |         |
+------------------------+--------------------------+-----------------------+---------+
| ``bank_arb:cover``     | smtbmc, Yices            | every cover reached   | 46 s    |
|                        |                          | within 18 cycles      |         |
+------------------------+--------------------------+-----------------------+---------+

With ``make -j2 formal`` the whole target takes under 4 minutes, most of it
the control cover, which starts first. It fails on any
status other than PASS, so an undecided induction, an unreached cover, a
time-out or a tool that cannot run fails it. Each process of a job may take
600 s of processor time (``FORMAL_TIMEOUT``), and the job four times as long
on the wall clock.

11.1 Remap CAM
==============

The harness ``hf_remap_cam_fv`` holds one ``hf_remap_cam`` with 8 entries
(``NumEntries``), 2 lookup ports and full 12-bit rows. Every input is free in
every cycle, including reset after the first cycle. The command port is
constrained only by the command contract below, which is what the control
of ``hf_remap`` (``hf_remap_ctl``) issues. The contract is itself a property
(``CamContract``), which the proof of section 11.2 shows the control
keeps and which every simulation checks, next to the older input checks of
the RTL (``ValidAtPointer_A``, ``ValidNeedsFree_A``, ``FreeNeedsSingle_A``,
``SkipNeedsSingle_A``, and ``FireHasOp_A``, which requires an operation on
every fire strobe).

+--------------------+--------------------------------------------------------------+
| Command            | Contract when it fires                                       |
+====================+==============================================================+
| every command      | the operation is defined and every index names an entry of   |
|                    | the table                                                    |
+--------------------+--------------------------------------------------------------+
| ``CamValid``       | the table is not full, the entry is free and sits at RC2F    |
|                    | for a multi-fault word or at RC1F for a single-fault word,   |
|                    | no valid entry holds the row unless the command re-homes     |
|                    | that entry, and a re-home names the valid entry of the row   |
+--------------------+--------------------------------------------------------------+
| ``CamFree``,       | the table is full and the entry is the valid single-fault    |
| ``CamSkip``        | entry with the lowest index                                  |
+--------------------+--------------------------------------------------------------+

Test results, boot retirements, home-row reports, pass starts and the
read-out are free. The table below lists the properties, which are proved
for every reachable state.

+------------------------+-----------------------------------------------------------+
| Property               | Rule                                                      |
+========================+===========================================================+
| ``RowOnce``            | each logical row has at most one valid entry              |
+------------------------+-----------------------------------------------------------+
| ``MultiBelowRc2f``,    | valid multi-fault entries lie below RC2F and valid        |
| ``SingleAboveRc1f``    | single-fault entries above RC1F                           |
+------------------------+-----------------------------------------------------------+
| ``FreeBetween``,       | free entries lie between the pointers, and RC2F never     |
| ``RegionsApart``       | exceeds RC1F by more than one, so the regions never       |
|                        | overlap                                                   |
+------------------------+-----------------------------------------------------------+
| ``PtrRange``           | RC2F stays in 0 to 8 and RC1F in -1 to 7                  |
+------------------------+-----------------------------------------------------------+
| ``LookupValid``,       | a lookup hits exactly when a valid entry holds its row,   |
| ``LookupExact``        | and returns that entry, so a free or retired entry never  |
|                        | serves a lookup                                           |
+------------------------+-----------------------------------------------------------+
| ``StateDefined``       | every entry is free, valid or retired                     |
+------------------------+-----------------------------------------------------------+
| ``RetiredStays``       | a retired entry stays retired until reset                 |
+------------------------+-----------------------------------------------------------+
| ``MappingKept``        | a valid entry stops being valid only through a            |
|                        | cancellation of that entry or a re-home away from it      |
+------------------------+-----------------------------------------------------------+
| ``SettleBound``,       | with no pointer update pending, the pointers step past    |
| ``SettleSteps``        | retired entries and the table is settled or full within   |
|                        | 9 cycles (the entries plus one)                           |
+------------------------+-----------------------------------------------------------+
| ``RehomeOldValid``,    | restatements of the contract, proved trivially here and   |
| ``CamContract``        | checked against the control in simulation                 |
+------------------------+-----------------------------------------------------------+

Entries hold logical rows only and a lookup answers with the entry that
holds the row, so a lookup never leads to another entry and no chain can
form.

11.2 Remap control
==================

The harness ``hf_remap_fv`` holds one ``hf_remap`` with 8 entries, its
control, its sequencer and its CAM, and proves that every command the control fires keeps
the contract of section 11.1 (``CamContract``), with the CAM rules of
section 11.1 asserted as well. Repair commands, report handshakes,
home-row reports, pass starts, the maintenance port (ready and every
response) and the read-out are free in every cycle. The table below gives
the assumptions, which model the boot March.

+---------------------+------------------------------------------------+-----------------------+
| Assumption          | Reason                                         | Checked in simulation |
+=====================+================================================+=======================+
| ``HoldInReset``,    | the remap hold (``hold_i``) is high in reset   | no, ``hf_tmarch``     |
| ``HoldFallsOnce``   | and falls once, when the boot March has tested | resets its hold       |
|                     | the spare rows                                 | register high and     |
|                     |                                                | never sets it again   |
+---------------------+------------------------------------------------+-----------------------+
| ``RetireInHold``    | spares are retired only under the hold         | ``HoldWhileSpares_A`` |
+---------------------+------------------------------------------------+-----------------------+
| ``RetireRange``     | a retired index names an entry of the table    | no, a sizing rule     |
+---------------------+------------------------------------------------+-----------------------+

Six invariants of the control carry the induction, and the checker
``hf_remap_sva`` holds them as concurrent assertions too: ``SeqIndex``
(every sequence names an entry of the table), ``CommandHeld`` (every state
but the idle one and the background test works for a held command),
``SelectorsCurrent`` (the victim selector and the registered search agree
with the table unless it changed in the last cycle), ``VictimLowest`` (the
home-row test, copy-back and its start work on the lowest single-fault entry
of a full table), ``MoveLegal`` (a migration keeps a free entry at the
pointer of its class, for a row with no other entry) and ``NoSeqInHold``
(no sequence runs before the hold first falls).

11.3 Bank pipeline races
========================

The harness ``hf_bank_race_fv`` holds one ``hf_bank_pipe`` with its
arbiter, in-flight write table, fault table and ECC, and six lookup ports
as in ``hf_bank``. Host beats, the four maintenance ports with their close
inputs, the fault-table updates, the detect-only mode, reset after the first
cycle and the array read data are free in every cycle. The array is modelled
as a read port that returns any codeword, which covers every fault the cells
can show, so the properties are stated on the accesses that reach the array
rather than on its contents. Every lookup answers miss, so each row is
served from its home row. The table sizes are those of the package (4
write-table entries, 4 fault entries, 12-bit rows, 64-bit data). The table
below gives the assumptions.

+--------------------+------------------------------------------------------+------------------------+
| Assumption         | Reason                                               | Checked in simulation  |
+====================+======================================================+========================+
| ``NoReopen``       | the owner of the open sequence sends no new first    | ``OwnerNoReopen_A``    |
|                    | request                                              |                        |
+--------------------+------------------------------------------------------+------------------------+
| ``OwnerCloses``    | only the owner, or a first request granted in the    | ``CloseByOwner_A``     |
|                    | same cycle, pulses its close input                   |                        |
+--------------------+------------------------------------------------------+------------------------+

The table below lists the safety properties, proved for every reachable
state.

+----------------------+-------------------------------------------------------------+
| Property             | Rule                                                        |
+======================+=============================================================+
| ``CondAfterWatch``   | a conditional write (``cond``) is performed only on the row |
|                      | of the last watched read, and only if no host write to that |
|                      | row, full or partial, was accepted since that read          |
+----------------------+-------------------------------------------------------------+
| ``WifNoLostWrite``   | from the read of a partial write to its write-back, no      |
|                      | other host, write-back or logical maintenance access writes |
|                      | its physical row, so the merge uses the word as the last    |
|                      | write left it (raw accesses skip the table by design)       |
+----------------------+-------------------------------------------------------------+
| ``WifRowOnce``       | the in-flight write table holds each row at most once       |
+----------------------+-------------------------------------------------------------+
| ``WifWaits``         | no host read, host write or logical maintenance access to a |
|                      | row with an entry passes L                                  |
+----------------------+-------------------------------------------------------------+
| ``LockInSequence``   | the one lock of the bank is held only inside an open        |
|                      | sequence                                                    |
+----------------------+-------------------------------------------------------------+
| ``LockExclusive``    | no host write, write-back or maintenance access of another  |
|                      | source passes L on the locked row, and a host read passes   |
|                      | only in the owner's close cycle                             |
+----------------------+-------------------------------------------------------------+
| ``LockTakeClean``    | a lock is taken only by the first request of a new          |
|                      | sequence, on a row with no entry                            |
+----------------------+-------------------------------------------------------------+

Four supporting invariants make the induction close, and they are
concurrent assertions of the checker too: ``TableFlags`` (busy and full
flags follow the entry states), ``RmwOwnsEntry`` (the partial-write reads
in A, S and C and the reading entries of their rows match one to one),
``WatchRecord`` (the watch of the pipeline agrees with the checker's
record) and ``LockNoEntry`` (a locked row has no entry). ``EntryHome``
(every entry holds the home row of its row) is a fact of the harness
mapping and holds only there.

11.4 Arbitration bounds
=======================

The progress task proves that a host read held by a lock passes within
``HoldLimit`` (12) cycles, the counter ``rd_held_q`` of ``hf_bank_arb``
never exceeding it (``HeldRead``), as section 7 of the interface
specification requires. It adds the assumptions below to those of section
11.3 and takes the proved safety properties as given. The decode status in
C is cut free, because the bound does not depend on the data.

+----------------+---------------------------------------------------+-----------------------+
| Assumption     | Reason                                            | Checked in simulation |
+================+===================================================+=======================+
| ``HostHold``   | a host beat is held, unchanged, until accepted    | ``HostRdHold_A``,     |
|                |                                                   | ``HostWrHold_A``      |
+----------------+---------------------------------------------------+-----------------------+
| ``MntHold``    | a maintenance request is held, unchanged, until   | ``MntHold_A``         |
|                | granted                                           |                       |
+----------------+---------------------------------------------------+-----------------------+
| ``SeqLength``  | every sequence ends within 12 cycles of its first | ``SeqLength_A``       |
|                | access                                            |                       |
+----------------+---------------------------------------------------+-----------------------+
| ``LastAccess`` | the owner of a lock makes its last access by slot | ``LockLastAccess_A``  |
|                | 10                                                |                       |
+----------------+---------------------------------------------------+-----------------------+

The lemma ``ReadWait`` carries the bound through the induction. A held read
is either on the locked row with no more cycles held than the lock's
sequence is old, or no sequence is open and it is held 12 cycles at most.
Simulation checks the same bound with ``LockWaitRead_A``. The cover task
shows a read held 11 cycles and a write held 12 cycles.

The harness ``hf_bank_arb_fv`` of ``bank_arb.sby`` holds ``hf_bank_arb``
and ``hf_bank_wif`` alone, so that the bounds that need 20 cycles and more
can be searched. The read of a partial write merges three cycles after it
passes L, as in the pipeline, and whether the merge drops the write-back is
free. Four maintenance sources with every field free, a host read and a
host write are offered under the assumptions above, ``NoReopen`` (extended
to allow a chain continuation in the owner's close cycle) and
``OwnerCloses``. Only the fields of a request that the arbiter reads are
held by ``MntHold``, and every row is drawn from 8 values (``RowsSmall``),
which is enough for a lock row, four table rows and the host and request
rows to meet or differ. The table below gives its properties, each also a
concurrent assertion of ``hf_bank_arb`` that every simulation runs.

+------------------+--------------------------------------------------+--------------------------+
| Property         | Bound                                            | Concurrent assertion     |
+==================+==================================================+==========================+
| ``HeldRead``     | a held read passes within 12 cycles              | ``LockWaitRead_A``       |
+------------------+--------------------------------------------------+--------------------------+
| ``HeldWrite``    | a held write passes within 12 cycles             | ``LockWaitWrite_A``      |
+------------------+--------------------------------------------------+--------------------------+
| ``RepairWait``   | a repair start passes within 16 cycles of its    | ``RepairStartBound_A``   |
|                  | first offer or of the last grant of another      |                          |
|                  | source's chain continuation or repair start      |                          |
+------------------+--------------------------------------------------+--------------------------+
| ``ChainGap``     | a chain continuation waits at most 2 cycles      | ``ChainGapBound_A``      |
|                  | besides the cycles it waits on the write table   |                          |
+------------------+--------------------------------------------------+--------------------------+
| ``ChainWait``    | a chain continuation waits at most 6 cycles      | ``ChainWaitBound_A``     |
+------------------+--------------------------------------------------+--------------------------+

The cover task of ``bank_arb`` reaches every bound exactly: a read held 11
cycles at step 12, a write held 12 cycles at step 13, a repair start that
waits 16 cycles at step 18, a chain gap of 2 at step 4 and a chain wait of 6
at step 8, so none of the proved bounds is loose. The write held 12 cycles is the pattern that once held it 13: a
partial write to another row is accepted, a lock is taken on the row of an
offered write, the owner steps in every slot up to 10 so that the
write-back waits, and the owner offers a request in its close cycle. The
owner no longer claims at slot 11, so the held read passes in the close
cycle and the held write in the next.

The hold task of ``bank_arb`` proves ``HeldRead`` and ``HeldWrite`` for
every reachable state of this harness, by k-induction at depth 3 with
smtbmc and Yices, in about 13 s. The supporting invariants below carry the
induction and are proved with the bounds. They read the harness's own
record of the offered beats, so they are not concurrent assertions of the
RTL.

+--------------------+------------------------------------------------------------+
| Invariant          | Rule                                                       |
+====================+============================================================+
| ``TableFlags``     | the busy, full and last-free flags of the table follow its |
|                    | entry states                                               |
+--------------------+------------------------------------------------------------+
| ``RmwOwnsEntry``   | the reads of partial writes in flight and the reading      |
|                    | entries match one to one                                   |
+--------------------+------------------------------------------------------------+
| ``LockNoEntry``    | a locked row has no entry                                  |
+--------------------+------------------------------------------------------------+
| ``LockInSequence`` | a lock is held only inside an open sequence, whose age is  |
|                    | at least 1                                                 |
+--------------------+------------------------------------------------------------+
| ``TableRoom``      | the table is not full while a lock is held or a partial    |
|                    | write is held                                              |
+--------------------+------------------------------------------------------------+
| ``ReadWait``       | a held read is still offered and has no entry on its row.  |
|                    | While a sequence is open it waits on the lock of its own   |
|                    | row, no more cycles than the sequence is old, and with no  |
|                    | sequence open it has waited 11 cycles at most.             |
+--------------------+------------------------------------------------------------+
| ``WriteWait``      | the same for a held write, with three more rules. A held   |
|                    | partial write that finds the table full has waited fewer   |
|                    | cycles than the sequence is old. With no sequence open,    |
|                    | its held cycles plus one for a held read and one for a     |
|                    | full table are 12 at most. A partial-write read in flight  |
|                    | k cycles after its L slot (k from 1 to 3) means the write  |
|                    | has been held k - 1 cycles at most.                        |
+--------------------+------------------------------------------------------------+

``WriteWait`` rests on one fact of the port. While a write is held it is the
only write beat offered, so no partial write is accepted and the table
cannot fill. No lock is taken on a full table, and the rule of section 4.4
of the architecture keeps the last entry free while a lock is held, so the
table is never full under a lock or a held partial write (``TableRoom``).
After the close only the held read passes ahead of the write.

The ``search`` task runs ``HeldRead`` and ``HeldWrite`` alone, without the
invariants, as a bounded search of 22 steps from reset (about 2 minutes),
the ``gap_search`` task runs ``ChainGap`` alone for 12 steps, and the
``repair_search`` and ``chain_search`` tasks run ``RepairWait`` alone for 24
steps and ``ChainWait`` alone for 16. None of them is part of ``make
formal``. They serve the planted faults of section 11.5.

The gap task proves ``ChainGap`` for every reachable state, by k-induction
at depth 3 with smtbmc and Yices, in about 17 s. It adds the invariant
``ChainState`` to those above: a chain continuation that has waited is
held by the source of the sequence that ended last, with no sequence
open, its blocked flag is set only by an entry on its own row, and its gap
plus the held read and held write still waiting is 2 at most.

The repair and chain tasks prove ``RepairWait`` and ``ChainWait`` for every
reachable state, by k-induction at depth 3 with smtbmc and Yices, in about
20 s each. Both rest on a drain count that the harness works out from the
state. The held beats pass first, one a cycle, and every entry of the table
and a held partial write that is still to pass are jobs served one a cycle
in the order they are released. An entry whose read is k cycles past L is
released 4 - k cycles from now, a merged entry at once, and a held partial
write four cycles after its own slot. The invariants below carry the
induction. The chain task also asserts ``ChainGap`` and ``ChainState``. PDR
(abc) on the two bounds alone ran for 13 to 15 minutes, with rows drawn from
8 and from 5 values, without an answer, so it is not used for them.

+------------------+------------------------------------------------------------+
| Invariant        | Rule                                                       |
+==================+============================================================+
| ``RepairState``  | a repair start that has waited, while a sequence is open,  |
|                  | has waited fewer cycles than the sequence is old, and with |
|                  | no sequence open its wait plus the drain count is 16 at    |
|                  | most                                                       |
+------------------+------------------------------------------------------------+
| ``ChainDrain``   | a chain continuation that has waited finds no sequence     |
|                  | open, and its wait plus the drain count is 6 at most       |
+------------------+------------------------------------------------------------+

``RepairState`` holds because no sequence opens ahead of a waiting repair
start except a repair-path sequence, whose grant starts the count again,
and the drain count after a close is 5 when the held read passed in the
close cycle at slot 11 and 6 when both beats wait after a last step at slot
10 or earlier. Neither count grows while the request is offered, since no
partial write but the held one takes an entry then.

Before the present rules, both bounds were false. PDR (abc) found a repair
start that waits 17 cycles at step 28 from reset. A repair-path sequence took
the lock with the table full, a held partial write then needed a write-back
before it passed, and the four write-backs after it delayed the repair start.
With the limit raised to 17, PDR found a wait of 18, in which partial
writes to other rows refilled the table after the close while the repair
start waited on an entry of its own row. A chain continuation was seen to
wait 7 cycles in the same way. No lock is now taken while the table is
full, and no partial write but the held one takes an entry while a repair
start or a chain continuation is offered (architecture, sections 4.4 and
4.5). The planted faults ``take_when_full`` and ``refill_behind_path`` of
section 11.5 put each of the two old rules back.

Before an earlier change to the arbiter, a PDR run of ``HeldWrite`` found a
write held 13 cycles at step 26. With the table full, a chain continuation
that opened no sequence passed while the held write waited for a write-back,
and it could pass again, because such an access did not end the right to
continue. A chain continuation now waits while a beat is held, and only one
follows each sequence.

11.5 Non-vacuity
================

Every cover task must reach all of its cover statements, which shows that
the assumptions leave the cases below open: a full table, a cancellation,
a skipped victim, a re-home, a pointer stepping past a retired entry and
two lookups hitting at once for the remap CAM, a migration, a re-home and
a full table for the remap control, and a performed and a
dropped conditional write, a host write winning the race, a write-back, a
full write table, a host write held on the locked row, a read held 11
cycles and a write held 12 cycles for the bank, and every bound of section
11.4 for the arbitration.

Faults were also planted one at a time in copies of the RTL. On each of
them the proof task no longer passes, and a bounded search of the same
harness finds the counterexample at the step given. The two faults marked
with four entries need more steps than the search reaches at eight, so they
were searched at four. The table below lists them.

+-------------------------------------------------+---------------------------------+------+
| Planted fault                                   | Failing properties              | Step |
+=================================================+=================================+======+
| CAM lookup matches any entry that is not free   | ``LookupValid``,                | 1    |
|                                                 | ``LookupExact``                 |      |
+-------------------------------------------------+---------------------------------+------+
| RC2F stays on the entry that a multi-fault      | ``MultiBelowRc2f``              | 3    |
| allocation took                                 |                                 |      |
+-------------------------------------------------+---------------------------------+------+
| RC2F never steps past a retired entry (four     | ``SettleSteps``                 | 4    |
| entries)                                        |                                 |      |
+-------------------------------------------------+---------------------------------+------+
| a cancellation leaves RC1F in place (four       | ``FreeBetween``,                | 7    |
| entries)                                        | ``RegionsApart``,               |      |
|                                                 | ``SettleSteps``                 |      |
+-------------------------------------------------+---------------------------------+------+
| every allocation retires the entry named by     | ``MappingKept``                 | 4    |
| ``old_index``                                   |                                 |      |
+-------------------------------------------------+---------------------------------+------+
| the control allocates from the pointer of the   | ``MoveLegal``                   | 17   |
| other class                                     |                                 |      |
+-------------------------------------------------+---------------------------------+------+
| a host write leaves the scrub watch armed       | ``CondAfterWatch``,             | 4    |
|                                                 | ``WatchRecord``                 |      |
+-------------------------------------------------+---------------------------------+------+
| a conditional write is never dropped            | ``CondAfterWatch``              | 2    |
+-------------------------------------------------+---------------------------------+------+
| a host write ignores the in-flight write table  | ``WifWaits``,                   | 3    |
|                                                 | ``WifNoLostWrite``,             |      |
|                                                 | ``WifRowOnce``                  |      |
+-------------------------------------------------+---------------------------------+------+
| a maintenance access ignores the in-flight      | ``WifWaits``,                   | 3    |
| write table                                     | ``WifNoLostWrite``,             |      |
|                                                 | ``LockTakeClean``               |      |
+-------------------------------------------------+---------------------------------+------+
| a host read ignores the lock                    | ``LockExclusive``               | 3    |
+-------------------------------------------------+---------------------------------+------+
| a held beat no longer ranks above other         | ``HeldRead``, ``ReadWait``      | 15   |
| requests                                        |                                 |      |
+-------------------------------------------------+---------------------------------+------+
| the owner of a lock also claims the slot in its | ``ReadWait``, then              | 16   |
| close cycle at slot 11                          | ``HeldWrite`` in the search     |      |
+-------------------------------------------------+---------------------------------+------+
| a chain continuation takes the owner's close    | ``WriteWait``, then             | 21   |
| cycle while the old lock refuses a host write   | ``HeldWrite`` in the search     |      |
| (``close_unheld``)                              |                                 |      |
+-------------------------------------------------+---------------------------------+------+
| a chain continuation after the close does not   | ``ChainGap``, ``ChainState``,   | 6    |
| claim the slot                                  | then ``ChainGap`` in the search |      |
+-------------------------------------------------+---------------------------------+------+
| a lock is taken on a full table unless a        | ``TableRoom``, then             | 15   |
| partial write to its row is offered             | ``ChainWait`` in the search     |      |
| (``take_when_full``)                            |                                 |      |
+-------------------------------------------------+---------------------------------+------+
| partial writes take entries while a repair      | ``RepairState``, then           | 20   |
| start or a chain continuation is offered        | ``RepairWait`` in the search    |      |
| (``refill_behind_path``)                        |                                 |      |
+-------------------------------------------------+---------------------------------+------+

A chain continuation that passes while a beat is held was once planted
too, and failed the hold task at step 21 through a held write that waited
for a write-back. Since no lock is taken on a full table, a held beat is
always eligible after the close and ranks above the chain, so that fault
no longer breaks a bound and the hold task passes on it. The fault
``close_unheld`` takes its place.

The last five faults are planted in the arbiter by ``make
formal-planted``, which runs by hand, outside CI. It edits a copy of the
arbiter and checks that the hold, gap, chain or repair task of ``bank_arb``
no longer passes (its induction fails on the properties named) and that a
bounded search of the bound alone fails at the step given. The five take
about 5 minutes with ``-j3`` on a loaded machine.

-------------
12 CI targets
-------------

The table below lists the make targets, what each runs and when it joins CI.

+------------------+----------------------------------------------------+------------------+
| Target           | Runs                                               | CI               |
+==================+====================================================+==================+
| ``lint``         | Verilator ``-Wall`` and slang on the synthesis and | yes              |
|                  | the simulation builds, every waiver with a reason  |                  |
+------------------+----------------------------------------------------+------------------+
| ``test``         | unit and top-level tests on fixed seeds,           | yes              |
|                  | assertions on, random initial state, with the      |                  |
|                  | metrics of sections 7, 8 and 10                    |                  |
+------------------+----------------------------------------------------+------------------+
| ``elab``         | synthesis reads the whole design and finds no      | yes              |
|                  | unintended latch, combinational loop, undriven or  |                  |
|                  | multiply driven net                                |                  |
+------------------+----------------------------------------------------+------------------+
| ``mutants``      | every row of the mutant table (section 12.1), each | yes              |
|                  | against the test it names, or proved equal to the  |                  |
|                  | design by eqy where the row names an equivalence   |                  |
|                  | setup                                              |                  |
+------------------+----------------------------------------------------+------------------+
| ``coverage``     | 90% of lines and branches under Verilator, every   | yes              |
|                  | exclusion with a reason, every cover property of   |                  |
|                  | the RTL and every cover point of the testbench     |                  |
|                  | (section 9)                                        |                  |
+------------------+----------------------------------------------------+------------------+
| ``formal``       | SymbiYosys proofs at small sizes of the remap CAM  | yes              |
|                  | rules and control, the scrub race with host        |                  |
|                  | writes, the write table, the word lock and the     |                  |
|                  | held-read bound, with their cover tasks (section   |                  |
|                  | 11)                                                |                  |
+------------------+----------------------------------------------------+------------------+
| ``model``        | the Murphi models of word ownership and of the     | outside CI       |
|                  | bank pipeline, with the replays of their           |                  |
|                  | counterexamples                                    |                  |
+------------------+----------------------------------------------------+------------------+
| ``synth``        | full-size synthesis with the macro count           | outside CI       |
+------------------+----------------------------------------------------+------------------+
| ``pnr``          | synthesis, place and route of each unit as its own | release          |
|                  | top at both corners, with a table of the reports   |                  |
+------------------+----------------------------------------------------+------------------+
| ``equiv``        | each routed unit netlist proven equal to its RTL,  | release          |
|                  | the macros as black boxes                          |                  |
+------------------+----------------------------------------------------+------------------+
| ``gate``         | the synthesized netlist of the whole block through | release          |
|                  | one top-level test, and a reset from unknown state |                  |
|                  | with every control output known                    |                  |
+------------------+----------------------------------------------------+------------------+
| ``march-pass``   | one whole transparent pass per fault family and    | outside CI       |
|                  | one fault-free pass that wraps (section 7.2)       |                  |
+------------------+----------------------------------------------------+------------------+
| ``campaign``     | the Poisson fault campaign under both policies and | outside CI       |
|                  | both hard rates (section 7.3), printed only        |                  |
+------------------+----------------------------------------------------+------------------+
| ``repair-seeds`` | ``repair_random`` on 16 seeds with the longest     | outside CI       |
|                  | repair and host hold (section 8.3)                 |                  |
+------------------+----------------------------------------------------+------------------+

CI runs its six targets in one make with ``-k`` and a job slot for each
core. The stages then share the slots, and the unmutated runs of the
mutants' tests are the runs of ``make test``, so the top-level testbench is
built once for both targets. The runs that the mutants wait for start
first, then the long runs named in ``dv/tb/schedule.mk``, then the rest of
the top-level tests. Where ccache is installed, the testbench C++ goes
through it, so that a mutant of the top level can take the harness objects
of ``make test`` from the cache. A stage passes only when it prints its
closing line.

Each run of ``make test`` and ``make coverage`` may take 1,200 s of
processor time (``TEST_TIMEOUT``) and four times as long on the wall clock,
so that a run slowed by other work on the machine does not fail as a hang.
The runs of ``make mutants`` take 600 s (``MUTANT_TIMEOUT``) in the same way.

12.1 Mutants
============

The mutants are deliberate test bugs. ``dv/mutants/mutants.tsv`` holds one
row for each: a one-line fault on one RTL line, as the old and the new text
of that line, and the test that must fail on it. ``dv/mutants/draw.py`` drew
the first 30 lines with a shuffle across the units and picked each fault from
a fixed list of operators, and later draws only added rows on lines that
changed. ``dv/mutants/run.py`` applies each row to a copy of the tree, never
to the design, and runs its test there. A row is killed when its test fails
through a check or the cycle watchdog. A build error or a wall-clock
time-out is no kill. A row whose bench is ``eqy`` names a setup in
``dv/mutants/equiv`` instead of a test and is equivalent only when eqy
proves the mutated tree equal to the unmutated one. At most two rows of the
whole table may be waived, each with its reason in
``dv/mutants/waivers.txt``.

``make mutants`` runs every row of the table: it fails when a unit of the
table is missing from ``dv/mutants/enabled.txt``, when a row cannot be
placed on its line or does not build, and when a row survives without a
waiver. It prints how many rows of the table ran and the count of each
outcome.

The table holds 81 rows. In the last CI run, ``make mutants`` ran all 81:
76 killed, 3 proved equivalent by eqy and 2 waived, none surviving.

Three rows are proved equal by eqy:

* m72 and m87 change only logic that feeds assertions: the event queue's
  ``uncorr_held`` and the remap control's ``link_waits``. Their setups read
  the unit with the checks left out and the formal cells removed.
* m37 gives the CAM's registered search hit the reset value one. The setup
  ``hf_remap_search_hit.eqy`` reads the whole remap at eight entries and
  matches its registers, their next values and its ports, and leaves the
  registered search hit, under each of its names, and the control's state
  register unmatched. The partitions that read the hit then hold the state
  register with its reset, so the proof sees that a reset leaves the control
  idle, where the hit is not read, and that every output and every other
  register stays equal. The same setup fails, as it should, on m38 and on a
  search hit computed inverted, both planted for the check.

Two rows are waived:

* m42 counts a repair whose completion finds no diagnosis entry, a state
  that ``DoneFindsBusy_A`` rules out in every simulation. No test can reach
  it.
* m89 swaps the single-fault and uncorrectable classes of an entry that
  waits for its pair. Every way out of that wait sets the class again, or
  leaves the entry idle, where the two classes are handled alike. eqy does
  not prove it. Two setups were tried on the diagnosis CAM, which holds the
  merge and the entries: one that matches every signal fails on the class
  selection itself, and one that leaves the entries' control words and the
  class selection unmatched leaves the partitions that read those words
  undecided, because the two classes may stay apart in a waiting entry for
  as long as it waits, longer than any bounded induction.

The table has changed in these ways since the first draw.

* Renumbered. Rows drawn on a line of work that was merged later took the
  next free numbers at the merge, with their lines and faults unchanged:
  m52 to m57 became m55 to m60 (element engine and repair dispatch), m52 to
  m62 of the bank arbiter, less m56, became m61 to m70, m55 to m60 became
  m71 to m76 (event queue, handover, scrub), m52, m53 and m55 of the remap
  became m77, m78 and m79, m61 and m62 of the dispatch became m80 and m81,
  m82 and m83 of the remap control became m87 and m88, and m82 to m87 of
  the diagnosis merge became m89 to m94. The waived class compare, drawn as
  m82, is m89.
* Proved. m37 was waived until its proof; the waiver it held went to
  m42.
* Followed. A row is placed at its old text wherever the line moved in
  its file, and m41 and m43 moved with their lines from the diagnosis CAM
  into its merge and age units when the CAM was split.
* Left the table while killed, because their lines were gone: m06, m10,
  m17, m19, m21, m24, m25, m39, m44, m45, m47, m51 and m79, and the bank
  arbiter row drawn as m56 on its line of work before that work merged.
* Left the table while surviving, and what became of them:

  - m40, which cleared the remap's ``for_cmd`` flag where a spare test
    starts for the pending command, so that the verdict of that test did
    not lead back to the allocation decision. The flag was replaced by the
    pending command and then by a state of its own: the on-path test of the
    command's target is now the state ``CtlTargetTest``, chosen where the
    decision starts that test. m40 came back with the same fault on that
    line, the target test started as a background test.
    ``repair_untested_target``, its test of old, bounds only the whole
    repair and lets it pass; ``repair_target_test_chain`` kills it, since
    the migration's locked read then comes 3 cycles after the last access
    of the target's test instead of in the next cycle (section 6.4).
  - m42, waived, which was dropped when the diagnosis CAM was split as if
    its line were gone. The line only moved into the merge unit and reads
    the completion through its input port, so m42 came back on that line
    with the same fault, and its waiver names the assertion that rules the
    state out.
  - m78, the first ``||`` of the remap's ``offer_held`` turned into
    ``&&``. Its first operand, the cycles in which a background request
    waits for its grant, was removed from the design when a command began
    to take the place of a background test whose first request still waits
    (architecture specification, section 6.3). No line holds that operand
    any more, so m78 did not come back.

-------------------
13 Not yet covered
-------------------

The limits below hold for this release.

* The March coverage is measured with the scrub off, so it is the coverage
  of the transparent pass alone. Faults that a scrub slot finds first are
  not counted for the pass.
* The set of an ``IRQ_STATUS`` bit in the cycle of its clear is checked by
  sweeping the clear over the event of one read. The testbench cannot see
  the cycle of the event inside the block, so the check is that the results
  change from set to clear exactly once, no later than three cycles after
  the R handshake.
* ``DEFERRED`` records are compared with ``DEFERRED_COUNT`` only when the
  log dropped nothing, because forty findings in forty cycles overflow it.
* The hold figure of the random seeds is an upper estimate (section 8.3).
* The whole-pass coverage of section 10 is measured with the scrub off,
  as the coverage of the transparent pass alone.
* Of the arbitration bounds of section 11.4 only the held read is proved
  for every reachable state. The others are searched to a bounded depth and
  checked in every simulation (section 11.4).
* The remap control is proved with the boot March modelled by its hold and
  retire rules, not with the boot March itself.
* The bank proofs serve every row from its home row, so they do not cover a
  remapping that races a partial write. Section 7 of the interface
  specification rules that race out by the lock, which ``LockTakeClean``
  and ``WifWaits`` prove.
* The counters cannot reach saturation in simulation, so their saturating
  branch stays uncovered. No coverage exclusion is made.
* ``cover_chain_waits`` builds the chain wait of section 9.2 behind the
  home-row test of a victim only, not behind a spare retest.
* ``hf_tmarch.PassWrap_C`` is reached only by ``march_pass_wrap`` in
  ``make march-pass``, outside CI, and is excluded from the gate of
  ``make coverage`` (section 9.1).
* Verilator does not check the sequence operators ``or``, ``within`` and
  ``[->N]``, so the assertions do not use them.
* The protocol models leave out full tables, the boot March, reset, the
  diagnosis CAM and coupling faults, as their document lists.
