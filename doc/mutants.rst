.. ============================================================================
.. mutants.rst
.. RTL mutant campaign and its results
.. ============================================================================

###############################################
Lahnstein-LBIST mutant campaign
###############################################

1 Campaign
==========

The mutant campaign measures whether the unit tests notice a wrong line of RTL.
Each mutant is a deliberate test bug: one line of the shipped RTL is changed in a
copy of ``rtl/``, ``dv/`` and ``tools/`` under the build folder, and the named
unit test runs on that copy. The product sources are never changed, and no
mutant is reachable through a parameter, define or plusarg.

The table ``dv/mutants/mutants.csv`` holds one row per mutant: id, unit, file,
line, class, operator, old text, new text, the test that must catch it and its
seed. The table is committed before any of its rows is run. A row leaves it only
when its copy does not build or its line is gone, and such rows move to
``dv/mutants/left.csv`` with the reason. Later draws only add rows.

2 Draw
======

``dv/mutants/draw.py`` reads every ``.sv`` file in ``rtl/common``, ``rtl/core``
and ``rtl/eng`` except ``lhs_pkg.sv`` and ``lhs_tables_pkg.sv``. A candidate is a
logic line: part of a continuous or procedural assignment, a ``return``, or an
``if`` or ``case`` condition. Comments, declarations, port lists, instance
connections, loop headers, assertion macros, blank lines, lines of ``begin`` and
``end`` alone, the asynchronous reset test of a register block and assignments
to ``unused_*`` lint sinks are not candidates. A line to which no operator of
section 3 applies is dropped as well.

A line is control when it belongs to an ``if`` or ``case`` condition, or when the
name of the signal it assigns contains one of the following words between its
underscores (or, for words of four letters or more, at the start of such a
part): state, valid, ready, req, ack, en, enable, count, cnt, ptr, full, empty,
busy, done, start, stop, go, grant, pending, wait, timeout, pause, abort, push,
pop, alloc, remove, live, idle, last, hold, up, phase, settle. Every other
candidate is datapath. At the first draw the RTL gave 1,282 control and 1,481
datapath candidates.

The candidates of each class are sorted by file and line and ordered by
``shuf --random-source=dv/mutants/random_source.txt``. The random source is a
committed file of SHA-256 digests chained from a fixed phrase, so the draw
repeats exactly on the same RTL. Control lines are taken first and then datapath
lines, in shuf order, skipping any line whose file already has 4 rows, until
each class has 15. ``draw.py --write`` writes the table once and refuses to
overwrite it. ``draw.py --add N CLASS`` is a later draw: it walks the same order
on the RTL of that day, skips every line that is in the table or in
``left.csv``, and appends N rows. ``--add`` may be given once for each class.

A later draw can also take its own random source and limits. With ``--seed S``
the lines are ordered by shuf with a source of SHA-256 digests chained from the
seed instead of the committed file. ``--files`` keeps only the files whose stem
matches one of the given patterns (``lhs_dma_*``), and ``--per-file N`` takes at
most N rows of that draw from one file, on top of the limit of 4 rows per file in
the table. ``--changed-since C`` keeps only the lines whose text, blanks aside,
occurs in no RTL file of commit C, so a line that was only moved from one file
to another does not count as changed. ``--test T`` gives every row of the draw
the test T with seed 1 in place of its unit's test, for lines that only another
test of the unit reaches. ``--match R`` keeps only the lines whose code the
regular expression R finds, so that a draw can be aimed at the lines of one
change where a file holds several. ``--file-limit N`` lets the draw take rows
from a file until it has N rows in the table, for a change that lands in a file
that already has 4. Such a draw records its command line as a comment above the
table, so it repeats exactly on the RTL of that day.

Each row names one test and one seed from a ``tests.list``. It is the unit's
random test where the unit has one (``regs_random``, ``pwr_random``,
``sess_random``, ``mbist_random``, ``bira_random``), and otherwise the unit test
whose file list holds the drawn file and drives it most widely (``eng_basic``,
``eng_iso``, ``dma_basic``, ``log_basic``, ``stim``, ``resp``, ``link_fifo`` and
the other wrapper tests). The memory port, configuration and record units of
the engine name ``eng_mem``, and the record and descriptor rule units of the
session row name ``sess_mem_random``, which runs logic sessions among its
memory sessions. The mapping from file to unit and test is the ``UNITS`` list of
``draw.py``, where the first matching stem prefix wins.

3 Operators
===========

Each line gets the first operator of the following list that applies to it and
changes it. Operators act left to right on the right side of an assignment or
on the condition, and never inside square brackets.

=====  ==============  =================================================
Order  Operator        Change
=====  ==============  =================================================
1      eq_flip         ``==`` becomes ``!=`` and ``!=`` becomes ``==``
2      rel_edge        ``<`` and ``<=`` swapped, ``>`` and ``>=`` swapped
3      logic_swap      ``&&`` and ``||`` swapped
4      bit_swap        ``&`` and ``|`` swapped
5      xor_drop        the operand after a binary ``^`` dropped
6      arith_swap      binary ``+`` and ``-`` swapped
7      cond_invert     an ``if`` condition ``c`` becomes ``!(c)``
8      ternary_swap    the two results of ``?:`` swapped
9      const_bit       ``1'b1`` and ``1'b0`` swapped
10     const_step      a decimal constant plus one (minus one at its
                       largest sized value)
11     stuck_zero      the right side of the assignment becomes ``'0``
=====  ==============  =================================================

4 Running
=========

``dv/mutants/run.py`` first runs every test and seed of the selected rows on the
sources as they are. A row whose test fails there is not run, because its test
cannot tell the mutant from the product. Each other row is then applied to its
own copy under the output folder. The script checks that the old text is still
on its line, writes the new text and runs the row's test and seed through
``dv/run_tests.py`` in the copy. ``--units`` and ``--ids`` select rows and
``-j`` sets how many mutants run at a time. The outcomes are classed as
follows.

==========  ===================================================  =============
Outcome     Meaning                                              Counted as
==========  ===================================================  =============
killed      the test failed on a check, an assertion or the      passed
            cycle watchdog (also where the test is listed as
            a known failure, since it passed on the product)
survived    the test passed                                      failed
time-out    the wall-clock limit of the runner ended the test    failed
no build    the copy did not compile                             listed apart
line gone   the old text is no longer on its line                listed apart
not run     the row's test fails on the product                  failed
==========  ===================================================  =============

The script prints one line per mutant, the rows listed apart with their reason,
the survivors and the line ``N passed, N failed``. ``make mutants`` runs the rows
of the units in ``MUTANT_UNITS``, which lists the units whose own unit tests all
pass: bira, common, dma, eng, log, mbist, pwr, regs, resp, sched, sess, stim and
tap. ``JOBS`` sets how many mutants run at a time and ``BUILD_DIR`` the folder
of the copies.

An edit of the RTL moves lines under the table. ``dv/mutants/follow.py``
carries each row to its line and rewrites the table with ``--write``. It
follows the row's line through the history of its file, from the newest commit
in which the committed table's line number holds the old text, and takes the
line in the work tree that this line has become. Only where that fails does it
take the line with the same text nearest to the old number. A row whose text
is found nowhere is reported as gone, and it then moves to ``left.csv`` with
the reason.

Two kinds of edit keep a line whose text has changed. A line that a commit
removes from its file and adds, in the same place of the aligned text, to
another RTL file of that commit is carried to that file. A line whose only
change is that some names were replaced, none of the old names being left in
the code of its file, is renamed (``fail`` became ``fail_i`` when a block
moved into a unit of its own). The script follows such a line commit by
commit, applies the row's operator again to the line as it now reads and
keeps the row's unit, test and seed. A change of any other token, such as an
operand replaced by another signal that the file still uses, is no rename,
and the row's line is gone.

5 Results
=========

The campaign ran every row of the first draw with ``python3 dv/mutants/run.py
-j 2``. The following table gives the outcome of each row against its own test
and seed. Rows m08 to m10 left the table because their copies did not build
(section 7). Rows m31 to m33 come from the later draw that replaced them
(``draw.py --add 3 control``) and have not been run, because they run only
once the table that holds them is committed.

