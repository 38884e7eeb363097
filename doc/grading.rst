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
output is observed. The reset is held inactive, and the clock and reset nets
are outside the fault model. The following table gives the netlist and the scan
configuration.

=========================  ========  =========================================
Item                       Value     Note
=========================  ========  =========================================
Gates                      44,262    AND 19,822, OR 18,729, NOT 2,128,
                                     XOR 3,295, MUX 288
Flops                      1,359     all with asynchronous reset
Input scan cells           1,706     every input but ``clk_i`` and ``rst_ni``
Scan cells                 3,065
Chains                     256       all chain inputs of one engine
Chain length               12        3,065 cells over 256 chains
Outputs observed           95
=========================  ========  =========================================

Cell ``k`` in netlist order (inputs in port order, then flops) is placed in
chain ``k / 12`` at position ``k mod 12`` from the scan input.

1.2 Patterns
------------

The patterns are the chain inputs of one session without reseeding, as the
stimulus PRPG, phase shifter and low-toggle hold of the interface
specification (section 10.2, Stimulus) produce them from the constant tables of
``lhs_tables_pkg``. Pattern ``n`` takes the PRPG steps ``12n`` to ``12n + 11``,
and the weighting PRPG runs on across the loads. Grading uses PRPG seed
``91b7584a2265b1f5`` and weighting seed ``d8f16adf``, drawn from seed 1 of the
script.

"Captured from the RTL" is taken to mean that the patterns are exactly those
that ``lhs_stim`` produces. A Python model of the PRPG, phase shifter and hold
generates them, and ``make grade`` first checks the model bit for bit against a
simulation of ``lhs_stim`` in the simulator, through the datapath dump
testbench of the GF(2) checks. The check covers 4 loads (48 steps) in each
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
out. This gives 191,766 faults on 95,883 lines. Faults that are equivalent
through a NOT, AND or OR gate are simulated once (110,408 classes), and
coverage counts every fault of the full list.

Each fault is injected with kyupy's logic simulator on the fault's fanout cone,
with all patterns in parallel. The first 512 patterns are run on every fault and
all 8,192 on the faults left. Named wires that nothing reads are removed from
the netlist before simulation, because the simulator's scheduler would
otherwise skip the logic that drives them.

2 Results
=========

The following table gives the coverage measured by ``make grade`` after each
number of patterns, and the requirement. The target is 90% in plain mode after
8,192 patterns, and each low-toggle mode may lose at most 3 points against
plain.

============  ======  ======  ======  ======  ======  ========================
Toggle mode   512     1,024   2,048   4,096   8,192   Requirement
============  ======  ======  ======  ======  ======  ========================
Plain         70.95%  71.94%  72.70%  73.49%  74.22%  90% at 8,192 (missed)
Weight 1/2    68.60%  71.80%  73.89%  75.65%  77.15%  at most 3 points below
                                                      plain (met)
Weight 1/4    64.07%  68.39%  72.44%  76.29%  79.04%  as weight 1/2 (met)
Weight 1/8    59.96%  64.50%  68.51%  71.95%  75.26%  as weight 1/2 (met)
============  ======  ======  ======  ======  ======  ========================

The plain-mode target is missed by 15.8 points, and the curve is nearly flat
past 512 patterns, so more patterns are unlikely to close the gap. Every low-toggle
mode grades above plain after 8,192 patterns and loses nothing. A likely reason
is that a held group gives neighboring cells the same value, which makes the
wide equality compares of the scheduler match more often. At 512 patterns the
low-toggle modes are still behind plain.

3 Random-pattern resistant logic
================================

``make grade`` lists, for the undetected faults of each mode, the scan cells
and outputs in their fanout. In plain mode 38,126 of the 49,445 undetected
faults have ``eligible_q`` in their fanout, and 17,000 to 21,000 each offer
register (``offer_q``, ``offer_hot_q``, ``offer_idx_q``, ``offer_cmd_o``,
``offer_cost_o``). Both sit behind terms that random scan states almost never
make true. The following table gives the terms and their probability under
uniformly random scan cells.

======================  ==========================================  ============
Term                    Condition                                   Probability
======================  ==========================================  ============
``cost_fresh[e]``       the 7-bit price key equals the entry's      1/128
                        partition and mode
``ready[e]``            valid, not just allocated, ``ready_q`` at   about 1/2,700
                        3, ``cost_fresh``, partition below 24
Partition free          row idle, not busy, and no busy partition   about 1/2,000
                        in any of its conflict groups
``eligible_d[e]``       enable, ``ready``, partition free, no aged  below 10^-6
                        conflict, not removed
``candidate[e]``        ``eligible_q``, ``ready``, cost fits        below 1/5,000
======================  ==========================================  ============

The conflict groups block as the design review expected (DR13). With random
group masks each partition is a member of about four groups, and with random
busy bits every group is busy, so a partition is free only when it belongs to
no group. The registered eligible bits do not help the selection side, because
``candidate`` needs the combinational ``ready`` again, and ``ready`` is held
down by the key compare. Over 8,192 patterns and 16 entries the eligibility
AND term is expected to be true less than once, so its stuck-at-0 faults and the
whole selection, oldest-first and offer multiplexer behind ``candidate`` remain
untested.

4 Suggested changes
===================

The following changes to ``lhs_sched`` would turn each blocking term into one
or two scan cells. They are suggestions for its designer and have not been
graded.

* Keep a per-entry ready flop instead of the combinational ``ready``. It can be
  set once ``ready_q`` has reached 3 and the price key has matched, and cleared
  on allocation or when the entry is not valid. Where every change of an entry's
  command also pulses ``q_alloc_i``, ``cost_fresh`` adds nothing to
  ``ready_q`` and can become an assertion.
* Register the free state of each partition (24 flops), computed from
  ``row_idle_i``, ``busy`` and the conflict groups, so that the group and busy
  decode is tested through these flops. The registered state is one cycle old,
  so the in-flight and pending masks must then cover an admission made in that
  cycle.
* Register ``unfundable`` and the ``cost <= room_i`` compare per entry, so that
  ``candidate`` becomes an AND of five flops and the selection, oldest-first
  and offer logic see random requests.
* If the structure must stay, add control points that clear the conflict-group
  inputs and force ``cost_fresh`` in test mode, or observation points on
  ``eligible_d`` and ``select_hot``.

5 Running the grading
=====================

``make grade`` writes the netlist, the Yosys log and the stimulus simulations to
``build/grade``, and exits with an error while a target is missed. The measured
run took 18 minutes on a heavily loaded two-core machine. The script
``dv/grade/lhs_sched_grade.py`` needs kyupy and NumPy. kyupy compiles its
simulation kernel with numba when numba is installed, as it was for the
measured run. The script also takes ``--modes`` to grade some modes only and
``--seed`` to draw other PRPG and weighting seeds, and it lists the most
frequent observation points of the undetected faults (``--hard``).
