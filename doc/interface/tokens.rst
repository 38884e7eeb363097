.. ============================================================================
.. tokens.rst
.. Token pricing, admission, grants and budget cuts
.. ============================================================================

8 Tokens and power
==================

Every session pays for its shift power in tokens. The session selector picks
queued commands whose partitions are free, and the token manager admits them,
grants them their start and their rate raises, and takes tokens back when the
power controller cuts the budget. The tokens that a session holds always cover
the fastest rate at which its engine may be shifting, and the sum over all
sessions (the held total) never exceeds the acknowledged budget.

In this section a cycle is one period of ``clk_i`` and an edge is its rising
edge. Cycle 0 is the first cycle after ``rst_ni`` is released. Register names
refer to section 4. Tables "in force" are the ones read back through the
``_IF`` registers, and the shadow tables are the ones written by software.

8.1 Pricing
-----------

A logic session of partition ``p`` with launch kind ``l`` in toggle mode ``m``
shifting at divider ``d`` costs

.. code-block:: text

   price(p, l, m, d) = ceil(base[p] x factor(l, m) x rate(d) / 128)

where ``base[p]`` is BASE_COST ``p`` (0 to 1,023), ``factor(l, m)`` is MODE_FACTOR
entry ``4l + m`` in eighths (0 to 15) and ``rate(d) = ceil(256 / d)``. Launch
kind 0 is launch-off-capture (LOC) and 1 launch-off-shift (LOS). Where this
section writes ``price(p, m, d)`` or ``factor(m)``, the session's own launch kind
is meant. The following
table gives ``rate(d)``.

=======  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
Divider  4   5   6   7   8   9   10  11  12  13  14  15  16
Rate     64  52  43  37  32  29  26  24  22  20  19  18  16
=======  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

TOK-1
  Prices are exact integers of 13 bits and are never saturated. The largest
  price is ``price = ceil(1023 x 15 x 64 / 128) = 7673`` tokens. A price above the
  budget never fits, so the grant that needs it is never made.

TOK-2
  From its admission until the engine reports its first load complete
  (UP_LOADED), a session is priced with ``max(factor(l, m), factor(LOC, PLAIN))``,
  because a chain-integrity flush runs in plain mode with staggered shifts and no
  launch edge. From UP_LOADED on it is priced with ``factor(l, m)``.

TOK-3
  The start cost of a command is ``price(p, l, m, 16)`` with the factor of TOK-2,
  that is ``ceil(base[p] x max(factor(l, m), factor(LOC, PLAIN)) / 8)``.

TOK-3a
  A memory session (section 11) is priced as MBS-8 gives. A session has the
  kind of the command that was admitted, and wherever this section uses
  ``price(p, m, d)`` or a start cost, a memory session takes its memory price.

TOK-4
  The covered divider of a session is the fastest divider at which its engine may
  be shifting: 16 at admission, the divider of every raise from the cycle it is
  granted, and 16 again once the engine confirms a throttle or pause, once it
  reports a stall, or at a resume grant. Prices used below are at the covered
  divider unless a divider is named.

8.2 Budget
----------

The power controller requests a budget level on ``pwr_level_i`` with a four-phase
handshake on ``pwr_req_i`` and ``pwr_ack_o``. It must hold ``pwr_level_i`` stable
from before it raises ``pwr_req_i`` until it sees ``pwr_ack_o`` high, and may
raise a new request only after ``pwr_ack_o`` has fallen. The budget of a level
is ``min(LEVEL_BUDGET[level], BUDGET_CAP)`` under the tables in force. After
reset the acknowledged level is 0, so sessions are admitted under level 0's
budget (1,023 tokens under the reset tables) until the first request.

A central reset ends the handshake in progress and drops ``pwr_ack_o`` (RST-1).
The controller must therefore keep a request that is high when ``rst_ni`` falls
high, with its level, until it sees ``pwr_ack_o`` rise after the reset, even if
it saw the acknowledge before the reset. The block takes such a request as a new
one when it leaves reset. A controller that dropped its request and raised the
next one while the block was in reset, or before the block saw the request low,
would have the two requests taken as one.

TOK-5
  The acknowledged budget is the budget of the last acknowledged level. The budget
  in force is the acknowledged budget, or the requested budget while a cut is
  pending. The held total never exceeds the acknowledged budget, and no grant
  raises it above the budget in force.

TOK-6
  A request whose budget is at least the acknowledged budget is a rise. It is
  acknowledged at once. Counting the first edge that samples ``pwr_req_i`` high
  as edge 0, ``pwr_ack_o`` rises at edge 3, so a monitor that samples at every
  edge first sees it high at edge 4. The acknowledged budget changes at edge 3.

