.. ============================================================================
.. mbist.rst
.. Memory BIST sessions, repair and memory records
.. ============================================================================

11 Memory BIST
==============

A memory session tests the embedded SRAMs of one partition through a memory
BIST port on the partition, one memory at a time, with a programmable March
algorithm at the partition clock. It analyzes the fails for repair, loads the
repair into the partition, tests again with the repair in place and reports one
record per memory and one for the session. Memory sessions are queued, selected,
priced, admitted, sequenced, aborted and reset exactly as logic sessions
(sections 4 to 9), except where this section says otherwise. A session's kind
(logic or memory) comes from its command.

In this section a cycle is one period of ``part_clk_i[p]`` unless it names
``clk_i``. Types are those of ``lhs_pkg``.

11.1 Partition ports
--------------------

Each partition has one memory port and one repair port, in the domain of
``part_clk_i[p]``. Every output is driven from a flip-flop through the
sequencer gate of PAR-7, as the scan enable is. The ports are listed in
section 2.6.

MBS-1
  ``mem_we_o`` and ``mem_re_o`` are never high together. Every memory port
  output is 0 while ``mem_en_o`` is low. ``mem_id_o`` is stable while
  ``mem_en_o`` is high between the first and last operation on a memory and its
  repair writes. ``mem_addr_o`` and ``mem_wdata_o`` are meaningful only with an
  operation and are 0 in cycles without one.

MBS-2
  A write in cycle ``t`` (``mem_we_o`` high) is taken by the memory at the edge
  that ends cycle ``t``. A read in cycle ``t`` returns its data on
  ``mem_rdata_i`` in cycle ``t + LATENCY``, sampled at the edge that ends that
  cycle, where LATENCY (1 to 4) is the memory's entry field. A read in cycle
  ``t + 1`` of a word written in cycle ``t`` returns the written data. Bits of
  ``mem_rdata_i`` at and above the memory's width are ignored. The engine
  registers ``mem_rdata_i`` at its input before the compare, and LATENCY still
  counts from the read to the port.

MBS-3
  ``rep_we_o`` is high for one cycle per repair write, with ``rep_id_o`` and
  ``rep_data_o`` valid in that cycle and 0 in every other cycle. It is high
  only while ``mem_en_o`` is high and no operation is issued in that cycle,
  except for a write that an engine reset does not drop (PAR-8a). ``mem_en_o``
  falls at the assertion (MBS-4), and that write is made up to three edges
  later with ``mem_en_o`` low. The partition takes a repair write on
  ``rep_we_o`` alone.
  Operations issued from the next cycle on see the new repair. The three
  repair outputs are reset only by ``part_por_ni[p]``, and an engine reset
  reaches them as PAR-8a gives. The port writes a word three edges after the
  memory BIST unit requests it, and only if the synchronized copy of the
  engine reset has not fallen by then. That copy samples ``part_rst_ni`` one
  edge after the word is taken, so a reset that could have torn the word
  drops the write whole. The unit issues no operation until the write has
  been made or dropped.

MBS-4
  Every memory and repair port output is 0 unless the partition sequencer is
  in READY (quiesce acknowledged and clamp on), exactly as scan enable
  (section 9). An abort drops ``mem_en_o`` and every memory and repair output
  at the next edge, together with the scan and clock enables. An engine reset
  drops them at once, apart from the repair outputs of MBS-3.

The partition's repair register of a memory is cleared only by the partition's
power-on reset. A repair word holds two row entries and two IO entries. Entry
``n`` assigns spare row ``n`` (or spare IO ``n``). A valid row entry replaces
every word of that row with the spare row. A valid IO entry replaces data bit
``bit_index`` of every word with the spare IO. Where a row entry and an IO entry
both cover a cell, the spare row is used.

11.2 Memory geometry and addressing
-----------------------------------

A memory has ``A`` address bits (1 to 16), so ``W = 2^A`` words of WIDTH bits
(1 to 64), and a column mux of ``M = 2^C`` words per row (``C`` is
COL_MUX_LOG2, 0 to 3, and ``C <= A``). It has ``R = 2^(A-C)`` rows. Word address
``a`` is in row ``a >> C`` and column ``a mod M``. Data bit ``b`` of a word in
column ``k`` lies in physical column ``b x M + k``. Repair rows are row numbers
``0`` to ``R - 1``.