.. list-table::
   :header-rows: 1
   :widths: 5 7 9 30 30 14 9

   * - Id
     - Unit
     - Class
     - Old text
     - New text
     - Test
     - Result
   * - m01
     - eng
     - control
     - ``timeout_q   <= timeout_d;``
     - ``timeout_q   <= '0;``
     - eng_iso.s1
     - killed
   * - m02
     - common
     - control
     - ``stopped_d = 1'b0;``
     - ``stopped_d = 1'b1;``
     - link_fifo.s5
     - killed
   * - m03
     - sess
     - control
     - ``assign start_done    = start_sent_q || start_wr;``
     - ``assign start_done    = start_sent_q && start_wr;``
     - sess_random.s1
     - killed
   * - m04
     - eng
     - control
     - ``if (iso_held_i || !run_req_q) begin``
     - ``if (iso_held_i && !run_req_q) begin``
     - eng_basic.s1
     - survived
   * - m05
     - eng
     - control
     - ``if (!ack) begin``
     - ``if (!(!ack)) begin``
     - eng_iso.s1
     - killed
   * - m06
     - log
     - control
     - ``session_done_o <= wr_resp_valid_i;``
     - ``session_done_o <= '0;``
     - log_basic.s1
     - killed
   * - m07
     - sess
     - control
     - ``mask_cnt_d     = mask_cnt_q + 9'((data_wr && link_room && data_msg_i.kind == DN_MASK) ? 1 : 0);``
     - ``mask_cnt_d     = mask_cnt_q + 9'((data_wr && link_room && data_msg_i.kind != DN_MASK) ? 1 : 0);``
     - sess_random.s1
     - killed
   * - m08
     - common
     - control
     - ``phase_d     = phase_q;``
     - ``phase_d     = '0;``
     - link_fifo.s5
     - no build
   * - m09
     - eng
     - control
     - ``state_d = ISO_HELD;``
     - ``state_d = '0;``
     - eng_iso.s1
     - no build
   * - m10
     - common
     - control
     - ``phase_d = PHASE_SETTLE;``
     - ``phase_d = '0;``
     - link_fifo.s5
     - no build
   * - m11
     - pwr
     - control
     - ``if (grant_admit && offer_part_hot[s]) begin``
     - ``if (grant_admit || offer_part_hot[s]) begin``
     - pwr_random.s1
     - killed
   * - m12
     - common
     - control
     - ``end else if (capture) begin``
     - ``end else if (!(capture)) begin``
     - hs_sync.s1
     - killed
   * - m13
     - sess
     - control
     - ``slot_state_q      <= '{default: SLOT_FREE};``
     - ``slot_state_q      <= '0;``
     - sess_random.s1
     - survived
   * - m14
     - pwr
     - control
     - ``if (shadow_i != shadow_last_q) begin``
     - ``if (shadow_i == shadow_last_q) begin``
     - pwr_random.s1
     - killed
   * - m15
     - common
     - control
     - ``end else if (!stopped_d) begin``
     - ``end else if (!(!stopped_d)) begin``
     - link_fifo.s5
     - killed
   * - m16
     - regs
     - datapath
     - ``ADDR_CTRL:         rd_value = {31'd0, cfg_q.enable};``
     - ``ADDR_CTRL:         rd_value = {31'd1, cfg_q.enable};``
     - regs_random.s1
     - killed
   * - m17
     - sess
     - datapath
     - ``wr_msg         = data_msg_i;``
     - ``wr_msg         = '0;``
     - sess_random.s1
     - survived
   * - m18
     - pwr
     - datapath
     - ``raise_amount[s] = (price_next[s] > held_q[s]) ? price_next[s] - held_q[s] : '0;``
     - ``raise_amount[s] = (price_next[s] >= held_q[s]) ? price_next[s] - held_q[s] : '0;``
     - pwr_random.s1
     - survived
   * - m19
     - pwr
     - datapath
     - ``now1_q    <= now_i;``
     - ``now1_q    <= '0;``
     - pwr_random.s1
     - killed
   * - m20
     - regs
     - datapath
     - ``rd_writable = 1'b0;``
     - ``rd_writable = 1'b1;``
     - regs_random.s1
     - killed
   * - m21
     - pwr
     - datapath
     - ``assign room       = room_base_q - ROOM_W'(signed'({1'b0, grant1_q}));``
     - ``assign room       = room_base_q + ROOM_W'(signed'({1'b0, grant1_q}));``
     - pwr_random.s1
     - killed
   * - m22
     - eng
     - datapath
     - ``window_close_q <= 1'b0;``
     - ``window_close_q <= 1'b1;``
     - eng_basic.s1
     - survived
   * - m23
     - stim
     - datapath
     - ``weight_q <= weight_next;``
     - ``weight_q <= '0;``
     - stim.s1
     - killed
   * - m24
     - regs
     - datapath
     - ``assign acc_addr  = {apb_exec ? paddr_i[APB_ADDR_W-1:2] : tap_addr_q[APB_ADDR_W-1:2], 2'b00};``
     - ``assign acc_addr  = '0;``
     - regs_random.s1
     - killed
   * - m25
     - eng
     - datapath
     - ``flush_bit_q <= 1'b0;``
     - ``flush_bit_q <= 1'b1;``
     - eng_basic.s1
     - survived
   * - m26
     - sess
     - datapath
     - ``end_now    = 1'b1;``
     - ``end_now    = 1'b0;``
     - sess_random.s1
     - killed
   * - m27
     - sess
     - datapath
     - ``assign rate_forward = rate_req_i && active && !end_now && !go_ending && (state_q != ROW_ENDING)``
     - ``assign rate_forward = rate_req_i && active && !end_now && !go_ending && (state_q == ROW_ENDING)``
     - sess_random.s1
     - killed
   * - m28
     - regs
     - datapath
     - ``prdata_q  <= (tap_lock_i || acc_err || pwrite_i) ? '0 : rd_value;``
     - ``prdata_q  <= (tap_lock_i && acc_err || pwrite_i) ? '0 : rd_value;``
     - regs_random.s1
     - survived
   * - m29
     - sess
     - datapath
     - ``assign rec_free = !rec_valid_o || rec_ready_i;``
     - ``assign rec_free = !rec_valid_o && rec_ready_i;``
     - sess_random.s1
     - killed
   * - m30
     - pwr
     - datapath
     - ``save_upto3_q <= save_upto;``
     - ``save_upto3_q <= '0;``
     - pwr_random.s1
     - survived
   * - m31
     - eng
     - control
     - ``state_d = ISO_IDLE;``
     - ``state_d = '0;``
     - eng_iso.s1
     - not run
   * - m32
     - sess
     - control
     - ``&& reads_idle_i[slot_part_q[s]]) begin``
     - ``|| reads_idle_i[slot_part_q[s]]) begin``
     - sess_random.s1
     - not run
   * - m33
     - common
     - control
     - ``if (!both_rst_n) begin``
     - ``if (!(!both_rst_n)) begin``
     - link_fifo.s5
     - not run

The run ended with ``19 passed, 8 failed``: of the 27 mutants that built, 19
were killed and 8 survived, a kill rate of 70%. Two survivors are equivalent
(section 6), so 19 of the 25 faults that change the behaviour were killed
(76%). Of these rows, the 24 outside the common unit are in ``make mutants``,
and 16 of them were killed while the same 8 survived.

6 Survivors
===========

Every survivor but m13 was also run against the other tests of its unit, on
their listed seeds, in the same copy. The following table gives the outcome and what
is done with each.

.. list-table::
   :header-rows: 1
   :widths: 5 22 73

   * - Id
     - File and line
     - Reason and disposition
   * - m04
     - ``rtl/eng/lhs_eng_ctrl.sv`` 294
     - With ``&&`` an abort leaves C_ABORT only once the sequencer is held and
       the run request has dropped. ``eng_basic`` never aborts, so it never
       reaches C_ABORT. ``eng_abort``, ``eng_timeout``, ``eng_central_reset``
       and ``eng_por_reset`` kill it. Case for the engine: ``eng_basic`` (or a
       random engine test) should abort sessions at random points and check
       that UP_ABORTED follows.
   * - m13
     - ``rtl/core/lhs_sess_check.sv`` 360
     - Equivalent. SLOT_FREE is ``2'd0``, so ``'0`` gives the same reset value.
       eqy (read_slang, ``async2sync``, sat strategy, depth 5) proved the
       mutated ``lhs_sess_check`` equal to the original, partition by
       partition.
   * - m17
     - ``rtl/core/lhs_sess_link.sv`` 99
     - Every MASK, SEED and EXPECTED message goes down the link as an all-zero
       message. ``sess_random`` does not compare the data messages that reach
       its engine models with what the DMA side handed over. ``sess_basic``,
       ``sess_ctrl_prio``, ``sess_tags``, ``sess_link_down`` and
       ``sess_pause_start`` kill it. Case for the session unit:
       ``sess_random`` should check kind, tag, payload and order of every data
       message at the engine end.
   * - m18
     - ``rtl/core/lhs_pwr.sv`` 494
     - Equivalent. When ``price_next`` equals ``held_q`` both branches give 0.
       The changed expression alone, at its width of 13 bits, was proved
       equal to the original by a SAT miter in Yosys, and the same miter fails
       when a real difference is planted in it. Because the expression gives
       the same value for every input, the mutated design is equivalent. eqy
       on the whole ``lhs_pwr`` did not finish in 25 minutes (5,646 of about
       50,000 partitions proved, none failed).
   * - m22
     - ``rtl/eng/lhs_eng_ctrl.sv`` 458
     - Waived. The reset value of ``window_close_q`` is overwritten on the
       first clock after reset, and it is read only in C_ARM, which cannot be
       reached in that cycle. No engine test kills it. eqy was not run,
       because it compares matched registers and the reset value is a real
       difference at the register, so only a sequential proof of the engine
       could show equivalence.
   * - m25
     - ``rtl/eng/lhs_eng_flush.sv`` 53
     - Waived. ``flush_bit_q`` reaches the chain inputs only while
       ``blk_flush_q`` is high, and ``blk_flush_q`` rises on the same edge
       (``start_flush``) that clears ``flush_bit_q``, so its reset value is
       never seen at the engine ports. No engine test kills it. eqy was not
       run, for the reason given for m22.
   * - m28
     - ``rtl/core/lhs_regs.sv`` 665
     - A read while the TAP holds the lock returns the register value instead
       of zero (REG-4). Error reads are not affected because every read error
       is an unmapped address, which reads zero anyway. ``regs_random`` seed 1
       passes, so it made no read of a non-zero register while locked.
       ``regs_lock`` and ``regs_all`` kill it. Case for the register unit:
       ``regs_random`` should read registers that hold non-zero values while
       the lock is held.
   * - m30
     - ``rtl/core/lhs_pwr_solve.sv`` 192
     - The throttle decision drops the holdings of older sessions, so a cut
       throttles fewer sessions than it should. ``pwr_random`` seed 1 passes.
       ``pwr_cut`` and ``pwr_reserve`` kill it. Case for the token manager:
       ``pwr_random`` should make cuts below the drawing total with several
       sessions live and check which sessions are throttled.

7 Rows that left the table
==========================

The following rows did not build and moved to ``dv/mutants/left.csv``. In each
the stuck_zero operator assigned ``'0`` to a variable of an enum type, which
the simulator refuses without a cast.

=====  ========================================  ==============================
Id     File and line                             Old text
=====  ========================================  ==============================
m08    ``rtl/common/lhs_link_fifo_wr.sv`` 132    ``phase_d = phase_q;``
m09    ``rtl/eng/lhs_iso.sv`` 163                ``state_d = ISO_HELD;``
m10    ``rtl/common/lhs_link_fifo_rd.sv`` 190    ``phase_d = PHASE_SETTLE;``
m31    ``rtl/eng/lhs_iso.sv`` 196                ``state_d = ISO_IDLE;``
=====  ========================================  ==============================

8 Changes after the first run
=============================

After the first run the table was changed as follows, in commits of their own.
The survivors m04, m17, m28 and m30 now name the unit test that kills them
(``eng_abort``, ``sess_basic``, ``regs_lock`` and ``pwr_cut``), and each was
run again on that test and killed. The cases for stronger random tests in
section 6 stand. A change that removed three lines near the top of
``lhs_sess_row.sv`` and ``lhs_sess_check.sv`` moved the lines of m07, m13, m26,
m27 and m32. Their text is unchanged, and only their line numbers were updated.
The rows m31 to m33 were drawn with ``draw.py --add 3 control`` to replace
m08 to m10. m31 did not build either and left the table, and m34 was drawn
with ``draw.py --add 1 control`` to replace it. ``make mutants`` gives the
current result of every row.

The resynchronization logic that both link FIFO halves held as identical
copies was later moved into one module, ``lhs_link_resync.sv``. The rows m02,
m15, m33 and m34 named lines of that logic in the two halves. Their text is
unchanged, so they now name the same lines in ``lhs_link_resync.sv``, where a
fault reaches both halves. All four were run again there and killed.

9 Second draw
=============

The first table held no row in the units that were rebuilt after it was drawn.
A second draw took 40 rows from these units alone, 20 of each class and at most
two from one file, with the following command. It is recorded above the table.

.. code-block:: none

   draw.py --add 20 control --add 20 datapath --seed 1 --per-file 2 --files
     'lhs_pwr_budget lhs_pwr_grant lhs_pwr_pricer lhs_pwr_ramp lhs_pwr_sess
      lhs_pwr_commit lhs_pwr_solve lhs_sched lhs_regs_irq lhs_regs_tables
      lhs_tap lhs_tap_ctrl lhs_dma_* lhs_link_* lhs_hs_sync_* lhs_occ lhs_stim
      lhs_resp_mask'

The 24 files gave 516 control and 744 datapath candidates. Every file but
``lhs_link_fifo_rd.sv`` got at least one row. The table was committed as m39 to
m78 before any of them ran. m57 assigned ``'0`` to the enum-typed state of the
TAP controller and did not build, so it moved to ``left.csv``. m79 replaced it,
drawn with ``draw.py --add 1 control --seed 1 --files lhs_tap_ctrl`` to keep the
TAP controller's share.

Each row first named its unit's test from the ``UNITS`` list. The first run
(``run.py -j 4`` on m39 to m78) killed 34 of the 39 rows that built, and m79
was killed on its own run. The five survivors were then run against every
other test of their unit on its listed seeds (section 10). The following table
gives the result of ``make mutants JOBS=4`` on the final table, with the test
that each row now names.

===  ======  ========  ===========================  ============  =================  ==========
Id   Unit    Class     File and line                Operator      Test               Result
===  ======  ========  ===========================  ============  =================  ==========
m39  eng     control   ``lhs_occ.sv`` 255           cond_invert   eng_basic.s1       killed
m40  pwr     control   ``lhs_pwr_sess.sv`` 232      logic_swap    pwr_paused_age.s1  killed
m41  pwr     control   ``lhs_pwr_sess.sv`` 344      cond_invert   pwr_random.s1      killed
m42  common  control   ``lhs_link_resync.sv`` 140   const_bit     link_fifo.s5       equivalent
m43  stim    control   ``lhs_stim.sv`` 102          cond_invert   stim.s1            killed
m44  pwr     control   ``lhs_pwr_commit.sv`` 62     eq_flip       pwr_random.s1      killed
m45  sched   control   ``lhs_sched.sv`` 559         cond_invert   sched_groups.s1    killed
m46  dma     control   ``lhs_dma_buf.sv`` 325       eq_flip       dma_basic.s1       killed
m47  sched   control   ``lhs_sched.sv`` 596         eq_flip       sched_groups.s1    killed
m48  dma     control   ``lhs_dma_buf.sv`` 218       ternary_swap  dma_forward.s1     killed  
m49  tap     control   ``lhs_tap.sv`` 278           eq_flip       tap_reg_access.s1  killed
m50  eng     control   ``lhs_occ.sv`` 307           eq_flip       eng_basic.s1       killed
m51  dma     control   ``lhs_dma_rd.sv`` 196        stuck_zero    dma_order.s1       killed
m52  dma     control   ``lhs_dma_rd.sv`` 253        cond_invert   dma_basic.s1       killed
m53  regs    control   ``lhs_regs_tables.sv`` 100   stuck_zero    regs_random.s1     killed
m54  common  control   ``lhs_hs_sync_dst.sv`` 97    cond_invert   hs_sync.s1         killed
m55  tap     control   ``lhs_tap.sv`` 117           cond_invert   tap_reg_access.s1  killed
m56  pwr     control   ``lhs_pwr_commit.sv`` 89     eq_flip       pwr_random.s1      killed
m58  tap     control   ``lhs_tap_ctrl.sv`` 29       ternary_swap  tap_pause.s1       killed
m59  pwr     datapath  ``lhs_pwr_pricer.sv`` 278    eq_flip       pwr_random.s1      killed
m60  dma     datapath  ``lhs_dma_stream.sv`` 168    arith_swap    dma_basic.s1       killed
m61  stim    datapath  ``lhs_stim.sv`` 39           logic_swap    stim.s1            killed
m62  pwr     datapath  ``lhs_pwr_ramp.sv`` 51       ternary_swap  pwr_random.s1      killed
m63  dma     datapath  ``lhs_dma_stream.sv`` 209    stuck_zero    dma_basic.s1       killed
m64  pwr     datapath  ``lhs_pwr_pricer.sv`` 167    stuck_zero    pwr_random.s1      killed
m65  pwr     datapath  ``lhs_pwr_budget.sv`` 102    const_bit     pwr_random.s1      killed
m66  pwr     datapath  ``lhs_pwr_ramp.sv`` 94       arith_swap    pwr_random.s1      killed
m67  pwr     datapath  ``lhs_pwr_grant.sv`` 60      logic_swap    pwr_random.s1      killed
m68  pwr     datapath  ``lhs_pwr_solve.sv`` 67      eq_flip       pwr_random.s1      killed
m69  regs    datapath  ``lhs_regs_irq.sv`` 72       bit_swap      regs_w1c.s1        killed
m70  pwr     datapath  ``lhs_pwr_solve.sv`` 120     arith_swap    pwr_random.s1      killed
m71  pwr     datapath  ``lhs_pwr_budget.sv`` 87     stuck_zero    pwr_random.s1      killed
m72  regs    datapath  ``lhs_regs_tables.sv`` 86    stuck_zero    regs_random.s1     killed
m73  resp    datapath  ``lhs_resp_mask.sv`` 126     const_bit     resp.s1            killed
m74  common  datapath  ``lhs_hs_sync_src.sv`` 111   stuck_zero    hs_sync.s1         killed
m75  common  datapath  ``lhs_hs_sync_dst.sv`` 82    const_bit     hs_sync.s1         killed
m76  common  datapath  ``lhs_link_fifo_wr.sv`` 111  stuck_zero    link_fifo.s5       killed
m77  dma     datapath  ``lhs_dma_wr.sv`` 112        eq_flip       dma_basic.s1       killed
m78  regs    datapath  ``lhs_regs_irq.sv`` 50       stuck_zero    regs_w1c.s1        killed
m79  tap     control   ``lhs_tap_ctrl.sv`` 30       ternary_swap  tap_reg_access.s1  killed
===  ======  ========  ===========================  ============  =================  ==========

Of the 40 rows, 39 are killed and m42 is equivalent (sections 10 and 11).
m40, m48, m51, m58, m69 and m78 name the test that kills them in place of their
first test.

The first run recorded m69 and m78 as killed by ``regs_random`` seed 1, and that
seed still kills both on the tree before the register testbench began to assert
its reset at time zero. Since that change the same seed passes with
either row in place. Seeds 2, 3 and 4 of ``regs_random`` kill m69, and seed 2
kills m78. Both rows now name ``regs_w1c``, whose directed checks of the
interrupt and fault outputs kill them on both of its seeds.

10 Survivors of the second draw
===============================

The following table gives each survivor of the first run and what was done with
it.

.. list-table::
   :header-rows: 1
   :widths: 5 22 73

   * - Id
     - File and line
     - Reason and disposition
   * - m40
     - ``rtl/core/lhs_pwr_sess.sv`` 232
     - The pause count of a session runs while the session is live and not
       only while it is paused, so a session paused after a long run reserves
       at once instead of after WAIT_BOUND cycles (TOK-16). No test of the
       token manager paused a session that could come back only through its
       own reservation. The new scenario ``pwr_paused_age`` does: a cut to 200
       pauses the newest of three sessions, the two older ones raise into the
       headroom, and a rise to 250 leaves less headroom than the resume price.
       The resume must come no earlier than WAIT_BOUND cycles after the pause
       message and within 4,000 cycles of it. It passes on the product
       (resumed 1,538 and 1,559 cycles after the pause, with a bound of 1,500)
       and kills m40.
   * - m42
     - ``rtl/common/lhs_link_resync.sv`` 140
     - Equivalent. The clear that comes with serving a new peer stop is
       dropped. Every pointer is cleared in the hold that starts each
       resynchronization, and it moves only in UP. A peer asks for a stop
       only when it leaves SETTLE, which follows a hold that this half takes
       part in, and its echo of this half's stop reaches this half no earlier
       than the stop itself. So this half serves every new stop before it
       leaves ASK_STOP, never in UP, and always with its pointer clear, and the
       dropped clear changes no state. Every link test passes on all eight
       seeds, as do ``top_reset_engine``, ``top_reset_central``,
       ``eng_engine_reset`` and ``eng_central_reset``. The link reset model
       (``make model``) asserts both facts when a stop is served, over every
       interleaving of the two clocks with up to two resets (24,189 states,
       FIFO depth 2). The equivalence is proved on the RTL of both halves at
       the product depth of 4, with any number of resets (section 11).
   * - m48
     - ``rtl/core/lhs_dma_buf.sv`` 218
     - A data slot picked again while its presented word is being taken gets
       the index of that word instead of the next one. The word is withdrawn in
       the next cycle and picked again, so no word is lost, repeated or
       reordered, but a partition that is alone in the buffer gets a word only
       every second cycle. Every DMA test of the first run passed with it, on
       all listed seeds. The buffer is built to hand over one word in every
       cycle in which a partition can take one, round robin among the ready
       partitions, and the memory interface specification now states this as
       MEM-9a. The new test ``dma_forward`` streams on partition 0 alone and
       then on partitions 7, 15 and 23 together. From its own view of AR, R,
       ``data_valid``, ``data_room`` and ``desc_valid`` it checks that no cycle
       is left idle while a partition is ready and that no partition is served
       twice while another waits. It passes on the product (seed 1: 2,720
       words, 1,709 cycles with one partition ready and 1,007 with several)
       and kills m48 at the first idle cycle of partition 0. A trial fault
       that held the buffer's round-robin pointer at slot 0 was caught by the
       second check on both seeds.
   * - m51
     - ``rtl/core/lhs_dma_rd.sv`` 196
     - The round-robin pointer of the stream reads is held at partition 0, so
       the lowest-numbered ready partition above 0 always wins and partition 0
       waits until no other partition is ready. MEM-9 asks for round robin.
       ``dma_basic`` passes with it. ``dma_error`` seeds 1 and 3, ``dma_stop``
       seed 1 and ``dma_reset`` seed 2 kill it only through their stall limit,
       once partition 0 has waited 200,000 cycles, and no test checked the
       order itself. The new test ``dma_order`` streams the
       whole mask memory on partitions 0, 7, 15 and 23 at once and checks that,
       while all four have words left, no member gets more than two stream
       reads ahead of another. It passes on the product (53 and 57 reads, a
       widest spread of 1) and kills m51.
   * - m58
     - ``rtl/core/lhs_tap_ctrl.sv`` 29
     - Exit2-DR goes to Shift-DR on TMS high and to Update-DR on TMS low.
       ``tap_reg_access`` never passes through Pause-DR. ``tap_pause`` does and
       kills it (IDCODE read through Pause-DR), so the row now names
       ``tap_pause``.

``make mutants JOBS=4`` ran every row of the final table in 3 minutes 18
seconds of wall time. The runs of the 70 rows took 677 seconds in all, the
longest 48 seconds. The run ended with ``66 passed, 0 failed``: m13 and m42 are
listed apart as equivalent and m22 and m25 as waived, and no row survived.

11 Equivalence proofs
=====================

The proofs of ``dv/mutants/proofs`` run on the RTL of both link halves together,
with both clocks and both resets free. Each clock is modelled as a free tick: in
every step a register takes its next value only if its clock has a rising edge
in that step, and edges of both clocks in one step sample the values from before
it. A register with an asynchronous reset shows its reset value in every step in
which the reset is asserted. ``fv_tick_map.v`` maps every register to this form,
and the script refuses a design in which a clocked register or a latch is left.
Each half is held in reset until its first clock edge, and after that either
reset can rise or fall in any step. The FIFO depth is the package constant
``LINK_DEPTH`` and not a parameter, so the proofs run at the product depth of 4
with the full 72-bit message.

The following table gives the proofs, run with the commands below from
``dv/mutants/proofs``.

==================  ===============  ============================================  ========
Proof               Engine           Property                                      Result
==================  ===============  ============================================  ========
fv_link_serve_stop  abc pdr          A half serves a new peer stop only with its   proved
                                     pointer clear and not moving
fv_link_m42         smtbmc, k = 2    The link with m42 equals the original at      proved
                                     every port, read data while valid
fv_link_m42 cover   smtbmc, 32       Each half serves a peer stop, and a word      reached
                    steps            passes through the link
==================  ===============  ============================================  ========

.. code-block:: none

   sby -f fv_link_serve_stop.sby -d ../../../build/proofs/fv_link_serve_stop
   sby -f fv_link_m42.sby --prefix ../../../build/proofs/fv_link_m42

``fv_link_m42`` takes the original link and a copy in which ``mutant_copy.py``
has applied row m42 of the table and renamed every link module. The registers
without a reset start from the same free value in both copies. The miter asserts
that every port and every register of the two copies are equal, and it assumes
the property of ``fv_link_serve_stop`` on the original, which is proved there
for every reachable state. With these, one induction step closes. Without the
assumption the induction fails, and so it does for the rows m02, m34 and m76
in the same miter, which change the link's behaviour.

On a machine at a load of about 30, ``fv_link_serve_stop`` took 1 minute 46
seconds and ``fv_link_m42`` 44 seconds, its cover task included. The cover task
reached a served peer stop in each half at step 11 and a word through the link
at step 27. The earlier form of ``fv_link_serve_stop``, on two clocks modelled
by SymbiYosys's own multiclock mode, had given no answer within 40 minutes.


The session checker with row m13 is proved equal to the original by the
equivalence passes of Yosys, on which eqy is built (``equiv_make``,
``equiv_simple`` over 5 cycles and ``equiv_induct``), after the RTL was
changed to read its arrays through padded copies. It ran in about two minutes
from the repository root:

.. code-block:: none

   yosys -q dv/mutants/proofs/eq_sess_check_m13.ys

The same script with row m32 applied, which ``sess_random`` kills, leaves 4
signals of ``slot_state_q`` unproven and fails, so the check can fail. An eqy
job file with the same two designs and its ``sat`` strategy at depth 5
reported both m13 and m32 equal, so it was not used.

12 Memory BIST draw
===================

The memory BIST added the engine units ``lhs_mbist`` (with
``lhs_mbist_march``, ``lhs_mbist_cmp`` and ``lhs_mbist_res``), ``lhs_bira``
(with ``lhs_bira_analyzer``), ``lhs_mem_port``, ``lhs_eng_conf`` and
``lhs_eng_record``, and the session row units ``lhs_sess_rec``,
``lhs_sess_cred`` and ``lhs_sess_rules``. It also changed lines across the
engine and the central units. The following entries were added to ``UNITS``,
each ahead of the shorter prefix that would otherwise take the file.

================  =====  ===============
Prefix            Unit   Test
================  =====  ===============
lhs_sess_rec      sess   sess_mem_random
lhs_sess_rules    sess   sess_mem_random
lhs_sess_cred     sess   sess_random
lhs_mbist         mbist  mbist_random
lhs_bira          bira   bira_random
lhs_mem_port      eng    eng_mem
lhs_eng_conf      eng    eng_mem
lhs_eng_record    eng    eng_mem
================  =====  ===============

``lhs_sess_cred`` holds the seed and expected credits of logic sessions, which
moved there from the row, so it keeps ``sess_random``.

Before the draw every row was followed to its line (section 4). A hand edit had
put m43 on the reload of the pattern PRPG in ``lhs_stim.sv``, whose text is the
same as that of the weighting PRPG line it was drawn on, and a search for the
nearest equal line would have put m26 on the first of six equal lines of
``lhs_sess_row.sv``. Followed through the history, they are on
``lhs_stim.sv`` 118 and ``lhs_sess_row.sv`` 303 again. m06 left the table,
because its line in ``lhs_log.sv`` now reads ``session_done_o <=
wr_resp_valid_i && !done_rec.memory;``, so that the session-done pulse leaves
out memory sessions.

The draw took at least 12 rows from the memory BIST unit, 6 from the repair
analyzer and 8 from the lines of memory sessions in the session row, the
descriptor reader and the engine, half of each class. The memory BIST and
repair analyzer files are new and were drawn whole. The memory session lines
were drawn only from lines changed since the last commit before the memory
BIST, and those of ``lhs_sess_check.sv`` and ``lhs_dma_rd.sv`` name the tests
that run memory descriptors through them. The draws used the following
commands, which are recorded above the table.

.. code-block:: none

   draw.py --add 6 control --add 6 datapath --seed 3 --per-file 4 --files 'lhs_mbist*'
   draw.py --add 3 control --add 3 datapath --seed 3 --per-file 4 --files 'lhs_bira*'
   draw.py --add 2 control --add 2 datapath --seed 3 --per-file 2
     --changed-since d20e8db --test sess_mem_random
     --files 'lhs_sess_rec lhs_sess_rules lhs_sess_check'
   draw.py --add 1 control --add 1 datapath --seed 3 --changed-since d20e8db
     --test dma_mdesc --files 'lhs_dma_rd'
   draw.py --add 2 control --add 2 datapath --seed 3 --per-file 2
     --changed-since d20e8db --files 'lhs_eng_conf lhs_mem_port lhs_eng_record'
   draw.py --add 1 datapath --seed 3 --per-file 4 --files 'lhs_mbist*'

The following table gives the candidates of each draw.

====================  ==================================  =======  ========  ====
Rows                  Files                               Control  Datapath  Rows
====================  ==================================  =======  ========  ====
m82 to m93, m110      ``lhs_mbist*``                      145      293       13
m94 to m99            ``lhs_bira*``                       38       119       6
m100 to m103          session row, changed lines          104      177       4
m104 to m105          ``lhs_dma_rd.sv``, changed lines    10       8         2
m106 to m109          engine, changed lines               25       65        4
====================  ==================================  =======  ========  ====

m92 assigned ``'0`` to an element of an enum-typed array in
``lhs_mbist_cmp.sv`` and did not build, so it moved to ``left.csv``. m110
replaced it with the last command above, which keeps the memory BIST unit's
share. The table with m82 to m110 was written before any of these rows ran.
The 28 rows that build are 14 control and 14 datapath rows: 12 in the memory
BIST unit, 6 in the repair analyzer and 10 on memory session lines.

13 Results of the memory BIST draw
==================================

The first run (``run.py -j 3`` on m82 to m109) killed 21 of the 27 rows that
built, and six survived (section 14). The following table gives the result of
``make mutants BUILD_DIR=build/mut JOBS=3`` on the final table, with the test
that each row now names.

====  =====  ========  ============================  ===========  ==================  ==========
Id    Unit   Class     File and line                 Operator     Test                Result
====  =====  ========  ============================  ===========  ==================  ==========
m82   mbist  control   ``lhs_mbist_march.sv`` 239    stuck_zero   mbist_random.s1     killed
m83   mbist  control   ``lhs_mbist.sv`` 647          cond_invert  mbist_random.s1     killed
m84   mbist  control   ``lhs_mbist_march.sv`` 245    eq_flip      mbist_random.s1     killed
m85   mbist  control   ``lhs_mbist.sv`` 635          logic_swap   mbist_random.s1     equivalent
m86   mbist  control   ``lhs_mbist.sv`` 658          cond_invert  mbist_random.s1     killed
m87   mbist  control   ``lhs_mbist.sv`` 676          cond_invert  mbist_random.s1     killed
m88   mbist  datapath  ``lhs_mbist_march.sv`` 510    stuck_zero   mbist_random.s1     killed
m89   mbist  datapath  ``lhs_mbist_res.sv`` 58       arith_swap   mbist_credit.s1     killed
m90   mbist  datapath  ``lhs_mbist_cmp.sv`` 82       stuck_zero   mbist_random.s1     equivalent
m91   mbist  datapath  ``lhs_mbist_march.sv`` 296    stuck_zero   mbist_random.s1     killed
m93   mbist  datapath  ``lhs_mbist_res.sv`` 54       eq_flip      mbist_random.s1     killed
m94   bira   control   ``lhs_bira.sv`` 335           cond_invert  bira_random.s1      killed
m95   bira   control   ``lhs_bira.sv`` 177           logic_swap   bira_random.s1      killed
m96   bira   control   ``lhs_bira.sv`` 303           const_bit    bira_random.s1      killed
m97   bira   datapath  ``lhs_bira_analyzer.sv`` 198  eq_flip      bira_random.s1      killed
m98   bira   datapath  ``lhs_bira.sv`` 347           const_bit    bira_random.s1      killed
m99   bira   datapath  ``lhs_bira_analyzer.sv`` 204  eq_flip      bira_random.s1      killed
m100  sess   control   ``lhs_sess_rules.sv`` 183     cond_invert  sess_mem_random.s1  killed
m101  sess   control   ``lhs_sess_check.sv`` 646     logic_swap   sess_mem_random.s1  killed
m102  sess   datapath  ``lhs_sess_rec.sv`` 303       logic_swap   sess_mem_random.s1  killed
m103  sess   datapath  ``lhs_sess_rec.sv`` 145       stuck_zero   sess_mem_random.s1  killed
m104  dma    control   ``lhs_dma_rd.sv`` 272         stuck_zero   dma_mdesc.s1        killed
m105  dma    datapath  ``lhs_dma_rd.sv`` 98          stuck_zero   dma_mdesc.s1        killed
m106  eng    control   ``lhs_eng_record.sv`` 121     cond_invert  eng_mem.s1          killed
m107  eng    control   ``lhs_eng_conf.sv`` 132       logic_swap   eng_mem_abort.s1    killed
m108  eng    datapath  ``lhs_eng_conf.sv`` 199       const_bit    eng_mem.s1          equivalent
m109  eng    datapath  ``lhs_mem_port.sv`` 54        const_bit    eng_mem.s1          killed
m110  mbist  datapath  ``lhs_mbist_res.sv`` 81       stuck_zero   mbist_random.s1     killed
====  =====  ========  ============================  ===========  ==================  ==========

Of the 28 rows, 25 are killed and m85, m90 and m108 are equivalent (sections 14
and 15). m89 and m107 name the test that kills them in place of their first
test.

The same run covers the whole table of 97 rows with ``MUTANT_UNITS`` of
section 4, in 7 minutes 49 seconds of wall time on a machine at a load of about
40. It ended with ``87 passed, 3 failed``. Five rows are listed apart as
equivalent (m13, m42, m85, m90 and m108) and two as waived (m22 and m25), and
no row survived. The three failures were m23, m43 and m61, which were not run
because ``stim`` seed 1 failed on the product. The stimulus testbench had left
the new seed memory port of the memory BIST unit (``bist_sel_i`` and the signals
with it) unconnected. The testbench now ties that port off, and
``dv/mutants/run.py --ids m23,m43,m61,m109`` then killed all four (m109 after
its line moved to 63 of ``lhs_mem_port.sv``). The whole table was not run
again after that change.

14 Survivors of the memory BIST draw
====================================

The following table gives each survivor of the first run and what was done
with it.

.. list-table::
   :header-rows: 1
   :widths: 5 22 73

   * - Id
     - File and line
     - Reason and disposition
   * - m85
     - ``rtl/eng/lhs_mbist.sv`` 635
     - Equivalent. In S_LOAD the mutant takes the repair word into
       ``loaded_word_q`` also while the step waits for a pause or a stop,
       before the write to the partition. The word is read only in the
       memory result, from S_START to S_RESULT, and every way from S_LOAD to
       those states passes the load that writes the same word in both copies.
       A stop leaves S_LOAD for S_STOPPED, and the next memory reads its
       prior word first. Proved by ``fv_mbist_m85`` (section 15).
   * - m89
     - ``rtl/eng/lhs_mbist_res.sv`` 58
     - A spent result credit is added instead of subtracted, so after the
       first result the unit sends every later one without waiting for a
       credit (MBS-18). ``mbist_random`` gives a credit a few cycles after
       each result is taken, well before the next memory has its result, so
       no result ever waited. The new test ``mbist_credit`` runs 4 to 8 small
       memories with March C- and gives each credit 6,000 to 8,000 cycles
       after its result is taken, so that every later result waits queued.
       It passes on the product and kills m89 at the second result, cycle
       468 of seed 1.
   * - m90
     - ``rtl/eng/lhs_mbist_cmp.sv`` 82
     - Equivalent. BG_SOLID is ``2'd0``, so ``'0`` gives the same reset value
       to the background line. Proved by ``eq_mbist_cmp_m90.ys`` (section
       15).
   * - m96
     - ``rtl/eng/lhs_bira.sv`` 303
     - ``idle_o`` is low from reset until the first clock edge after it,
       although no fail has been given (MBS-25 and the meaning of
       ``idle_o``). The analyzer testbench checked ``idle_o`` only from the
       first ``init_i``. Its monitor now checks at every edge from reset to
       the first ``init_i`` that ``idle_o`` is high. Every analyzer test
       passes this on the product (``bira_random`` and ``bira_reset`` also
       under Verilator), and it kills m96 in ``bira_random`` seed 1.
   * - m107
     - ``rtl/eng/lhs_eng_conf.sv`` 132
     - The word 0 fields of a logic configuration are loaded from every
       CONFIG word and from whatever message waits while no configuration is
       open. A memory session reads none of them, so ``eng_mem`` passes.
       ``eng_mem_abort`` runs a reseeded logic session after an aborted
       memory session and kills it on all three seeds, so the row now names
       it.
   * - m108
     - ``rtl/eng/lhs_eng_conf.sv`` 199
     - Equivalent. The mutant opens the gate for memory results and credits
       from reset until the first configuration word or link fall. The unit
       has no result before its first load, and a credit taken in that time
       is replaced by the credit of 1 that the load sets. Proved by
       ``fv_eng_m108`` (section 15). No engine memory test kills it.

15 Equivalence proofs of the memory BIST draw
=============================================

The proofs of this draw use a miter of the original and the mutated RTL with
every input free and shared. ``fv_regs.py`` lists every register of the
original design as Yosys reads it and asserts each one equal in both copies,
except the registers named on its command line, which the miter compares
under its own condition. With these, k-induction of depth 2 closes, and a
register added or renamed later enters the comparison on its own. Both copies
start in reset, and registers without a reset start equal. The following
table gives the proofs, run from ``dv/mutants/proofs``, and the time each took
on a machine at a load of about 40.

==================  =================  =============================================  ========  ======
Proof               Engine             Property                                       Result    Time
==================  =================  =============================================  ========  ======
eq_mbist_cmp_m90    Yosys equivalence  The compare pipeline with m90 equals the       proved    3 s
                    passes             original
fv_mbist_m85        smtbmc bitwuzla,   The memory BIST unit with m85 equals the       proved    52 s
                    k = 2              original at every port, seed memory data
                                       while written
fv_eng_m108         smtbmc bitwuzla,   The link end with the memory BIST unit behind  proved    68 s
                    k = 2              the datapath clock gate, with m108, equals
                                       the original at every port and gate enable
fv_eng_m108 cover   smtbmc bitwuzla,   The mutant takes a credit that the original    reached   8 min
                    20 steps           does not, and a later load joins them
==================  =================  =============================================  ========  ======

.. code-block:: none

   yosys -q dv/mutants/proofs/eq_mbist_cmp_m90.ys        (from the repository root)
   sby -f fv_mbist_m85.sby -d ../../../build/proofs/fv_mbist_m85
   sby -f fv_eng_m108.sby prove -d ../../../build/proofs/fv_eng_m108
   sby -f fv_eng_m108.sby cover -d ../../../build/proofs/fv_eng_m108_cover

In ``fv_mbist_m85`` the repair word of the two copies may differ only outside
the states S_START to S_RESULT. In ``fv_eng_m108`` the result gate may differ
only from reset until the first configuration word or link fall, and the
credit only until the unit's first load. The miter also asserts, for the
original, that the unit stays in S_IDLE, S_DONE or S_STOPPED with no result
and no memory count until that load, and that the datapath clock gate is open
when the load comes. The gate is modelled as the engine has it, so the unit's
registers move only in cycles in which the gate is open. The engine's other
units are free inputs. The cover task reached the first credit difference at
step 14 and the load that joins the copies at step 16.

Each proof fails when another row of the same file is applied in place of its
own: ``eq_mbist_cmp_m90`` with a reset value of ``'1`` leaves 8 cells
unproven, and the induction of ``fv_mbist_m85`` with m86 and of
``fv_eng_m108`` with m107, both killed rows, fails on the register
comparison. The same miters with yices as the solver had given no answer
after 30 minutes for m108, and took 7 minutes for m85.

The proof of m13 (section 11) reads ``lhs_dma_pkg.sv`` and ``lhs_sess_rules.sv``
as well, since the session checker now takes its descriptor rules from
``lhs_sess_rules``. It proved m13 again in 56 seconds, and with m32 in its
place it leaves 8 cells unproven and fails. The link proofs of section 11 were
not run again, because the link RTL has not changed since.

16 Draw on the commit and engine timing changes
===============================================

The change of the token manager's commit (review row 42) rewrote the line of
m44 in ``lhs_pwr_commit.sv``, which now waits for the shadow price of every
session that is live and not paused. The row's text is found nowhere, so m44
moved to ``left.csv``. The timing changes of the engine moved the lines of
m04, m22, m82, m84, m88 and m91, and the parameters of the ramp moved those
of m21, m62 and m66. Their line numbers were updated, and each still names
its own text.

Rows m111 to m113 were drawn on the lines changed by these two changes. The
first and third commands below are the same, and the third drew the line
that the first had left.

::

   draw.py --add 1 control --add 1 datapath --seed 4 --per-file 1
     --changed-since 7ebeb5a --test pwr_zero_cost
     --files 'lhs_pwr lhs_pwr_commit lhs_pwr_sess'
   draw.py --add 1 control --add 1 datapath --seed 4 --per-file 1
     --changed-since 7ebeb5a --files 'lhs_eng_ctrl lhs_mbist_march'
   draw.py --add 1 control --add 1 datapath --seed 4 --per-file 1
     --changed-since 7ebeb5a --test pwr_zero_cost
     --files 'lhs_pwr lhs_pwr_commit lhs_pwr_sess'

The following table gives the results of ``dv/mutants/run.py`` on these rows.

====  =====  ========  ============================  ===========  ==================  ==========
Id    Unit   Class     File and line                 Operator     Test                Result
====  =====  ========  ============================  ===========  ==================  ==========
m111  pwr    datapath  ``lhs_pwr.sv`` 474            logic_swap   pwr_zero_cost.s1    equivalent
m112  eng    control   ``lhs_eng_ctrl.sv`` 227       logic_swap   eng_basic.s1        killed
m113  pwr    datapath  ``lhs_pwr.sv`` 599            logic_swap   pwr_zero_cost.s1    killed
====  =====  ========  ============================  ===========  ==================  ==========

m112 survived its first run and every stall test. It makes the engine take
a pause requested but not yet in force as no pause, so a stall at divider 15
or 16 pauses a second time and sends a second UP_STALL with the next epoch
and no resume between them (PAR-22, TOK-24). The engine testbench now checks
that every UP_STALL carries the previous epoch plus one and follows a resume
of that epoch, and ``eng_basic`` runs a second session that stalls at
divider 16. m112 is then killed.

m111 lets a paused or idle session's divider-16 shadow price into the commit
solve. The solve takes that price only through ``min(low, now)`` and
``now - low`` for ``low < now``, and the unmutated price now of such a row is
0, so both are 0 whatever the low price. A miter of two ``lhs_pwr_solve``
copies, the second with a free low price on every row whose price now is 0,
is proved equal at every output by ABC at four sessions
(``dv/mutants/proofs/eq_pwr_solve_m111.ys``), and with the free rows moved to
those whose price now is 1 it fails at frame 4. The table keeps two waivers
(m22 and m25).


17 Draw on the memory BIST timing and session changes
=====================================================

The timing changes of ``lhs_mbist_res`` and ``lhs_bira`` and the change of
the session row's link-loss rule moved the lines of m07, m27, m89, m94, m96,
m98, m99, m102, m103 and m110. Their line numbers were updated, and each still
names its own text. Two rows lost their lines and moved to ``left.csv``. The
line of m93 went when the result credit came to be spent on the read of word
0, and the line of m97 went when each kept bit came to be compared with its
entry ahead of the merge of the two halves. Rows m114 and m115 were drawn on
the lines that replaced them.

::

   draw.py --add 1 datapath --seed 4 --changed-since bb61fca
     --test mbist_credit --files 'lhs_mbist_res'
   draw.py --add 1 datapath --seed 4 --changed-since c520f55
     --test bira_random --files 'lhs_bira_analyzer'

The following table gives the results of ``dv/mutants/run.py`` on the new
rows and on the moved rows of ``lhs_mbist_res`` and ``lhs_bira``.

====  =====  ========  ===============================  ===========  ==================  ======
Id    Unit   Class     File and line                    Operator     Test                Result
====  =====  ========  ===============================  ===========  ==================  ======
m89   mbist  datapath  ``lhs_mbist_res.sv`` 62          arith_swap   mbist_credit.s1     killed
m94   bira   control   ``lhs_bira.sv`` 370              cond_invert  bira_random.s1      killed
m95   bira   control   ``lhs_bira.sv`` 177              logic_swap   bira_random.s1      killed
m96   bira   control   ``lhs_bira.sv`` 338              const_bit    bira_random.s1      killed
m98   bira   datapath  ``lhs_bira.sv`` 382              const_bit    bira_random.s1      killed
m99   bira   datapath  ``lhs_bira_analyzer.sv`` 214     eq_flip      bira_random.s1      killed
m110  mbist  datapath  ``lhs_mbist_res.sv`` 85          stuck_zero   mbist_random.s1     killed
m114  mbist  datapath  ``lhs_mbist_res.sv`` 58          eq_flip      mbist_credit.s1     killed
m115  bira   datapath  ``lhs_bira_analyzer.sv`` 205     eq_flip      bira_random.s1      killed
====  =====  ========  ===============================  ===========  ==================  ======

m114 is caught by the assertion ``a_credit_not_negative`` of
``lhs_mbist_res`` and m115 by ``a_cover_test`` of an analyzer, both in the
unit testbench. The table gives the lines after the analyzers came to take
only the row and the more flag of the next fail, which rewrote the text of
m95 (``valid`` for ``low.valid``) and m99 (``next_more_i`` for
``next_i.more``) with the same mutation. Those two were run again on the
rewritten lines in ``make mutants``, whose last run on the final RTL in
``.ci/run`` ended with 91 passed and 0 failed (99 rows, 6 equivalent, 2
waived). The proofs ``fv_mbist_m85`` and ``fv_eng_m108`` (prove) cover
``lhs_mbist`` and ``lhs_mbist_res``, which the timing changes touched, and
were run again on the final RTL. Both pass by k-induction. The cover run of
``fv_eng_m108`` was not repeated. The table keeps two waivers (m22 and
m25).


18 Split of the memory BIST unit
================================

The repair flow, first fail and memory result of ``lhs_mbist`` moved into the
new unit ``lhs_mbist_rep``, whose ports carry the signals that the sequencer
had used by their own names (``fail_i`` for ``fail``). The rows m83, m85, m86
and m87 named lines of that flow and were carried to ``lhs_mbist_rep.sv``.
m86 kept its text, and the other three were renamed. The same change renamed
the credit sum of ``lhs_mbist_res`` (``credit_d`` for ``credit_next`` and
``MEM_CREDIT_W`` for ``CREDIT_W``), and m89 was renamed with it. Each of these
rows keeps its operator, unit and test. The following table gives them.

====  ===================================  ===================================  ===========
Id    Line before                          Line after                           Operator
====  ===================================  ===================================  ===========
m83   ``lhs_mbist.sv`` 647                 ``lhs_mbist_rep.sv`` 191             cond_invert
m85   ``lhs_mbist.sv`` 635                 ``lhs_mbist_rep.sv`` 179             logic_swap
m86   ``lhs_mbist.sv`` 658                 ``lhs_mbist_rep.sv`` 202             cond_invert
m87   ``lhs_mbist.sv`` 676                 ``lhs_mbist_rep.sv`` 220             cond_invert
m89   ``lhs_mbist_res.sv`` 62              ``lhs_mbist_res.sv`` 59              arith_swap
====  ===================================  ===================================  ===========

Without the carry, a search for the nearest equal text would have put m85 and
m87 on lines of the sequencer's next-state logic in ``lhs_mbist.sv`` that read
``if (en && !hold) begin`` and ``if (bira_idle) begin`` as well, and so on
other faults. m110 and m114 moved within ``lhs_mbist_res.sv`` with their text.


19 Draw on the repair and reset changes
=======================================

The following changes were made after the split of section 18, each followed
as it was committed (section 4) and given its rows before any of them ran:

* ``lhs_mbist_cmp`` registers ``mem_rdata_i`` ahead of the compare, one stage
  of the latency line later.
* ``lhs_mem_port`` clears its repair port through a copy of the engine reset
  synchronized on assertion and release, and keeps an unverified-repair flag
  in the power-on domain that every ISO_STATUS carries.
* The memory BIST unit writes a new repair word only once the link end has
  seen the entry of its REPAIR message freed in the up FIFO.
* ``lhs_regs`` keeps a sticky UNVERIFIED bit per partition with its interrupt.
* ``lhs_sess_rules`` rejects a PRIOR word with two valid entries on one row or
  one bit.
* ``lhs_pwr`` computes the reservation target one bit wider, so that it cannot
  wrap when a commit or a cut lowers the budget.

The longer latency line rewrote the reset of the background line in
``lhs_mbist_cmp``, so m90 lost its line and moved to ``left.csv``, and its
proof ``eq_mbist_cmp_m90.ys`` and disposition were removed with it. Every
other row kept its line or followed it.

Each draw took its row from the lines changed since the last commit before
these changes (``0955953``), with ``--match`` keeping the lines of one change
where a file holds several. ``lhs_regs.sv`` already had 4 rows, so its draw
used ``--file-limit 5``. The commands are recorded above the table.

.. code-block:: none

   draw.py --add 1 datapath --seed 5 --changed-since 0955953 --match 'rdata'
     --files 'lhs_mbist_cmp'
   draw.py --add 1 control --seed 5 --changed-since 0955953
     --match 'rep_rst_ni|req_' --test eng_rep_reset --files 'lhs_mem_port'
   draw.py --add 1 control --seed 5 --changed-since 0955953
     --match 'rep_wait|rep_lost|rep_slot|rep_ahead|rep_passed|rep_msg_freed'
     --test eng_mem_repair_hold --files 'lhs_eng_link lhs_mbist'
   draw.py --add 1 datapath --seed 5 --changed-since 0955953
     --match 'verified|pending|current_|loaded'
     --test eng_unverified_abort_verify --files 'lhs_mem_port'
   draw.py --add 1 datapath --seed 5 --file-limit 5 --changed-since 0955953
     --match 'unverified' --test regs_unverified --files 'lhs_regs'
   draw.py --add 1 control --seed 5 --changed-since 0955953
     --test sess_mem_bad_desc --files 'lhs_sess_rules'
   draw.py --add 1 datapath --seed 5 --changed-since 0955953 --match 'reserve'
     --test pwr_reserve_lower --files 'lhs_pwr'

The following table gives the new rows and their first run with
``dv/mutants/run.py``, with the test that each row now names.

====  =====  ========  ============================  ===========  ==============================  ========
Id    Unit   Class     File and line                 Operator     Test                            Result
====  =====  ========  ============================  ===========  ==============================  ========
m116  mbist  datapath  ``lhs_mbist_cmp.sv`` 128      stuck_zero   mbist_random.s1                 killed
m117  eng    control   ``lhs_mem_port.sv`` 92        logic_swap   eng_unverified_abort_before.s1  left
m118  eng    control   ``lhs_eng_link.sv`` 679       const_bit    eng_mem_repair_hold.s1          killed
m119  eng    datapath  ``lhs_mem_port.sv`` 183       stuck_zero   eng_unverified_abort_after.s1   killed
m120  regs   datapath  ``lhs_regs.sv`` 510           eq_flip      regs_unverified.s1              killed
m121  sess   control   ``lhs_sess_rules.sv`` 206     logic_swap   sess_mem_bad_desc.s1            killed
m122  pwr    datapath  ``lhs_pwr.sv`` 474            stuck_zero   pwr_reserve.s1                  killed
m123  eng    control   ``lhs_mem_port.sv`` 151       logic_swap   eng_rep_reset.s1                killed
====  =====  ========  ============================  ===========  ==============================  ========

m117 was killed, but its line went when the repair word came to wait in the
request stage of ``lhs_mem_port`` until the synchronized engine reset has
sampled the edge after its capture. The row moved to ``left.csv``, and m123
was drawn in its place with the same command.

Three rows survived the test they were drawn with and were run against the
other tests of their unit on the listed seeds. Each is killed by a test that
was already in the list, so the row now names it.

* m117 makes every repair write count as a new word, PRIOR included, so an
  abort before any new word sets the unverified-repair flag. ``eng_rep_reset``
  does not read the flag. ``eng_unverified_abort_before`` and
  ``eng_unverified_link_before`` kill it, and so do the two ``after`` tests.
* m119 holds the memory of the latest new word at index 0, so the verify pulse
  of another memory leaves its word counted as unverified. A verify-phase
  abort sets the flag either way. ``eng_unverified_abort_after`` and
  ``eng_unverified_link_after`` kill it on both seeds.
* m122 solves a reservation for a target of 0, so it throttles every running
  session rather than the newest ones that make room. Of the 27 runs of the
  token manager's tests only ``pwr_reserve`` kills it, at the first
  reservation that should leave the oldest session running. The random
  tests do not check which sessions a reservation throttles.

m123 makes ``rep_busy_o`` high only while a word is in the request stages
and in the repair register at once, which never happens, so the memory BIST
unit leaves MBIST_WRITE in the cycle after its write instead of waiting until
the partition has taken the word. The pass then starts about three cycles
earlier, still after the write, so it survived every engine unit test on its
first seed and ``top_mem_repair_queued`` and ``top_mem_repair_race_reset``.
It is not equivalent, because the start of the pass moves at the ports. The
handshake now carries the assertion ``a_port_takes_write`` in ``lhs_mbist``
(the port shows ``rep_busy_i`` in the cycle after every write that no abort
stops), and ``eng_rep_reset`` seed 1 fails on it with m123 in place.

m118 is caught by the assertion ``a_rep_one_in_fifo`` of ``lhs_eng_link``,
which ``eng_mem_repair_hold`` runs. The engine's tests listed as known
failures reported KNOWN where a mutant made them fail, so ``run.py`` now
counts such a failure as a kill, since its baseline has shown that the test
passes on the product.

The proofs ``fv_mbist_m85`` and ``fv_eng_m108`` now read ``lhs_mbist_rep.sv``
and compare ``rep_new_o`` and ``rep_verified_o``. The port's ``rep_busy_i`` is
a free input of both miters, and in ``fv_eng_m108`` the freed REPAIR entry
passes from the link end to the unit and is compared as well. The register
that m85 may change is now ``u_rep.loaded_word_q``, and it must be equal in
MBIST_WRITE too, since the pass is entered through that state from the load
that writes the word in both copies. Without that term the induction fails.
On the RTL of the port's wait, ``fv_mbist_m85`` passed by k-induction in 56
seconds and ``fv_eng_m108`` in 1 minute 47 seconds. On the RTL before that
wait, the same miters with m86 and m107 in place of their own rows failed the
induction on the register comparison. ``eq_sess_check_m13.ys`` was run again
after the PRIOR check entered ``lhs_sess_rules`` and passes (3 minutes).
The proofs of m42 and m111 read only files that these changes left alone, and
the lines of ``lhs_pwr`` that feed the solve of m111 are unchanged, so they
were not run again.

``make mutants`` ran on the whole table of 105 rows in the run of ``.ci/run``
on the release 1.1 RTL and ended with ``98 passed, 0 failed``. m13, m42, m85,
m108 and m111 are listed apart as equivalent and m22 and m25 as waived. Every
other row was killed, m123 and the four TAP rows m49, m55, m58 and m79
included, once the TAP testbench tied off the new ``unverified_i`` input of
``lhs_regs``. The table keeps two waivers (m22 and m25).


20 Draw on the launch-off-shift changes
=======================================

The launch-off-shift changes moved the lines of 34 rows (m03, m04, m07, m13,
m21, m22, m27 to m29, m32, m36, m38 to m41, m45, m47, m50, m53, m59, m64, m72,
m100 to m103, m107, m108, m111 to m113 and m120 to m122). ``follow.py``
carried each to its new line, and each still names its own text, operator,
unit and test. No row lost its line.

Rows m124 to m133 were drawn on the lines changed since ``7982d83``, the last
commit before these changes. The files that already had 4 rows were opened
with ``--file-limit 6``, and ``--match`` kept the lines of the launch kind
where a file holds other changes. The commands are recorded above the table.

.. code-block:: none

   draw.py --add 2 control --add 1 datapath --seed 7 --file-limit 6
     --changed-since 7982d83 --test occ_los_sweep --files 'lhs_occ'
   draw.py --add 1 datapath --seed 7 --file-limit 6 --changed-since 7982d83
     --match 'launch' --test regs_launch
     --files 'lhs_regs lhs_regs_* lhs_cmd_queue'
   draw.py --add 1 datapath --seed 7 --file-limit 6 --changed-since 7982d83
     --match 'launch|LAUNCH' --test sched_launch --files 'lhs_sched'
   draw.py --add 1 datapath --seed 7 --file-limit 6 --changed-since 7982d83
     --match 'launch|LAUNCH' --test pwr_los
     --files 'lhs_pwr_pricer lhs_pwr_sess lhs_pwr'
   draw.py --add 1 control --seed 7 --file-limit 6 --changed-since 7982d83
     --match 'launch|LAUNCH|HALF_FULL' --test sess_launch_order
     --files 'lhs_sess_rules lhs_sess_row'
   draw.py --add 1 datapath --seed 7 --file-limit 6 --changed-since 7982d83
     --match 'launch|los' --test eng_los_stall_speed --files 'lhs_eng_ctrl'
   draw.py --add 1 datapath --seed 8 --file-limit 6 --changed-since 7982d83
     --match 'launch|LAUNCH' --test regs_launch
     --files 'lhs_regs lhs_regs_* lhs_cmd_queue'
   draw.py --add 1 datapath --seed 8 --file-limit 6 --changed-since 7982d83
     --match 'launch|LAUNCH|HALF_FULL' --test sess_launch_order
     --files 'lhs_sess_rules lhs_sess_row lhs_sess_rec'

m127 (``lhs_regs_tmpl.sv`` 50) and m130 (``lhs_sess_row.sv`` 145) assign
``'0`` to a field of the enum type ``launch_e``, and their copies do not
build, as for m08 to m10. Both moved to ``left.csv``, and m132 and m133 were
drawn for the same files and tests with seed 8.

The following table gives the outcome of each row that builds, from
``python3 dv/mutants/run.py -j 2 --ids m124,m125,m126,m128,m129,m131,m132,m133``,
which ended with ``8 passed, 0 failed``. Each mutant is a deliberate test bug
applied to its own copy of the sources, never to the product.

====  =====  ========  ============================  ============  ========================  ======
Id    Unit   Class     File and line                 Operator      Test                      Result
====  =====  ========  ============================  ============  ========================  ======
m124  eng    control   ``lhs_occ.sv`` 228            arith_swap    occ_los_sweep.s1          killed
m125  eng    control   ``lhs_occ.sv`` 307            cond_invert   occ_los_sweep.s1          killed
m126  eng    datapath  ``lhs_occ.sv`` 145            const_bit     occ_los_sweep.s1          killed
m128  sched  datapath  ``lhs_sched.sv`` 152          stuck_zero    sched_launch.s1           killed
m129  pwr    datapath  ``lhs_pwr_sess.sv`` 276       eq_flip       pwr_los.s1                killed
m131  eng    datapath  ``lhs_eng_ctrl.sv`` 639       eq_flip       eng_los_stall_speed.s1    killed
m132  regs   datapath  ``lhs_cmd_queue.sv`` 222      eq_flip       regs_launch.s1            killed
m133  sess   datapath  ``lhs_sess_row.sv`` 200       ternary_swap  sess_launch_order.s1      killed
====  =====  ========  ============================  ============  ========================  ======

The following table gives what caught each row.

====  =============================================  ===============================================
Id    Change                                         Caught by
====  =============================================  ===============================================
m124  Launch period shortened by the extra length    Assertion ``a_launch_length_i`` of ``lhs_occ``
      instead of lengthened
m125  The launch-period restart applied in every     The clock controller testbench's timing model
      cycle without a restart, and skipped on one    (``apply_o`` in the launch period)
m126  A half-rate pulse in the first cycle of every  The timing model (``capture_half_o`` in the
      LOS window                                     first window cycle)
m128  LOC plain floor of the start cost at 0         The scheduler testbench's offer cost against
                                                     its model
m129  Logic sessions booked as LOC and memory        The token-manager testbench's holding against
      sessions with the command's launch kind        its model
m131  Launch periods marked in LOC sessions and      The engine testbench's at-speed check (a
      not in LOS ones                                full-rate pulse long after the launch edge)
m132  A trigger merged only with a queued command    The register testbench's queue model (a trigger
      of the other launch kind                       entered beside a command of its own kind and
                                                     launch)
m133  Logic sessions sent as LOC and memory          The session-table testbench's record check
      sessions with the command's launch kind
====  =============================================  ===============================================

The table now holds 114 rows and keeps two waivers (m22 and m25).
``follow.py`` finds every row on its line in the final RTL, the equivalent
rows included. The 34 moved rows were not run again alone, but the final
``make mutants`` of ``.ci/run`` passed with every row killed, equivalent or
waived (106 results, 0 failed).

The following table gives the equivalence proofs run again on the final RTL.
Each passed.

======  ====================================================  =========
Row     Proof                                                 Result
======  ====================================================  =========
m13     ``eq_sess_check_m13.ys``                              proved
m42     ``fv_link_serve_stop``, then ``fv_link_m42``          proved
m85     ``fv_mbist_m85``                                      proved
m108    ``fv_eng_m108``                                       proved
m111    ``eq_pwr_solve_m111.ys``, then ABC's ``dprove``      proved
======  ====================================================  =========

The cover task of ``fv_link_m42`` reached its points at steps 11, 11 and 27,
as before. The cover task of ``fv_eng_m108`` was not run again.


21 Draw on the merge count, flush record, TAP lock and sequencer view
=====================================================================

The mend of the merge count moved no row. The TAP register lock moved m49
(``lhs_tap.sv`` 278 to 290) and m55 (117 to 129), and ``follow.py`` carried
both to their new lines with the same text.

Rows m134 to m140 were drawn on the lines changed since ``21c5655``, the last
commit before these changes, with seed 9, ``--file-limit 6`` and the unit test
that each change added or that reaches the changed lines. The draws for
``lhs_cmd_queue`` and ``lhs_eng`` were made twice, once with one datapath row
and once with the class list of the second command below, so the table keeps
three rows of ``lhs_cmd_queue`` and two of ``lhs_eng`` from these draws. The
commands are recorded above the table.

.. code-block:: none

   draw.py --add 1 datapath --seed 9 --file-limit 6 --changed-since 21c5655
     --test regs_merge_many --files 'lhs_cmd_queue'
   draw.py --add 1 control --add 1 datapath --seed 9 --file-limit 6
     --changed-since 21c5655 --test regs_merge_many --files 'lhs_cmd_queue'
   draw.py --add 1 datapath --seed 9 --file-limit 6 --changed-since 21c5655
     --test eng_flush_stale --files 'lhs_eng_record'
   draw.py --add 1 datapath --seed 9 --file-limit 6 --changed-since 21c5655
     --test tap_lock --files 'lhs_tap'
   draw.py --add 1 datapath --seed 9 --file-limit 6 --changed-since 21c5655
     --test eng_abort --files 'lhs_eng'

A control draw on ``lhs_tap`` found no changed control line. The following
table gives the outcome of each new row and of the two moved rows, from
``python3 dv/mutants/run.py -j 3 --ids m49,m55,m134,m135,m136,m137,m138,m139,m140``,
which ended with ``9 passed, 0 failed``. Each mutant is a deliberate test bug
applied to its own copy of the sources, never to the product.

====  =====  ========  ============================  ============  ========================  ======
Id    Unit   Class     File and line                 Operator      Test                      Result
====  =====  ========  ============================  ============  ========================  ======
m49   tap    control   ``lhs_tap.sv`` 290            eq_flip       tap_reg_access.s1         killed
m55   tap    control   ``lhs_tap.sv`` 129            cond_invert   tap_reg_access.s1         killed
m134  regs   datapath  ``lhs_cmd_queue.sv`` 313      arith_swap    regs_merge_many.s1        killed
m135  eng    datapath  ``lhs_eng_record.sv`` 150     ternary_swap  eng_flush_stale.s1        killed
m136  eng    datapath  ``lhs_eng.sv`` 278            eq_flip       eng_abort.s1              killed
m137  regs   control   ``lhs_cmd_queue.sv`` 307      arith_swap    regs_merge_many.s1        killed
m138  regs   datapath  ``lhs_cmd_queue.sv`` 326      stuck_zero    regs_merge_many.s1        killed
m139  tap    datapath  ``lhs_tap.sv`` 70             const_bit     tap_lock.s1               killed
m140  eng    datapath  ``lhs_eng.sv`` 277            eq_flip       eng_abort.s1              killed
====  =====  ========  ============================  ============  ========================  ======

The following table gives what caught each new row.

====  =============================================  ===============================================
Id    Change                                         Caught by
====  =============================================  ===============================================
m134  Pending merges subtracted from TRIG_MERGED     Assertion ``a_merged_step`` of
                                                     ``lhs_cmd_queue``
m135  The flush chain reported only without the      The engine testbench's record check (chain 9
      flush                                          of a failed flush read as 0)
m136  The live flag of the sequencer view set in     Assertion ``a_iso_view_live`` of ``lhs_eng``
      IDLE
m137  The population count of pending merges         The register testbench's TRIG_MERGED against
      subtracting                                    the expiries it counts
m138  TRIG_MERGED held at 0                          The register testbench's TRIG_MERGED against
                                                     the expiries it counts
m139  The register lock set at a TAP reset           Assertion ``a_lock_is_reg_access`` of
                                                     ``lhs_tap``
m140  The held flag of the sequencer view inverted   Assertion ``a_iso_view_held`` of ``lhs_eng``
====  =============================================  ===============================================

The table now holds 121 rows and keeps two waivers (m22 and m25).
