.. ============================================================================
.. verification.rst
.. Top-level test plan
.. ============================================================================

###############################################
Lahnstein-LBIST top-level verification
###############################################

1 Testbench
===========

The top-level testbench (``dv/top``) drives ``lhs_top`` only through its ports
and checks it against one transaction-level reference model written from the
interface specification. It is built from plain SystemVerilog classes and runs
in the simulator and in Verilator from one file list, ``dv/top/files.f``. A test
is chosen with the plusarg ``+TEST=name`` and the model's tables with
``+MODEL_SEED=n``.

The following table lists the parts of the testbench.

========================  ======================================================
Part                      Function
========================  ======================================================
``lhs_apb_driver``        APB4 transfers, with the wait-state count of each
                          transfer checked
``lhs_axi_mem``           Sparse memory behind the AXI4 port. Random latency,
                          random ready on every channel, out-of-order read
                          return across IDs and error responses by address
                          range
``lhs_pwr_model``         Power controller, four-phase budget request and
                          acknowledge with raises and cuts
``lhs_ras_sink``          RAS report sink with random back-pressure
``lhs_tap_driver``        Bit-level TMS and TDI, TDO sampled on the rising edge
``lhs_rbb_link``          Hands TCK, TMS, TDI and TRST to OpenOCD through a
                          remote bitbang server in ``tb.sv``, built on the
                          DPI-C socket functions of the TAP unit testbench
``lhs_part_model``        One per partition. 256 chains of the programmed length
                          that shift on their group's enable while scan enable
                          is high and capture on either capture enable. Answers
                          quiesce requests after a random delay, never, or after
                          the timeout. Counts chain-input toggles and books
                          every pause by where it landed. Checks the launch
                          period and the at-speed captures of LOS sessions
                          (section 9.1)
``lhs_part_func``         Capture function, X sources and delay faults of each
                          partition, shared by the partition models and the
                          reference model
``lhs_ref_model``         Session model: stimulus, chain loads, capture,
                          masking, compaction, MISR, windows, flush and prices,
                          for LOC and LOS patterns
``lhs_scoreboard``        Checks every record in the ring and every chain load
                          against the model
``lhs_env``               Resets, software (register programming, queue pushes,
                          ring service) and the port monitors
========================  ======================================================

2 Checks
========

2.1 Reference model
-------------------

The model runs each session on its own copy of the chains, following the
equations of the datapath section (DP-1 to DP-18). It shifts the stimulus of
every pattern in, applies the capture pairs in the programmed order through the
partition's capture function, and unloads the responses through the mask and
the compactor into the MISR. It gives the chain contents at every capture, the
signature of every window, the final signature and the flush result. The
expected signatures that the design compares are written into memory from the
model, so a passing record is itself a check. Token prices follow TOK-1 to
TOK-3, with the factor row of the session's launch kind. Section 9.1 gives
what changes for LOS sessions.

Each partition's capture function is an XOR of a cell, its neighbour in the same
chain, the same cell of the previous chain and a constant, with one AND term.
Chains of odd-numbered groups belong to the half-rate domain and the others to
the full-rate domain. Three cells of each partition are X sources. An X spreads
only along its own chain, and sessions with X sources use memory masks that
cover the X chains. The model reports a test set-up error if an X would reach
the compactor. A partition model can also hold one chain output at 0, which
fails the flush (PAR-17) and changes the signature as the model predicts.

Two parts of the model are checked against other formulations in
``top_model_selftest``. The register structure of DP-1 is checked through the
sequence of one stage of each register: Berlekamp-Massey must find the
``*_POLY`` constant of the table (or its reciprocal) with degree N. The
block-level session run, which writes each load and reads each unload as whole
vectors, is checked against a run that shifts the same stimulus cell by cell
through a partition model's chains.

2.2 Monitors
------------

The following table lists the checks made at the ports in every test, with the
rules each one checks.

================================  ===================================================================
Rules                             Check
================================  ===================================================================
RST-1, REG-2, MEM-24              No PREADY, AXI valid or ready, RAS valid, interrupt or fault while
                                  ``rst_ni`` is low
REG-1, REG-2                      Exactly one wait state in every APB transfer, two in a transfer
                                  whose setup cycle is the first cycle after ``rst_ni`` rises
MEM-3, MEM-7, MEM-8, MEM-18,      AXI valid held and payload stable until ready, INCR bursts of
section 6.7                       8-byte beats, no 4 KB crossing, at most four reads outstanding,
                                  read IDs unique while outstanding, fixed attributes, RREADY and
                                  BREADY high, R never stalled
MEM-17                            RAS report held stable until accepted
PAR-3, PAR-8, PAR-9               Shift or capture only while the quiesce request and acknowledge are
                                  high, the clamp is on and the partition reset is low. Enables low
                                  in engine and power-on reset, sequencer outputs low in power-on
                                  reset
PAR-3, PAR-5, PAR-6               Clamp after the acknowledge, release in reverse order
PAR-9 to PAR-13, section 9.2      Every group shifts once per period at ``floor(g x d / 16)``, chain
                                  inputs stable within a period, divider 4 to 16, no scan enable
                                  with a capture enable. A LOS launch period is checked by PAR-32
                                  instead
PAR-32                            All 16 shift enables high together only in the last cycle of the
                                  last shift period of a load of a LOS session, and that period
                                  never staggered. Scan enable high through the launch period, which
                                  lasts ``d + dead_before`` cycles in a session at its target
                                  divider with no budget fall, commit or reservation since its
                                  start, and at least the target divider plus ``dead_before`` cycles
                                  in any other
PAR-33                            In a LOS session every capture pulse exactly one (full-rate) or two
                                  (half-rate) partition cycles after the launch edge, with scan
                                  enable low since that edge
TOK-22                            Between back-to-back shift periods the divider stays, falls by one
                                  step or returns to 16, and it is never below the command's target
TOK-9                             Members of a conflict group never run together (quiesce request to
                                  reset pulse)
TOK-5, TOK-7, cut-latency target  Cost drawn at the partition ports, priced at a divider never below
                                  the true one, at or below the acknowledged budget, and at or below
                                  a cut's budget 80 partition cycles after the cut request (64
                                  cycles and 16 for the measurement)
TOK-5                             HELD_TOTAL at or below BUDGET.ACKED, and ACKED equal to the level's
                                  budget
TOK-20                            Cost at the ports, at the dividers shifted at, rises by at most
                                  RAMP_STEP within any 256 cycles (every test)
TOK-6, TOK-8 (two tests)          Acknowledge of a rise first sampled high 4 edges after the request
                                  is first sampled high, and first sampled low 3 edges after the
                                  request is first sampled low
RST-1                             ``pwr_ack_o`` sampled low from the fourth edge of a central reset,
                                  and from the first in top_reset_pwr_req. A request still high when
                                  the reset ends is timed as a new request
PAR-12, PAR-14, PAR-15, PAR-20    A stretched gap between shift periods of one load, before the
                                  first pulse of a window, between its pairs or after its last pulse
                                  is booked as a pause, by the load, unload or window part it landed
                                  in
\-                                A watchdog of central cycles (``+WATCHDOG``)
================================  ===================================================================

2.3 Record checks
-----------------

Software in the testbench reads every record from the ring between RING_TAIL and
RING_HEAD and advances RING_TAIL (MEM-10 to MEM-12). The scoreboard matches each
record to the oldest outstanding session of its partition. The following table
lists what it compares for a session that runs to its end.

================================  ===================================================================
Rules                             Check
================================  ===================================================================
Section 6.4, section 9.7, SES-2   Status, pass bit, patterns, flush fields, windows, first failing
                                  window, signature, tag
Section 9.7, TOK-27               Cycles within the bounds of the shift periods at dividers 4 and 16,
                                  no throttles without a cut, a stall or a possible reservation
                                  (a command queued WAIT_BOUND cycles, or a session that has not
                                  shifted for WAIT_BOUND cycles, while the session was outstanding)
PAR-11, DP-5 to DP-8              Chain contents at the first capture pulse of every window against
                                  the model's loads
PAR-12, PAR-16, PAR-18            Shift periods per session, none cut short
PAR-14, PAR-15                    Capture pulses and dead cycles of every window
PAR-3, PAR-5                      Clamp 3 edges after the acknowledge is first sampled, scan at least
                                  4 edges later, reset pulse of 16 cycles, clamp and request 4 cycles
                                  apart on release
MEM-2, MEM-3                      Every word of the program read exactly once
Section 6.6, MEM-16, MEM-22       One RAS_SESSION report with the severity of its status for every
                                  record that did not pass, one RAS_RECORD_LOST report for every lost
                                  record
SES-18, section 7.6               Zero engine fields in a record whose status is neither PASS nor
                                  FAIL
Section 7.6                       LAUNCH equal to the command's launch kind, 0 for a memory command,
                                  for every status
PAR-33                            Pulses of every LOS window exactly those of ORDER, and the next
                                  shift at least ``dead_after`` + 5 cycles after the last pulse
================================  ===================================================================

3 Tests
=======

Every test is a line of ``dv/top/tests.list`` and runs on the seeds listed
there. A test prints TEST PASSED only when it made at least one check and found
no error.

The following table lists the tests.

======================  ===================================================================  ==========================
Test                    Stimulus and checks                                                  Rules
======================  ===================================================================  ==========================
top_model_selftest      The model's block-level session run against a cell-by-cell shift     DP-1, DP-2, DP-5 to
                        through a partition model's chains (loads, windows, signature),      DP-8, DP-12 to DP-18,
                        register sequences against their polynomials, prices against the     TOK-1
                        formula in real arithmetic
top_regs                Reset values at power-up, refused accesses (unmapped, RO writes,     REG-4 to REG-7, REG-9 to
                        bad pushes, ABORT and RELEASE of partition 24 or more), byte         REG-11, REG-18, REG-21
                        strobes, sixteen pushes and a refused seventeenth, cancels, a
                        shadow write and its commit
top_tap_idcode          IDCODE after Test-Logic-Reset by TMS and by ``trst_ni``, IR          TAP-1 to TAP-10, TAP-12,
                        capture, BYPASS, an unlisted code, a register read through           TAP-14
                        REG_ACCESS with APB locked, lock release, SIB chain length
top_plain_smoke         One plain session end to end: push, admission, fetch, quiesce,       REG-7, REG-8, REG-10,
                        patterns, record, interrupt and its clear, HELD_TOTAL against the    SES-2, TOK-4, TAP-12,
                        price at the divider that PART_STATUS shows, then the engine's       TAP-13, section 9.9
                        debug segment through its SIB (MISR equal to the signature)
top_plain_cases_short   Chain lengths 1 and 2 (``+CASES=0``), 1 to 64 patterns, dividers 4   Records, signatures,
                        to 16, every capture order, one session at a time                    PAR-14, TOK-22
top_plain_cases_long    Chain lengths 17 (1 to 20 patterns) and 256 (1 or 2 patterns) with   Records, signatures,
                        ``+CASES=1``, dividers 4 to 16, every capture order                  PAR-14, TOK-22
top_plain_long          Chain length 1,024                                                   Records, signatures
top_multi_random        Twelve random sessions on distinct partitions under random AXI,      Records, tokens
                        RAS and queue traffic
top_reset_central       Central reset with sessions live, ID read in the first cycle after   RST-1, RST-2, REG-2,
                        it (executed at the third edge), RREADY and BREADY low until the     REG-21, SES-17, SES-21,
                        internal reset is released and high from the third edge, every       PAR-6, MEM-8, MEM-18
                        register at its reset value, held and idle partitions, RELEASE,
                        then a new session on the partition
top_reset_engine        Engine reset in mid-shift, sequencer outputs unchanged, record       RST-3, PAR-8, SES-16,
                        with ENGINE_RESET and its RAS report, held, RELEASE, new session     SES-17
top_reset_por           Partition power-on reset with the engine reset in mid-shift,         RST-4, PAR-9
                        sequencer idle at once, record ENGINE_RESET, new session
top_reset_tap           TAP reset in mid-traffic, IDCODE at once, sessions unaffected        RST-5, TAP-1
top_budget_cuts         Eight sessions under random raises and cuts, level 0 below every     TOK-5 to TOK-8, TOK-25,
                        session's price at divider 16, and the acknowledge timing            cut-latency target
