.. ============================================================================
.. grading.rst
.. Stuck-at grading of the scheduler
.. ============================================================================

##############################################
Lahnstein-LBIST stuck-at grading of lhs_sched
##############################################

1 Method
========

The scheduler ``lhs_sched`` is graded as if it were a partition under test by
one engine. Yosys reads it with its package through ``read_slang``, flattens it
and maps it to simple gates (``synth``, ``dffunmap``, ``abc -g simple``). kyupy
reads the gate netlist and simulates every stuck-at fault against the patterns
that the engine would shift in. ``make grade`` runs every step and fails when a
target is missed.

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
Gates                      39,121    AND 19,556, OR 15,067, NOT 1,808,
                                     XOR 2,356, MUX 334
Flops                      1,417     all with asynchronous reset
Input scan cells           1,706     every input but ``clk_i``, ``rst_ni``
                                     and ``test_en_i``
Scan cells                 3,123
Chains                     256       all chain inputs of one engine
Chain length               13        3,123 cells over 256 chains
Outputs observed           95
=========================  ========  =========================================

Cell ``k`` in netlist order (inputs in port order, then flops) is placed in
chain ``k / 13`` at position ``k mod 13`` from the scan input.

1.2 Patterns
------------

The patterns are the chain inputs of one session without reseeding, as the
stimulus PRPG, phase shifter and low-toggle hold of the interface
specification (section 10.2, Stimulus) produce them from the constant tables of
``lhs_tables_pkg``. Pattern ``n`` takes the PRPG steps ``13n`` to ``13n + 12``,
and the weighting PRPG runs on across the loads. Grading uses PRPG seed
``91b7584a2265b1f5`` and weighting seed ``d8f16adf``, drawn from seed 1 of the
script.

"Captured from the RTL" is taken to mean that the patterns are exactly those
that ``lhs_stim`` produces. A Python model of the PRPG, phase shifter and hold
generates them, and ``make grade`` first checks the model bit for bit against a
simulation of ``lhs_stim`` in the simulator, through the datapath dump
testbench of the GF(2) checks. The check covers 4 loads (52 steps) in each
mode. In plain mode the RTL runs one unbroken session, and the PRPG states are
compared as well. The dump testbench runs low-toggle mode only with reseeding,
so there every load is reseeded with the model's own start state, which
reproduces an unbroken session. The 8,192 graded patterns themselves are not
simulated in RTL.

X-masking is off (MASK_MODE 0), and aliasing in the compactor and MISR is not
modeled, so a fault counts as detected when any scan cell or output differs.

1.3 Faults
----------

The fault list holds stuck-at-0 and stuck-at-1 on every line of the netlist,
stems and fanout branches alike. Tie lines and the clock and reset nets are left
out, and the lines of ``test_en_i`` stay in. This gives 172,200 faults on
86,100 lines. Faults that are equivalent through a NOT, AND or OR gate are
simulated once (99,338 classes), and coverage counts every fault of the full
list.

Each fault is injected with kyupy's logic simulator on the fault's fanout cone,
with all patterns in parallel. The first 512 patterns are run on every fault and
all 8,192 on the faults left. Named wires that nothing reads are removed from
the netlist before simulation, because the simulator's scheduler would
otherwise skip the logic that drives them.

2 Results
=========

The following table gives the coverage measured by ``make grade`` after each
number of patterns. The target is 90% in plain mode after 8,192 patterns, and
each low-toggle mode may lose at most 3 points against plain.

============  ======  ======  ======  ======  ======  ========================
Toggle mode   512     1,024   2,048   4,096   8,192   Requirement
============  ======  ======  ======  ======  ======  ========================
Plain         90.00%  92.54%  94.32%  95.48%  96.34%  90% at 8,192 (met)
Weight 1/2    91.93%  94.50%  96.21%  97.29%  97.85%  at most 3 points below
                                                      plain (met)
Weight 1/4    92.62%  95.41%  96.96%  97.94%  98.51%  as weight 1/2 (met)
Weight 1/8    89.82%  93.95%  96.04%  97.31%  98.06%  as weight 1/2 (met)
============  ======  ======  ======  ======  ======  ========================

Every low-toggle mode grades above plain mode after 8,192 patterns, by 1.51,
2.17 and 1.72 points for weights 1/2, 1/4 and 1/8.

These figures were measured on the release 1.0 RTL. ``lhs_sched`` has since
gained the session kind, and the grading was not run again.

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

``make grade`` lists, for the undetected faults of each mode, the scan cells
and outputs in their fanout. In plain mode 6,308 faults are undetected, and a
fault can reach several points. The following table gives the points reached
by most of them.

===================  ======  ================================================
Point                Faults  Logic in the fanin
===================  ======  ================================================
``observe_q``        4,177   Cost compares against RAMP_STEP, the budget in
                             force and the room, row and partition selects
``afford_q``         4,088   Cost compares against the room and the budget
``free_q``           1,755   Conflict-group decode of busy partitions
``aged_ahead_q``     1,171   Age-blocking terms
``fundable_q``       1,074   Cost compares against RAMP_STEP and the budget
===================  ======  ================================================

In a magnitude compare of random values a low-order bit matters only when every
higher bit matches, so the cost compares are expected to resist random
patterns. The conflict-group decode ORs the busy state of 24 partitions, and
random busy bits make that OR almost always true.

5 Running the grading
=====================

``make grade`` writes the netlist, the Yosys log and the stimulus simulations to
``build/grade``. The measured run took 3.5 minutes on a shared machine. The
script ``dv/grade/lhs_sched_grade.py`` needs kyupy and NumPy. kyupy compiles
its simulation kernel with numba when numba is installed, as it was for the
measured run.

The script prints the coverage of each mode after each number of patterns,
then one line per check, each starting with ``ok`` or ``FAIL``, and exits
non-zero when any check fails. A missing netlist, constant table or
testbench, a missing held input, a netlist cell that the reader skips, a line
of a stimulus dump that does not parse, a failed stimulus simulation, a
mismatch between model and RTL, a bad command line, any exception and a toggle
mode left ungraded each end in a ``FAIL`` line. The script also takes
``--modes`` to grade some modes only, which then fails the run, ``--seed`` to
draw other PRPG and weighting seeds, and ``--hard`` to set how many
observation points of the undetected faults are listed.