TOK-7
  A request whose budget is below the acknowledged budget is a cut. From edge 3
  (counted as in TOK-6) every grant stops (TOK-18) and CUT_ACTIVE reads 1.
  ``pwr_ack_o`` rises once the held total fits the new budget, at most 3 cycles
  after the first cycle in which it fits, and the new budget becomes the
  acknowledged budget at the same edge.

TOK-8
  Counting the first edge that samples ``pwr_req_i`` low as edge 0, ``pwr_ack_o``
  falls at edge 2 and is first sampled low at edge 3. In the cycle a commit is
  applied and the 5 cycles after it (TOK-30), a decision on a request waits.

8.3 Admission
-------------

A command is admitted when its partition is free, it is the oldest such command
whose start cost fits, and no higher grant class (TOK-17) takes the cycle.
Admission books the whole start cost at once. It is not charged to the ramp.

TOK-9
  A command is eligible when all of these hold:

  * its partition's session-table row is IDLE and the partition is not held;
  * its partition, and every partition that shares a conflict group with it, is
    neither active (admitted and not yet ended) nor in flight;
  * no older queued command that is aged, fundable and whose row is IDLE and not
    held shares a conflict group or the partition with it (TOK-13);
  * the queue is enabled.

  A partition is in flight from the cycle its command is offered to the token
  manager until the admission is visible as active. Two commands that share a
  partition or a conflict group are therefore never admitted in consecutive
  cycles, and members of one conflict group are never active together. A change
  of CGROUP applies to later admissions only and stops no running session. A
  command cancelled in the cycle it is selected is not offered.

TOK-10
  Eligibility is registered. A command written into the queue in cycle ``c`` can
  be admitted in cycle ``c + 6`` at the earliest, and a change of the session
  table, the conflict groups, the ages or the budget reaches the selection within
  3 cycles.

TOK-11
  Among eligible commands that are fundable (TOK-14) and whose start cost fits the
  headroom (budget in force minus held total), the oldest is admitted. A younger
  command that fits goes ahead of an older one that does not. At most one command
  is admitted per cycle, and it leaves the queue.

TOK-12
  A queued command ages: it counts cycles from the cycle after it is written and
  is aged once the count reaches WAIT_BOUND, that is from cycle
  ``c + WAIT_BOUND + 1``. A WAIT_BOUND of 0 ages every command at once.

TOK-13
  An aged command that is fundable and whose row is IDLE and not held makes every
  younger command that shares its partition or one of its conflict groups
  ineligible until it is admitted or leaves the queue.

TOK-14
  A command is unfundable while its start cost exceeds RAMP_STEP in force or the
  budget in force. It is never admitted and never reserves. The first cycle in
  which a queued command is unfundable sets the UNFUNDABLE status bit. This
  happens once per command.

TOK-15
  The oldest aged command that is eligible apart from its tokens (TOK-9) and
  fundable reserves. While it reserves, no other command is admitted and no raise
  is granted, and running sessions are throttled as in TOK-27 until its start
  cost fits. The reservation takes effect one cycle after the command starts to
  reserve and ends one cycle after it stops, so one admission or raise can still
  be granted in the first cycle in which the command reserves. An aged command
  blocked by a conflict group does not reserve.

TOK-16
  A session paused by a cut or a stall whose pause has lasted WAIT_BOUND cycles
  reserves as in TOK-15, ahead of any command, provided its price at divider 16
  fits RAMP_STEP and the budget in force. The oldest such session reserves.

8.4 Grants
----------

A grant is all or nothing: a request is granted its whole amount or nothing, and
at most one grant of any class is made per cycle.

TOK-17
  Grants are served in this order of classes:

  #. start grants, resume grants and re-bookings, oldest session first;
  #. the admission of the reserving command (TOK-15);
  #. raises, oldest session first;
  #. other admissions, oldest command first.

  Within a class the oldest request that fits is served, so a request that does
  not fit never blocks one that does. Sessions are ordered by admission.

TOK-18
  No grant is made while a budget request waits for its decision (from edge 2,
  counted as in TOK-6, to the decision), while a cut is pending, while
  COMMIT_PENDING is 1, or in the 5 cycles after a commit is applied.

TOK-19
  A grant fits when its budget amount is at most the headroom and its ramp amount
  is at most the ramp allowance. The headroom and the allowance are registered,
  so no admission, resume, re-booking or raise is made in the cycle after a grant
  with a nonzero budget amount, and no start grant, resume or raise in the cycle
  after a grant with a nonzero ramp amount. The following table lists the
  amounts of each grant.

  ====================  ============================  ============================
  Grant                 Budget amount                 Ramp amount
  ====================  ============================  ============================
  Admission             start cost                    0
  Start grant           0                             tokens held
  Resume grant          ``price(p, m, 16)``           ``price(p, m, 16)``
  Re-booking            ``price(p, m, 16)``           0
  Raise to divider d    ``max(0, price(p, m, d) -     same as budget amount
                        held)``
  ====================  ============================  ============================

