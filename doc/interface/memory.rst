.. ============================================================================
.. memory.rst
.. Test programs, result records and AXI use
.. ============================================================================

6 Memory interface
==================

The block reads its test programs from memory and writes its results back through
the AXI4 manager port. A session's program is a descriptor of eight 64-bit words
and up to three streams that the descriptor points to: mask entries, seeds and
expected signatures. Reads fetch the descriptor first, then the streams in
bursts of up to 16 beats, with at most four reads outstanding. Every read has its
beats reserved in a central read buffer before it is issued, so the block never
stalls the R channel. The words are forwarded to the partition's engine as its
link has room.

When a session ends, its result record of four 64-bit words is written to a ring
of records in memory. A memory session (section 11) also writes a record for
each memory it tested, ahead of its session record. Software owns the ring's
base, size and tail, and the block owns its head. A full ring holds records back
until software frees a slot. Records are never dropped.

All words are little endian: bit 0 of a 64-bit word is bit 0 of the byte at the
word's address. A word's address is a multiple of 8.

6.1 Descriptor
--------------

The descriptor (``lhs_desc_t``) is 64 bytes long and starts at the address of the
session command. It is read as one burst of eight beats. The following table gives
its fields word by word. Section 7 gives the checks applied to it and the status of
a session whose descriptor fails them, and section 10 the use of each field by the
engine.

====  =======  ==============  ===============================================================
Word  Bits     Field           Description
====  =======  ==============  ===============================================================
0     15:0     MAGIC           0x4C42
0     26:16    CHAIN_LEN       Chain length in cells, 1 to 1,024
0     47:27    PATTERN_COUNT   Patterns in the session, 1 to 1,048,576
0     52:48    WINDOW_EXP      A signature window closes every 2^WINDOW_EXP patterns
0     53       FLUSH           Run the chain-integrity flush before the first pattern
0     54       RESEED          Load a new PRPG seed for every pattern
0     56:55    MASK_MODE       0 no mask, 1 mask entries from memory, 2 mask PRPG
0     63:57    MASK_COUNT      Number of mask entries in memory mask mode, 1 to 64
1     2:0      DEAD_BEFORE     Dead cycles before the capture pulses, 0 to 7
1     5:3      DEAD_AFTER      Dead cycles after the capture pulses, 0 to 7
1     7:6      ORDER           Capture order (``capture_order_e``)
1     63:8     Reserved        Must be 0
2     63:0     PRPG_SEED       Initial PRPG state
3     31:0     WEIGHT_SEED     Initial state of the low-toggle weighting PRPG
3     63:32    Reserved        Must be 0
4     63:0     MASK_SEED       Initial mask PRPG state
5     31:0     SEED_ADDR       Byte address of the seed stream
5     63:32    MASK_ADDR       Byte address of the mask entries
6     31:0     EXPECT_ADDR     Byte address of the expected signatures
6     63:32    Reserved        Must be 0
7     63:0     Reserved        Must be 0
====  =======  ==============  ===============================================================

MEM-1
  The descriptor address is taken with bits 5:0 cleared, so a logic descriptor
  and the first eight words of a memory descriptor never cross a 4 KB boundary.
  The stream addresses SEED_ADDR, MASK_ADDR and EXPECT_ADDR are taken with bits
  2:0 cleared.

MEM-2
  The descriptor is read as one INCR burst of eight beats (ARLEN 7). Its words
  reach the session table in order, word 0 first. The rest of a memory
  descriptor is read as MBS-5 gives, and its words follow in order. Every word
  of a memory descriptor waits in the read buffer until the session table has
  room for it, so the buffer holds the descriptor rather than the session
  table.

6.2 Streams
-----------

Each stream is a contiguous array of 64-bit words in memory, read in increasing
address order. The following table gives the layout of each stream and the number
of words read.

==========  ===========  ======================================  ===================================
Stream      Address      Layout                                  Words read
==========  ===========  ======================================  ===================================
Mask        MASK_ADDR    Entry ``e`` is four words at            4 x MASK_COUNT in memory mask
                         MASK_ADDR + 32e. Word ``j`` of an       mode, otherwise 0
                         entry covers chains 64j + 63 to 64j,
                         chain 64j in bit 0. A bit of 1 blocks
                         that chain
