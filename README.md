# Heathfield-BISR

Heathfield-BISR is an in-field memory reliability controller for 256 KiB of
on-chip SRAM. It serves eight banks of 4,096 words of 64 data bits, each word
stored as a Hsiao SEC-DED (72,64) codeword, behind an AXI4 slave port and an
APB4 register file. Each bank has 64 spare rows behind a two-ended remap CAM.
A transparent March test and a patrol scrub run word by word while traffic
flows, and hard faults that they or a read find are diagnosed and repaired
online. The block targets ASAP7 at 425 MHz on one clock.

```
 AXI4 ──► hf_axi_port ──► one read beat and one write beat a cycle
             ▲                  │ bank = addr[5:3], row = addr[17:6]
             │ R, B             ▼
             │      ┌── hf_bank x8 ───────────────────────────────────────┐
             └──────┤ hf_bank_pipe   L ► A ► S ► C, arbitration, word     │
                    │                lock, in-flight writes, fault table │
                    │ hf_remap       64-entry two-ended CAM, sequencer   │
                    │ hf_march_elem  transparent March element engine    │
                    │ hf_ecc         encode, syndrome, correct           │
                    │ hf_sram_wrap   4,160 x 72, one port                │
                    └──▲─────────▲───────────▲────────────┬──────────────┘
                       │elements │pairs and  │scrub slots │events, demand
                       │         │repairs    │            │
                  hf_tmarch ◄── hf_diag ◄── hf_scrub ◄────┘
        (pass, boot March,   (32-entry CAM,  (patrol, demand
         initialization)      policy, log)    queue, one slot)
                                   │ records, outcomes
 APB4 ──► hf_regs (controls, status, counters, remap read-out and restore,
                  error log, interrupt) ──► irq_o
```

## Features

The table below lists what this release contains and how far it runs in the
tests.

| Function | State |
|---|---|
| AXI4 slave: INCR and WRAP bursts, AxLEN to 255, AxSIZE 0 to 3, narrow write merge, 8 reads and 8 writes outstanding, SLVERR responses | built, tested |
| Bank pipeline: priority table, one sequence per bank, chain continuations taken in the close cycle, the slot kept for a waiting chain or repair start with no new partial write ahead of it, word lock taken only on a write table with room, held host beats with a 12-cycle bound, 16-cycle lock count for pass elements, 4-entry in-flight write table, read-modify-write, fault table with known-pair correction, scrub port with a registered request and ready, scrub steps to the physical row with a watch on it, 2-entry event queue that merges events of one row, hands an uncorrectable row it cannot hold to the demand scrub and announces its head of the next cycle for both outcomes of the take | built, tested |
| Hsiao (72,64) SEC-DED with syndrome, bit position and detect-only mode | built, tested |
| Remap CAM: RC2F and RC1F allocation, spare test, migration, re-home, tested-ahead entries, per-pass free-spare test, two victims prepared ahead of need, cancellation as one back-to-back chain (copy-back with a home-row check, test of the freed spare, migration), a victim whose preparation was cut tested on the chain within its bound, a repair that takes the place of a waiting background test | built, tested |
| Transparent March: two Gray-ordered elements per word, raw base, corrected restore, fault-table write before release; diagnostic pairs in each bank's engine as one chain with one merged report, ahead of pass elements that have not started | built, tested |
| Boot March C- over all 4,160 rows, spare rows first, then the initialization sweep | built, tested |
| Patrol and demand scrub: patrol walk at a registered interval, 4-entry demand queue of corrected host reads and handed-over uncorrectable words, one slot of read, conditional write-back and verify read, reports to diagnosis | built, tested |
| Diagnosis: 32-entry CAM, UE_ONLY and SPARE_WHILE_LAST policies, per-bank diagnostic pairs before repair, intake grants a cycle ahead of the take with every ready from a register, pair reports announced and taken first at the intake, intake wait bound of 42 cycles for sources not held back for room, findings of a bank served in the order taken, no repair dispatched beside a running pair of its bank, held repairs renewed in age when released, dispatch and replacement, flag with its syndrome and hold-off, scrub findings, deferral of findings without room, error-log records | built, tested |
| APB4 registers: controls, status, eleven event counters, remap read-out, allocation requests for restore, `init_hold_i` strap, 32-record error log, nine interrupt sources with enables | built, tested |

