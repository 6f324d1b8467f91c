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
arbitrates with the priority order of the repair-bound redesign, checks the
lock and the in-flight write table, and writes the array or reads it. The
word a read returns is taken in L and its owner sees it three cycles later
in C, which the model keeps as a count rather than as pipeline stages. The
model holds the lock, the open
sequence and its slot, the in-flight write table, the scrub watch, the fault
table, one CAM entry, the host alternation and the maintenance round robin.
The priority order, highest first, is the following:

1. the step of the open sequence,
2. a held host read, then a held host write,
3. a chain continuation (``first`` and ``chain``) of the source whose
   sequence ended last,
4. the read-modify-write write-back,
5. the first request of a repair-path sequence (``first`` and ``repair``),
6. maintenance requests that have waited 8 cycles or more,
7. host read and write beats, alternating,
8. other maintenance requests, round robin.

The maintenance work is a transparent pass element with its lock count, a
diagnostic pair (element 0 with ``repair``, element 1 as its chain
continuation), which parks a pass element that has not started, the repair
chain of a
full CAM (copy-back of the victim, test of the freed spare, migration) and a
scrub slot with its watch, conditional write-back and verify read. Elements
take the lock at slot 0, write test patterns at slots 2 to 6, restore the
word at slot 8 and close at slot 11. The remap sequences keep the port
contract at its extremes: each makes its write at slot 4 or slot 10 and ends
with it or with a close at slot 11, chosen freely per sequence. The freed
spare test is a sequence of eight physical accesses at slots 0 to 7. The only
stalls are the ones the rules state, and there are no bypasses, because every
write reaches the array in L.

The pipeline model also holds the two diagnosis entries of the bank that its
pair and its repair chain serve, in the order in which diagnosis took them
(architecture, section 9.3). A pair is picked only while the bank runs no
repair and no older entry has a multi-fault repair pending. A repair is
dispatched only while no older entry wants a pair or runs one. A pair ends
for diagnosis at element 1's close and a repair at the migration's spare
write, which is earlier than diagnosis can see either, so the next item may
start sooner in the model than in the design. An entry taken as a
single-fault entry holds no pair, and it keeps its age when it later turns
multi-fault (option ``LATE_MULTI``).

The rules of the ownership model are unchanged by the redesign. It serves
every request atomically and lets any source act between any two steps of
another, so the back-to-back chain, the merged pair report and the home-row
test ahead of need are orders that it already covers. A pair whose elements
each find one cell ends where the model's single element ends, because host
requests in the gap between the two elements are steps that the model already
allows between any two requests.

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
     - 2 bits and a test pattern value, full writes flip bit 1, partial
       writes bit 0
   * - Faults
     - up to 2 latent cells (stuck-at-1 or no-rise), 1 soft flip
     - a word with two unlisted cells (pair runs) or two listed cells (chain
       runs), 1 soft flip on a row without them
   * - Traffic
     - unbounded, one host request at a time
     - host reads without end, 1 or 2 host writes, and per run one of a pass
       element, a pair, a repair chain, each with or without a scrub slot,
       or a pair and a repair chain of two diagnosis entries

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

The ownership model explores 720,652 states, where it explored 9,537,834
before four reductions. Each removes only states that no property tells
apart from states that remain, except the host waits of the first, whose
check a new invariant takes over. Every state is stored exactly, because
Rumur has no hash compaction.

