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
for the three hardest units. Expected values come from a transaction-level
reference model and from an independent Hsiao implementation built from the
construction rule of the interface specification, section 6.2, never from the
design. The model and the tests are written from the specification alone.
Where the model and the RTL disagree, the specification decides which one is
fixed.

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

The model holds the logical contents of all 32,768 words and reads the cell
array of the SRAM model to predict each word as the array holds it. It
decodes that word with its own Hsiao decoder, so the expected response of a
read follows from the faults in the cells and not from the RTL. Once the
later units are built it also holds the repair policy and the remap table.

A write takes effect in the model at one instant between its handshakes and
its response, and a read is accepted when its data matches the word at some
instant in its own window (interface specification, section 7). Reads and
writes that do not overlap must therefore match exactly, and overlapping
ones must match one of the admissible values. The model also checks the AR
and AW order of responses, the outstanding limits, the B response of every
burst, the read latency of uncontended reads and the two error counters.

-----------
3 Testbench
-----------

The testbench drives the AXI and APB ports from C++ and owns the cell arrays
of the SRAM. The table below lists its parts.

+------------------+------------------------------------------------------------+
| Part             | Function                                                   |
+==================+============================================================+
| AXI master       | Random bursts of every supported and unsupported kind, 16  |
|                  | IDs, W beats before or after their AW, random valid        |
|                  | delays, random ``axi_rready_i`` and ``axi_bready_i``       |
|                  | backpressure.                                              |
+------------------+------------------------------------------------------------+
| APB master       | Register reads and writes with random ``apb_pstrb_i``,     |
|                  | back to back or idle between transfers.                    |
+------------------+------------------------------------------------------------+
| Reset driver     | Asserts ``rst_ni`` at a random cycle under traffic, checks |
|                  | every ready and valid output low during reset, and starts  |
|                  | an access in the first cycle after release on both ports.  |
+------------------+------------------------------------------------------------+
| SRAM cell model  | One 4,160 x 72 array per bank behind the DPI-C calls of    |
|                  | the behavioural ``hf_sram_wrap``, with the fault effects   |
|                  | of section 4.                                              |
+------------------+------------------------------------------------------------+
| Scoreboard       | Compares every R beat, B response and register read with   |
|                  | the reference model.                                       |
+------------------+------------------------------------------------------------+
| Watchdog         | Fails the test when its cycle budget runs out.             |
+------------------+------------------------------------------------------------+

-------------------------------------
4 SRAM cell model and fault injection
-------------------------------------

The behavioural wrapper calls the testbench for every read and write of a
row, and the testbench applies the faults of that row. The table below lists
the fault kinds and how each acts.

+----------------------+--------------------------------------------------------+
| Fault                | Effect                                                 |
+======================+========================================================+
| Stuck-at 0 or 1      | The cell always reads the stuck value.                 |
+----------------------+--------------------------------------------------------+
| Transition           | The cell fails to rise, or fails to fall, and keeps    |
|                      | its old value on that write.                           |
+----------------------+--------------------------------------------------------+
| Inversion coupling   | A transition of the aggressor bit inverts the victim   |
|                      | bit, after the word write completes.                   |
+----------------------+--------------------------------------------------------+
| Idempotent coupling  | A given transition of the aggressor forces the victim  |
|                      | to a given value, after the word write completes.      |
+----------------------+--------------------------------------------------------+
| State coupling       | The victim reads a given value while the aggressor     |
|                      | holds a given state.                                   |
+----------------------+--------------------------------------------------------+
| Soft flip            | A cell is inverted between two accesses, once.         |
+----------------------+--------------------------------------------------------+

Coupling faults are placed between neighbouring bits of one word. The model
knows every fault, so a test can place exactly the errors it needs (for
example two stuck bits opposing the data of the next write).

----------------------
5 Unit testbenches
----------------------

Only ``hf_ecc``, ``hf_bank_pipe`` and ``hf_axi_port`` have testbenches of
their own. The table below gives what each checks.