## Measured results

Each figure below names the make target that measured it. The figures come
from the top-level tests on seed 1 unless stated.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Read latency without contention, clean and corrected | exactly 5 cycles | 5 and 5 | `make test` (`latency`) |
| Uniform random full-word traffic, March and scrub at their reset rates | 0.9 beats per cycle | 1.83 beats per cycle with single-beat bursts (0.92 read and 0.91 write), 1.92 with bursts; 0.98 reads only, 0.98 writes only | `make test` (`scrub_throughput`, `throughput_mixed`, `throughput_read`, `throughput_write`) |
| One transparent pass, stuck-at faults detected | 99% | 99.86% (4,207 faults, 6 misses) | `make march-pass` |
| One transparent pass, transition faults detected | 99% | 99.86% (4,207 faults, 6 misses) | `make march-pass` |
| One transparent pass, intra-word coupling faults detected | 90% | 98.65% (4,207 faults, 57 misses; inversion 99.93%, idempotent 96.39%, state 99.64%) | `make march-pass` |
| Two-fault word found by a read with nothing of its bank ahead, served from a spare, derived worst case | within 256 cycles, no write lost | 194 cycles with prepared victims, 224 with none prepared (doc/architecture.rst, section 12.1), with the repair-start and chain waits of the arbiter proven at small sizes | derivation, `make formal` |
| Two-fault word found by a pass element, derived worst case | within 256 cycles | not met by construction, see the known issues | derivation |
| Two-fault word found by a pass element, measured with the other seven banks crowding the March's report lane and the diagnosis intake | within 256 cycles, no write lost | 31 and 31 cycles (seeds 1 and 2); 410 and 1,064 with diagnosis also kept without room for the March. Missed, see the known issues | `make test` (`repair_pass_found_worst`, `repair_pass_found_crowd`) |
| Two-fault word served from a spare, measured | within 256 cycles, no write lost | 23 found by the March, 43 found by a read, 74 with the CAM full, 95 under back-to-back beats to the word, 74 in the built worst case, 88 with a freed spare failing on the chain, 67 from its first access for a chain with both victims tested on it (derived 90), 78 during a flood of corrected reads, 102 and 62 at worst in the random repair test (seeds 1 and 2), 47 to 48 for eight words of eight banks read back to back, 56 at worst with the eight pair reports meeting in the pair lane | `make test` (`repair_latency*`, `repair_read_found_pair`, `repair_word_traffic`, `repair_worst_case`, `chain_*`, `ue_in_ce_flood`, `repair_random`, `pairs_eight_banks`, `pair_reports_crowded`) |
| Two-fault word queued behind pairs and repairs of its bank | within 256 cycles | 66, 134, 202 and 270 cycles for four words of one bank found in consecutive beats with the CAM full. Derived worst case 256 + 67 p + 164 r for p pairs and r repairs ahead (949 for the fourth word). Missed, see the known issues | `make test` (`repair_queued_bank`, `repair_queued_bank_target`) |
| Chain link and repair start behind a full in-flight write table | chain link within 6 cycles of the close, migration within 38 cycles of the pair's close (doc/architecture.rst, sections 4.3 and 12.1) | 6 and 11 | `make test` (`lock_full_table`) |
| Host held on a locked word | at most 12 cycles | 11 with the March, 12 under back-to-back reads and writes to the word; proven at small sizes for held reads and writes | `make test` (`march_host_hold`, `repair_word_traffic`), `make formal` |
| Clock, worst register-to-register setup slack at the slow corner | 425 MHz (2,353 ps), slack of 0 or more | +44 ps by the estimate of the whole design after buffering and clock tree (AXI write issue register to the boot March request), +26.5 ps in a bank module alone (remap sequencer request to the write data of a home-row macro); -278.0 ps with ideal clocks and unbuffered nets on the same path, which the routed hf_bank meets | `make synth` |
| Cells and macros | 56 macros | 338,596 cells, 56 macros | `make synth` |
| Unit layouts at both corners | every net routed, no DRC violation, no negative slack | all six units pass, worst setup slack +20.0 ps at the slow corner (hf_bank), table below | `make pnr` |
| Routed unit netlists against RTL | equal | 6 of 6 equal on this RTL, the macros as black boxes | `make equiv` |
| Synthesized netlist | one top-level test, known control outputs after reset from X | both pass (`corrected_reads` in 3 s, reset from X in 18 s) | `make gate` |
| Line and branch coverage of the RTL, cover properties of the RTL, testbench cover points | 90%, every property and point hit | lines 98.4%, branches 97.5%; 119 of 121 properties hit and 2 excluded; 106 of 106 points | `make coverage` |
| Formal proofs at small sizes | every proof and cover task passes | 12 of 12 | `make formal` |
| Mutants, every row of the table in CI | killed by a test or proved equivalent by eqy, at most two waived | 81 of 81 rows run: 76 killed, 3 proved equivalent by eqy, 2 waived, none surviving | `make mutants` |
| Protocol models | every property holds, each replay fails as expected, each model within 5 minutes | 21 of 21 cases as expected in one run beside other work; the ownership model 10 s, `pipe` 22 s, `pipe_pair` 40 s | `make model` |

