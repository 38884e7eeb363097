.. ============================================================================
.. registers.rst
.. Register map, command queue and interrupts
.. ============================================================================

4 Registers
===========

Software controls the block through a 4 KB register space on the APB4 port. Every
register is 32 bits wide. Commands enter a 16-entry session command queue, either
from software or from the 24 per-partition periodic timers. The cost and budget
tables are written to shadow registers and take effect together when software
commits them. Sticky status bits drive the interrupt and fault outputs.

The TAP reaches the same registers through its REG_ACCESS instruction (section 5).
While REG_ACCESS is the TAP's current instruction the registers are locked
against APB.

4.1 Access
----------

An APB transfer has one setup cycle and two access cycles. The following table
gives the cycles of one transfer, numbered from its setup cycle.

=====  ====================  =========  ==============================================
Cycle  PSEL, PENABLE         PREADY     Event
=====  ====================  =========  ==============================================
1      1, 0                  0          Setup
2      1, 1                  0          The rising edge at the end of this cycle
                                        executes the transfer
3      1, 1                  1          PRDATA and PSLVERR are valid
=====  ====================  =========  ==============================================

REG-1
  Every transfer takes exactly one wait state. It executes at the rising edge that
  ends its first access cycle (the execution edge). A write takes effect at that
  edge, and a read returns the register values held just before it.

REG-2
  ``pready_o`` is low while ``rst_ni`` is low and until the internal reset is
  released at the second rising edge after ``rst_ni`` rises (RST-1). A transfer
  whose setup cycle is the first cycle after ``rst_ni`` rises is held with wait
  states until then and executes at the third rising edge after ``rst_ni``
  rises.

REG-3
  Address bits 1:0 and ``pprot_i`` are ignored.

REG-4
  The following accesses complete with PSLVERR, have no effect and read as zero:

  - an access to an address that the map in 4.2 does not list;
  - a write to a register of type RO;
  - any APB access while the TAP holds the lock (STATUS.TAP_LOCK);
  - a write to CMD_PUSH while the queue is full, or with PART of 24 or more, or
    with DIV outside 4 to 16;
  - a write to CMD_CANCEL with PART of 24 or more, or while an entry of that
    partition is in flight (4.5);
  - a write to ABORT or RELEASE with PART of 24 or more;
  - a write to TEMPLATE_CMD whose resulting DIV field is outside 4 to 16.

REG-5
  Reads of WO registers return zero with OKAY. Bits not listed in a register's
  field table read as zero and ignore writes.

REG-6
  On RW registers a byte lane whose PSTRB bit is low keeps its value. On W1C, W1S
  and WO registers a byte lane whose PSTRB bit is low is taken as zero.

The access types are: RO (read only), RW (read and write), W1C (sticky, a 1
written clears the bit), W1S (a 1 written sets the bit, which hardware clears) and
WO (write only, the write is an action).

4.2 Register map
----------------

The following table lists every register. An entry with a count above one is an
array whose element ``n`` sits at the given offset plus ``4n``. An array whose
elements reset to different values lists them in order, element 0 first. Shadow
registers are marked, and their values in force are read at the same offset plus
0x600.