Seed        SEED_ADDR    One word per pattern, the PRPG seed of  PATTERN_COUNT with RESEED set and
                         that pattern. With MASK_MODE 2, two     MASK_MODE 0 or 1, 2 x PATTERN_COUNT
                         words per pattern: the PRPG seed, then  with RESEED set and MASK_MODE 2,
                         the mask PRPG seed                      otherwise 0
Expected    EXPECT_ADDR  One signature per window, in window     One per signature window
                         order                                   (section 10)
==========  ===========  ======================================  ===================================

MEM-3
  Every read is an INCR burst of 1 to 16 beats of 8 bytes that does not cross a
  4 KB boundary. Consecutive reads of one stream cover consecutive addresses, and
  no word of a stream is read twice.

MEM-4
  The mask stream of a session is read completely before any of its seed or
  expected words. START is sent to the engine only after every mask beat has been
  handed to the link (section 7).

MEM-5
  Seed and expected reads are limited by credits. A session starts with 512 seed
  credits and 32 expected credits, one per word. A read never asks for more words
  than the stream has credits left, and the engine returns credits as it frees
  seed memory and signature buffer entries. When both streams have credit, their
  reads alternate.

MEM-6
  The words of one session reach its engine in the order their reads were issued,
  so each stream arrives complete and in memory order, whatever order the AXI
  responses come back in. Words of different partitions are interleaved in any
  order.

6.3 Read scheduling
-------------------

The read buffer has four slots of 16 beats. A slot is taken when a read is issued
and freed when its last beat has been forwarded or dropped. The slot number is the
read's ARID.

MEM-7
  At most four reads are outstanding, each with its own ARID from 0 to 3. An ARID
  is used again only after every beat of its previous read has arrived.

MEM-8
  RREADY is low while ``rst_ni`` is low and until the internal reset is released
  at the second rising edge of ``clk_i`` after ``rst_ni`` rises (RST-1). It is
  high in every cycle from the third rising edge on. Read data of different IDs may
  come back in any order and interleaved beat by beat.

MEM-9
  A pending descriptor read, including every read of the rest of a memory
  descriptor, is issued before any stream read. Stream reads are
  served round robin among the partitions that have words left and, for seeds and
  expected signatures, credit left. A partition issues at most one read every
  second cycle.

MEM-9a
  The read buffer offers at most one stream word per cycle on ``data_valid``. A
  word can be offered from the third cycle after its R beat is accepted. The first
  word of a read can also be offered no earlier than the third cycle after the
  last word of the partition's previous read was taken. A partition is ready in a
  cycle when its next word can be offered and ``data_room`` of the partition is
  high in that cycle and in the cycle before. In every cycle in which a partition
  is ready, a stream word is offered, unless a descriptor word is given on
  ``desc_valid`` in that cycle. While a partition stays ready and is not served,
  no other partition is served twice. A partition alone in the buffer therefore
  receives a word in every cycle within a read, and each of ``k`` ready
  partitions receives one in every ``k`` cycles.

6.4 Result records
------------------

A record (``lhs_record_t``) is 32 bytes long and is written as one INCR burst of
four beats with every byte strobe set. Section 7 gives the meaning and values of
each field. The records of a memory session have the same size and the layouts
of section 11.10, with KIND set. The following table gives the places of the
fields of a logic session's record.

====  =======  ==============  ===============================================================
Beat  Bits     Field           Description
====  =======  ==============  ===============================================================
0     4:0      PART            Partition
0     5        KIND            0
0     7:6      Reserved        0
0     11:8     STATUS          Session status (``status_e``)
0     15:12    TAG             Session tag
0     16       PASS            Every signature window matched
0     17       FLUSH_PASS      The chain-integrity flush passed
0     18       FLUSH_RUN       The flush was run
0     19       LAUNCH          Launch kind of the session: 0 LOC, 1 LOS
0     31:20    Reserved        0
0     52:32    PATTERNS        Patterns run
0     63:53    Reserved        0
1     31:0     CYCLES          Partition cycles of the session
1     47:32    THROTTLES       Throttles and pauses taken (9.7)
1     63:48    STALLS          Stalls at pattern and window boundaries
2     20:0     FAIL_WINDOW     First failing window, all ones if none
2     41:21    WINDOWS         Signature windows compared
2     47:42    Reserved        0
2     55:48    FLUSH_CHAIN     Lowest failing chain of the flush, 0 when it passed or
                               did not run
