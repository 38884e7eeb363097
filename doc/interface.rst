.. ============================================================================
.. interface.rst
.. Ports, registers and behaviour seen at the boundary
.. ============================================================================

###############################################
Lahnstein-LBIST interface specification
###############################################

1 Design
========

Lahnstein-LBIST runs logic and memory BIST sessions on up to 24 partitions of a
DPU at once. A central controller (``lhs_core``, 300 MHz) takes session commands
from software, decides which partitions test and how fast, fetches test programs
over AXI and writes one result record per session, and in a memory session one
per memory tested, to a ring in memory. Each partition has its own engine
(``lhs_eng``, 600 MHz, on the partition clock) that isolates the partition,
generates pseudo-random patterns, drives 256 scan chains and compacts the
responses into a 64-bit signature. In a memory session the engine instead runs
March tests on the partition's memories and loads their repair. Every engine
talks to the central controller through its own asynchronous link.

Shift power is paid for in tokens. The chip power controller grants a budget of
0 to 1,023 tokens and can cut it at any time. Every session holds tokens for the
rate it shifts at, and the held total never exceeds the acknowledged budget.

The following figure shows the top level.

.. code-block:: text

                 APB4      AXI4 (64)   budget req/ack   RAS   TAP
                   |          |             |            |     |
   +---------------v----------v-------------v------------v-----v------+
   | lhs_core (clk_i)                                                 |
   |  lhs_regs -- lhs_sched -- lhs_pwr      lhs_dma -- lhs_log        |
   |      |                       |            |          |   lhs_tap |
   |      +---------------- lhs_sess (session table, link ends) -----+|
   +------------------------------|-----------------------------------+
                                  |  24 links (4-entry async FIFOs, each way)
          +-----------------------+-------------------- ... --+
          |                       |                           |
   +------v------+         +------v------+             +------v------+
   | lhs_eng 0   |         | lhs_eng 1   |    ...      | lhs_eng 23  |
   | iso occ     |         |             |             |             |
   | stim resp   |         |             |             |             |
   +------+------+         +------+------+             +------+------+
          | quiesce, clamp, reset, scan enable, 16 shift enables,
          | 2 capture enables, 256 chain inputs, 256 chain outputs,
          | memory BIST port, repair port
       partition 0            partition 1                partition 23

The product sizes are fixed in ``lhs_pkg``. The following table lists them.

================================  ===============================
Parameter                         Value
================================  ===============================
Partitions                        24
Scan chains per partition         256, in 16 groups of 16
Chain length                      1 to 1,024 cells
Patterns per session              1 to 1,048,576
Shift divider                     4 to 16 partition cycles
PRPG and MISR                     64 bits each
Seed memory per engine            512 x 64
Mask memory per engine            64 x 256
Signature buffer per engine       32 x 64
Session command queue             16 entries
Conflict groups                   8
Token budget                      0 to 1,023
================================  ===============================

2 Ports
=======

Every port is listed below. Per-partition ports are vectors indexed by the
partition number ``p`` (0 to 23). Inputs are sampled on the rising edge of the
clock named for their domain, and outputs are driven from flip-flops of that
domain unless a row says otherwise.

2.1 Central clock, reset and test
---------------------------------

The central clock, reset and test mode ports are listed below.

=============  ===  =====  ========================================================
Port           Dir  Width  Description
=============  ===  =====  ========================================================
clk_i          in   1      Central clock, 300 MHz. APB and AXI are synchronous to it
rst_ni         in   1      Central reset, active low, asynchronous assertion
test_en_i      in   1      Chip scan test mode. Forces every clock gate open. Tie
                           low in functional operation
=============  ===  =====  ========================================================

2.2 APB4 slave
--------------

The APB4 port follows the AMBA APB protocol specification (issue B) for a 32-bit
slave with a 12-bit address. ``pprot_i`` is accepted and ignored.