top_pwr_handshake       Sixteen random levels with no session: acknowledge timing of rises   TOK-5, TOK-6, TOK-8
                        and cuts, BUDGET readback
top_utilization         At least six eligible commands kept waiting on fourteen partitions,  Utilization target
                        HELD_TOTAL averaged against the acknowledged budget over
                        ``+WINDOW`` central cycles (200,000 by default, 20,000 in the list)
top_xmask               Memory masks with X sources, short chains and slow reads             X-masking
top_reseed              Per-pattern reseeding with and without PRPG masks, slow reads        Reseeding
top_low_toggle          Each low-toggle weight, toggle rate measured at the chain inputs     Low-toggle target
top_flush               Passing flush, then a flush with a broken chain                      Flush
top_fail_window         A corrupted expected signature gives FAIL and its window             Windows
top_axi_error           SLVERR on one session's seeds, the other session unaffected          AXI errors
top_quiesce_timeout     No quiesce acknowledge                                               Quiesce timeout
top_quiesce_late        Acknowledge after the timeout                                        Quiesce timeout
top_ring_full           Four sessions on one partition into a two-record ring, drained       Record ring
                        late
top_sw_abort            Software abort in mid-session, then RELEASE                          Abort, release
top_cgroup              Ten sessions with two conflict groups                                TOK-9
top_bad_desc            Fifteen descriptors that each fail one check of section 7.3, and a   SES-8, SES-18, MEM-21
                        DECERR on a descriptor beat: records BAD_DESCRIPTOR and AXI_ERROR
                        with zero engine fields, no partition quiesced
top_abort_race          Software aborts timed around the last unload of six sessions: one    SES-12, SES-13, SES-15,
                        record each, PASS with the partition free or SOFTWARE_ABORT with     SES-17
                        it held, then RELEASE
top_commit              Three commits in mid-traffic that double or halve every base cost    TOK-28 to TOK-30,
                        and change the level budget, HELD_TOTAL against BUDGET.ACKED         REG-18
top_all_engines         Every engine at once, chains of 1 to 4 cells, per-pattern            DP-9, DP-10, PAR-22,
                        reseeding with and without PRPG masks, slow reads                    MEM-5, MEM-8
top_record_lost         SLVERR on the writes to one ring slot: the record in the failed      MEM-11, MEM-22
                        write is checked, RECORD_LOST and its RAS report, later records
                        unaffected
top_reset_phases        Engine resets at random points of a session: ENGINE_RESET with       RST-3, PAR-8, SES-16,
                        the partition held once its sequencer left IDLE, or the normal       SES-17
                        record, then RELEASE and a new session. One reset is placed
                        inside a capture window after its first pulse, and the next
                        session must see only its own windows
top_ramp                Six sessions with RAMP_STEP 30, cost at the ports never rising by    TOK-20, TOK-21
                        more than RAMP_STEP within any 256 cycles
top_periodic            A periodic timer with a period shorter than its session, stopped     REG-13 to REG-15
                        mid-period: records plus merged triggers equal the expiries, every
                        record against the model
top_unfundable          A command whose start cost exceeds the ramp step, aged, with six     TOK-14, TOK-15, REG-11
                        others that complete, then cancelled
top_all_masked          Memory masks with two all-ones entries over X sources, a mask PRPG   DP-12, DP-13, DP-17,
                        with an all-ones MASK_SEED, all-ones reseeded mask seeds, and a      all-masked corner case
                        session masked in every unload. The model must count the intended
                        all-masked unloads
top_pause_launch        400 patterns of three cells at divider 16 with FULL_HALF windows.    PAR-19, PAR-20, pause on
                        60 cuts to level 0, each timed from a load start and steered by      the launch pulse corner
                        where the previous pause landed, so pauses arrive around the         case
                        full-rate pair. Pauses taken after its capture pulse, and landings
                        on both sides of it, are required
top_cut_oldest          Four sessions, a cut below the divider-16 price of the oldest. No    TOK-7, TOK-17, TOK-25,
                        partition shifts or captures at the acknowledge, HELD_TOTAL read     cut below one session's
                        above the budget before it and within it after, the oldest paused    slowest cost corner case
                        with no tokens while a younger one that fits resumes, a pause seen
                        at every partition, every session passes once the budget returns
top_pause_random        Sixteen rounds of eight random sessions under repeated cuts, some    PAR-20, signature
                        aimed at the end of a load. Pauses counted in the first load,        invariant
                        overlapped loads and unloads, the final unload, windows and the
                        flush. The first load, the final unload and windows must each
                        take one
top_toggle_rate         Chain length 64, eight patterns, every toggle mode with and          DP-5, DP-7, low-toggle
                        without reseeding, one session per partition. Toggles counted at     target
                        the ports over the whole session equal the model's count, and
                        weight 1/4 is at most 25 %
top_openocd             OpenOCD over remote bitbang (``jtag_rbb.c`` of the TAP unit          TAP-1, TAP-7, TAP-8,
                        testbench): IDCODE, CGROUP[0] written and read back through          TAP-12, TAP-13, section
                        REG_ACCESS, engine 0's debug segment through SIB 0 after a           9.9
                        session. Fails when OpenOCD is missing or does not connect
top_tap_error           REG_ACCESS accesses that APB refuses (unmapped read and write,       TAP-8, REG-4, REG-20
                        write to ID, push to a full queue), each followed by a normal
                        access. ERROR set with VALID, clear after the next access and
                        while it starts, refused accesses without effect
top_debug_prpg          Debug segment after a plain session with and without reseeding.      Section 9.9, PAR-30
                        PRPG field against the model's PRPG after the last load step, MISR
                        against the signature
top_reset_pwr_req       Central resets with the budget request held: before its              RST-1, RST-2, REG-2,
                        acknowledge, acknowledged, raised in the reset, and a cut pending    TOK-5
                        with a session live. ID read in the first cycle after each reset,
                        acknowledge low at every edge of the reset and high within 12
                        edges after it, BUDGET.LEVEL the held level, partition held, a new
                        session afterwards. The power-controller model's own request, reset
                        between its acknowledge and its fall, held until the acknowledge
                        rises again
top_por_quiesce         Partition 5's power-on reset pulsed alone in QUIESCE with no         RST-4, PAR-6, PAR-9,
                        acknowledge, in CLAMP, in READY before the first shift and while     PAR-28, SES-11, SES-17,
                        shifting, with a session of partition 9 shifting meanwhile. Every    SES-23, REG-8, section
                        sequencing output and enable low in every cycle of the pulse, HELD   6.6
                        within 16 partition cycles after it (a bound of the test), record
                        INVALID_STATE with zero engine fields, SESSION_DONE and
                        SESSION_FAIL, FAULT_STATUS with INVALID_STATE alone, ``irq_o`` and
                        ``fault_o``, PART_STATUS and HELD, the release order, partition
                        9's record, then a new session on partition 5
top_por_release         Partition 5's power-on reset pulsed in each step of the release      RST-4, PAR-5, PAR-9,
                        sequence (reset high, after the reset falls, after the clamp         PAR-27, SES-11, SES-17
                        falls) and in ACK_WAIT at the end of the session with the
                        acknowledge held, with partition 9 shifting meanwhile. Every output
                        low during the pulse, the sequencer left idle, the record and DONE
                        as the model gives (PASS), no fault, PART_STATUS and HELD clear,
                        then a new session on partition 5
top_por_ack_wait        Partition 5 released with its acknowledge held, so a new session     PAR-2, PAR-6, PAR-9,
                        waits in ACK_WAIT with its request low (PART_STATUS ISO 8, row       RST-4, SES-11, SES-17
                        STARTING). A power-on reset 2,000 cycles later gives the checks of
                        ``top_por_quiesce``
top_seed_credit         Eight rounds on partition 7, each a reseeded session of 520          MEM-5, DP-9 to DP-11,
                        patterns aborted by software within 47 cycles of its first seed      SES-13, PAR-29, review
                        read or while shifting, then a RELEASE and a second session of 520   row 34
                        patterns whose acknowledge comes 3,500 to 4,000 cycles late.
                        Exactly 513 seed words read when its clamp rises, every load equal
                        to the model, every word read once, record PASS
top_budget_level        Three sessions at divider 4 whose divider-16 prices exceed level     TOK-5 to TOK-7, REG-1,
                        1. A level on ``pwr_level_i`` with no request, then cuts to levels   section 4.3.16
                        1 and 0, a rise to 3, a cut to 1 and a rise to 7, each raised as
                        soon as the handshake allows. BUDGET and STATUS read back to back
                        through each request, with edges counted as in TOK-6. LEVEL and
                        IN_FORCE read new when executed at edge 4 or later, ACKED from the
                        first edge that samples ``pwr_ack_o`` high, CUT_ACTIVE set while
                        the cut is pending, and reads required while each cut is pending
top_soak                A long random run of every feature at once, in epochs                Every rule of the
                        (section 3.1)                                                        checks above, RST-2 to
                                                                                             RST-5, REG-7 to REG-18,
                                                                                             SES-8 to SES-22, TAP-7,
                                                                                             TAP-10
top_flush_abort         Six software aborts, each in a random period of the flush of a       PAR-11, PAR-28, SES-13
                        session of 100 cells: no chain input changes within a period up to
                        the edge that stops the enables, record SOFTWARE_ABORT, partition
                        held, RELEASE
top_flush_stale         Four rounds on random partitions, each a flush with one broken       Section 9.7, section 6.4
                        chain (20, 200 and two random chains), two sessions without the
                        flush and a passing flush. Every record as the model gives, the
                        sessions without the flush with FLUSH_RUN, FLUSH_PASS and
                        FLUSH_CHAIN 0
top_trig_merged         Periodic timers at PERIOD 1 and 2 on up to eight partitions with     REG-13 to REG-16
                        CTRL.ENABLE 0, with queued commands of both kinds, a full queue
                        and a run long enough to saturate TRIG_MERGED. A bus monitor
                        counts the expiries from the edge at which each PERIOD write
                        executes. Entries added, TRIG_MERGED and TRIG_DROPPED add up to
                        the expiries, drops only with the queue full, TRIG_MERGED ending
                        at 0xFFFF
======================  ===================================================================  ==========================

The memory BIST tests are listed in section 8.2 and the LOS tests in
section 9.2.

In ``top_por_quiesce`` and ``top_por_release`` the wait before each pulse is
counted from the partition clock edge that enters the sequencer state, and
the pins are checked just before the pulse starts. The pulse lands 1 to 3
cycles into CLAMP, UNCLAMP and UNQUIESCE and 1 to 15 cycles into RESET.

3.1 Soak test
-------------

The soak test (``lhs_tb_soak.svh``) drives the top as a chip's software, power
controller and debugger would, with every feature of the other tests mixed at
random. Its seed is the simulator's (``+seed``), and ``+SOAK_CYCLES`` sets the
length of the stimulus in central cycles (100,000 in the list). Each run picks 8
to 14 partitions whose clocks run, random cost and budget tables, and then runs
epochs of 10,000 to 30,000 central cycles. In an epoch the following threads run
together.

==================  ===============================================================
Thread              Stimulus
==================  ===============================================================
Launcher            Up to 4 to 10 sessions outstanding, on random free partitions,
                    with random descriptors (chains of 1 to 300 cells, every mode,
                    mask source, capture order and dead-cycle count, reseeding,
                    flush with and without a broken chain, X sources, a corrupted
                    window, LOC or LOS), a second session queued behind a running
                    one, bad descriptors (LOS with ORDER HALF_FULL among them),
                    read errors on a descriptor, seed, mask or expected word,
                    partitions that never or only late acknowledge their quiesce
                    request, and pushes that must be refused
Power controller    Requests at random times: level 0 (below most prices at
                    divider 16) two times in five, the others raises and cuts
Software            Ring service, sometimes held for up to 15,000 cycles so that
                    the ring fills, record write errors on ring slots, and reads
                    of ACTIVE, QUEUE_STATUS and IRQ_STATUS
Disturber           Software aborts, engine resets, engine and power-on resets
                    together and the power-on reset alone, each on a partition
                    with one session at a random point of it, and engine resets
                    of idle partitions
