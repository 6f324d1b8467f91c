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
| Bank pipeline: priority table, one sequence per bank, chain continuations, the slot kept for a waiting chain or repair start, word lock, held host beats with a 12-cycle bound, 16-cycle lock count for pass elements, 4-entry in-flight write table, read-modify-write, fault table with known-pair correction, scrub watch, 2-entry event queue that merges events of one row and hands an uncorrectable row it cannot hold to the demand scrub | built, tested |
| Hsiao (72,64) SEC-DED with syndrome, bit position and detect-only mode | built, tested |
| Remap CAM: RC2F and RC1F allocation, spare test, migration, re-home, tested-ahead entries, per-pass free-spare test, two victims prepared ahead of need, cancellation as one back-to-back chain (copy-back with a home-row check, test of the freed spare, migration), a repair that takes the place of a waiting background test | built, tested |
| Transparent March: two Gray-ordered elements per word, raw base, corrected restore, fault-table write before release; diagnostic pairs in each bank's engine as one chain with one merged report, ahead of pass elements that have not started | built, tested |
| Boot March C- over all 4,160 rows, spare rows first, then the initialization sweep | built, tested |
| Patrol and demand scrub: patrol walk at a set interval, 4-entry demand queue of corrected host reads and handed-over uncorrectable words, one slot of read, conditional write-back and verify read, reports to diagnosis | built, tested |
| Diagnosis: 32-entry CAM, UE_ONLY and SPARE_WHILE_LAST policies, per-bank diagnostic pairs before repair, pair reports first at the intake, intake wait bound of 42 cycles, findings of a bank served in the order taken, dispatch and replacement, flag with its syndrome and hold-off, scrub findings, deferral of findings without room, error-log records | built, tested |
| APB4 registers: controls, status, eleven event counters, remap read-out, allocation requests for restore, `init_hold_i` strap, 32-record error log, nine interrupt sources with enables | built, tested |

## Measured results

Each figure below names the make target that measured it. The figures come
from the top-level tests on seed 1 unless stated.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Read latency without contention, clean and corrected | exactly 5 cycles | 5 and 5 | `make test` (`latency`) |
| Uniform random full-word traffic, March and scrub at their reset rates | 0.9 beats per cycle | 1.84 beats per cycle with single-beat bursts (0.92 read and 0.92 write), 1.92 with bursts; 0.98 reads only, 0.98 writes only | `make test` (`scrub_throughput`, `throughput_mixed`, `throughput_read`, `throughput_write`) |
| One transparent pass, stuck-at faults detected | 99% | 99.9% (4,209 faults, 4 misses), on the previous build | `make march-pass` |
| One transparent pass, transition faults detected | 99% | 99.9% (4,209 faults, 4 misses), on the previous build | `make march-pass` |
| One transparent pass, intra-word coupling faults detected | 90% | 98.8% (4,209 faults, 49 misses; inversion 99.7%, idempotent 97.1%, state 99.9%), on the previous build | `make march-pass` |
| Two-fault word served from a spare, derived worst case | within 256 cycles, no write lost | 193 cycles with prepared victims, 219 with none prepared (doc/architecture.rst, section 12.1, with the caveat on two arbiter waits in the known issues) | derivation |
| Two-fault word served from a spare, measured | within 256 cycles, no write lost | 23 found by the March, 43 found by a read, 74 with the CAM full, 88 under back-to-back beats to the word, 73 in the built worst case, 87 with a freed spare failing on the chain, 115 during a flood of corrected reads; four words of one bank at once 66, 133, 200 and 267 against their queued bounds of 256, 482, 708 and 934 | `make test` (`repair_latency*`, `repair_read_found_pair`, `repair_word_traffic`, `repair_worst_case`, `chain_*`, `ue_in_ce_flood`, `repair_queued_bank`) |
| Host held on a locked word | at most 12 cycles | 11 with the March, 12 under back-to-back reads and writes to the word; proven at small sizes for held reads and writes | `make test` (`march_host_hold`, `repair_word_traffic`), `make formal` |
| Clock, worst register-to-register setup slack at the slow corner | 425 MHz (2,353 ps), slack of 0 or more | +53 ps estimated after buffering and clock tree, -248 ps before buffering | `make synth` |
| Cells and macros | 56 macros | 329,232 cells, 56 macros | `make synth` |
| Unit layouts at both corners, previous build | every net routed, no DRC violation, no negative slack | hf_axi_port, hf_scrub and hf_regs pass; hf_bank, hf_diag and hf_tmarch miss setup on input-to-output ready paths (slow corner -516, -359 and -264 ps) | `make pnr` |
| Routed unit netlists against RTL, previous build | equal | 6 of 6 equal | `make equiv` |
| Synthesized netlist, previous build | one top-level test, known control outputs after reset from X | both pass | `make gate` |
| Line and branch coverage of the RTL, cover properties of the RTL, testbench cover points | 90%, every property and point hit | lines 98.1%, branches 97.2%; 114 of 120 properties hit, 2 excluded and 4 known misses; 105 of 105 points (before the cover tests, which hit three of the misses) | `make coverage` |
| Formal proofs at small sizes | every proof and cover task passes | 10 of 10 | `make formal` |
| Mutants of the unit shares in CI | killed, at most two waived | 64 killed, 1 proven equivalent, 2 waived, none surviving | `make mutants` |

