.. ============================================================================
.. grading.rst
.. Stuck-at and transition grading of the scheduler
.. ============================================================================

############################################################
Lahnstein-LBIST stuck-at and transition grading of lhs_sched
############################################################

1 Method
========

The scheduler ``lhs_sched`` is graded as if it were a partition under test by
one engine. Yosys reads it with its package through ``read_slang``, flattens it
and maps it to simple gates (``synth``, ``dffunmap``, ``abc -g simple``). kyupy
reads the gate netlist and simulates every stuck-at fault against the patterns
that the engine would shift in, and every transition fault against the same
patterns launched off capture (LOC) and off shift (LOS). ``make grade`` runs
every step and fails when a target is missed or a check fails.

1.1 Netlist and scan cells
--------------------------

Every flop is a scan cell. Its output is loaded by the pattern and its D input
is captured after one functional clock. The data inputs of ``lhs_sched`` are
scan cells as well, as the boundary cells of a wrapper would be, because in
``lhs_core`` they come from registers that are scanned in the same way. Every
output is observed. The reset is held inactive and ``test_en_i`` is held at 1,
as it is while the block is under logic BIST (section 3.3). The clock and reset
nets are outside the fault model. The following table gives the netlist and the
scan configuration.

=========================  ========  =========================================
Item                       Value     Note
=========================  ========  =========================================
Gates                      46,339    AND 22,539, OR 17,717, NOT 1,792,
                                     XOR 2,372, MUX 1,919
Flops                      1,419     all with asynchronous reset
Input scan cells           1,994     every input but ``clk_i``, ``rst_ni``
                                     and ``test_en_i``
Scan cells                 3,413
Chains                     256       all chain inputs of one engine
Chain length               14        3,413 cells over 256 chains
Outputs observed           97
=========================  ========  =========================================

Cell ``k`` in netlist order (inputs in port order, then flops) is placed in
chain ``k / 14`` at position ``k mod 14`` from the scan input. As the interface
specification gives it (section 9.2, PAR-11), the chain input of shift ``s`` of
a load sits at position ``13 - s`` when the load ends.

1.2 Patterns
------------

The patterns are the chain inputs of one session without reseeding, as the
stimulus PRPG, phase shifter and low-toggle hold of the interface
specification (section 10.2, Stimulus) produce them from the constant tables of
``lhs_tables_pkg``. Pattern ``n`` takes the PRPG steps ``14n`` to ``14n + 13``,
and the weighting PRPG runs on across the loads. Grading uses PRPG seed
``91b7584a2265b1f5`` and weighting seed ``d8f16adf``, drawn from seed 1 of the
script.

In plain mode the graded patterns are captured from the RTL. ``make grade`` runs
``lhs_stim`` in the simulator through the datapath dump testbench of the GF(2)
checks for the whole session (8,192 loads of 14 shifts, 114,688 chain inputs)
and grades the dumped chain inputs. A Python model of the PRPG, phase shifter
and hold must match the dump bit for bit, PRPG states included. The low-toggle
modes are graded from the model, which is checked against the RTL on 4 loads
(56 steps) in each mode. The dump testbench runs low-toggle mode only with
reseeding, so there every load is reseeded with the model's own start state,
which reproduces an unbroken session.

X-masking is off (MASK_MODE 0), and aliasing in the compactor and MISR is not
modeled, so a fault counts as detected when any scan cell or output differs.

1.3 Faults
----------

The fault list holds stuck-at-0 and stuck-at-1 on every line of the netlist,
stems and fanout branches alike. Tie lines and the clock and reset nets are left
out, and the lines of ``test_en_i`` stay in. This gives 205,364 faults on
102,682 lines. Faults that are equivalent through a NOT, AND or OR gate are
simulated once (121,268 classes), and coverage counts every fault of the full
list.

Each fault is injected with kyupy's logic simulator on the fault's fanout cone,
with all patterns in parallel. The first 512 patterns are run on every fault and
all 8,192 on the faults left. Named wires that nothing reads are removed from
the netlist before simulation, because the simulator's scheduler would
otherwise skip the logic that drives them.

1.4 Transition faults
---------------------

