.. ============================================================================
.. partition.rst
.. Partition sequencing, scan and capture timing
.. ============================================================================

9 Partition interface
=====================

Each engine drives one partition through the sequencing ports (quiesce request and
acknowledge, clamp, reset request) and the scan ports (scan enable, 16 group shift
enables, two capture enables, 256 chain inputs and outputs). Every port is
synchronous to ``part_clk_i[p]`` except ``quiesce_ack_i[p]``, which is
synchronized. In this section a cycle is one period of ``part_clk_i[p]``, and an
edge is its rising edge.

The partition sequencer is reset only by ``part_por_ni[p]``, so the sequencing
outputs survive an engine reset. The scan outputs are reset by ``part_rst_ni[p]``
and are gated by the sequencer, so they reach the partition only while the
partition is quiesced, acknowledged and clamped. The memory and repair ports of
a memory session (section 11) pass the same gate. This section covers logic
sessions, and section 11 gives what differs in a memory session.

9.1 Sequencer states
--------------------

The following table lists the states reported in ISO_STATUS and the sequencing
outputs in each. Scan permission is the condition under which the scan and
capture enables may be high.

==============  =====  ===========  =====  =====  ==============================
State           Code   quiesce_req  clamp  reset  Leaves when
==============  =====  ===========  =====  =====  ==============================
IDLE            0      0            0      0      a session starts
QUIESCE         1      1            0      0      acknowledge seen, or timeout
CLAMP           2      1            1      0      after 4 cycles
READY           3      1            1      0      the test ends (scan permitted)
RESET           4      1            1      1      after 16 cycles
UNCLAMP         5      1            1      0      after 4 cycles
UNQUIESCE       6      1            0      0      after 4 cycles
ACK_WAIT        8      0            0      0      acknowledge seen low
HELD            7      1            1      1      RELEASE
==============  =====  ===========  =====  =====  ==============================

PAR-1
  ``quiesce_ack_i`` passes a two-flop synchronizer. An acknowledge that is high at
  edge E is seen by the sequencer at edge E+2. The acknowledge may be asynchronous
  to the partition clock.

PAR-2
  A session raises ``quiesce_req_o``. If the acknowledge is already seen high at
  that point (left over from an earlier request), the sequencer first waits in
  ACK_WAIT with ``quiesce_req_o`` low until it is seen low.

PAR-3
  ``clamp_o`` rises at the edge at which the acknowledge is first seen (edge E+2 of
  PAR-1). Scan permission starts four edges later. Scan and capture enables are
  never high before it.

PAR-4
  If the acknowledge has not been seen after ``quiesce_req_o`` has been high for
  65,535 cycles, the sequencer enters HELD with the timeout flag set, and ``clamp_o``
  and ``part_reset_o`` rise together at the edge that ends the 65,535th cycle. An
  acknowledge that arrives later is ignored.

PAR-5
  At the end of a test the sequencer leaves READY and drives ``part_reset_o`` high
  for exactly 16 cycles, with the clamp on and scan enable already low.
  ``clamp_o`` falls 4 cycles after ``part_reset_o`` falls, and ``quiesce_req_o``
  falls 4 cycles after ``clamp_o``. The sequencer then returns to IDLE once the
  acknowledge is seen low.

PAR-6
  An abort takes the sequencer from any state other than IDLE into HELD, where
  ``quiesce_req_o``, ``clamp_o`` and ``part_reset_o`` are high and every scan and
  capture enable is low. HELD is left only on RELEASE, which removes
  ``part_reset_o``, then ``clamp_o`` 4 cycles later, then ``quiesce_req_o`` 4
  cycles after that, and then waits for the acknowledge to be seen low. The
  timeout and engine-reset flags are cleared when HELD is left. An abort or
  RELEASE while the sequencer is IDLE has no effect.

PAR-7
  If the acknowledge is seen low while the sequencer is in CLAMP or READY, the
  sequencer enters HELD at that edge, and the scan and capture enables are low
  from the cycle in which it is seen low.

