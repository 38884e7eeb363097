.. ============================================================================
.. architecture.rst
.. Structure of the design and its internal interfaces
.. ============================================================================

#########################
Lahnstein-LBIST design
#########################

1 Structure
===========

The design is one central controller, ``lhs_core``, and 24 partition engines,
``lhs_eng``, joined by 24 asynchronous links. ``lhs_top`` holds them and
carries the ports listed in the interface specification. The central
controller decides which partitions test and at what shift rate, and it owns
every memory transfer. An engine isolates its partition, generates the
patterns, drives the chains and compacts the responses. Every engine has its
own clock, so the engines and the central controller are placed and timed
separately.

.. code-block:: text

   lhs_top
   +-- lhs_core                       clk_i, 300 MHz
   |   +-- lhs_regs                   APB4 and TAP access, decode, status
   |   |   +-- lhs_cmd_queue          16 commands, age matrix, periodic timers
   |   |   +-- lhs_regs_tmpl          periodic templates and periods
   |   |   +-- lhs_regs_tables        shadow and in-force tables, commit
   |   |   +-- lhs_regs_irq           interrupt and fault causes
   |   +-- lhs_tap                    TAP, register access, SIB chain (tck_i)
   |   +-- lhs_sched                  eligibility, aging, selection
   |   +-- lhs_pwr                    pricing per launch kind, grants, ramp, cuts,
   |   |                              budget handshake
   |   +-- lhs_sess                   session table, central ends of 24 links
   |   +-- lhs_dma                    AXI4 reads and record writes
   |   +-- lhs_log                    record ring, RAS reports, events
   +-- lhs_eng x 24                   part_clk_i[p], 600 MHz
       +-- link ends                  down reader, up writer
       +-- lhs_iso                    quiesce, clamp, reset (part_por_ni)
       +-- lhs_occ                    scan enable, shift and capture enables,
       |                              launch period and LOS window
       +-- lhs_stim                   PRPG, phase shifter, seed ring, low toggle
       +-- lhs_resp                   X-mask, compactor, MISR, signature buffer

The unit boundaries follow the clock domains and the timing. The central units
exchange packed structs from ``lhs_pkg`` (``lhs_cfg_t``, ``lhs_tables_t``,
``lhs_cmd_t``, ``lhs_part_status_t``, ``lhs_pwr_status_t``,
``lhs_events_t``), and every per-partition signal between them is a vector of
24, so no unit handles one session at a time.

2 Clock domains and crossings
=============================