Transition faults are graded in plain mode, under each launch kind, on the same
8,192 dumped loads. Every pattern is simulated as two frames, V1 before the
launch and V2 after it, and the capture takes the response to V2. The following
table gives how the two frames are formed.

======  ================================  ====================================
Launch  V1                                V2
======  ================================  ====================================
LOC     The load, as for stuck-at faults  Response to V1. Every flop takes its
                                          next state and every input cell
                                          keeps its value
LOS     The load one shift short. The     The load after its last shift,
        cell at position ``p`` holds the  which is the launch edge (the
        chain input of shift ``12 - p``   stuck-at load)
======  ================================  ====================================

In LOS the last cell of a full chain (position 13) holds before the last shift
what position 0 of the same chain held after the capture of the pattern before.
That is the next state of a flop, or the unchanged value of an input cell.
Before the first pattern it holds the flush (interface specification, section
9.4), whose bit there is 0, because the graded session is taken to start with
the flush. A chain of fewer than 14 cells takes every V1 value from its chain
inputs. The dump holds every shift of every load, the last but one included, so
the dump testbench is unchanged.

A slow-to-rise fault is detected when V1 sets its site to 0, V2 sets it to 1,
and the site held at 0 under V2 changes a captured flop or an output.
Slow-to-fall is the same with 1 and 0 swapped. The sites are the lines of the
stuck-at list, so the list holds 205,364 transition faults. Only faults
equivalent through a NOT are simulated once (201,780 classes), because the two
frames at the input and output of an AND or OR gate differ.

kyupy's logic simulator computes both good frames, under LOC through its own
capture and transfer of the flop states. A fault is then injected as its site
stuck at the initial value in the patterns whose good frames carry its
transition, with the fanout-cone simulation of the stuck-at faults. Two checks
guard this:

- Before the grading, a self-test grades a five-gate circuit with two flops
  under three LOC and three LOS patterns and compares the frames and the first
  detecting pattern of all 22 transition faults with values worked out by hand.
- For each launch kind, 24 detected and 8 undetected faults drawn with the
  script's seed are simulated again by a direct two-frame simulation. It
  shifts the chains period by period (flush, loads and carried captures
  included), evaluates the netlist gate by gate on one bit per pattern, and
  gives the site under V2 the AND (slow to rise) or OR (slow to fall) of its
  two good values. The detecting patterns must agree for all 8,192 patterns.

The following table lists what the grading models and what it leaves out.

==================  ==========================================================
Effect              Treatment
==================  ==========================================================
Launch and capture  Launch at the last shift (LOS) or at the first capture
                    pulse (LOC), capture one clock after the launch
Delay size          A fault is late by a whole clock or not at all. Path
                    delays are not modelled
Previous capture    Carried into the LOS V1 at the last chain position. A
                    fault effect captured by one pattern is not carried into
                    the next pattern's V1
Input cells         Held at the LOC launch and at every capture. The next
                    state of the registers that they stand for is not modelled
Observation         Every flop and output at the capture. X-masking and
                    compactor and MISR aliasing are not modelled
Scan enable         The at-speed LOS scan enable is taken to reach every cell
                    in time
==================  ==========================================================

2 Results
=========

The following table gives the coverage measured by ``make grade`` after each
number of patterns. The target is 90% in plain mode after 8,192 patterns, and
each low-toggle mode may lose at most 3 points against plain.

============  ======  ======  ======  ======  ======  ========================
Toggle mode   512     1,024   2,048   4,096   8,192   Requirement
============  ======  ======  ======  ======  ======  ========================
Plain         91.42%  93.83%  95.21%  96.29%  96.87%  90% at 8,192 (met)
Weight 1/2    92.83%  95.47%  96.85%  97.80%  98.29%  at most 3 points below
                                                      plain (met)
Weight 1/4    92.60%  95.82%  97.27%  98.12%  98.69%  as weight 1/2 (met)
Weight 1/8    90.17%  94.46%  96.34%  97.45%  98.23%  as weight 1/2 (met)
============  ======  ======  ======  ======  ======  ========================