An element visits every word once, in one of two orders. Position ``i``
(0 to ``W - 1``) is address

.. code-block:: text

   column fast (ORDER 0):  a(i) = i
   row fast    (ORDER 1):  a(i) = ((i mod R) << C) | (i >> (A - C))

An element counting up visits positions 0 to ``W - 1``, one counting down
visits ``W - 1`` to 0.

11.3 Backgrounds and data
-------------------------

The background value of data bit ``b`` at address ``a`` (row ``r``, physical
column ``c``) is given below. A write of the background writes it, a write of
the inverse writes its complement, and a read expects the same value. Bits at
and above WIDTH are 0 in a write and are not compared.

==========  ====  ================================
Background  Code  Value of bit ``b``
==========  ====  ================================
Solid       0     0
Checker     1     ``(r xor c) and 1``
Row         2     ``r and 1``
Column      3     ``c and 1``
==========  ====  ================================

11.4 Descriptor
---------------

A memory descriptor is four header words followed by two words per memory, 64
bytes aligned, at the address of its command. The following table gives the
fields. Fields not listed are reserved and must be 0.

======  =======  =============  ===============================================================
Word    Bits     Field          Description
======  =======  =============  ===============================================================
0       15:0     MAGIC          0x4D42
0       24:20    COUNT          Memories, 1 to 16
0       25       REPAIR         Repair enable
0       26       ORDER          0 column fast, 1 row fast
0       31:28    BACKGROUNDS    Bit ``g`` selects background ``g``, at least one
0       35:32    ELEMENTS       March elements, 1 to 8
1       63:0     ELEMENT 0-3    Element ``e`` in bits ``16e + 15 : 16e``
2       63:0     ELEMENT 4-7    Element ``e`` in bits ``16(e-4) + 15 : 16(e-4)``
3       63:0     Reserved       Must be 0
4+2n    3:0      ID             Memory id, driven on ``mem_id_o`` and ``rep_id_o``
4+2n    12:8     ADDR_BITS      Address bits, 1 to 16
4+2n    22:16    WIDTH          Data bits, 1 to 64
4+2n    25:24    COL_MUX_LOG2   Column mux 1, 2, 4 or 8, at most ADDR_BITS
4+2n    29:28    SPARE_ROWS     Spare rows, 0 to 2
4+2n    33:32    SPARE_IOS      Spare IOs, 0 to 2
4+2n    38:36    LATENCY        Read latency, 1 to 4
5+2n    47:0     PRIOR          Repair word that software loads (``lhs_repair_t``)
======  =======  =============  ===============================================================

An element (``march_elem_t``) is 16 bits: bit 0 DOWN (1 counts down), bits 3:1
COUNT (1 to 6 operations), and operation ``j`` in bits ``2j + 5 : 2j + 4``
with WRITE in the upper bit and INVERT in the lower. Operations at ``j >=
COUNT`` must be 0, and elements at ``e >= ELEMENTS`` must be 0.

The repair word (``lhs_repair_t``) is 48 bits: row entry ``n`` in bits
``17n + 16 : 17n`` (VALID in the top bit, the 16-bit row below it) and IO entry
``n`` in bits ``7n + 40 : 7n + 34`` (VALID in the top bit, the 6-bit data bit
below it).

MBS-5
  The descriptor is read first as one burst of eight beats, as a logic
  descriptor is. When COUNT is above 2, the remaining ``2 x COUNT - 4`` words are
  read next, in bursts of at most 16 beats that never cross a 4 KB boundary, in
  address order. Words of the first burst beyond the descriptor's length are
  ignored. Every read follows MEM-3 and MEM-7.