The whole-pass figures come from the build before the repair-path
redesign, and have not been measured on this one. They come from one pass
at MARCH_CTRL.INTERVAL 16 over
every row in service and every free spare of all eight banks, with the
scrub off so that the figure is that of the March alone. Every fault in a
home row or a mapped spare was found. The misses are free spares at the
RC1F pointer, which are tested ahead of need before the fault was placed,
and idempotent couplings in free spares that the four patterns of the spare
test cannot sensitize. The test prints each miss. `make test` runs the same
measurement on the first 7,168 words of a pass (`march_cov_*`).

The table below gives the cells of each unit from the same synthesis run. A
gate counts toward the unit whose registers or macros it feeds.

| Unit | Cells |
|---|---|
| hf_axi_port | 15,669 |
| hf_bank, each of 8 | 30,054 to 30,270 |
| in bank 0: hf_bank_pipe, hf_remap, hf_march_elem, hf_bank_events, hf_sram_wrap, glue | 11,525, 13,258, 3,397, 889, 674, 527 |
| hf_tmarch | 9,295 |
| hf_scrub | 9,316 |
| hf_diag | 44,894 |
| hf_regs (with the 32-record error log) | 7,000 |
| top-level glue and port logic | 2,113 |

The fault campaign of `make campaign` is printed and not gated. It places
Poisson hard and soft arrivals at the ratio of λh 10^-10 and 10^-11 to λs
10^-7 of "Reliability of ECC-Based Memory Architectures with Online
Self-Repair Capabilities", section "Reliability Evaluation", with one time unit
taken as 16 cycles, over one March pass with random traffic, the March and
the patrol at interval 16. The table below gives its run on seed 1 of the
build before the repair-path redesign, and it has not been run on this one.

