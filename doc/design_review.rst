.. ============================================================================
.. design_review.rst
.. Faults found in the plan, their fixes and tests
.. ============================================================================

######################
Design review findings
######################

1 Findings
==========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a failing case.
The table gives the case, its severity, the fix now in the specification and
the test or run that covers it. A test name refers to a line of a
``tests.list`` file under ``dv/``, and a model to a file under ``dv/murphi/``.
A test named here as failing is listed in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Two commands queued for one partition. The first session ends while the
       record ring is full, the second is admitted into the same session-table
       row and overwrites the first session's results before its record is
       written.
     - high
     - A command is eligible only when its partition's row is idle, which
       needs the previous record accepted by the log and every read returned.
       A row that is not idle never reserves.
     - ``sess_record_hold``, ``log_full``, ``top_ring_full``
   * - 2
     - Two members of a conflict group are offered in consecutive cycles from
       a stale active mask and both are admitted. Two pushed commands for one
       partition race the same way.
     - high
     - The scheduler keeps an in-flight mask from offer to answer.
       Eligibility tests active or in flight, and at most one admission is
       made per cycle.
     - ``sched_groups``, ``sched_groups_slow`` (conflict-group invariant as an assertion and in the testbench model)
   * - 3
     - Memory mask mode with short chains. START overtakes the mask beats and
       the first patterns are masked with the previous session's entries.
     - high
     - START is sent only after the configuration words and every mask beat
       have entered the link.
     - ``sess_basic``, ``sess_ctrl_prio``, ``dma_basic``
   * - 4
     - Budget 800 with 780 held. A commit of a budget of 500 leaves the held
       total above the budget in force with no handshake. After a commit
       raises a base cost, a raise priced as a difference of new prices leaves
       the session holding less than its price.
     - high
     - A commit stops grants and reprices every running session. If the
       repriced total does not fit, the commit runs as a cut and the old
       tables stay in force until it fits. A raise costs
       max(0, cost - held).
     - ``pwr_random`` (random commits that lower the budget and raise base costs, token invariant checked every cycle)
   * - 5
     - An aged command whose start cost exceeds the budget or the ramp step
       reserves forever, so nothing else is granted again. A paused session
       that cannot resume blocks the same way.
     - high
     - Only a command whose start cost fits both the budget in force and the
       ramp step can reserve. Within each grant class a request that fits goes
       ahead of an older one that does not. An unfundable command sets a
       sticky status bit and interrupt.
     - ``sched_unfundable``, ``pwr_reserve``
   * - 6
     - A cut pauses a session whose descriptor is still being fetched. A
       pause that overtakes START either hangs the cut or lets START run an
       unpaid session.
     - high
     - The engine shifts only after a start grant, sent once it reports that
       the partition is isolated. A session paused before its start grant is
       released at once in the session table, and no rate change is sent
       before the start grant.
     - ``sess_pause_start``
   * - 7
     - Prices saturate at 1,023. A session with base 400 is raised from
       divider 6 to 4 for free and runs at 1,600 tokens under a budget of
       1,023.
     - high
     - Prices are computed at full width and never saturated.
     - ``pwr_price`` (largest base, factor and rate), ``pwr_dr7``
   * - 8
     - Software aborts partition 9 as its engine sends DONE, and the engine
       then clamps a partition already returned to service. A central reset
       clamps all 24 partitions, idle ones too.
     - high
     - Engines act on ABORT, SET_RATE and link loss only for a live session
       and otherwise confirm with no effect. The central controller updates
       the held state from every ABORTED and ISO_STATUS message.
     - ``sess_abort_race`` (abort against DONE at offsets of -8 to +8
       cycles), ``sess_link_down`` (central reset with idle partitions), model
       ``lhs_rate.m``, ``top_abort_race``, ``top_reset_central``
   * - 9
     - An engine reset in mid-session returns the partition outputs to their
       reset values, so the partition leaves isolation full of scan data.
     - high
     - The partition sequencer is reset only by the partition power-on reset.
       An engine reset aborts a live session into the held state.
     - ``eng_iso``, ``eng_engine_reset``, ``top_reset_engine``
   * - 10
     - Budget 1,023 with three sessions of 280. The oldest eligible command
       costs 200 and does not fit, younger 40-token commands are never tried,
       and utilization stays at 82 %.
     - high
     - The oldest eligible command that fits is admitted. An aged reservation
       throttles running sessions, newest first, until its cost fits, and
       never pauses them.
     - ``sched_order``, ``targets_utilization``, ``make utilization``
   * - 11
     - A cut decoded at the start of a long capture window takes effect after
       72 partition cycles. The latency budget also left out the wait for a
       free down-FIFO entry.
     - medium
     - Dead cycles are 0 to 7. A pause may be taken in a dead cycle but never
       inside a capture pair. The solve takes at most 6 central cycles, and
       the budget includes the FIFO wait.
     - ``eng_pause_capture`` (pause never inside a pair), ``top_pause_launch``,
       proof ``lhs_occ``, ``targets_cut_latency``
   * - 12
     - A 16-beat read burst into a 4-entry link FIFO stalls the R channel.
       Engines that stall for seeds return to full rate in one cycle, a
       current step outside the ramp.
     - medium
     - A central read buffer of 4 x 16 beats is reserved when each read is
       issued. A stall longer than one shift period pauses the engine, which
       resumes at divider 16 through a resume grant charged to the ramp.
     - ``dma_rate``, the RREADY assertion in ``lhs_dma_buf``, ``eng_stall``, ``eng_stall_window``
   * - 13
     - Random conflict-group masks block almost every queue entry under
       random scan patterns, so 90 % stuck-at coverage of the scheduler
       cannot be reached.
     - medium
     - The scheduler registers its per-partition free state, its fit and age
       checks and its per-entry eligibility before selection, so a candidate
       is an AND of a few flops, and carries test points that act only in
       test mode.
     - ``make grade``