======  ================  =====  =====  ===============  ==============================================
Offset  Name              Count  Type   Reset            Description
======  ================  =====  =====  ===============  ==============================================
0x000   ID                1      RO     0x4C485342       Block identifier
0x004   VERSION           1      RO     0x00010002       Register map version
0x008   CTRL              1      RW     0x00000000       Control
0x00C   STATUS            1      RO     0x00000040       Status
0x010   IRQ_STATUS        1      W1C    0x00000000       Sticky interrupt causes
0x014   IRQ_ENABLE        1      RW     0x00000000       Interrupt enables
0x018   FAULT_STATUS      1      W1C    0x00000000       Sticky fault causes
0x01C   FAULT_ENABLE      1      RW     0x0000000F       Fault enables
0x020   CMD_ADDR          1      RW     0x00000000       Descriptor address for the next push
0x024   CMD_PUSH          1      WO     0x00000000       Push a session command
0x028   CMD_CANCEL        1      WO     0x00000000       Cancel the queued commands of a partition
0x02C   QUEUE_STATUS      1      RO     0x00000200       Queue fill level
0x030   ABORT             1      WO     0x00000000       Abort the session of a partition
0x034   RELEASE           1      WO     0x00000000       Release a held partition
0x038   HELD              1      RO     0x00000000       Held partitions
0x03C   ACTIVE            1      RO     0x00000000       Partitions with a session
0x040   BUDGET            1      RO     0x03FF03FF       Budget state
0x044   HELD_TOTAL        1      RO     0x00000000       Tokens held by all sessions
0x048   COMMIT            1      W1S    0x00000000       Commit the shadow tables
0x04C   WAIT_BOUND        1      RW     0x00100000       Aging bound of queued commands
0x050   RAMP_STEP         1      RW     0x000003FF       Ramp step per window (shadow)
0x054   BUDGET_CAP        1      RW     0x000003FF       Software budget cap (shadow)
0x058   TRIG_MERGED       1      RO     0x00000000       Periodic triggers merged
0x05C   TRIG_DROPPED      1      RO     0x00000000       Periodic triggers dropped
0x060   LEVEL_BUDGET      8      RW     0x000003FF       Budget of each level (shadow)
0x080   BASE_COST         24     RW     0x00000040       Base cost of each partition (shadow)
0x0E0   MODE_FACTOR       8      RW     8 4 2 1 8 4 2 1  Toggle-mode factors (shadow)
0x100   CGROUP            8      RW     0x00000000       Conflict group member masks
0x120   RING_BASE         1      RW     0x00000000       Record ring base address
0x124   RING_SIZE         1      RW     0x00000000       Record ring size in records
0x128   RING_HEAD         1      RO     0x00000000       Record ring head
0x12C   RING_TAIL         1      RW     0x00000000       Record ring tail
0x130   UNVERIFIED        1      W1C    0x00000000       Partitions reported with an unverified repair
0x140   MEM_BASE_COST     24     RW     0x00000040       Memory session cost of each partition (shadow)
0x200   TEMPLATE_CMD      24     RW     0x00100000       Periodic command template
0x280   TEMPLATE_ADDR     24     RW     0x00000000       Periodic descriptor address
0x300   PART_STATUS       24     RO     0x00000000       Session table row of each partition
0x380   PART_TOKENS       24     RO     0x00000000       Tokens held by each partition
0x400   PERIOD            24     RW     0x00000000       Periodic timer period
0x650   RAMP_STEP_IF      1      RO     0x000003FF       Ramp step in force
0x654   BUDGET_CAP_IF     1      RO     0x000003FF       Budget cap in force
0x660   LEVEL_BUDGET_IF   8      RO     0x000003FF       Level budgets in force
0x680   BASE_COST_IF      24     RO     0x00000040       Base costs in force
0x6E0   MODE_FACTOR_IF    8      RO     8 4 2 1 8 4 2 1  Toggle-mode factors in force
0x740   MEM_BASE_COST_IF  24     RO     0x00000040       Memory base costs in force
======  ================  =====  =====  ===============  ==============================================

MODE_FACTOR and MODE_FACTOR_IF entry ``n`` holds factor[launch][mode] with
launch ``n / 4`` and mode ``n mod 4``, so entries 0 to 3 price launch-off-capture
(LOC) sessions and entries 4 to 7 launch-off-shift (LOS) sessions. The reset
values are 8, 4, 2 and 1 for modes 0 to 3 (plain, and low-toggle with weights
1/2, 1/4 and 1/8), for both launch kinds. The reset value of
STATUS shows an empty queue, and that of QUEUE_STATUS likewise. The per-partition
registers are placed in blocks of 32 words, so the 24 periods start at 0x400
rather than after the held tokens. MEM_BASE_COST, added in release 1.1, fills
the free words from 0x140 and crosses the block boundary at 0x180.