MBS-6
  A memory descriptor fails its check (BAD_DESCRIPTOR) when any of the
  following holds. A logic command whose word 0 has the memory magic fails as a
  logic descriptor does (its MAGIC is not 0x4C42), and a memory command whose
  word 0 has any other magic fails.

  - Word 0: MAGIC is not 0x4D42, COUNT is 0 or above 16, ELEMENTS is 0 or
    above 8, BACKGROUNDS is 0, or a reserved bit is set.
  - Words 1 and 2: an element below ELEMENTS with COUNT 0 or above 6, or with
    an operation set at or above its COUNT, or an element at or above ELEMENTS
    that is not 0.
  - Word 3: any bit set.
  - Entry word 0: ADDR_BITS 0 or above 16, WIDTH 0 or above 64, COL_MUX_LOG2
    above ADDR_BITS, SPARE_ROWS or SPARE_IOS above 2, LATENCY 0 or above 4, or
    a reserved bit set.
  - Entry word 1: a valid row entry ``n`` with ``n >= SPARE_ROWS``, or with a
    row at or above ``R``.
  - Entry word 1: a valid IO entry ``n`` with ``n >= SPARE_IOS``, or with a bit
    at or above WIDTH.
  - Entry word 1: an entry that is not valid but not 0, or bits 63:48 not 0.
  - Entry word 1: both row entries valid with one row, or both IO entries
    valid with one bit index.

MBS-7
  The words are checked as they arrive and are written to the engine as
  CONFIG words in order, each after it has passed its check, so CONFIG words of
  a memory session may be in the link before the descriptor has been read to
  its end. START is written only after the last entry word has passed its check
  and is in the down FIFO. A session whose descriptor fails ends with
  BAD_DESCRIPTOR before START, the partition is not touched, and the engine
  drops the configuration (a configuration without START is replaced by the
  next CONFIG word 0 and never runs). A read error ends it with AXI_ERROR in the
  same way. A memory session starts no stream read.

11.5 Commands, price and scheduling
-----------------------------------

CMD_PUSH and TEMPLATE_CMD gain bit 12, KIND (0 logic, 1 memory). A memory
command's MODE field is ignored for its price. START carries KIND in payload
bit 7, besides MODE in bits 1:0 and the target divider in bits 6:2.

MBS-8
  A memory session of partition ``p`` at divider ``d`` costs

  .. code-block:: text

     price(p, MEM, d) = ceil(mbase[p] x rate(d) / 16)

  where ``mbase[p]`` is MEM_BASE_COST ``p`` (0 to 1,023), under the same
  shadow and commit as BASE_COST. This is the price of section 8.1 with
  ``mbase[p]`` in place of ``base[p]`` and a factor of 8. TOK-2 does not
  apply, so the start cost of a memory command is ``mbase[p]``. The largest memory price is
  ``ceil(1023 x 64 / 16) = 4092`` tokens. Every other rule of section 8
  applies unchanged. A memory session starts at divider 16, raises through the
  grant path, and is throttled and paused by cuts as a logic session is.

MBS-9
  A periodic trigger merges only with a queued command of the same partition
  and the same KIND. A trigger whose partition has a queued command of the other
  kind enters the queue as a new command. Conflict groups, aging, reservation
  and SES-1 apply to both kinds alike.

The following registers are added. MEM_BASE_COST is a shadow register under
COMMIT, like BASE_COST, and its value in force reads at offset 0x740.

======  =================  =====  =====  ==========  ==============================================
Offset  Name               Count  Type   Reset       Description
======  =================  =====  =====  ==========  ==============================================
0x140   MEM_BASE_COST      24     RW     0x00000040  Cost of a memory session of partition ``n`` at
                                                     divider 16 (shadow), bits 9:0
0x740   MEM_BASE_COST_IF   24     RO     0x00000040  Memory base costs in force
======  =================  =====  =====  ==========  ==============================================

IRQ_STATUS and IRQ_ENABLE gain bit 8, RECORD_WRITTEN, set when the write
response of any record arrives, memory records included. SESSION_DONE and
SESSION_FAIL are raised for session records only. PART_STATUS gains bit 19,
KIND, the kind of the row's session. VERSION reads 0x00010001 in release 1.1.

11.6 Test sequence
------------------

After START the engine runs the partition sequencer as for a logic session and
waits for READY and the start grant. It then raises ``mem_en_o`` and takes the
memories in descriptor order. For each memory it does the following.

1. Load PRIOR through the repair port.
2. Run the first pass: the algorithm once per selected background, in
   background order 0 to 3. For each background, each element in order visits
   every address (11.2), and at each address issues the element's operations
   in order. Each read is compared, and each read with a failing bit is a fail.
3. With no fail the memory is PASS. With fails and REPAIR clear it is FAIL.
   With fails and REPAIR set, the analyzer of 11.7 gives a repair word or none.
   With none, or with a word equal to PRIOR, the memory is UNREPAIRABLE.
