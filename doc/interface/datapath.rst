.. ============================================================================
.. datapath.rst
.. Stimulus and response datapath equations
.. ============================================================================

10 Datapath
===========

Each engine generates its stimulus with a 64-bit ring-generator PRPG and a phase
shifter to the 256 chain inputs, and compacts the chain outputs into a 64-bit
MISR behind per-chain X-masks. A 32-bit weighting PRPG lets chain groups repeat
their inputs in low-toggle mode. In reseed mode every pattern starts from its own
seed, taken from the seed stream. This section gives the exact equations, so that
a model built from it matches the signatures bit for bit.

The constant tables are in the package ``lhs_tables_pkg``
(``rtl/common/lhs_tables_pkg.sv``), which the script ``lhs_tables_gen.py`` beside
it generates. The package may be read as part of this specification. The
following table lists its constants.

=====================  =========================================================
Constant               Content
=====================  =========================================================
PRPG_POLY              Characteristic polynomial of the stimulus PRPG, bit k is
                       the coefficient of x^k
PRPG_INJ_MASK          Stimulus PRPG stages that take a feedback injection
PRPG_INJ_SRC           Source stage of the injection into each stage
WEIGHT_POLY            Characteristic polynomial of the weighting PRPG
WEIGHT_INJ_MASK, _SRC  Injections of the weighting PRPG
MASK_PRPG_POLY         Characteristic polynomial of the mask PRPG
MASK_PRPG_INJ_MASK,    Injections of the mask PRPG
_SRC
MISR_POLY              Characteristic polynomial of the MISR
MISR_INJ_MASK, _SRC    Injections of the MISR
PS_TAP_A, _B, _C       The three PRPG stages of each of the 256 chains
WEIGHT_TAP_A, _B, _C   The three weighting PRPG stages of each of the 16 groups
MASK_TAP_A, _B         The two mask PRPG stages of each of the 256 chains
=====================  =========================================================

In this section ``s[i]`` is bit ``i`` of a register, ``^`` is exclusive OR, ``&``
is AND, and chain ``c`` belongs to group ``c / 16`` (integer part), so group ``g``
holds chains ``16g`` to ``16g + 15``. A session load is the edge at which the
fifth CONFIG word has been taken (PAR-30).

10.1 Register structures
------------------------

The four registers share one structure: a ring of N stages in which every stage
takes its neighbor, and a few stages also take the exclusive OR of one other
stage. The following table lists them.

=============  =====  =============  =================================  ========================
Register       N      Constants      Polynomial                         Steps
=============  =====  =============  =================================  ========================
Stimulus PRPG  64     PRPG_*         x^64+x^58+x^45+x^32+x^26+x^12+1    once per step (DP-5)
Weighting      32     WEIGHT_*       x^32+x^26+x^17+x^11+x^7+x+1        once per step (DP-5)
Mask PRPG      64     MASK_PRPG_*    x^64+x^53+x^51+x^43+x^40+x^30      once per unload (DP-12)
                                     +x^26+x^10+1
MISR           64     MISR_*         x^64+x^52+x^42+x^40+x^35+x^23      once per unload period
                                     +x^19+x^12+1                       (DP-17)
=============  =====  =============  =================================  ========================

DP-1
  A register of N stages with constants ``INJ_MASK`` and ``INJ_SRC`` advances as

  ``s'[i] = s[(i + 1) mod N] ^ (INJ_MASK[i] & s[INJ_SRC[i]])`` for ``i`` = 0 to N - 1.

  The MISR adds its input to this (DP-17).

DP-2
  The characteristic polynomial of every register is the ``*_POLY`` constant and
  is primitive, so every nonzero state recurs after exactly 2^N - 1 steps. The
  all-zero state never leaves zero, which is why the session checks reject zero
  seeds.

10.2 Stimulus
-------------

DP-3
  At a session load the stimulus PRPG takes PRPG_SEED, the weighting PRPG takes
  WEIGHT_SEED and the seed memory is emptied. The chain inputs keep their value.

DP-4
  At the start of every pattern load in reseed mode, the stimulus PRPG takes the
  pattern's seed word (10.3). Without reseeding it keeps its value, so the
  patterns of a session continue one PRPG sequence.

DP-5
  The engine gives one step before each shift period of a load (PAR-30). A step
  first sets the chain inputs from the current stimulus PRPG state ``P`` and
  weighting state ``W`` (DP-6, DP-7), then advances both registers once (DP-1).
  Shift period ``k`` of a load therefore takes the PRPG state ``k`` steps after
  the state at the load's start. No step is given during the flush or the final
  unload. ``chain_in_o`` at the port follows PAR-11. After an engine reset the
  chain inputs are 0.

DP-6
  The fresh value of chain ``c`` is

  ``f[c] = P[PS_TAP_A[c]] ^ P[PS_TAP_B[c]] ^ P[PS_TAP_C[c]]``.

DP-7
  At each step, group ``g`` takes the fresh values of its 16 chains when the
  condition of the session's toggle mode holds, and otherwise keeps its 16
  previous inputs. The first step of every load is fresh in every group and mode.
  The following table gives the conditions, with ``a = W[WEIGHT_TAP_A[g]]``,
  ``b = W[WEIGHT_TAP_B[g]]`` and ``c = W[WEIGHT_TAP_C[g]]``.

  ==============  ======================  ===========  ===========================
  Toggle mode     Group takes fresh data  Probability  Expected chain toggle rate
  ==============  ======================  ===========  ===========================
  Plain (0)       always                  1            1/2
  Weight 1/2 (1)  ``a``                   1/2          1/4
  Weight 1/4 (2)  ``a & b``               1/4          1/8
  Weight 1/8 (3)  ``a & b & c``           1/8          1/16
  ==============  ======================  ===========  ===========================

  The weighting PRPG advances at every step in every mode and is not reseeded
  per pattern, so it runs on across the loads of a session.

