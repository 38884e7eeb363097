.. ============================================================================
.. session.rst
.. Session flow, checks, aborts and records
.. ============================================================================

7 Session interface
===================

A session is one test of one partition. The central controller keeps a session
table with one row per partition. The row follows the session from its admission
to the hand-over of its result record, and it holds the central ends of the
partition's link: the writer of the down FIFO and the reader of the up FIFO. The
engine end of the link and the message formats are given in section 9 and in
``lhs_pkg`` (``lhs_msg_t``, ``dn_kind_e``, ``up_kind_e``, ``rate_msg_t``,
``iso_msg_t``). This section gives what the session table sends and accepts, and
what each session leaves in its record. In this section a cycle is one period of
``clk_i``.

7.1 Session flow
----------------

A session that runs to completion passes through these steps.

1. The token manager admits a queued command (section 8). The row leaves IDLE and
   the session gets its tag.
2. The descriptor is read (section 6.1) and checked as it arrives (7.3).
3. The memory streams of the session are started, and the five CONFIG words
   (descriptor words 0 to 4, in order) are written into the down FIFO, followed
   by the MASK beats in memory mask mode.
4. START is written once the CONFIG words and every MASK beat are in the FIFO and
   the session is not paused. The engine quiesces and clamps the partition and
   reports ISO_STATUS with state READY.
5. The token manager sends the start grant (SET_RATE with ``start`` set, divider
   16) and later raises. Seeds and expected signatures stream under credit.
6. The engine sends four RESULT words and DONE. The tokens are released, the
   record is handed to the log, and the row returns to IDLE once the record has
   been taken and no read of the session is outstanding.

A memory session (section 11) takes the same steps with three differences. Its
descriptor is read and checked word by word, and each word that passes is
written as a CONFIG word at once (MBS-5 to MBS-7). It starts no stream. Its
engine sends memory results under credit besides the RESULT word and DONE, and
the row hands the memory records to the log before the session record
(MBS-18 to MBS-21).

The row state is readable in PART_STATUS (section 4). The following table gives
the row states.

========  ====  ===============================================  ==================================
State     Code  Meaning                                          Left when
========  ====  ===============================================  ==================================
IDLE      0     No session                                       a command is admitted
ADMITTED  1     Descriptor requested, read or being checked      the check ends, or word 0 of a
                                                                 memory descriptor passes
STARTING  2     CONFIG, MASK and START being written. A memory   ISO_STATUS READY arrives
                descriptor is still read and checked
RUNNING   3     The engine runs the session                      DONE or ABORTED, or an abort
ENDING    4     ABORT written or waiting, session still live     ABORTED or DONE arrives
RECORD    5     Session over, records not yet all taken. A       SES-20 holds
                memory session waits here for its results
========  ====  ===============================================  ==================================

A session is live from its admission until it ends (ADMITTED to ENDING). The
ACTIVE register shows every row that is not IDLE. PART_STATUS KIND shows the
kind of the row's current or last session.

SES-1
  A partition is eligible for admission only while its row is IDLE, its link is
  up, its engine has reported its partition state (ISO_STATUS) since the link
  came up, and the partition is not held. After a central reset or a link
  recovery a partition is therefore not admitted before its engine's first
  ISO_STATUS has arrived.

SES-2
  Every admission gives the partition's row a new tag, the previous tag plus 1
  modulo 16. The first tag after a central reset is 1. Every message the session
  table sends for the session carries this tag, and PART_STATUS shows it from the
  admission on.

SES-3
  Each admission issues exactly one descriptor read, unless its descriptor
  address fails the first check of section 7.3. A memory descriptor of more
  than two memories issues one more request for its remaining words once its
  word 0 has passed (MBS-5). Up to four descriptors are read and checked at
  once, and a session waits in ADMITTED while four are in progress.

7.2 Messages to the engine
--------------------------

The session table writes at most one message per cycle into each down FIFO.
Control messages are ABORT, SET_RATE, START, RELEASE and MEM_CRED. Data
messages are CONFIG, MASK, SEED and EXPECTED.