=============  ===  =====  ========================================================
Port           Dir  Width  Description
=============  ===  =====  ========================================================
paddr_i        in   12     Byte address. Bits 1:0 are ignored
psel_i         in   1      Select
penable_i      in   1      Access phase
pwrite_i       in   1      Write
pprot_i        in   3      Protection, ignored
pwdata_i       in   32     Write data
pstrb_i        in   4      Byte strobes of a write
pready_o       out  1      Ready. Low while ``rst_ni`` is asserted
prdata_o       out  32     Read data, valid with ``pready_o`` in a read
pslverr_o      out  1      Error, valid with ``pready_o``
=============  ===  =====  ========================================================

2.3 AXI4 manager
----------------

The AXI4 port is a 64-bit manager with 32-bit addresses and 2-bit IDs, following
the AMBA AXI protocol specification. It issues only INCR bursts of 64-bit beats.
Every valid output is low while ``rst_ni`` is asserted. Section 6 gives the
transfers it makes.

===================  ===  =====  ================================================
Port                 Dir  Width  Description
===================  ===  =====  ================================================
axi_awid_o           out  2      Write ID, always 0
axi_awaddr_o         out  32     Write address
axi_awlen_o          out  8      Burst length minus one
axi_awsize_o         out  3      Beat size, always 3 (8 bytes)
axi_awburst_o        out  2      Burst type, always INCR
axi_awcache_o        out  4      Cache attributes
axi_awprot_o         out  3      Protection attributes
axi_awvalid_o        out  1      Write address valid
axi_awready_i        in   1      Write address ready
axi_wdata_o          out  64     Write data
axi_wstrb_o          out  8      Write strobes
axi_wlast_o          out  1      Last beat of a burst
axi_wvalid_o         out  1      Write data valid
axi_wready_i         in   1      Write data ready
axi_bid_i            in   2      Response ID
axi_bresp_i          in   2      Write response
axi_bvalid_i         in   1      Write response valid
axi_bready_o         out  1      Write response ready
axi_arid_o           out  2      Read ID, one per outstanding read
axi_araddr_o         out  32     Read address
axi_arlen_o          out  8      Burst length minus one, at most 15
axi_arsize_o         out  3      Beat size, always 3
axi_arburst_o        out  2      Burst type, always INCR
axi_arcache_o        out  4      Cache attributes
axi_arprot_o         out  3      Protection attributes
axi_arvalid_o        out  1      Read address valid
axi_arready_i        in   1      Read address ready
axi_rid_i            in   2      Read ID
axi_rdata_i          in   64     Read data
axi_rresp_i          in   2      Read response
axi_rlast_i          in   1      Last beat of a burst
axi_rvalid_i         in   1      Read data valid
axi_rready_o         out  1      Read data ready
===================  ===  =====  ================================================

2.4 Power controller, RAS and interrupts
----------------------------------------

The budget handshake is asynchronous to ``clk_i`` and is synchronized inside.
The controller places a level on ``pwr_level_i`` and then raises ``pwr_req_i``.
The level must stay stable while ``pwr_req_i`` is high. The block raises
``pwr_ack_o`` when the new budget is in force (section 8 gives when), the
controller then lowers ``pwr_req_i``, and the block lowers ``pwr_ack_o``. A new
request may start only after ``pwr_ack_o`` has fallen.

=============  ===  =====  ========================================================
Port           Dir  Width  Description
=============  ===  =====  ========================================================
pwr_req_i      in   1      Budget request, four-phase, asynchronous
pwr_level_i    in   3      Budget level, stable while ``pwr_req_i`` is high
pwr_ack_o      out  1      Budget acknowledge
ras_valid_o    out  1      RAS report valid, held until accepted
ras_ready_i    in   1      RAS report ready
ras_data_o     out  32     Report (``lhs_ras_t``): severity [1:0], partition [6:2],
                           event [11:8], status [15:12], tag [19:16], info [31:20]
irq_o          out  1      Interrupt, level, OR of enabled sticky causes
fault_o        out  1      Fault, level, OR of enabled sticky fault causes
=============  ===  =====  ========================================================

2.5 Test access port
--------------------

The TAP follows IEEE 1149.1. Section 5 lists its instructions.

