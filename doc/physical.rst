.. ============================================================================
.. physical.rst
.. Constraints, synthesis results and layout settings
.. ============================================================================

#####################
Physical design
#####################

The design is synthesized and laid out on ASAP7 in two blocks, the central
controller ``lhs_core`` whole and one partition engine ``lhs_eng`` alone. The
full subsystem ``lhs_top`` is 24 engines and the central controller joined by
the links, and it has its own constraints for a timing run of the whole. All
times in the constraints are in picoseconds, the unit of the ASAP7 libraries.
The commands that run each step are described in ``tools/README.rst``.

1 Clocks
========

Every clock is defined on its port with a 50% duty cycle. The following table
lists the clocks of each constraint file.

==============  =================  ===========  ==========================
Clock           Port               Period (ps)  Constraint files
==============  =================  ===========  ==========================
``clk``         ``clk_i``          3,333        ``lhs_core``, ``lhs_top``
``clk``         ``clk_i``          1,667        ``lhs_eng``, whose
                                                ``clk_i`` is
                                                ``part_clk_i[p]``
``part_clk_p``  ``part_clk_i[p]``  1,667        ``lhs_top``, 24 clocks
``tck``         ``tck_i``          20,000       all three
==============  =================  ===========  ==========================

Every pair of clocks is asynchronous. In the block files the two clocks are
declared so with ``set_clock_groups -asynchronous``. In ``lhs_top.sdc`` the
partition clocks form one group each and ``tck`` forms a group of its own, but
``clk`` is kept out of the groups that hold the partition clocks, because a
clock group outranks ``set_max_delay`` and would leave the link crossings
untimed (section 3).

``test_en_i`` is held at 0 by ``set_case_analysis``, so the mission mode is
timed. Scan shift runs at a slow test clock and is not timed here.

2 Port delays
=============

Every port other than a clock has a minimum and a maximum delay against the
clock of its domain. The following table gives the budget as a share of that
clock's period.

=========  ================  ================  ===========================
Direction  Maximum delay     Minimum delay     Meaning
=========  ================  ================  ===========================
Input      40% of period     10% of period     The driver and the wiring
                                               outside the block use 40%,
                                               and the input changes no
                                               sooner than 10% after the
                                               edge.
Output     40% of period     0                 The receiver and the wiring
                                               need 40% of the period, and
                                               the receiver needs no hold
                                               time after the edge.
=========  ================  ================  ===========================

The domain of each port is the one that the interface specification gives.
APB, AXI, the budget handshake, RAS and the interrupt and fault outputs are
timed against ``clk``. The partition ports of partition p are timed against
its partition clock. ``tms_i``, ``tdi_i``, ``tdo_o``, ``tdo_en_o`` and the
debug segment ports ``dbg_req`` and ``dbg_tdo`` are timed against ``tck``.
``tdo_o`` leaves on the falling edge of TCK, so half a TCK period less is left
for it. Every input is driven by a ``BUFx2_ASAP7_75t_R`` and every output
carries 2 fF.

3 Link crossings
================

Each link carries its FIFO storage, the Gray write and read pointers, the
Gray-coded resynchronization requests and the two reset hold flags of each
half between the central clock and one partition clock. The storage is read
by the far side without a register, and every other bit enters ``lhs_sync``.

In the block files a link bundle is a group of ports. Its bits are timed
against the block's own clock with the port delays of section 2, so the
engine's share of a crossing is the 60% of one engine period left after the
40% input delay, and the central controller's share is its own register to
the port. In ``lhs_top.sdc`` every path between ``clk`` and a partition clock
is held by ``set_max_delay -ignore_clock_latency`` to one engine period
(1,667 ps) in both directions. Towards the engine this is one destination
period. Towards the central controller it is half of one, which keeps the
skew of every Gray bus under one period of the faster clock. No other signal
crosses between these clocks, so the exception covers exactly the links.

4 Exceptions
============

The following table lists every timing exception and its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Exception
     - Files
     - Reason
   * - ``set_clock_groups -asynchronous`` between ``clk`` and ``tck``, and
       between ``tck`` and all other clocks
     - all
     - TCK reaches the other domains only through ``lhs_hs_sync``, whose data
       is held from the request until the acknowledge returns, and through
       ``lhs_sync``.
   * - ``set_clock_groups -asynchronous`` among the 24 partition clocks
     - ``lhs_top``
     - No path joins two engines.
   * - ``set_max_delay -ignore_clock_latency 1667`` between ``clk`` and each
       ``part_clk_p``, both ways
     - ``lhs_top``
     - Bounds the link storage read and the skew of the Gray buses (section
       3).
   * - ``set_false_path`` from ``rst_ni``, ``por_ni``, ``trst_ni`` and, at
       the top, ``part_rst_ni`` and ``part_por_ni``
     - all
     - Each reset input enters ``lhs_reset_sync``, which takes assertion
       asynchronously and releases on its own clock.
   * - ``set_false_path`` to every asynchronous set and clear pin, only
       before placement
     - all
     - Reset nets have no buffers before placement, so recovery and removal
       are timed after the reset trees are built in layout. The synthesis
       script sets ``lhs_pre_placement`` to enable it, and layout does not.
   * - ``set_case_analysis 0`` on ``test_en_i``
     - all
     - Mission mode is timed (section 1).