+----------------+--------------------------------------------------------------+
| Unit           | Checks                                                       |
+================+==============================================================+
| hf_ecc         | The column table against the construction rule, the          |
|                | reference encodings, every single-bit error at all 72        |
|                | positions, every one of the 2,556 double-bit errors          |
|                | detected, known-pair correction for random pairs, and random |
|                | words against the independent implementation.                |
+----------------+--------------------------------------------------------------+
| hf_bank_pipe   | Arbitration priorities, one sequence per bank and its        |
|                | 12-cycle limit, lock taking and handover to a waiting host,  |
|                | the in-flight write table and its hazards, the scrub watch   |
|                | and conditional writes, the fault table with known-pair      |
|                | correction, events, and the fixed latency of stage C.        |
+----------------+--------------------------------------------------------------+
| hf_axi_port    | Address generation for INCR and WRAP at every size,          |
|                | narrow-write merging, unsupported bursts, the outstanding    |
|                | limits, AR and AW ordering, W beats ahead of AW, and         |
|                | backpressure, against bank models with fixed latency and     |
|                | random stalls.                                               |
+----------------+--------------------------------------------------------------+

---------------------
6 Top-level tests
---------------------

6.1 Tests of this release
=========================

The table below lists the top-level tests of this release. The names are
working names.

+------------------------+----------------------------------------------+----------+
| Test                   | Checks                                       | Spec     |
+========================+==============================================+==========+
| ``smoke``              | reset, sweep, a few writes and reads, both   | 3        |
|                        | strap values of ``boot_march_en_i``          |          |
+------------------------+----------------------------------------------+----------+
| ``init_zero``          | every word reads zero with OKAY after reset  | 3.4      |
+------------------------+----------------------------------------------+----------+
| ``init_hold``          | no AXI handshake before ``GO``, APB served   | 3.4, 9.1 |
|                        | while held, sweep after ``GO``, ``GO``       |          |
|                        | without effect when the strap is low         |          |
+------------------------+----------------------------------------------+----------+
| ``reset_mid_traffic``  | reset at random points under traffic,        | 3        |
|                        | outputs during reset, an access in the first |          |
|                        | cycle after release, memory zero afterwards  |          |
+------------------------+----------------------------------------------+----------+
| ``axi_bursts``         | INCR and WRAP at every length class and      | 5.1      |
|                        | size, narrow and unaligned bursts, 4 KiB     |          |
|                        | crossing, wrap at the top of memory          |          |
+------------------------+----------------------------------------------+----------+
| ``axi_unsupported``    | every unsupported burst on reads and writes, | 5.5      |
|                        | beats consumed, order kept                   |          |
+------------------------+----------------------------------------------+----------+
| ``axi_ordering``       | many IDs, AR and AW order, outstanding       | 5.2      |
|                        | limits, 8 W beats ahead of AW, AxLOCK, early |          |
|                        | WLAST                                        |          |
+------------------------+----------------------------------------------+----------+
| ``read_latency``       | exactly 5 + k cycles for every uncontended   | 5.3      |
|                        | read, clean, corrected and in detect-only    |          |
|                        | mode                                         |          |
+------------------------+----------------------------------------------+----------+
| ``throughput``         | beats per cycle for the traffic mixes of     | 5.3      |
|                        | section 8                                    |          |
+------------------------+----------------------------------------------+----------+
| ``partial_write``      | every strobe pattern with all zero included, | 5.1, 7   |
|                        | narrow merging, in-flight table full, reads  |          |
|                        | racing partial writes                        |          |
+------------------------+----------------------------------------------+----------+
| ``same_word_race``     | random reads and writes on a few words,      | 7        |
|                        | checked against the admissible values        |          |
+------------------------+----------------------------------------------+----------+
| ``ecc_correct``        | single-bit faults in data and check bits,    | 6        |
|                        | stuck and soft, corrected data and           |          |
|                        | ``HOST_CE_COUNT``                            |          |
+------------------------+----------------------------------------------+----------+
| ``ecc_uncorrectable``  | double-bit faults, SLVERR reads, partial     | 5.4, 6   |
|                        | writes answered SLVERR with the word         |          |
|                        | unchanged, full write repairs the word,      |          |
|                        | ``HOST_UE_COUNT``                            |          |
+------------------------+----------------------------------------------+----------+
| ``detect_only``        | mode on and off, a change under traffic,     | 6.5, 7   |
|                        | counters in both modes                       |          |
+------------------------+----------------------------------------------+----------+
| ``regs_apb``           | reset values, read-only writes, unmapped     | 9        |
|                        | addresses, ``apb_pstrb_i``, counter clear    |          |
|                        | and a clear racing an event                  |          |
+------------------------+----------------------------------------------+----------+
| ``random_traffic``     | long random traffic with backpressure and    | all      |
|                        | single-bit faults, several seeds             |          |
+------------------------+----------------------------------------------+----------+