2 Findings of the second review
===============================

A second review worked six further cases through the plan. The table lists
them in the same form.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - A session is raised to divider 4 while it waits 20,000 cycles for its
       quiesce acknowledge. When the acknowledge arrives, the partition goes
       from no current to the divider-4 current at once. Ten sessions
       admitted in ten windows can start shifting in the same window.
     - high
     - Admission books the start cost against the budget only. The start
       grant, which lets an isolated engine begin shifting, is charged to the
       ramp, and no raise is granted before the engine has applied a rate
       change of the session. The ramp is a rolling window: the amounts
       granted in any 272 cycles stay within RAMP_STEP (TOK-20).
     - model ``lhs_rate.m`` (no raise before the start grant is confirmed),
       ``targets_ramp_window``, ``targets_ramp_release`` (sliding 256-cycle
       windows at the ports), ``pwr_ramp``, proof ``lhs_pwr_grant``
   * - 15
     - An engine reset clears the central end of its link asynchronously, so
       flops that feed the session table and the token count can go
       metastable. The same holds between the engine and the partition
       sequencer.
     - high
     - Each link half is reset only by its own domain. The pointers and the
       resynchronization counters survive a reset of one domain alone, and
       the link comes back through a stop-and-go request on Gray counters.
       No clear crosses between the domains: each half clears its counters,
       echoes and pointer on its own clock while it sees the peer held.
       Signals from the engine into the partition sequencer are one-hot
       levels whose reset value is safe, and pass a synchronizer on the
       power-on reset.
     - model ``lhs_link_reset.m``, ``link_fifo`` (reset edges together and
       one cycle apart), ``eng_engine_reset``
   * - 16
     - A low-toggle session is priced at its low-toggle factor, but its flush
       toggles half of all chain inputs, so twelve such flushes together draw
       far more than the budget.
     - high
     - A session is priced with the larger of its own factor and the plain
       factor until the engine reports that the flush and the first load are
       complete.
     - ``pwr_random`` (pricing until UP_LOADED checked against the testbench model), ``targets_flush_price``
   * - 17
     - An engine restarts at divider 16 after a long stall while a raise to
       divider 4 is in flight. If the central side lowers the holding on the
       report, the raise then runs unpaid. If it keeps the holding, the engine
       jumps from divider 16 to 4 in one step.
     - high
     - A long stall is a pause with its own epoch number. The engine rejects
       every rate change of an older epoch and waits for a resume grant of
       the new epoch, which is charged to the ramp. The central side releases
       the holding when the stall is reported.
     - model ``lhs_rate.m`` (stalled engine resumes, engine draws no more
       than it holds), ``eng_stall``, ``eng_stall_raise``,
       ``targets_stall_raise``, ``targets_stall_ramp``
   * - 18
     - A paused session never resumes while smaller commands keep arriving,
       because it is never aged and a request that does not fit blocks
       nothing.
     - medium
     - A paused session that has waited for the programmed bound reserves as
       an aged command does, if its divider-16 cost fits the budget and the
       ramp step.
     - ``targets_resume_bound``
   * - 19
     - Group 0 is {A, B} and group 1 is {A, C}. Sessions on B and C alternate
       so that one of them is always active, and the command for A ages past
       its bound without ever being admitted.
     - medium
     - Once a command is aged, younger commands whose partition shares a
       conflict group with it are ineligible until it is admitted. Aged
       commands whose partition is held or whose cost can never fit are
       exempt.
     - ``sched_groups`` (aged commands block younger group members), ``targets_aged_cgroup``