4.3 Register fields
-------------------

Each table below gives the fields of one register. Array registers show one
element.

4.3.1 VERSION
~~~~~~~~~~~~~

VERSION gives the release of the register map. It reads 0x00010002 for release
1.2, which this document describes. Release 1.1 added memory sessions (section
11), and release 1.2 adds launch-off-shift patterns (LAUNCH in CMD_PUSH and
TEMPLATE_CMD, eight entries of MODE_FACTOR and MODE_FACTOR_IF). Each keeps every
field of the release before it in place.

=====  ========  ====  =====  ===================================================================
Bits   Field     Type  Reset  Description
=====  ========  ====  =====  ===================================================================
15:0   MINOR     RO    2      Minor release. Raised for additions that keep every field in place
31:16  MAJOR     RO    1      Major release. Raised when a field moves or changes its meaning
=====  ========  ====  =====  ===================================================================

4.3.2 CTRL
~~~~~~~~~~

====  ==========  ====  =====  ===============================================================
Bits  Field       Type  Reset  Description
====  ==========  ====  =====  ===============================================================
0     ENABLE      RW    0      Admission enable. While it is 0 no queued command is admitted
====  ==========  ====  =====  ===============================================================

4.3.3 STATUS
~~~~~~~~~~~~

=====  ===============  ====  =====  ==========================================================
Bits   Field            Type  Reset  Description
=====  ===============  ====  =====  ==========================================================
0      COMMIT_PENDING   RO    0      A commit has been requested and not yet applied
1      CUT_ACTIVE       RO    0      A budget cut is being solved or confirmed
2      RESERVE_ACTIVE   RO    0      An aged command or paused session holds a reservation
3      GRANTS_STOPPED   RO    0      Grants are stopped by a cut or commit
4      TAP_LOCK         RO    0      The TAP holds the register lock
5      QUEUE_FULL       RO    0      All 16 queue entries are valid
6      QUEUE_EMPTY      RO    1      No queue entry is valid
7      ENABLE           RO    0      Copy of CTRL.ENABLE
12:8   QUEUE_COUNT      RO    0      Number of valid queue entries, 0 to 16
=====  ===============  ====  =====  ==========================================================

4.3.4 IRQ_STATUS
~~~~~~~~~~~~~~~~

====  =================  ====  =====  ============================================================
Bits  Field              Type  Reset  Description
====  =================  ====  =====  ============================================================
0     SESSION_DONE       W1C   0      A session ended and its record was written
1     SESSION_FAIL       W1C   0      A session ended with a status other than PASS
2     BAD_DESCRIPTOR     W1C   0      A descriptor failed its checks
3     QUIESCE_TIMEOUT    W1C   0      A partition did not acknowledge its quiesce request
4     UNFUNDABLE         W1C   0      A queued command can never be admitted
5     RECORD_LOST        W1C   0      A record write got an AXI error
6     PUSH_REFUSED       W1C   0      A CMD_PUSH write was refused
7     TRIGGER_DROPPED    W1C   0      A periodic trigger found the queue full
8     RECORD_WRITTEN     W1C   0      The write response of a record arrived, memory records
                                      included (MBS-24)
9     UNVERIFIED_REPAIR  W1C   0      An engine reported an unverified repair word (REG-9a)
====  =================  ====  =====  ============================================================

4.3.5 IRQ_ENABLE
~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
9:0   ENABLE    RW    0      Enable of each IRQ_STATUS bit
====  ========  ====  =====  ====================================================================

4.3.6 FAULT_STATUS
~~~~~~~~~~~~~~~~~~

