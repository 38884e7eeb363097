# Lahnstein-LBIST

Lahnstein-LBIST is an in-system logic BIST and scan-compression subsystem for a
24-partition DPU. Fleet software hands partitions to it, and it runs at-speed
test sessions on them in parallel, as far as a shift-power budget that the
chip's power controller can cut at any time allows. Every session is paid for
in tokens from a 1,023-token budget.

```
            APB4        AXI4 64-bit     budget req/ack    RAS     TAP
              |              |                |             |       |
   +----------v--------------v----------------v-------------v-------v----+
   | lhs_core, 300 MHz                                                   |
   |   lhs_regs  lhs_sched  lhs_pwr  lhs_sess  lhs_dma  lhs_log  lhs_tap |
   +---------+--------------------+---------------------------+----------+
             |  24 asynchronous links, 4-entry FIFOs each way |
   +---------v--------+  +--------v---------+        +--------v---------+
   | lhs_eng 0        |  | lhs_eng 1        |  ...   | lhs_eng 23       |
   | 600 MHz          |  |                  |        |                  |
   | iso occ stim resp|  |                  |        |                  |
   +---------+--------+  +--------+---------+        +--------+---------+
             |  quiesce, clamp, reset, scan enable, 16 shift enables,
             |  2 capture enables, 256 chain inputs and outputs,
             |  memory BIST port and repair port
         partition 0        partition 1               partition 23
```

## Features

- 24 partition engines, each driving 256 scan chains of 1 to 1,024 cells,
  with 1 to 2^20 patterns per session.
- 64-bit ring-generator PRPG with a phase shifter to 256 chains, per-pattern
  reseeding from a 512 x 64 seed memory, and a low-toggle mode that holds
  each of 16 chain groups with weight 1/2, 1/4 or 1/8.
- Per-chain X-masking from a 64 x 256 mask memory or a mask PRPG, a
  256-to-64 XOR compactor and a 64-bit MISR with intermediate signatures
  compared on chip.
- On-chip clock control with staggered group shift enables at divider 4 to 16
  and launch-off-capture pairs for a full-rate and a half-rate domain.
- Partition sequencing with quiesce timeout, isolation before scan enable,
  and an abort path that leaves the partition isolated and in reset.
- A token manager with all-or-nothing grants, a ramp limit per 256-cycle
  window, soft start at divider 16 and a parallel budget-cut solver.
- Memory BIST with repair for up to 16 embedded SRAMs per partition, run as
  sessions under the same scheduler, token manager, sequencer, link and DMA:
  programmable March algorithms of up to 8 elements over four backgrounds,
  any geometry of up to 65,536 words of 1 to 64 bits with column mux 1 to 8
  and read latency 1 to 4, repair analysis by exhaustive spare ordering for
  two spare rows and two spare IOs, repair load and verify with bad-spare
  reruns, and one record per memory.
- A scheduler with 8 conflict groups, aging to a wait bound and merging of
  periodic triggers.
- APB4 registers, an AXI4 manager for descriptors, seeds, masks, expected
  signatures and result records, RAS reports and an IEEE 1149.1 TAP.

## Layout

The repository holds the following folders.

| Folder | Contents |
|---|---|
| `rtl/` | RTL, with the file lists `lhs_top.f`, `lhs_core.f` and `lhs_eng.f` |
| `dv/` | unit and top-level testbenches, reference model, protocol models, mutants |
| `doc/` | interface specification, design notes, review table, verification plan |
| `syn/` | constraints and layout settings |
| `sw/` | C register header and its generator |
| `tools/` | the tool make include and scripts, and which tool runs each step |

## Building and testing

The test command is

```
make lint test elab coverage formal mutants
```

`make lint` checks the formatting of the RTL and runs Verilator `-Wall` and
slang on each shipped build. `make test` runs every test listed in a
`tests.list` under `dv/` in the simulator, `make elab` checks every build for
latches, loops and undriven or multiply driven nets, `make coverage` runs the
same tests under Verilator and reports line, branch and cover-point coverage
per module, `make formal` runs the SymbiYosys proofs of `dv/formal`, and
`make mutants` runs the mutant table of `dv/mutants`. Each ends with a line
`N passed, N failed`. `.ci/run` installs what the checks need and runs the six
targets.

Outside CI, `make grade` grades the scheduler for stuck-at faults,
`make utilization` measures utilization over 200,000 central cycles,
`make model` runs the Murphi protocol models, `make synth` synthesizes the
engine, the central controller and the whole top, `make pnr` lays out
`lhs_eng` and `lhs_core` (both whole) and proves them equal to the RTL
(`lhs_core` unit by unit), and `make gates` runs the
synthesized netlists from X and the top-level `plain_smoke` test with
`lhs_core` as its netlist. The tools behind each step and their versions are
given in `tools/README.rst`.