2     63:56    Reserved        0
3     63:0     SIGNATURE       Final MISR signature
====  =======  ==============  ===============================================================

6.5 Record ring
---------------

The ring is an array of RING_SIZE slots of 32 bytes at RING_BASE (section 4). Slot
``s`` starts at RING_BASE + 32s. RING_HEAD is the slot that the next record written
completes, and RING_TAIL is the next slot software reads. The ring is empty when
RING_HEAD equals RING_TAIL. It holds at most RING_SIZE - 1 records, so a full ring
never looks empty.

MEM-10
  Records are written to consecutive slots in the order they are accepted,
  memory records included, wrapping from slot RING_SIZE - 1 to slot 0. A record
  is written to slot
  ``s`` only if (``s`` + 1) mod RING_SIZE differs from RING_TAIL, counting every
  record already written or in flight. Otherwise it waits, together with every
  record behind it, until software advances RING_TAIL.

MEM-11
  RING_HEAD advances by one slot, modulo RING_SIZE, when the write response of the
  record in slot RING_HEAD arrives, whatever the response. A record in slot ``s``
  is therefore complete in memory when RING_HEAD has moved past ``s``.

MEM-12
  Software reads the record in slot RING_TAIL while RING_TAIL differs from
  RING_HEAD, then writes RING_TAIL = (RING_TAIL + 1) mod RING_SIZE. RING_TAIL must
  stay below RING_SIZE.

MEM-13
  With RING_SIZE of 0 or 1 no record is written and every record waits.

MEM-14
  A change of RING_BASE or RING_SIZE sets RING_HEAD to 0. Software changes them only
  while no record is being written, and sets RING_TAIL to 0 with them. The central
  reset also sets RING_HEAD to 0.

MEM-15
  RING_BASE bits 4:0 are ignored.

6.6 Events and RAS reports
--------------------------

The block raises one set of events per record when the record's write response
arrives, and sends RAS reports for the same record at that time. A session
record is the one record of a logic session or the last record of a memory
session. The following table gives the events (MBS-24).

==============  ================================================================
Event           Raised for
==============  ================================================================
RECORD_WRITTEN  Every record, memory records included
SESSION_DONE    Every session record
SESSION_FAIL    Every session record whose STATUS is not PASS
RECORD_LOST     Every record whose write got an error response
==============  ================================================================

A RAS report (``lhs_ras_t``) of event RAS_SESSION is sent for every session
record whose STATUS is not PASS, and one of event RAS_RECORD_LOST for every
session record whose write failed. A memory record sends no report. Both
reports carry the record's partition, tag and status, and carry the record's
slot number in bits 11:0 of their INFO field. RAS_SESSION is event code 0 and
RAS_RECORD_LOST event code 1. No other event code is sent. The following table
gives the severity of each report.

======================  ========  ===============================================
Report                  Severity  Cause
======================  ========  ===============================================
STATUS FAIL             ERROR     A signature window did not match
STATUS BAD_DESCRIPTOR   WARN      The descriptor failed its checks
STATUS AXI_ERROR        ERROR     A read of the session got an error response
STATUS QUIESCE_TIMEOUT  WARN      The partition did not acknowledge its quiesce
STATUS SOFTWARE_ABORT   INFO      Software aborted the session
STATUS ENGINE_RESET     ERROR     The engine was reset during the session
STATUS CENTRAL_RESET    ERROR     The central controller was reset
STATUS INVALID_STATE    FATAL     The engine saw an invalid state
Other STATUS values     ERROR     Not produced
RAS_RECORD_LOST         ERROR     The record's write got an error response
======================  ========  ===============================================

MEM-16
  Reports leave in record order. For a record that has both, the RAS_SESSION
  report comes before the RAS_RECORD_LOST report. RECORD_WRITTEN,
  SESSION_DONE, SESSION_FAIL and RECORD_LOST of one record are raised in the
  same cycle.

MEM-17
  ``ras_valid_o`` stays high with stable ``ras_data_o`` until ``ras_ready_i`` is
  high. No report is ever dropped: while the report queue cannot take the reports
  of one more record, records wait.

6.7 AXI use
-----------

The following table gives the value of every AXI attribute that the block drives.