3 Findings of the protocol models
=================================

The link protocols were checked with two Murphi models before their RTL was
fixed (``make model``). The cases below were found by the models and changed
the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 20
     - A link half leaves its reset state as soon as it sees the peer down.
       When the peer's low pulse is shorter than the half's synchronizer
       period, the half never sees it and the link stays down.
     - high
     - Resynchronization uses Gray-coded request counters and echoes instead
       of levels, so no pulse can be missed.
     - model ``lhs_link_reset.m`` (link comes back up)
   * - 21
     - A side reset during its own resynchronization takes an acknowledge
       left over from its earlier request, comes up, and reads a pointer
       that the peer clears a moment later.
     - high
     - The request counters survive a reset of one side, so an old echo never
       matches a new request. A side that serves a stop stays down until it
       serves the matching go.
     - model ``lhs_link_reset.m`` (no slot read that was not written since
       the clear)
   * - 22
     - A freshly reset side serves a request that is only the reset value of
       its own synchronizer and clears its pointer while the peer reads it.
     - high
     - A side serves no request for two ticks after its reset, until its
       synchronizers hold fresh values.
     - model ``lhs_link_reset.m``
   * - 23
     - A rate change arrives while an earlier one waits for its shift
       boundary, or with an abort or a long stall. Without a rule, one of the
       two is never confirmed or the holding falls before the engine slows.
     - medium
     - The earlier change is confirmed at once with no effect. The holding
       falls only on the confirmation of the newest change sent, in the
       current epoch.
     - model ``lhs_rate.m``
   * - 28
     - A link half's clear arrives from the other domain as a runt pulse when
       one domain leaves reset as the other enters it, and leaves the cleared
       flops at any value. The half then reads a slot that was not written
       since the clear.
     - high
     - No clear crosses between the domains. Each half exports synchronized
       pending and held flags and clears its own counters, echoes and pointer
       on its own clock while it sees the peer held.
     - model ``lhs_link_reset.m`` (cleared flops start undefined), ``link_fifo``

4 Findings of the token manager review
======================================