- The host, the scrub slot and the March element offer the first request of
  a sequence only when the bank can take it. A first request that waits
  changes nothing, so offering it later reaches the same states, while its
  wait repeated every state of the sequence that blocked it with up to seven
  host requests. This took out most of the states. Requests inside a
  sequence (the scrub write-back and verify read, the remap's requests)
  still wait, and the invariant that a lock owner can always move takes the
  place of the waits that were left out.
- A background test of a free spare reads no word and writes only its own
  row, so it commutes with every step except a repair start, which reads
  the tested flag and the pointers. It is therefore offered only while a
  repair need waits, which keeps every order that a start can see.
- The scrub watch is dropped at the end of a slot without a write-back. It
  gates only that slot's write-back, and the next slot arms it again.
- In the full-CAM start the further latent cell is not placed on the
  retired row 2, which is never read again.

The window in which a soft flip excuses a remap sequence from the rank check
now opens when the sequence takes the lock and reads the rank, not when the
sequence is decided, which makes the check stricter. Cover points show that
requests still wait on locks and on partial writes, that a scrub write-back
still meets a disarmed watch, and that the cancellation, the multi-fault
region and the retirement of a spare are all reached.

In the pipeline model a host read stream is cheap, because a read changes no
state beyond its own beat, so reads never run out. That is what lets a pass
element count 16 cycles of beats to its word. Writes are limited per run. An
element lists a row with two cells at its close or not, chosen when it is
offered, and element 1 of a pair always lists it, which stands for the merged
mask. Element masks and counts are not modelled. The test of the freed spare
always passes.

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
       sequence runs at a time, no host write or write-back lands on a word
       locked by another source (the close cycle included), and every answer
       meets a state that expects it.
   * - Test patterns
     - no
     - yes
     - No host read, read-modify-write read, scrub read or owner's first read
       sees an element's or a spare test's pattern.
   * - Scrub write-back
     - no
     - yes
     - A conditional write-back that lands carries the last write of its
       word, and one that had to wait is dropped.
   * - Order
     - no
     - yes
     - A chain continues only with no other sequence opened since its last
       sequence ended, and the mapping of a word never changes while a partial
       write to it is in flight.
   * - Progress
     - yes
     - yes
     - A waiting request is only ever blocked by an owner that can move, a
       lock owner always has a next request that can pass, and no state is
       without a move. In the pipeline model every reachable state can
       return to an idle bank (a Rumur liveness property).
   * - Sequence length
     - no
     - yes
     - A sequence closes within 12 cycles of its first access, the scrub slot
       with a waiting write-back included.
   * - Host hold
     - no
     - yes
     - A held host read or write passes L within 12 cycles of the first cycle
       it was held, whether the lock came before the beat or was taken while
       it was offered.
   * - Chain gap
     - no
     - yes
     - A chain continuation passes L within 2 cycles of being offered, or 6
       when a host partial write to its word passed in the gap (section 6,
       decision 11).

   * - Repair start
     - no
     - yes
     - The first request of a repair-path sequence passes L within 16 cycles
       of being offered, the arbiter's part of terms T4 and T8 of the repair
       budget. The count never restarts, so this is stricter than
       ``RepairStartBound_A``, which restarts it when a repair-path sequence
       of another source passes first.

Each pipeline run also has cover points, and a cover point that is never
reached fails the run. They show that a held read waits for the close, that
a held partial write and a held read wait together, that a held beat waits
the whole 12 cycles, that a pass element's lock count runs out, that a scrub
write-back is dropped and also waits, that a chain continuation opens
without a gap, after the whole 2-cycle gap and after the whole 6-cycle gap,
and that a repair chain follows a pair and a pair follows a repair chain.

4 What the models leave out
===========================

Both models are cut down from the design, so the following are not checked:

- Faults that arrive during a sequence (a cell failing between a spare test
  and its use is covered by the latent cell in a tested spare).
- More than two hard cells or more than one soft flip in a run, two hard cells
  and a soft flip in one row, and coupling faults.
- A full fault table or a full in-flight write table.
- Policy UE_ONLY, the diagnosis CAM, its replacement order and its event
  FIFOs. In the ownership model any repair need may be dispatched at any
  time, which covers every order the policy can choose.
- Detect-only mode, the boot March and reset.
- In the ownership model, a host request that waits on a lock. The host
  offers a request only when the bank can take it (section 2).
- The diagnosis side of the redesign beyond the order of one pair and one
  repair of a bank: the merged pair report and its intake level, the report
  paths of the March and the scrub, the event queue merge and its hand-off
  to the scrub demand queue, and the syndrome kept with a flag.
- The remap side of the chain: the victim's home-row test ahead of need, the
  choice of the next prepared victim, a freed spare that fails its test on
  the chain and the copy-back read found uncorrectable. The pipeline model's
  spare test always passes, so the chain is always three sequences.
- In the pipeline model, more than two host writes, host writes to more than
  two words, a full in-flight write table, more than one pass element, pair,
  chain and scrub slot per run, a pair and a chain with more than one host
  write, and a chain with a scrub slot in one run. The last runs past five
  minutes with a single host write. Remap sequences take only the extreme
  shapes of the
  port contract (write at slot 4 or 10, end with the write or with a close
  at slot 11), and ECC goes no further than clean, corrected and
  uncorrectable.
- The claim of the arbiter, which decides the host accept one cycle ahead
  and can hold the host off for a cycle when a claiming request is blocked.
  The model grants in the exact priority order. The formal proofs of the
  arbiter cover the claim.
- A pass element parked by a pair is offered again as a new request, so its
  age and lock count start again from zero.
- When a pair and a repair chain offer their first requests in one cycle,
  which only the replay of case 15 allows, the model takes the pair first,
  where the arbiter uses its round robin.
- AXI ordering, which the port keeps outside the bank.

5 Results
=========

``make model`` runs both models with the settled rules and replays each
counterexample with its rule set back to the plan's. The pipeline model runs
once per kind of maintenance work. A replay passes when the model fails with
the expected property. The table below gives the results measured by
``make model`` on the team machine (load average 30 to 45 on eight cores),
with eight threads for the settled runs and one for the replays.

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
     - 720,652
     - 56
     - pass
   * - pipe
     - none (pass element, scrub slot, one host write)
     - 1,223,087
     - 35
     - pass
   * - pipe_writes
     - none (pass element, two host writes)
     - 420,711
     - 10
     - pass
   * - pipe_pair
     - none (pair, parked pass element, two host writes)
     - 3,356,054
     - 77
     - pass
   * - pipe_pair_scrub
     - none (pair, scrub slot, one host write)
     - 1,553,979
     - 37
     - pass
   * - pipe_chain
     - none (repair chain, two host writes, gap of 2 cycles only)
     - 1,728,624
     - 49
     - pass
   * - pipe_pair_chain
     - none (a pair and a repair chain of one bank, one host write)
     - 963,908
     - 26
     - pass
   * - own_raw
     - migration copies raw
     - 21,895
     - 0
     - fails, case 1
   * - own_element
     - element first, raw copy after
     - 45,852
     - 2
     - fails, case 3
   * - own_cancel
     - copy-back of a raw spare
     - 121,059
     - 6
     - fails, case 4
   * - own_rehome
     - re-home on any uncorrectable read
     - 377,852
     - 24
     - fails, case 5
   * - own_restore
     - restore the raw base
     - 2,939
     - 0
     - fails, case 6
   * - pipe_held
     - held beats at host priority, no read in the close cycle
     - 39,737
     - 1
     - fails, case 8
   * - pipe_close
     - no read in the close cycle
     - 23,326
     - 0
     - fails, case 9
   * - pipe_pair_rmw
     - chain gap of 2 cycles in every case
     - 22,997
     - 0
     - fails, case 10
   * - pipe_chain_held
     - continuation ahead of held beats
     - 19,811
     - 0
     - fails, case 11
   * - pipe_chain_wait
     - continuation waits on host beats
     - 972
     - 0
     - fails, case 12
   * - pipe_chain_bank
     - other sequences open in the gap
     - 720,941
     - 8
     - fails, case 13
   * - pipe_pair_chain_order
     - pair and repair chain of one bank in any order
     - 531,246
     - 7
     - fails, case 14
   * - pipe_pair_chain_late
     - none (an older entry turns multi-fault behind a younger pair)
     - 1,144,253
     - 17
     - passes
   * - pipe_pair_chain_late_order
     - a repair waits only for older pairs
     - 160,889
     - 1
     - fails, case 15

The whole target took 10 minutes, most of it in translating and compiling
the 20 cases, before the case 15 rule added a 21st. Before the reductions of section 2 the ownership model took
436 seconds on the same machine under a load average of 45 to 65, and 223 to
335 seconds in earlier runs. After them it took 53 to 72 seconds under a
load average of 40 to 57. Times depend on the load, and a run past five
minutes fails the target.

The reductions were also checked by hand against the previous model, with
each of three faults placed in a copy of both. A host write that leaves the
scrub watch armed fails "no silent data error" in both. A lock taken while a
partial write is in flight fails "no circular wait" in the previous model
and "a lock owner can always move" in the current one. A migration that
leaves its old row in the fault table fails "fault table lists only rows in
service" in both. A fourth fault, a copy-back that leaves the freed spare in
the fault table, is found by neither, because no reachable state lists a
spare that is then cancelled.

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
9. A chain continuation takes the lock without waiting for host beats to
   its word, as a repair-path request does, and beats offered at the take
   are held. Otherwise element 1 of a pair waits up to the 16 cycles of the
   pass element's lock count (case 12).
10. While a chain continuation is offered, no other sequence opens in the
    bank, even when the continuation itself is blocked. Otherwise a scrub
    slot or another request opens in the gap and the chain loses its place
    (case 13).
11. The chain gap is 2 cycles, and 6 cycles when a host partial write to the
    continuation's word passes L in the gap. The held partial write must pass
    in the gap to keep its 12-cycle hold, and its in-flight entry keeps the
    continuation off the word until its write-back (case 10). Only a pair
    meets this, because its continuation is on the word that element 0 held
    locked, so a beat held by element 0 is on that word. In the repair chain
    each continuation is on another row than the sequence before it, and the
    run pipe_chain finds no gap above 2 cycles. With this rule the pair's
    term from element 0's first access to element 1's close is 30 cycles,
    not 26.
12. The gap is counted from the close cycle of a sequence that ends with a
    close pulse, because the continuation may take that cycle, and from the
    cycle after the last access of one that ends with ``last``. Cycles in
    which held beats pass count as gap.
13. The lock count of a pass element counts every cycle in which a host beat
    to its word is offered in L, whether or not the beat passes in that
    cycle. A stream of one read a cycle to the word therefore holds the
    element back for 16 cycles, after which it takes the lock and the read
    then offered is held.

Decisions 9, 10, 12 and 13 settle what the redesign leaves open. Decision 11
changes a figure of the redesign (the 2-cycle chain gap and with it the
26-cycle pair term). Case 14 showed a fault in its budget that no rule of
the bank fixes, and the order of service in diagnosis (architecture, section
9.3) now removes it. Case 15 showed a path around that order, which the
rule that a repair waits for every running pair of its bank closes.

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
slot 10. Violated: host hold of at most 12 cycles. Fixed by decision 7. The
read that may pass in the close cycle (architecture, section 4.5) also
prevents this case, so its replay sets both rules back to the plan's.

The cases below come from the repair-bound redesign. Slot 0 is the cycle in
which element 0 of a diagnostic pair takes the lock on word W, which it does
without waiting for host beats. A top-level test builds each case with a
pair requested for W (two stuck cells placed in W and an uncorrectable host
read of W) and host beats offered to W from the AXI port at the stated
slots, and checks the hold of every beat and the cycle of element 1's first
access with the bank's assertions.

**Case 9: a write taken with the lock waits 13 cycles.**
Stimulus: a host read and a host full write of W are offered in slot 0.
Expected: both are held from slot 0, the read passes in the close cycle at
slot 11 and the write at slot 12. Seen without the read at close: the read
passes at slot 12 and the write at slot 13. Violated: host hold of at most 12
cycles. Fixed by the read in the close cycle (architecture, section 4.5),
which the model now checks.

**Case 10: a held partial write stretches the pair's gap.**
Stimulus: a host partial write of W is offered in slot 0. Expected under the
redesign: element 1's first access by slot 13, two cycles after element 0's
close. Seen: the write is held, cannot pass in the close cycle, and passes
at slot 12. Its in-flight entry keeps element 1 off W until the write-back
at slot 16 (or, when the read was uncorrectable because element 0 left the
pair unlisted, until the entry is freed for slot 17), so element 1 passes at
slot 17, six cycles after the close. Violated: chain gap of at most 2
cycles. Fixed by decision 11, which the architecture takes over: a chain
waits at most 6 cycles for a held partial write on its word
(``ChainWaitBound_A``), and the repair budget counts the 6 cycles
(architecture, section 12.1).

**Case 11: a continuation ahead of a held write.**
Stimulus: a host full write of W is offered in slot 0. Expected: the write
passes at slot 12 and element 1 follows at slot 13. Seen when the
continuation may take the close cycle although a beat is held: element 1
takes W at slot 11 and the write waits through element 1 until slot 23.
Violated: host hold of at most 12 cycles. Fixed by the redesign's rule that
a chain continues only behind held beats.

**Case 12: element 1 waits on host reads.**
Stimulus: one host read of W offered in every cycle from slot 0 on. Expected:
element 1 passes L at slot 11 or 12 (the held read passes in the close
cycle). Seen when a chain continuation waits on host beats like a pass
element: every new read to W passes ahead of element 1 for up to 16
cycles. Violated: chain gap of at most 2 cycles. Fixed by decision 9.

**Case 13: a scrub slot opens in the pair's gap.**
Stimulus: a host partial write of W offered in slot 0 and a scrub slot on
another word Y requested during element 0. Expected: element 1 passes at
slot 17 as in case 10, with the scrub slot after it. Seen when other
sequences may open while the continuation is blocked: the partial write
passes at slot 12, the scrub read opens its slot at slot 13 while element 1
waits on the in-flight entry, and element 1 has to wait for the scrub slot
to end and then loses its rank as a continuation. Violated: a chain runs its
sequences back to back (the model's order property), and with it the chain
gap. Fixed by decision 10.

**Case 14: a repair chain waits behind a whole pair.**
Stimulus: a diagnostic pair on word W of a bank, and the remap command of a
repair chain for another word of the same bank, whose copy-back is offered
in the cycle in which element 0 of the pair takes the lock, with no host
writes. Expected under
the repair budget: the chain's first access passes L within 20 cycles of
its offer (T8), because the work ahead of it is one open sequence. Seen: the
pair's element 1 is a chain continuation and ranks above the chain's start,
so the copy-back waits for element 0 and for element 1 and passes after
more than 20 cycles. Held beats and a held partial write in
the pair's gap add up to 6 more. The same holds the other way round: a pair
offered just after a repair chain started waits for the copy-back, the
spare test and the migration. Without host writes the longest start wait
that the model finds is 30 cycles, a pair behind a repair chain. Violated:
repair start within 20 cycles, the bound of the budget at the time. Fixed
outside the pipeline: diagnosis serves the pairs and repairs of a bank in
the order in which it takes their findings, so a pair and a repair chain of
one bank never compete for a start, and the one that comes second counts
the first as an item ahead in its queued bound (architecture, sections 9.3
and 12.2). The pipeline model now holds that order, and the run
pipe_pair_chain checks a pair and a repair chain of one bank, taken in
either order, with one host write. The replay pipe_pair_chain_order starts
both at any time and fails as before.

**Case 15: an older entry turns multi-fault behind a younger pair.**
Stimulus: under UE_ONLY, word R of a bank has one cell found by a pass
element, so its entry is pending as single-fault and is not dispatched.
Word P of the same bank is then read uncorrectable and gets a pair, which a
single-fault entry does not hold back. While P's pair is offered, a pass
report proving a second cell in R is merged. R's entry keeps its age and
turns multi-fault, and its repair is dispatched, because only an older
pair holds a repair back. R's chain offers its first sequence (a copy-back,
or the migration when the CAM has room) in the cycle in which element 0 of
P's pair passes L. Expected: diagnosis serves the two in the order of their
ages (architecture, section 9.3), so R's first access passes L within 16
cycles of its offer (T8). Seen: the pair's element 1 continues element 0
at priority 3 ahead of the repair start at priority 5, and R's first
request waits for both elements. The table below gives the trace of
pipe_pair_chain_late, with no host traffic, and cycle 0 the cycle of
element 0's first access. The run stops at cycle 16, and the last two rows
follow from the priority order.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Cycle
     - Stage L
     - R's first request
   * - before 0
     - diagnosis takes R as single-fault, then P, picks P's pair, turns R
       multi-fault and dispatches it
     - offered with element 0
   * - 0
     - element 0 of P's pair takes the lock on P
     - waits 1 cycle
   * - 1 to 10
     - element 0, slots 1 to 10
     - waits 2 to 11 cycles
   * - 11
     - element 0 closes, element 1 takes the close cycle as its chain
       continuation
     - waits 12 cycles
   * - 12 to 16
     - element 1, slots 1 to 5
     - waits 13 to 17 cycles, past 16 at cycle 16
   * - 22
     - element 1 closes
     - waits 23 cycles
   * - 23
     - R's first request
     - passes L

When the arbiter's round robin takes R's first request ahead of element 0
instead, the pair waits for the whole chain, which is worse. The wait does
not break the 256-cycle bound of R, which needs no pair (T7 to T10, 87
cycles, and at most one pair ahead), but it breaks the order that section
9.3 states, and T8 of section 12.1 does not hold for R. Diagnosis now
holds a repair back while any pair of its bank runs (architecture, section
9.3). pipe_pair_chain_late checks the case under that rule with one host
write and passes, and the replay pipe_pair_chain_late_order turns the rule
off (``REPAIR_AFTER_PAIR``) and fails as above.

8 Running
=========

``make model`` needs the Debian package rumur and gcc. Rumur translates each
model to C with state packing off, which is compiled with ``-O2 -mcx16`` and
run with its seen-state set allocated whole (1 GiB), because growing the set
stops every thread and on a loaded machine stretched a one-minute run past
five minutes. Outputs, logs and one result line per case, with its states
and seconds, go to ``build/model/``. Every case runs, and the target then
prints every result line and fails if any case failed. A missing rumur, a
model that does not translate or compile, a failed property, a deadlock or
an unreached cover point in a settled run, a replay that does not fail with
its expected message, or a run past five minutes fails the target. A known
failure (``MODEL_KNOWN_FAIL`` in the make fragment) is reported as KNOWN
while it fails with its expected message, and fails the target once it
passes, so that the list is kept current. The target runs outside CI.
