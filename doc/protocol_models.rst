.. ----------------------------------------------------------------------------
.. protocol_models.rst : Murphi models of word ownership and the bank pipeline
.. ----------------------------------------------------------------------------

======================================
Heathfield-BISR protocol models
======================================

1 Models
========

Two Murphi models check the rules by which the host, the scrub slot, the
transparent March and the remap sequencer share a word. They were written and
checked before the RTL of hf_remap, the March element engine and hf_scrub.
Both are explicit-state models run by Rumur.

``dv/model/hf_ownership.m`` models the messages. Every source sends one
request at a time to the bank, the bank serves it atomically when the word's
lock and in-flight write allow, and the answer goes back to the source, whose
state must expect it. The sources are the host (read, full write, partial
write as a read and a merged write-back), the scrub slot (read with the watch,
conditional write-back, verify read), the March element (raw R1 under a new
lock, the inverted base written and read, the base restored and read, fault
table written at release), and the repair sequencer (spare test, migration,
cancellation with its home-row test and copy-back, re-home). Diagnosis is the
set of rules that turns read and element results into repair needs.

``dv/model/hf_bank_pipe.m`` models one bank cycle by cycle. Stage L
arbitrates with the priority table of the architecture (section 4.2), checks
the lock and the in-flight write table, writes the array or reads it, and the
read travels through A and S to C, where its owner takes the result. It holds
the lock, the in-flight write table, the scrub watch, the fault table, one CAM
entry and the host alternation and maintenance round robin. The only stalls
are the ones the plan states: a locked word, a word with an in-flight write,
a lock request while a sequence is open or a host beat waits on the word.
There are no bypasses, because every write reaches the array in L.

2 Sizes and abstractions
========================

Both models use the smallest sizes at which requests still collide. The
table below lists them.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Item
     - Ownership model
     - Pipeline model
   * - Logical words
     - 2
     - 2
   * - Spare rows and CAM entries
     - 2
     - 1
   * - Fault-table entries
     - one per row (never full)
     - one per row (never full)
   * - In-flight write entries
     - 1 (one host)
     - 2 (never full)
   * - Data
     - 2 data bits on cells 0 and 1, one further bit for soft flips
     - 2 bits, full writes set bit 1, partial writes bit 0
   * - Faults
     - up to 2 latent cells (stuck-at-1 or no-rise), 1 soft flip
     - one row with a known-pair fault or none, 1 soft flip
   * - Traffic
     - unbounded, one host request at a time
     - 2 host beats, 1 element, 1 scrub slot, 1 migration

In the ownership model a word is a value with the set of bits inverted in its
codeword. A read decodes zero errors as clean, one as corrected, the listed
pair of a row in the fault table as corrected, other pairs as uncorrectable,
and three errors as a silent miscorrection, the worst case of a Hsiao code.
A write goes through the row's cells, so a stuck-at cell opposes data with the
other value and a no-rise cell keeps a zero. Every cell starts at one, so a
no-rise cell shows as a transition fault. Faults are placed before the first
access in every combination. Spare 1 starts tested, so a latent cell there is
a spare that failed after its test, and spare 0 starts untested. A second
start state holds a full CAM: word 1 lives in entry 1 with a stuck cell in its
home row, entry 0 is retired, and word 0 carries two stuck cells not yet
found, with one further latent cell anywhere. In the first start state only
word 0 is used and word 1 is idle and fault free.

The element in the ownership model writes the inverted base and then the
base, each followed by a read. With independent cells this finds every stuck
and transition cell, as the two masked elements of the design do.

3 Properties
============

The table below lists what each model checks.

