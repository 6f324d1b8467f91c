# Heathfield-BISR

Heathfield-BISR is an in-field memory reliability controller for 256 KiB of
on-chip SRAM. It serves eight banks of 4,096 words of 64 data bits, each word
stored as a Hsiao SEC-DED (72,64) codeword, behind an AXI4 slave port and an
APB4 register file. It targets ASAP7 at 425 MHz on one clock.

```
 AXI4 ──► hf_axi_port ──► one read beat and one write beat a cycle
             ▲                  │ bank = addr[5:3], row = addr[17:6]
             │ R, B             ▼
             │      ┌── hf_bank x8 ───────────────────────────────────────┐
             └──────┤ hf_bank_pipe  L ► A ► S ► C                          │
                    │   arbitration, word lock, in-flight write table,   │
                    │   fault table, scrub watch, maintenance ports      │
                    │ hf_ecc        encode, syndrome, correct            │
                    │ hf_sram_wrap  4,160 x 72, one port                 │
                    └──────▲─────────────────────────────────────────────┘
                           │ MntInit
                      hf_tmarch (initialization sweep)

 APB4 ──► hf_regs (identification, ECC mode, status, error counters)
```

## Features

The table below lists what this release contains and runs in its tests.

| Function | State |
|---|---|
| AXI4 slave: INCR and WRAP bursts, AxLEN to 255, AxSIZE 0 to 3, narrow write merge, 8 reads and 8 writes outstanding, SLVERR responses | built, tested |
| Bank pipeline with the full priority table, one sequence per bank, word lock, 4-entry in-flight write table, read-modify-write, fault table with known-pair correction, scrub watch | built, tested (unit testbench); maintenance ports beyond the sweep have no user yet |
| Hsiao (72,64) SEC-DED with syndrome, bit position and detect-only mode | built, tested |
| RAM wrapper on ASAP7 macros | built, tested on macro models |
| Initialization sweep and the `init_hold_i` strap | built, tested |
| APB4 registers: ID, VERSION, ECC_CTRL, STATUS, HOST_CE_COUNT, HOST_UE_COUNT, INIT_CTRL | built, tested |
| Remap CAM and repair, transparent and boot March, patrol scrub, diagnosis, error log, interrupt sources, remap save and restore | specified in doc/interface.rst section 8, not built |

## Measured results

Each figure below names the make target that measured it.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Read latency without contention, clean and corrected | exactly 5 cycles | 5 and 5 | `make test` (top `latency`) |
| Uniform random full-word traffic, reads only | 0.9 beats per cycle | 1.00 | `make test` (top `throughput_read`) |
| Uniform random full-word traffic, writes only | 0.9 beats per cycle | 1.00 | `make test` (top `throughput_write`) |
| Uniform random full-word traffic, mixed | 0.9 beats per cycle on each channel | 0.94 read, 0.93 write | `make test` (top `throughput_mixed`) |
| Clock | 425 MHz (2,353 ps) | see below | `make synth` |
| Macros | 56 | 56 | `make synth` |

The throughput figures were measured without scrub or the transparent March,
which are not built yet.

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
models, outside CI) and `make clean`. The tools behind each target and
their versions are listed in tools/README.rst.

| Folder | Contents |
|---|---|
| rtl/ | RTL and the file lists (hf_bisr.f for synthesis) |
| dv/ | testbenches, reference model, protocol models, mutants |
| doc/ | specification (interface.rst), architecture, design review, verification plan |
| syn/ | timing constraints and macro list |
| sw/ | register header |
| tools/ | tool commands and notes |

## Known issues

- The remap CAM, March element engine, boot March, scrub, diagnosis, error log
  and interrupt sources are not built. `boot_march_en_i` is sampled but has no
  effect, and `irq_o` stays low.