====  ==============  ====  =====  ==============================================================
Bits  Field           Type  Reset  Description
====  ==============  ====  =====  ==============================================================
0     AXI_ERROR       W1C   0      An AXI read returned SLVERR or DECERR
1     ENGINE_RESET    W1C   0      An engine reset ended a session
2     LINK_DOWN       W1C   0      A link went down
3     INVALID_STATE   W1C   0      An engine reported an invalid state
====  ==============  ====  =====  ==============================================================

4.3.7 FAULT_ENABLE
~~~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
3:0   ENABLE    RW    0xF    Enable of each FAULT_STATUS bit
====  ========  ====  =====  ====================================================================

4.3.8 CMD_ADDR
~~~~~~~~~~~~~~

=====  ========  ====  =====  ===================================================================
Bits   Field     Type  Reset  Description
=====  ========  ====  =====  ===================================================================
31:6   ADDR      RW    0      Bits 31:6 of the descriptor address. Descriptors are 64-byte
                              aligned
=====  ========  ====  =====  ===================================================================

4.3.9 CMD_PUSH
~~~~~~~~~~~~~~

=====  ========  ====  =====  ===================================================================
Bits   Field     Type  Reset  Description
=====  ========  ====  =====  ===================================================================
4:0    PART      WO    0      Partition, 0 to 23
9:8    MODE      WO    0      Toggle mode: 0 plain, 1 weight 1/2, 2 weight 1/4, 3 weight 1/8.
                              Not used for the price of a memory command
12     KIND      WO    0      Session kind: 0 logic, 1 memory (section 11)
13     LAUNCH    WO    0      Launch kind of a logic session: 0 launch-off-capture (LOC),
                              1 launch-off-shift (LOS). Stored as 0 when KIND is 1
20:16  DIV       WO    0      Target shift divider, 4 to 16
=====  ========  ====  =====  ===================================================================

4.3.10 CMD_CANCEL
~~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
4:0   PART      WO    0      Partition whose queued commands are removed
====  ========  ====  =====  ====================================================================

4.3.11 QUEUE_STATUS
~~~~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
4:0   COUNT     RO    0      Number of valid entries, 0 to 16
8     FULL      RO    0      All entries are valid
9     EMPTY     RO    1      No entry is valid
====  ========  ====  =====  ====================================================================

4.3.12 ABORT
~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
4:0   PART      WO    0      Partition whose live session is aborted
====  ========  ====  =====  ====================================================================

4.3.13 RELEASE
~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
4:0   PART      WO    0      Held partition to release
====  ========  ====  =====  ====================================================================

4.3.14 HELD
~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
23:0  MASK      RO    0      Bit ``p`` is set while partition ``p`` is held
====  ========  ====  =====  ====================================================================

4.3.15 ACTIVE
~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
23:0  MASK      RO    0      Bit ``p`` is set while the session-table row of ``p`` is not IDLE
====  ========  ====  =====  ====================================================================

4.3.16 BUDGET
~~~~~~~~~~~~~

=====  ==========  ====  =====  =================================================================
Bits   Field       Type  Reset  Description
=====  ==========  ====  =====  =================================================================
9:0    IN_FORCE    RO    1023   Budget in force, in tokens
25:16  ACKED       RO    1023   Acknowledged budget, in tokens
30:28  LEVEL       RO    0      Last budget level requested by the power controller. It changes
                                at edge 3 of the request (counted as in TOK-6), for a cut as
                                for a rise, while ACKED changes at the acknowledge
=====  ==========  ====  =====  =================================================================

After reset the acknowledged level is 0 (section 8.2), so both budgets read
LEVEL_BUDGET entry 0 under the reset tables, which is 1,023.

4.3.17 HELD_TOTAL
~~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
17:0  TOKENS    RO    0      Sum of the tokens held by all sessions
====  ========  ====  =====  ====================================================================

4.3.18 COMMIT
~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
0     PENDING   W1S   0      Write 1 to commit the shadow tables. Reads 1 until they are in
                             force
====  ========  ====  =====  ====================================================================

4.3.19 WAIT_BOUND
~~~~~~~~~~~~~~~~~

