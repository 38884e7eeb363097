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
The commands that run each step are described in the tools README
(``tools/``).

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

Every synchronizer input in the three builds is driven by a flop of its
source domain, by a pin or by another synchronizer, never by logic that can
pulse while its inputs settle. ``make lint`` checks this for each build with
``rtl/lint/sync_inputs.py``, which keeps ``lhs_sync`` and ``lhs_reset_sync``
as boxes, flattens the rest and fails on any other driver of their inputs
(103 synchronizers in ``lhs_core``, 14 in ``lhs_eng`` and 439 in
``lhs_top``). The following table gives the source of each kind of crossing.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Crossing
     - Source
   * - TAP register lock (``tck_i`` to ``clk_i``)
     - Its own flop, loaded at Update-IR together with the instruction
       register and cleared by the TAP reset
   * - TAP access handshake
     - Request, acknowledge, held data loaded when the request is accepted
       and a response held while the acknowledge is high, all flops. The
       busy flag comes from the destination's pending flop.
   * - Budget handshake
     - The pins ``pwr_req_i`` and ``pwr_level_i``. The power controller must
       drive them from flops and hold the level while the request is high.
   * - Link FIFO halves
     - Gray write and read pointers, resynchronization requests and echoes,
       pending and held flags, all flops, wired by ``lhs_top`` with no logic
       between. The storage is read through a multiplexer and timed by the
       pointers.
   * - Engine view of the partition sequencer
     - The state, timeout and engine-reset flops of ``lhs_iso``. Held and live
       are decoded after the synchronizer.
   * - Sequencer requests into ``lhs_iso``
     - The engine controller's request flops, the engine reset and the pin
       ``quiesce_ack_i``
   * - Repair-path reset copy
     - The pin ``part_rst_ni`` (section 12)
   * - Debug snapshot handshake
     - Data held in flops loaded when the request is accepted
   * - Reset synchronizers
     - Reset pins

The check accepts a pin as a driver, so it relies on the block's
environment for ``pwr_req_i``, ``pwr_level_i``, ``quiesce_ack_i`` and the
reset pins, and it does not follow the held data of ``lhs_hs_sync``, whose
sources the table lists from a reading of the RTL.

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
Each block can also be run alone as ``make synth-<block>``.

Slacks are given in two forms. The worst slack per clock is timed with ideal
clocks and wires estimated from fan-out and the area of the design, before
any repair. Nets with many sinks have no buffers at this point, because
layout builds their trees. The layout estimate adds estimated wires, a clock
tree and port buffers to the same netlist and gives one figure for the block.

The same engine path comes out slower in ``lhs_top`` than in the block run of
``lhs_eng``. Both runs use the same script, libraries, cells, effort and port
environment, and each engine of ``lhs_top`` is a netlist of the same size as
the block run (22,970 cells alone, about 22,830 per engine in ``lhs_top``),
with no buffers on its wide nets in either run. The difference is the wire
estimate. Synthesis estimates each wire from its fan-out and the area of the
whole design, which is 30 times larger for ``lhs_top`` (196,207 um2 against
6,558 um2), so each sink carries about 1.45 times the wire load. The
following table shows this on the signature-buffer path ``count_q`` to
``entry_q[1][16]`` of the RTL before the changes of section 7.1 (engine 13 in
``lhs_top``), timed once with wires and once with the pin loads alone.

================================  ==============  ==============
Figure                            ``lhs_eng``     ``lhs_top``
================================  ==============  ==============
Arrival, pin loads alone          1,007.5 ps      1,073.0 ps
Arrival with wires                1,482.8 ps      1,786.8 ps
Slack                             +154.4 ps       -149.6 ps
Net of 66 sinks: pins, wire       26.5, 20.1 fF   31.3, 29.2 fF
Net of one sink: pins, wire       0.52, 0.30 fF   0.52, 0.44 fF
================================  ==============  ==============

Of the 304 ps between the two runs, 238 ps come from the wires and 66 ps
from the cells chosen. The path crosses five nets of 33 to 128 sinks, and
every path through such nets loses in the same way, by 150 to 300 ps in
``lhs_top``. A block run alone therefore does not show that a path meets
its clock in ``lhs_top``. The synthesis settings are correct for all three
runs and were not changed. The changes of section 7 take the wide nets off
the late paths instead.

6 Results
=========

The following table gives the results of ``make synth`` on the RTL with the
memory BIST, first as it was delivered and then after the changes of section
7.2. The run times were taken on a shared machine with 4 threads, while other
jobs loaded it.

.. list-table::
   :header-rows: 1
   :widths: 25 12 12 13 13 12 13

   * - Result
     - ``lhs_eng`` first
     - ``lhs_eng`` after
     - ``lhs_core`` first
     - ``lhs_core`` after
     - ``lhs_top`` first
     - ``lhs_top`` after
   * - Cells
     - 33,212
     - 33,206
     - 274,436
     - 273,864
     - 1,074,209
     - 1,078,153
   * - Registers
     - 8,270
     - 8,274
     - 55,323
     - 55,323
     - 253,803
     - 253,899
   * - Area (um2)
     - 8,138.8
     - 8,140.2
     - 42,362.4
     - 42,341.1
     - 238,406.6
     - 238,766.2
   * - Worst slack ``clk`` (ps)
     - +69.6
     - +102.8
     - -77.0
     - +146.0
     - -3.9
     - +96.9
   * - Worst slack of the partition clocks (ps)
     - (``clk``)
     - (``clk``)
     - none
     - none
     - -75.3 to +138.5
     - -99.2 to +154.7
   * - Partition clocks below 0 ps
     - \-
     - \-
     - \-
     - \-
     - 13 of 24
     - 6 of 24
   * - Worst slack ``tck`` (ps)
     - +11,387.5
     - +11,339.2
     - +1,874.8
     - +1,874.6
     - +9,429.0
     - +9,450.5
   * - Total negative slack (ps)
     - 0
     - 0
     - -4,885.0
     - 0
     - -11,421.1
     - -16,801.9
   * - Failing endpoints
     - 0
     - 0
     - 64
     - 0
     - 377
     - 400
   * - Layout estimate
     - met by 14 ps
     - met by 18 ps
     - met by 51 ps
     - met by 54 ps
     - met by 1 ps
     - met by 7 ps
   * - Run time
     - 22 s
     - 106 s
     - 272 s
     - 385 s
     - 2,175 s
     - 1,141 s

