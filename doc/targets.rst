.. ============================================================================
.. targets.rst
.. Power targets and token cases measured at the top level
.. ============================================================================

##############################################
Lahnstein-LBIST power targets and token cases
##############################################

1 Testbench
===========

The power targets of the requirements and the token cases of the second design
review (findings 14 and 16 to 19) are measured on ``lhs_top`` with all 24
engines, from the ports only. The tests (``dv/targets``) run in the top-level
testbench ``tb`` itself, built with ``LHS_TARGETS`` defined so that it takes
its tests from ``lhs_tgt_pkg``, and reuse its environment (``dv/top``): the APB, AXI, power controller and partition models,
the reference model and the scoreboard. Every record in the ring is still
checked against the model, so each test also checks the sessions it runs. A
test is chosen with ``+TEST=name``.

1.1 Rate monitor
----------------

One monitor per partition rebuilds the shift rate from ``scan_en_o`` and
``shift_en_o``. A shift period starts when group 0 shifts. Its divider is exact
once group 15 has shifted, because group 15 sits at offset ``d - 1`` (PAR-9.2).
Until then the period carries an estimate from the number of groups shifting in
its first cycle (``ceil(16 / d)``). Every figure below uses exact dividers,
because the cut evaluation runs 24 partition cycles behind the simulation and
the register comparisons skip periods that group 15 has not closed.

The active cost of an engine at time ``t`` is the price (TOK-1) of the period
that contains ``t``, and 0 between periods, so paused, stalled and idle engines
cost nothing. Prices use the programmed base cost and mode factor. Before the
first capture pulse of a session the factor is ``max(factor(m), factor(PLAIN))``
and afterwards ``factor(m)``, following TOK-2 and PAR-26.

1.2 Time units
--------------

Latencies at the partition ports are counted in periods of the fastest
partition clock of the testbench (1,660 ps), which never gives a smaller count
than any other partition clock. Central cycles are 3,334 ps.

2 Targets
=========

2.1 Cut latency
---------------

The requirement is that after any budget cut in random traffic, the active cost
is at or below the new budget within 64 partition cycles.

Twelve partitions run back-to-back sessions with chains of at most 8 cells, 16
to 48 patterns, per-pattern reseeding and random toggle, mask and capture
modes, so the down links carry seed traffic while the cuts are made. The level budgets are
40, 180, 320, 460, 600, 740, 880 and 1,023 tokens. The lowest is below the
divider-16 price of most partitions, so a cut to it pauses sessions. Each cut
is requested at a level below the active cost of the moment, after waiting for
a capture window to start on a running partition and then 0 to 8 of its
cycles. Because the power controller model runs on its own clock, the request
rises a few cycles later. The test prints how many cuts fell at each offset,
which was 2 to 11 cycles into the window over both seeds. A rise back to 1,023
tokens follows any cut below 400 tokens.

The active cost is evaluated every 1,660 ps. For each cut,
the latency is the time from the rise of ``pwr_req_i`` to the end of the last
interval in which the active cost exceeds the new budget, up to the next
request. The test fails if any latency exceeds 64 cycles or if fewer than half
of the cuts found the active cost above the new budget.

2.2 Utilization
---------------

The requirement is that with six or more eligible sessions waiting, granted
tokens average at least 85% of the budget over 200,000 central cycles.

The budget is 1,023 tokens with no cut. Base costs are 20, 45, 70, 100, 140,
180, 220 and 250 (partition ``p`` takes entry ``p mod 8``), toggle modes are
random, target dividers are 4 to 8, chains have 12 to 40 cells and sessions 6
to 16 patterns. WAIT_BOUND is 3,000 cycles, and the
largest command (partition 7, base 250, divider 4) waits long enough to age.
The test keeps at least nine commands queued on partitions with no session
pushed or running, so no queued command is blocked by its partition or a
conflict group. HELD_TOTAL is read back to back over APB, and every read is a
sample. The average is taken over the samples with six or more commands waiting,
after a warm-up of 10,000 cycles. The test fails if fewer than 90% of the
samples had six or more commands waiting or if no command waited past
WAIT_BOUND.