SES-4
  A control message goes into the FIFO ahead of every data word not yet written,
  so it waits only for the entries already in the FIFO. A data word taken in the
  same cycle as the request for the control message may stand ahead of it. When
  several control messages wait, they are written in the order ABORT, SET_RATE,
  START, RELEASE, MEM_CRED.

SES-5
  START is written exactly once per session, after the five CONFIG words and
  all 4 x MASK_COUNT MASK beats (memory mask mode, otherwise none) are in the FIFO,
  and only while the session is not paused. In a memory session the CONFIG
  words are the 4 + 2 x COUNT descriptor words, and START follows the last
  entry word (MBS-7). Its payload (``start_msg_t``) holds the command's toggle
  mode in bits 1:0, its target divider in bits 6:2, its KIND in bit 7 and its
  LAUNCH in bit 8. The other bits are 0.

SES-6
  A SET_RATE that the token manager issues before START is in the FIFO is not
  sent. It is confirmed to the token manager in the next cycle with its payload
  unchanged. A pause (``pause`` = 1) granted this way holds START back until a
  SET_RATE with ``pause`` = 0 arrives, which is confirmed the same way. Every
  SET_RATE after START is forwarded to the engine and confirmed by the engine's
  RATE_DONE.

SES-7
  A SET_RATE issued while the session is ENDING, or for a partition with no live
  session, is dropped without a confirmation.

7.3 Descriptor checks
---------------------

The descriptor is checked word by word as its beats arrive. A descriptor that
fails any check, or whose read returns an error, ends the session before the
partition is touched: no CONFIG, START or stream read is issued for it. The
following table lists every check. MODE and LAUNCH are the toggle mode and the launch kind of
the session command, and the fields are those of section 6.1.

====  ================================================================================
Word  The descriptor fails when
====  ================================================================================
\-    The command's descriptor address has bits 5:0 other than 0 (no read is issued)
0     MAGIC is not 0x4C42
0     CHAIN_LEN is 0 or above 1,024
0     PATTERN_COUNT is 0 or above 1,048,576
0     WINDOW_EXP is above 20
0     MASK_MODE is 3
0     MASK_MODE is 1 and MASK_COUNT is 0 or above 64
1     Bits 63:8 are not 0
1     LAUNCH of the command is LOS and ORDER is HALF_FULL
2     PRPG_SEED is 0
3     Bits 63:32 are not 0
3     MODE is not plain and WEIGHT_SEED is 0
4     MASK_MODE is 2 and MASK_SEED is 0
5     RESEED is set and SEED_ADDR bits 2:0 are not 0
5     MASK_MODE is 1 and MASK_ADDR bits 2:0 are not 0
6     Bits 63:32 are not 0, or EXPECT_ADDR bits 2:0 are not 0
7     Any bit is not 0
====  ================================================================================

Fields that a mode does not use are not checked: WEIGHT_SEED in plain mode,
MASK_SEED outside mask PRPG mode, MASK_COUNT and MASK_ADDR outside memory mask
mode, and SEED_ADDR without RESEED.

A memory command's descriptor is checked by the rules of MBS-6 instead, one
word at a time as it arrives. Besides those rules, an entry's word 1 (PRIOR)
fails when both of its row entries are valid and hold the same row, or both
of its IO entries are valid and hold the same bit index. An entry that is not
valid is never compared, and a row entry and an IO entry of equal value do
not match. The first word that fails ends the session at once, and the words
before it may already be in the down FIFO. Words of the
first read past the descriptor's end are not checked, and an error response on
them is ignored. The session record of a memory session that ends here has the
layout of section 11.10 with every count 0.

SES-8
  A descriptor that fails a check ends its session with status BAD_DESCRIPTOR. A
  descriptor read with an error response on any beat ends its session with
  status AXI_ERROR, whatever the checks give. For a memory descriptor the
  status is that of the first failing word, in word order.

SES-9
  A passing logic descriptor starts the session's streams with these lengths in
  words: seeds PATTERN_COUNT with RESEED set (2 x PATTERN_COUNT with MASK_MODE
  2), else 0; mask beats 4 x MASK_COUNT in memory mask mode, else 0; expected
  signatures ceil(PATTERN_COUNT / 2^WINDOW_EXP). A memory session starts no
  stream.

7.4 Messages from the engine
----------------------------