``lhs_eng`` and ``lhs_core`` meet every clock after the changes. ``lhs_top``
does not. Its central clock meets by 96.9 ps, but 6 of its 24 partition
clocks keep negative slack, the worst -99.2 ps at ``part_clk_17``, on the two
groups that the last changes of section 7.2 address. ``make synth`` was run
twice on this RTL, and the second run is the one given as after.

A third run followed those last changes, with ``make synth-lhs_eng`` and
``make synth-lhs_top``. The following table gives the third run. The RTL of
``lhs_core`` then changed in the commit of the token manager, which now
reprices every session that is neither idle nor paused. ``make
synth-lhs_core`` on that RTL meets ``clk`` by +186.1 ps (area 42,302.0 um2),
and ``make synth-lhs_top`` was not run again after that change.

=========================================  ===========  ==================
Result                                     ``lhs_eng``  ``lhs_top``
=========================================  ===========  ==================
Cells                                      33,321       1,076,684
Registers                                  8,275        253,923
Area (um2)                                 8,150.8      238,704.5
Worst slack ``clk`` (ps)                   +32.0        +201.0
Worst slack of the partition clocks (ps)   (``clk``)    -44.8 to +221.9
Partition clocks below 0 ps                \-           3 of 24
Worst slack ``tck`` (ps)                   +11,345.2    +9,460.9
Total negative slack (ps)                  0            -1,964.4
Failing endpoints                          0            55
Layout estimate                            met by 18    met by 6 ps
                                           ps
Run time                                   32 s         1,287 s
=========================================  ===========  ==================

The first attempt at this run of ``lhs_top`` was ended by the out-of-memory
killer of the shared machine (8.1 GB at its peak) while it wrote its
reports. It was repeated on the same RTL, gave the same summary and is the
run in the table. ``lhs_top`` is still not signed off at synthesis, but the
third run gives the best figures of the three on the memory BIST RTL: a
worst slack of -44.8 ps against -75.3 ps and -99.2 ps, 3 failing partition
clocks against 13 and 6, and a total negative slack of -1,964.4 ps against
-11,421.1 ps and -16,801.9 ps. The failing groups are new to this run and
are listed in section 7.2.

In ``lhs_eng`` the worst path of the third run goes from the head of the
link's CONFIG FIFO (``u_link.conf_head_q``) through the credit decode and
the 8-bit credit sum to ``u_mbist.u_res.credit_q``, at +32.0 ps. Its RTL did
not change, and it was above 100 ps in the earlier runs and in ``lhs_top``.

A fourth run followed changes aimed at the paths of the third run, with
``make synth-lhs_eng`` and ``make synth-lhs_top``. The result credit of
``lhs_mbist_res`` is now spent on the read of word 0, ``lhs_mbist`` loads the
REPAIR payload and the repair words in every analysis cycle so that the
compare with PRIOR steers only the state and outcome flops, the step take of
``lhs_mbist_march`` lost a redundant start term, and ``lhs_bira`` compares the
kept bits with their entries ahead of the merge of the two halves.
``lhs_eng`` then meets ``clk`` by +100.0 ps (33,815 cells, 8,275 registers,
8,210.0 um2, layout estimate met by 9 ps). ``lhs_top`` does not meet, and the
run is worse than the third: ``clk_i`` -16.4 ps, the partition clocks -136.6
ps to +210.2 ps with 4 of 24 below 0 ps, a total negative slack of -15,033.6
ps and 179 failing endpoints (1,091,015 cells, 240,477.0 um2, 542 s). None of
the failing groups is one of the third run. The worst two go from the link's
configuration register (``u_link.u_conf.cfg_q``) to the mask seed of the seed
ring (``u_stim.u_ring.mask_seed_q``) at ``part_clk_13`` and ``part_clk_19``,
whose RTL did not change. The others end at ``u_mbist.u_march.wdata_q``
(-19.3 ps), at ``u_mbist.width_mask_q`` (-5.9 ps) and, in ``clk_i``, at the
DMA buffer from the session checker's slot partition (-16.4 ps). The miss of
``lhs_top`` therefore moves between units from run to run, and the third run
remains the best figure.

The spread between the partition clocks of ``lhs_top`` comes from the
synthesis of each copy, because the engines share their RTL and differ only
in ``PART``. The same group can also move between runs when other parts of
the design change. The path from ``u_ctrl.kind_q`` to
``u_stim.u_ring.mask_seed_q`` went from +27.4 ps to -99.2 ps with no change
to its own RTL, so a margin under about 130 ps in ``lhs_top`` is not a
reliable pass.

The following table gives the results of ``make synth`` in release 1.0,
before and after the changes of section 7.1. The RTL before is the one on
which the earlier figures of release 1.0 were taken. These runs were not
repeated.

.. list-table::
   :header-rows: 1
   :widths: 25 12 12 13 13 12 13

   * - Result
     - ``lhs_eng`` before
     - ``lhs_eng`` after
     - ``lhs_core`` before
     - ``lhs_core`` after
     - ``lhs_top`` before
     - ``lhs_top`` after
   * - Cells
     - 22,970
     - 23,241
     - 248,962
     - 248,317
     - 796,889
     - 804,446
   * - Registers
     - 6,136
     - 6,212
     - 50,355
     - 50,399
     - 197,603
     - 199,466
   * - Area (um2)
     - 6,557.7
     - 6,594.7
     - 38,578.2
     - 38,531.6
     - 196,207.0
     - 197,258.2
   * - Worst slack ``clk`` (ps)
     - +154.4
     - +109.9
     - +47.5
     - +341.5
     - -152.2
     - +60.8
   * - Worst slack of the partition clocks (ps)
     - (``clk``)
     - (``clk``)
     - none
     - none
     - -149.6 to +238.0
     - +52.8 to +309.2
   * - Partition clocks below 0 ps
     - \-
     - \-
     - \-
     - \-
     - 8 of 24
     - 0 of 24
   * - Worst slack ``tck`` (ps)
     - +11,255.8
     - +11,111.3
     - +1,875.2
     - +1,875.2
     - +9,470.6
     - +9,272.7
   * - Total negative slack (ps)
     - 0
     - 0
     - 0
     - 0
     - -885,993.0
     - 0
   * - Failing endpoints
     - 0
     - 0
     - 0
     - 0
     - 5,000 or more
     - 0
   * - Layout estimate
     - met by 45 ps
     - met by 78 ps
     - met by 78 ps
     - met by 27 ps
     - met by 14 ps
     - met by 31 ps
   * - Run time
     - 5 s
     - 8 s
     - 117 s
     - 122 s
     - 421 s
     - 291 s