PAR-8
  While ``part_rst_ni`` is low, scan enable, every shift enable and both capture
  enables are low, from the assertion on. If the sequencer is in any state other
  than IDLE or HELD, it enters HELD with the engine-reset flag set within three
  edges. RELEASE has no effect until the engine reset has ended. An engine reset
  while the sequencer is IDLE leaves the partition alone, unless the engine took
  a START just before the assertion. ``quiesce_req_o`` can then rise one or two
  edges after the assertion, and the sequencer enters HELD with the engine-reset
  flag within three edges, as from any other state. The session ends with status
  ENGINE_RESET.

PAR-8a
  The repair port of a memory session (section 11) is not cleared by
  ``part_rst_ni`` directly. Its registers are reset only by ``part_por_ni``, and
  the engine reset reaches them through a copy of ``part_rst_ni`` that is
  synchronized to ``part_clk_i`` on assertion as well as release. A repair write
  under way when the engine reset is asserted is therefore either made whole,
  in one cycle with the ``rep_id_o`` and ``rep_data_o`` that the engine
  requested, or not made at all. ``rep_we_o`` is low from the fourth edge after
  the assertion at the latest and stays low until the reset has ended.

PAR-9
  ``part_por_ni`` low returns the sequencer to IDLE with every sequencing output
  and every scan and capture enable low. A session that was live is aborted with
  status INVALID_STATE. Once the power-on reset has ended, the sequencer spends
  one cycle in QUIESCE (``quiesce_req_o`` alone high), or in ACK_WAIT when the
  acknowledge is still seen high, and then enters HELD. A session whose release sequence of PAR-5 has started has compared every
  window, so it is not aborted. The power-on reset ends the release sequence, the
  sequencer stays in IDLE, and the session ends with its record and DONE as
  PAR-27 gives, as it does for an ABORT in that phase (PAR-28).

9.2 Shift timing
----------------

A shift period is ``d`` cycles long, where ``d`` is the divider in force (4 to 16).
``scan_en_o`` is high in every cycle of a shift period. Within a period group
``g`` has its shift enable high in exactly one cycle, at offset
``floor(g x d / 16)`` from the first cycle of the period. The following table gives
the offsets for three dividers.

=======  =====================================================
Divider  Offset of groups 0 to 15
=======  =====================================================
4        0 0 0 0 1 1 1 1 2 2 2 2 3 3 3 3
10       0 0 1 1 2 3 3 4 5 5 6 6 7 8 8 9
16       0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15
=======  =====================================================

PAR-10
  The partition shifts group ``g`` at the edge that ends a cycle in which
  ``shift_en_o[g]`` is high. It takes ``chain_in_o`` of the group's chains at that
  edge, and the engine samples ``chain_out_i`` of the group's chains at the same
  edge, before the shift.

PAR-11
  Within a shift period ``chain_in_o`` keeps the value it has in the period's
  first cycle, so every group of a period shifts in the same values. In cycles
  between shift periods it is free. The value shifted in during shift period ``k`` of a load
  (``k`` = 0 to L - 1) sits in cell ``L - 1 - k`` when the load ends, with cell 0
  next to the scan input.

PAR-12
  Every load has exactly L shift periods (L from descriptor word 0), every unload
  of a pattern overlaps the load of the next pattern, and the last pattern is
  followed by an unload of L shift periods alone. Consecutive shift periods of one
  load follow each other without idle cycles unless a pause is taken between them.

PAR-13
  The divider of a shift period is fixed in its first cycle and does not change
  within the period.

9.3 Capture window
------------------