.. list-table::
   :header-rows: 1
   :widths: 34 10 10 46

   * - Property
     - Own.
     - Pipe
     - Statement
   * - No silent data error
     - yes
     - yes
     - Outside an element's lock, the row that serves a word holds its last
       write or decodes as uncorrectable. A three-error word fails.
   * - Maintenance keeps contents
     - yes
     - yes
     - An element, migration or cancellation leaves a word at least as
       readable as it found it (readable, recoverable by an element and the
       fault table, lost), unless a soft flip arrived meanwhile.
   * - Partial write merges current data
     - yes
     - yes
     - The write-back carries the bits of the last write.
   * - CAM
     - yes
     - no
     - Each word at most once among valid entries, valid multi-fault entries
       below RC2F, single-fault entries above RC1F, free entries between the
       pointers, and a retired spare holds a faulty cell.
   * - Fault table
     - yes
     - no
     - A listed row is in service once the repair that moved it is closed.
   * - Ownership
     - yes
     - yes
     - A lock is never taken with an in-flight write on its word, one
       sequence runs at a time, and every answer meets a state that expects
       it.
   * - Progress
     - yes
     - no
     - A waiting request is only ever blocked by an owner that can move, and
       no state is without a move. In the pipeline model the host hold bound
       below stands for progress.
   * - Sequence length
     - no
     - yes
     - A sequence closes within 12 cycles of taking its lock.
   * - Host hold
     - no
     - yes
     - A host beat that waited on a lock passes L within 12 cycles of the
       first cycle it was held.

4 What the models leave out
===========================

Both models are cut down from the design, so the following are not checked:

- Faults that arrive during a sequence (a cell failing between a spare test
  and its use is covered by the latent cell in a tested spare).
- More than two hard cells or more than one soft flip in a run, two hard cells
  and a soft flip in one row, and coupling faults.
- A full fault table or a full in-flight write table.
- Policy UE_ONLY, the diagnosis CAM, its replacement order and its event
  FIFOs. Any repair need may be dispatched at any time, which covers every
  order the policy can choose.
- Detect-only mode, the boot March and reset.
- In the pipeline model, more than two host beats, more than one element,
  scrub slot and migration per run, cancellation and re-home, and ECC beyond
  clean, corrected and uncorrectable. With three host beats the run exceeds
  five minutes.
- AXI ordering, which the port keeps outside the bank.

5 Results
=========

``make model`` runs both models with the settled rules and replays each
counterexample with one rule set back to the plan's. A replay passes when the
model fails with the expected property. The table below gives the results
measured by ``make model`` on the team machine with eight threads for the
settled runs and one for the replays.

.. list-table::
   :header-rows: 1
   :widths: 22 30 14 10 24

   * - Case
     - Rule changed
     - States
     - Time (s)
     - Result
   * - own
     - none
     - 9,537,834
     - 223
     - pass
   * - pipe
     - none
     - 13,293,942
     - 62
     - pass
   * - own_raw
     - migration copies raw
     - 87,306
     - 2
     - fails, case 1
   * - own_element
     - element first, raw copy after
     - 228,777
     - 8
     - fails, case 3
   * - own_cancel
     - copy-back of a raw spare
     - 778,660
     - 26
     - fails, case 4
   * - own_rehome
     - re-home on any uncorrectable read
     - 3,397,136
     - 143
     - fails, case 5
   * - own_restore
     - restore the raw base
     - 5,708
     - 0
     - fails, case 6
   * - pipe_held
     - held beats at host priority
     - 9,194,571
     - 64
     - fails, case 8

The whole target took about ten minutes on a loaded machine. Times depend on
the load, and a run past five minutes fails the target.

6 Decisions for the specification
=================================

The modeller had to settle the following rules, which the specification
takes over:

1. A migration or re-home never copies an uncorrectable word. If its read
   under the lock is uncorrectable after fault-table correction, it releases
   without writing and the word stays in place, flagged. An uncorrectable
   read of a word without a fault-table entry first gets a March element,
   which lists the pair when it finds two cells. A word whose element finds
   fewer than two cells is repaired by its cell count once the host rewrites
   it. This replaces "raw when uncorrectable" in the migration of
   architecture section 6.
2. A cancellation whose spare read is uncorrectable writes nothing, keeps the
   mapping, moves the entry to the multi-fault region (RC1F set to the entry,
   RC2F one above it) and tries the next victim.
3. A word in a spare is re-homed only for cells that an element proved in the
   spare. An uncorrectable read or a recurring scrub correction of a word in a
   spare asks for an element first.
4. An element restores the corrected codeword when R1 was correctable
   (single bit or listed pair) and the raw R1 word otherwise.
5. A cancellation clears the fault-table entry of the freed spare in the same
   step as the copy-back, and a migration clears the old row's entry in the
   step that releases the lock.
6. When a victim joins the multi-fault region, RC1F is set to the victim and
   RC2F to the victim plus one.
7. A host beat that waited on a lock ranks directly below the running
   sequence's next step (above the RMW write-back, remap start and aged
   maintenance). If both host ports hold a waiting beat for the word, the
   read goes first. This also keeps any new lock off the word until both
   have passed.