The clock gate ``lhs_clk_gate`` needs no exception. Its enable comes from
the register ``dp_en_q`` and its latch is timed by the clock-gating check.

5 Synthesis
===========

``make synth`` synthesizes ``lhs_eng`` from ``rtl/lhs_eng.f``, ``lhs_core``
from ``rtl/lhs_core.f`` and ``lhs_top`` from ``rtl/lhs_top.f``, each with its
own constraint file. It uses the ASAP7 slow corner (SS, 0.63 V, 100 C) at the
regular threshold voltage, the platform's list of cells that layout does not
take, and the Liberty models of ``fakeram_256x64`` (two make the seed memory)
and ``fakeram7_64x256`` (the mask memory). Registers keep the polarity of the
RTL, so the equivalence check can pair them by name. The netlists and full
logs are written to ``build/syn/<block>`` and are not kept in the repository.
``lhs_top`` takes about 14 minutes and 6.2 GB, the two blocks about 4
minutes together.

Slacks are given in two forms. The worst slack per clock is timed with ideal
clocks and wires estimated by fan-out, before any repair. The layout estimate
adds estimated wires, a clock tree and port buffers to the same netlist and
gives one figure for the block.

6 Results
=========

The following table gives the results of ``make synth``.

=========================  ===========  ============  ==============
Result                     ``lhs_eng``  ``lhs_core``  ``lhs_top``
=========================  ===========  ============  ==============
Cells                      23,048       266,654       823,069
Registers                  6,120        51,609        198,489
SRAM macros                3            0             72
Area (um2)                 6,561.3      41,173.1      199,441.5
Worst slack ``clk`` (ps)   -39.0        -196.0        -513.1
Worst slack partition      (``clk``)    none          -205.4 to
clocks (ps)                                           +71.1
Worst slack ``tck`` (ps)   11,125.7     1,874.7       9,440.4
Total negative slack (ps)  -44.7        -16,496.6     -300,169.2
Failing endpoints          2            236           2,460
Layout estimate            met by 61    met by 35     met by 4 ps
                           ps           ps
=========================  ===========  ============  ==============

In ``lhs_top`` 20 of the 24 partition clocks have negative slack, with the
worst at ``part_clk_12``. The engines share their RTL and differ only in
``PART``. No block meets its clocks with ideal clocks, so none is signed
off. No path between the central clock and a partition clock has less than
80 ps of slack.

7 Failing and near-failing paths
================================

The following table lists every group of endpoints with less than 100 ps of
slack in the block runs, and with less than 0 ps in the ``lhs_top`` run,
worst first within each unit. A dash means that the group was not under
that limit in that run.