4. Otherwise the engine sends REPAIR (11.9) with the new word, loads it and runs
   the verify pass, the same algorithm again. With no fail the memory is
   REPAIRED.
5. Each fail of the verify pass is classified. A fail in the row of a valid
   row entry of the new word, PRIOR's entries included, is a fail of that
   spare row and of no IO, because the spare row wins (11.1). It marks the
   spare row bad when the new word assigned it, and makes the memory
   UNREPAIRABLE when PRIOR assigned it. Only a fail in no such row is
   classified by its bits at the new word's IOs. Each failing bit at an IO
   that the new word assigned marks that spare IO bad as a whole, even when a
   free spare row could take the failing row, and a failing bit at an IO that
   PRIOR assigned makes the memory UNREPAIRABLE. If the pass marked a
   spare bad that was not bad before and no fail was in a spare of PRIOR, the
   engine loads PRIOR again and returns to step 2 (a rerun), with every bad
   spare left out of the analysis. Otherwise the memory is UNREPAIRABLE.
6. When the outcome is not REPAIRED and a word other than PRIOR is loaded, the
   engine loads PRIOR again, so the memory ends on PRIOR unless it is
   REPAIRED.

MBS-10
  FAIL_COUNT counts the fails of the memory's first pass (the first run of
  step 2), saturating at 65,535. FIRST_FAIL is the first fail of that pass:
  its address, element, operation index, background and failing bits. Later
  passes change neither.

MBS-11
  A memory's outcome never stops the session. The memory record's REPAIR field
  is the word the memory ends on (step 6).

11.7 Repair analysis
--------------------

The analysis of a memory starts from PRIOR. The free spares are the spare rows
``n < SPARE_ROWS`` and spare IOs ``n < SPARE_IOS`` whose PRIOR entry is not
valid and which are not marked bad. With ``r`` free rows and ``s`` free IOs
there is one analyzer for each distinct sequence of ``r`` row letters and ``s``
IO letters, numbered in lexicographic order with the row letter first (for
``r = s = 2``: RRII, RIRI, RIIR, IRRI, IRIR, IIRR). With no free spare there is
one analyzer with the empty sequence. Free rows are taken in increasing spare
index, and so are free IOs. A spare marked bad is left out entirely, so the
analysis never covers a faulty cell of a spare IO with a spare row.

Each analyzer starts with PRIOR's entries and is live. For each fail, in the
order of the pass:

- The fail is covered when its row is a row of a valid row entry, or every
  failing bit is the bit of a valid IO entry. A covered fail changes nothing.
- Otherwise the analyzer takes the next letter of its sequence. A row letter
  assigns the next free spare row to the fail's row. An IO letter assigns the
  next free spare IO to the lowest failing bit not yet covered by an IO entry.
  It repeats until the fail is covered. If the sequence runs out first, the
  analyzer is dead and stays dead.

At the end of the pass, among the live analyzers the one that assigned the
fewest spares, and of those the lowest numbered, gives the repair word (PRIOR
plus its assignments). With no live analyzer there is no repair word.

MBS-12
  When some allocation of the free spares to rows and IOs covers every fail of
  the pass, the analysis gives a repair word.

11.8 Rate, pause and abort
--------------------------

All operations of one element at one address form an address step. A step's
operations issue on consecutive cycles. A step of ``n`` operations at divider
``d`` is followed by ``ceil(n x d / 4) - n`` idle cycles (0 at divider 4) before
the next step. The rate in force is taken from SET_RATE as in section 9.

MBS-13
  At divider 4, with no rate change pending, a step starts in the cycle after
  the previous step's last operation, also from one element or background to
  the next. A whole March C- run (10 operations per address) of a 1,024-word
  memory at divider 4 issues at least 0.95 operations per cycle, counted from
  its first to its last operation.

MBS-14
  Over any run of steps at divider ``d``, the operations issued number at most
  ``4 / d`` per cycle, counted from the first operation to the end of the last
  step's idle cycles.