In a launch-off-capture (LOC) session, after the last shift period of every
pattern load, ``scan_en_o`` falls and the capture window runs. A launch-off-shift
(LOS) session changes the last shift period and the window as section 9.3.1
gives. Descriptor word 1 programs it with the number of dead cycles
before the pairs (0 to 7), the order of the launch-off-capture pairs and the
number of dead cycles after them (0 to 7). A full-rate pair is two
``capture_full_o`` pulses on consecutive cycles. A half-rate pair is two
``capture_half_o`` pulses with one cycle between them. The following table gives
the pulses for each order, where F is a full-rate pulse, H a half-rate pulse and a
dot a cycle without a pulse.

============  ====  ===========
Order         Code  Pulses
============  ====  ===========
FULL          0     ``FF``
HALF          1     ``H.H``
FULL_HALF     2     ``FFH.H``
HALF_FULL     3     ``H.HFF``
============  ====  ===========

PAR-14
  The window starts in the cycle after the last cycle of the load's last shift
  period. Its first ``dead_before`` cycles have no pulse, then the pulses of the
  table follow, then ``dead_after`` cycles without a pulse. ``scan_en_o`` is low
  from the first cycle of the window until the first cycle of the next shift
  period, and is never high together with a capture enable.

PAR-15
  Without a stall or pause, the next shift period starts in cycle W+5, where W
  is the last cycle of the window, so cycles W+1 to W+4 are idle. After the
  flush, the first load starts after 3 idle cycles with ``scan_en_o`` high.

9.3.1 Launch-off-shift patterns
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A session runs LOS patterns when its START has LAUNCH set (payload bit 8). Seeds,
the PRPG, the phase shifter, low-toggle hold, X-masking, compaction, signature
windows, the flush and the final unload are the same as in LOC. Only the last
shift period of each pattern load and the capture window after it change. In the
following table the window cycles are counted from 1, the first cycle after the
launch edge.

============  ====  ======================================================
Order         Code  LOS window
============  ====  ======================================================
FULL          0     ``capture_full_o`` in cycle 1
HALF          1     ``capture_half_o`` in cycle 2, cycle 1 without a pulse
FULL_HALF     2     ``capture_full_o`` in cycle 1, ``capture_half_o`` in cycle 2
HALF_FULL     3     Not allowed (PAR-36)
============  ====  ======================================================

PAR-32
  The last shift period of every load of a LOS session is the launch period. It
  lasts ``d + dead_before`` cycles, where ``d`` is the divider in force in its
  first cycle, with ``scan_en_o`` high in every cycle and ``chain_in_o`` as
  PAR-11 gives for the load's last shift period. Every ``shift_en_o[g]`` is high
  in the last cycle of the period only, all 16 together, and low in its other
  cycles. The edge that ends that cycle is the launch edge. The engine samples
  every chain output at it (PAR-10). The earlier shift periods of the load keep
  the stagger of 9.2, and a load of one shift period is a launch period alone.
  The flush and the final unload have no launch period.

PAR-33
  The LOS window starts in the cycle after the launch edge, with ``scan_en_o``
  low from its first cycle until the first cycle of the next shift period. Its
  pulses are those of the table above, each a single pulse, so every
  ``capture_full_o`` pulse is one partition cycle after the launch edge and every
  ``capture_half_o`` pulse two. ``dead_after`` cycles without a pulse follow the
  last pulse, and the next shift period starts as PAR-15 gives. ``dead_before``
  adds no cycle to the window.

PAR-34
  The rate points of a LOS session are those of PAR-19, with these changes. Every
  cycle of a launch period but its last is a rate point, and its last cycle is
  not. A rate taken in a launch period that changes the divider or pauses
  ends the period at the end of the cycle in which it is taken. The period then
  starts again in the next cycle, or in the cycle after the resume for a
  pause, and again lasts ``d + dead_before`` cycles at the divider then in
  force, with the same chain inputs and no PRPG step, and ends with the launch
  edge. A rate taken in cycle ``k`` of the first try (counted from 0) therefore
  gives a launch period of ``k + 1 + d' + dead_before`` cycles in all, plus the
  paused cycles, where ``d'`` is the new divider. While paused there, ``scan_en_o`` stays high and every shift and
  capture enable is low. In the window, the cycle of the last capture pulse and
  every later cycle are rate points, and no earlier cycle is. No rate, pause or
  stall therefore falls between a launch edge and the last capture pulse of its
  window.

