.. ============================================================================
.. known_issues.rst
.. Failing tests, unmet targets and open limitations
.. ============================================================================

############
Known issues
############

1 Failing tests
===============

The following runs are marked ``known``, or ``known:verilator`` where they
have failed only under Verilator (``make coverage``), and are not counted
where they are marked.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Reason
   * - ``top_los_model_selftest`` seeds 1 and 2 under Verilator
     - The LOS model self-test, which needs no RTL, computes the signature of
       its hand-worked one-pattern case as cd051e8e65f1968e under Verilator
       against cd051e8e65f1968a worked out by hand (one bit apart). It passes
       in the default simulator. The cause, a difference in how the two
       simulators run a part of the model or of the hand computation, was
       not found. The top-level LOS tests, whose expected values come from
       the same model, pass under Verilator. Seed 2 differs in bits 1:0
       (276f55f3a5213d03 against 276f55f3a5213d00). Which of the two values
       is right by the specification was not decided

``top_mem_repair_race_abort_d16`` passed under Verilator in the last
``.ci/run`` and is no longer marked. Its aim retries a missed cycle at most
eight times, so another random stream can still miss a cycle.

``top_mem_cover_points`` now aims its cuts at each phase of an address step
and passed both seeds in both simulators in the last coverage run, so it is
no longer marked.

``eng_reset_zero`` passes under Verilator from a random start state. The
assertion macros no longer sample at time zero, where Verilator gives every
clock an edge before a reset held low from time zero has acted.

2 Targets not met
=================

Every target of the requirements is met, each with the make target named in
the README. The flat synthesis of ``lhs_top`` (``make synth-lhs_top``) misses
its partition clocks, and its figure is kept only as an estimate. That run
times all 24 engines and the central controller as one netlist and estimates
each wire from the area of the whole design, which no layout of this block
uses. The engine clock is signed off by the layout of ``lhs_eng`` alone and
the central clock by the layout of ``lhs_core`` (``make pnr``), as the
requirements' flow gives. In four runs on the memory BIST RTL the flat
estimate was -75.3 ps, -99.2 ps, -44.8 ps and -136.6 ps, in groups that moved
between runs (physical design document, sections 6 and 7.2). No further
attempt at it is made.

3 Memory BIST
=============

The memory BIST with repair (interface specification, section 11) is built
and runs at the top level with its unit tests, top-level tests, targets, cover
points, mutants, model and proofs. The following items are open.

- The repair port takes a word three edges after the memory BIST unit
  requests it, so that a torn capture at an engine reset is dropped (review
  row 52). A simulation has no setup window, so no test can show the torn
  capture itself. The argument is given in section 12 of the physical
  design document and assumes an engine reset of at least two partition
  cycles.
- ``top_mem_repair_race_abort`` and ``top_mem_repair_race_abort_d16`` reach
  every cycle from the end of the first pass, but a software abort and the
  repair write both follow central clock edges, so an abort shortly after
  the write stops an even number of cycles after it. The odd cycles just
  after the write are reached only by the engine-reset sweep.
- The memory BIST tests run at RTL only. Their timing checks of MBS-15 and
  MB5 use the cover monitor, which the gate-level build leaves out.
- The lhs_bira proofs are bounded. The word proof checks six fails per
  memory over four rows and six bit positions. The proof over rows and bit
  indices one bit apart and the proof that a word is found check five fails,
  because the step that checks a sixth did not finish within the 10-minute
  limit.
- A spare IO with a fail outside the rows that the new word assigned is
  marked bad as a whole (interface specification, section 11.6, step 5),
  although a spare row on that row could hide the faulty cell. Such a memory
  can end UNREPAIRABLE although an allocation that repairs it exists. A
  faulty spare row has no such case, because a row spare wins over an IO
  spare. The testbenches model faults inside spares only through this rule.
- The pending unverified-word bits of the repair port survive an engine
  reset, as the collar's registers do. After an engine reset leaves a new
  word loaded, an abort of a later memory session of the same partition
  sets the unverified-repair flag until that session reloads the memory's
  PRIOR, because the word is still in the partition.
