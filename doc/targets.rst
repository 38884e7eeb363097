.. ============================================================================
.. targets.rst
.. Power targets and token cases measured at the top level
.. ============================================================================

##############################################
Lahnstein-LBIST power targets and token cases
##############################################

1 Testbench
===========

The power targets of the requirements, the memory BIST targets and the token
cases of the second design review (findings 14 and 16 to 19) are measured on
``lhs_top`` with all 24 engines, from the ports only. The tests (``dv/targets``) run in the top-level
testbench ``tb`` itself, built with ``LHS_TARGETS`` defined so that it takes
its tests from ``lhs_tgt_pkg``, and reuse its environment (``dv/top``): the
APB, AXI, power controller and partition models, the reference model and the
scoreboard. Every record in the ring is still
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
cost nothing. Prices use the programmed base cost and the factor of the
session's launch kind ``l`` and toggle mode ``m``. Before the first load of a
session has ended, which the ports show as its first capture pulse, the factor
is ``max(factor(l, m), factor(LOC, PLAIN))``, and afterwards ``factor(l, m)``,
following TOK-2 and PAR-26.

A LOS launch period (PAR-32) shows no shift enable before its launch edge, and
a pause inside it looks the same at the ports. The monitor therefore prices a
launch period at its launch edge, from its length ``n`` and the divider ``d``
of the shift period before it, as the following table gives. Until that edge
the time from the end of the previous period is open, and a user of the
active cost waits for it to close.

==============================  ===============================================
Launch period length ``n``      Priced as
==============================  ===============================================
``d + DEAD_BEFORE``             One period at divider ``d``
``16 + DEAD_BEFORE`` or more    Restarted by a throttle or resume (PAR-34). The
                                last ``16 + DEAD_BEFORE`` cycles at divider 16,
                                the first ``k`` cycles at ``d``, with ``k`` the
                                cycles before those but at most
                                ``d + DEAD_BEFORE - 2`` (the last rate point of
                                the first try), and the cycles between as a
                                pause
Any other length                Restarted by a rate change. The whole period at
                                the faster of ``d`` and ``n - DEAD_BEFORE``
==============================  ===============================================

1.2 Ramp at the ports
---------------------

The ramp rule (TOK-20) is a rolling one. The ramp amounts granted in any 272
consecutive cycles of ``clk_i`` never exceed RAMP_STEP, and the 16 cycles
beyond 256 cover the spread of the delay from a grant to its effect at the
ports (a full down FIFO and the wait for a rate point). The current steps at
the ports in any 256 cycles therefore stay within RAMP_STEP, with no further
slack.

The ramp is the only limit on how fast a session's rate rises (TOK-22). Two
one-step raises taken in one gap between shift periods (a capture window with
dead cycles, a stalled pattern boundary) are allowed when both were charged to
the ramp, and the divider then changes by two steps between consecutive
periods. Between back-to-back periods it changes by one step at most.

At the ports the rule is checked on the ramp cost, the sum over partitions of
the price (TOK-1, TOK-2) of the divider each partition last shifted at. A
partition keeps that price through a gap of up to 48 of its cycles, which
covers a capture window with its dead and idle cycles and a stall shorter than
the self-pause of PAR-22, because its rate then stands without a new grant. A
longer gap is a pause, and the partition costs nothing until it shifts again
under a resume grant. The ramp cost must not rise by more than RAMP_STEP within
any span of 256 central cycles (853,504 ps).

The check runs in every top-level test (``lhs_env``), 40 central cycles behind
the simulation so that every divider is exact and every gap is known. It
restarts after a commit, which reprices sessions without a grant, and after a
central reset. ``stall_raise`` runs the same check once more at its end from
the periods of its rate monitor.

1.3 Time units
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
modes, so the down links carry seed traffic while the cuts are made. The level
budgets are 40, 180, 320, 460, 600, 740, 880 and 1,023 tokens. The lowest is below the
divider-16 price of most partitions, so a cut to it pauses sessions. Each cut
is requested at a level below the active cost of the moment, after waiting for
a capture window to start on a running partition and then 0 to 8 of its
cycles. Because the power controller model runs on its own clock, the request
rises a few cycles later. The test prints how many cuts fell at each offset,
which was 2 to 13 cycles into the window over both seeds. A rise back to 1,023
tokens follows any cut below 400 tokens.

The active cost is evaluated every 1,660 ps. For each cut, the latency is the
time from the rise of ``pwr_req_i`` to the end of the last interval in which the
active cost exceeds the new budget, up to the next request. The test fails if
any latency exceeds 64 cycles or if fewer than half of the cuts found the
active cost above the new budget.

2.2 Utilization
---------------

The requirement is that with six or more eligible sessions waiting, granted
tokens average at least 85% of the budget over 200,000 central cycles.