PAR-35
  In a LOS session the stalls of PAR-22 (a missing seed, no free signature
  buffer entry) and the self-pause after a stall of ``d + 2`` cycles are taken
  only at the pattern boundary after a window, before the first shift period of
  the next load. The restart after such a pause begins with a whole shift
  period, so it never falls between a launch edge and its captures.

PAR-36
  A START with LAUNCH set whose configuration has ORDER HALF_FULL is answered as
  PAR-23 gives for a START that does not match its configuration. The
  configuration is dropped, and the partition is left alone. The central descriptor check refuses such a session before
  the partition is touched, so it arrives only after a fault.

9.4 Flush
---------

When the descriptor sets the flush bit, the engine shifts a fixed pattern through
every chain before the first pattern load.

PAR-16
  The flush has exactly L + 4 shift periods. In flush period ``k`` every chain
  input is 0 when ``k mod 4`` is 0 or 1 and 1 when it is 2 or 3. Scan enable and
  the stagger follow 9.2, and no capture window follows the flush.

PAR-17
  In flush periods ``L + j`` (``j`` = 0 to 3) every chain output is compared, at
  its group's shift edge, with the bit shifted in at period ``j`` (0, 0, 1, 1).
  A chain fails if any of its four compares differs. The result has a pass flag
  (every chain passed) and the lowest failing chain number (0 when all pass).

PAR-18
  The first pattern load starts after the flush, so the partition sees
  ``2 x L + 4`` shift periods before its first capture window.

9.5 Rates and pause
-------------------

The engine runs at the divider and pause state set by SET_RATE. A new rate is
taken at the next rate point.

PAR-19
  Rate points are every cycle in which no shift period or window runs (before
  the first shift, at a stalled pattern boundary, after the final unload) and the
  last cycle of every shift period and of every window. Inside a window, a cycle
  is a rate point when the next step is a dead cycle or a launch pulse. No rate
  is therefore taken from the launch pulse of a pair until its capture pulse.

PAR-20
  A pause taken at a shift-period boundary stops before the next period:
  ``scan_en_o`` stays high and every shift and capture enable is low. A pause
  taken in a window holds the window before the next dead cycle or launch pulse
  with ``scan_en_o`` low. Resume continues from the same point, so the number of
  shift periods per load and the pulses of every window are as without the pause.
  A pause never separates the two pulses of a pair.

PAR-21
  The divider of a rate taken inside a window is used from the next shift period.
  RATE_DONE for a SET_RATE is sent only after its rate has been taken. If several
  SET_RATE messages arrive before a rate point, the last one is taken and each is
  confirmed once, in arrival order, with the rate in force.
  Because every cycle between shift periods is a rate point, two raises taken
  in one such gap can change the divider by two steps between consecutive shift
  periods, which TOK-22 allows when both were charged to the ramp.

PAR-22
  If the next seed (per-pattern reseed) or a free signature-buffer entry (at a
  load whose unload closes a window) is missing at a pattern boundary, the engine
  stalls there with every shift and capture enable low and counts one stall. If
  the stall lasts ``d + 2`` cycles, the engine pauses itself. It increments its
  epoch and sends UP_STALL with the new epoch. It stays paused until a SET_RATE
  with the new epoch and pause clear arrives, whatever happens to the missing
  data.

9.6 Link messages
-----------------

The following table lists what the engine does with each message from the
central side. A session is live from START until its DONE or ABORTED has been
written to the up link.

=============  =======================================================================
Message        Engine action
=============  =======================================================================
CONFIG         Five words in order, descriptor words 0 to 4, or for a memory session
               4 + 2 x COUNT words (section 11.4). A word 0 with MAGIC 0x4D42 starts
               a memory configuration, any other word 0 a logic one. A word with a
               tag other than the words being collected, or any word once the
               configuration is complete, starts a new configuration. Ignored
               while a session is live