The token manager was reviewed again after it was rebuilt around shared
pricing units and a rolling ramp window. The table lists the findings in the
same form.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 24
     - A cut pauses a session while its start grant is still unconfirmed. The
       start confirmation then arrives stale and is not counted, the pause
       confirmation is, and after its resume the session never raises and
       runs at divider 16 to its end.
     - medium
     - Every counted confirmation without ``no_effect`` enables the raises of
       the session, since an engine applies no rate change before its start
       grant (TOK-22).
     - ``pwr_confirm``
   * - 25
     - Running sessions report UP_LOADED just before a cut. The solver waits
       for their divider-16 prices, which delays the decision by one cycle
       for each of them plus three and can use up the margin of the cut
       latency target.
     - medium
     - A session whose divider-16 price is not in counts at its holding, so
       the cut is decided at edge 7 and may throttle or pause more (TOK-25,
       TOK-26).
     - ``pwr_cut_edge``
   * - 26
     - A session whose previous price is still in the pricing unit waits up
       to 8 cycles for its new price, not the 5 that were stated.
     - low
     - The longer wait is stated (TOK-22a).
     - none, figure from the pricing pipeline
   * - 27
     - The commit decision drives the load of the prices in force, every
       holding and the handshake in one cycle and might not meet timing.
     - low
     - None yet. Synthesis of ``lhs_core`` with ideal clocks shows no token
       manager endpoint within 100 ps of failing. By the layout estimate the
       latest path of the core, with 121 ps to spare, runs from the tables in
       force to the session registers of the token manager.
     - ``make synth`` (``lhs_core``)

5 Findings of the proofs
========================

The proofs of the token manager (``make formal``) found two departures from
the specification. The table lists them in the same form.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 29
     - A session is paused by a stall right after its start grant. Its resume
       is confirmed with ``no_effect`` set, and a raise is sent in the next
       cycle, although TOK-23 counts no such confirmation.
     - medium
     - A confirmation with ``no_effect`` set leaves the rate change
       unconfirmed.
     - proof ``lhs_pwr_grant`` (``a_raise_confirmed``), ``pwr_confirm``
   * - 30
     - A commit is applied one cycle after the shadow tables change, because
       the counts of stable tables and prices see the change one cycle late.
       Holdings are repriced under the previous shadow tables, and a session
       holds less than its price.
     - medium
     - A commit is decided only on tables and prices that are also unchanged
       in the cycle of the decision (TOK-30).
     - ``pwr_commit_write`` (the unit testbench checks the 7 cycles of TOK-30
       at every commit)

6 Findings of the RTL read-through and the soak test
====================================================

The RTL was read against the interface specification unit by unit, and the
top-level soak test (``top_soak``) ran every feature at once. Each finding
below was shown with a failing case in simulation or worked through the RTL
cycle by cycle. The table lists them in the same form.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 31
     - A partition power-on reset while the sequencer is in QUIESCE or CLAMP.
       The sequencer returns to IDLE while the engine still requests the
       run, so a new quiesce starts and the session ends PASS instead of
       being aborted with INVALID_STATE (PAR-9).
     - high
     - The engine synchronizes the power-on reset and aborts a live session
       with INVALID_STATE in every sequencer state (PAR-28).
     - ``top_por_quiesce``, ``eng_por_quiesce``, ``eng_por_clamp``,
       ``eng_por_start``
   * - 32
     - BUDGET.LEVEL reads the acknowledged level, so it shows the old level
       for as long as a cut is pending.
     - low
     - LEVEL takes the requested level at edge 3 of the request, for a cut
       as for a rise (registers, 4.3.16).
     - ``top_budget_level``, ``pwr_cut``
   * - 33
     - The binary sequencer state crosses into the engine's view through a
       level synchronizer. A power-on reset that strikes while it is sampled
       can tear the code for one cycle (HELD to IDLE read as READY or CLAMP).
     - medium
     - The view takes one more stage and reads the reset code while the
       synchronized power-on reset is seen. The view lags the sequencer by
       three cycles.
     - assertions ``a_iso_view_*`` of ``lhs_eng`` in every engine and
       top-level test, ``eng_por_quiesce``
   * - 34
     - A SEED word written as a session ends starts a prefetch read on the
       last edge before the datapath clock gate closes. The read stays
       pending while the gate is shut, and its credit goes out under the
       tag of the next session, which then holds 513 seed credits. With a
       slow quiesce acknowledge the extra word blocks the down link and the
       session hangs (DP-9, PAR-29).
     - high
     - The gate stays open while a seed read or credit is in flight, and
       credits are counted only for a loaded configuration, so each goes out
       under the tag of the session whose word was read or is dropped
       (DP-9, DP-19). ``a_gate_stops_quiet`` checks that the gate closes
       only with no such pulse pending.
     - ``eng_credit_gate``, ``top_seed_credit``
   * - 35
     - A session with the chain-integrity flush is aborted (by software or a
       read error) within a flush period. The flush select drops at the
       abort edge while the clock controller stops the shift enables one
       edge later, so in that cycle ``chain_in_o`` already shows the previous
       session's last stimulus while a group still shifts (PAR-11, PAR-28).
       Found by ``top_soak``.
     - medium
     - The flush select clears only in the state that stops every enable.
       ``a_chain_in_period`` of ``lhs_eng`` checks that the chain inputs hold
       within a period.
     - ``top_flush_abort``, ``eng_flush_abort``, ``top_soak``