.. list-table::
   :header-rows: 1
   :widths: 26 34 14 13 13

   * - Start
     - End
     - Unit
     - Block run (ps)
     - ``lhs_top`` (ps)
   * - ``psel_i``
     - ``u_regs.u_cmd_queue.merged_q``
     - ``lhs_regs``
     - -155.4
     - -513.1
   * - ``psel_i``
     - ``u_regs.u_cmd_queue.timer_q``
     - ``lhs_regs``
     - -196.0
     - -506.8
   * - ``psel_i``
     - ``u_regs.u_cmd_queue.dropped_q``
     - ``lhs_regs``
     - \-
     - -349.7
   * - ``psel_i``
     - ``u_regs.tmpl_addr_q``
     - ``lhs_regs``
     - \-
     - -268.0
   * - ``psel_i``
     - ``u_regs.u_cmd_queue.cmd_q``
     - ``lhs_regs``
     - -106.5
     - -244.5
   * - ``psel_i``
     - ``u_regs.u_cmd_queue.older_q``
     - ``lhs_regs``
     - -95.9
     - -228.1
   * - ``psel_i``
     - ``u_regs.period_q``
     - ``lhs_regs``
     - \-
     - -217.7
   * - ``psel_i``
     - ``u_regs.cmd_addr_q``
     - ``lhs_regs``
     - \-
     - -172.6
   * - ``psel_i``
     - ``u_regs.u_cmd_queue.valid_q``
     - ``lhs_regs``
     - \-
     - -147.1
   * - ``psel_i``
     - ``u_regs.u_cmd_queue.alloc_q``
     - ``lhs_regs``
     - \-
     - -99.0
   * - ``psel_i``
     - ``u_regs.cfg_q``
     - ``lhs_regs``
     - \-
     - -87.6
   * - ``psel_i``
     - ``u_regs.u_cmd_queue.pending_q``
     - ``lhs_regs``
     - 19.7
     - \-
   * - ``u_sess.g_row[*].u_row.seed_cred_q``
     - ``u_sess.g_row[*].u_row.exp_cred_q``
     - ``lhs_sess``
     - 54.8
     - -164.2
   * - ``u_sess.g_row[*].u_row.seed_cred_q``
     - ``u_sess.g_row[*].u_row.seed_cred_q``
     - ``lhs_sess``
     - \-
     - -9.0
   * - ``u_pwr.held_q``
     - ``u_pwr.allow_q``
     - ``lhs_pwr``
     - 43.9
     - -49.9
   * - ``u_pwr.u_budget.level_q``
     - ``u_pwr.held_q``
     - ``lhs_pwr``
     - 56.7
     - \-
   * - ``u_ctrl.state_q``
     - ``u_link.exp_cred_q``
     - ``lhs_eng``
     - -39.0
     - -205.4
   * - ``u_ctrl.state_q``
     - ``u_link.seed_cred_q``
     - ``lhs_eng``
     - 60.9
     - -134.9
   * - ``u_ctrl.state_q``
     - ``u_link.cfg_q``
     - ``lhs_eng``
     - \-
     - -46.2
   * - ``u_ctrl.state_q``
     - ``u_link.msg_q``
     - ``lhs_eng``
     - \-
     - -26.1
   * - ``u_occ.phase_q``
     - ``u_occ.full_q``, ``half_q``, ``shift_q``
     - ``lhs_occ``
     - \-
     - -34.6
   * - ``u_link.load_q``
     - ``u_resp.u_mask.wr_entry_q``
     - ``lhs_resp``
     - \-
     - -15.8

In the block run of ``lhs_core`` the ``lhs_pwr`` row starts at
``u_pwr.g_price[*].u_next.cost_o`` rather than ``u_pwr.held_q``. Names in
``lhs_top`` carry the prefix ``u_core.`` or ``g_eng[p].u_eng.``.

The ``lhs_regs`` paths start at ``psel_i`` after its 40% input delay and run
through the APB write decode into the registers, the periodic timers and the
command queue. Decoding the access in the APB setup phase into registered
write strobes removes all of them. The credit paths of ``lhs_sess`` and
``lhs_eng`` add a credit to a 16-bit count through a ripple chain behind the
state decode, and registering the pop and credit terms removes them. The
other paths decode a state register into wide load enables (``cfg_q``,
``msg_q``, ``wr_entry_q``) or capture pulses (``full_q``, ``half_q``), which a
registered enable computed one cycle earlier removes.

After these results were taken, ``lhs_regs`` was changed to register the
address, write flag, data and strobes in the APB setup cycle. A synthesis of
``lhs_core`` alone with the settings of ``make synth`` then had no ``lhs_regs``
endpoint under 100 ps. Its worst setup slack was -223.3 ps, from
``u_pwr.u_budget.level_q`` to ``u_pwr.held_q``, a path that was above 100 ps in
the run before the change, so the ``lhs_pwr`` paths vary between runs by more
than their margin. The table above has not been regenerated.

8 Layout
========

``syn/lhs_eng/config.mk`` and ``syn/lhs_core/config.mk`` set up the stock
OpenROAD flow for each block from its synthesized netlist
(``SYNTH_NETLIST_FILES``) and its constraint file. The engine's macros come
in through ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` with a halo of 2 um.
Both blocks are timed at the slow corner ``WC`` and the fast corner ``BC``.
The core is sized for 40% utilization. Layout times recovery and removal on
the built reset trees, because the pre-placement exception of section 4 is
not set there.

``make pnr`` synthesizes ``lhs_eng`` and lays it out to GDS in
``build/syn/pnr/lhs_eng``. The following table gives its results.

==============================  ==========================
Result                          ``lhs_eng``
==============================  ==========================
Standard cells                  29,231 (4,088.6 um2)
Macros                          3
Core area                       16,531.3 um2
Utilization                     42.6%
Nets routed                     28,542 of 28,542
Router DRC violations           0
Antenna violations              0
Worst setup slack               +441.7 ps (``clk``, ``WC``)
Worst hold slack                +12.9 ps (``clk``, ``BC``)
Worst recovery slack            +1,014.3 ps (``WC``)
Worst removal slack             +41.7 ps (``BC``)
Slew, capacitance and fan-out   no violation
==============================  ==========================

The routed netlist has not been proved equal to the RTL, and
``lhs_core`` (266,654 cells) has not been laid out. Both are needed before
``make pnr`` can pass.