===================  ===========  =================================================
Signal               Value        Meaning
===================  ===========  =================================================
ARBURST, AWBURST     0b01         INCR
ARSIZE, AWSIZE       3            8 bytes per beat
ARLEN                0 to 15      1 to 16 beats
AWLEN                3            4 beats
ARCACHE, AWCACHE     0b0010       Normal, non-cacheable, non-bufferable
ARPROT, AWPROT       0b010        Unprivileged, non-secure, data
ARID                 0 to 3       Read buffer slot
AWID                 0            Single write ID
WSTRB                0xFF         Every byte written
===================  ===========  =================================================

MEM-18
  Every write is a 32-byte aligned burst of four beats. AW and the first W beat
  may be presented in the same cycle. The next record's address and data may be
  sent before the previous record's write response arrives, and the responses
  return in order because every write uses AWID 0. BREADY is high in every cycle
  from the third rising edge after ``rst_ni`` rises, as RREADY is (MEM-8).

MEM-19
  A non-bufferable write response means the record is in memory, so software may
  read a slot as soon as RING_HEAD has moved past it.

6.8 Errors
----------

A SLVERR or DECERR response is an error. An EXOKAY response is taken as OKAY.

MEM-20
  An error on any beat of a stream read ends the session's streams: the session
  table is told once, the session ends with status AXI_ERROR (section 7), and no
  word from the failing beat on, nor any later word of that session, reaches the
  engine. No further read is issued for the session. Its reads already issued
  still complete on the bus and their data is dropped.

MEM-21
  An error on a descriptor beat marks that beat and every later beat of the
  descriptor as failed, with data 0. The session ends with status AXI_ERROR before
  the partition is touched. In a memory descriptor read as several bursts the
  marking reaches the end of the failing burst, and the session ends at the
  first marked word in length (MBS-7).

MEM-22
  An error response to a record write counts the record as lost. Its slot is
  consumed all the same (MEM-11), so the slot holds stale data. RECORD_LOST is
  raised and a RAS_RECORD_LOST report is sent.

MEM-23
  When a session ends for any other reason, every read of it still to be issued is
  cancelled and its outstanding data is dropped. The partition's row returns to
  IDLE only once every read of the session has completed.

MEM-24
  A central reset abandons every read and write in flight. The AXI valid and ready
  outputs are low while ``rst_ni`` is low. Records not yet written are lost, and
  no event or report is raised for them.

6.9 Connection to the session table
-----------------------------------

Inside the central controller, ``lhs_dma`` serves the session table through the
signals below. They are given here because the unit testbenches check them. The
following table lists them.

=====================  ===  ===============================================================
Signal                 Dir  Description
=====================  ===  ===============================================================
desc_req               in   Fetch descriptor words of a partition: the address, the number
                            of words (1 to 63), the index of the first and whether the
                            words wait for ``desc_room``. Held until ``desc_req_ready``
desc_valid             out  One descriptor word with its partition, index 0 to 35 and error
                            flag. Never held back
desc_room              in   Per partition: a waiting descriptor word may be given in the
                            next cycle
stream_start           in   Start a session's streams: tag, and address and length of
                            each stream
data_valid             out  One stream word as a link message (DN_MASK, DN_SEED or
                            DN_EXPECTED) with the session's tag and partition
data_room              in   Per partition: the link takes a word this cycle
mask_done              out  Every mask beat of the partition's session has been taken
seed_credit            in   Seed credits returned for a partition, 1 to 512 words
exp_credit             in   Expected credits returned for a partition, 1 to 32 words
read_err               out  One pulse per session whose stream read got an error
stream_stop            in   The session is over. Its remaining streams are dropped
reads_idle             out  No read of the partition is outstanding or about to be issued
=====================  ===  ===============================================================

MEM-25
  A word offered on ``data_valid`` whose partition has no room is withdrawn and
  offered again later, so one blocked link never holds back another.

MEM-26
  A word offered in the cycle in which ``stream_stop`` is high may still be taken.
  No word of that session is offered after that cycle, and no descriptor word
  after the next cycle. A descriptor request of the partition that is not yet
  fully issued is cancelled. From the next cycle on, ``reads_idle`` counts every
  read of the session, including one issued in the cycle of the stop.

MEM-27
  ``mask_done`` is low while the partition has no live streams and after a read
  error. It rises at most three cycles after the cycle in which the last mask beat
  is taken, and two cycles after ``stream_start`` for a session without mask
  entries.