The table below gives the unit layouts of `make pnr` on this build, run
after `make synth` from a clean checkout, each unit laid out alone from
syn/config.mk and syn/hf_bisr.sdc. The block is past the cell count of one
layout, so each unit is its own top, with the port budget that the SDC
states once with its reason. hf_bank is laid out once for its eight
instances, and hf_bisr itself holds only the instances and their wiring. A
port between two units gives each side half the period, so no path may
pass through a unit from an input to an output. The diagnosis intake and
the report lanes of hf_tmarch therefore grant a cycle ahead and take from
registered grants, and their readies leave registers. The host and init
ports of a bank take a beat in the cycle it is offered, to keep the read
latency at five cycles and the initialization at a row a cycle, so their
readies follow their valids through the bank. The AXI port and the boot
March drive and take these ports at registers, and the SDC gives them a
quarter of the period on each side and the bank the half between. Slack is
in ps.

| Unit | Cells | Macros | Area (um2) | Utilization | Setup, slow | Hold, slow | Setup, fast | Hold, fast | DRC | Unrouted | Time |
|---|---|---|---|---|---|---|---|---|---|---|---|
| hf_bank | 43,324 | 7 | 19,106 | 41.9% | +20.0 | +50.8 | +378.3 | +18.6 | 0 | 0 | 141 s |
| hf_axi_port | 9,884 | 0 | 1,458 | 44.8% | +162.8 | +22.6 | +353.0 | +12.4 | 0 | 0 | 56 s |
| hf_diag | 53,325 | 0 | 6,827 | 44.4% | +239.5 | +75.5 | +714.8 | +34.2 | 0 | 0 | 171 s |
| hf_tmarch | 15,168 | 0 | 1,870 | 52.0% | +97.5 | +16.3 | +316.9 | +17.8 | 0 | 0 | 57 s |
| hf_scrub | 5,699 | 0 | 722 | 52.7% | +134.8 | +20.6 | +659.8 | +18.0 | 0 | 0 | 52 s |
| hf_regs | 9,855 | 0 | 1,427 | 43.9% | +300.6 | +30.8 | +435.0 | +21.0 | 0 | 0 | 62 s |