Committer           New base costs, mode factors of both launch kinds, level
                    budgets, cap and ramp step, committed in mid-traffic
Debugger            REG_ACCESS traffic through the TAP with APB locked out, and a
                    TAP reset with a write in flight
Periodic timer      In some epochs one partition runs a LOC or LOS template from
                    its timer for one to four periods
==================  ===============================================================

An epoch ends quiet or with a central reset in mid-traffic. A quiet end
restores the top budget, drains every record and checks the sticky causes of
IRQ_STATUS and FAULT_STATUS exactly against the records, errors and resets of
the epoch, ``irq_o`` and ``fault_o``, the RAS reports, RING_HEAD, ACTIVE and
HELD, and the periodic count (records, merged and dropped triggers equal the
expiries). A central reset checks the first access after it and every reset
value, drops the outstanding sessions from the scoreboard, and requires HELD
to show every partition that was in its quiesce wait or between clamp and reset
pulse at the reset, and no partition that had nothing outstanding. After every
record that did not end normally the partition is checked held or idle as its
session's state at the abort or reset requires, and held partitions are
released. Every record, signature, chain load and port check of section 2
applies throughout.

3.2 Soak results
----------------

``make test TESTS='top_soak|top_flush_abort'`` was run in the simulator on the
seeds of the list, two runs at a time, with ``+SOAK_CYCLES=100000``. The four
soak runs took 89 to 178 s of wall-clock time each on a shared machine. All
four pass. The following table gives the feature mix that each seed reached.

===========================  ==============  ==============  ==============  =============
Feature                      Seed 1          Seed 2          Seed 3          Seed 4
===========================  ==============  ==============  ==============  =============
Sessions pushed              100             78              68              75
Plain, 1/2, 1/4, 1/8         39, 18, 19, 24  34, 16, 13, 15  24, 17, 14, 13  30, 17, 21, 7
No mask, memory, PRPG        46, 30, 24      27, 29, 22      30, 26, 12      30, 22, 23
Reseeding                    21              12              9               12
Flush (broken chain)         24 (8)          14 (8)          18 (3)          9 (2)
Second session queued        16              7               7               8
PASS, FAIL                   73, 16          55, 14          47, 3           63, 4
BAD_DESCRIPTOR, AXI_ERROR    3, 3            2, 1            6, 8            2, 3
QUIESCE_TIMEOUT              0               2               1               3
SOFTWARE_ABORT               3               2               1               0
ENGINE_RESET, INVALID_STATE  0, 1            2, 2            0, 0            1, 0
Periodic timers (runs)       2 (5)           2 (3)           2 (3)           1 (1)
Epochs, central resets       5, 2            4, 1            4, 2            4, 0
Cuts (below the oldest)      25 (14)         25 (9)          14 (2)          24 (7)
Raises, commits              46, 7           44, 10          40, 5           42, 10
Aborts                       11              9               8               8
Engine resets (idle)         5 (0)           4 (1)           3 (2)           4 (2)
Power-on resets (alone)      0 (1)           2 (2)           0 (0)           0 (0)
TAP accesses, TAP resets     36, 2           48, 1           30, 2           30, 2
Read, record-write errors    3, 1            1, 4            8, 2            3, 5
Refused pushes               3               3               2               3
Ring seen full by software   24              1               22              0
Result                       pass            pass            pass            pass
===========================  ==============  ==============  ==============  =============

On the memory BIST RTL the four seeds pass in the simulator in ``make test``
(194 s to 287 s each). Under Verilator seeds 2 and 4 first stopped on TOK-20
at the ports. A memory burst of several steps at divider 4 (300 and 320
operations) was recorded by the ramp monitor only when it closed, later than
the lag of the check, so a window that began after a change of RAMP_STEP saw
the cost rise from 0 in one cycle. The monitor now counts such a burst from
its first operation while it is open.

Verilator draws other random values from the same seed. There, seed 1 of the
soak (from a zero start state) stopped at 122 us on the fault given below, on
a session with the flush on partition 5, and top_flush_abort seed 1 on its
first abort. The soak line was therefore marked ``known:verilator`` until the
fix given below. After that fix, seed 1 of the soak and of top_flush_abort
were run again in Verilator from a random start state, and both pass (the soak
ran to 359 us in 778 s). The other seeds were not run in Verilator.

The counts of records by status include the records of periodic runs. A session
outstanding at a central reset leaves no record, and an abort or engine reset
that meets a session after its end, or before its admission, leaves a normal
one, so the records of each kind are fewer than their causes.

With ``+COVER_REPORT`` each run prints the share of bins hit per cover point.
Every seed hits every bin of ``cp_capture_order``, ``cp_dead_before`` and
``cp_dead_after``. ``cp_record_status`` is complete in seed 2 and at six of
eight bins in the others. ``cp_pause_point`` is complete in seed 1 and at three
of five bins in the others. ``cp_ring_full`` is hit in seeds 1 and 3.
``cp_cut_action`` stays at two of three bins and ``cp_axi_error`` at three of
four at most, in every seed, so no single seed completes either. The union of
the bins over the four seeds was not measured, because the simulator reports
only the share per point.

An earlier version of the soak found one design fault, which top_flush_abort
repeats. The following table gives the first failing case on that version.

==================  =================================  ==========================  ==========================
Run                 Stimulus                           Expected                    Seen
==================  =================================  ==========================  ==========================
top_flush_abort     Software ABORT in flush period 68  PAR-28: every enable stops  At 10.44 us a group shifts
seed 1              of 104 (100 cells, divider 4) of   at the next edge. PAR-11:   while ``chain_in_o`` has
                    session 1 on partition 16          ``chain_in_o`` keeps the    already changed within
                                                       value of its period until   the period, one edge
                                                       then                        before the enables stop.
                                                                                   The same for two of the
                                                                                   five other aborts
==================  =================================  ==========================  ==========================

In four runs of earlier versions of the soak the same check failed, each time on
a session with the flush that a read error aborted (a DECERR on the first expected signature word
of a 19-cell session on partition 5, for example). A trace of one such run
(``+SOAK_TRACE=p`` prints the sequencing outputs, ``+SOAK_TRACE_SHIFT`` adds
the enables and chain inputs) showed the changed value to be the last stimulus
of the partition's previous session, on group 13 of a divider-16 period, with
scan enable falling at the next edge.

The engine cleared its flush select at the abort edge, while the clock
controller stops the enables one edge later, so for one cycle the chain inputs
showed the stimulus registers. The select now falls at the edge that stops the
enables. The engine asserts PAR-11 (``a_chain_in_period``), the engine
testbench checks the chain inputs in every cycle of a period, and
``eng_flush_abort`` aborts flush sessions at random points, running, paused
and after a resume. Before the change all three of its seeds failed on both
checks. After it, ``eng_*``, both seeds of top_flush_abort, the four soak seeds
and the abort, error, pause and flush tests of the top pass in the simulator,
and top_flush_abort is no longer marked known.

4 Cover points
==============

The scoreboard samples one covergroup (``cg_record``) for every logic record it
checks. The following table lists its points. The simulator collects them, and
Verilator writes them with ``--coverage-user``.

==================  ===========================================================  ==========================
Point               Bins                                                         Rules
==================  ===========================================================  ==========================
cp_status           PASS, FAIL, BAD_DESCRIPTOR, AXI_ERROR, QUIESCE_TIMEOUT,      Section 7.5
                    SOFTWARE_ABORT, ENGINE_RESET
cp_len              1, 2, 3 to 16, 17 to 255, 256 to 1,023, 1,024                PAR-11, PAR-12
cp_order            Every capture order                                          PAR-14
cp_mode             Every toggle mode                                            DP-7, TOK-2
cp_mask             No mask, memory masks, mask PRPG                             DP-12, DP-13
cp_reseed           Reseeding off and on                                         DP-4, DP-9, DP-10
cp_flush            Flush off and on                                             PAR-16, PAR-17
cp_div              Target dividers 4 to 16                                      TOK-22
cp_stalls           Records with and without stalls                              PAR-22
cp_throttles        Records with and without throttles                           TOK-25, TOK-26
x_order_mode        Capture order crossed with toggle mode                       PAR-14, DP-7
x_mask_reseed       Mask mode crossed with reseeding                             DP-12
==================  ===========================================================  ==========================

The scoreboard also samples ``cg_launch`` for every logic record with status
PASS or FAIL, and ``cg_los_refused`` for every record of a LOS session with
ORDER HALF_FULL. The following table lists their points. The launch kind and
ORDER are covered as one point, so LOS with HALF_FULL, which never runs, has
no bin and needs no cross select. The crosses are built from single points of
the same group (``cp_launch_mode``, ``cp_launch_mask``, ``cp_launch_reseed``,
``cp_launch_stalls``, ``cp_launch_throttles``).

====================  =========================================================  ==========================
Point                 Bins                                                       Rules
====================  =========================================================  ==========================
cp_launch             LOC, LOS                                                   Section 7.6
cp_launch_order       Every ORDER under LOC, FULL, HALF and FULL_HALF under LOS  PAR-14, PAR-33
x_launch_mode         Launch kind crossed with toggle mode                       TOK-2, DP-7
x_launch_mask_reseed  Launch kind crossed with mask source and reseeding         DP-9, DP-12, DP-13
x_launch_stalls       Launch kind crossed with records with and without stalls   PAR-22, PAR-35
x_launch_throttles    Launch kind crossed with records with and without          TOK-25, PAR-34
                      throttles
cp_los_refused        BAD_DESCRIPTOR of a LOS session with ORDER HALF_FULL       SES-8, PAR-36
====================  =========================================================  ==========================

Memory sessions have points of their own. The scoreboard samples
``cg_mem_record`` and ``cg_mem_fault`` for every memory record it checks,
``cg_mem_session`` for every session record of a memory session, and
``cg_mem_algorithm`` once for each background selected by a memory session
that wrote at least one memory record. A main-array fault class is counted
when the first fail of the record lies on a fault of that class whose cell
PRIOR does not replace. A spare fault is counted as a prior spare when PRIOR
assigned the spare and the first fail lies in it, and as a new spare when the
record marks the spare bad. ``cg_cover_mem_rate`` is sampled when a pause or
a throttle reaches the memory BIST of an engine, with the place in the address
step where it arrives. The following table lists the memory points.

======================  ===========================================================  ==========================
Point                   Bins                                                         Rules
======================  ===========================================================  ==========================
cp_mem_outcome          PASS, REPAIRED, UNREPAIRABLE, FAIL                           Section 11.6
cp_mem_reruns           No rerun, 1 to 4 reruns                                      Section 11.6
cp_mem_bad_spares       Records with and without bad spares                          Section 11.6
cp_mem_fail_count       0, 1 to 65,534, 65,535                                       MBS-10
cp_mem_fail_background  Every background of the first fail                           MBS-10
cp_mem_fault_class      Stuck-at, transition, inversion coupling, idempotent         Sections 11.6, 11.7
                        coupling, address decoder, whole row, whole IO, fault in a
                        new spare, fault in a prior spare
cp_mem_status           PASS, FAIL, BAD_DESCRIPTOR, AXI_ERROR, QUIESCE_TIMEOUT,      MBS-21, MBS-23
                        SOFTWARE_ABORT, ENGINE_RESET
cp_mem_tested           0, 1, 2 to 15, 16 memory records                             MBS-21
cp_mem_unverified       Records with and without an unverified repair word           MBS-19
cp_mem_throttles        Records with and without throttles                           MBS-22
cp_mem_background       Solid, checkerboard, row, column                             Section 11.3
cp_mem_order            Column fast, row fast                                        Section 11.2
cp_mem_pause_phase      Operations of the step left to issue, reads in flight,       MBS-15, MBS-16
                        compares pending, owed idle cycles, last operation of a
                        step, of an element and of a background, between passes
cp_mem_throttle_phase   The same places as ``cp_mem_pause_phase``                    MBS-13, MBS-15
======================  ===========================================================  ==========================

The cross of outcome and reruns (``x_mem_outcome_reruns``) is sampled but not
judged, because a memory that passes or fails never reruns. A rate change
that arrives between the start grant and the first operation is sampled
without a bin, because a cut from the budget port cannot be timed into those
few cycles.

5 Status
========