3 Token cases
=============

The following table lists the tests of findings 14 and 16 to 19 of the design
review and the rules each test checks. Finding 15 (link reset) is covered by the
link tests.

==================  =======  ============================================================
Test                Finding  Case and checks
==================  =======  ============================================================
``ramp_release``    14       Ten partitions (base 55 to 64) hold back their quiesce
                             acknowledge for 15,000 central cycles, then answer in the
                             same cycle. RAMP_STEP is 100 and every session targets
                             divider 4. The current step of a first shift is its
                             price, and that of a faster period is the price
                             difference. The sum over any 256-cycle window must not
                             exceed RAMP_STEP (the case), and every first period must
                             be at divider 16 (PAR-24, TOK-22). Each start costs more
                             than half of RAMP_STEP, so one start grant fits in a
                             fixed window (TOK-20), and the first and third of any
                             three starts must be at least 128 cycles apart at the
                             ports
``ramp_window``     14       The rule as TOK-20 states it. The ten partitions of
                             ``ramp_release`` hold back their acknowledge for 1,000 to
                             3,000 central cycles, then answer 3 partition cycles apart.
                             There is no cut and no reseeding, so no session pauses and
                             the ramp amounts are start grants (the first period, at its
                             price) and raises (the price difference of a faster period),
                             summed in fixed 256-cycle windows of ``clk_i``. TOK-20
                             aligns the windows to cycle 0, but the ports show a grant
                             after a delay that the specification does not fix, so the
                             test requires one alignment of fixed windows to hold for the
                             whole run, with no window above RAMP_STEP, and reports the
                             least delay for which the TOK-20 alignment holds. Every
                             first period must be at divider 16, so no raise comes before
                             a session's first shift (TOK-22, PAR-24)
``flush_price``     16       A weight-1/4 session (base 48, divider 16) with the flush
                             and 150-cell chains runs alone. HELD_TOTAL must read the
                             plain price (48) from the first shift to the first capture,
                             and the own price (18) from 100 cycles after it (TOK-2,
                             TOK-3)
``stall_raise``     17       One engine with 2-cell chains, 160 patterns, per-pattern
                             reseeding and target divider 4 reads its seeds through a
                             slow AXI memory (latency 200 to 900 cycles, 95% gaps on R).
                             HELD_TOTAL must never be below the price of the divider at
                             the ports (TOK-4). A gap between periods longer than 48
                             cycles is a stall. HELD_TOTAL must fall below the price of
                             the last divider during it (PAR-22, UP_STALL), and the next
                             period must be at divider 16 (TOK-4). Every other divider
                             change must be at most one step faster (TOK-22)
``resume_bound``    18       Budget 150, RAMP_STEP 60 and WAIT_BOUND 2,000. Sessions of
                             base 45, 45 and 60 run at divider 16, and a cut to 100
                             pauses the newest. Commands of base 10 keep arriving. The
                             paused session must resume within 3,000 cycles of the later
                             of the cut plus WAIT_BOUND and the end of the other two
                             sessions (TOK-16)
``aged_cgroup``     19       Conflict groups {0, 1} and {0, 2}. Partitions 1 and 2 are
                             queued by their periodic timers every 700 and 850 cycles,
                             and a command for partition 0 is pushed while they run.
                             WAIT_BOUND is 3,000. Partition 0 must be admitted within
                             WAIT_BOUND plus twice the longest periodic session plus
                             3,000 cycles of its push (TOK-13)
==================  =======  ============================================================

4 Results
=========

The following table gives the figures measured on the design as it stands. The
tests are registered in ``dv/targets/tests.list`` under the names
``targets_<test>`` and run with ``make test`` (``make test TESTS=targets_`` runs
them alone).