7 Findings of the memory BIST review
====================================

The memory BIST with repair was reviewed before its design by a reviewer who
had the requirements and the whole plan. Each finding below was shown with a
failing case, and the specification (section 11 of the interface
specification) carries every fix.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 36
     - A descriptor of 16 memories is 36 words. Read as one 8-beat burst like
       a logic descriptor, only the header and two entries arrive, and the
       session fails or stays ADMITTED. Read as one burst, 36 beats exceed
       the burst length and can cross 4 KB, and holding the whole descriptor
       for the check costs thousands of flops in the central controller.
     - high
     - The descriptor is read as an 8-beat burst and then in bursts of at
       most 16 beats that never cross 4 KB. Each word is checked as it
       passes to the engine as CONFIG, and START is held until the last
       entry has passed (MBS-5 to MBS-7).
     - ``top_mem_desc``, ``sess_mem_basic``, ``sess_mem_bad_desc``,
       ``dma_mdesc``
   * - 37
     - A ring of 8 records is drained on the completion interrupt. A session
       of 12 memories fills the ring with memory records that raise no
       interrupt, and the whole block stops with no interrupt pending.
     - high
     - Every record written raises RECORD_WRITTEN (MBS-24).
     - ``top_mem_irq_ring``, ``log_memory``
   * - 38
     - An engine that stalls at a memory boundary for a result credit either
       pauses itself, reserves and keeps the token manager busy while
       software leaves the ring full, or restarts at its full divider outside
       the ramp.
     - high
     - Results are queued in the seed memory, so testing never waits. DONE
       releases the tokens when testing ends, and the queued results follow
       under credit (MBS-18, MBS-20, MBS-21).
     - ``top_mem_ring_full``, ``sess_mem_slot``, model
       ``lhs_mem_result.m``
   * - 39
     - Two spare rows, one failing row, spare row 0 faulty. The first pass
       maps the row to spare 0, the verify pass fails in the spare, and a
       repairable memory is reported UNREPAIRABLE on every rerun.
     - high
     - A verify fail in a spare that the new word assigned marks that spare
       bad, and the first pass runs again without it, at most once per
       spare. A faulty spare of the prior repair makes the memory
       UNREPAIRABLE (11.6, step 5).
     - ``top_mem_spares``, ``mbist_spare_new``, the random runs of
       ``bira_spares``
   * - 40
     - Software aborts during the verify pass. The new repair word stays in
       the partition, unverified and reported nowhere. An engine reset at
       the write edge can tear a repair write that only the power-on reset
       clears.
     - high
     - The engine sends every new word up as REPAIR before loading it, and an
       aborted session's record reports it as unverified (MBS-19). The repair
       outputs are registers on the power-on reset, with inputs that the
       engine reset forces low (MBS-3).
     - ``top_mem_repair_abort``, ``eng_mem_reset``, ``sess_mem_abort``,
       ``sess_mem_link_loss``
   * - 41
     - At divider 16 a step of six operations and its idle cycles lasts 24
       cycles, more than the 16 cycles that the cut latency budget gives to
       the boundary wait.
     - medium
     - A rate change is taken once the step's operations have issued and its
       reads are compared. Idle cycles owed do not delay it, so the wait is
       at most 13 cycles with the read data input register (MBS-15).
     - ``top_mem_step_cuts``, ``top_mem_step_cuts_d4``,
       ``top_mem_step_cuts_d16``, ``mbist_pause``,
       ``targets_cut_latency_mem``