Every test of section 3 was run in the simulator on the seeds of
``dv/top/tests.list`` and passes.

The low-toggle target is measured in ``make test`` at two points. The
stimulus unit test (``stim``) counts, over long loads, every chain whose input
differs from the previous shift, and fails when weight 1/4 is above 25 %. The
following table gives its figures.

=============  ======  ========  ========  ========
Toggle mode    Shifts  Seed 1    Seed 2    Seed 3
=============  ======  ========  ========  ========
Plain          4,000   49.98 %   50.01 %   50.01 %
Weight 1/2     4,000   25.06 %   25.21 %   24.83 %
Weight 1/4     8,000   12.55 %   12.45 %   12.46 %
Weight 1/8     4,000   6.52 %    6.41 %    6.51 %
=============  ======  ========  ========  ========

The following table gives the chain-input toggle rates that top_toggle_rate
measured at the partition ports over whole sessions of 64 cells and 8
patterns. The port count equals the model's in every session. The rates lie
below the expected rates of DP-7 because the inputs hold during the final
unload.

=============  =================  =================  =================  =================
Toggle mode    Seed 1, reseed     Seed 1, reseed on  Seed 2, reseed     Seed 2, reseed on
               off                                   off
=============  =================  =================  =================  =================
Plain          44.46 %            44.26 %            44.24 %            44.23 %
Weight 1/2     22.78 %            23.49 %            21.54 %            23.79 %
Weight 1/4     11.60 %            12.47 %            10.84 %            11.30 %
Weight 1/8     5.45 %             5.74 %             5.81 %             6.68 %
=============  =================  =================  =================  =================

In top_pause_launch 20 and 24 of the 60 pauses (seeds 1 and 2) were taken
after the capture pulse of the full-rate pair. The ports cannot tell a pause
that reached the engine on the launch pulse from one that reached it on the
capture pulse, because both are taken at the capture pulse (PAR-19). In
top_pause_random 43 and 47 cuts paused sessions 42 and 46 times, and each of
the first load, the final unload and the windows took at least three pauses.
top_openocd ran with OpenOCD 0.12.0. The tests of this paragraph and the
table above were run in the simulator only, not in Verilator.

The list runs top_utilization over a 20,000-cycle window, so that the test
stays within the runner's default timeout with two runs in parallel on a
loaded machine. The utilization target itself is measured by
``targets_utilization`` and ``make utilization`` (power targets document,
section 2.2). In the list, top_utilization and top_pause_random take two to
three minutes, and top_plain_long, top_commit, top_periodic, top_pause_launch
and top_cut_oldest up to a minute. The others take less.

The testbench also builds and runs in Verilator from ``dv/top/files.f``.
Section 7 gives the Verilator runs and their results.

PAR-30 and DP-5 agree on the PRPG state of shift period ``k``: ``k`` steps
after the load's start. The model follows them, and the design matches. The check of PAR-24 (first shift period at
divider 16) is not made, because PAR-19 and PAR-21 allow a raise to be taken
before the first shift.

6 Formal proofs
===============

6.1 Proofs
----------

The partition sequencer, the clock-enable sequencer and the token manager are
proved with SymbiYosys. Each proof is a harness in ``dv/formal`` that drives the
unit from free inputs, constrained only as the interface specification
constrains the unit's environment, and a ``.sby`` file that names the engine,
the mode and the depth. ``make formal`` runs every proof of ``FORMAL_PROOFS``,
prints one line per proof and ends with a line ``N passed, N failed``. The
proofs run ``JOBS`` at a time. A proof passes only when SymbiYosys ends with
PASS, so a counterexample, an undecided or timed-out proof, a cover statement
left unreached, a tool error or a missing ``.sby`` file fails. The proofs and
the cover run of the whole ``lhs_pwr`` have a time limit of 10 minutes each,
the deep proofs of the whole ``lhs_pwr`` have limits of 10 minutes (cover),
20 minutes (budget) and 40 minutes (grant), and every other proof of this
section one of 5 minutes.

The following table lists the proofs of the partition sequencer, the
clock-enable sequencer and the token manager. The proofs of ``lhs_bira`` are
described in section 8.3.

===========================  ==================================  ====================  ==========================
Proof                        Design and size                     Engine                Mode
===========================  ==================================  ====================  ==========================
``lhs_iso``                  ``lhs_iso`` with its input          ``abc pdr``           Unbounded
                             synchronizer, full size
``lhs_occ``                  ``lhs_occ``, full size              ``abc pdr``           Unbounded
``lhs_occ_ports``            ``lhs_occ``, full size, with the    ``abc pdr``           Unbounded
                             port rules of LOS in the harness
``lhs_occ_cover``            As ``lhs_occ_ports``, assertions    ``smtbmc yices``      Cover, depth 40
                             removed
``lhs_pwr_unb_acct``         ``lhs_pwr_budget`` with its         ``smtbmc yices``      Unbounded, k-induction
                             handshake, full size                                      of depth 10
``lhs_pwr_unb_sess``         ``lhs_pwr_sess``, 24 sessions       ``smtbmc yices``      Unbounded, depth 3
``lhs_pwr_unb_grant``        ``lhs_pwr_grant``, 24 sessions      ``smtbmc yices``      Unbounded, depth 2
``lhs_pwr_unb_order``        ``lhs_pwr_grant``, 12 sessions      ``smtbmc yices``      Unbounded, depth 2
``lhs_pwr_unb_ramp``         ``lhs_pwr_ramp`` fed by             ``smtbmc bitwuzla``   Unbounded, depth 3
                             ``lhs_pwr_grant``, 2 sessions,
                             window of 16 + 16 cycles
``lhs_pwr_budget``           ``lhs_pwr`` at three sessions       ``abc bmc3``          Bounded, depth 9
``lhs_pwr_grant``            ``lhs_pwr`` at three sessions       ``abc bmc3``          Bounded, depth 13
``lhs_pwr_deep_budget``      ``lhs_pwr`` at two sessions, ramp   ``smtbmc bitwuzla``   Bounded, depth 21
                             window, margin and slot of 2
``lhs_pwr_deep_grant``       As ``lhs_pwr_deep_budget``          ``smtbmc bitwuzla``   Bounded, depth 21
===========================  ==================================  ====================  ==========================

The cover runs ``lhs_pwr_unb_acct_cover``, ``lhs_pwr_unb_sess_cover``,
``lhs_pwr_unb_grant_cover`` and ``lhs_pwr_deep_cover`` show that the
antecedents of the unbounded properties and the cases of section 6.4 are
reached. ``lhs_occ_cover`` shows in the harness of ``lhs_occ_ports`` a launch
edge after DEAD_BEFORE cycles, each LOS pulse, a LOC half-rate pulse under
HALF_FULL, a launch period restarted by a new divider and by a pause before
its edge, and a pause in a LOS window. Each cover run fails when one of its
cover statements is left unreached.

Yosys reads the design through ``read_slang``, which takes an immediate
assertion or a clocked assertion of one expression, with no implication or
sequence. The properties of ``lhs_iso`` and ``lhs_occ`` are therefore written
with ``LHS_ASSERT_I`` in the assertion block of each module. Under ``FORMAL``
the macro gives an immediate assertion in a clocked block, and in simulation
the same expression is a concurrent assertion, so every engine test runs them.
The port rules of ``lhs_occ_ports`` are immediate assertions of the harness
(``p_*``), and the clock controller testbench holds each of them as a
concurrent assertion (``dv/unit/occ/tb_lhs_occ_props.sv``), counted in the
verdict of every ``occ_*`` test.
Past values are taken with ``$past``. The token manager's properties are in a
checker, ``lhs_pwr_props``, that sees only the ports of ``lhs_pwr``. It holds
each property twice: a one-expression assertion under ``FORMAL`` and a
concurrent assertion otherwise. ``dv/formal/lhs_pwr_props_bind.sv`` binds it
into every ``lhs_pwr`` of the unit testbench (``dv/unit/pwr/tb_pwr.f``), so it
runs at 24 sessions in every ``pwr_*`` test.

6.2 Properties
--------------

The following table lists the properties proved.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Property
     - Proof
     - Statement
   * - ``a_enables_isolated``
     - ``lhs_iso``
     - Scan, shift and capture enables at the partition pins only while the
       quiesce request and the synchronized acknowledge are high, the clamp
       is on and the partition reset is low (PAR-3, PAR-7)
   * - ``a_abort_held``
     - ``lhs_iso``
     - An abort or the loss of the engine in any live state gives HELD at the
       next edge, with quiesce request, clamp and partition reset high
       (PAR-6, PAR-8)
   * - ``a_held_until_release``
     - ``lhs_iso``
     - HELD is left only on RELEASE (PAR-6)
   * - ``a_quiesce_count_start``, ``a_quiesce_count_step``,
       ``a_quiesce_count_bound``, ``a_quiesce_timeout``
     - ``lhs_iso``
     - QUIESCE starts its count at 0, the count rises by one every cycle and
       never passes 65,534, and the last cycle without an acknowledge leads
       to HELD with the timeout flag set (PAR-4)
   * - ``a_held_outputs``, ``a_idle_outputs``, ``a_reset_clamped``,
       ``a_clamp_quiesced``, ``a_allow_needs_clamp``, ``a_allow_only_ready``,
       ``a_gate_isolated``
     - ``lhs_iso``
     - Sequencing outputs of each state (section 9.1)
   * - ``a_full_pair_i``, ``a_half_pair_i``
     - ``lhs_occ``
     - In a LOC session the capture pulse of a full-rate pair follows its
       launch in the next cycle, and that of a half-rate pair two cycles
       later, whatever the rate input, unless the session stops (PAR-20).
       Checked from the seventh edge after a reset, so that no pair can span
       a reset that falls in the time step of an edge
   * - ``a_launch_all_groups_i``, ``a_launch_period_quiet_i``,
       ``a_launch_hold_quiet_i``, ``a_launch_length_i``
     - ``lhs_occ``
     - All 16 shift enables high together only in the last cycle of a LOS
       launch period, no group shifting earlier in it or while it is paused,
       and its last phase at the divider plus the DEAD_BEFORE extension
       (PAR-32)
   * - ``a_los_full_after_i``, ``a_los_half_after_i``,
       ``a_los_full_follows_i``, ``a_los_half_follows_i``,
       ``a_los_scan_low_i``
     - ``lhs_occ``
     - In a LOS session a full-rate pulse only one cycle and a half-rate
       pulse only two cycles after a launch edge, each there whenever ORDER
       has it and the session runs on, and scan enable low from the cycle
       after the edge (PAR-33)
   * - ``a_launch_edge_no_rate_i``, ``a_los_first_no_rate_i``,
       ``a_los_first_runs_i``, ``a_los_second_runs_i``
     - ``lhs_occ``
     - No rate point at a launch edge or before the last pulse of its window,
       and the rate in force unchanged and the window running up to that
       pulse (PAR-34)
   * - ``p_all_shift_los``, ``p_edge_scan_low``, ``p_launch_quiet``
     - ``lhs_occ_ports``
     - At the ports, all 16 shift enables only at a launch edge of a LOS
       session with scan enable high there and low in the next cycle, and no
       shift enable in a launch period before its edge (PAR-32, PAR-33)
   * - ``p_los_full_after_edge``, ``p_los_half_after_edge``,
       ``p_los_full_follows``, ``p_los_half_follows``, ``p_capture_scan_low``
     - ``lhs_occ_ports``
     - At the ports, a LOS capture pulse one cycle (full) or two (half) after
       a launch edge and at no other time, always there while the session is
       live, and scan enable low with every capture pulse (PAR-33)
   * - ``p_edge_no_rate``, ``p_edge_hold``, ``p_half_no_rate``,
       ``p_half_hold``
     - ``lhs_occ_ports``
     - At the ports, no rate applied, rate change or stop from a launch edge
       to the last capture pulse, whose own cycle is a rate point (PAR-34)
   * - ``a_shift_needs_scan``, ``a_capture_no_scan``, ``a_one_domain``,
       ``a_hold_paused_i``, ``a_div_range``
     - ``lhs_occ``
     - Shift enables only with scan enable, capture enables only without it
       and never both domains at once, a hold only while paused, divider 4 to
       16 (PAR-13, PAR-14)
   * - ``a_total_within_acked``
     - ``lhs_pwr_budget``
     - The sum of ``held_tokens_o`` never exceeds the acknowledged budget,
       which the checker follows from the rises of ``pwr_ack_o`` (TOK-5)
   * - ``a_rise_within_force``
     - ``lhs_pwr_budget``
     - Outside the cycle after a commit, the holdings granted in a cycle fit
       under the budget in force of that cycle (TOK-5, TOK-19)
   * - ``a_ack_fits``
     - ``lhs_pwr_budget``
     - ``pwr_ack_o`` rises only while the held total fits the budget of the
       requested level (TOK-7)
   * - ``a_all_or_nothing``
     - ``lhs_pwr_grant``
     - A session holds nothing, or at least its price at the covered divider
       of TOK-4 with the factor of TOK-2 under the tables in force
   * - ``a_raise_confirmed``
     - ``lhs_pwr_grant``
     - A raise is sent only after a SET_RATE of the session has been applied
       and while no rate change of the session is unconfirmed, a confirmation
       with ``no_effect`` set confirming nothing (TOK-22, TOK-23)
   * - ``a_ramp_window``
     - ``lhs_pwr_grant``
     - The ramp amounts of TOK-19 granted in any RAMP_WINDOW consecutive
       cycles total at most RAMP_STEP, checked while RAMP_STEP is unchanged
       through the window (TOK-20)

