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
- On-chip clock control with staggered group shift enables at divider 4 to 16,
  and transition patterns chosen per logic session: launch-off-capture pairs
  for a full-rate and a half-rate domain, or launch-off-shift patterns whose
  last shift of each load is an unstaggered launch edge followed at speed by
  single capture pulses. Launch-off-shift sessions are priced from their own
  row of toggle-mode factors.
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

`make lint` checks the formatting of the RTL, runs Verilator `-Wall` and
slang on each shipped build and checks that every synchronizer input is driven
by a flop, a pin or a constant. `make test` runs every test listed in a
`tests.list` under `dv/` in the simulator, `make elab` checks every build for
latches, loops and undriven or multiply driven nets, `make coverage` runs the
same tests under Verilator and reports line, branch and cover-point coverage
per module, `make formal` runs the SymbiYosys proofs of `dv/formal`, and
`make mutants` runs the mutant table of `dv/mutants`. Each ends with a line
`N passed, N failed`. `.ci/run` installs what the checks need and runs the six
targets, with coverage beside the others. `make test` and `make coverage` leave
out seeds 3 and 4 of the soak test, which `make soak` runs.

Outside CI, `make grade` grades the scheduler for stuck-at faults and for
transition faults under launch-off-capture and launch-off-shift patterns,
`make utilization` measures utilization over 200,000 central cycles,
`make model` runs the Murphi protocol models, `make synth` synthesizes the
engine, the central controller and the whole top, `make pnr` lays out
`lhs_eng` and `lhs_core` (both whole) and proves them equal to the RTL
(`lhs_core` unit by unit), and `make gates` runs the
synthesized netlists from X and the top-level `plain_smoke` test with
`lhs_core` as its netlist. The tools behind each step and their versions are
given in `tools/README.rst`.

## Release

Release 1.0 is commit f084af1. Release 1.1 is the memory BIST with repair
and its closure, under the same scheduler, token manager, sequencer, link and
DMA. Software sees a partition left on an unverified repair word in the
sticky UNVERIFIED register and its interrupt cause. Its closure reached main
together with the launch-off-shift patterns below, so no commit holds release
1.1 alone, and the documents' figures for the release 1.1 RTL were measured
on a tree that is not on main.

The main branch also holds launch-off-shift patterns: a launch
kind per logic session in CMD_PUSH and the periodic templates, eight
toggle-mode factors (four per launch kind), the launch period and the
at-speed capture window in the clock controller, and the launch kind in the
record. The VERSION register and the C header in `sw/` read 1.2. The patterns
run at the top level with their unit tests, top-level tests, target runs,
cover points, mutants and proofs, and both blocks were laid out with them. No
release 1.2 is named yet, because the items of `doc/known_issues.rst`,
section 4, are open. That document also lists the flat synthesis estimate of
`lhs_top`, the limits of the checks, the deliberate deviations and the one
run marked as a known failure under Verilator.

## Measured results

The following figures were measured by the make targets named, on the final
RTL, which holds the launch-off-shift patterns and the fixes of the flush
record, the trigger merge count, the TAP register lock and the engine's view
of the partition sequencer. The target and toggle figures are those that
`.ci/run` printed in its test step. The grading figures and the protocol
models come from earlier runs, because `lhs_sched` and the link protocols
did not change since.