The release 1.0 RTL carried further changes made after those runs: the
fixes of rows 31 to 35 of the design review table, the padded array reads of
the session checker, and a retimed freshness check of the raise amount in
``lhs_pwr_sess``. That last change was made because the first run of
``lhs_top`` on that RTL failed by -58.7 ps from the tables in force
(``u_regs.u_tables.force_q``) through the grant decision to
``u_pwr.u_sess.raise_fresh_q``. The check now compares the holding with its
copy of the cycle before instead of with the next holding, and the equivalence
passes of Yosys proved the retimed unit equal to the one before. On the
release 1.0 RTL every clock of every block had positive slack, the smallest
margin 71.2 ps at ``part_clk_1`` of ``lhs_top``. The report of ``lhs_top``
lists only its 5,000 worst endpoints, so the failing endpoints before the
changes of section 7.1 are given as a lower bound.

6.1 Release 1.1
---------------

The memory BIST closure added the input register of ``mem_rdata_i``, the wait
for the central read of REPAIR, the synchronized repair path with its request
stages, the unverified-repair flag, the PRIOR pair check and the reservation
target without a wrap. ``make synth-lhs_eng`` on that RTL meets ``clk`` by
+94.0 ps (34,274 cells, 8,468 registers, 8,311.5 um2), and ``make
synth-lhs_core`` meets ``clk_i`` by +125.0 ps (273,455 cells, 55,353
registers, 42,340.6 um2). The flat synthesis of ``lhs_top`` was not run
again. Its figures above are an estimate, because it times all 24 engines as
one netlist with wire loads taken from the area of the whole design, which
no layout of this block uses. The engine clock is signed off by the layout
of ``lhs_eng`` alone (section 9), as the requirements' flow gives, and no
further attempt is made at the flat run.

6.2 Launch-off-shift
--------------------

Launch-off-shift patterns added the launch period and LOS window of
``lhs_occ``, the launch bit of the engine's control, configuration and link,
the eight toggle-mode factors of the pricer and the launch field of the
session row and record. ``make synth-lhs_eng`` on the final RTL meets ``clk``
by +96.4 ps (34,510 cells, 8,482 registers, 8,330.5 um2), and ``make
synth-lhs_core`` meets ``clk_i`` by +134.5 ps (274,844 cells, 55,613
registers, 42,528.8 um2). The scan enable that falls after the launch edge
(PAR-33) leaves ``lhs_occ`` from a register, as the LOC scan enable does, and
is timed by the layout of section 9 with the other partition outputs. The
flat synthesis of ``lhs_top`` was not run on this RTL.

6.3 Record, counter and crossing fixes
--------------------------------------

The last changes gate the flush chain of the record with the flush bit, count
every pending trigger merge of a cycle in TRIG_MERGED through a registered
population count, load the TAP register lock into a flop of its own and
decode the engine's held and live flags after the synchronizer.
``make synth-lhs_eng`` on the final RTL meets ``clk`` by +217.4 ps (34,358
cells, 8,476 registers, 8,324.5 um2), and ``make synth-lhs_core`` meets
``clk_i`` by +114.8 ps (274,898 cells, 55,638 registers, 42,538.6 um2). The
engine moved by more than its changes explain, as engine paths do between
runs (section 7). The flat synthesis of ``lhs_top`` was not run on this RTL.

7 Failing and near-failing paths
================================

7.1 Release 1.0
---------------

The paths of this part were found and removed in release 1.0, and their
figures were not measured again. The following table lists every group of
endpoints with less than 100 ps of slack in the release 1.0 runs of section
6, worst first. A dash means that the group was
not under that limit in that run, and "not listed" that the group was not
among the 5,000 endpoints that the ``lhs_top`` report lists. Names in
``lhs_top`` carry the prefix ``u_core.`` or ``g_eng[p].u_eng.``.

.. list-table::
   :header-rows: 1
   :widths: 22 26 10 10 10 10 12

   * - Start
     - End
     - Block before (ps)
     - ``lhs_top`` before (ps)
     - Block after (ps)
     - ``lhs_top`` after (ps)
     - Unit
   * - ``penable_i``
     - ``u_regs.prdata_q``
     - +47.5
     - not listed
     - \-
     - \-
     - ``lhs_regs``
   * - ``penable_i``
     - ``u_regs.tap_rdata_q``
     - +72.1
     - not listed
     - \-
     - \-
     - ``lhs_regs``
   * - ``u_dma.u_buf.read_err_part_o``
     - ``u_dma.u_rd.g_stream[p].u_stream.seed_credit_q``
     - \-
     - -152.2
     - \-
     - \-
     - ``lhs_dma``
   * - ``u_resp.u_sig_buf.count_q``
     - ``u_resp.u_sig_buf.entry_q``
     - \-
     - -149.6
     - \-
     - \-
     - ``lhs_resp``
   * - ``penable_i``
     - ``u_regs.u_cmd_queue.cmd_q``
     - \-
     - -122.4
     - \-
     - \-
     - ``lhs_regs``
   * - ``penable_i``
     - ``u_regs.u_cmd_queue.older_q``
     - \-
     - -122.3
     - \-
     - \-
     - ``lhs_regs``
   * - ``u_resp.u_sig_buf.count_q``
     - ``u_resp.u_sig_buf.tail_q``
     - \-
     - -95.0
     - \-
     - \-
     - ``lhs_resp``
   * - ``u_resp.u_sig_buf.count_q``
     - ``u_resp.u_sig_buf.full_q``
     - \-
     - -80.3
     - \-
     - \-
     - ``lhs_resp``
   * - ``u_link.msg_q``
     - ``u_resp.u_sig_buf.full_q``
     - \-
     - not listed
     - \-
     - +52.8
     - ``lhs_eng``, ``lhs_resp``
   * - ``u_occ.mode_q``
     - ``u_stim.prpg_q``
     - \-
     - not listed
     - \-
     - +53.3
     - ``lhs_occ``, ``lhs_stim``
   * - ``u_link.conf_head_q``
     - ``u_link.u_up.mem_q``
     - \-
     - not listed
     - \-
     - +55.1
     - ``lhs_eng``
   * - ``u_regs.apb_slot_q``
     - ``u_regs.u_cmd_queue.merged_q``
     - \-
     - \-
     - \-
     - +60.8
     - ``lhs_regs``

The four groups left under 100 ps all keep more than 50 ps. The clock
controller's mode into the PRPG (``u_occ.mode_q`` to ``u_stim.prpg_q``) was
not changed. It passes the take and the select nets of the PRPG registers,
and it kept positive slack in every run.