- ``lhs_sess_check`` line 717 (two slots on one partition) and
  ``lhs_sess_rec`` line 166 (more result words than the row expects) guard
  cases that the design never presents and are not covered. Both modules
  stay above 90 % of their branches.

4 Launch-off-shift
==================

LOS patterns (interface specification, sections 9.3.1 and 8) are built in the
RTL and run at the top level with their unit tests, top-level tests, target
runs, cover points, mutants and proofs. The following items are open.

- The physical design document times the at-speed scan enable of LOS
  (PAR-33) only through the layout figures of ``lhs_eng``, which met every
  clock with it in place. It is not yet listed as a path of its own.
- Soak seeds 3 and 4 (``make soak``) passed on the LOS RTL in the default
  simulator only. Seed 3 first failed in the testbench: its register check
  after a central reset in mid-traffic expected UNVERIFIED at 0, although an
  engine reports its unverified-repair flag again when its link returns. The
  check now accepts the bits of partitions given a repair session, and seed
  3 passed with it.
- A signature mismatch was seen once in an early version of
  ``top_los_features`` seed 1 (one-cell loads at divider 16, reseeding, PRPG
  masks, DEAD_BEFORE 7), before the test's random mix changed. It was not
  reproduced in the directed runs of ``top_los_reseed_one`` or in any later
  run, and no cause was found in the RTL or in the model. The directed test
  stays in the suite. ``top_los_features``, ``top_los_shapes``,
  ``top_los_reseed_one`` and ``top_los_mixed`` later passed seeds 3 to 60 in
  the default simulator (232 runs). Those seeds were not run under
  Verilator.
- The proofs of ``lhs_occ`` do not forbid a full-rate capture pulse in a LOS
  window of ORDER HALF or a half-rate one under ORDER FULL. Only the
  partition model checks the pulses against ORDER in simulation.
- ``top_los_aim`` asserts a throttle in every cycle of the launch period, but
  pauses in the launch period, pauses after the last pulse and throttles in
  the window are asserted only as at least one each, and the cycles that
  their aims missed are only logged. No aimed run uses ORDER FULL or
  divider 16.
- ``top_los_long`` runs chains of 1,024 cells in three combinations of
  divider and ORDER, not every ORDER at every divider.
- ``make utilization`` measures the 200,000-cycle window without LOS
  sessions. With LOS sessions only the 10,000-cycle window of
  ``targets_utilization_los`` is measured.
- The proofs of ``lhs_occ`` assume the engine's protocol of the launch
  period: a LOS capture is offered only after a launch period has been taken
  and stays offered until taken, and a LOS session never has ORDER
  HALF_FULL. The port proof also assumes ``op_valid`` low while enable is low
  and dividers of 4 to 16. The engine side of the protocol is checked by its
  assertions (``a_launch_capture_ready``, ``a_launch_logic``) in simulation
  only. The capture program and the launch kind are held over the whole
  trace, so a change between sessions is left to simulation.
- The LOC pair assertions of ``lhs_occ`` (``a_full_pair_i``,
  ``a_half_pair_i``) start seven edges after every reset, so that a reset
  falling in the time step of an edge cannot fire them. A pair cut short
  within those edges is not flagged by them.
- The partition model checks the exact length of a launch period only in a
  session at its target divider with no budget fall, commit or reservation
  since it started. Any other launch period is only bounded from below, and
  it is booked as restarted by a rate or by a pause from its length alone.
  The partition model prices the window after a restarted launch period at
  the divider that the period's length gives, never above the true price,
  and the cut-latency monitor prices the period as the power targets
  document, section 1.1, gives.

5 Limits of the checks
======================

The following checks run with limits that the reader should know.