The whole-pass figures come from one pass at MARCH_CTRL.INTERVAL 16 on
the RTL of this build, over every row in service and every free spare of
all eight banks, with the scrub off so that the figure is that of the
March alone. Every fault in a
home row or a mapped spare was found. The misses are free spares at the
RC1F pointer, which are tested ahead of need before the fault was placed,
and idempotent couplings in free spares that the four patterns of the spare
test cannot sensitize. The test prints each miss. `make test` runs the same
measurement on the first 7,168 words of a pass (`march_cov_*`).

The table below gives the cells of each unit from the same synthesis run. A
gate counts toward the unit whose registers or macros it feeds.

| Unit | Cells |
|---|---|
| hf_axi_port | 15,504 |
| hf_bank, each of 8 | 31,065 to 31,228 |
| in bank 0: hf_bank_pipe, hf_remap, hf_march_elem, hf_bank_events, hf_sram_wrap, scrub port register, glue | 11,744, 13,090, 3,417, 1,234, 667, 540, 536 |
| hf_tmarch | 13,627 |
| hf_scrub | 4,305 |
| hf_diag | 46,987 |
| hf_regs (with the 32-record error log) | 7,002 |
| top-level glue and port logic | 2,145 |

The fault campaign of `make campaign` is printed and not gated. It places
Poisson hard and soft arrivals at the ratio of λh 10^-10 and 10^-11 to λs
10^-7 of "Reliability of ECC-Based Memory Architectures with Online
Self-Repair Capabilities", section "Reliability Evaluation", with one time unit
taken as 16 cycles, over one March pass with random traffic, the March and
the patrol at interval 16. The table below gives its run on seed 1 of the
RTL of this build.

| | UE_ONLY, λh 1e-10 | SPARE_WHILE_LAST, λh 1e-10 | UE_ONLY, λh 1e-11 | SPARE_WHILE_LAST, λh 1e-11 |
|---|---|---|---|---|
| hard and soft arrivals | 14 and 15,572 | 14 and 15,573 | 2 and 15,578 | 2 and 15,578 |
| silent wrong data | 0 | 0 | 0 | 0 |
| flagged read beats | 449 | 447 | 460 | 461 |
| repairs | 0 | 11 | 0 | 1 |
| unrepaired and deferred words | 0 | 0 | 0 | 0 |

Nearly every flagged read is a double soft error in a word with no hard
cell, because the compressed time gives a patrol pass 32,768 time units.

## Memory macros

ASAP7 has no 4,160 x 72 macro. Each bank places its 4,096 home rows on four
fakeram7_2048x39 macros, two wide and two deep, and its 64 spare rows on
three fakeram7_64x25 macros side by side, so the block has 56 macros.

## Use

The tests run with:

```
make -k -j$(nproc) formal mutants coverage lint elab test
```

`.ci/run` installs what it needs, ccache included, and runs this command.
The stages run side by side in one make, which builds the top-level
testbench once for the tests and the mutants and starts the long runs
first. Each line of its log carries the seconds since the start, and the
log closes with the time at which each stage passed and the load of the
machine during the run. Its last run took 1,879 s (31 minutes) on 8 cores
at a mean one-minute load of 8.3, with 282 tests passed, four known failures
and none failed. Elab was done at 133 s, the proofs at 425 s, lint at
1,568 s, the tests at 1,573 s, coverage at 1,833 s and the mutants at
1,879 s.

Other targets are
`make synth` (full-size synthesis and timing), `make march-pass` (whole
transparent passes, one per fault family and one that wraps into the next
pass), `make campaign` (the fault campaign), `make repair-seeds`
(the random repair test on 16 seeds), `make model`
(protocol models), `make pnr` (layout of each unit), `make equiv`
(routed units against the RTL), `make gate` (the synthesized netlist in the
simulator), and `make clean`, all outside CI.
The tools behind each target and their versions are listed in
tools/README.rst.

| Folder | Contents |
|---|---|
| rtl/ | RTL and the file lists (hf_bisr.f for synthesis) |
| dv/ | testbenches, reference model, formal proofs, protocol models, mutants, coverage gate and exclusions |
| doc/ | specification (interface.rst), architecture, design review, verification plan, protocol models |
| syn/ | timing constraints, macro list and layout settings |
| sw/ | register header |
| tools/ | tool commands and notes |