The budget is 1,023 tokens with no cut. Base costs are 20, 45, 70, 100, 140,
180, 220 and 250 (partition ``p`` takes entry ``p mod 8``), toggle modes are
random, target dividers are 4 to 8, chains have 12 to 40 cells and sessions 6
to 16 patterns. WAIT_BOUND is 3,000 cycles, and the largest command (partition
7, base 250, divider 4) waits long enough to age. The test keeps twelve
commands waiting, each on a partition with no session pushed or running, and
tops them up after every 8 samples. HELD_TOTAL is read back to back. Every
read is a sample, and the figure is the average over every sample of the
window, after a warm-up of 10,000 cycles.

A command is counted as waiting from its push until its descriptor is
requested on AR, which follows its admission. Every such command is eligible,
because its partition has no other session, no conflict group is programmed and
its start cost fits RAMP_STEP and the budget. The count can include a command
in the few cycles between its admission and its descriptor request, so it
is an upper bound during those cycles. The test fails if any sample of the
window has fewer than six commands waiting.

The workload of design-review finding DR10 is checked as well. The test fails
unless all eight base costs are admitted within the window, a command waits at
least 100 cycles past WAIT_BOUND, and in some sample the oldest waiting command
does not fit the headroom (1,023 less the sampled HELD_TOTAL) while a younger
one does.

The suite runs a 10,000-cycle window (``targets_utilization``). ``make
utilization`` runs the full 200,000-cycle window, prints the figure against
0.85 and fails below it or on any other failed check.

2.3 Memory operation rate
-------------------------

The target is that a whole March C- run of a 1,024-word memory at divider 4
issues at least 0.95 operations per partition cycle (MBS-13), and that at every
divider ``d`` the operation rate stays within ``4 / d`` (MBS-14).

``mem_rate`` runs one memory session per divider 4 to 16 on partitions 0 to
12, each with two March C- memories. The first memory covers the soft start at
divider 16, so the second (1,024 words at divider 4, 256 words at the other
dividers) runs wholly at the target divider. The operations of the second
memory are counted at the memory port from the first to the last. At divider 4
the count over that span must reach 0.95 per cycle. At the other dividers the
span also takes in the idle cycles that the last step owes, the rate must not
exceed ``4 / d``, and every step of ``n`` operations must be followed by
``ceil(n x d / 4) - n`` idle cycles. The test also fails unless the port shows
10 operations per word.

2.4 Cut latency with memory sessions
------------------------------------

``cut_latency_mem`` is ``cut_latency`` with the even partitions of the twelve
running memory sessions of 1 to 3 memories of up to 256 words, with random
algorithms, faults and prior repair words, at target dividers 4 to 8. Cuts are
timed from the start of a capture window or from the first operation of an
address step, and the test fails unless at least a third of the cuts were
timed from an address step. A memory session is priced at the slowest divider
that its operation rate at the ports allows. The limit and the pass rule are
those of section 2.1.

2.5 Cut latency with LOS sessions
---------------------------------

``cut_latency_los`` is ``cut_latency`` with about 60 % of the sessions running
LOS patterns, each with its own launch kind's factor. A cut timed from the
window of a LOS session waits 0 to 48 of its cycles instead of 0 to 8, so it
can reach the engine anywhere from the window to the next launch edge,
including the launch period itself. A time inside a launch period that is
still open is evaluated only once that period has reached its launch edge
(section 1.1). The limit and the pass rule are those of section 2.1. The test
also fails unless at least a third of the cuts were timed from a LOS window
and unless the ports showed at least one restarted launch period.

2.6 Utilization with LOS sessions
---------------------------------

``utilization_los`` is ``utilization`` with about half of the commands pushed
as LOS. The start cost that the test expects of each command uses the factor
of its launch kind with the floor of TOK-3. The pass rules are those of
section 2.2, and the test also fails when no LOS command was pushed. The
suite runs it over a 10,000-cycle window.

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
                             exceed RAMP_STEP (the case, TOK-20), and every first
                             period must be at divider 16 (PAR-24, TOK-22). Each start
                             costs more than half of RAMP_STEP, so the first and third
                             of any three starts must be at least 128 cycles apart at
                             the ports
``ramp_window``     14       The fixed-window form of TOK-20, which the rolling rule
                             implies. The ten partitions of ``ramp_release`` hold back
                             their acknowledge for 1,000 to 3,000 central cycles, then
                             answer 3 partition cycles apart. There is no cut and no
                             reseeding, so no session pauses and the ramp amounts are
                             start grants (the first period, at its price) and raises
                             (the price difference of a faster period), summed in fixed
                             256-cycle windows of ``clk_i``. The ports show a grant
                             after a delay that the specification does not fix, so the
                             test requires one alignment of fixed windows to hold for
                             the whole run, with no window above RAMP_STEP. Every first
                             period must be at divider 16, so no raise comes before a
                             session's first shift (TOK-22, PAR-24)
``flush_price``     16       A weight-1/4 session (base 48, divider 16) with the flush
                             and 150-cell chains runs alone. HELD_TOTAL must read the
                             plain price (48) from the first shift to the first capture,
                             and the own price (18) from 100 cycles after it (TOK-2,
                             TOK-3)