=============  ===  =====  ========================================================
Port           Dir  Width  Description
=============  ===  =====  ========================================================
tck_i          in   1      Test clock, 50 MHz
trst_ni        in   1      Test reset, active low, asynchronous
tms_i          in   1      Test mode select, sampled on the rising edge of TCK
tdi_i          in   1      Test data in, sampled on the rising edge of TCK
tdo_o          out  1      Test data out, changes on the falling edge of TCK
tdo_en_o       out  1      High while ``tdo_o`` carries data (Shift-IR, Shift-DR)
=============  ===  =====  ========================================================

2.6 Partition ports
-------------------

Each partition ``p`` has the ports below, in the domain of ``part_clk_i[p]``.
Section 9 gives the timing of the sequencing and scan ports and the order in
which they change.

====================  ===  =========  ==============================================
Port                  Dir  Width      Description
====================  ===  =========  ==============================================
part_clk_i            in   24         Partition clocks, 600 MHz, asynchronous to each
                                      other and to ``clk_i``
part_rst_ni           in   24         Engine resets, active low, asynchronous
part_por_ni           in   24         Partition power-on resets. Reset only the
                                      partition sequencer
quiesce_req_o         out  24         Quiesce request to the partition
quiesce_ack_i         in   24         Quiesce acknowledge, asynchronous, synchronized
clamp_o               out  24         Isolation clamp on the partition's outputs
part_reset_o          out  24         Reset request to the partition
scan_en_o             out  24         Scan enable
shift_en_o            out  24 x 16    Shift enable of each group of 16 chains
capture_full_o        out  24         Capture enable of the full-rate domain
capture_half_o        out  24         Capture enable of the half-rate domain
chain_in_o            out  24 x 256   Scan chain inputs. Chain ``c`` is in group
                                      ``c / 16``
chain_out_i           in   24 x 256   Scan chain outputs
mem_en_o              out  24         Memory BIST access to the partition's
                                      memories. High from the start grant of a
                                      memory session until its testing ends
mem_id_o              out  24 x 4     Memory selected
mem_addr_o            out  24 x 16    Word address
mem_we_o              out  24         Memory write in this cycle
mem_re_o              out  24         Memory read in this cycle
mem_wdata_o           out  24 x 64    Memory write data. Bits at and above the
                                      memory's width are 0
mem_rdata_i           in   24 x 64    Memory read data, LATENCY (MBS-2) cycles
                                      after the read
rep_we_o              out  24         Write of the soft repair register of memory
                                      ``rep_id_o``
rep_id_o              out  24 x 4     Memory whose repair register is written
rep_data_o            out  24 x 48    Repair word (``lhs_repair_t``)
====================  ===  =========  ==============================================

The memory and repair ports are specified in section 11.1. Like the scan
ports, they reach the partition only while it is quiesced, acknowledged and
clamped. The repair outputs are reset by ``part_por_ni`` alone.

3 Clocks and resets
===================

The design has 26 clock domains: the central domain on ``clk_i``, one domain per
partition on ``part_clk_i[p]`` and the test domain on ``tck_i``. Every signal that
crosses between domains passes a two-flop synchronizer, a Gray-coded pointer of a
link FIFO or a four-phase handshake with held data.

Every reset is active low. It is asserted asynchronously and released
synchronously to its own clock, two clock edges after the reset input rises.
A reset of one domain never changes, between clock edges, a signal that another
domain samples. The other domain sees the reset through its link, which goes down
and comes back up through a handshake of its own (section 7).

The following rules hold for a reset of one domain alone.

RST-1
  While ``rst_ni`` is low, ``pready_o``, every AXI valid and ready output,
  ``ras_valid_o``, ``irq_o`` and ``fault_o`` are low. The TAP outputs follow
  ``trst_ni`` alone. The central logic leaves reset at the second rising edge of
  ``clk_i`` after ``rst_ni`` rises, and every output listed here stays low until
  then. An APB access may start in the first cycle after ``rst_ni`` rises. It is
  held with wait states until the logic has left reset, and is then answered.
  ``pwr_ack_o`` is low while ``rst_ni`` is low, also when it was high for a
  request that ``pwr_req_i`` still holds. A request that is high when the
  central logic leaves reset is taken as a new request under TOK-6, with the
  level then on ``pwr_level_i``, and the first rising edge after the logic has
  left reset is its edge 0. No session holds tokens after a reset and every
  level has the same budget, so it is a rise and ``pwr_ack_o`` rises at edge 3.