The changes below removed the failing paths. Each row gives the path as it
first failed in ``make synth``, including those that showed only after an
earlier change of the table had removed the path in front of them.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Path
     - Cause
     - Change
   * - ``penable_i`` to ``u_regs.u_cmd_queue.cmd_q`` and ``older_q``
       (``lhs_top`` -122.4 ps)
     - The execution enable came from ``penable_i``, which arrives at 40% of
       the period, and drove the read select, the write checks, the queue
       push and every register write.
     - The execution is known from flops, because the cycle after a setup
       cycle is always the first access cycle (``apb_slot_q``). After reset
       a registered copy of ``psel_i`` from the last cycle of reset marks a
       held transfer (REG-2). The read mux takes the staged address.
       Assertion ``a_apb_exec`` checks the execution against the APB inputs.
   * - ``u_resp.u_sig_buf.count_q`` to ``entry_q``, ``tail_q``, ``full_q``
       and ``done_q`` (``lhs_top`` -149.6 ps)
     - The pairing decoded the buffer count, and its store enable and data
       select fanned out to the 2,048 entry flops.
     - The snapshot and expected waiting flags are registered from the next
       count (assertions ``a_snap_waiting`` and ``a_exp_waiting``).
   * - ``u_link.load_q`` and ``u_resp.u_sig_buf.snap_waiting_q`` to
       ``entry_q`` (``lhs_top`` -82.3 ps after the change above)
     - The EXPECTED strobe from the link decode and the store data select
       still reached the entry flops.
     - A stored word is written into its entry one cycle later from a write
       stage of 71 flops. A head read in that cycle takes the word from the
       write stage (``bypass_q``). Unit test ``sig_buf`` covers that read.
   * - ``u_dma.u_buf.read_err_part_o`` to
       ``u_dma.u_rd.g_stream[p].u_stream.seed_credit_q`` (``lhs_top``
       -152.2 ps)
     - Each of the 24 streams compared the failing partition number in front
       of the round-robin arbitration, whose issue then selects the credit
       update.
     - The read buffer registers the read error as one bit per partition
       (``read_err_hot_o``).
   * - ``u_dma.u_rd.last_grant_q`` to the same (``lhs_top`` -43.5 ps after
       the change above)
     - The arbitration started with a compare of every partition with the
       last grant.
     - The partitions after the last grant are kept as a registered mask
       (``after_last_q``).
   * - ``u_link.load_q`` to ``u_ctrl.cycles_q`` (``lhs_eng`` +76.3 ps
       after the changes above)
     - Every strobe from the link to the engine was gated by the inverted
       load pulse, a net of 49 sinks that also drives the datapath load.
     - The live flag of the receive register is registered from the next
       state (``msg_live_q``, assertion ``a_msg_live``).
   * - ``u_link.cfg_q`` and ``u_stim.u_ring.count_q`` to ``u_link.msg_q``
       (``lhs_top`` -61.4 ps after the change above)
     - The seed ring decoded its fill, its count and the prefetch depth into
       the read request, which gates the write ready that the link dispatch
       waits for. The dispatch loads the 83-bit receive register.
     - The read request is registered from the next fill and count for both
       prefetch depths, and the depth of the session only selects
       (assertion ``a_read_request``).

None of these changes moves a transfer at a port. APB transfers keep
exactly one wait state, the signature buffer reports full and compares in
the same cycles as before, and the DMA grants the same partition in the
same cycle.

The engine and central paths of earlier runs were removed in the RTL by the
changes below.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Path
     - Cause
     - Change
   * - ``u_ctrl.state_q`` to ``u_link.exp_cred_q`` and ``seed_cred_q``
       (``lhs_eng`` -39.0 ps, ``lhs_top`` -205.4 ps)
     - The up arbitration decoded the sequencer state and its pop cleared
       the 16-bit credit count before the add.
     - ``live``, ``abortable`` and the report requests are registered from
       the next state, and the pop selects between the credit and the sum.
   * - ``u_link.conf_head_q`` and ``u_ctrl.live_q`` to ``u_link.cfg_q``
       (``lhs_top`` -123.9 ps)
     - The session-end and abort clear, which comes through the report
       handshake, gated the 300-bit configuration load.
     - The fields load on a configuration word alone, which never meets a
       session end or an ABORT (assertion ``a_cfg_write_alone``).
   * - ``u_link.conf_head_q`` to ``u_ctrl.shift_q`` (``lhs_eng`` +65.6 ps
       after the first change)
     - The flush start was decoded from the whole next state.
     - The flush start is decoded from its own terms.
   * - ``u_ctrl.cycles_q`` to itself (``lhs_eng`` +121.1 ps)
     - A saturating 32-bit increment in one cycle.
     - The upper half counts on a registered flag for a full lower half.
   * - ``u_link.load_q`` and ``msg_q`` to ``u_resp.u_sig_buf.cmp_snap_q``
       (``lhs_top`` -50.5 ps)
     - The pairing decode of the expected word enabled the 128 operand flops.
     - The operands load in every cycle from the waiting side's head or the
       new word, and are read only after a compare.
   * - ``u_link.load_q`` to ``u_ctrl.shift_last_q`` (``lhs_top`` -48.1 ps)
     - The flush start selected the input of the length adder.
     - The flush length loads throughout the isolation wait.
   * - ``u_occ.phase_q`` to ``u_stim.prpg_q`` and ``u_occ`` enables
       (``lhs_top`` -50.1 ps)
     - The end-of-period and end-of-window compares fed the take.
     - Both compares are registered from the next phase.
   * - ``u_sess.g_row[p].u_row.seed_cred_q`` to ``exp_cred_q``
       (``lhs_top`` -164.2 ps)
     - The forwarded credit kind came through a 24-way mux of the counts,
       and the take cleared the count before the add.
     - The kind comes from the one-hot grant, and the take selects after
       the add.
   * - ``u_link.u_up.mem_q`` of an engine to ``u_row.seed_cred_q`` and
       ``exp_cred_q`` (``lhs_top`` -40.7 ps, held to 1,667 ps)
     - The credit add sat on the link storage read.
     - The credit count and kind are registered before the add.
   * - ``u_dma.u_buf.read_err_part_o`` to
       ``u_dma.u_rd.g_stream[p].u_stream.seed_credit_q`` (``lhs_top``
       -22.5 ps)
     - The issue from the read arbitration selected the input of the credit
       adders.
     - The returned credit is added first and the issued burst taken off
       last.

7.2 Memory BIST
---------------

