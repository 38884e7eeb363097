.. ============================================================================
.. known_issues.rst
.. Failing tests, unmet targets and open limitations
.. ============================================================================

############
Known issues
############

1 Failing tests
===============

Every test of the ``tests.list`` files passes in the default simulator
(``make test``). The following run is marked ``known:verilator``, because
it has failed under Verilator (``make coverage``), where it is not counted.
It passed in the last coverage run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Reason
   * - ``top_mem_cover_points`` seed 2 under Verilator
     - The test cuts the budget at random until a pause and a throttle have
       reached every phase of an address step. In Verilator, seed 2 saw no
       throttle at the last operation of a background within its 16
       sessions and 630 cuts, and the test's own check of that bin fails.
       Seed 1 reaches every bin in both simulators. The cut timing is not
       aimed at the phases, so a seed can miss one.

``eng_reset_zero`` passes under Verilator from a random start state. The
assertion macros no longer sample at time zero, where Verilator gives every
clock an edge before a reset held low from time zero has acted.

2 Targets not met
=================

``lhs_top`` misses its partition clocks at synthesis on the memory BIST RTL
(``make synth``). In four runs its worst slack was -75.3 ps, -99.2 ps,
-44.8 ps and -136.6 ps. The third and best run fails on 3 of 24 partition
clocks and 55 endpoints, in groups of ``lhs_bira``, ``lhs_mbist`` and
``lhs_mbist_march`` that met in the earlier runs, while ``clk_i`` meets by
201.0 ps. The fourth run followed changes to those groups, which no longer
fail, and fails on 4 partition clocks and ``clk_i`` (-16.4 ps) in groups
whose RTL did not change, the worst from the link's configuration register
to the seed ring's mask seed (physical design document, sections 6 and 7.2).
``lhs_eng`` alone meets 600 MHz at synthesis (+100.0 ps on the final RTL)
and met it after layout (+425.3 ps at the slow corner, ``make pnr``, before
the last changes), and ``lhs_core`` meets 300 MHz (+186.1 ps at synthesis
before the change of the session row). Engine paths move by more than 100 ps
between synthesis runs of the top, so the miss is within that spread of the
engine's own margin. Every
other target of the requirements is met, each with the make target named in
the README. The stuck-at grading and the utilization over 200,000 cycles were
measured on the release 1.0 RTL and not again since.

3 Memory BIST
=============

The memory BIST with repair (interface specification, section 11) is built
and runs at the top level with its unit tests, top-level tests, targets, cover
points, mutants, model and proofs. The following items are open.

- The layouts, equivalence proofs and gate-level runs (``make pnr``,
  ``make gates``) were made on the RTL before its last changes and were not
  repeated after them. For ``lhs_core`` these are the commit of the token
  manager (review row 42), which changed the repricing condition in
  ``lhs_pwr``, ``lhs_pwr_commit`` and ``lhs_pwr_sess`` and added ramp
  parameters with unchanged defaults, and the link-loss rule of the session
  row. For ``lhs_eng`` they are the timing changes of ``lhs_mbist``,
  ``lhs_mbist_res``, ``lhs_mbist_march`` and ``lhs_bira``, after which ``make
  synth-lhs_eng`` meets by 100.0 ps. ``make synth-lhs_core`` before the
  change of the session row met by 186.1 ps.
- The session row now ends a memory session with ENGINE_RESET only when its
  link falls before every counted result has arrived (MBS-21). The unit test
  ``sess_mem_late_link_loss`` covers a link fall with the last result held
  behind a full ring, and no top-level test does.
- The repair margin of review row MB5 at an engine reset (a REPAIR message in
  the up FIFO against the held flag of the link) is about one central clock
  cycle, by reading. No directed test aims at that race, and the top-level
  scoreboard accepts a missing unverified word only for a reset within 16
  partition cycles of its repair write.
- ``mem_rdata_i`` goes to the compare of ``lhs_mbist_cmp`` without a
  register of its own, so the memory's read path and the partition's
  input delay share that cycle. Registering it would add a cycle to the
  12-cycle wait of MBS-15. The abort decode of the engine also reaches
  about 140 memory port and repair flops in one cycle. Neither path failed
  in the fourth synthesis run of ``lhs_top``.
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
- A repair word of PRIOR with two entries on one row or one bit is not
  refused by the descriptor check, and which spare then serves is not
  specified. The testbench models take entry 0 and their generators never
  produce such a word.
- ``lhs_sess_check`` line 717 (two slots on one partition) and
  ``lhs_sess_rec`` line 166 (more result words than the row expects) guard
  cases that the design never presents and are not covered. Both modules
  stay above 90 % of their branches.

4 Limits of the checks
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
- The last ``.ci/run`` took 84 minutes on a clean clone with eight cores,
  not the half hour it aims at (lint 480 s, test 715 s, coverage 3,104 s,
  formal 596 s, mutants 149 s), and ended with 1,222 passed and 0 failed. The
  coverage step is set by the Verilator builds of the top-level and targets
  testbenches (about 17 minutes each) and by the soak runs (17 to 23 minutes
  each under Verilator), which now start first. The formal step is set by
  ``lhs_pwr_deep_grant`` at depth 21.
- Engine paths move by up to about 100 ps between synthesis runs of the same
  RTL (physical design document, section 6).

5 Deliberate deviations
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
- For one cycle after a commit or a cut lowers the budget, the reservation
  target of the token manager (budget in force less the reserved cost) can
  wrap, and that cycle throttles nothing. The next cycle uses the settled
  values.

6 Code left as it is
====================

- The duplicates tool lists the port lists repeated across ``lhs_core``,
  ``lhs_top`` and ``lhs_dma``, and the repeated setup in the token manager's
  unit testbench and its formal harness. These are hierarchy and harness
  repetition and were not merged. The same holds for the deep and unbounded
  token manager harnesses of ``dv/formal``, which repeat the environment of
  ``fv_lhs_pwr`` and the port lists of the units they drive, and for the two
  sessions of the engine testbench's basic test.
- ``lhs_pwr`` is about a third of the cells of ``lhs_core``, mostly the
  prefix sums of the parallel cut solver (physical design document,
  section 8). This share was counted on release 1.0.
- ``lhs_mbist`` holds about 650 lines of code apart from comments and blank
  lines, declarations included, past the split of about 600 lines of logic.
  Its repair flow (repair load, analysis, REPAIR message and result) could
  go to a unit of its own, and was left in place.
- ``lhs_mbist_march`` names its next-element registers with ``nxt``, and a
  few widths of the memory BIST units (``credit_count_i``, ``dbg_o``) are
  written as literals rather than with the package's names. The debug phase
  encoding is a local enum of ``lhs_mbist``.