6.2 Planned tests
=================

The tests below belong to units that are not built yet. Each is tied to a
corner case of the requirements or to a finding of the design review.

+----------------------------------+----------------------------------------+------------+
| Test                             | Case                                   | Finding    |
+==================================+========================================+============+
| ``repair_write_during_window``   | two stuck bits found by the March, an  | DR-1       |
|                                  | opposing write during the repair       |            |
|                                  | window, also with the CAM full and the |            |
|                                  | word unrepaired                        |            |
+----------------------------------+----------------------------------------+------------+
| ``march_transition_restore``     | stuck bit opposite the data plus a     | DR-2       |
|                                  | rise-transition fault, host reads      |            |
|                                  | right after release                    |            |
+----------------------------------+----------------------------------------+------------+
| ``repair_latency``               | repair time from the last read of the  | DR-3       |
|                                  | failing element                        |            |
+----------------------------------+----------------------------------------+------------+
| ``repair_latency_contention``    | saturating partial writes to the bank, | DR-4       |
|                                  | CAM full, next free spare faulty       |            |
+----------------------------------+----------------------------------------+------------+
| ``cancel_home_row_faulty``       | victim home row with two failing bits  | DR-5       |
+----------------------------------+----------------------------------------+------------+
| ``cancel_not_cancellable``       | victim whose home row was found        | DR-5       |
|                                  | multi-fault                            |            |
+----------------------------------+----------------------------------------+------------+
| ``boot_march_stuck_column``      | stuck column in one bank and a         | DR-6       |
|                                  | two-fault word in another              |            |
+----------------------------------+----------------------------------------+------------+
| ``ue_in_ce_flood``               | uncorrectable read inside a flood of   | DR-7       |
|                                  | correctable reads                      |            |
+----------------------------------+----------------------------------------+------------+
| ``lock_hold_back_to_back``       | cancellation then an aged March        | DR-9       |
|                                  | element on one word, host write        |            |
|                                  | waiting, hold measured                 |            |
+----------------------------------+----------------------------------------+------------+
| ``repair_read_found_pair``       | host read finds an unlisted two-fault  | S-1        |
|                                  | word, full write before migration      |            |
+----------------------------------+----------------------------------------+------------+
| ``cancel_spare_uncorrectable``   | copy-back whose spare read is          | S-2        |
|                                  | uncorrectable                          |            |
+----------------------------------+----------------------------------------+------------+
| ``soft_ue_no_rehome``            | repeated reads of a mapped word with a | S-3        |
|                                  | soft double error                      |            |
+----------------------------------+----------------------------------------+------------+
| ``march_correctable_restore``    | soft flip in the base plus a           | S-4        |
|                                  | transition fault                       |            |
+----------------------------------+----------------------------------------+------------+
| ``restore_before_init``          | saved table restored under             | S-5        |
|                                  | ``init_hold_i``, then ``GO``           |            |
+----------------------------------+----------------------------------------+------------+
| ``boot_march_repair_order``      | two-fault home rows found during the   | S-6        |
|                                  | boot March                             |            |
+----------------------------------+----------------------------------------+------------+
| ``march_host_write_locked``      | host write landing mid-March on the    | corner     |
|                                  | locked word                            | case       |
+----------------------------------+----------------------------------------+------------+
| ``spare_turns_faulty``           | hard faults appearing in a mapped      | corner     |
|                                  | spare                                  | case       |
+----------------------------------+----------------------------------------+------------+
| ``cam_full_unrepaired``          | multi-fault word, CAM full, nothing to | corner     |
|                                  | cancel, log and interrupt              | case       |
+----------------------------------+----------------------------------------+------------+
| ``scrub_flip_during_rmw``        | soft flip between a scrub read and its | corner     |
|                                  | write-back during a partial write      | case       |
+----------------------------------+----------------------------------------+------------+
| ``cancel_races_burst``           | cancellation copy-back under a burst   | corner     |
|                                  | to the same word                       | case       |
+----------------------------------+----------------------------------------+------------+
| ``scrub_writeback_loses``        | host write accepted between a scrub    | 7          |
|                                  | read and its write-back                |            |
+----------------------------------+----------------------------------------+------------+