MBS-15
  A rate point is a cycle in which no step has an operation left to issue or a
  read left to compare. A new rate is taken at the first rate point after it
  arrives, and the idle cycles that the last step still owes do not delay it. A
  pending rate change therefore holds the next step back until the current
  step's reads have been compared, at most 13 cycles after its arrival. An
  engine with the start grant that has not issued an operation takes a rate at
  once. The owed idle cycles of the last step still run after a throttle and
  are dropped by a pause.

MBS-16
  A pause holds the address steps, the entry reads and the repair writes,
  with ``mem_en_o`` high and no operation. A memory whose last step has
  issued still finishes its analysis, sends its REPAIR and its result, and
  testing can end with DONE while paused. Resume continues with the next
  address step. A pause never splits a step.

MBS-17
  An abort (section 9) stops the test at the next edge. ``mem_en_o`` and every
  memory output drop with the scan and clock enables. A repair word already
  loaded stays in the partition. A repair write that the port of MBS-3 has
  not made by the edge after the abort is dropped whole. A write due at that
  edge is made, with ``mem_en_o`` held high for its cycle, so no repair write
  reaches the partition after ``mem_en_o`` has fallen. Memory results already queued are sent after
  ABORTED under credit (11.9). An ABORT that arrives after testing has ended has
  no effect, as PAR-28 gives.

11.9 Results and messages
-------------------------

Each memory that finishes gives a memory result of four words, beats 0 to 3 of
its memory record (11.10) with PART, KIND and TAG 0. The engine queues results
in its seed memory, so testing never waits for the central side, and sends them
in memory order as MEM_RESULT messages (``up_kind_e``), four words per result,
beat 0 first.

MBS-18
  The engine holds one memory result credit at START. A MEM_CRED message
  (``dn_kind_e``) with the session's tag adds its payload bits 7:0 to the
  credit. The engine sends a result only while it holds a credit, and spends
  one on the result's first word. The central row holds one result slot, and
  sends MEM_CRED with a count of 1 each time the log takes the memory record of
  the slot, also after the last result, so a MEM_CRED may find no result left
  to send and is then ignored.

MBS-19
  Before it loads a word other than PRIOR, the engine sends REPAIR
  (``up_kind_e``, payload ``repair_msg_t``: the word and the memory's index in
  the descriptor). It loads the word only once the central side has read the
  message out of the up FIFO, seen at the engine as the synchronized read
  pointer passing the message's entry. An engine reset between the send and
  the read leaves the word unloaded, and a link that falls first ends the
  session before the word is loaded. The row keeps the latest REPAIR until the
  last word of a memory result of that index arrives.

MBS-20
  When testing ends, the engine runs the release sequence (PAR-5), then sends
  one RESULT word (beat 1 of the session record: cycles, throttles and stalls)
  and DONE, whose payload bits 12:8 hold the number of memory results of the
  session. Results still queued follow DONE under credit. ABORTED in a memory
  session holds, besides its status and ``no_effect`` bits, the number of
  results queued in bits 12:8, and those results follow it likewise. An
  engine keeps sending queued results after DONE or ABORTED while its link is
  up, and takes MEM_CRED for that tag until the last is sent.

MBS-21
  DONE or ABORTED releases the session's tokens at once, as for a logic
  session. The row stays in RECORD until every memory result counted in DONE or
  ABORTED has been taken by the log, then hands the session record to the log.
  If the link goes down before every counted result has arrived, the row
  writes the memory records it holds and then the session record, with status
  ENGINE_RESET and WRITTEN giving the count written. A result of which only
  some words had arrived is dropped. A result that has arrived whole and waits
  for the log is written, and a link fall after the last result has arrived
  leaves the status as DONE or ABORTED gave it.

  A session ended before START (BAD_DESCRIPTOR, AXI_ERROR, SOFTWARE_ABORT) has
  only its session record.

MBS-22
  ``cycles`` counts from the cycle after the start grant is decoded to the last
  cycle of testing, pauses included, saturating. ``throttles`` counts as in
  section 9.7. A memory session never stalls, so ``stalls`` is 0.

11.10 Records
-------------

The log writes the memory records of a session in memory order and then its
session record. Bit 5 of beat 0 (KIND) is 1 in both, and 0 in every logic
record. The following table gives the memory record (``lhs_mem_record_t``).