Every low-toggle mode grades above plain mode after 8,192 patterns, by 1.42,
1.82 and 1.35 points for weights 1/2, 1/4 and 1/8.

The following table gives the transition-fault coverage in plain mode, measured
by the same run of ``make grade``, with the split by direction and the share of
faults that no pattern launches. The requirements set no target for it.

======  ======  ======  ======  ======  ======  =======  =======  ========
Launch  512     1,024   2,048   4,096   8,192   Rise     Fall     Never
                                                                  launched
======  ======  ======  ======  ======  ======  =======  =======  ========
LOC     13.35%  15.11%  16.90%  18.54%  19.77%  18.63%   20.91%   74.23%
LOS     84.97%  90.00%  92.18%  93.67%  94.66%  94.58%   94.74%   0.36%
======  ======  ======  ======  ======  ======  =======  =======  ========

Under LOC the input cells keep their values at the launch, so only logic in the
fanout of a flop sees a transition. Most of ``lhs_sched`` computes from its
inputs (command fields, cost tables, budget and room), and 74.23% of the faults
never see their transition. LOS launches from every scan cell, inputs included,
and comes within 2.21 points of the stuck-at coverage.

These figures were measured on the RTL that carries the launch kind through
the scheduler for launch-off-shift patterns (section 7 of the architecture
description).

3 Testability of the scheduler
==============================

Random scan states make every flop and input equally likely 0 or 1. Logic
behind a wide AND term, a wide OR of dense terms, a long carry chain or the low
bits of a wide compare is then almost never sensitized. The scheduler is built
so that each such term is either a few flops wide or directly observed.

3.1 Registered terms
--------------------

The following table lists the registers that split the selection path. Each
holds the state of the cycle before. The take, and in the next cycle the
removal, mask the conflicts of an admission by entry until it reaches
``free_q`` through ``pending_q``, so no two commands of one partition or
conflict group are offered in consecutive cycles.

==================  ==========  ===============================================
Register            Width       Holds
==================  ==========  ===============================================
``free_q``          24          Row idle and no partition of a shared conflict
                                group active or pending, per partition
``pair_q``          120         Two entries share the partition or a conflict
                                group, upper triangle only
``fundable_q``      16          Start cost within RAMP_STEP and the budget in
                                force
``afford_q``        16          Fundable and the start cost within the room
``aged_ahead_q``    16          An older aged, fundable command of a shared
                                group has an idle row
``aged_q``          16          Entry aged
``eligible_q``      16          Entry eligible apart from tokens and
                                reservation, and not in flight
``unchosen_q``      16          As ``eligible_q``, without the mask of the
                                entry chosen in the same cycle. Selection uses
                                it when that entry is cancelled before its
                                offer
``reserve_hot_q``   16          Entry that reserves
``settle_q``        3 x 16      Price pipeline passed since the command was
                                written
``wait_ones_q``     4 x 16      Segment of the wait count all ones
``wait_above_q``,   4 x 16      Segment of the wait count above, or equal
``wait_equal_q``    each        to, the same segment of WAIT_BOUND
==================  ==========  ===============================================

A selection candidate is the AND of ``q_valid_i`` and four registered terms
(eligibility, affordability and the reservation flag and entry). The wait
counters are 24 bits wide in four segments of 6 bits. The carry into a segment
and the compare against WAIT_BOUND combine the per-segment flags, which are
taken from the next count, so they always match ``wait_q``. The timing at the
ports stays within the interface specification (section 8.3, TOK-10). A command
written in cycle ``c`` is admitted in cycle ``c + 6`` at the earliest, and a
change of the session table, the ages or the budget reaches the selection
within 2 cycles, and a change of WAIT_BOUND or the conflict groups within 3.

3.2 Test points
---------------

The following table lists the test points. Each is active only while
``test_en_i`` is 1.

====================  ===========  ============================================
Point                 Kind         Effect in test mode
====================  ===========  ============================================
``observe_q``         Observation  One flop per entry captures the parity of
                                   the cost compares (RAMP_STEP, budget, room),
                                   the row idle and partition free selects, the
                                   removal and in-flight masks and ``ready``