The session table takes a message from every up FIFO in every cycle, whatever the
state of the log, the memory port or the token manager. Results wait in the row
until they are written. A row holds one memory result, and the credit of
MBS-18 keeps a second one from arriving before the log has taken the first. A
message acts on the session only if its tag equals the row's tag and the
session is live. The following table gives the effect of each kind.

==============  =======================================================================
Message         Effect
==============  =======================================================================
RATE_DONE       Confirms a SET_RATE to the token manager. Without ``no_effect``, sets
                PAUSED to ``pause`` and, when not paused, DIV to the divider
STALL           Reported to the token manager, which releases the session's tokens.
                Sets PAUSED
SEED_CRED       The count in bits 15:0 is added to the seed stream's credit
EXP_CRED        The count in bits 15:0 is added to the expected stream's credit
LOADED          Reported to the token manager (flush pricing, section 8)
ISO_STATUS      In STARTING with state READY, the session moves to RUNNING and the
                token manager is asked for the start grant
RESULT          Stored as the next of the four engine words of the record, or in a
                memory session as the RESULT word of MBS-20
DONE            Ends the session (SES-18). In a memory session bits 12:8 count its
                memory results
ABORTED         Ends the session (SES-13). In a memory session bits 12:8 count its
                memory results
MEM_RESULT      Stored as the next of the four words of the memory result
REPAIR          Kept as the session's unverified repair word (MBS-19)
==============  =======================================================================

SES-10
  Credits are taken from the session's admission on. Every other message in the
  table acts only after START has been written. A message with any other tag, or
  for a partition without a live session, has no effect on the session. Apart
  from that, MEM_RESULT and REPAIR of a memory session are also taken in RECORD
  until the last result counted by DONE or ABORTED has arrived.

SES-11
  Every ISO_STATUS, whatever its tag, sets HELD to its ``held`` bit and ISO to
  its ``state``. Every ABORTED with ``no_effect`` = 0, whatever its tag, sets
  HELD. Every ISO_STATUS whose ``unverified`` bit (payload bit 12) is 1,
  whatever its tag and the row's state, sets the partition's UNVERIFIED bit
  (REG-9a). This includes the report that an engine sends when its link comes
  up after a central reset, so a partition aborted with a loaded repair word
  that was never verified is shown again once the session row is lost.

7.5 Session end and aborts
--------------------------

A session ends exactly once. At its end the token manager is told to release the
session's tokens, the memory streams of the session are stopped, and the record
is built. The following table lists the statuses and when each is used.

=================  ====  ===========================================================
Status             Code  Used when
=================  ====  ===========================================================
PASS               0     DONE arrived and the engine's record word 0 says PASS
FAIL               1     DONE arrived and the engine's record word 0 says FAIL
BAD_DESCRIPTOR     2     The descriptor failed a check (SES-8)
AXI_ERROR          3     A read of the session got an error response (SES-8, SES-14)
QUIESCE_TIMEOUT    4     The engine aborted with this status
SOFTWARE_ABORT     5     Software aborted the session (SES-13)
ENGINE_RESET       6     The link went down during the session (SES-16)
CENTRAL_RESET      7     Not written: sessions live at a central reset leave no record
INVALID_STATE      8     The engine aborted with this status, or DONE did not follow
                         exactly four RESULT words carrying PASS or FAIL
=================  ====  ===========================================================

SES-12
  A software abort (ABORT register) acts only on a live session that is not yet
  ENDING. On any other partition it has no effect and sends no message.

SES-13
  Before START is in the down FIFO, an abort ends the session at once with status
  SOFTWARE_ABORT, and nothing is sent to the engine. After START, ABORT is
  written, the row goes to ENDING and the session ends when the engine answers.
  An ABORTED ends it with SOFTWARE_ABORT, and the partition is held when the
  ABORTED has ``no_effect`` = 0 (SES-11).

SES-14
  An error response on a stream read of a live session acts as SES-12 and SES-13
  with status AXI_ERROR instead of SOFTWARE_ABORT. When both arrive in the same
  cycle, the status is AXI_ERROR.

SES-15
  An abort and DONE can meet. The outcome depends only on the order in which the
  events reach the session table, as the following table gives. In every case
  the session has exactly one record and one end.