The unbounded proofs add the following properties, each proved on its unit
alone. The properties that do not hold by induction alone are strengthened by
invariants written as assertions in each harness (``i_*``).

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Property
     - Proof
     - Statement
   * - ``a_total_within_acked``, ``a_total_within_force``, ``a_ack_fits``
     - ``lhs_pwr_unb_acct``
     - The held total stays within the acknowledged budget seen at the pins
       and, outside a cut, within the budget in force (TOK-5).
       ``pwr_ack_o`` rises only while the total fits the requested budget
       (TOK-7)
   * - ``a_booked_slow``, ``a_running_now``, ``a_raise_confirmed``
     - ``lhs_pwr_unb_sess``
     - An idle or paused session holds nothing. Any other session holds
       nothing or at least its price at divider 16 and, once started, at the
       covered divider. A raise is sent only after a counted confirmation and
       while no rate change is unconfirmed (TOK-22, TOK-23)
   * - ``a_booked_strict``
     - ``lhs_pwr_unb_sess``
     - Every session that is neither idle nor paused holds at least its price
       at divider 16, including one admitted at a start cost of 0 and priced
       by a later commit (section 8.9, TOK-28)
   * - ``a_one_grant``, ``a_none_stopped``, ``a_start_requested``,
       ``a_raise_requested``, ``a_raise_not_reserved``, ``a_admit_served``,
       ``a_admit_reserved``, ``a_admit_other``, ``a_start_oldest``,
       ``a_raise_oldest``
     - ``lhs_pwr_unb_grant``, ``lhs_pwr_unb_order``
     - One grant per cycle, on a request and never while stopped, no raise
       during a reservation, the admission order of TOK-17, and no older
       request of the class served passed over
   * - ``a_start_first``, ``a_raise_third``
     - ``lhs_pwr_unb_order``
     - The oldest request of the class served is the one granted
   * - ``a_ramp_window``
     - ``lhs_pwr_unb_ramp``
     - TOK-20 at every grant against RAMP_STEP in force in that cycle, for
       any change of the step

The checker reads the ramp amount of a grant at the ports: a start grant
(SET_RATE with ``start`` set) draws the holding, and a resume or raise draws
the rise of the holding in the next cycle. In the proof the solver picks the
first cycle of the window, which is 256 cycles long. In simulation the checker
keeps the amounts of the last RAMP_WINDOW cycles, and the bind sets
RAMP_WINDOW to the 272 cycles of TOK-20, which implies the 256-cycle rule.

6.3 Environment
---------------

The harnesses constrain their inputs as follows. Every other input is free in
every cycle.

- ``fv_lhs_iso``: the power-on reset is asserted in the first cycle. Later
  power-on resets, the engine reset, the requests and the acknowledge are free.
- ``fv_lhs_occ``: the reset is asserted in the first cycle. The capture
  program and the launch kind are held over the whole trace, although the
  engine holds them only while a session is live, so a change between
  sessions is left to simulation. No operation is offered in the first cycle
  after reset, while the window table loads. The operations follow the
  engine's protocol of the launch period. Only a LOS session offers a launch
  period, and never as a capture. A LOS session never has ORDER HALF_FULL,
  which the engine refuses at START. In a LOS session a capture is offered
  only after a launch period has been taken, and from the cycle after that
  take it stays offered until it is taken or enable falls. Later resets,
  enable, the rate request and the operations are otherwise free.
- ``lhs_occ_ports`` and ``lhs_occ_cover`` use the same harness with two more
  assumptions: ``op_valid`` is low whenever enable is low, because an abort
  clears the engine's operation at the edge that drops enable, and every rate
  requested has a divider of 4 to 16.
- ``fv_lhs_pwr``: the reset is asserted in the first two cycles only, which
  flushes the request synchronizer and the acknowledge, since these have no
  reset. Resets in mid-traffic are left to simulation (``pwr_reset``). The
  power controller holds ``pwr_level_i`` from before its request until it sees
  the acknowledge, raises a request only after the acknowledge has fallen, and
  drops it only after seeing the acknowledge (section 8.2). The tables in force
  change only at the edge after ``commit_apply_o``, to the shadow tables, and a
  pending commit stays pending until it is applied. An offered command carries
  its start cost (TOK-3). An engine reports UP_LOADED or UP_STALL only after
  the start grant of its session (TOK-21, PAR-22). Confirmations, stalls,
  session ends, ISO_STATUS, ``rate_ready_i``, the reservation inputs, the
  configuration and the shadow tables are free.

The unbounded harnesses constrain the inputs of one unit as the rest of
``lhs_pwr`` drives them. The accounting harness keeps the held total as a free
value that rises only by a grant outside a cut, a decision or the settling,
and only up to the budget in force. A commit is applied outside a cut with a
total that fits the shadow budget of the acknowledged level, the tables change
only at a commit, and the controller follows section 8.2. The session harness
takes prices from a model of section 8.1 (prices ordered by divider, changed
only with the key or at a commit, an admission booking its start cost at
divider 16), with one grant or admission per cycle and none in a commit
cycle, and UP_LOADED and UP_STALL only after the start grant. The grant
harness gives sessions distinct admission ranks, and a request carries a
ramp amount that fits the allowance. These assumptions of the accounting harness are assertions of the RTL
(``a_bound_covers_held``, ``a_no_grant_in_cut``, ``a_commit_fits``,
``lhs_pwr_commit.a_apply_outside_cut`` and
``lhs_pwr_grant.a_no_grant_when_stopped``) or properties of the checker
(``a_rise_within_force``, TOK-19). ``lhs_pwr_deep_budget`` proves all of them
at two sessions to depth 21, and every simulation checks them. The unbounded
accounting proof therefore holds wherever they hold, which is proved only to
that depth.

``fv_lhs_pwr_deep`` runs the whole ``lhs_pwr`` at two sessions with the ramp
window, margin and slot set to 2 cycles each by parameter (``RAMP_CYCLES``,
``RAMP_MARGIN``, ``RAMP_SLOT``, product values 256, 16 and 8), so a grant is
returned 6 or 7 cycles after it is made. Cost-table entries are 0 to 7 for the
two partitions and 0 for the others, level budgets, the cap and RAMP_STEP 0
to 127, only levels 0 and 1 are requested, and WAIT_BOUND is 0 to 3. These
limits are built into the harness netlist. The environment is that of
``fv_lhs_pwr``, except that the shadow tables are written in the first cycle
and then held, so commits still happen but writes in traffic are left to
``lhs_pwr_grant`` and simulation.

The token manager is proved at a reduced size: three sessions
(``NUM_SESS = 3``), commands for partitions 0 to 2 only, and cost-table entries
of 0 to 7. The entries are limited because, with full 10-bit entries, the
solver had not decided the fifth cycle after reset after nine minutes, the
price multipliers being the hard part. Prices at full width are checked in
simulation (``pwr_price``, ``pwr_dr7``).

6.4 Depth of the bounded proofs
-------------------------------

``lhs_pwr_deep_budget`` and ``lhs_pwr_deep_grant`` run to depth 21 and
reach 19 cycles of traffic. ``lhs_pwr_deep_cover`` shows in that depth a
throttle confirmation (step 11), a pause confirmation (13), a ramp grant that
fits only because an earlier grant was returned (13), and a cut that waits
for a throttle confirmation (16) or a pause confirmation (17). Each of the
two cut covers counts only a request with no stall and no session end while
it is up, in which one confirmation of the kind named, made while the held
total is over the cut budget, brings the total within it in the next cycle,
before the acknowledge. The deepest cover is reached three steps before the
depth of the proofs. The properties therefore hold through a cut that waits for
a confirmation and into a second ramp window, at the reduced size above. The
ramp window of the product (272 cycles with its margin) is covered by
``lhs_pwr_unb_ramp`` only at a window of 32 cycles, because the induction
over the 34 slots of the full window did not finish in five minutes. The
slots are identical stages of one shift register, so a grant returns at the
same point after the window at any length. ``lhs_pwr_unb_order`` runs at 12
sessions because at 24 the solver did not show within five minutes that a
set of requests has an oldest member.

The two proofs of release 1.0, ``lhs_pwr_budget`` and ``lhs_pwr_grant``, keep
three sessions, the product ramp window and shadow tables that may change in
any cycle. They are bounded because ``abc pdr`` had not converged after five
minutes on the whole ``lhs_pwr`` at three sessions. The depth of each proof is
what the solver decides in about three minutes. Counting from the first cycle
after reset, a depth of 9 reaches seven cycles of traffic. That covers
admissions, start grants, a rise of the budget and its acknowledge, and a cut
that fits at once. It does not reach a commit (applied at the earliest seven
cycles after it is requested), a throttle or pause confirmation, or a cut that
must wait for one. A depth of 13 reaches eleven cycles of traffic, which
covers an admission, its start grant and confirmation, raises, stalls, resumes
and a commit applied as early as TOK-30 allows. Neither depth reaches the end
of a ramp window, so ``a_ramp_window`` is checked over the first eleven cycles
only, and grants that are 256 cycles apart are left to simulation. The paths
beyond the depth are covered by the same properties in simulation, in every
``pwr_*`` test.

6.5 Status
----------

``make formal`` was run on the design before LOS patterns were added, and
every proof passed. ``lhs_iso`` passes in about a second and ``lhs_occ`` in about 30
seconds, both unbounded. ``lhs_pwr_budget`` passes to depth 9 in about a
minute and ``lhs_pwr_grant`` to depth 13. The unbounded token manager proofs
take 2 to 74 seconds each on a loaded machine. At depth 21 the deep cover
run took 75 seconds, ``lhs_pwr_deep_budget`` 207 seconds and
``lhs_pwr_deep_grant`` 625 seconds, each run alone while other jobs loaded
the machine. Each proof was shown able to fail by faults planted by hand in
copies of the RTL that were not kept (a cut answered early or at once, a cut
taken as a rise, a raise allowed while a rate change is unconfirmed, a holding
lowered when a throttle is sent, a ramp slot returned early). Each gave a
counterexample or an unclosed induction, and a cover run cut short fails with
its unreached statements listed.

``a_booked_strict`` found a fault in the commit of release 1.0. A
session admitted at a start cost of 0 held nothing, and a commit that priced
it left its holding at 0, because only sessions holding tokens were repriced,
so it ran outside the held total. A commit now reprices every session that is
neither idle nor paused (TOK-28, TOK-30). The unit test ``pwr_zero_cost``
covers the same case in simulation.

Earlier runs of ``lhs_pwr_grant`` found a raise that followed a confirmation
with ``no_effect`` set, which TOK-23 does not count. That confirmation now
leaves the rate change unconfirmed. A commit could also be applied one cycle
after the shadow tables changed, against TOK-30, because the counts of stable
tables and prices see a change one cycle late. The commit is now decided only
on tables and prices that are also unchanged in the cycle of the decision.
The proof no longer reaches that case at depth 13, so ``pwr_commit_write``
covers it in simulation by writing the shadow tables in every cycle of a
pending commit, and the unit testbench checks the 7 cycles of TOK-30 at every
commit. ``pwr_confirm`` confirms a raise with ``no_effect`` set.