## Release

Release 1.0 is commit f084af1. Main now also carries the memory BIST with
repair, and the VERSION register and the C header in `sw/` read 1.1. The
memory BIST runs at the top level with its unit tests, top-level tests,
targets, cover points, coverage, mutants, protocol model and proofs. The
engine and the central controller were laid out and proved equal to their RTL
before the last changes of the RTL (rows marked (*) below). `lhs_top` misses
timing on its partition clocks at synthesis, by 44.8 ps at worst in the best
of four runs, while `lhs_eng` meets alone.
`doc/known_issues.rst` lists this miss, the open items, the limits of the
checks, the deliberate deviations and the one run marked as a known failure
under Verilator, which passed in the last coverage run.

## Measured results

The following figures were measured by the make targets named. Rows marked
(1.0) were measured on the release 1.0 RTL and have not been measured again
on the memory BIST RTL. Rows marked (*) were measured on the memory BIST RTL
before its last changes and were not repeated after them: the token
manager's commit (the repricing condition in `lhs_pwr`, `lhs_pwr_commit` and
`lhs_pwr_sess`, and new ramp parameters with unchanged defaults), the timing
changes of `lhs_mbist`, `lhs_mbist_res`, `lhs_mbist_march` and `lhs_bira`,
and the link-loss rule of the session row.

| Figure | Required | Measured | Make target |
|---|---|---|---|
| Active cost at or below a new budget after a cut | 64 partition cycles | worst 36.0 | `make test` (`targets_cut_latency`) |
| The same with memory sessions in the traffic | 64 partition cycles | worst 53.2 | `make test` (`targets_cut_latency_mem`) |
| Memory operations per partition cycle, March C- of 1,024 words at divider 4 | 0.95 | 1.00 | `make test` (`targets_mem_rate`) |
| Memory operation rate at dividers 4 to 16 | 4/d or less | within 4/d at every divider | `make test` (`targets_mem_rate`) |
| Granted tokens with six or more sessions waiting, 200,000 central cycles | 85 % of the budget | 95.65 % (1.0) | `make utilization` |
| The same over 10,000 cycles | 85 % of the budget | 94.33 % | `make test` (`targets_utilization`) |
| Ramp amounts in any 256 central cycles, at the ports | RAMP_STEP (100) | 100 | `make test` (`targets_ramp_release`) |
| Chain-input toggle rate at weight 1/4 | 25 % or less | 12.45 % to 12.55 % at `lhs_stim`, 10.84 % to 12.47 % at the partition ports | `make test` (`stim`, `top_toggle_rate`) |
| Stuck-at coverage of `lhs_sched`, plain mode, 8,192 patterns | 90 % | 96.34 % (1.0) | `make grade` |
| Loss of the low-toggle weights against plain mode | 3 points or less | none (1.51 to 2.17 points above plain) (1.0) | `make grade` |
| Line and branch coverage per module, from a random start state | 90 % | every module 90 % or more, total 99.9 % of lines and 99.3 % of branches, every cover point hit, memory BIST modules 100 % after listed exclusions | `make coverage` |
| Proofs of `lhs_iso`, `lhs_occ` and the token manager | pass | 15 of 15: `lhs_iso`, `lhs_occ` and the token manager's units unbounded (ramp window reduced), the whole token manager bounded at depths 9, 13 and 21, with 4 cover runs | `make formal` |
| Proofs of `lhs_bira` | pass | 4 of 4: the word proof at depth 13 (six fails), the proofs over one-bit-apart rows and bits and of a word found at depth 12 (five fails), and a cover run | `make formal` |
| Mutants | every one killed, at most two waived | 99 rows: 6 equivalent (proved), 2 waived, the other 91 killed | `make mutants` |
| Setup slack at synthesis, slow corner, ideal clocks | 0 ps or more | `lhs_eng` +100.0 ps, `lhs_core` +186.1 ps (*), `lhs_top` missed in four runs, at best -44.8 ps on 3 of 24 partition clocks with `clk_i` at +201.0 ps (third run, (*)), in the last -136.6 ps | `make synth` |
| `lhs_eng` laid out alone: setup (WC), hold (BC), router DRC | 0 ps or more, 0 | +425.3 ps, +11.5 ps, 0 (*) | `make pnr` |
| `lhs_core` laid out whole: setup (WC), hold (BC), router DRC | 0 ps or more, 0 | +871.6 ps, +11.6 ps, 0 (*) | `make pnr` |
| Routed netlists equal to the RTL | proved | both proved (`lhs_core` unit by unit, 34 proofs) (*) | `make pnr` |
| Netlists from X, `plain_smoke` with `lhs_core` as its netlist | pass | pass (*) | `make gates` |
| Protocol models | no error | all three pass | `make model` |

Known issues and unmet targets are listed in `doc/known_issues.rst`.
