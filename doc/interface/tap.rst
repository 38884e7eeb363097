.. ============================================================================
.. tap.rst
.. TAP instructions, register access and SIB chain
.. ============================================================================

5 Test access port
==================

The TAP is an IEEE 1149.1 controller with all 16 states, clocked by ``tck_i`` and
reset by ``trst_ni``. Besides IDCODE and BYPASS it has two private instructions:
REG_ACCESS reaches the registers of section 4, and SIB_SELECT selects a chain of
24 segment-insertion bits (SIBs), one in front of each engine's debug segment.
The TAP does not implement boundary scan.

5.1 Instructions
----------------

The instruction register is 5 bits wide. The following table lists the
instructions and the data register each one selects.

==========  =====  ====================  ==========================================
Name        Code   Data register         Length
==========  =====  ====================  ==========================================
IDCODE      0x01   Identification        32
REG_ACCESS  0x08   Register access       45
SIB_SELECT  0x09   SIB chain             24 plus the length of every open segment
BYPASS      0x1F   Bypass                1
==========  =====  ====================  ==========================================

TAP-1
  Test-Logic-Reset selects IDCODE. It is reached when ``trst_ni`` is low or after
  five rising edges of TCK with TMS high.

TAP-2
  Capture-IR loads 0b00001 into the instruction shift register. The instruction
  takes effect at the rising edge of TCK that leaves Update-IR.

TAP-3
  Every code not in the table above selects the bypass register.

TAP-4
  Data and instruction registers shift least significant bit first. ``tdo_o``
  changes only on the falling edge of TCK. ``tdo_en_o`` is high from the falling
  edge after entering Shift-IR or Shift-DR to the falling edge after leaving it.

TAP-5
  The bypass register captures 0.

5.2 IDCODE
----------

The identification register captures the value 0x14C48001. The following table
gives its fields.

======  ==============  ========  =============================================
Bits    Field           Value     Description
======  ==============  ========  =============================================
0       Marker          1         Fixed by IEEE 1149.1
11:1    Manufacturer    0x000     JEDEC identity, set by the integrator through
                                  the ``IDCODE`` parameter of ``lhs_tap``
27:12   Part number     0x4C48    Lahnstein-LBIST
31:28   Version         0x1       First version
======  ==============  ========  =============================================

5.3 Register access
-------------------

The REG_ACCESS data register is 45 bits long. The following table gives the
meaning of its bits when shifted in and when captured.

======  ==================  =================================================
Bits    Shifted in          Captured
======  ==================  =================================================
31:0    Write data          Read data of the last completed access
43:32   Byte address        Bit 32: VALID, bit 33: BUSY, bit 34: ERROR,
                            others 0
44      1 write, 0 read     0
======  ==================  =================================================

TAP-6
  While REG_ACCESS is the current instruction the TAP holds the register lock, and
  every APB access completes with PSLVERR and no effect (REG-4). The lock is seen
  by the registers within three central cycles of the TCK edge that changes the
  instruction.

TAP-7
  The rising edge of TCK that leaves Update-DR starts an access with the shifted
  write flag, address and data, unless BUSY is set. An Update-DR while BUSY is
  set is ignored. The access executes in the central domain under REG-20.

TAP-8
  BUSY is set from the start of an access until its result has returned and the
  crossing is free again. VALID is set when the result of the last started access
  has returned, and cleared when the next access starts. The read data of a write
  is 0.

  ERROR is set together with VALID when the access was one that APB would have
  answered with PSLVERR (REG-4), and cleared when the next access starts. These
  are an address that the map does not list, a write to an RO register, a
  CMD_PUSH refused because the queue is full or its fields are out of range, and
  the other refused writes of REG-4. The TAP lock does not apply to TAP accesses,
  so it never sets ERROR. An access with ERROR set had no effect and its read
  data is 0.

TAP-9
  A result returns within 8 TCK cycles of the start of its access when TCK is at
  most 50 MHz and ``clk_i`` is 300 MHz. A debugger that waits that long in
  Run-Test/Idle before the next Capture-DR reads VALID = 1 and the result.

TAP-10
  A TAP reset (``trst_ni`` low, or Test-Logic-Reset reached through TMS) releases
  the lock and clears VALID and ERROR. An access already started completes in the central
  domain, and its result is discarded. After ``trst_ni`` the next access can start
  once BUSY reads 0.

TAP-11
  A central reset while an access is in flight leaves the access to be executed
  after the reset ends, on registers at their reset values. This holds also when
  the access had executed before the reset and its result had not yet reached
  the TAP, so such an access can execute twice. Its result and ERROR flag then
  return as usual, from one of the two executions.

5.4 SIB chain
-------------

Under SIB_SELECT the data register runs from ``tdi_i`` through SIB 23, the
segment of engine 23 if SIB 23 is open, SIB 22 and so on to SIB 0 and the segment
of engine 0 if SIB 0 is open, to ``tdo_o``. With every SIB closed the chain is 24
bits long and bit ``p`` is SIB ``p``. The segment of engine ``p`` sees the request
fields of ``dbg_req[p]`` (``lhs_dbg_req_t``) and returns its last bit on
``dbg_tdo[p]``. The following table gives the request fields, all in the TCK
domain.

========  ===================================================================
Field     Value
========  ===================================================================
select    SIB_SELECT is the current instruction and SIB ``p`` is open
capture   select and the TAP is in Capture-DR
shift     select and the TAP is in Shift-DR
update    select and the TAP is in Update-DR
tdi       Output of SIB ``p``, the bit that enters the segment
========  ===================================================================

TAP-12
  Each SIB captures its own state (1 open) in Capture-DR, and takes the bit shifted
  into it as its new state in Update-DR.

TAP-13
  A segment acts at the rising edge of TCK in the state its request field names.
  The SIB states change at the same edge as an update, so a segment opened or
  closed by a scan is first included in the next one.

TAP-14
  Test-Logic-Reset closes every SIB.
