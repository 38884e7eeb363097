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
(``make test``). The following runs fail under Verilator (``make coverage``),
and their ``tests.list`` line is marked ``known:verilator``, so the coverage
run reports them without counting them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Reason
   * - ``targets_cut_latency`` seeds 1 and 2, under Verilator
     - Each run takes about 60 s in the default simulator and passes there
       (worst 40.3 partition cycles against 64). Under Verilator with
       coverage both runs were still running after 20 minutes, and they end
       at the coverage run's limit of 1,800 s. The cause of the slowdown has
       not been found. The coverage figures do not include these two runs.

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
   * - Setup slack of ``lhs_top`` at synthesis, ideal clocks (``make synth``)
     - 0 ps or more
     - -152.2 ps (central clock), -149.6 ps (worst of 8 failing partition clocks)
     - The engine and the central controller meet their clocks in their own
       runs (``lhs_eng`` +154.4 ps, ``lhs_core`` +47.5 ps), but the same
       paths come out 150 to 250 ps worse in the run of the whole top. The
       worst are the APB read paths of ``lhs_regs`` and, in the engines, the
       signature-buffer entry write (``lhs_sig_buf`` ``count_q`` to
       ``entry_q``) and the clock controller's mode into the PRPG. This is
       the second attempt, and the miss is listed.
   * - Equivalence of the routed ``lhs_core`` with its RTL (``make pnr``)
     - proved
     - no answer
     - Two attempts gave no answer (exit 2): on the earlier RTL without the
       reset inputs named (2,290 s, 5,750 registers without a partner), and
       on the final RTL with them (3,600 s, its budget, 5,258 registers
       without a partner). Leaving the registers that the reset does not set
       free, or a check unit by unit, has not been tried. The routed
       ``lhs_eng`` is proved equal.

3 Limits of the checks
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
- The power-controller model of the top-level testbench drops its request
  after an acknowledge even if a central reset fell in between, although the
  reset rule (RST-1) lets it hold the request until the acknowledge rises
  again. No test resets the central domain while the acknowledge is high
  except ``top_reset_pwr_req``, which drives the handshake itself.
- The pricing wait of one session with a stale price in the pricing unit (up
  to 8 cycles, TOK-22a) is derived from the pipeline and not measured by a
  test.
- Runs from a random start state (Verilator) stop at time zero in most
  testbenches, because the simulator gives every clock a rising edge at time
  zero before the testbench asserts its resets. The synchronizer, DMA, log
  and sequencer testbenches were changed to assert their resets before the
  first clock edge and pass from a random start. The others, and the
  top-level testbench, still run from a zero start in ``make coverage``.
- The failing and near-failing paths (section 7 of the physical design
  document) and the area per unit (section 8) were taken on the RTL before
  the token manager was rebuilt and the link clears were changed. The final
  RTL was synthesized, laid out and run at gate level again, and those
  figures are in sections 6 and 9 to 11.

4 Deliberate deviations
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