====  ========  ====  ========  =================================================================
Bits  Field     Type  Reset     Description
====  ========  ====  ========  =================================================================
23:0  CYCLES    RW    0x100000  Central cycles after which a queued command is aged
====  ========  ====  ========  =================================================================

4.3.20 RAMP_STEP
~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
9:0   TOKENS    RW    1023   Largest rise of the drawing total in one 256-cycle window
====  ========  ====  =====  ====================================================================

4.3.21 BUDGET_CAP
~~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
9:0   TOKENS    RW    1023   Upper limit applied to every level budget
====  ========  ====  =====  ====================================================================

4.3.22 TRIG_MERGED
~~~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
15:0  COUNT     RO    0      Periodic triggers merged (4.6), saturating at 0xFFFF
====  ========  ====  =====  ====================================================================

4.3.23 TRIG_DROPPED
~~~~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
15:0  COUNT     RO    0      Periodic triggers dropped on a full queue, saturating at 0xFFFF
====  ========  ====  =====  ====================================================================

4.3.24 LEVEL_BUDGET
~~~~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
9:0   TOKENS    RW    1023   Budget of level ``n``, 0 to 1,023 tokens
====  ========  ====  =====  ====================================================================

4.3.25 BASE_COST
~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
9:0   TOKENS    RW    64     Cost of partition ``n`` in plain mode at divider 16
====  ========  ====  =====  ====================================================================

4.3.26 MODE_FACTOR
~~~~~~~~~~~~~~~~~~

====  ========  ====  ===============  ======================================================
Bits  Field     Type  Reset            Description
====  ========  ====  ===============  ======================================================
3:0   EIGHTHS   RW    8 4 2 1 8 4 2 1  Factor of entry ``n`` (launch ``n / 4``, toggle mode
                                       ``n mod 4``) in eighths. The reset column gives
                                       entries 0 to 7
====  ========  ====  ===============  ======================================================

4.3.27 CGROUP
~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
23:0  MEMBERS   RW    0      Members of conflict group ``n``
====  ========  ====  =====  ====================================================================

4.3.28 RING_BASE
~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
31:5  ADDR      RW    0      Bits 31:5 of the ring base address. Records are 32 bytes
====  ========  ====  =====  ====================================================================

4.3.29 RING_SIZE
~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
15:0  RECORDS   RW    0      Ring size in records
====  ========  ====  =====  ====================================================================

4.3.30 RING_HEAD
~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
15:0  INDEX     RO    0      Index of the next record the block writes
====  ========  ====  =====  ====================================================================

4.3.31 RING_TAIL
~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
15:0  INDEX     RW    0      Index of the next record software reads
====  ========  ====  =====  ====================================================================

4.3.32 UNVERIFIED
~~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
23:0  MASK      W1C   0      Bit ``p`` is set when partition ``p`` reports an unverified repair
                             word (REG-9a)
====  ========  ====  =====  ====================================================================

4.3.33 MEM_BASE_COST
~~~~~~~~~~~~~~~~~~~~

====  ========  ====  =====  ====================================================================
Bits  Field     Type  Reset  Description
====  ========  ====  =====  ====================================================================
9:0   TOKENS    RW    64     Cost of a memory session of partition ``n`` at divider 16 (MBS-8)
====  ========  ====  =====  ====================================================================

4.3.34 TEMPLATE_CMD
~~~~~~~~~~~~~~~~~~~

=====  ========  ====  =====  ===================================================================
Bits   Field     Type  Reset  Description
=====  ========  ====  =====  ===================================================================
9:8    MODE      RW    0      Toggle mode of partition ``n``'s periodic command
12     KIND      RW    0      Session kind of partition ``n``'s periodic command: 0 logic,
                              1 memory
13     LAUNCH    RW    0      Launch kind of partition ``n``'s periodic logic command: 0 LOC,
                              1 LOS. A write with KIND set stores 0