The concurrent forms of every property were run in the simulator in the unit
tests ``eng_*`` and ``pwr_*`` and in ``top_pwr_handshake``, and all pass.

On the LOS RTL the three proofs of the clock controller were run with
``make formal FORMAL_PROOFS='lhs_occ lhs_occ_ports lhs_occ_cover'``, two at a
time on a loaded machine, and all three pass. ``lhs_occ`` passed in 52 s and
``lhs_occ_ports`` in 45 s, both unbounded. ``lhs_occ_cover`` reached its
seven cover statements at steps 4 to 9 in 3 s. The other proofs, whose
token-manager harnesses now take the launch kind, were not run for this
section.

7 Coverage and initial state
============================

7.1 Runs
--------

``make coverage`` runs every test of every ``tests.list`` under Verilator with
line, branch and covergroup coverage, on the seeds of the lists but the two
soak seeds of section 10.3. Each
testbench is built once, and all of its tests run from that build. The figures
are summed over the passing runs and given per module of ``rtl/lhs_top.f``.
The target is 90 % of the lines and 90 % of the branches of every module.
Points are left out only in ``dv/coverage/exclusions.txt``, each with its
reason and a text that must stand on the first line of its range, so a range
that an edit has moved off its code fails the report. The target fails on a module below 90 %, on a failing run, on a
missing or unreadable coverage file, and on a cover point with a bin that was
never hit. The uncovered lines of each module are written to
``holes.txt`` in the output folder.

A Verilator run starts from a random initial state. Every flop and memory of
the design and the testbench takes a value drawn from the run's seed before
time zero, so a flop that relies on an initial value fails there. The first
fall of each reset acts on the flops behind it, as the level-sensitive reset
does in silicon. ``make coverage`` starts every run from a random state
(``COVER_START_STATE=random``). Runs in the four-state simulator
(``make test``) start from X.

7.2 Cover points
----------------

Besides ``cg_record`` (section 4), the testbench samples the covergroups
below. The record points are sampled once per checked record, the order and
dead-cycle points only for records with status PASS or FAIL. The pause point
is sampled when an engine's rate in force turns to pause, the cut point for
every throttle or pause that the token manager sends during a cut, the ring
point in every cycle in which a finished record waits for room in the ring,
the AXI point on every error response, and the launch point whenever a
partition model books a restarted launch period. CENTRAL_RESET has no bin,
because a session live at a central reset leaves no record.

=====================  ===========================================================  ==========================
Point                  Bins                                                         Covergroup
=====================  ===========================================================  ==========================
cp_record_status       Every status a record can carry: PASS, FAIL,                 ``cg_cover_record``
                       BAD_DESCRIPTOR, AXI_ERROR, QUIESCE_TIMEOUT, SOFTWARE_ABORT,
                       ENGINE_RESET, INVALID_STATE
cp_capture_order       Every capture order                                          ``cg_cover_record``
cp_dead_before         Dead cycles before the pairs, 0 to 7                         ``cg_cover_record``
cp_dead_after          Dead cycles after the pairs, 0 to 7                          ``cg_cover_record``
cp_pause_point         Pause in the first load, in an overlapped load and unload,   ``cg_cover_pause``
                       in the final unload, in a capture window, at a pattern
                       boundary
cp_cut_action          Throttle, pause, and pause of the oldest running session     ``cg_cover_cut``
cp_ring_full           A record held back by a full ring                            ``cg_cover_ring``
cp_axi_error           SLVERR and DECERR on reads, SLVERR and DECERR on writes      ``cg_cover_axi``
cp_launch_period_rate  A LOS launch period restarted by a rate change, and one      ``cg_cover_launch``
                       restarted after a pause, as the partition model sees them
                       at the ports
=====================  ===========================================================  ==========================

7.3 Runs from a random start state
----------------------------------

Verilator gives every clock a rising edge at time zero, and the concurrent
assertions sample the random state at that edge. Every testbench therefore
holds its resets low from time zero. A reset that starts high and falls
shortly after time zero is too late, because that edge comes first.

The unit testbenches of ``dv/unit`` assert their resets in their
declarations or in the first statement of their main process. The engine
testbench raises test enable together with its resets, so that the engine's
reset synchronizers pass them through at that edge, and checks of the
outputs in reset are sampled once the edge has settled. The top-level
testbench, which ``dv/targets`` builds as well, starts its clocks low and
holds ``rst_ni``, ``trst_ni`` and every ``part_rst_ni`` and ``part_por_ni``
low and ``test_en_i`` high from their declarations. Scan mode takes the
reset pins past the reset synchronizers, so at the edge at time zero the
assertions see their resets asserted and every flop with an asynchronous
reset takes its reset value. Each reset then rises at 1 ps and falls at
5 ps, and scan mode ends at 9 ps, before the first rising edge of any clock
at 930 ps, so a simulator that makes no edge at time zero resets the design
as well. The port checks of the testbench interfaces skip the edge at time
zero.

Every listed run is made once from a random start state under Verilator by
``make coverage``, on the seeds of the lists, and section 7.4 gives the
results. ``eng_reset_zero`` once failed under Verilator at time zero. It holds
the resets low from time zero with test enable low, and the engine's
synchronized power-on reset was still random at Verilator's edge at time zero,
where ``a_scan_not_in_reset`` of ``lhs_eng`` sampled it. The assertion macros
now sample nothing at time zero, and the run passes under Verilator. No
failure under Verilator has been traced to a flop that relies on its initial
value.

Two Verilator limits shaped the testbench. A ``fork ... join_none`` process
gets a copy of a task-local variable that it only reads, so a loop stopped by
such a flag never stops. The cut-latency test once ran until its 600,000-cycle
watchdog for this reason, and its stop flags are now members of the test
object. The same seed also draws different random values in Verilator and in
the four-state simulator, so a seed reaches different cases in each.

7.4 Coverage results
--------------------

The figures below come from the ``make coverage`` step of one run of
``.ci/run`` on a clean clone of the release 1.1 RTL, from a random start
state, on the seeds of the lists. In that run the testbench of the session
table did not build under Verilator, so its 53 runs are missing from the
figures, and the report was made again on the same coverage files with the
exclusion lines of the memory BIST units corrected after the split of
``lhs_mbist`` (``dv/coverage/report.py``). 453 runs passed and give the
figures. ``top_mem_cover_points`` passed both seeds, and
``top_mem_repair_race_abort_d16``, then marked ``known:verilator``, failed.
In the last ``.ci/run``, on the final RTL, 583 runs passed with the session
table's testbench built, the total was 99.9 % of 2,456 lines and 99.4 % of
1,514 branches, every module of ``rtl/lhs_top.f`` reached
90 % of both and every cover point was hit (section 10).

The total is 99.7 % of 2,393 lines and 99.0 % of 1,490 branches. Every
module of ``rtl/lhs_top.f`` reaches 90 % of both, and every cover point is
hit. The paragraphs below give the figures of the run before the memory BIST
closure. The total is 99.9 % of 2,322 lines and 99.3 % of 1,458 branches. Every
module of ``rtl/lhs_top.f`` reaches 90 % of both, and every line and branch
of the memory BIST modules (``lhs_mbist``, ``lhs_mbist_cmp``,
``lhs_mbist_march``, ``lhs_mbist_res``, ``lhs_bira``, ``lhs_bira_analyzer``,
``lhs_mem_port``, ``lhs_eng_conf``, ``lhs_eng_record``, ``lhs_sess_cred``,
``lhs_sess_rules``) is covered after the exclusions of
``dv/coverage/exclusions.txt``. Those exclusions are the constant functions
of the analyzer and March tables and five cases that the engine never
presents, each with its reason. The following table lists the modules below
100 %. The uncovered lines of each are written to ``holes.txt``.

====================  ========  ==========
Module                Lines     Branches
====================  ========  ==========
``lhs_cmd_queue``     98.4 %    95.2 %
``lhs_eng_link``      100 %     97.6 %
``lhs_pwr_pricer``    100 %     96.9 %
``lhs_pwr_sess``      99.1 %    96.2 %
``lhs_sess_check``    100 %     98.6 %
``lhs_sess_rec``      100 %     97.1 %
``lhs_tap_ctrl``      95.0 %    94.1 %
====================  ========  ==========

Every bin of every cover point of section 4 (the memory points included,
judged by ``dv/coverage/report.py`` on the coverage files of that run) and
of section 7.2 was hit.

8 Memory BIST
=============

8.1 Models and checks
---------------------

The memory BIST is checked against its own transaction-level model in
``dv/common/mbist``, written from the interface specification, section 11.
The package holds a fault model of one memory with its spare rows and IOs and
its soft repair register, a collar that plays up to 16 such memories behind
one partition's memory and repair ports, a descriptor class, and the
reference model. The fault model takes stuck-at, transition, inversion and
idempotent coupling faults, address decoder faults, whole failing rows and
IOs, and faults in spare rows and IOs. Its storage is sparse, so a memory of
65,536 words costs only the words written.

The reference model runs the test sequence of section 11.6 and the analysis
of section 11.7 on its own copy of each fault model and predicts every port
operation, every repair write, every REPAIR message and every memory and
session record. The collar flags an operation or repair write without
``mem_en_o``, a read and write together, an operation outside the memory, an
access while the partition is not acknowledged and clamped, a change of the
memory selected between operations, and a torn repair write. The top-level
scoreboard compares every memory record bit for bit with the model, and the
token, conflict-group and ramp checks of section 2 apply to memory sessions
unchanged. The session record of a memory session is compared bit for bit
except for three fields that the model cannot give exactly.

- CYCLES must lie within 2 of the cycles in which the collar saw
  ``mem_en_o`` high.
- THROTTLES equals the number of cuts where the test made every cut itself
  (``top_mem_step_cuts``, ``top_mem_cut_below``). Otherwise it lies between
  0 and the budget falls and commits made while the session ran, since each
  cut throttles or pauses a session at most once (TOK-25, TOK-26), and it is
  not checked when a reservation was possible.
- In a session ended by software or an engine reset, the number of memory
  records (and TESTED and WRITTEN) must lie between the memories whose
  operations and repair writes all came at least 32 cycles before
  ``mem_en_o`` fell and the memories whose operations had all issued.

The collar keeps every word loaded into each memory's repair register, with
its cycle. At the end of every memory session, aborted ones included, the
scoreboard checks the rule of MBS-19 on these words: every memory without a
record holds its PRIOR or its verified new word, only the memory in its
verify pass can hold an unverified word, and that word is the one that the
session record reports. A loaded word that the record does not report is a
failure. A repair write under way when an engine reset is asserted may still
appear, once and whole, before the reset's fourth edge (PAR-8a).

The repair analyzer has a second, independent check. The testbench of
``lhs_bira`` holds its own model of section 11.7 and an exhaustive search over
every allocation of the free spares. On random fault maps (single cells, whole
rows and IOs, clusters, many-bit fails, faults inside the prior repair, bad
spares) a map that the search repairs and the analyzer does not is a failure,
and every word found is checked cell by cell against the map.

8.2 Tests
---------

The following table lists the memory BIST tests. Unit tests take their
expected values from the model of their own testbench, the top-level tests
from the reference model.

==============================  ==================================================================
Tests                           What they cover
==============================  ==================================================================
``bira_*``                      Analyzer directed cases, the six orderings, bad spares, prior
                                repair, the exhaustive comparison on 5,000 maps per seed, timing
``mbist_*``                     March sequencing, every fault class, repair and reruns, geometry
                                extremes, rates at every divider, pause and rate points, stop,
                                credits, 16 memories
``eng_mem*``                    Engine message order and counts, port gating, repair port at an
                                engine reset, results after a link fall, no new word written
                                before its REPAIR message is read (``eng_mem_repair_hold``)
``eng_rep_reset``,              Engine resets at sub-cycle offsets around repair writes, and the
``eng_unverified_*``            unverified-repair flag after aborts, link falls, engine and
                                power-on resets and the next memory START