RST-2
  A central reset clears every register, the command queue, the session table and
  the token accounts. Every link goes down. An engine with a live session (between
  START and DONE) sees its link go down and aborts, leaving its partition
  quiesced, clamped and in reset (held). An idle engine leaves its partition
  alone. When the links come back up, every engine reports its partition state,
  so the HELD register shows every held partition. Records of sessions that were
  live are not written.

RST-3
  An engine reset (``part_rst_ni[p]`` low) drops ``scan_en_o[p]``, every
  ``shift_en_o[p]`` bit, both capture enables and every memory port output at
  once, while the repair outputs end as MBS-3 gives. It does not change
  ``quiesce_req_o[p]``, ``clamp_o[p]`` or ``part_reset_o[p]``. A live session is
  aborted into the held state. The central controller sees the link go down, ends
  the session with status ENGINE_RESET, releases its tokens, writes its record and
  sends a RAS report. When the reset ends, the engine reports the held state.
  Partition inputs other than ``quiesce_ack_i[p]`` are ignored while
  ``part_rst_ni[p]`` is low.

RST-4
  A partition power-on reset (``part_por_ni[p]`` low) returns the partition
  sequencer to idle with ``quiesce_req_o[p]``, ``clamp_o[p]`` and
  ``part_reset_o[p]`` low. Scan and capture enables and the memory and repair
  outputs are low while it is asserted.
  At power-up it is asserted together with the engine reset.

RST-5
  A TAP reset (``trst_ni`` low, or five TCK cycles with TMS high) puts the TAP in
  Test-Logic-Reset with IDCODE selected and releases the register lock. A register
  access in flight completes in the central domain and its result is discarded.

.. include:: interface/registers.rst

.. include:: interface/tap.rst

.. include:: interface/memory.rst

.. include:: interface/session.rst

.. include:: interface/tokens.rst

.. include:: interface/partition.rst

.. include:: interface/datapath.rst

.. include:: interface/mbist.rst

12 Concurrent requests
======================

Where two requests can meet on one address or resource, the outcome is fixed
by a rule of the section named below. The following table collects them.

================================================  ==========================================================  ==============
Requests that meet                                Outcome                                                     Rule
================================================  ==========================================================  ==============
APB push and periodic trigger in one cycle        Both enter if two entries are free, the push being the      REG-17
                                                  older. With one entry free the push enters and the trigger
                                                  is dropped. A trigger for the pushed partition merges into
                                                  the push when both have the same kind
Periodic trigger, same kind already queued        Merged into the queued command and counted                  REG-15, MBS-9
Periodic trigger, other kind already queued       Enters as a new command                                     REG-15, MBS-9
W1C clear and hardware set in one cycle           The bit stays set                                           REG-7
Cancel of a command already offered               The admission wins and the cancel completes with PSLVERR    REG-4
COMMIT written at the edge that applies a commit  The first commit is applied and the second stays pending    REG-18
Commit while grants are pending                   Grants stop while the commit is pending and for 5 cycles    TOK-18
                                                  after it is applied
Commit whose repriced total does not fit          Runs as a cut under the new tables while the old tables     TOK-29
                                                  stay in force
Cut during a commit                               The commit waits while the cut is pending                   TOK-29
Budget request during a grant                     No grant is made from the second edge of the request to     TOK-18
                                                  its decision
Abort and DONE of one session                     Exactly one record and one end, by the order in which the   SES-15
                                                  two reach the session table
SET_RATE for a session that is ending             Dropped without a confirmation                              SES-7
ABORT and a repair write in one cycle             The repair write is dropped whole                           MBS-17
ABORT after a memory test has ended               No effect. Queued memory results are still sent             MBS-17, PAR-28
MEM_CRED with no memory result left to send       Ignored                                                     MBS-18
Link loss while a memory result is arriving       The partial result is dropped, and the memory records held  MBS-21
                                                  are written before the session record
TAP register access and APB transfer              The APB transfer executes first. The TAP access executes    REG-19
                                                  at the first edge with no APB transfer
APB access while the TAP holds the lock           PSLVERR and no effect                                       REG-4
================================================  ==========================================================  ==============