| | UE_ONLY, λh 1e-10 | SPARE_WHILE_LAST, λh 1e-10 | UE_ONLY, λh 1e-11 | SPARE_WHILE_LAST, λh 1e-11 |
|---|---|---|---|---|
| hard and soft arrivals | 14 and 15,563 | 14 and 15,574 | 2 and 15,579 | 2 and 15,576 |
| silent wrong data | 0 | 0 | 0 | 0 |
| flagged read beats | 556 | 512 | 443 | 455 |
| repairs | 0 | 13 | 0 | 1 |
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
make lint test elab mutants coverage formal
```

`.ci/run` installs what it needs and runs these targets. Its last run took
42 minutes on 8 cores while other runs shared the machine (`make test` 9
minutes, `make coverage` 13, `make mutants` 13), against an aim of 30.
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

- The formal proofs show that a repair start can wait 17 and 18 cycles and
  a chain link 7, past the 16 and 6 of `RepairStartBound_A` and
  `ChainWaitBound_A`, when a lock is taken while the in-flight write table
  is full (doc/verification.rst, section 11). The true bounds of these two
  waits are not derived, so those assertions can fail in that case. With
  22 cycles for each start and 7 for each link, the repair budget of
  doc/architecture.rst, section 12.1, is 230 cycles, under the 256 of the
  requirement. The held read, the held write and the chain gap are proven
  for every reachable state at small sizes.
- A word found by a March element with two failing bits waits for its
  report in the March's pass lane behind pair reports and earlier pass
  reports. That wait is bounded but not derived term by term, so this case
  of the repair bound is checked by the tests only.
- Back-to-back repair commands can cut the preparation of a remap victim,
  whose home-row test then runs on the repair path. `ChainLength_A` leaves
  out such a chain. Its derived worst case is within the budget (219
  cycles), but it is not asserted (design review, V-6).
- `DispatchBound_A` can fire when an older multi-fault entry whose repair
  came back aborted becomes pending within 9 cycles of a word's merged
  report, because that entry keeps its age and goes first.
- The random repair test prints, on every seed, a few multi-fault words
  served later than the queued bound (3,856 cycles at worst, on seed 1).
  These are words read uncorrectable through a full
  4-row fault table or with single-fault repairs ahead, which the bound
  leaves out, and they have not been traced one by one.
- The delay of a row handed over to the demand scrub is stated in terms of
  the wait of a scrub read at its bank, which no section yet bounds with a
  figure. The tests measure 142 to 144 cycles from its read to its spare
  write.
- An uncorrectable row that finds its bank's event queue and then the
  demand queue full of uncorrectable words is lost and counted in
  EVENT_DROP_COUNT, and is found again by its next read, scrub slot or pass
  element (interface specification, section 8.2).
- A flagged word read uncorrectable with the flag's syndrome gets no pair
  until its hold-off of 65,537 to 131,072 cycles has ended, the one
  exception to the repair bound (interface specification, section 8.2).
- A multi-fault finding that finds all 32 diagnosis entries busy is
  deferred, counted in DEFERRED_COUNT and logged, and found again on the
  next pass. It is not reported as unrepaired even when no spare of its
  bank could take it (design review, R-6). An unrepaired word can be
  counted twice in UNREPAIRED_COUNT when its diagnosis entry was replaced.
- The spare test does not sensitize idempotent coupling faults in free
  spares that force the victim to 1, and a free spare at the RC1F pointer,
  tested ahead of need, is not tested again within the pass. These are the
  misses of `make march-pass`.
- Before buffering, the worst register-to-register path misses 2,353 ps by
  248 ps in `make synth`, from the scrub-interval control of hf_regs to the
  demand queue of hf_scrub. Paths between units also cross in one cycle
  through combinational readies (a bank's maintenance and host readies, the
  intake readies of hf_diag, the report readies of hf_tmarch). Registered
  readies are not built yet.
- The unit layouts of `make pnr` were run on the RTL before the repair-path
  redesign. There, hf_axi_port, hf_scrub and hf_regs met timing at both
  corners with no DRC violation, and hf_bank, hf_diag and hf_tmarch missed
  setup at both corners after two attempts, each on input-to-output ready
  paths (worst -516 ps, -359 ps and -264 ps at the slow corner). The
  equivalence check of every routed unit and the gate-level test and reset
  check of the synthesized netlist passed on that RTL. None of these has
  been run on this RTL.
- One reachable cover property of the RTL, a remap chain waiting for its
  port behind a cut background test (`hf_remap.ChainWaits_C`), is hit by no
  CI test and is listed as a known miss of the coverage gate
  (dv/coverage/exclusions.txt). `cover_chain_cut_victim_test` cuts victim
  tests after 2 to 7 accesses, but the copy-back always follows the cut
  test's last access in the next cycle, so the chain never waits. The three
  other former known misses are hit by the tests of `dv/tb/cover.mk`, seen in
  coverage runs of those tests alone. `make coverage` has not been run again
  on this build.
- `march_pass_wrap`, the test of a whole transparent pass that wraps into
  the next, takes about 1,600 s in the simulator on a loaded machine, so it
  runs in `make march-pass` and not in CI, and the pass-wrap cover property
  is left to it.
- The ownership model of `make model` ran 335 s on a loaded machine, past
  its five-minute limit, and the pipeline model has no diagnosis, so it
  keeps the pair-against-chain case as a failing replay (protocol models,
  case 14).
- The whole-pass, fault-campaign and unit-layout figures above come from
  the build before the repair-path redesign.