==================  =====  ====================================================  ======
Test                Seed   Figure                                                Result
==================  =====  ====================================================  ======
``cut_latency``     1      Worst 39.0 partition cycles over 14 cuts, all 14      pass
                           above the new budget at the request (limit 64)
``cut_latency``     2      Worst 41.6 partition cycles over 14 cuts, all 14      pass
                           above the new budget at the request (limit 64)
``utilization``     1      0.981 of the budget over a 10,000-cycle window in     pass
                           the suite (longest wait 3,309 cycles). 0.9735 over
                           200,000 cycles (56,579 samples, longest wait 4,821
                           cycles counted from the start of traffic), run with
                           ``+WINDOW=200000``
``ramp_release``    1      170 tokens of current step in one 256-cycle window    fail
                           at the ports (RAMP_STEP 100). Every first period
                           at divider 16, and no three starts within 128 cycles
``ramp_window``     1      10 starts and 70 raises. 102 of the 256 alignments    pass
                           of fixed windows hold, the largest sum at best 100
                           (RAMP_STEP 100). The TOK-20 alignment holds with
                           no delay from grant to port
``ramp_window``     2      10 starts and 63 raises. 25 of the 256 alignments     pass
                           hold, the largest sum at best 100. The TOK-20
                           alignment holds with no delay from grant to port
``flush_price``     1      809 samples at 48 before the first capture, 1,564     pass
                           at 18 after it
``stall_raise``     1      6 returns after a stall, 2 of them at divider 15.     fail
                           HELD_TOTAL fell in every stall and covered the
                           port rate in every sample
``stall_raise``     2      9 returns after a stall. One stall of 477 cycles      fail
                           with HELD_TOTAL at 160 throughout, then shifting
                           at divider 4
``resume_bound``    1      Resumed 6,380 cycles after the cut (bound 9,360)      pass
``resume_bound``    2      Resumed 6,347 cycles after the cut (bound 9,323)      pass
``aged_cgroup``     1      Admitted 4,523 cycles after the push (WAIT_BOUND      pass
                           3,000, bound 8,878)
==================  =====  ====================================================  ======

The 200,000-cycle utilization run took 7 minutes on a loaded machine, so the
suite runs a 10,000-cycle window and the full length is run by hand.

4.1 Open cases
--------------

In ``ramp_release`` the 170 tokens are two starts 50 cycles apart and the raises
that followed them. TOK-20 limits the ramp amounts granted in each fixed window,
so two start grants on either side of a window boundary reach the ports close
together, and a sliding window at the ports can hold up to twice RAMP_STEP. The
test found no three starts within 128 cycles. Shifting these steps back by any
one delay from 0 to 60 cycles and counting windows from the release of
``rst_ni`` puts 101 to 170 tokens in one fixed window, but a raise waits up to
one shift period for its boundary while a start does not, so the delays differ
and the ports do not settle whether TOK-20 holds. The case as stated uses any
256-cycle window. ``ramp_window`` checks fixed windows, as TOK-20 states the
rule, and passes.

In ``stall_raise`` with seed 1, HELD_TOTAL cycled through 0, 40 (a resume grant
at divider 16) and 45 (a raise to 15) about every 20 cycles during each stall,
so the engine paused itself, resumed and took the raise at the stalled pattern
boundary (PAR-19). Where the seed then arrived, shifting returned at divider 15
with the raise paid for. The case requires divider 16 on return.

In ``stall_raise`` with seed 2, the engine stopped shifting after a period at
divider 7 while its raises to divider 4 were granted. It did not shift for 477
cycles, HELD_TOTAL stayed at the divider-4 price of 160 with no UP_STALL, and it
then shifted at divider 4. PAR-22 requires a pause after ``d + 2`` cycles of
stall, and TOK-4 a return at divider 16 through the grant path.