DP-8
  For test generation, cell ``j`` of chain ``c`` (numbered as in PAR-11) after a
  load of L shifts holds ``f[c]`` of the PRPG state ``t`` steps after the load's
  start, where ``t`` is the last step at or before ``L - 1 - j`` at which group
  ``c / 16`` took fresh data. In plain mode ``t = L - 1 - j``. Every cell is a
  linear function of the load's start state, which makes seeds solvable over
  GF(2) for a cube of care bits.

10.3 Seed memory
----------------

The seed memory is a ring of 512 words, filled in stream order by SEED messages.
A pattern uses one word (its PRPG seed) or, with MASK_MODE 2, two words (its PRPG
seed, then its mask PRPG seed).

DP-9
  The words of the next pattern are read from the ring into a prefetch register
  as soon as they have arrived. Each word read returns one seed credit, so the
  512 credits of a session (MEM-5) never overfill the ring. A credit is sent
  under the tag of the session whose word was read. A credit for a word read
  after its session has ended, or after the first CONFIG word of the next
  session, is not sent. A session is therefore never sent more seed credits than
  it sent SEED words.

DP-10
  The engine starts a reseeded pattern load only when the prefetch register holds
  all of the pattern's words, and otherwise stalls (PAR-22). A SEED word may wait
  one cycle in the link while a prefetch read uses the memory.

DP-11
  The ring is emptied at a session load, so words left by an aborted session are
  never used. Every SEED word of a session must follow its CONFIG words.

10.4 X-masking
--------------

A mask bit of 1 blocks its chain: the chain's output is replaced by 0 before
compaction. Unload ``u`` is the unload of pattern ``u``, numbered from 0.

DP-12
  The mask of unload ``u`` depends on MASK_MODE as the following table gives.

  ==========  ======  =============================================================
  MASK_MODE   RESEED  Mask of unload ``u``
  ==========  ======  =============================================================
  0           any     0 (every chain observed)
  1           any     Mask entry ``u mod MASK_COUNT``, with MASK_COUNT 0 taken as 1
  2           0       ``e(M_u)`` with ``M_0 = MASK_SEED`` and ``M_(u+1)`` one mask
                      PRPG step after ``M_u``
  2           1       ``e(S_u)`` with ``S_u`` the mask seed word of pattern ``u``
  ==========  ======  =============================================================

DP-13
  The expansion of a mask PRPG state ``M`` is

  ``e(M)[c] = M[MASK_TAP_A[c]] & M[MASK_TAP_B[c]]``.

  About a quarter of the chains are blocked by a random state. An exclusive OR
  expansion would block half of them. Forcing one chain blocked takes two linear
  equations on the seed, so a reseeded mask seed can block up to 32 chosen
  chains when their equations are independent.

DP-14
  Mask entries are written from the MASK beats of the session, entry 0 first
  (layout in section 6), before START. A session load restarts writing at entry 0.

10.5 Compactor and MISR
-----------------------

DP-15
  In an unload shift period the engine samples ``chain_out_i`` of group ``g`` at
  the edge at which ``shift_en_o[g]`` is high (PAR-10). With ``o[c]`` the sample
  of chain ``c`` and ``m[c]`` the mask of the unload, the compactor output is

  ``x[i] = (o[i] & ~m[i]) ^ (o[i+64] & ~m[i+64]) ^ (o[i+128] & ~m[i+128]) ^ (o[i+192] & ~m[i+192])``

  for ``i`` = 0 to 63.

DP-16
  The MISR is 0 after a session load and is never cleared between windows.

DP-17
  Every unload shift period updates the MISR once:

  ``s'[i] = s[(i + 1) mod 64] ^ (MISR_INJ_MASK[i] & s[MISR_INJ_SRC[i]]) ^ x[i]``.

  A period whose chains are all blocked updates it with ``x = 0``. Load periods
  of the first pattern and flush periods do not update it.

10.6 Signature windows
----------------------

DP-18
  A window closes after the unload of pattern ``u`` when ``(u + 1)`` is a
  multiple of 2^WINDOW_EXP or ``u`` is the last pattern. One snapshot of the
  MISR, taken after the last update of that unload, is made per closed window,
  even when the last pattern also ends a full window. A session of P patterns
  has ``ceil(P / 2^WINDOW_EXP)`` windows, numbered from 0.

DP-19
  The snapshot of window ``w`` is compared with the ``w``-th EXPECTED word of the
  session. Snapshots and expected words are paired in order, whichever arrives
  first, and wait in one buffer of 32 entries. Each comparison returns one
  expected credit, under the same rule of tags as the seed credits (DP-9).

DP-20
  The engine does not start a load whose unload closes a window while 32
  snapshots wait for their expected words (PAR-22). A snapshot counts as waiting
  from the cycle after its unload completes.

DP-21
  The session fails when any snapshot differs from its expected word. The record
  gives the number of windows, the first failing window (all ones when none
  failed) and the MISR after the final unload. The engine reports DONE only after
  the last window has been compared.

10.7 Reset
----------

DP-22
  An engine reset clears every datapath register: the PRPGs, chain inputs, MISR,
  seed memory pointers and signature buffer. While it is asserted and in the first
  cycle after, no SEED word is taken.