- The token manager is proved unbounded unit by unit, and whole only
  bounded (verification plan, sections 6.1 to 6.4). The unbounded accounting
  proof assumes TOK-19 (a grant fits the headroom) and the behaviour of the
  rest of ``lhs_pwr``, which the deep budget proof proves only to depth 21 at
  two sessions. The unbounded ramp proof runs a window of 32 cycles, not 272.
  The deep bounded proofs run two sessions with a ramp window of 2 cycles and
  shadow tables written once, to depth 21, and reach a throttle and a pause
  confirmation, a cut that waits for each, and a second ramp window. Resets
  in mid-traffic are left to simulation (``pwr_reset``). ``a_booked_strict``
  (every session that is neither idle nor paused holds at least its price at
  divider 16) is proved unbounded at 24 sessions, so a session that drops
  its holding to zero before its pause is confirmed fails it.
- The commit solver starts when COMMIT_PENDING rises, whether or not the
  shadow prices are valid, so shadow tables written just before it can give
  throttles and pauses decided on the prices before them. The commit itself
  waits for valid prices, so the budget is never exceeded. TOK-29 does not
  describe these early decisions.
- ``lhs_pwr_grant`` no longer reaches the commit case that it once found (a
  commit applied one cycle after the shadow tables changed). The fix is
  covered in simulation by ``pwr_commit_write``.
- ``top_pause_launch`` cannot tell from the ports whether a pause reached
  the engine on the launch pulse or on the capture pulse, because both take
  effect after the capture pulse. The test claims no more than that.
- The pricing wait of one session with a stale price in the pricing unit (up
  to 8 cycles, TOK-22a) is derived from the pipeline and not measured by a
  test.
- ``top_seed_credit`` cannot tell from the pins whether an abort lands in the
  few cycles of review row 34, so it spreads its aborts over the first 47
  cycles after the first seed read. It was not run against the RTL before
  that fix.
- The proofs that mutant m42 is equivalent model each clock as a free tick
  (``dv/mutants/proofs/fv_tick_map.v``) rather than with the multiclock mode
  of the prover, and the miter assumes that registers without a reset power
  up equal in both copies.
- The same seed draws different random values in Verilator and in the
  default simulator, so a seed reaches different cases in each. Under
  Verilator the partition models and collars are called from the
  testbench's clock edges and share one random stream, which saves about
  three quarters of the run time of a top-level test.
- Three soak failures under Verilator were faults of the testbench and are
  fixed there, with no directed test added: a repair write of an earlier
  session counted against a memory session ended by an engine reset before
  its quiesce request (seed 2 of an earlier run), and a memory burst of
  several steps at divider 4 that the ramp monitor counted only when it
  closed, later than the lag of its check, so that a window begun after a
  change of RAMP_STEP saw its cost rise from 0 (seeds 2 and 4). The four
  soak seeds have passed under Verilator in the two coverage runs since.
- ``.ci/run`` on a clean clone took 28 minutes 27 s on eight cores on the
  final RTL, while a ``make utilization`` run shared the machine for its first
  ten minutes. Soak seeds 3 and 4 run in
  ``make soak`` outside it (verification plan, section 10).
- Engine paths move by up to about 100 ps between synthesis runs of the same
  RTL (physical design document, section 6).
- The gate-level reset check (physical design document, section 11) cannot
  see a missing power-on reset on the repair write flop, because that flop
  loads 0 from its input while the engine reset is asserted with the clock
  running. It checks the memory and repair data outputs for unknown bits only
  while qualified, and no session runs in it, so their rule of 0 outside
  the qualifier rests on the assertions of ``lhs_mem_port``.
- The synchronizer input check of ``make lint`` accepts a pin as a driver, so
  ``pwr_req_i``, ``pwr_level_i``, ``quiesce_ack_i`` and the reset pins must
  come from flops or glitch-free sources outside the block. It checks the
  inputs of ``lhs_sync`` and ``lhs_reset_sync`` and does not follow the held
  data of ``lhs_hs_sync``.
- ``tap_lock`` passes on the RTL before the lock flop too, because a
  simulation without delays cannot show the pulse of a decode. The check
  that failed before that fix is the synchronizer input check.
- Under Verilator a TRST pulse that starts and ends between two TCK edges
  trips the ``lhs_sync`` assertion that its output follows its input, while
  the default simulator accepts it. ``tap_lock`` keeps TCK running during
  TRST, and no test makes such a pulse.