DR-8 and DR-10 are covered by the March coverage run of section 8, and DR-11
by ``make synth``.

--------------
7 Cover points
--------------

The cover points below are collected by the top-level tests and reported by
``make coverage`` once it runs. Each one must be hit at least once.

+--------------------------------+----------------------------------------------+
| Cover point                    | Event                                        |
+================================+==============================================+
| ``burst_kind``                 | each burst type, length class and size, on   |
|                                | reads and writes                             |
+--------------------------------+----------------------------------------------+
| ``narrow_merge``               | two or more narrow beats merged into one     |
|                                | word access                                  |
+--------------------------------+----------------------------------------------+
| ``strobe_zero``                | a write beat with all strobes low            |
+--------------------------------+----------------------------------------------+
| ``wif_full``                   | a partial beat waiting on a full in-flight   |
|                                | write table                                  |
+--------------------------------+----------------------------------------------+
| ``wif_hazard``                 | an access waiting on an in-flight partial    |
|                                | write to its row                             |
+--------------------------------+----------------------------------------------+
| ``bank_conflict``              | read and write beats to one bank in one      |
|                                | cycle                                        |
+--------------------------------+----------------------------------------------+
| ``rbuf_full``                  | a read beat held back by a full R buffer     |
+--------------------------------+----------------------------------------------+
| ``ar_limit``, ``aw_limit``     | 8 reads or 8 writes outstanding with another |
|                                | waiting                                      |
+--------------------------------+----------------------------------------------+
| ``w_before_aw``                | 8 W beats held ahead of their AW             |
+--------------------------------+----------------------------------------------+
| ``unsupported_burst``          | each unsupported case, on reads and writes   |
+--------------------------------+----------------------------------------------+
| ``ecc_status``                 | clean, corrected, known pair and             |
|                                | uncorrectable in stage C                     |
+--------------------------------+----------------------------------------------+
| ``rmw_error``                  | a partial write dropped on an uncorrectable  |
|                                | read                                         |
+--------------------------------+----------------------------------------------+
| ``detect_only_switch``         | a mode change with beats in flight           |
+--------------------------------+----------------------------------------------+
| ``reset_busy``                 | reset with each channel busy                 |
+--------------------------------+----------------------------------------------+
| ``first_cycle_access``         | an APB transfer and an AXI valid in the      |
|                                | first cycle after reset                      |
+--------------------------------+----------------------------------------------+
| ``counter_clear_race``         | a counter clear in a cycle with an event     |
+--------------------------------+----------------------------------------------+
| ``apb_error``                  | PSLVERR on a read and on a write             |
+--------------------------------+----------------------------------------------+

------------------------------
8 Targets and measurement
------------------------------

The table below gives each measured target, the make target that measures
it, and whether it is measured in this release.

+------------------------------------+----------------------------+----------------+
| Target                             | Measured by                | State          |
+====================================+============================+================+
| read latency exactly 5 cycles      | ``read_latency`` in ``make | this release   |
| without contention                 | test``                     |                |
+------------------------------------+----------------------------+----------------+
| 0.9 beats per cycle or more        | ``throughput`` in ``make   | this release,  |
|                                    | test``                     | without scrub  |
|                                    |                            | and March      |
+------------------------------------+----------------------------+----------------+
| host held 12 cycles at most on a   | planned lock tests in      | later          |
| locked word                        | ``make test``              |                |
+------------------------------------+----------------------------+----------------+
| two-fault word served from a spare | ``repair_latency`` tests   | later          |
| within 256 cycles                  | in ``make test``           |                |
+------------------------------------+----------------------------+----------------+
| March pass detects 99% of stuck-at | ``make campaign``, gated   | later          |
| and transition and 90% of coupling |                            |                |
| faults                             |                            |                |
+------------------------------------+----------------------------+----------------+
| failures under both repair         | ``make campaign``, printed | later          |
| policies                           | only                       |                |
+------------------------------------+----------------------------+----------------+