The following table lists every group of endpoints that failed in the first
two runs of ``make synth`` on the RTL with the memory BIST, worst first in
the run in which it failed. A dash means 100 ps or more. The block is ``lhs_eng`` for an
engine path and ``lhs_core`` for a central one.

.. list-table::
   :header-rows: 1
   :widths: 22 24 9 9 9 9 18

   * - Start
     - End
     - Block first (ps)
     - Block after (ps)
     - ``lhs_top`` first (ps)
     - ``lhs_top`` after (ps)
     - Unit
   * - ``u_ctrl.kind_q``
     - ``u_stim.u_ring.mask_seed_q``
     - \-
     - \-
     - +27.4
     - -99.2
     - ``lhs_eng``, ``lhs_eng_ctrl``, ``lhs_stim``, ``lhs_seed_ring``
   * - ``u_sess.u_check.slot_part_q``
     - ``u_dma.u_buf.desc_word_o``
     - -77.0
     - \-
     - -3.9
     - +96.9
     - ``lhs_sess_check``, ``lhs_dma_buf``
   * - ``u_mbist.latency_q``
     - ``u_mbist.u_cmp.fail_q``
     - \-
     - \-
     - -75.3
     - \-
     - ``lhs_mbist_cmp``
   * - ``u_link.u_conf.mbist_load_q``, ``u_ctrl.state_q``,
       ``u_link.u_up.u_resync.phase_q``
     - ``u_mbist.msg_q``
     - +69.6
     - \-
     - -50.4
     - +20.7
     - ``lhs_mbist``
   * - ``u_mbist.state_q``
     - ``u_mbist.first_addr_q``, ``first_op_q`` and ``first_bg_q``
     - \-
     - \-
     - -40.5
     - \-
     - ``lhs_mbist``
   * - ``u_mbist.state_q``
     - ``u_mbist.u_bira.word_q``
     - \-
     - \-
     - -37.5
     - \-
     - ``lhs_mbist``, ``lhs_bira``
   * - ``u_mbist.state_q``, after the changes ``u_mbist.start_q``
     - ``u_mbist.u_march.nxt_march_q``
     - \-
     - \-
     - +42.2
     - -31.6
     - ``lhs_mbist_march``
   * - ``u_ctrl.state_q``
     - ``u_ctrl.blk_unload_q`` and ``shift_q``
     - \-
     - \-
     - -18.4
     - \-
     - ``lhs_eng_ctrl``
   * - ``u_link.u_down.u_resync.phase_q``
     - write data of the seed memory macros
     - \-
     - \-
     - -6.4
     - \-
     - ``lhs_eng_conf``, ``lhs_mbist``, ``lhs_seed_ring``

The changes below were made in the RTL between the two runs.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Path
     - Cause
     - Change
   * - ``u_sess.u_check.slot_part_q`` to ``u_dma.u_buf.desc_word_o``
       (``lhs_core`` -77.0 ps)
     - The room for a held memory descriptor word went through each slot's
       partition select of the row state (``slot_live``) and then through the
       buffer's pick and its 8 x 16 word select.
     - The room reads the row state of each partition directly and tests the
       fill of each slot with and without the word given in the cycle. The
       function is unchanged, and the equivalence passes of Yosys proved the
       unit equal to the one before.
   * - ``u_mbist.latency_q`` to ``u_mbist.u_cmp.fail_q`` (``lhs_top``
       -75.3 ps)
     - The compare read the latency line at the stage of the memory's
       latency, so the clamped latency selected the expected data bits that
       fan out to the 64 data compares in front of the fail reduction.
     - A read enters the line at the stage of its latency and moves down to
       stage 1, which the compare reads. The latency is held while reads are
       in the line (assertion ``a_latency_held``).
   * - Abort, reload and link inputs to ``u_mbist.msg_q`` (``lhs_top``
       -50.4 ps)
     - The 64-bit payload load was decoded from the whole next state, which
       takes the abort and reload last.
     - The load takes the terms of the step from ANALYZE to MSG alone. The
       abort and reload terms were already excluded by its branch.
   * - ``u_mbist.state_q`` to ``first_addr_q`` and the other first-fail
       fields (``lhs_top`` -40.5 ps)
     - The capture of the first fail (88 flops) decoded the pass, verify and
       first-run flags and compared the 16-bit fail count with zero.
     - The counting flag is registered from the next state and a first-fail
       flag follows the count (assertions ``a_counting_decode`` and
       ``a_first_open_decode``).
   * - ``u_mbist.state_q`` to ``u_mbist.u_bira.word_q`` (``lhs_top``
       -37.5 ps)
     - The analysis start was decoded from the state and the verify flag and
       fans out to every analyzer and to the result word.
     - The pass start and the analysis start are registered from the next
       state (assertions ``a_start_decode`` and ``a_init_decode``).
   * - ``u_link.u_down.u_resync.phase_q`` to the seed memory write data
       (``lhs_top`` -6.4 ps)
     - The write data was selected by the entry write, which comes from the
       link decode of a CONFIG word.
     - The write data is selected by the result state, because entry words
       never meet a result write (assertion ``a_no_entry_write_in_access``).
       Only the data of cycles without a write changes.

None of these changes moves an operation, a compare, a fail, a message, a
repair write or a seed memory write by a cycle. The group to
``u_ctrl.blk_unload_q`` and ``shift_q`` was not changed and met in the second
run, within the spread of section 6.

The two groups still open after the second run were changed as follows
before the third run.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Path
     - Cause
     - Change
   * - ``u_ctrl.kind_q`` to ``u_stim.u_ring.mask_seed_q`` and
       ``u_stim.prpg_q`` (``lhs_top`` -99.2 ps)
     - The pause of the rate in force was selected by the session kind
       between the clock controller and the memory BIST unit. The kind
       register drives about 40 loads, and the pause gates the pattern take,
       which loads the 64-bit mask seed and the PRPG.
     - The pattern boundary (ARM) is reached in logic sessions alone, so the
       sequencer reads the pause of the clock controller directly
       (``occ_pause_i``). The kind select still serves the link and the
       session record, off the take. Assertions ``a_arm_kind`` and
       ``a_arm_pause`` check that the two pauses agree in ARM.
   * - ``u_mbist.start_q`` to ``u_mbist.u_march.nxt_march_q`` (``lhs_top``
       -31.6 ps)
     - The take of the step generator enabled the load of the element after
       the next one, whose data came from the select among eight behind it.
     - That element is selected in the cycle after the take that ends an
       element (``advance_q``), so the take only copies registers. This needs
       two takes between element ends, which every memory of two or more
       words gives (assertion ``a_advance_spaced``).