| Figure | Required | Measured | Make target |
|---|---|---|---|
| Active cost at or below a new budget after a cut | 64 partition cycles | worst 35.9 | `make test` (`targets_cut_latency`) |
| The same with memory sessions in the traffic | 64 partition cycles | worst 52.4 | `make test` (`targets_cut_latency_mem`) |
| The same with LOS sessions in the traffic | 64 partition cycles | worst 37.4 | `make test` (`targets_cut_latency_los`) |
| Memory operations per partition cycle, March C- of 1,024 words at divider 4 | 0.95 | 1.00 | `make test` (`targets_mem_rate`) |
| Memory operation rate at dividers 4 to 16 | 4/d or less | within 4/d at every divider | `make test` (`targets_mem_rate`) |
| Granted tokens with six or more sessions waiting, 200,000 central cycles | 85 % of the budget | 95.70 % | `make utilization` |
| The same over 10,000 cycles | 85 % of the budget | 95.53 % | `make test` (`targets_utilization`) |
| The same over 10,000 cycles with LOS sessions waiting | 85 % of the budget | 88.95 % | `make test` (`targets_utilization_los`) |
| Ramp amounts in any 256 central cycles, at the ports | RAMP_STEP (100) | 100 | `make test` (`targets_ramp_release`) |
| Chain-input toggle rate at weight 1/4 | 25 % or less | 12.45 % to 12.55 % at `lhs_stim`, 11.30 % to 12.68 % at the partition ports | `make test` (`stim`, `top_toggle_rate`) |
| Stuck-at coverage of `lhs_sched`, plain mode, 8,192 patterns | 90 % | 96.87 % | `make grade` |
| Loss of the low-toggle weights against plain mode | 3 points or less | none (1.35 to 1.82 points above plain) | `make grade` |
| Transition-fault coverage of `lhs_sched`, plain mode, 8,192 patterns | none given | LOC 19.77 %, LOS 94.66 % | `make grade` |
| Line and branch coverage per module, from a random start state | 90 % | every module 90 % or more, total 99.9 % of lines (2,454 of 2,456) and 99.4 % of branches (1,505 of 1,514), every cover point hit, the LOS points included (583 runs passed; the two seeds of `top_los_model_selftest` failed under Verilator, where they are marked known) | `make coverage` (in `.ci/run`) |
| Proofs of `lhs_iso`, `lhs_occ`, the token manager and `lhs_bira` | pass | all 21 proofs pass on the final RTL: `lhs_iso`, the three of `lhs_occ` (two unbounded, one cover run to depth 40), the 13 of the token manager and the four of `lhs_bira` | `make formal` (in `.ci/run`) |
| Mutants | every one killed, at most two waived | 120 rows: 113 killed, 5 equivalent (proved), 2 waived | `make mutants` (in `.ci/run`) |
| Setup slack at synthesis, slow corner, ideal clocks | 0 ps or more | `lhs_eng` +217.4 ps, `lhs_core` +114.8 ps | `make synth-lhs_eng`, `make synth-lhs_core` |
| Flat synthesis of `lhs_top`, an estimate only (see below) | none | missed on partition clocks in four runs, -44.8 ps at best and -136.6 ps in the last, all on the RTL before the memory BIST closure and not run again | `make synth-lhs_top` |
| `lhs_eng` laid out alone: setup (WC), hold (BC), router DRC | 0 ps or more, 0 | +435.5 ps, +14.2 ps, 0 | `make pnr` |
| `lhs_core` laid out whole: setup (WC), hold (BC), router DRC | 0 ps or more, 0 | +900.8 ps, +15.2 ps, 0 | `make pnr` |
| Routed netlists equal to the RTL | proved | both proved (`lhs_core` unit by unit, 34 of 34 proofs) | `make pnr` |
| Netlists from X, `plain_smoke` with `lhs_core` as its netlist | pass | pass: every control output of both blocks known after reset from X, the memory and repair ports of the engine included, and every data output known while qualified; `plain_smoke` passes | `make gates` |
| Protocol models | no error | all three pass (release 1.1 RTL; the link protocols did not change since) | `make model` |
| `.ci/run` on a clean clone, eight cores | 60 minutes | 28 minutes 27 s, 1,482 checks passed, 0 failed | `.ci/run` |

The flat synthesis of `lhs_top` times the 24 engines and the central
controller as one netlist and estimates every wire from the area of the whole
design, which no layout of this block uses. Its figure is an estimate. The
engine clock is signed off by the layout of `lhs_eng` alone and the central
clock by the layout of `lhs_core`, as the requirements' flow gives.

Known issues and unmet targets are listed in `doc/known_issues.rst`.