MASK           Written to the mask memory if its tag matches the configuration,
               before START only
SEED           Written to the seed memory if its tag matches the configuration
EXPECTED       Written to the signature buffer if its tag matches the configuration
START          Starts the session if a complete configuration with the same tag and
               of the kind in payload bit 7 (KIND) has arrived. Payload bits 1:0
               are the toggle mode of a logic command and bit 8 (LAUNCH) its
               launch kind, 0 in a memory START
SET_RATE       Applied if a session is live and its tag and epoch match, else
               confirmed with ``no_effect`` set
ABORT          Aborts a live session with the same tag, else answered with ABORTED
               and ``no_effect`` set. It also drops a configuration of that tag that
               has no START yet
RELEASE        Releases a held partition while no session is live. Always answered
               with ISO_STATUS
MEM_CRED       Adds payload bits 7:0 to the memory result credit if its tag is that
               of the last memory configuration, also after DONE or ABORTED
               (MBS-18). Ignored otherwise
=============  =======================================================================

PAR-23
  A START whose tag or kind does not match a complete configuration is
  answered with ABORTED (status INVALID_STATE, ``no_effect`` set) and leaves
  the partition alone. A START that arrives while a session is live aborts it
  with status INVALID_STATE.

PAR-24
  After START the engine raises ``quiesce_req_o`` and waits for READY. It shifts
  only after it has both READY and a start grant (SET_RATE with ``start`` set).
  The first shift period runs at the divider of the grant.

PAR-25
  ISO_STATUS carries the sequencer state and its flags (live, held, timeout,
  engine reset) and the unverified-repair flag of PAR-25a in payload bit 12. It
  is sent for every change of these, once each time the link comes up, and once
  for every RELEASE.

PAR-25a
  The unverified-repair flag is set when a live session is aborted for any cause
  of PAR-28 while a memory of the partition holds a new repair word that is not
  verified. A word is new when it is not the memory's PRIOR word, it counts only
  once ``rep_we_o`` has carried it to the partition, and it is verified when the
  verify pass of its memory ends with no fail. A write of the memory's PRIOR
  word makes the memory's word verified again. The flag is set before the held
  state is first reported after the abort, also when that report follows the
  return of the link. An engine reset never sets the flag and clears neither
  the flag nor the engine's note of an unverified word, so an abort of a later
  session sets the flag while that word is still loaded. Only ``part_por_ni``
  and the START of the next memory session clear the flag.

PAR-26
  UP_LOADED is sent once per session, at the start of the first capture window,
  when the flush (if any) and the first pattern load are complete.

PAR-27
  At the end of a session the engine waits until every signature window has been
  compared, runs the release sequence of PAR-5 and, once the sequencer is IDLE
  again, sends four RESULT words (beats 0 to 3 of the record) and then DONE.

PAR-28
  An abort (ABORT, a quiesce timeout, a lost acknowledge, the sequencer leaving
  READY on its own, a partition power-on reset while live and before the
  release sequence (PAR-9), the link
  going down while live, or a START while live) stops every enable at the next
  edge, takes the sequencer to HELD and then sends ABORTED with the status in
  payload bits 3:0 (SOFTWARE_ABORT, QUIESCE_TIMEOUT, INVALID_STATE or
  CENTRAL_RESET) and ``no_effect`` in bit 4. The status is SOFTWARE_ABORT for an
  ABORT, QUIESCE_TIMEOUT for a quiesce timeout, CENTRAL_RESET for the link going
  down, and INVALID_STATE for every other cause, a lost acknowledge (PAR-7)
  included. When the link is down the ABORTED message is dropped,
  and the held state is reported by ISO_STATUS when the link comes back up. An
  ABORT that arrives once every window has been compared (the release sequence
  of PAR-5 has started) has no effect. The session ends with DONE, and the
  ABORTED answer with ``no_effect`` set follows the DONE.