``stall_raise``     17       One engine with 2-cell chains, 160 patterns, per-pattern
                             reseeding and target divider 4 reads its seeds through a
                             slow AXI memory (latency 200 to 900 cycles, 95% gaps on R).
                             HELD_TOTAL must never be below the price of the divider at
                             the ports (TOK-4), so every raise was paid. A gap between
                             periods longer than 48 cycles is a stall. HELD_TOTAL must
                             fall below the price of the last divider during it (PAR-22,
                             UP_STALL), and the next period must be at divider 16
                             (TOK-4). Between back-to-back periods the divider may fall
                             by one step at most (TOK-22). Across a shorter gap it may
                             fall by several steps, and the ramp cost must stay within
                             the rolling ramp (section 1.2)
``stall_ramp``      17       ``stall_raise`` with RAMP_STEP 50, so the ramp limits the
                             raises, resumes and starts (the start costs 40)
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

The following table gives the figures of the test step of one run of
``.ci/run`` on the RTL before LOS patterns were added, in which every test
passed. The tests are
registered in ``dv/targets/tests.list`` under the names ``targets_<test>`` and
run with ``make test`` (``make test TESTS=targets_`` runs them alone). The
200,000-cycle utilization figure was measured by ``make utilization`` on the
release 1.0 RTL and has not been measured again. Ramp cost rises are the
largest within 256 central cycles (section 1.2).

=====================  =====  ====================================================  ======
Test                   Seed   Figure                                                Result
=====================  =====  ====================================================  ======
``cut_latency``        1      Worst 32.4 partition cycles over 14 cuts, all 14      pass
                              above the new budget at the request (limit 64)
``cut_latency``        2      Worst 36.0 partition cycles over 14 cuts, all 14      pass
                              above the new budget at the request (limit 64)
``cut_latency_mem``    1      Worst 49.7 partition cycles over 14 cuts, all 14      pass
                              above the new budget, 8 timed from an address step
                              (limit 64)
``cut_latency_mem``    2      Worst 53.2 partition cycles over 14 cuts, all 14      pass
                              above the new budget, 9 timed from an address step
                              (limit 64)
``mem_rate``           1      1.00 operations per cycle at divider 4 (10,240 in     pass
                              10,240 cycles, at least 0.95). At dividers 5 to 16
                              from 0.6250 (limit 0.8000) to 0.2500 (limit
                              0.2500), each within ``4 / d``
``utilization``        1      94.33 % of the budget over a 10,000-cycle window,     pass
                              8 to 12 commands waiting, 16 aged (longest wait
                              4,182 cycles), all 8 base costs admitted
``utilization``        1      95.65 % over 200,000 cycles (``make utilization``,    pass
                              release 1.0 RTL, 56,655 samples), 8 to 12 commands
                              waiting, 174 aged (longest wait 4,794 cycles), all
                              8 base costs admitted, 16,212 samples with the
                              oldest command not fitting and a younger one
                              fitting
``ramp_release``       1      89 current steps, at most 100 in any 256-cycle        pass
                              window, ramp cost rise 100 (RAMP_STEP 100). Every
                              first period at divider 16, and no three starts
                              within 128 cycles
``ramp_window``        1      10 starts and 79 raises. Every alignment of fixed     pass
                              windows holds, ramp cost rise 100 (RAMP_STEP 100)
``ramp_window``        2      10 starts and 78 raises. Every alignment holds,       pass
                              ramp cost rise 100
``flush_price``        1      810 samples at 48 before the first capture, 1,565     pass
                              at 18 after it
``stall_raise``        1      12 returns after a stall, all at divider 16, 2        pass
                              changes of more than one step across a gap of idle
                              cycles, ramp cost rise 160 (RAMP_STEP 1,023)
=====================  =====  ====================================================  ======

The LOS runs were measured on the LOS RTL in the simulator with ``make test
TESTS='^targets_(cut_latency_los|utilization_los)$'``, which passed all three
runs. The following table gives their figures. The other tests of the table
above were not run again on that RTL for this table. ``make utilization``
runs ``utilization`` without LOS sessions, so no 200,000-cycle figure with LOS
sessions is given.

=======================  =====  ==================================================  ======
Test                     Seed   Figure                                              Result
=======================  =====  ==================================================  ======
``cut_latency_los``      1      Worst 37.4 partition cycles over 14 cuts, all 14    pass
                                above the new budget, 8 timed from a LOS window,
                                80 LOS sessions, 465 launch periods restarted
                                (limit 64)
``cut_latency_los``      2      Worst 36.3 partition cycles over 14 cuts, all 14    pass
                                above the new budget, 8 timed from a LOS window,
                                70 LOS sessions, 397 launch periods restarted
                                (limit 64)
``utilization_los``      1      88.95 % of the budget over a 10,000-cycle window,   pass
                                8 to 12 commands waiting, 59 LOS sessions pushed,
                                20 aged (longest wait 5,292 cycles), all 8 base
                                costs admitted
=======================  =====  ==================================================  ======

The 200,000-cycle run takes about 3 minutes, so the suite runs a
10,000-cycle window. The top-level tests ``top_ramp`` (RAMP_STEP 30) and
``top_unfundable`` (RAMP_STEP 150) pass the rolling check of every test as
well.