20:16  DIV       RW    16     Target divider of partition ``n``'s periodic command, 4 to 16
=====  ========  ====  =====  ===================================================================

4.3.35 TEMPLATE_ADDR
~~~~~~~~~~~~~~~~~~~~

=====  ========  ====  =====  ===================================================================
Bits   Field     Type  Reset  Description
=====  ========  ====  =====  ===================================================================
31:6   ADDR      RW    0      Bits 31:6 of partition ``n``'s periodic descriptor address
=====  ========  ====  =====  ===================================================================

4.3.36 PART_STATUS
~~~~~~~~~~~~~~~~~~

=====  ========  ====  =====  ===================================================================
Bits   Field     Type  Reset  Description
=====  ========  ====  =====  ===================================================================
2:0    ROW       RO    0      Row state: 0 IDLE, 1 ADMITTED, 2 STARTING, 3 RUNNING, 4 ENDING,
                              5 RECORD
3      HELD      RO    0      Partition ``n`` is held
7:4    ISO       RO    0      Last partition sequencer state reported (``iso_state_e``)
11:8   TAG       RO    0      Session tag of the row
12     LINK_UP   RO    0      The link of engine ``n`` is up
13     PAUSED    RO    0      The session is paused
18:14  DIV       RO    0      Shift divider the session runs at
19     KIND      RO    0      Session kind of the row: 0 logic, 1 memory
=====  ========  ====  =====  ===================================================================

4.3.37 PART_TOKENS
~~~~~~~~~~~~~~~~~~

=====  ========  ====  =====  ===================================================================
Bits   Field     Type  Reset  Description
=====  ========  ====  =====  ===================================================================
12:0   TOKENS    RO    0      Tokens held by partition ``n``, as the token manager counts them
=====  ========  ====  =====  ===================================================================

4.3.38 PERIOD
~~~~~~~~~~~~~

=====  ========  ====  =====  ===================================================================
Bits   Field     Type  Reset  Description
=====  ========  ====  =====  ===================================================================
31:0   CYCLES    RW    0      Period of partition ``n``'s timer in central cycles. 0 stops it
=====  ========  ====  =====  ===================================================================

The in-force views (RAMP_STEP_IF to MEM_BASE_COST_IF) have the fields of the
registers they mirror, with type RO.

4.4 Status and interrupts
-------------------------

REG-7
  A status bit of type W1C is set by its hardware event and cleared by a write of
  1. When the event and the clear fall on the same execution edge, the bit stays
  set.

REG-8
  ``irq_o`` is the OR of IRQ_STATUS AND IRQ_ENABLE, and ``fault_o`` is the OR of
  FAULT_STATUS AND FAULT_ENABLE. Both are registered, so each follows a change of
  its registers one cycle later.

REG-9
  A CMD_PUSH write refused under REG-4 sets PUSH_REFUSED. A push refused because of
  the TAP lock sets nothing.

REG-9a
  Every ISO_STATUS message of partition ``p`` whose ``unverified`` bit (payload
  bit 12) is 1 sets UNVERIFIED bit ``p`` and IRQ_STATUS.UNVERIFIED_REPAIR,
  whatever its tag and whether or not the bit is already set. Both are set at
  the rising edge after the one at which the same message sets PART_STATUS.HELD
  (SES-11). An ISO_STATUS with ``unverified`` = 0 clears nothing. The engine
  sets this bit while a memory of the partition may hold a repair word that
  was loaded and never verified (section 11), so software must not return
  the partition to service before it has tested that memory again.

4.5 Command queue
-----------------

The queue holds up to 16 session commands in entries 0 to 15. Each command holds
a partition, a session kind, a launch kind, a toggle mode, a target divider and a
descriptor address. The scheduler admits commands from it in age order and removes each
admitted entry.

REG-10
  A CMD_PUSH write that is not refused enters a command with the PART, KIND,
  LAUNCH, MODE and DIV fields of the write and the address in CMD_ADDR at that
  edge. A memory command (KIND 1) holds LAUNCH 0 whatever was written. It takes
  the lowest-numbered free entry. The new entry is younger than every entry present.
  An entry freed at an execution edge can be taken again from the next edge on.

