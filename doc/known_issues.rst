.. ============================================================================
.. known_issues.rst
.. Failing tests, unmet targets and missing features
.. ============================================================================

############
Known issues
############

1 Failing tests
===============

The following tests are in the suite and fail. Their ``tests.list`` lines are
marked ``known``, so the runner reports them without counting them.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``targets_ramp_release``
     - Checks that the current steps of engines that start shifting stay
       within RAMP_STEP in every sliding 256-cycle window. The specification
       (TOK-20) reloads the ramp allowance at fixed window boundaries, so two
       grants either side of a boundary can together reach twice RAMP_STEP
       within fewer than 256 cycles. Measured: 170 against a step of 100. The
       design meets TOK-20 as written. Closing the gap needs a sliding-window
       ramp in the token manager.
   * - ``targets_stall_raise``
     - An engine that stalls for seeds while raises are granted. The engine
       now pauses itself once a stall passes the divider in force, also when a
       raise lowers the divider during the stall, and returns at divider 16
       (unit test ``eng_stall_raise``). The test still fails on its TOK-22
       check: across a capture window or a stalled boundary the partition
       ports show two one-step raises between two shift periods, because
       every such cycle is a rate point (PAR-19, PAR-21). Whether the token
       manager must space its raises by at least one shift period, or the
       check is stricter than the rules, is not yet decided.

2 Targets not met
=================

The following targets of the requirements are missed. Each figure names the
make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 30 15 15 40

   * - Target
     - Required
     - Measured
     - Reason
   * - Stuck-at coverage of ``lhs_sched`` in plain mode after 8,192
       patterns (``make grade``)
     - 90 %
     - 74.22 %
     - The eligibility of an entry needs a 7-bit key compare and a free
       partition, which random scan states almost never give, so the
       selection logic is rarely exercised. ``doc/grading.rst`` gives the
       analysis and the restructuring proposed for a second attempt. The
       low-toggle weights lose no points against plain mode.
   * - Setup slack at synthesis, ideal clocks (``make synth``)
     - 0 ps or more
     - ``lhs_core`` -223 ps, ``lhs_eng`` -39 ps, ``lhs_top`` -513 ps
     - The APB decode paths of the first run were removed by registering the
       decode in the setup cycle. The worst central path is now in
       ``lhs_pwr`` (``level_q`` to ``held_q``), whose paths vary between runs
       by more than their margin. The engine path is a 16-bit credit add
       behind the sequencer state decode. The engine laid out alone closes
       with +441.7 ps setup and +12.9 ps hold (``make pnr``).
       ``doc/physical.rst`` lists every failing path.

3 Missing features and checks
=============================

The following items are not built or not run yet.

- Layout of ``lhs_core`` (266,654 cells at synthesis, beyond the 40,000-cell
  guidance for one run) and the equivalence check of routed netlists
  (``make pnr`` covers one ``lhs_eng`` only). The synthesized netlist has not
  been simulated from X.
- TAP register accesses carry no error flag. An access that APB would refuse
  has no effect and reads as zero.
- The PRPG field of the engine debug segment shows chain inputs 0 to 63,
  because ``lhs_stim`` has no PRPG output.
- Coverage collection, the formal target and random-initial-state runs are
  not in ``make test``. SymbiYosys proofs of ``lhs_iso`` and ``lhs_occ``
  exist in ``dv/unit/eng`` but have no make target, and ``lhs_pwr`` has no
  proof yet.
- Under Verilator each testbench build takes 6 to 8 minutes, which exceeds
  the runner's default limit on a loaded machine. Of the top-level suite only
  ``top_tap_idcode`` and ``top_plain_smoke`` were run under Verilator
  (``python3 dv/run_tests.py --sim verilator --timeout 1800``), and both pass.
  The unit tests of the engine pass under Verilator.
- The RTL has not been run through Verible's formatter.

4 Deliberate deviations
=======================

- The acknowledge flop of ``lhs_hs_sync_dst`` and its request synchronizer
  have no reset. Dropping the acknowledge in a central reset while the power
  controller still holds its request would let the next request merge with
  the one already answered. RST-1 states the resulting behaviour.
- The raw reset bit of each link control bundle crosses without a
  synchronizer. It only gates the reset of the counters, echoes and pointers
  while both domains are in reset. If one domain leaves reset at the instant
  the other enters it, the combined reset can be a short pulse.
- A repricing at a commit is not charged to the ramp allowance (TOK-20),
  and a session whose booked cost exceeds a RAMP_STEP lowered by a commit
  waits for its start grant until the step is raised (TOK-21).