====  =======  ===============  ==============================================================
Beat  Bits     Field            Description
====  =======  ===============  ==============================================================
0     4:0      PART             Partition
0     5        KIND             1
0     15:12    TAG              Session tag
0     19:16    ID               Memory id
0     21:20    OUTCOME          0 PASS, 1 REPAIRED, 2 UNREPAIRABLE, 3 FAIL
0     27:24    INDEX            Position of the memory in the descriptor
0     47:32    FAIL_COUNT       Fails of the first pass, saturating
0     63:48    FAIL_ADDR        Address of the first fail
1     2:0      FAIL_ELEMENT     Element of the first fail
1     5:3      FAIL_OP          Operation index of the first fail
1     7:6      FAIL_BG          Background of the first fail
1     11:9     RERUNS           Reruns of step 5
1     15:12    BAD_SPARES       Spares marked bad: row 0, row 1, IO 0, IO 1 in bits 12 to 15
1     63:16    REPAIR           Repair word the memory ends on
2     63:0     FAIL_BITS        Failing bits of the first fail
3     63:0     Reserved         0
====  =======  ===============  ==============================================================

The first-fail fields are 0 when FAIL_COUNT is 0. The following table gives the
session record of a memory session (``lhs_mem_sess_record_t``).

====  =======  ================  ==============================================================
Beat  Bits     Field             Description
====  =======  ================  ==============================================================
0     4:0      PART              Partition
0     5        KIND              1
0     11:8     STATUS            Section 7.5, and MBS-23
0     15:12    TAG               Session tag
0     16       PASS              STATUS is PASS
0     20:17    FIRST_NOT_PASS    INDEX of the first memory record whose OUTCOME is not PASS
0     21       NOT_PASS_VALID    Such a record was written
0     36:32    TESTED            Memory records written
0     44:40    REPAIRED          Of those, REPAIRED
0     52:48    UNREPAIRABLE      Of those, UNREPAIRABLE
0     60:56    FAILED            Of those, FAIL
1     31:0     CYCLES            MBS-22
1     47:32    THROTTLES         MBS-22
1     63:48    STALLS            MBS-22
2     47:0     UNVERIFIED        Last REPAIR word with no whole memory result of its index
2     51:48    UNVERIFIED_INDEX  Its memory index
2     52       UNVERIFIED_VALID  Such a word is reported
3     4:0      WRITTEN           Memory records written, equal to TESTED
====  =======  ================  ==============================================================

MBS-23
  A memory session that ends with DONE and all its results written has STATUS
  PASS when every memory is PASS or REPAIRED, else FAIL. Beat 1 holds the
  RESULT word. Every other status follows section 7.5, and beat 1 is 0.

MBS-24
  Every record written raises RECORD_WRITTEN. A session record raises
  SESSION_DONE, and SESSION_FAIL and a RAS_SESSION report when its STATUS is not
  PASS (section 6.6). A memory record raises no RAS report. A memory record
  whose write fails is lost, raises RECORD_LOST and is counted in WRITTEN,
  and it sends no RAS report.

11.11 Engine debug segment
--------------------------

The engine's debug segment (section 9.9) grows to 224 bits. The following table
gives the added bits.

=========  ==================================================================
Bits       Field
=========  ==================================================================
179:176    Memory index under test
182:180    Element
183        0
199:184    Address of the step issued last, held while paused
215:200    Fails of the memory's first pass, saturating, held through the
           analysis, the verify pass and a rerun
218:216    Phase: 0 idle, 1 repair load, 2 first pass, 3 analysis, 4 verify,
           5 result, 6 done
220:219    Outcome of the last memory finished
223:221    0
=========  ==================================================================

11.12 Engine units
------------------

Two units of the engine carry the memory BIST. Their signals are given here
because the unit testbenches check them. Both run on the datapath clock and are
reset by the engine reset.

``lhs_bira`` analyzes the fails of one memory as in 11.7. The following table
lists its signals.

================  ===  =====  ===================================================================
Signal            Dir  Width  Description
================  ===  =====  ===================================================================
init_i            in   1      Start a memory's analysis from ``prior_i``, ``spare_rows_i``,
                              ``spare_ios_i`` and ``bad_i``, which are held until the next
                              ``init_i``. No fail is given in the same cycle