- The branch of ``lhs_link_resync`` that serves a stop while the link is up
  (line 142, cover ``stop_served_in_up``) is reached by no test from a zero
  start state. A bounded model of the two halves, outside the repository,
  reached it only when a crossing bit was seen late twice. It is not
  excluded. From the random start state of ``make coverage`` Verilator
  counts the logic that it evaluates on the random state before the reset as
  hits, which reaches this branch and the excluded phase-case default 4 to
  24 times a run, so the branch figures of the modules read slightly higher
  than the stimulus earns.

6 Deliberate deviations
=======================

- Ramp grants stay charged for 272 central cycles, 16 beyond the 256-cycle
  window of the requirements, to cover the spread of the delay from a grant
  to its effect at the partition ports (TOK-20). The ramp is therefore about
  7 % slower than a plain 256-cycle window would allow.
- A repricing at a commit is not charged to the ramp (TOK-20), and a session
  whose booked cost exceeds a RAMP_STEP lowered by a commit waits for its
  start grant until the step is raised (TOK-21).
- A cut decided while a session's divider-16 price is being recomputed counts
  that session at its holding, so the cut can throttle or pause more sessions
  than the prices would need (TOK-25). This keeps the decision at edge 7.
- A reservation takes effect one cycle after the command ages, so one
  admission or raise can pass in that cycle (TOK-15).
- The scheduler carries test points that act only while ``test_en_i`` is
  high (the grading document, section 3). They change nothing in mission
  mode.
- The Gray read pointer of each link FIFO's read half (``rptr_gray_q`` of
  ``lhs_link_fifo_rd``) has no reset of its own. It is cleared by the link
  resynchronization while the clock runs, because an asynchronous clear
  would change a value that the other domain samples.
- A change of RING_BASE or RING_SIZE while a record is being written is left
  to software (MEM-14). In hardware the late write response then moves
  RING_HEAD past slot 0 before that slot is written. An assertion of
  ``lhs_log`` flags it in simulation.
- A pause of a memory session holds the address steps, the entry reads and
  the repair writes (MBS-16), but a memory whose last step has issued still
  finishes its analysis and sends its REPAIR and its result, and testing can
  end with DONE while paused. The architecture has the pause hold the
  analyzers and the memory selection as well. None of this work uses the
  memory port, so it draws no shift power, and the session ends sooner.

7 Code left as it is
====================

- The duplicates tool lists the port lists repeated across ``lhs_core``,
  ``lhs_top`` and ``lhs_dma``, and the repeated setup in the token manager's
  unit testbench and its formal harness. These are hierarchy and harness
  repetition and were not merged. The same holds for the deep and unbounded
  token manager harnesses of ``dv/formal``, which repeat the environment of
  ``fv_lhs_pwr`` and the port lists of the units they drive, and for the two
  sessions of the engine testbench's basic test.
- The duplicates tool lists repeats added with LOS and the memory BIST
  closure that were not merged: the trigger-edge push written four times in
  the register testbench, the setup of the directed scenarios of the
  scheduler testbench, the ``main`` function shared by
  ``dv/grade/transition_selftest.py`` and ``dv/grade/lhs_sched_grade.py``,
  the fork per partition of the session-table testbench, and the port
  harness shared by the ``lhs_occ`` unit testbench and its formal harness.
- The duplicates tool lists, among the lines added with the flush record,
  trigger count and gate-level changes, the engine port connections of the
  gate-level reset testbench (also in the engine, memory BIST and top-level
  testbenches), the session setup of ``eng_flush_stale`` beside that of
  ``eng_flush_fault``, and declarations of the merge counter shaped like
  others of the package and session credits. These were not merged.
- ``lhs_pwr`` is about a third of the cells of ``lhs_core``, mostly the
  prefix sums of the parallel cut solver (physical design document,
  section 8). This share was counted on release 1.0.
- ``lhs_mbist_march`` names its next-element registers with ``nxt``
  (``nxt_idx_q``, ``nxt_march_q``). The debug phase encoding is a local enum
  of ``lhs_mbist``, as the link's phases are of ``lhs_link_resync``.
