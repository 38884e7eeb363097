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
(``make test``). The following run is marked ``known:verilator`` and fails
under Verilator (``make coverage``), where it is not counted.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Reason
   * - ``eng_reset_zero`` under Verilator
     - The test holds the engine's resets low from time zero with test enable
       low. Verilator gives every clock a rising edge at time zero, and at
       that edge the engine's synchronized power-on reset is still random, so
       ``a_scan_not_in_reset`` of ``lhs_eng`` (and now also
       ``a_repair_zero_between`` of ``lhs_mem_port``, whose repair registers
       are on the same reset) samples that state before any reset has acted.
       The test passes in the default simulator and from a zero start.

2 Targets not met
=================

Every target of the requirements was met on the release 1.0 RTL. Section 3
lists what has not been measured again on the memory BIST RTL. The README
gives each figure with the make target that measured it. The setup slack of
``lhs_top`` at synthesis was missed in two earlier attempts and is met now
(+127.2 ps on ``clk_i``, +71.2 ps on the worst partition clock, ``make
synth``). The routed ``lhs_core`` had given no answer in the equivalence
check in two earlier attempts and is proved now, unit by unit (``make
pnr``).

3 Memory BIST
=============

The memory BIST with repair (interface specification, chapter 11) is built
and runs at the top level with its unit tests, top-level tests, targets,
mutants, model and proofs. Its closure is not complete. The following items
are open.

- The top-level scoreboard samples memory cover points (``cg_mem_record``:
  outcome, reruns, bad spares, fail count, background of the first fail;
  ``cg_mem_session``: status, memories tested, unverified word, throttles).
  There are no points yet for the fault class, the address order and a pause
  in each phase of a step, and the verification plan does not list the
  memory points.
- ``top_soak`` under Verilator took 1,760 s to 2,160 s per seed on a heavily
  loaded machine, near or over the 1,800 s limit of a coverage run. Memory
  sessions in the soak were then cut to at most 3 memories of 16 words, and
  the run time has not been measured again.
- ``make coverage`` has not been run to its end on the memory BIST RTL, so
  the line and branch figures of ``lhs_mbist``, ``lhs_bira`` and the changed
  modules are not measured yet.
- ``make pnr`` and ``make gates`` have not been run to their end on the memory
  BIST RTL. The layout and equivalence figures of the README are those of
  release 1.0.
- ``make synth`` on the memory BIST RTL (before the one-line repair-port
  change of the abort fix) met ``lhs_eng`` (+102.8 ps) and ``lhs_core``
  (+146.0 ps), and ``lhs_top`` met ``clk_i`` (+96.9 ps) but missed on some
  partition clocks (worst -99.2 ps on ``part_clk_17``, -47.9 ps on
  ``part_clk_5``), while ``lhs_eng`` alone meets. Engine paths move by up to
  about 100 ps between synthesis runs of the top, as noted below. This is
  the first attempt at the top with the memory BIST.
- The lhs_bira proofs are bounded at depth 12, with six fails per memory,
  rows from four values and failing bits from six positions.
- A repair word of PRIOR with two entries on one row or one bit is not
  refused by the descriptor check, and which spare then serves is not
  specified. The testbench models take entry 0 and their generators never
  produce such a word.

4 Limits of the checks
======================

The following checks run with limits that the reader should know.

- The token manager proofs (``make formal``) are bounded, at three sessions,
  with cost-table entries of 0 to 7, to depth 9 (``lhs_pwr_budget``) and 13
  (``lhs_pwr_grant``). Neither depth reaches a throttle or pause
  confirmation, a cut that must wait for one, or a second ramp window. Those
  paths are checked by the same properties in simulation only. The
  verification plan, section 6.4, gives the coverage of each depth.
- ``lhs_pwr_grant`` no longer reaches the commit case that it once found (a
  commit applied one cycle after the shadow tables changed). The fix is
  covered in simulation by ``pwr_commit_write``.
- ``top_pause_launch`` cannot tell from the ports whether a pause reached
  the engine on the launch pulse or on the capture pulse, because both take
  effect after the capture pulse. The test claims no more than that.
- The pricing wait of one session with a stale price in the pricing unit (up
  to 8 cycles, TOK-22a) is derived from the pipeline and not measured by a
  test.
- ``top_por_quiesce`` pulses a partition power-on reset in QUIESCE, CLAMP,
  READY and while shifting. A power-on reset in ACK_WAIT and during the
  release sequence is covered by the engine's unit tests only.
- The seed credit fault of review row 34 is reproduced by the engine unit
  test ``eng_credit_gate``. No top-level test builds the hang it could cause
  (a reseeded session of 514 or more seed words with a slow quiesce
  acknowledge).
- The proofs that mutant m42 is equivalent model each clock as a free tick
  (``dv/mutants/proofs/fv_tick_map.v``) rather than with the multiclock mode
  of the prover, and the miter assumes that registers without a reset power
  up equal in both copies.
- The same seed draws different random values in Verilator and in the
  default simulator, so a seed reaches different cases in each.
- ``.ci/run`` took 45 minutes on a clean clone with eight cores, not the half
  hour it aims at. The coverage step (2,158 s) is set by the Verilator builds
  and by the four ``top_soak`` runs under Verilator, of 770 s to 1,150 s
  each.
- Engine paths move by up to about 100 ps between synthesis runs of the same
  RTL, and the smallest margin of ``lhs_top`` on the release RTL is 71.2 ps
  (``part_clk_1``, physical design document, section 6).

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
- For one cycle after a commit or a cut lowers the budget, the reservation
  target of the token manager (budget in force less the reserved cost) can
  wrap, and that cycle throttles nothing. The next cycle uses the settled
  values.

6 Code left as it is
====================

- The duplicates tool lists the port lists repeated across ``lhs_core``,
  ``lhs_top`` and ``lhs_dma``, and the repeated setup in the token manager's
  unit testbench and its formal harness. These are hierarchy and harness
  repetition and were not merged.
- ``lhs_pwr`` is about a third of the cells of ``lhs_core``, mostly the
  prefix sums of the parallel cut solver (physical design document,
  section 8).