Neither change moves a port by a cycle. Inside the March generator,
``nxt_idx_q`` and ``nxt_march_q`` change one cycle after the take that ends
an element instead of at it. Neither group is under 100 ps in the third run,
in ``lhs_eng`` or in ``lhs_top``.

The following table lists the groups that fail in the third run of
``lhs_top``. All of them met in the earlier runs. The RTL of the first two
did not change, so they show the spread of section 6. They are open.

.. list-table::
   :header-rows: 1
   :widths: 30 34 10 10 16

   * - Start
     - End
     - ``lhs_top`` third (ps)
     - Endpoints
     - Unit
   * - ``u_mbist.u_bira.half_q``
     - ``u_mbist.u_bira.g_analyzer[1].u_analyzer.io_hit_q``
       (``part_clk_7``)
     - -44.8
     - 1
     - ``lhs_bira``, ``lhs_bira_analyzer``
   * - ``u_mbist.prior_q``
     - ``u_mbist.msg_q`` (``part_clk_13``)
     - -38.9
     - 52
     - ``lhs_mbist``
   * - ``u_mbist.start_q``
     - ``u_mbist.u_march.gen_addr_q[15]`` (``part_clk_19`` and
       ``part_clk_13``)
     - -19.4
     - 2
     - ``lhs_mbist_march``

The last group passes through the same take of the step generator as the
element select did, and ends at the address step of ``next_addr``, which
the last change did not touch.

8 Area of the central controller
================================

``make synth-units`` synthesizes ``lhs_core`` with its units kept apart and
counts the cells and registers of each. The netlist of this run is for the
count alone, and the totals are a little above those of the flat run of
release 1.0. The following table gives the counts of release 1.0, before and
after the changes of section 7.1. They were not measured again on the memory
BIST RTL, whose ``lhs_core`` also counts ``lhs_sess_rec``, ``lhs_sess_cred``
and ``lhs_sess_rules`` as units. A unit with 24 places has one instance per partition, and its
figures are the sum of all 24.

===================  ======  ========  =========  ========  =========
Unit                 Places  Cells     Registers  Cells     Registers
                             before    before     after     after
===================  ======  ========  =========  ========  =========
``lhs_pwr``          1       85,009    12,762     84,957    12,762
``lhs_sess_row``     24      40,357    9,552      39,940    9,552
``lhs_sess_link``    24      35,030    8,976      35,040    8,976
``lhs_dma_stream``   24      23,155    4,824      23,131    4,824
``lhs_dma_buf``      1       16,922    4,522      16,983    4,546
``lhs_sched``        1       14,977    1,411      14,935    1,411
``lhs_regs``         1       14,216    2,773      13,582    2,775
``lhs_sess_check``   1       8,916     2,105      8,975     2,105
``lhs_cmd_queue``    1       7,913     1,731      8,051     1,731
``lhs_sess``         1       4,500     316        4,503     316
``lhs_log``          1       2,272     666        2,279     666
``lhs_tap``          1       1,175     317        1,153     317
``lhs_dma_rd``       1       1,056     77         1,032     95
``lhs_dma_wr``       1       880       290        881       290
``lhs_dma``          1       475       48         452       48
``lhs_core`` glue    1       188       4          182       4
Total                        257,041   50,374     256,076   50,418
===================  ======  ========  =========  ========  =========

The changes of section 7.1 add 24 registers to ``lhs_dma_buf`` for the one-hot
read error, 18 to ``lhs_dma_rd`` for the grant mask and 2 to ``lhs_regs``
for the execution flags. ``lhs_regs`` lost 634 cells, because the read mux
and the write checks now decode one address. The other units changed only
by the spread of synthesis.

In release 1.0 the token manager holds 33% of the cells and 25% of the
registers, most of them in its pricing pipelines (``lhs_pwr_price``) and in
the pipeline of its cut solver (``lhs_pwr_solve``). The per-partition state that the
architecture places in the central controller makes up most of the rest:
the session rows with their 256-bit result words, the write halves of the 24
down links with their 4-entry FIFO storage (6,816 flops) and the 24 DMA
stream states with their three address pointers and counts.

No register array of the units above is larger than 4,096 bits, so none maps
to an SRAM macro. The largest is the read buffer of ``lhs_dma_buf`` at
exactly 4,096 bits.

9 Layout
========

``syn/lhs_eng/config.mk`` and ``syn/lhs_core/config.mk`` set up the stock
OpenROAD flow for each block from its synthesized netlist
(``SYNTH_NETLIST_FILES``) and its constraint file. The flow's own synthesis
is not run. The engine's macros come in through ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS`` with a halo of 2 um. Both blocks are timed at the slow
corner ``WC`` and the fast corner ``BC``. The core is sized for 40%
utilization. The central controller has 15,618 pins, mostly the 24 link
bundles, so its pins may take every track of the core's edge
(``PLACE_PINS_ARGS``). Layout times recovery and removal on the built reset
trees, because the pre-placement exception of section 4 is not set there.

The netlists that are laid out are synthesized by ``make pnr`` itself into
``build/syn/layout``, with the settings of section 5. The engine is
synthesized flat. The central controller is synthesized with the following
units kept, each with the ports of its RTL and with no logic optimized across
its border, so that section 10 can prove them one at a time. The layout
flattens them again, and one configuration and one constraint file serve
both forms.

==================  ======  =============================================
Unit                Places  Contents
==================  ======  =============================================
``lhs_regs``        1       registers, command queue, tables, interrupts
``lhs_tap``         1       TAP controller and its access synchronizer
``lhs_sched``       1       session selection
``lhs_pwr``         1       token manager with its pricing and cut solver
``lhs_sess``        1       session table rows and arbiters
``lhs_sess_check``  1       descriptor fetch and check
``lhs_sess_link``   24      write half of each down link and read half of
                            each up link
``lhs_dma``         1       AXI manager
``lhs_log``         1       result records and RAS reports
==================  ======  =============================================

The 24 places of ``lhs_sess_link`` are built where they stand, so the
netlist holds 24 variants of it (``lhs_sess_link``, ``lhs_sess_link$1`` to
``lhs_sess_link$23``), all with the ports of the RTL. The session record,
credit and rule modules of the memory BIST (``lhs_sess_rec`` and
``lhs_sess_cred`` in each session row, ``lhs_sess_rules`` in the descriptor
check) are not kept. They are flattened into ``lhs_sess`` and
``lhs_sess_check`` and proved with them, which the run times of section 10
allow. Keeping the units costs 9,141 cells and 2,614 registers against the
flat run of section 6, because registers and logic are no longer shared
across the borders. With ideal clocks the worst setup slack of this netlist
is -119.3 ps, on the descriptor room path of section 7.2, which crosses the
borders of ``lhs_sess_check`` and ``lhs_dma``, against +146.0 ps flat. The
synthesis estimate of the layout meets the clock by 65 ps, and the layout
figures below are the ones that sign off.