prior_i           in   48     PRIOR (``lhs_repair_t``)
spare_rows_i      in   2      SPARE_ROWS
spare_ios_i       in   2      SPARE_IOS
bad_i             in   4      Spares marked bad: row 0, row 1, IO 0, IO 1 in bits 0 to 3
fail_valid_i      in   1      A fail in this cycle. At most one per cycle, in any cycle
fail_row_i        in   16     Row of the fail
fail_bits_i       in   64     Failing bits, not 0 with ``fail_valid_i``
idle_o            out  1      Every fail given has reached the result
found_o           out  1      A live analyzer exists, valid while ``idle_o`` is high
word_o            out  48     The repair word of 11.7 while ``found_o`` is high, else PRIOR
================  ===  =====  ===================================================================

MBS-25
  ``idle_o`` is low from the cycle after a fail is given until that fail has
  reached ``found_o`` and ``word_o``, at most four cycles after it is given. It
  is high in the cycle after ``init_i`` when no fail follows.

``lhs_mbist`` runs 11.6 to 11.9 and owns the seed memory in a memory session.
The repair load, the verify marking, the REPAIR message and the result words
sit in its submodule ``lhs_mbist_rep``.
Its memory and repair outputs are registers, gated by the partition sequencer
as MBS-4 gives before they reach the ports. The following table lists its
signals.

==================  ===  =====  =================================================================
Signal              Dir  Width  Description
==================  ===  =====  =================================================================
cfg_i               in   143    Header fields (``lhs_mbist_cfg_t``), stable from the last
                                CONFIG word until the next configuration
load_i              in   1      A new configuration begins. Clears the entry count, the result
                                queue and the test state, and sets the credit to 1
entry_wr_valid_i    in   1      A CONFIG word of the memory entries (word 4 on), in order
entry_wr_data_i     in   64     The word
run_i               in   1      READY and the start grant seen. Testing runs while it is high
stop_i              in   1      Abort. Testing stops at the next edge and never resumes.
                                Queued results are still sent
done_o              out  1      Testing has ended (every memory has its result). Stays high
                                until ``load_i``
results_o           out  5      Results queued so far, complete results only
rate_i              in   6      Rate requested (``rate_t``)
rate_wait_i         in   1      A SET_RATE waits to be taken
rate_o              out  6      Rate in force
apply_o             out  1      Rate point: ``rate_o`` takes ``rate_i`` at this edge
ram_req_o           out  1      Seed memory request
ram_we_o            out  1      Write
ram_addr_o          out  9      Word address
ram_wdata_o         out  64     Write data
ram_rdata_i         in   64     Read data, in the cycle after a read request
mem_en_o            out  1      Memory port, before the sequencer gate
mem_id_o            out  4
mem_addr_o          out  16
mem_we_o            out  1
mem_re_o            out  1
mem_wdata_o         out  64
mem_rdata_i         in   64     Memory read data from the port
rep_we_o            out  1      Repair write request, one cycle
rep_id_o            out  4
rep_data_o          out  48
rep_new_o           out  1      With ``rep_we_o``: the word is not the memory's PRIOR
rep_verified_o      out  1      One cycle: the verify pass of the current memory ended with no
                                fail
rep_busy_i          in   1      The port holds a repair write that it has not yet made or dropped
rep_msg_valid_o     out  1      REPAIR message waiting, held until taken
rep_msg_o           out  64     Its payload (``repair_msg_t``)
rep_msg_ready_i     in   1      The link takes the message at this edge
rep_msg_freed_i     in   1      The up FIFO entry of the last REPAIR message has been read
                                centrally
credit_i            in   1      MEM_CRED received
credit_count_i      in   8      Its count
res_valid_o         out  1      A MEM_RESULT word waiting, held until taken
res_data_o          out  64     The word
res_ready_i         in   1      The link takes the word at this edge
res_pending_o       out  1      Results are queued and not all sent
dbg_o               out  48     Bits 223:176 of the debug segment (11.11)
==================  ===  =====  =================================================================

MBS-26
  ``apply_o`` is high in every cycle that is a rate point (MBS-15), and in
  every cycle while ``run_i`` is low. ``rate_o`` resets to a pause at divider
  16. The memory port registers are 0 while ``run_i`` is low or after
  ``stop_i``. The seed memory holds the entries from word ``MEM_ENTRY_BASE``
  (two words per memory) and the results from word ``MEM_RESULT_BASE`` (four
  words per memory).