TOK-20
  The ramp amounts granted in any 272 consecutive cycles never exceed RAMP_STEP.
  A grant in cycle ``c`` fits the ramp only if its ramp amount, added to every
  ramp amount granted in cycles ``c - 271`` to ``c - 1``, is at most RAMP_STEP in
  force in cycle ``c``. The 16 cycles beyond the 256-cycle window of the
  requirements cover the spread of the delay from a grant to its first shift
  period at the partition ports (a full down FIFO and the wait for a rate
  point), so the current steps at the ports in any 256 cycles stay within
  RAMP_STEP. The allowance is kept in 8-cycle slots, and a grant in cycle ``c``
  returns to it from cycle ``c + 274`` to ``c + 281``. A commit that lowers
  RAMP_STEP keeps every amount already granted charged, so no ramp amount is
  granted until the amounts still charged fall below the new step. A commit that
  raises it makes the difference available at once. A repricing at a commit
  changes no engine's rate and is not charged.

TOK-21
  A session gets its start grant (SET_RATE with start = 1 and divider 16) only
  after its engine has reported ISO_STATUS READY. A session paused before its
  start grant is re-booked (no message) before it can get its start grant. A
  session paused after its start grant resumes with a resume grant (SET_RATE,
  start = 0, pause = 0, divider 16) that carries its current epoch. A session
  whose holding exceeds RAMP_STEP (after a commit that lowered it) waits for its
  start grant until RAMP_STEP is raised or the session ends.

TOK-22
  A raise lowers the divider by exactly one step, to no less than the command's
  target divider (target dividers below 4 are taken as 4, above 16 as 16). A
  raise is granted only after the engine has applied a SET_RATE of the session
  (a confirmation counted by TOK-23 since its admission) and while no rate
  change of the session is unconfirmed. An engine applies no SET_RATE before
  its start grant, so a pause that overtakes the start confirmation, whose
  confirmation then counts instead, does not stop the session raising after its
  resume. After a raise to ``d`` the session holds ``max(held, price(p, m, d))``.

  The ramp (TOK-20) is the only limit on how fast a session's rate rises. Every
  cycle of a gap between shift periods (a capture window with dead cycles, or a
  stalled pattern boundary) is a rate point (PAR-19), so an engine can take and
  confirm one raise in the gap and then take a second raise, granted after that
  confirmation, before the next shift period starts. When both raises were
  charged to the ramp, the divider changes by two steps between consecutive
  shift periods, which is allowed.

TOK-22a
  Prices are computed by two shared pricing units, one for the tables in force
  and one for the shadow tables, each taking one session per cycle. A session's
  prices are recomputed after any change of its covered divider, its pricing
  factor or the tables, and a raise, resume, re-booking or reservation of the
  session waits until they are in. The wait is 5 cycles for one session alone,
  or 8 cycles when a price of the session from before the change is still in
  the pricing unit, because the session is picked again only once that price
  has been written. It is at most ``NUM_SESS + 8`` cycles (32) when every
  session changes at once,
  plus one cycle for every admission or UP_LOADED of another session in the
  meantime, because a change of the pricing factor is served first. At a commit
  the shadow prices become the prices in force, so nothing waits after it.

8.5 Holdings
------------

A session's holding rises only at a grant and at a commit. The following table
lists every change of a holding.

==============================================  ==========================================
Event                                           Holding afterwards
==============================================  ==========================================
Admission                                       start cost
Resume grant or re-booking                      ``price(p, m, 16)``
Raise to divider d                              ``max(held, price(p, m, d))``
Confirmation of the newest throttle             ``min(held, price(p, m, 16))``, at once,
                                                or once the price is in (TOK-22a)
Confirmation of the newest pause                0
Pause of a session before its start grant       0, with no message
UP_STALL                                        0
UP_LOADED                                       ``min(held, price(p, m, covered divider))``
                                                with ``factor(m)``, once the price is in
                                                (TOK-22a)
Commit applied                                  repriced (TOK-30)
Session end                                     0
==============================================  ==========================================

TOK-23
  A confirmation (RATE_DONE) counts only if its seq equals the seq of the newest
  SET_RATE sent to the session, that SET_RATE is still unconfirmed, and no_effect
  is 0. Confirmations of older SET_RATE messages change nothing. A SET_RATE
  issued in the cycle in which a confirmation reaches the token manager is not
  yet sent, because the RATE_DONE left the link before it, so a throttle
  confirmation that meets a pause of its session still counts.