Four wrappers carry every crossing: ``lhs_sync`` (two flops, for levels and
Gray codes), ``lhs_reset_sync`` (asynchronous assertion, synchronous release),
``lhs_hs_sync`` (four-phase request and acknowledge with held data, used for
the budget level and for TAP register access) and the two halves of
``lhs_link_fifo`` (``lhs_link_fifo_wr`` in the writer's domain with the storage
and write pointer, ``lhs_link_fifo_rd`` in the reader's domain). The halves of
one FIFO meet only through ``link_fwd_t`` and ``link_bwd_t``.

A reset of one domain must never change, between clock edges, a flop that the
other domain samples. Besides its pointer, each half of a link FIFO sends its
peer a control bundle (``link_ctrl_t``), produced by the shared module
``lhs_link_resync``, with two 2-bit Gray request counters (stop and go),
2-bit echoes of the peer's stop and go, and two hold flags, pending and held.
Every field passes a two-flop synchronizer. The counters, the echoes and the
pointer are sampled by the peer, so they take no asynchronous reset and are
cleared on the half's own clock. The storage has no reset. The phase, the
cycle count, the stopped flag, the hold flags and the synchronizers are reset
by the half's own reset.

A reset sets the half's pending and held flags. A half holds while it or its
peer is pending. It is then down, serves nothing and restarts in SETTLE. It
clears its counters, echoes and pointer while it sees the peer held, which
also ends its own pending, and from that clear on it shows itself held. A
half therefore clears only while the peer ignores its copies, and leaves the
hold only once both halves have cleared. The values that these flops take at
power-up are never used. Every clear is taken on the clock, so no reset pulse
of the two domains, however short or however close to the other, can leave a
flop half cleared. A half whose peer's clock is stopped stays in the hold.

After the hold a half stays in SETTLE for three of its own cycles while its
synchronizers refill, and serves nothing. It then increments stop and waits in
ASK_STOP until the peer's echo of stop matches, clears its own pointer,
increments go and waits in ASK_GO for that echo. It holds for two cycles in
HOLD and enters UP, unless it is stopped. Outside SETTLE a half serves its peer
every cycle, stop before go. A new peer stop is echoed, clears the half's own
pointer, sets the stopped flag and sends UP or HOLD back to HOLD. A new peer go
is echoed and clears the stopped flag. The writer accepts writes and the reader
presents data only in UP. A message in the FIFO when either side is reset is
lost. It can still be delivered until the reader sees the writer pending, and
never after that. The protocol is checked with the model ``lhs_link_reset.m``,
which covers every interleaving of the two clocks and of up to two resets.

The partition sequencer ``lhs_iso`` is reset only by the partition power-on
reset. Its inputs from the rest of the engine are one-hot levels whose reset
value is the safe one, and they pass a synchronizer on the power-on reset, so
an engine reset can only withdraw a request.

The sequencer state comes back to the engine through a synchronizer and one
more register stage, which reads the reset code while the synchronized
power-on reset is seen, because that reset can strike while the binary state
code is being sampled and tear it. The engine therefore sees the sequencer
three cycles late. A power-on reset seen before the release sequence of a
session has started aborts the session, whatever the sequencer state.

3 Session flow
==============

A session goes through the following steps. Each step is pipelined over all
partitions.

1. A command enters the queue from APB or from a periodic timer. A logic
   command carries its launch kind, launch-off-capture (LOC) or
   launch-off-shift (LOS). A trigger for a partition that already has a queued
   command of the same kind and launch kind merges with that command.
2. ``lhs_sched`` registers an eligible bit for every queue entry and offers the
   oldest eligible entry whose start cost fits the headroom.
3. ``lhs_pwr`` admits it and books its divider-16 start cost against the
   budget. The session-table row becomes ADMITTED and gets a new tag.
4. ``lhs_dma`` fetches the descriptor. ``lhs_sess`` checks it and sends the
   configuration words into the link, then the mask beats, then START, which
   carries the toggle mode, target divider, kind and launch kind.
5. The engine quiesces and clamps the partition and reports it ready.
   ``lhs_pwr`` sends the start grant, charged to the ramp allowance.
6. The engine runs the flush, if programmed, and the patterns, while seeds and
   expected signatures stream under credit. ``lhs_pwr`` raises the rate one
   divider step at a time.
7. After the final unload the engine compares the last window, releases the
   partition in reverse order and sends its results and DONE.
8. The tokens are released, ``lhs_log`` writes the record with the session's
   launch kind and sends any RAS report, and the row returns to IDLE.

4 Rate protocol
===============

Every rate change is a SET_RATE message with a sequence number and an epoch.
The engine applies it at the next shift-period boundary, or at once if it has
not yet shifted, and confirms it exactly once. A change that is superseded
before its boundary is confirmed at once with no effect. The central side
lowers a holding only on the confirmation of the newest change sent, so the
cost an engine runs at never exceeds what it holds. A stall longer than one
shift period makes the engine pause itself under a new epoch, and it ignores
every older change until a resume grant of that epoch arrives. The model
``lhs_rate.m`` checks these rules with a cut, a raise, a stall and an abort
able to meet at any point.

5 Physical partitioning
=======================

The seed memory is two 256 x 64 macros and the mask memory one 64 x 256 macro,
both behind ``lhs_ram_sp``. The signature buffer and the link FIFOs are flops.
The datapath of an idle engine is clock-gated by ``lhs_clk_gate``, while the
link ends, ``lhs_iso`` and the debug segment stay clocked. The gate closes only
once no seed read or seed credit is in flight, because the link, which stays
clocked, would otherwise read a credit pulse held by the stopped clock. The
assertion ``a_gate_stops_quiet`` checks that every such pulse of the datapath is
low while the gate is closed.

6 Memory BIST
=============

A memory session uses the same queue, scheduler, token manager, session row,
link, sequencer and DMA as a logic session. What differs is the engine's
datapath and the number of records. In the engine, ``lhs_mbist`` takes the
place of ``lhs_occ``, ``lhs_stim`` and ``lhs_resp``, which stay idle, and the
memory port stays idle in a logic session. Both datapaths sit behind the same
clock gate.

.. code-block:: text

   lhs_eng
   +-- lhs_mbist                      memory sequencing, repair flow, results
       +-- March generator            elements, addresses, data, pacing
       +-- compare pipeline           fixed length per read latency, first fail
       +-- lhs_bira                   pre-stage and up to six analyzers
       +-- result queue               seed memory words 32 to 95, credit sender

The descriptor's memory entries and the memory results are kept in the seed
memory, which a memory session does not otherwise use. The entries take words
0 to 31 and the results words 32 to 95, four words per memory. Testing
therefore never waits for the record ring. The engine reports DONE, and the
token manager releases the tokens, as soon as the last memory is tested. The
queued results follow under a credit of one result, which the session row
returns each time the log takes its single result slot. The credit protocol,
with results before and after DONE, an abort, and a link loss that cuts a
result in half, is checked by the model ``lhs_mem_result.m``.

An address step issues its operations on consecutive cycles, and at divider 4
the next step follows at once, across element and background boundaries too.
At a slower divider the idle cycles owed by a step follow it. A rate change
waits only for the step's reads to be compared, so the analyzers and the fail
counters never hold a read in flight across a pause.

``lhs_bira`` sees each fail reduced to its row and its lowest four failing
bits. Because a memory has at most two spare IOs, a fail with more failing
bits can only be covered by a row, and the reduction loses nothing. Each
analyzer holds a copy of the repair word and the position in its fixed order
of spares, so one fail per cycle is sustained.

The repair outputs are registers on the partition's power-on reset, with
inputs that the engine reset forces low. An engine reset therefore ends a
repair write at the next edge instead of cutting it within the cycle, and a
repair loaded before the reset stays in the partition, as does the partition's
own repair register.


7 Launch-off-shift patterns
===========================

A logic session runs either LOC or LOS patterns, chosen by the launch bit of
its command or periodic template. LOS changes only the last shift period of
every pattern load and the capture window after it. Seeds, the PRPG, the
phase shifter, low-toggle hold, X-masking, compaction, signature windows, the
flush and the final unload are the same for both kinds, so ``lhs_stim`` and
``lhs_resp`` leave the launch kind unused.

7.1 Command, price and record
-----------------------------

The launch bit is kept in every queue entry and template of ``lhs_regs``. A
memory command or template stores it as 0, whatever software writes, so the
merge rule of ``lhs_cmd_queue`` compares equal bits for memory commands and a
memory trigger still merges with a queued memory command. The factor table
has eight entries, ``factor[launch][mode]``, under the same shadow and commit
as the other cost tables in ``lhs_regs_tables``.

``lhs_sched`` prices a command's start cost at divider 16 with
``max(factor(l, m), factor(LOC, PLAIN))``, because the flush runs in plain
mode with staggered shifts and no launch edge. The launch bit selects the
factor row straight from the queue entry's flop, so the select adds no logic
level ahead of the multiplier. ``lhs_pwr_sess`` keeps the launch kind of every
admitted session (LOC for a memory session), and ``lhs_pwr_pricer`` picks the
factor row with that registered bit beside the base cost, so its issue stage
keeps a single mode select. A session is priced with the floor above until its
first load ends (UP_LOADED) and with ``factor(l, m)`` after it.

The session-table row keeps the launch kind, sends it in bit 8 of the START
payload and returns it in the LAUNCH bit of the record for every status. The
descriptor check of ``lhs_sess_rules`` refuses a LOS session with ORDER
HALF_FULL as BAD_DESCRIPTOR at word 1, before the partition is touched.

7.2 Engine
----------

``lhs_eng_conf`` takes the launch kind from START into the engine
configuration, LOC for a memory START. A LOS START whose configuration has
ORDER HALF_FULL is refused as a START that does not match its configuration,
and the configuration is dropped. Bit 14 of the debug segment shows the launch
kind of the last session started.

``lhs_eng_ctrl`` marks the last shift period of every LOS load as the launch
period (``op_launch_o``) and queues the capture when the launch edge comes.
In LOS the last response bit of a pattern leaves at the next launch edge, so
the MISR update that closes a signature window falls inside the capture
window. Every stall (a full signature buffer, a missing seed) and the
self-pause after a long stall are therefore taken only at the pattern
boundary after the window, where ``lhs_occ`` has ended it.

``lhs_occ`` runs the launch period as a mode of its own. The period lasts
``d + DEAD_BEFORE`` cycles with scan enable high, and all 16 shift enables
are high together in its last cycle only. The extra length is kept minus one,
so the period's last phase is a single add to the divider. The window that
follows starts with scan enable low and has single pulses, full-rate one
cycle after the launch edge and half-rate two cycles after it, as ORDER
gives. Every cycle of the launch period before its last is a rate point, and
a rate change or pause taken there restarts the period at the divider then in
force. The launch cycle and the window up to its last pulse are no rate
points, so a pause never separates a launch from its capture and the wait for
a rate point is never longer than in LOC.