Reservation request   Control      ``observe_q`` of an entry also raises its
                                   reservation request
Age blocker           Control      ``observe_q`` of an entry also makes it a
                                   blocker of younger conflicting entries
Field decorrelation   Control      Bit ``b`` of the partition and mode fields
                                   of entry ``e`` is XORed with bit ``b`` of
                                   entry ``(e + b + 1) mod 16`` before decoding
====================  ===========  ============================================

The decorrelation serves the low-toggle modes. A held group gives neighboring
cells of a chain the same value, so the 5-bit partition field of an entry is
mostly 0 or 31, and the decoders, the base and group multiplexers and the
conflict compares behind it are otherwise left untested.

3.3 Test mode
-------------

Grading holds ``test_en_i`` at 1 in every pattern, as logic BIST of the central
controller would. The observation flops are loaded and captured like every
other flop, and their loaded values drive the control points. In mission mode
``test_en_i`` is 0 (as it is in the timing constraints), the observation flops
stay at 0 and every control point passes the mission value unchanged. The
functional tests run with ``test_en_i`` at 0.

4 Undetected faults
===================

``make grade`` lists, for the undetected faults of each mode and launch kind,
the scan cells and outputs in their fanout. In plain mode 6,419 stuck-at faults
are undetected, and a fault can reach several points. The following table gives
the points reached by most of them.

===================  ======  ================================================
Point                Faults  Logic in the fanin
===================  ======  ================================================
``observe_q``        4,193   Cost compares against RAMP_STEP, the budget in
                             force and the room, row and partition selects
``afford_q``         4,100   Cost compares against the room and the budget
``free_q``           1,809   Conflict-group decode of busy partitions
``aged_ahead_q``     1,060   Age-blocking terms
``fundable_q``       963     Cost compares against RAMP_STEP and the budget
===================  ======  ================================================

The undetected LOS transition faults (10,970) reach the same points, led by
``observe_q`` (6,693), ``afford_q`` (6,083), ``aged_ahead_q`` (2,580),
``fundable_q`` (2,367) and ``free_q`` (2,272). Of the 164,760 undetected LOC
transition faults, 87,310 reach the price pipeline registers
``g_cost.u_cost.bf_q``, which are fed from the command and the cost tables
alone, and 43,324 reach ``pair_q`` (named ``conflict`` in the netlist), fed
from the partition fields and the conflict groups.

In a magnitude compare of random values a low-order bit matters only when every
higher bit matches, so the cost compares are expected to resist random
patterns. The conflict-group decode ORs the busy state of 24 partitions, and
random busy bits make that OR almost always true.

5 Running the grading
=====================

``make grade`` first runs the transition self-test
(``dv/grade/transition_selftest.py``), then writes the netlist, the Yosys log
and the stimulus simulations to ``build/grade`` (or the ``BUILD_DIR`` given).
Two measured runs took 7.7 and 9.6 minutes on a shared machine, synthesis
included. The stuck-at grading alone had taken 4.6 minutes on the same machine. The scripts need kyupy
and NumPy. kyupy compiles its simulation kernel with numba when numba is
installed, as it was for the measured run. ``dv/grade/scan_faults.py`` holds
the scan chains, the fault simulation and the direct two-frame simulation that
both scripts use.

The script prints the coverage of each mode, and of each launch kind, after
each number of patterns, then one line per check, each starting with ``ok`` or
``FAIL``, and exits non-zero when any check fails. A run without
``--check-rtl`` grades no transition faults and fails, because their patterns
come from the RTL dump only. A missing netlist, constant table or
testbench, a missing held input, a netlist cell that the reader skips, a line
of a stimulus dump that does not parse, a failed stimulus simulation, a
mismatch between model and RTL, a bad command line, any exception and a toggle
mode or launch kind left ungraded each end in a ``FAIL`` line, as does a
disagreement of the self-test or the direct two-frame simulation. The script
also takes ``--modes`` and ``--launches`` to grade some modes or launch kinds
only, which then fails the run, ``--seed`` to draw other PRPG and weighting
seeds and the cross-checked faults, and ``--hard`` to set how many observation
points of the undetected faults are listed.