TOK-24
  Every SET_RATE of a session carries seq, which is 0 for its first message and
  rises by one (mod 256) with every message, and epoch, which is 0 at admission and
  takes the value reported by every UP_STALL.

8.6 Budget cuts
---------------

A cut is solved in parallel over all sessions. Throttles come first, newest
admission first, then pauses, newest first.

TOK-25
  Let the sessions be ordered by admission, ``now(s)`` be the holding of ``s``
  and ``low(s)`` be ``price(p, m, 16)`` for a session that has its start grant and
  is not paused, or its holding otherwise. While that price is being recomputed
  (TOK-22a), ``low(s)`` is the holding, so the solver assumes no saving for
  ``s`` and throttles or pauses more than it would once the price is in. For
  the new budget ``B``:

  * ``s`` is throttled to divider 16 if ``s`` and every older session at ``now``,
    with every newer session at ``low``, would not fit ``B``;
  * ``s`` is paused if ``s`` and every older session at ``low`` would not fit ``B``.

  So nothing is paused while every session at divider 16 fits.

TOK-26
  The solver decides at edge 7 (counted as in TOK-6), whether or not prices are
  being recomputed. The throttle and pause messages for every affected engine
  are handed to the session table together in the next cycle, or later for a
  partition whose control message slot is busy. A session paused before its
  start grant loses its holding at once without a message. A throttle is not
  sent to a session already at divider 16 or with a throttle or pause
  unconfirmed.

8.7 Reservations
----------------

TOK-27
  A reservation (TOK-15, TOK-16) with cost ``C`` throttles sessions as a cut to
  ``B - C`` would (TOK-25), where ``B`` is the budget in force, but never pauses a
  session. Other grants of classes 1 and 2 go on. ``C`` is checked against
  ``B`` one cycle ahead, so in the cycle after a commit or a cut lowers ``B``
  below ``C`` the reservation still stops grants but throttles nothing, and it
  ends at the next edge (TOK-14). The target ``B - C`` is therefore never
  above ``B``.

8.8 Commit
----------

TOK-28
  While COMMIT_PENDING is 1, grants stop and every session that is neither idle
  nor paused is repriced under the shadow tables at its covered divider (with
  the factor of TOK-2, or for a memory session with the shadow MEM_BASE_COST of
  TOK-3a). This includes a session that holds nothing because its start cost
  was 0, and a session whose pause is sent but not yet confirmed. A paused
  session is not repriced, because it is re-booked or resumed at the prices in
  force. The new budget is the budget of the acknowledged level under the
  shadow tables.

TOK-29
  If the repriced total fits the new budget, the commit is applied. Otherwise the
  sessions are throttled and paused as for a cut (TOK-25) with the repriced
  holdings and prices under the shadow tables against the new budget, while the
  tables in force stay in force, until the repriced total fits. A commit waits
  while a cut is pending.

TOK-30
  A commit is applied in one cycle. At its edge the shadow tables come into
  force, COMMIT_PENDING clears, and every session repriced by TOK-28 takes its
  repriced holding, whatever it held before. The commit is applied no earlier
  than 7 cycles after COMMIT_PENDING rises, after the shadow tables last changed
  and after the last shadow price of a session repriced by TOK-28 came in. It is
  decided one cycle before it is applied, and is not applied if the
  acknowledged level, the shadow tables or a shadow price change in that cycle.

8.9 Invariants
--------------

The following table lists the invariants checked by assertions in the design.

================================  ==============================================================
Invariant                         Statement
================================  ==============================================================
Token total                       The held total never exceeds the acknowledged budget, nor the
                                  budget in force while no cut is pending, and never rises
                                  while a cut is pending
Cut acknowledge                   A cut is acknowledged only when the held total fits its budget
Grant budget                      No grant raises the held total above the budget in force
Grant ramp                        The ramp amounts granted in any 272 cycles stay within
                                  RAMP_STEP in force at the last of them
All or nothing                    An idle or paused session holds nothing. Any other session
                                  holds at least its price at divider 16, and a running session
                                  at least its price at the covered divider
Raise spacing                     No raise is granted while a rate change of the session is
                                  unconfirmed
Conflict groups                   No two members of a conflict group are active or in flight
One admission                     At most one grant, and so one admission, per cycle
Handshakes                        ``pwr_ack_o`` rises only on a request and falls only without one.
                                  A rate message leaves only when the session table can take it
Commit                            A commit is applied only when the repriced total fits
================================  ==============================================================