=========================================================  =================================
Order of events                                            Outcome
=========================================================  =================================
The abort arrives in a cycle after DONE was taken          No effect. Record PASS or FAIL
The abort and DONE are taken in the same cycle             DONE wins. Record PASS or FAIL
DONE arrives while ABORT is still waiting to be written    ABORT is dropped unsent. Record
                                                           PASS or FAIL, partition not held
DONE arrives after ABORT was written (the engine had       Record PASS or FAIL. The engine
finished first)                                            later answers ABORTED with
                                                           ``no_effect`` = 1, which is ignored
ABORTED arrives (the engine took ABORT while live)         Record SOFTWARE_ABORT (or
                                                           AXI_ERROR), partition held
=========================================================  =================================

SES-16
  When the link of a live session goes down (an engine reset, section 3), the
  session ends at once with status ENGINE_RESET and its tokens are released.
  Control messages not yet written are dropped. The ENGINE_RESET event is raised
  with the session's end, and LINK_DOWN with every fall of a link whatever the
  row's state. The engine reports the held state once the link is back up.
  When the link of a memory session falls in RECORD before its last result,
  the session's status becomes ENGINE_RESET, the ENGINE_RESET event is raised
  and the row finishes as MBS-21 gives, without a second end.

SES-17
  A software release (RELEASE register) acts only on a held partition whose link
  is up and that has no live session. It writes RELEASE, which the engine answers
  with ISO_STATUS. A release of any other partition has no effect.

7.6 Records
-----------

Each logic session hands one record (``lhs_record_t``, section 6.4) to the log.
A memory session hands one memory record for every result it received, then
its session record (section 11.10). The following table gives the source of
each field of a logic session's record.

==============  ==========================================  ==============================
Field           PASS and FAIL                               Every other status
==============  ==========================================  ==============================
PART            The partition                               The partition
STATUS          Section 7.5                                 Section 7.5
TAG             The session's tag                           The session's tag
LAUNCH          The command's launch kind                   The command's launch kind
Other fields    The engine's four RESULT words              0
==============  ==========================================  ==============================

SES-18
  DONE ends the session. The status is the STATUS field of the first RESULT word
  when that is PASS or FAIL and exactly four RESULT words arrived before DONE, and
  INVALID_STATE otherwise. With PASS or FAIL the record's other fields are the
  RESULT words unchanged, apart from PART, STATUS, TAG and LAUNCH. Memory
  records and the session record of a memory session have no LAUNCH field
  (section 11.10). In a memory session
  the status is INVALID_STATE unless exactly one RESULT word arrived before
  DONE, and otherwise follows MBS-23 once every counted result is written.

A memory record is the four words of the engine's result with PART, KIND and
TAG filled in and every reserved field 0. In a memory session's record,
UNVERIFIED and UNVERIFIED_INDEX are 0 while UNVERIFIED_VALID is 0. A memory
session that ends before START writes only its session record.

SES-19
  Records are offered to the log one at a time, round robin among the rows that
  hold one. An offered record stays valid and unchanged until the log takes it.
  Each memory record takes its own turn, so the records of different
  partitions interleave, while those of one session keep their order.

SES-20
  A row returns to IDLE only when the log has taken its record, no read of the
  session is outstanding at the memory port, the stop of its streams has been
  passed on, its descriptor is no longer being read or written into the link,
  and any MEM_CRED for the session is in the FIFO or dropped with its link.
  Until then no new session is admitted for the partition.

7.7 Resets
----------

SES-21
  A central reset returns every row to IDLE with tag 0 and HELD clear, and drops
  every record not yet taken. Every link goes down. When each link is back up,
  SES-1 keeps the partition out of admission until its engine has reported its
  state, and HELD then shows the partitions whose sessions were aborted by the
  reset. No message is written into a link before it is up, so a release or abort
  in the first cycles after the reset has no effect.

SES-22
  An engine reset is seen only as a fall of the link (SES-16). A partition whose
  row is IDLE is not affected. Messages in either FIFO of the link at that moment
  are lost, and credits of the session end with it.

SES-23
  A partition power-on reset and a TAP reset do not act on the session table.