After the final report, ``syn/corner_report.tcl`` writes the worst and total
negative setup and hold slack of each corner and counts the signal nets of two
or more pins that carry no routed wire. ``syn/check_layout.py`` reads these,
the router's DRC count and every line of the equivalence results, prints the
figures and fails on a missing report or figure, an unrouted net, a router
DRC violation, negative slack at either corner or any equivalence proof that
did not pass.

``make pnr`` synthesizes, lays out and proves each block in turn, then runs
the check. The following table gives the results of one ``make pnr`` on the
final RTL (section 6.3), which passed the check for both blocks. ``lhs_core``
is laid out whole, with its units flattened, and needs no split. The run
times were taken while unit and top-level tests shared the machine.

=============================  ===========  ============
Result                         ``lhs_eng``  ``lhs_core``
=============================  ===========  ============
Cells at synthesis             34,358       285,059
Registers                      8,476        58,254
Standard cells after layout    42,988       351,660
Macros                         3            0
Utilization                    43.0%        44.7%
Signal nets routed             41,449 of    365,457 of
                               41,449       365,457
Router DRC violations          0            0
Antenna violations             0            0
Worst setup slack ``WC`` (ps)  +435.5       +900.8
Worst setup slack ``BC`` (ps)  +677.9       +1,489.3
Worst hold slack ``WC`` (ps)   +56.9        +47.1
Worst hold slack ``BC`` (ps)   +14.2        +15.2
Slew, capacitance, fan-out     none         none
violations
Equivalence of the routed      proved       proved, 34
netlist                                     of 34 proofs
Run time: synthesis, layout,   5 s,         36 s,
equivalence                    53 s,        281 s,
                               19 s         253 s
=============================  ===========  ============

10 Equivalence
==============