8 Findings of the unbounded proofs and the reset tests
======================================================

The unbounded proofs of the token manager units and the top-level reset tests
found the following faults, one in the design and one in the specification.
The table lists them in the same form.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 42
     - A command with a start cost of 0 (a BASE_COST, MODE_FACTOR or
       MEM_BASE_COST entry of 0) is admitted holding nothing. A commit that
       gives it a price leaves its holding at 0, because only sessions that
       hold tokens are repriced, so it shifts outside the held total.
     - high
     - A commit reprices every session that is neither idle nor paused,
       whatever it holds, and the fit test and the wait for shadow prices
       count the same sessions (TOK-28, TOK-30).
     - proof ``lhs_pwr_unb_sess`` (``a_booked_strict``),
       ``pwr_zero_cost``
   * - 43
     - A partition power-on reset during the release sequence at the end of
       a session. PAR-9 aborts a live session with INVALID_STATE and holds
       the partition, while PAR-27 ends a session whose windows are all
       compared with its record and DONE. The design did the latter.
     - low
     - PAR-9 states that a session whose release sequence has started is
       not aborted. The sequencer stays in IDLE and the session ends with
       its record and DONE, as for an ABORT in that phase (PAR-28).
     - ``top_por_release``, ``top_por_ack_wait``

9 Findings of the memory BIST closure review
============================================