8. The scrub verify read and the RMW write-back of another word can wait up to
   8 cycles behind the priority-1 steps of an element, which the latency
   budgets must allow for.

7 Counterexamples
=================

Each case below became a top-level test. The initial state is the bank after
the initialization sweep unless stated.

**Case 1: migration loses a recoverable word.**
Initial state: home row of word 0 with two stuck-at cells, both opposing the
data, no fault-table entry. Steps: a read reports the word uncorrectable, the
host writes new data opposing both cells, diagnosis dispatches a multi-fault
migration, the migration copies the raw word into a clean spare. Violated:
maintenance keeps contents (the acknowledged write is lost for good). Fixed by
decision 1.

**Case 2: single-fault repair meets a second cell.**
Initial state: home row of word 0 with stuck-at cells at bits p and q. Steps:
the host writes data opposing p only, a scrub slot corrects and its verify
reads corrected again, so a single-fault repair is queued, the host writes
data opposing p and q, the migration reads the word uncorrectable and copies
it raw. Violated: maintenance keeps contents. The element-first rule at
diagnosis does not help, because no uncorrectable report came before the
dispatch. Fixed by decision 1.

**Case 3: raw copy into a spare that failed after its test.**
Initial state: home row of word 0 with one stuck-at cell opposing the data,
tested spare 1 with a stuck-at cell that arrived after its test. Steps: an
element finds the one cell and a single-fault repair is queued, a soft flip
makes the word uncorrectable, the migration reads it uncorrectable and copies
it raw into the spare, whose cell adds a third error. Violated: no silent data
error (the remapped word can miscorrect). The element-first rule at diagnosis
does not help, because the repair was queued before the word turned
uncorrectable. Fixed by decision 1.

**Case 4: cancellation copies an uncorrectable spare home.**
Initial state: full CAM as in section 2, the spare of word 1 with one stuck-at
cell and a soft flip. Steps: word 0 is found multi-fault, word 1 is the
victim, its home row passes the row test with one failing cell, the copy-back
writes the raw spare word home and the home cell adds a third error. Violated:
no silent data error. Fixed by decision 2.

**Case 5: a spare without a faulty cell is retired.**
Initial state: home row of word 0 with a no-rise cell. Steps: an element
finds the cell and a single-fault repair is queued, a scrub slot writes the
word back, the migration moves the word into a spare before the verify read,
a soft flip hits the spare, the verify read is corrected again and counts as
a hard fault, and the word is re-homed, which retires a spare with no faulty
cell. An uncorrectable word in a spare does the same on every read, until the
spares run out. Violated: a retired spare holds a faulty cell. Fixed by
decision 3.

**Case 6: an element turns a correctable word uncorrectable.**
Initial state: word 0 with a soft flip in its codeword and a no-rise cell
under a one. Steps: an element reads the raw base with the flip, writes its
inverse and restores it, the no-rise cell stays at zero, so the restored word
holds the flip and the transition error. Violated: maintenance keeps contents.
Fixed by decision 4.

**Case 7: aged maintenance overtakes a held host beat.**
Initial state: an element on word 1 in progress, a scrub slot on word 0
waiting since the element started. Steps: a host read of word 1 waits on the
lock from slot 1, the lock is released at slot 11, the aged scrub read takes
slot 12 at priority 3 and a remap start takes slot 13, so the read passes at
slot 14. Violated: host hold of at most 12 cycles. Fixed by decision 7.

**Case 8: a held partial write delays a held read.**
Initial state: an element on word 0 in progress, with a host read and a host
partial write of word 0 both waiting on the lock from slot 1. Steps: the lock
is released at slot 11, alternation passes the partial write first at slot 12,
and its in-flight entry holds the read until the write-back, so the read is
still waiting at slot 13. With an element on the other word starting in the
meantime, its priority-1 steps also keep the write-back out of L until its
slot 10. Violated: host hold of at most 12 cycles. Fixed by decision 7.

8 Running
=========

``make model`` needs the Debian package rumur and gcc. Rumur translates each
model to C, which is compiled with ``-O2 -mcx16`` and run. Outputs, logs and
one result line per case go to ``build/model/``. A missing rumur, a failed
property in a settled run, a replay that does not fail as expected, or a run
past five minutes fails the target. The target runs outside CI.