Each routed netlist (the flow's ``6_final.v``) is proved equal to a
word-level reference written from the RTL file list, with the SRAM macros
compared at their pins and the tap, filler and decap cells ignored. Every
proof against the RTL is in mode ``replace``: from its reset, each run of the
netlist must be a run that the RTL can make. Its registers are free, not
paired one to one, so merged, moved and duplicated registers pass. Every reset input that reaches
the design is held low for ``EQ_RESET_CYCLES`` (4) cycles at the start,
because without it the netlist may start in a state that the RTL cannot
reach. Every clock that reaches the design is listed. Because the blocks have
several clocks, the check of glitches on clocks and resets is off, so the
crossings rely on the timing of section 3 and on the link's own assertions.
An x of the RTL (a read past the end of an array) must be matched by the
netlist for every value that it can take. Only a proof passes. A proof that
finds a difference, gives no answer or cannot run fails ``make pnr``, and all
proofs of one block share one time budget of one hour.

The engine is proved whole, with the stages of its synthesis as hints, and
its routed netlist of section 9 was proved equal in 19 s. The central
controller is proved as a chain of the following proofs, and its result is a
pass only if every one of them passes. ``layout`` compares the two netlists
register by register from the first frame, with no reset, which is
stricter than the other proofs. Registers of the synthesized netlist on
which no output depends may be missing from the routed one. The checker
leaves them unpaired and pairs every other register one to one.

===================  ============================  ===========================
Proof                Golden                        Candidate
===================  ============================  ===========================
``layout``           synthesized netlist of        routed netlist
                     section 9, units kept
``top``              RTL of ``lhs_core``, the      top module of the
                     nine units black boxes        synthesized netlist, the
                                                   same boxes
one for each unit    RTL of the unit, the units    the unit's module of the
and variant (32)     below it black boxes          synthesized netlist
===================  ============================  ===========================

``layout`` covers every change that layout makes (buffers, sizing, the clock
tree and the flattening). ``top`` covers the glue of ``lhs_core`` and the
wiring of the units, whose pins are compared as outputs and used as free
inputs. Each unit proof covers the unit from its own ports, with its own
reset held, so it also holds for every context that the top gives it. The
black boxes of ``top`` and of ``lhs_sess`` are exactly the modules that the
other proofs take, so no logic is left out of the chain. ``tools/equiv.py``
fails the block if the netlist holds a module that is not a kept unit.

Proofs against the RTL set ``unset_registers: chosen_after_reset``, so a
register that no reset sets (data registers such as the link storage) may
hold any value that the RTL leaves open, picked once the reset is seen.
In release 1.0, ``lhs_dma`` and ``lhs_sess`` proved only with it. The
following table gives the results of the chain of ``lhs_core`` in the run of
section 9. All 34 proofs passed in 253 s of the budget of 3,600 s. ``lhs_pwr``
took 131 s, against 771 s in the run of the launch-off-shift RTL, which
shared the machine with a CI campaign.

================================  ===========  ===========  ==========
Proof                             Exit status  Seconds      Result
================================  ===========  ===========  ==========
``layout``                        0            10           proved
``top``                           0            0            proved
``lhs_tap``                       0            0            proved
``lhs_log``                       0            2            proved
``lhs_sched``                     0            5            proved
``lhs_regs``                      0            20           proved
``lhs_sess_link``, 24 variants    0 each       0 to 1 each  proved
``lhs_pwr``                       0            131          proved
``lhs_dma``                       0            12           proved
``lhs_sess``                      0            49           proved
``lhs_sess_check``                0            12           proved
================================  ===========  ===========  ==========

In release 1.0, ``lhs_sess_check`` had given no answer in five attempts of up to
2,258 s each, with every setting of ``unset_registers``, with hints and with
``mode: reset``. Its RTL then read past the end of four arrays (a 5-entry
slot word array with a 3-bit index, and 24-entry per-partition inputs with
5-bit indices), which the reference writes as x and which the netlist must
match for every value. The RTL now reads these arrays through copies padded
with zeros to the full range of each index, and the unit proves in under a
minute.
Before the chain was built, the check of the whole flat block gave no answer
within 2,290 s (resets not held) and within its budget of 3,600 s (resets
held), with about 5,300 registers without a partner.

To show that the chain can fail, one inverter of ``lhs_sched`` in a copy of
the release 1.0 routed netlist (``u_sched/_15940_``) was replaced by a
buffer. The ``layout`` proof of that copy ended with exit 1 in 75 s and named
the registers ``u_sched.aged_ahead_q[1:0]`` and ``u_sched.observe_q[1]`` as
the points that differ. The product netlist was not changed, and this check
was not repeated on the memory BIST netlists.

11 Gate-level simulation
========================


``make gates`` runs the synthesized netlists of ``lhs_eng`` and ``lhs_core``
in the simulator from X, with the ASAP7 cell models of the flow's platform
and without their timing. The SRAM macros keep the project's own models.
It runs two tests, and both must pass.

The first, ``dv/gate/tb_gate_reset.sv``, joins the two netlists by link 0
and holds the far sides of the other links in reset. It asserts every reset,
the engine's power-on reset included, for 20 central cycles and then releases
them. The engine's memory read data is driven with a constant known pattern.
From 40 cycles after the release it checks every output of both blocks in
each of 200 cycles. A control output must be known. The control outputs of
the memory and repair ports are ``mem_en_o``, ``mem_we_o``, ``mem_re_o`` and
``rep_we_o``. A data output may be unknown only while the output that
qualifies it is low. The following table gives the data outputs and their
qualifiers.

=====================================  ===============================
Data output                            Qualifier
=====================================  ===============================
``prdata_o``                           ``pready_o``
AXI write address fields               ``axi_awvalid_o``
AXI write data, strobes and last       ``axi_wvalid_o``
AXI read address fields                ``axi_arvalid_o``
``ras_data_o``                         ``ras_valid_o``
``tdo_o``                              ``tdo_en_o``
``chain_in_o``                         ``scan_en_o``
``mem_id_o``                           ``mem_en_o``
``mem_addr_o`` and ``mem_wdata_o``     ``mem_we_o`` or ``mem_re_o``
``rep_id_o`` and ``rep_data_o``        ``rep_we_o``
=====================================  ===============================

The link FIFO storage may be unknown in any cycle, because the far side reads
only the entries between the pointers, which are control outputs. No session
runs in this test, so the memory and repair data outputs are never
qualified, and the rule that they are 0 outside their qualifiers (MBS-1,
MBS-3) is left to the assertions of ``lhs_mem_port``. The test also checks
that link 0 has left reset at both ends at the end of the run. It cannot see
a missing power-on reset on the repair write flop, because that flop loads 0
from its input while the engine reset is asserted with the clock running.

The second is the top-level test ``plain_smoke`` (plain mode, one session
end to end, checked against the reference model) on ``lhs_top`` with
``lhs_core`` as its netlist and the 24 engines as RTL. The whole
``lhs_top`` netlist (1,076,684 cells in the third run of section 6) was
not simulated. The testbench holds ``test_en_i`` high for the first 9 ps
with its resets (verification plan, section 7.3), which reaches the netlist
as it does the RTL.

The following table gives the results of ``make gates`` on the final RTL
(section 6.3). Its netlists have 34,358 cells (``lhs_eng``) and 274,898
cells (``lhs_core``).

=====================  ========  =============================================
Test                   Result    Notes
=====================  ========  =============================================
Reset from X           passed    0 errors. In the last checked cycle 7,192
                                 bits of data outputs were unknown, none of
                                 them qualified.
``plain_smoke``        passed    6,065 checks, 1 record, 0 errors.
=====================  ========  =============================================

12 Reset-domain crossings
=========================

Each engine has two resets on its partition clock. ``part_rst_ni`` resets the
engine asynchronously through ``lhs_reset_sync``, and ``part_por_ni`` resets
the partition sequencer ``lhs_iso`` and the repair port of ``lhs_mem_port``,
whose state must survive an engine reset. A third reset, ``rep_rst_n``, is a
copy of ``part_rst_ni`` taken through ``lhs_sync`` (reset by ``part_por_ni``),
so it asserts and releases two or three edges after the pin, always at an
edge. It clears the repair request stage and the repair registers
synchronously, so it is a data input there and needs no recovery or removal
check.

The following table lists every path between these domains and what makes it
safe. The link crossings between the central clock and the partition clock are
covered in section 3.

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - From
     - To
     - Protection
   * - Engine domain, run, abort and release requests and the engine reset
       itself
     - ``lhs_iso`` (power-on domain)
     - Resampled by ``lhs_sync`` in ``lhs_iso``. Each request is a level held
       at its safe value by the engine reset.
   * - ``lhs_iso`` state and flags (power-on domain)
     - Engine sequencer and link (engine domain)
     - Resampled by ``lhs_sync`` and one more register in ``lhs_eng``, read as
       the reset code while the synchronized power-on reset is seen.
   * - ``part_rst_ni``
     - ``rep_rst_n``
     - Two-flop ``lhs_sync`` on the ungated partition clock, reset only by
       ``part_por_ni``.
   * - Memory BIST repair request (write, memory, word, new-word flag), verify
       pulse, sequencer abort and memory START (engine domain)
     - Repair request stage of ``lhs_mem_port`` (power-on domain, cleared by
       ``rep_rst_n``)
     - One register stage on the ungated partition clock, followed by two
       stages of the write strobe alone. Every input of the repair registers,
       of the unverified-word bits and of the unverified-repair flag comes from
       these stages, from ``rep_rst_n`` or from power-on domain flops, so it
       changes only at edges. The assertion ``a_repair_inputs_at_edges`` and
       the engine testbench check this across engine resets at sub-cycle
       offsets.
   * - Unverified-repair flag (power-on domain)
     - ISO_STATUS entry of the link (engine domain)
     - Same clock. The flag changes only at edges and is sampled as ordinary
       data.

The request stage samples signals that the engine reset clears between edges.
If the assertion falls inside the setup and hold window of the edge that
takes a write into that stage, a flop of the stage can take part of the word
or go metastable. The strobe therefore passes two more stages before the
repair registers take the word, and the write is made only if ``rep_rst_n`` is
still high then. At that point ``rep_rst_n`` holds ``part_rst_ni`` as sampled
one edge after the capture, which is low for every assertion that could reach
the capture, so such a write is dropped whole. A metastable strobe flop has a
full cycle to settle before the next stage samples it. The argument assumes
that an engine reset stays asserted for at least two partition cycles, as the
release of ``lhs_reset_sync`` already requires. The memory BIST unit waits
in its WRITE state until the port has made or dropped the write, so no
operation meets it. A simulation has no setup window, so the torn capture
itself cannot be shown by a test. The tests check the edge alignment and the
outcome of resets at every cycle and at three phases within the cycle.