## Known issues

- A word found by a pass element with two failing bits needs no pair, but
  its report waits in the March's pass lane behind pair reports and earlier
  pass reports of every bank, and at the diagnosis intake it ranks with the
  other sources. Counted term by term, with up to ten reports ahead of it
  each taken within the 42-cycle intake wait, that wait exceeds 500 cycles,
  so this case does not meet the 256-cycle bound by construction
  (doc/architecture.rst, section 12.1). `repair_pass_found_worst` builds
  the case. With the other seven banks crowding the lane and the intake the
  word is served within 31 cycles, but while new uncorrectable words of the
  other banks keep diagnosis without room, the March is held back
  (interface specification, section 8.2) and the word was served 410 and
  1,064 cycles after its element on seeds 1 and 2. The test is a known failure, and
  `repair_pass_found_crowd` runs its crowded round alone, which passes.
  Multi-fault pass reports need a priority of their own in the lane and at
  the intake, and a bound on the room hold.
- A two-fault word queued behind diagnostic pairs or repairs of its bank
  misses the 256-cycle repair target. Its derived worst case is 256 +
  67 p + 164 r cycles for p pairs and r repairs ahead (architecture,
  section 12.2), which is 949 cycles for the fourth of four words of one
  bank found in consecutive beats with the CAM full. `repair_queued_bank`
  measures 270 cycles for that word, and `repair_queued_bank_target`, which
  checks 256 cycles for each of the four, is a known failure. A bank serves
  its pairs and repairs one after another, so the miss grows with the
  queue.
- The sweep bound of a cancellation, 20 cycles for each single-fault
  entry of the bank and 32 more (interface specification, section 3.4), is
  measured with one skipped victim at most. `restore_cancel_skip_unprepared`
  builds the worst skip, a victim tested on the repair path whose
  copy-back then finds two failing bits, and measures 20 cycles from that
  test to the copy-back's close, of which the sweep loses 16 (4,148 cycles
  against 5,536). `restore_cancel_skip_home_bad` skips a prepared victim
  (9 cycles, 4,137 against 5,512), `restore_cancel_before_go` and
  `restore_cancel_during_sweep` measure one cancellation on a full bank
  (4,125 against 5,512), and the `restore_cancel_*_spare_bad` tests a
  cancellation with a failing freed spare (4,149 against 5,543). A
  cancellation that skips several victims is derived only (architecture,
  section 2).
- After a target spare fails its test on the repair path, the further
  target test starts 4 cycles after the failing test's last access,
  because the decision is taken again on the settled table. The
  architecture specification (section 6.2) said that the next sequence
  follows any test on the repair path at once, and now states the 4
  cycles. `repair_target_retest_link`, written from the earlier text,
  checks the single cycle and stays a known failure;
  `repair_target_test_chain` checks the 4 cycles in `make test`. The gap
  makes no array access, so it does not delay the initialization sweep.
- `make synth` meets 2,353 ps by 44 ps in the whole-design estimate, and
  paths in the bank (remap sequencer request to the macro write data) lie
  within about 30 ps of the clock. Small RTL changes elsewhere have moved
  the estimate by tens of ps, so the margin is thin.
- The remap completions, the software allocation and the scrub hold their
  offer at the diagnosis intake and have no announcement of their next
  offer, so each of them is taken every other cycle at most, and the pass
  lane of hf_tmarch takes an engine's report only when its count stage is
  sure of room, one report every two cycles in a burst. The tests show no
  loss from this, and its cost in a burst of pass reports is not measured.
- The March and the software allocation have no wait bound at the
  diagnosis intake once they are held back for room (interface
  specification, section 8.2), and nothing bounds how long diagnosis lacks
  room. No top-level test changes the room often enough to measure a long
  wait.
- A March report or a software allocation taken at the intake can still be
  deferred for lack of an entry (interface specification, sections 8.2 and
  8.5). No test builds these deferrals.