REG-11
  A CMD_CANCEL write removes every queued entry of its partition. If none is
  queued, the write completes with OKAY and has no effect. An entry is in flight
  from the cycle the scheduler offers it for admission until the admission is
  answered. A cancel that meets an entry of its partition that is in flight, or
  that the scheduler removes at the same edge, is refused under REG-4 and removes
  nothing, because the admission wins.

REG-12
  Two pushes for one partition make two entries. Only periodic triggers merge.

4.6 Periodic triggers
---------------------

Each partition ``p`` has a timer that raises its command template (TEMPLATE_CMD
and TEMPLATE_ADDR of ``p``) every PERIOD[p] central cycles. The following rules
give the timing and the outcome of a trigger.

REG-13
  A write of PERIOD[p] restarts the timer. With PERIOD[p] = N above zero, the
  timer expires N + 1 cycles after the execution edge of the write and every N
  cycles after that. A write of 0 stops it, and no expiry falls on the execution
  edge of a PERIOD write.

REG-14
  An expiry makes partition ``p``'s trigger pending. Pending triggers are served
  one per cycle in round-robin order of partition number. A trigger served alone
  reaches the queue at the second rising edge after its expiry.

REG-15
  A trigger for a partition that already has a queued entry of the same kind and
  launch kind as its template, or whose trigger is still pending, is merged: it
  adds no entry and increments TRIG_MERGED. A queued entry of the other kind or
  launch kind does not merge it, so a partition can hold a LOC, a LOS and a
  memory command together. A memory template and a memory command both hold
  LAUNCH 0, so their launch kinds always compare equal. Entries
  that leave the queue at the same edge (by admission or cancel) do not count as
  queued. Every merge of an edge is counted, and TRIG_MERGED shows a merge into
  a pending trigger one cycle later than a merge into a queued entry.

REG-16
  A trigger that is not merged takes the highest-numbered free entry, with the
  template's kind, launch kind, mode, divider and address. If no entry is free it is
  dropped, increments TRIG_DROPPED and sets IRQ_STATUS.TRIGGER_DROPPED.

REG-17
  When a CMD_PUSH and a trigger reach the queue at the same edge, both take effect
  if two entries are free, and the push is the older of the two. With one entry
  free the push takes it and the trigger is dropped. A trigger for the partition
  of a push at the same edge merges into it when the push has the template's
  kind and launch kind. A push of the other kind or launch kind does not merge
  it.

4.7 Shadow tables and commit
----------------------------

RAMP_STEP, BUDGET_CAP, LEVEL_BUDGET, BASE_COST, MODE_FACTOR and MEM_BASE_COST
are shadow registers. Reads return the shadow value, and the values in force are
read at the offset plus 0x600. The token manager applies a commit when it is
safe under the budget (section 8).

REG-18
  A write of 1 to COMMIT.PENDING sets it. At the edge where the token manager
  applies the commit, every table in force takes the shadow value held just before
  that edge, and PENDING clears. A write of 1 to COMMIT at that same edge leaves
  PENDING set for a new commit.

REG-19
  A shadow write executed before the applying edge takes effect with that commit.
  A shadow write executed at or after it takes effect with the next commit.

4.8 TAP access
--------------

REG-20
  A TAP access is decoded like an APB access with all byte strobes set and the
  lock ignored. It executes at the first rising edge after its arrival at which no
  APB transfer executes. A TAP access that APB would answer with PSLVERR has no
  effect, reads as zero and returns the error flag, which the TAP shows as
  REG_ACCESS bit 34 (TAP-8).

4.9 Reset
---------

REG-21
  A central reset returns every register to the reset value given in 4.2, empties
  the queue, stops every timer, drops pending triggers and clears both trigger
  counters and any pending commit.