A second review of the memory BIST read its RTL, tests and documents after
release 1.0, and the change of the architecture that followed it was reviewed
as section 7 was. Rows 44 to 51 give its findings. Row 52 was found by
reasoning while row 46 was built. The specification carries every fix.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 44
     - ``mem_rdata_i`` goes straight from the partition port into the compare
       of ``lhs_mbist_cmp``, so the partition's read path and the compare
       share one engine cycle.
     - medium
     - The read data is registered at the engine input. The latency of a
       memory still counts from the read to the port, and the wait for a rate
       point grows to 13 cycles (MBS-2, MBS-15).
     - ``mbist_latency1``, ``mbist_latency4``, ``top_mem_step_cuts``,
       ``top_mem_step_cuts_d4``, ``top_mem_step_cuts_d16``,
       ``targets_cut_latency_mem``
   * - 45
     - A new repair word is written once its REPAIR message is in the up
       FIFO. An engine reset before the central side reads the message leaves
       a loaded word that no record reports.
     - high
     - The word is written only once the FIFO's writer sees the message's
       entry freed (MBS-19). The scoreboard no longer accepts a loaded word
       missing from the record.
     - ``eng_mem_repair_hold``, ``top_mem_repair_race_reset``,
       ``top_mem_repair_race_reset_d16``, ``top_mem_repair_race_abort``,
       ``top_mem_repair_race_abort_d16``, assertion ``a_new_word_after_read``
   * - 46
     - The repair port registers are cleared only by the power-on reset, but
       their inputs fall with the asynchronous engine reset. A reset asserted
       just before the write edge changes the inputs inside the setup window,
       and the partition can load a torn word (review row MB9).
     - high
     - The engine reset reaches the repair path through a copy synchronized
       on assertion and release, and the port registers sit on the ungated
       clock (PAR-8a, MBS-3). The crossing is listed in section 12 of the
       physical design document.
     - ``eng_rep_reset``, assertion ``a_repair_inputs_at_edges``,
       ``top_mem_repair_race_reset``, ``top_mem_repair_race_reset_d16``
   * - 47
     - A central reset during a verify pass loses the session row. The engine
       reports only that the partition is held, and software returns it to
       service on an unverified repair word (review row MB8).
     - medium
     - The engine keeps an unverified-repair flag in the power-on domain and
       sends it on every ISO_STATUS. UNVERIFIED keeps it per partition with
       the interrupt cause UNVERIFIED_REPAIR (PAR-25a, SES-11, REG-9a).
     - ``eng_unverified_abort_before``, ``eng_unverified_abort_verify``,
       ``eng_unverified_abort_after``, ``eng_unverified_link_before``,
       ``eng_unverified_link_verify``, ``eng_unverified_link_after``,
       ``eng_unverified_engine``, ``eng_unverified_por``,
       ``sess_unverified``, ``regs_unverified``, ``top_mem_unverified``
   * - 48
     - Four memories and a full ring. Memory 1 is REPAIRED with a new word,
       memory 2 sends its own word, which replaces the first as the row's
       word, and an engine reset strikes memory 2's verify pass. The record
       names the second word, and memory 1 has no record (review row MB7).
     - medium
     - A memory whose verify pass has ended holds its prior word or its
       verified new word, so only the memory in its verify pass can hold an
       unverified word, which the record reports. The scoreboard checks this
       rule on the collar's words after every memory session.
     - ``top_mem_repair_queued``
   * - 49
     - A prior repair word with two valid row entries on one row, or two
       valid IO entries on one bit, is accepted and loaded.
     - low
     - Such a word is BAD_DESCRIPTOR, checked as the entry streams, before
       the partition is touched (MBS-6).
     - ``sess_mem_bad_desc``, ``top_mem_prior_pairs``, ``top_mem_desc``,
       ``mbist_model_desc``
   * - 50
     - The reservation target, the budget in force less the reserved cost,
       wraps for one cycle after a commit or a cut lowers the budget, and the
       solver throttles toward a target above the budget.
     - medium
     - The target is computed one bit wider, and a reservation whose cost no
       longer fits throttles nothing in that cycle (TOK-27).
     - ``pwr_reserve_lower``, assertion ``a_reserve_target_fits``, proof
       ``lhs_pwr_deep_budget``
   * - 51
     - A link falls while the last memory record of a session waits behind a
       full ring. Only the session row's unit test covered the outcome.
     - low
     - No change of the design (MBS-21). Top-level tests were added.
     - ``top_mem_fall_central``, ``top_mem_fall_engine``,
       ``sess_mem_late_link_loss``
   * - 52
     - The first form of the fix of row 46 took the memory BIST unit's write
       into a request stage and wrote it one edge later. A reset asserted
       just before the capture edge can tear the word in that stage, and the
       port writes it before the synchronized reset has fallen.
     - high
     - The strobe waits two more stages and the write is made only if the
       synchronized reset, which by then has sampled the edge after the
       capture, is still high. The unit waits until the port is idle (MBS-3,
       section 12 of the physical design document).
     - ``eng_rep_reset``, ``top_mem_repair_race_reset``,
       ``top_mem_repair_race_reset_d16``, assertion
       ``a_repair_one_at_a_time``. A simulation has no setup window, so the
       torn capture itself is shown by the reasoning of the physical design
       document only.

10 Findings of the launch-off-shift review
==========================================