- `pair_reports_crowded` lines up all eight pair closes within one cycle,
  with the last report 7 cycles behind the others in the pair lane, on
  seed 1 only. On seed 2 one of banks 5 to 7 starts its pair a cycle later
  than the schedule expects, so six closes line up and the last of them
  waits 4 cycles. Which bank shifts depends on the seed, and the cause of
  the shift is not found.
- No top-level test builds the case of protocol models case 15 (an entry
  that turns multi-fault after a younger pair of its bank was picked). The
  rule that removes it is checked by `RepairNotBesidePair_A` and by the
  pipeline model, whose replay without the rule fails.
- `lock_full_table` does not catch the pair's element 0 meeting a full
  in-flight write table at its lock, because write-backs rank above host
  writes and the table is full in only one cycle of every 8 under its
  filler writes. That case is covered by the proofs of the repair-start
  and chain waits only.
- While a repair start or a chain link waits, every partial host write to
  its bank waits too, up to 16 cycles for a start and 6 for a link. The
  cost to host throughput during repairs is not measured.
- The delay of a row handed over to the demand scrub is stated in terms of
  the wait of a scrub read at its bank, which no section bounds with a
  figure. The tests measure 142 to 144 cycles from its read to its spare
  write.
- An uncorrectable row that finds its bank's event queue and then the
  demand queue full of uncorrectable words is lost and counted in
  EVENT_DROP_COUNT, and is found again by its next read, scrub slot or pass
  element (interface specification, section 8.2).
- A flagged word read uncorrectable with the flag's syndrome gets no pair
  until its hold-off of 65,537 to 131,072 cycles has ended, an exception
  to the repair bound (interface specification, section 8.2).
- A multi-fault finding that finds all 32 diagnosis entries busy is
  deferred, counted in DEFERRED_COUNT and logged, and found again on the
  next pass. It is not reported as unrepaired even when no spare of its
  bank could take it (design review, R-6). An unrepaired word can be
  counted twice in UNREPAIRED_COUNT when its diagnosis entry was replaced.
- The spare test does not sensitize idempotent coupling faults in free
  spares that force the victim to 1, and a free spare at the RC1F pointer,
  tested ahead of need, is not tested again within the pass. These are the
  misses of `make march-pass`.
- CI aims at half an hour and takes longer: 1,879 s in the last run, at a
  mean load of 8.3. The mutants and coverage end last, since every mutant of
  the top level builds the top-level testbench again.
- `march_pass_wrap`, the test of a whole transparent pass that wraps into
  the next, took 955 s in the simulator beside other runs, so it
  runs in `make march-pass` and not in CI, and the pass-wrap cover property
  is left to it.
- The ownership model of `make model` leaves out host requests that wait
  on a lock: the host offers a request only when the bank can take it, and
  the invariant that a lock owner can always move stands in for the
  progress check of those waits. The pipeline model checks a pair and a
  repair chain of one bank with one host write only, because two host
  writes take it past its five-minute limit.
- `pipe_pair` of `make model` once ran past its five-minute limit while a
  CI run shared the machine (load about 12), and `pipe` took 222 s in the
  same run, so the pipeline model comes close to its limit on a heavily
  loaded machine. The last run, beside other work at a load of about 5,
  took 40 s and 22 s.
- `remap_ctl:cover` of `make formal` needs about 600 s of processor time
  for yices to reach the re-home cover at step 37, and one CI run at a
  mean load of 8.3 ended it at the 600-second limit of the other proofs.
  It now has a limit of 1,500 s of its own and starts first in CI.
- Some harness compiles of the top-level mutant builds miss the compiler
  cache although the unchanged tree's objects are in it, and the cause is
  not found, so a mutant may compile the testbench C++ again.
- The runs of `make test` under Verilator for `make coverage` report a
  failing test but do not fail the coverage target, which gates the counts
  only. The same tests are run and gated by `make test` in the simulator.
