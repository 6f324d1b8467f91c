# Heathfield-BISR

Heathfield-BISR is an in-field memory reliability controller for 256 KiB of
on-chip SRAM. It serves eight banks of 4,096 words of 64 data bits, each word
stored as a Hsiao SEC-DED (72,64) codeword, behind an AXI4 slave port and an
APB4 register file. Each bank has 64 spare rows behind a two-ended remap CAM.
A transparent March test runs word by word while traffic flows, and hard
faults that it or a read finds are repaired online. The block targets ASAP7
at 425 MHz on one clock.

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
                    └───▲────────────▲─────────────────┬─────────────────┘
                        │ elements   │ repairs         │ events
                   hf_tmarch ◄──── hf_diag ◄───────────┘
          (pass, boot March,       (32-entry CAM, policy, dispatch)
           initialization)

 APB4 ──► hf_regs (controls, status, counters, remap read-out and restore,
                  error log, interrupt) ──► irq_o
```

## Features

The table below lists what this release contains and how far it runs in the
tests.

| Function | State |
|---|---|
| AXI4 slave: INCR and WRAP bursts, AxLEN to 255, AxSIZE 0 to 3, narrow write merge, 8 reads and 8 writes outstanding, SLVERR responses | built, tested |
| Bank pipeline: priority table, one sequence per bank, word lock with a 16-cycle lock count for pass elements, 4-entry in-flight write table, read-modify-write, fault table with known-pair correction, scrub watch, event queue | built, tested |
| Hsiao (72,64) SEC-DED with syndrome, bit position and detect-only mode | built, tested |
| Remap CAM: RC2F and RC1F allocation, spare test, migration, cancellation with home-row test, re-home, tested-ahead entries, per-pass free-spare test | built, tested |
| Transparent March: two Gray-ordered elements per word, raw base, corrected restore, fault-table write before release | built, tested |
| Boot March C- over all 4,160 rows, spare rows first, then the initialization sweep | built, tested |
| Diagnosis: 32-entry CAM, UE_ONLY and SPARE_WHILE_LAST policies, diagnostic elements before repair, dispatch and replacement, intake wait bound of 40 cycles, deferral of findings without room | built, tested |
| Diagnosis: scrub findings, error-log records on two ports, deferred count | built, checked by assertions (no scrub unit or log FIFO to reach them yet) |
| APB4 registers: controls, status, error and repair counters, remap read-out, allocation requests for restore, `init_hold_i` strap | built, tested |
| Patrol and demand scrub: 4-entry demand queue of corrected host reads, patrol walk at a set interval, one slot of read, conditional write-back and verify read, reports to diagnosis | built, tested; diagnosis does not yet take its reports |
| Error-log FIFO (32 records, two a cycle), interrupt status and enables, scrub controls and counters | built, tested in the register testbench; log records and deferrals from diagnosis are not yet connected |

## Measured results

Each figure below names the make target that measured it. The figures come
from the top-level tests of `make test` on seed 1 unless stated.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Read latency without contention, clean and corrected | exactly 5 cycles | 5 and 5 | `make test` (`latency`) |
| Uniform random full-word traffic, March and scrub at their default rates, single-beat bursts | 0.9 beats per cycle | 0.98 reads only, 0.98 writes only, 0.91 reads and 0.92 writes mixed | `make test` (`throughput_read`, `throughput_write`, `throughput_mixed`) |
| One transparent pass, stuck-at faults detected | 99% | 100% (1,698 faults) | `make test` (`march_cov_stuck`) |
| One transparent pass, transition faults detected | 99% | 100% (1,728 faults) | `make test` (`march_cov_transition`) |
| One transparent pass, intra-word coupling faults detected | 90% | 99.6% to 99.9% by seed (inversion and state 100%, idempotent 98.7% to 99.7%) | `make test` (`march_cov_coupling`) |
| Two-fault word served from a spare | within 256 cycles, no write lost | 23 found by the March, 48 found by a read, 51 under saturating partial writes, 96 with the CAM full, 136 under back-to-back beats to the word (worst seen) | `make test` (`repair_latency*`, `cancel_*`, `repair_word_traffic`) |
| Host held on a locked word | at most 12 cycles | 11, and 12 under back-to-back beats to the word | `make test` (`march_host_hold`, `lock_hold_back_to_back`, `repair_word_traffic`, `march_word_traffic`) |
| Clock, worst register-to-register setup slack at the slow corner | 425 MHz (2,353 ps), slack of 0 or more | +3.6 ps estimated after buffering, -250 ps before buffering | `make synth` |
| Cells and macros | 56 macros | 240,724 cells, 56 macros | `make synth` |

The table below gives the cells of each unit from the same synthesis run. A
gate counts toward the unit whose registers or macros it feeds.

| Unit | Cells |
|---|---|
| hf_axi_port | 14,153 |
| hf_bank, each of 8 | 23,531 to 24,419 |
| in bank 0: hf_bank_pipe, hf_remap, hf_march_elem, hf_bank_events, hf_sram_wrap, glue | 10,402, 9,904, 2,208, 574, 650, 681 |
| hf_tmarch | 10,823 |
| hf_diag | 24,076 |
| hf_regs | 1,015 |
| top-level glue and port logic | 747 |

The throughput figures were measured with the transparent March and the
patrol and demand scrub at their reset settings. Each coverage test covers the words of the first
7,168 element slots of a pass (rows 0 to 895 of every bank) together with
every mapped spare and a sample of free spares, because a whole pass takes
about 4.5 minutes of simulation. The slack estimate after buffering is the
synthesis tool's own figure. The layout of the full design has not been
run, and `make pnr` met timing only on the earlier build without the repair
loop.

## Memory macros

ASAP7 has no 4,160 x 72 macro. Each bank places its 4,096 home rows on four
fakeram7_2048x39 macros, two wide and two deep, and its 64 spare rows on
three fakeram7_64x25 macros side by side, so the block has 56 macros.

## Use

The tests run with:

```
make lint test elab mutants
```

`.ci/run` installs what it needs and runs these targets. Other targets are
`make synth` (full-size synthesis and timing), `make model` (protocol
models, outside CI), `make formal` (proofs at small sizes, under 4 minutes),
`make coverage` and `make pnr` (outside CI), and `make clean`. The tools behind each target and their versions are listed in
tools/README.rst.

| Folder | Contents |
|---|---|
| rtl/ | RTL and the file lists (hf_bisr.f for synthesis) |
| dv/ | testbenches, reference model, protocol models, mutants |
| doc/ | specification (interface.rst), architecture, design review, verification plan, protocol models |
| syn/ | timing constraints, macro list and layout settings |
| sw/ | register header |
| tools/ | tool commands and notes |

## Known issues

- Before buffering, the worst register-to-register path runs from the boot
  March request register to the tested flags of a bank's remap CAM and
  misses 2,353 ps by 250 ps. After buffering the synthesis estimate meets by
  3.6 ps, on the update stage of the diagnosis CAM, which leaves no margin
  for layout.
- The full design has not been placed and routed, and no equivalence check
  or gate-level test of its netlist has been run.
- An unrepaired word can be counted twice in UNREPAIRED_COUNT when its
  diagnosis entry was replaced, which happens only while 16 or more
  unrepaired words are held (interface specification, section 8.2).
- Idempotent coupling faults in free spares that force the victim to 1 are
  not sensitized by the four patterns of the spare test (8 of 905 in the
  campaign).
- The March coverage tests cover part of a pass (see above), not a whole
  pass.
- Coverage and formal proofs are not in CI yet. `make formal` proves the
  remap CAM rules and control, the scrub race, the write table, the word lock and the
  held-read bound, but not the held-write bound, which a cover exceeds by
  one cycle with a source pattern the built sources are not known to offer
  (doc/verification.rst, section 11.4).
- `make test` takes about 5 minutes and the mutants about 10 more on 8 cores,
  over the ten-minute aim of CI.