A review of the launch-off-shift patterns read the requirements and the whole
architecture before their RTL was written. Rows 53 and 54 give its findings.
The specification carries both fixes.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 53
     - LOS at divider 4, ORDER FULL_HALF, a window every pattern and the
       expected signatures slow. The last response bit of a pattern leaves at
       the next launch edge, so a full signature buffer stalls the engine
       inside the capture window. The capture then waits out the stall and a
       restart at divider 16, is no longer at speed, and delay faults go
       unseen (review row LS1).
     - medium
     - In LOS every stall (full signature buffer, missing seed) and the
       restart after a long stall are taken only after the last capture
       pulse of a window, before the next load (PAR-35). No rate point lies
       between a launch edge and the last capture pulse (PAR-34).
     - ``top_los_stall_expected``, ``top_los_stall_seed``,
       ``eng_los_stall_speed``, assertions ``a_stall_at_boundary`` and
       ``a_launch_capture_ready``, proof ``lhs_occ_ports``
   * - 54
     - A periodic memory template has the launch bit set, which a memory
       session ignores, and a queued memory command of the same partition
       has it clear. The trigger does not merge and a second memory session
       runs (review row LS2).
     - medium
     - A memory command or template stores the launch bit as 0, so the merge
       rule compares equal values (REG-10, REG-15, TEMPLATE_CMD).
     - ``top_los_mem_template``, ``regs_launch``, assertion
       ``a_memory_launch_loc``

11 Findings of the record, counter and crossing checks
======================================================

A check of the record fields, the register counters and the clock-domain
crossings against the specification found the faults below in the RTL. Each
is fixed in the RTL, and each test named was seen to fail on the RTL before
its fix, except where the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 55
     - A logic session with the flush on a partition with chain 20 broken
       reports FLUSH_CHAIN 20. The next two sessions on that partition run no
       flush and pass, and their records still read FLUSH_CHAIN 20, because
       the flush check keeps its result until the next flush starts.
     - low
     - The record takes the flush chain only when the session ran the flush,
       and reads 0 otherwise (section 9.7). The assertion
       ``a_flush_chain_failed`` of ``lhs_eng_record`` holds the chain at 0
       whenever the flush did not run or passed.
     - ``top_flush_stale``, ``eng_flush_stale``, and the scoreboard's check
       of FLUSH_PASS and FLUSH_CHAIN in every logic record
   * - 56
     - Four periodic timers at PERIOD 1 with CTRL.ENABLE 0. Their triggers
       stay pending, so several partitions fold an expiry into a pending
       trigger at one edge, and TRIG_MERGED counts at most one of them. Of
       296 expiries, 4 enter the queue, 160 are counted as merged and 132 are
       counted nowhere.
     - low
     - The command queue registers one merge flag per partition and adds
       their population count to TRIG_MERGED in the next cycle, with the
       queue merge, saturating at 0xFFFF (REG-15).
     - ``top_trig_merged``, ``regs_merge_many``, assertions
       ``a_trigger_outcome``, ``a_merged_step`` and ``a_merged_no_wrap``
   * - 57
     - The TAP register lock crossed into the central domain as a decode of
       the five instruction-register flops. At Update-IR from SIB_SELECT
       (0x09) to a bypass code, or at a TAP reset from bypass code 0x18, the
       decode can pulse high while the bits settle, the synchronizer can take
       the pulse, and an APB access in the next cycles (a CMD_PUSH, a COMMIT)
       completes with PSLVERR and no effect. The engine's view of the
       partition sequencer sampled two decodes of the sequencer state (held
       and live) in the same way, and a power-on reset that strikes while
       they settle can show a held or live partition that is neither.
     - medium
     - The lock is a flop on ``tck_i`` loaded at Update-IR with the decode of
       the shift register and cleared by the TAP reset (TAP-6). The engine
       samples only the sequencer's state and flag flops and decodes held
       and live after the synchronizer. ``make lint`` refuses, in every
       build, a synchronizer input driven by anything but a flop, a pin or a
       constant (physical design document, section 3).
     - The synchronizer input check of ``make lint``, which fails on the RTL
       before the fix. ``tap_lock`` and assertions ``a_lock_is_reg_access``,
       ``a_iso_view_held`` and ``a_iso_view_live``. A simulation without
       delays cannot show the pulse, so ``tap_lock`` passes on the RTL
       before the fix too.