The throughput test runs three mixes of uniform random full-word single-beat
and burst traffic, each for 20,000 cycles after the first response: reads
only, writes only, and reads and writes together. ``axi_rready_i`` and
``axi_bready_i`` stay high. The figure is the number of R and W beat
handshakes divided by the cycles, and every mix must reach 0.9.

The campaign places faults one at a time over rows in service and free
spares, runs one transparent pass at a compressed interval, and prints the
misses by fault kind. Its reliability part scales Poisson arrivals from the
ratio of hard-error rates of 10^-10 and 10^-11 to a soft-error rate of 10^-7
in "Reliability of ECC-Based Memory Architectures with Online Self-Repair
Capabilities", section "Reliability Evaluation", and prints the failures
under UE_ONLY and SPARE_WHILE_LAST.

-------------
9 CI targets
-------------

The table below lists the make targets, what each runs and when it joins CI.

+--------------+----------------------------------------------------+----------------+
| Target       | Runs                                               | CI             |
+==============+====================================================+================+
| ``lint``     | Verilator ``-Wall`` and slang on the synthesis and | this release   |
|              | the simulation builds, every waiver with a reason  |                |
+--------------+----------------------------------------------------+----------------+
| ``test``     | unit and top-level tests on fixed seeds,           | this release   |
|              | assertions on, random initial state, with the      |                |
|              | metrics of section 8                               |                |
+--------------+----------------------------------------------------+----------------+
| ``elab``     | synthesis reads the whole design and finds no      | this release   |
|              | unintended latch, combinational loop, undriven or  |                |
|              | multiply driven net                                |                |
+--------------+----------------------------------------------------+----------------+
| ``mutants``  | the share of the 30 one-line mutants of every unit | this release   |
|              | whose own tests pass, each against the test named  |                |
|              | in the mutant table                                |                |
+--------------+----------------------------------------------------+----------------+
| ``coverage`` | 90% of lines and branches under Verilator, every   | later          |
|              | exclusion with a reason, and the cover points of   |                |
|              | section 7                                          |                |
+--------------+----------------------------------------------------+----------------+
| ``formal``   | SymbiYosys proofs at small sizes of the remap CAM  | later          |
|              | invariants and of the scrub race with host         |                |
|              | read-modify-writes, each also as concurrent SVA in |                |
|              | the simulator                                      |                |
+--------------+----------------------------------------------------+----------------+
| ``model``    | the Murphi models of word ownership and of the     | outside CI     |
|              | bank pipeline                                      |                |
+--------------+----------------------------------------------------+----------------+
| ``synth``    | full-size synthesis with the macro count           | outside CI     |
+--------------+----------------------------------------------------+----------------+
| ``pnr``      | synthesis, place and route, equivalence of the     | release        |
|              | routed netlist and a gate-level test               |                |
+--------------+----------------------------------------------------+----------------+

---------------
10 Known limits
---------------

The limits below hold for this release.

* No unit at the top level fills the fault table yet, so known-pair
  correction is covered only by the ``hf_bank_pipe`` unit testbench.
* Only the initialization sweep drives a maintenance port at the top level,
  so lock waits, aged maintenance and the 12-cycle host hold are covered only
  by the unit testbench until the March, remap and scrub units are built.
* Latency and throughput are measured without scrub and March traffic. Both
  are measured again when those units are built.
* The counters cannot reach saturation in simulation. Their saturating
  branch is a coverage exclusion for that reason.
* Verilator does not check the sequence operators ``or``, ``within`` and
  ``[->N]``, so the assertions do not use them.
* ``make model`` was not run for this plan, and the findings of the Murphi
  models are not yet part of the interface specification.