``sess_mem_*``, ``dma_mdesc``,  Descriptor streaming and checks, the 4 KB split, START held until
``log_memory``                  the last entry, result slot and credits, link loss, records
``regs_kind``,                  Command kind, merging, MEM_BASE_COST, memory pricing and start
``sched_memory``,               cost
``pwr_memory``
``top_mem_*``                   The review cases MB1 to MB6, fault classes, spares, geometry
                                (widths 1 and 64, latencies 1 and 4, column mux 1 and 8, 2 and
                                65,536 words), repair off, no spares, prior words, quiesce
                                timeout and late acknowledge, every reset, periodic templates,
                                random traffic with logic sessions, cuts and commits
``top_mem_cover_points``        One fault class per memory, every outcome with a rerun, a first
                                fail in each background, a saturated fail count on 65,536 words,
                                and cuts until a pause and a throttle have reached every phase of
                                an address step (section 4)
``top_mem_repair_race_reset``,  An engine reset, and in the other pair a software abort, at every
``top_mem_repair_race_reset_``  partition cycle from the last operation of the first pass to 30
``d16``,                        cycles after the new word's repair write, at dividers 4 and 16,
``top_mem_repair_race_abort``,  with three phases within the cycle for the reset. Every record
``top_mem_repair_race_abort_``  bit for bit, the collar's words against it, HELD and UNVERIFIED
``d16``                         (review rows 45, 46 and 52)
``top_mem_repair_queued``       Four repaired memories behind a full ring, an engine reset or an
                                abort in a later memory's verify pass (review row 48)
``top_mem_unverified``          A central reset at each phase of a repair, UNVERIFIED and its
                                interrupt set exactly when an unverified word stays loaded,
                                cleared by the next memory START and a power-on reset (row 47)
``top_mem_fall_central``,       A link fall while the last memory record waits behind a full
``top_mem_fall_engine``         ring, statuses as MBS-21 gives (row 51)
``top_mem_prior_pairs``         PRIOR words with two entries on one row or one bit, ending
                                BAD_DESCRIPTOR with every partition port still (row 49)
``top_mem_step_cuts``,          A throttle and a pause at every cycle of an address step at
``top_mem_step_cuts_d4``,       dividers 8 and 4, and a pause at every cycle of a 24-cycle step
``top_mem_step_cuts_d16``       at divider 16. Each rate change must reach its rate point at the
                                memory BIST unit within 13 cycles (MBS-15), and THROTTLES must
                                equal the cuts made
``targets_mem_rate``,           Operation rate at divider 4 and at every divider, cut latency
``targets_cut_latency_mem``     with memory sessions in the traffic
==============================  ==================================================================

8.3 Model and proofs
--------------------

The model ``dv/murphi/lhs_mem_result.m`` (``make model``) checks the memory
result credits across one link: results before and after DONE, an abort at any
point, and one link loss per run that can cut a result in half, with up to
three memories, two words per result and a link FIFO of two entries. It checks
that no result word reaches a full slot, that results are written in order and
whole, that one slot token circulates per session, and that no state is a
deadlock. It found no fault in the rules of section 11.9. Faults planted by
hand in copies of the model that were not kept (a result sent without credit,
no credit returned, no credit at START, a wrong count in DONE) were each
caught. It leaves out the contents of the results and the timing of the log.

``make formal`` proves four properties of ``lhs_bira``. The word covers
every fail given, keeps the prior entries and uses only free spares
(``lhs_bira``), to depth 13 with up to six fails per memory, rows drawn from
four values and failing bits from six positions. The same word properties are
proved over rows and bit indices that each differ from another in one bit
(rows 0, every one-hot row and all ones, bits 0, 1, 2, 4, 8, 16, 32, 33, 34,
40, 48 and 63) to depth 12 with up to five fails (``lhs_bira_wide``), so a
comparator that ignores an address or index bit fails. A word is found
whenever some allocation of the free spares covers the fails
(``lhs_bira_found``), to depth 12 with up to five fails. The cover run
(``lhs_bira_cover``) reaches a word checked after six fails, a word using all
four spares, an unrepairable memory, and a rerun in which a spare taken by the
previous word is marked bad and the word takes the other spare of that kind.
An assertion in a clocked block checks the state of the step before, so each
depth is one step more than the last fail's result needs. The same
properties run as assertions in every simulation of the analyzer. Comparators
cut to two row bits and three index bits, planted by hand in a copy that was
not kept, passed the four-row proof and failed ``lhs_bira_wide`` at step 7.

9 Launch-off-shift
==================

9.1 Models and checks
---------------------

A LOS session is checked by the same testbench, reference model and
scoreboard as a LOC session. The session, command and template words carry
the launch kind, the token checks price every session with the eight mode
factors of its launch kind (TOK-2), and the scoreboard checks the LAUNCH bit
of every record.

The reference model follows PAR-32 and PAR-33. At the launch edge the load
shifts its last bit in and the previous pattern's last response bit out, and
every pulse of the window captures from the state after that edge. Before
the first launch edge of a session the last cell still holds what the chains
held before the session, so every partition model starts a session from
chain contents that the model knows (``lhs_part_func.initial_cell``). The
model predicts every LOS signature and flush result bit for bit, and the
pulses of every LOS window, which the scoreboard compares with the ports.

Each partition model checks the launch timing at its ports in every test.

- Only the last shift period of a LOS load shifts all 16 groups together, in
  its last cycle, and that period is never staggered (PAR-32).
- The launch period of a load of two or more periods starts in the cycle
  after the period before it, keeps scan enable high and lasts
  ``d + dead_before`` cycles exactly when the session runs at its target
  divider with no budget fall, commit or reservation since it started.
  Otherwise it must last at least the target divider plus ``dead_before``.
  A longer period is booked as restarted by a rate or, when its length
  less ``dead_before`` exceeds 40 cycles, by a pause (PAR-34).
- Every capture pulse of a LOS session comes exactly one (full-rate) or two
  (half-rate) cycles after the launch edge, with scan enable low since the
  edge. Any other timing is an at-speed error (PAR-33).
- The window after a launch edge is priced at the divider that the length of
  its launch period gives, which is never above the true price.

The capture function holds six delay faults per partition, each a node (one
cell of one chain) that is slow to rise or slow to fall, drawn from the
model seed. A capture that comes one domain period after its launch sees such
a node with the value it had before the launch, when the node has made its
slow transition since. That is the first capture of a LOS window against the
launch edge, and the second pulse of a LOC pair against the first. A later
capture sees the new value. A launch or capture one cycle off therefore gives
a signature that differs from the model's, which times every capture at
speed, and the scoreboard fails the record. At the end of a test each partition model
prints its launch edges, the launch periods timed exactly, those restarted,
and the slow nodes seen late.

The LOS tests also watch the ports of every partition with a checker of their
own, written without the model. It requires the 16 shift enables together
only at a launch edge of a LOS session, each pulse one or two cycles after its
edge with scan enable low between, exactly the pulses of ORDER in every
window, and as many launch edges as patterns in every LOS session that
passes or fails.

``top_los_model_selftest`` checks the LOS parts of the model against other
formulations. One pattern of two cells with a slow node is worked out by
hand. 48 random LOS sessions are run cell by cell through a partition
model's chains, with the flush, the launch edge and the captures in port
order. With the captures at speed every load, window and signature must equal
the block-level run, and the run is repeated with every capture late. 24
random LOC sessions are run the same way with their pairs stretched. The test
fails unless the late captures change the signature of at least one LOS and
one LOC session. It also checks the refusal of LOS with
ORDER HALF_FULL, TOK-1 to TOK-3 in real arithmetic with LOS factors above and
below the LOC plain factor, and the eight entries and reset values of
MODE_FACTOR and MODE_FACTOR_IF.

9.2 Tests
---------

The clock controller has a testbench of its own (``dv/unit/occ``), with a
timing model of the LOC and LOS enables, rate points and pauses, written from
the interface specification. It offers operations to ``lhs_occ`` as the
engine does, from a register, with the next one set up in the cycle after
each take, and compares every output in every cycle. The port rules of
``lhs_occ_ports`` run beside it as concurrent assertions, and a cycle
watchdog fails a controller that stops taking operations or ending a window.
The following table lists the unit tests of LOS. Each takes its expected
values from the model of its own testbench.

==========================  ===================================================================
Tests                       Stimulus and checks
==========================  ===================================================================
``occ_loc_grid``,           Every divider, ORDER, ``dead_before`` and ``dead_after`` at a fixed
``occ_los_grid``            rate, in LOC and in LOS
``occ_loc_sweep``,          One rate request at every cycle offset from the first take of a
``occ_los_sweep``           load, through its shift periods (the last one the launch period in
                            LOS) and its window: a pause resumed at the same divider, a new
                            divider, and a pause resumed at a new divider
``occ_loc_random``,         Random sessions, lengths, gaps and rate requests with resets
``occ_los_random``,         between sessions and in mid-traffic, LOC, LOS or both kinds
``occ_mixed_random``
``occ_reset_edge``          ``occ_mixed_random`` with every reset falling and rising in the time
                            step of a rising clock edge
``eng_los_basic``,          The engine's basic, order, rate, pause, stall and stall-raise tests
``eng_los_orders``,         run in LOS (FULL_HALF in place of HALF_FULL). The testbench checks
``eng_los_rates``,          every launch edge, the at-speed pulses after it and every launch
``eng_los_pause_capture``,  period length against the rates applied meanwhile, including
``eng_los_stall``,          periods restarted by a rate
``eng_los_stall_window``,
``eng_los_stall_raise``
``eng_los_refuse``          A LOS START for a HALF_FULL configuration refused with no effect and
                            the partition left alone (PAR-36). The configuration is sent again
                            and runs as LOC
``eng_los_stall_speed``     Divider 4, FULL_HALF, a window every pattern, expected signatures
                            held back until the buffer is full and then seeds held back. Every
                            stall must wait until after the window (PAR-35, review row LS1)
``regs_launch``             LAUNCH of pushes and templates, stored as 0 for memory. A LOC
                            template beside a queued LOS command and the reverse insert once and
                            then merge into their own entry, a memory template written with
                            LAUNCH merges into the queued memory command (review row LS2), and
                            pushes at a trigger's edge merge only with the same kind and launch
``regs_factors``            The eight mode factors through reset, shadow writes and commit, and
                            a LOS entry written in the apply cycle taken by the next commit
``sched_launch``            LOC and LOS commands priced with their own factor rows and the LOC
                            plain floor (TOK-3), with start costs chosen so that the headroom
                            admits only some of them
``pwr_los``                 Four LOS and two LOC sessions with LOS factors above and below the
                            LOC ones. The LOC plain floor before the first load, commits of LOS
                            factors before and after it, and a cut and its release, with every
                            holding against the testbench's model
``sess_launch_order``       Every ORDER under both launch kinds on two partitions at once. LOS
                            with HALF_FULL ends as BAD_DESCRIPTOR before the partition is
                            touched, and every other case runs with LAUNCH in START and in the
                            record
``log_launch``              The LAUNCH bit of a record reaches the ring
==========================  ===================================================================

The scheduler's random tests also push LOS commands. The following table
lists the top-level LOS tests. Each takes its expected values from the
reference model.

==========================  ===================================================================  ======================
Test                        Stimulus and checks                                                  Rules
==========================  ===================================================================  ======================
top_los_model_selftest      The model checks of section 9.1                                      PAR-32, PAR-33, TOK-1
                                                                                                 to TOK-3
top_los_shapes              Chain lengths 1 and 2 at dividers 4, 9 and 16 in every allowed       PAR-32, PAR-33
                            ORDER, dead cycles 0 to 7, one session per partition at a time
top_los_long                Chains of 1,024 cells at dividers 4 and 16, and one at divider 11    Records, signatures
                            with an all-masked first pattern
top_los_features            Per-pattern reseeding with and without PRPG masks, memory masks      DP-7, DP-9, DP-12,
                            over X sources, all-masked patterns from each mask source, and the   DP-13
                            three low-toggle weights with the toggle rate within each weight
top_los_reseed_one          Loads of one cell on partition 2, each a launch period alone of 23   DP-9, DP-13, PAR-32,
                            cycles at divider 16 (``dead_before`` 7), with a seed pair per       PAR-34
                            pattern, alone and then beside the reseeding and mask sessions of
                            ``top_los_features``. Cuts to a level that holds no session follow
                            its scan enable rise, and at least one must pause a launch period