PAR-29
  The down link is held for one cycle after the fifth CONFIG word of a logic
  configuration, for one cycle while the seed memory port serves a prefetch,
  while four rate confirmations wait to be sent and another SET_RATE arrives,
  and while three ABORT answers with no effect wait to be sent. It is never
  held otherwise, in a memory configuration or session neither.

9.7 Record fields
-----------------

The engine fills the following fields of the record it sends in RESULT.

==============  ==================================================================
Field           Definition
==============  ==================================================================
patterns        Number of capture windows completed
pass            No signature window failed and, when the flush ran, the flush
                passed
flush_run       The descriptor's flush bit
flush_pass      The flush ran and every chain passed
flush_chain     Lowest failing chain of the flush, 0 when it passed or did
                not run
cycles          Cycles from the one after the start grant is decoded to the last
                cycle of the final unload, pauses and stalls included, saturating
throttles       Rates taken from SET_RATE that paused the engine or raised its
                divider, counted over the same cycles as ``cycles`` and
                saturating at 65,535. A resume is never counted, so the
                return at divider 16 after a pause or after the engine's own
                pause at a stall (PAR-22) is not a throttle
stalls          Stalls at pattern boundaries (PAR-22), each counted once,
                saturating at 65,535
windows         Signature windows closed
fail_window     First failing window, all ones when none failed
signature       The MISR after the final unload
status          PASS when ``pass`` is set, else FAIL
==============  ==================================================================

9.8 Datapath events
-------------------

The engine drives the stimulus and response blocks with the following events.
They fix how the PRPG and MISR sequences line up with the shift periods.

PAR-30
  The PRPG is loaded from the descriptor when the fifth CONFIG word has arrived.
  In reseed mode the next seed is taken at the start of each pattern load. The
  engine gives the stimulus exactly one step in the last cycle before each shift
  period of a load. A step registers the phase shifter output of the current
  PRPG value as the chain inputs and then advances the PRPG, so the chain inputs
  of load period ``k`` come from the PRPG value ``k`` steps after the load's
  start value (the seed in reseed mode, else the value left by the previous
  load). There is no step during the flush or the final unload, where the
  stimulus keeps its chain inputs and the port follows PAR-11.

PAR-31
  The MISR takes the outputs captured during an unload shift period in the last
  cycle of that period. An unload completes with the last period of the load that
  it overlaps, and the signature window logic sees it in the following cycle.

9.9 Debug segment
-----------------

The debug segment is a 224-bit register in the ``tck_i`` domain. Capture-DR loads
a snapshot of the engine state and Shift-DR shifts it out on ``dbg_tdo_o``, bit 0
first. The snapshot is refreshed continuously through a four-phase handshake.
With TCK at 50 MHz and the engine clock at 600 MHz it is at most 12 TCK cycles
old when it is captured, and every capture holds one whole snapshot. After a TAP
reset the segment reads as zero until the first snapshot has crossed. The
following table lists its fields.

=========  ====================================================================
Bits       Field
=========  ====================================================================
3:0        Engine sequencer state (0 idle)
7:4        Partition sequencer state, codes of 9.1
8          Session live
9          Rate in force is paused
10         Stalled at a pattern boundary
11         Partition held
12         Quiesce timeout flag
13         Engine reset flag
14         Launch kind of the last session started (1 LOS, 0 after a memory
           session), unchanged by a refused START
15         Zero
36:16      Pattern counter
47:37      Zero
111:48     Stimulus PRPG state, bit 48 holding PRPG bit 0
175:112    MISR
223:176    Memory BIST state, section 11.11
=========  ====================================================================

The PRPG field holds the state whose phase shift gives the chain inputs of the
next shift period. It is the seed after a load or a reseed and steps once per
shift period. It keeps its value while the session is paused and after the
session ends, and an engine reset clears it.