top_los_aim,                One session at a time at divider 4 with FULL_HALF, and at divider    PAR-34
top_los_aim_d7              7 with HALF. Throttles taken in a launch period calibrate the
                            latency from a budget request to the engine, then a throttle and a
                            pause are aimed at every cycle from the first of a launch period to
                            the end of its window, each cycle tried up to twelve times. A
                            throttle must be seen taken in every cycle of the launch period
                            before its last, a pause inside a launch period and one after the
                            last pulse, and a throttle aimed at the window taken after it
top_los_cut_below           A cut that fits a LOC session of the same base at divider 16 but     TOK-7, TOK-25
                            not the LOS one. The LOS session pauses with no tokens and no shift
                            until the budget returns, then passes
top_los_quiesce             No quiesce acknowledge for a LOS session: QUIESCE_TIMEOUT, held,     PAR-4, PAR-6
                            no scan. Then RELEASE and a LOS session that passes
top_los_reset_central,      The central, engine and power-on reset tests with LOS sessions, the  RST-2 to RST-4,
top_los_reset_engine,       reset placed in the window just after a launch edge, then a new LOS  SES-16, SES-17
top_los_reset_por           session on the partition
top_los_half_full           Four LOS descriptors with HALF_FULL at random dividers, every mode,  SES-8, PAR-36
                            one with the flush: BAD_DESCRIPTOR, partition never quiesced or
                            moved, BAD_DESCRIPTOR interrupt. The same order under LOC runs, and
                            a refused partition then runs a LOS session
top_los_periodic            A LOS template alone. Records and merged triggers add up to the      REG-13 to REG-15
                            expiries, each record checked with its LAUNCH bit
top_los_merge               A trigger against a queued command of the other launch kind enters   REG-15, REG-17
                            once and then merges, both ways, and a LOS trigger against a queued
                            LOS command merges every time
top_los_mem_template        A memory template written with KIND and LAUNCH reads back LAUNCH     REG-10, REG-15,
                            clear, and every trigger merges into the queued memory command,      review row LS2
                            also when that command was pushed with LAUNCH set
top_los_mixed               LOC, LOS and memory sessions on every partition with cuts,           TOK-2, TOK-5, TOK-28
                            conflict groups and commits that move the LOS factors and base       to TOK-30
                            costs, every session priced with its own launch kind
top_los_stall_expected,     Divider 4, FULL_HALF, a window every pattern, with the reads of      PAR-22, PAR-35,
top_los_stall_seed          expected signatures or of seeds held back. Every stall after the     review row LS1
                            last pulse of a window, at-speed checks clean, signatures equal to
                            the model
==========================  ===================================================================  ======================

LOS sessions also run in the soak (section 3.1) and in the target runs
``targets_cut_latency_los`` and ``targets_utilization_los`` (power targets
document, sections 2.5 and 2.6).

9.3 Status
----------

The LOS unit and top-level tests of section 9.2 were run in the simulator on
the LOS RTL, two at a time, on the seeds of the lists, with the following
command.

::

   make test JOBS=2 TESTS='^(occ_|eng_los_|regs_launch|regs_factors|sched_launch|pwr_los|sess_launch_order|log_launch|top_los_)'

It ended with ``62 passed, 0 failed`` and two failures of ``top_los_aim``
and ``top_los_aim_d7``, whose cuts, sent at a central edge chosen without the
power controller's clock, could never reach the engine in cycle 3 of a
launch period at divider 4 or cycle 5 at divider 7. The tests now predict the
edge at which each budget request takes effect from the measured central and
power clock periods and aim from it, and both pass on seeds 1 and 2 with a
throttle taken in every launch-period cycle before the last.
``top_los_reseed_one``, added after that run, was run alone on both seeds
with ``make test`` and passes. The Verilator runs, the soak with LOS
traffic and the other tests of the lists were not run on the LOS RTL for this
section.

10 Continuous integration
=========================

10.1 Schedule
-------------

``.ci/run`` installs what the checks need and runs the six targets of the test
command on every core of the machine. Coverage starts at once, because it holds
the longest builds and runs, and the other steps run beside it in three phases
on four cores (``CI_SIDE_JOBS``): lint, elaboration and the tests together,
then the proofs, then the mutants. A phase that starts after coverage has
ended takes every core. Each step writes its own log, which is printed when
the step ends and closes with the step's ``N passed, N failed`` line. A step
that exits non-zero or prints no such line counts as a failure, and the run
ends with the time of each step, the total time and the sum of the counts.

The following table gives the work of each phase and the cores that coverage
keeps while it runs.

========================  ================================================  ==================
Phase                     Runs at once                                      Cores of coverage
========================  ================================================  ==================
Lint, elaboration, tests  Three lint builds, three elaboration checks,      3, then 4 once
                          four test runs (eight once coverage has ended)    lint has ended
Proofs                    Four proofs (eight once coverage has ended)       4
Mutants                   Four mutant runs (eight once coverage has ended)  4
None                      None                                              8
========================  ================================================  ==================

``dv/run_tests.py`` reads its number of parallel runs from a file that
``.ci/run`` rewrites whenever a step starts or ends (``JOBS_FROM``), so the
last step running takes every core. No share is above the cores, because the
time limits of runs and proofs are wall-clock times. A Verilator testbench
build holds one worker but compiles with four processes, so builds run at a
lower priority (niceness 5). The proofs, whose limits are the tightest, start
only when the tests have ended, to keep them clear of the builds. The proofs
of ``FORMAL_FIRST``, the longest, start first. The three lint builds and the
three elaboration checks each run side by side (``JOBS`` at a time).

``dv/run_tests.py`` puts every testbench in a size class, one for each power
of two of its source bytes. The top-level and targets testbenches form the
largest class. A larger class starts first, its builds ahead of its runs,
and the runs of a class start in the order of their lines in the lists. The
soak and the other long runs at the head of the top-level and targets lists
therefore start as soon as their builds end, and the unit testbenches are
built and run after them, where their short runs fill the last cores.

10.2 Verilator builds
---------------------

Every Verilator build of ``make coverage`` and ``make test SIM=verilator``
takes the options of section 7.3 and the settings below (``tools/sim.sh``).
The first two apply to every testbench. A testbench adds its own options in
``verilator.f`` beside its file list.

=========================  ====================  ================================================
Setting                    Testbenches           Reason
=========================  ====================  ================================================
Fast code at ``-O1``       Every one             Runs about three times faster than at
                                                 Verilator's ``-Os``, and compiles in half the
                                                 time. ``-O2`` compiles twice as long as ``-O1``
                                                 and runs no faster.
Slow code at ``-O0``       Every one             Verilator's default, kept
``-fno-reorder``           Every one             Verilator's time falls from about 280 s to
                                                 about 115 s of processor time on the top-level
                                                 testbench, and its runs take about 3 % longer
``--no-sched-zero-delay``  Top level, targets    Runs about 1.4 times faster
=========================  ====================  ================================================

A testbench built with ``--no-sched-zero-delay`` must never execute a delay
of zero. A delay computed at run time, such as ``#(t - $time)``, is made only
while the aimed time is still ahead. A delay of zero at run time stops the
run with ``%Error-ZERODLY``, so the run fails and is never passed unseen.

The Verilator lint (``make lint``) runs with Verilator's data-flow optimizer
off (``-fno-dfg``). Its cycle-breaking pass took about 70 % of the lint of
``lhs_top``. Without the optimizer the lint gives the same warnings with the
waivers of ``rtl/lint``, and without them the same warnings but for the
waived SYNCASYNCNET, which it reports on more nets.

10.3 Runs outside CI
--------------------

``make test`` and ``make coverage`` leave out seeds 3 and 4 of ``top_soak``
(``SOAK_OUTSIDE_CI``), which ``make soak`` runs in the simulator and
``make soak SIM=verilator`` under Verilator with coverage. Each soak seed took
770 s to 1,385 s under Verilator in two clean-clone runs of CI before the
builds of section 10.2, and seeds 1 and 2 drive the same random traffic in
CI. Both seeds are run in both simulators before a release.

10.4 Run time
-------------

The following table gives the measurements behind section 10.2, made on the
top-level testbench with coverage on the RTL of release 1.1. The machine was
shared with other work, so processor times are given beside the load average
of the time. ``top_commit`` seed 1 is the run.

==================================  ===========================  ============
Measurement                         Result                       Load average
==================================  ===========================  ============
Verilator, default options          203 s wall, of which         1 to 9
                                    statement reordering 122 s
Verilator, ``-fno-reorder``         114 s processor time, from   12 to 46
                                    284 s
C++ compile, fast code ``-Os``      About 1,860 s processor      45
C++ compile, fast code ``-O1``      971 s processor              12 to 45
C++ compile, fast code ``-O2``      2,215 s processor            8 to 17
Run, ``-Os``                        150 s processor              15
Run, ``-O1``                        47 to 49 s processor         7 to 40
Run, ``-O2``                        55 s processor               22
Run, ``-O1``, no zero-delay         34 to 36 s processor         7 to 40
Run, the same with                  36 to 37 s processor         7
``-fno-reorder``
Run, the same with ``--threads 2``  52 s wall, 101 s processor   13
Lint of ``lhs_top``, default        355 s                        7
Lint of ``lhs_top``, ``-fno-dfg``   74 s                         5
==================================  ===========================  ============

Every run of the table ended with the same checks and records. The coverage
files of the ``-Os`` and ``-O1`` builds are equal, and so are those with and
without ``-fno-reorder``. Without zero-delay scheduling two counters of one
combinational branch of ``lhs_sched`` differ by 16 evaluations of about
180,000, and every point hit in one run is hit in the other. ``--threads 2`` is not used, because the run
time goes to the assertions' sampling, the testbench classes and the
scheduling of their processes, which one thread runs.

The top-level and targets testbenches cannot share one build, because the
targets testbench selects its test package and leaves out the remote bitbang
server at compile time (``LHS_TARGETS``). In the simulator a run compiles the
top-level testbench in under a second, so its time is the simulation itself.

With these builds, under Verilator with coverage and three runs at a time,
the top-level and targets testbenches built in 372 s and 382 s side by side,
and the runs took the times below, against those of an earlier clean-clone
run of CI with the ``-Os`` builds on a loaded machine.

=============================  ==========  ==========
Run                            Now (s)     Before (s)
=============================  ==========  ==========
``top_soak`` seed 1            335         1,430
``top_soak`` seed 2            400         1,719
``top_utilization``            189         819
``targets_utilization``        179         736
``targets_cut_latency_mem`` 1  171         554
``targets_cut_latency_mem`` 2  196         648
=============================  ==========  ==========

Of the 29 top-level and targets runs of that campaign (both soak seeds, the
targets tests, ``top_commit``, ``top_mem_cover_points``, ``top_utilization``,
``top_plain_smoke`` and the four repair race tests), 28 passed and
``top_mem_repair_race_abort_d16``, then marked known under Verilator, failed
on the cycle that it missed before. The 364 unit runs all passed under
Verilator with coverage.

One ``.ci/run`` on a clean clone of the final RTL, with an empty HOME on
eight cores, took 28 minutes 27 s and ended with ``1482 passed, 0 failed``.
The steps took the times below. Coverage ran beside the others from the
start, so the total is its time. A ``make utilization`` run shared the
machine for its first ten minutes. The lint step now includes the
synchronizer input check, which takes about a minute on ``lhs_top``.

=========  ============  ========================================
Step       Time (s)      Result
=========  ============  ========================================
lint       286           3 passed
elab       4             3 passed
test       1,105         585 passed
formal     353           21 passed
mutants    114           113 passed
coverage   1,707         757 passed, 583 runs, 2 known failures
=========  ============  ========================================

The two known failures were the seeds of ``top_los_model_selftest`` under
Verilator. The run of the LOS RTL before the last fixes took 32 minutes 13 s
and ended with ``1457 passed, 0 failed``. In it ``top_soak`` seeds 1 and 2
took 158 s and 164 s in the simulator, and ``top_mem_repair_race_abort_d16``
passed under Verilator, so it is no longer marked known.
