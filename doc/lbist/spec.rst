Alphecca-LBIST specification
============================

Logic BIST controller reached through an IEEE 1149.1 TAP. It loads up to 32 muxed-D scan chains
from a PRPG and phase shifter, issues launch-off-capture clock enables to up to four domains,
compacts the responses in an X-masked MISR with checkpoints, tests its chains by flush and reports
PASS, FAIL or ERROR. It generates no clock: the chip's clock gates take its enables.

Shared widths, codes and field positions live in ``rtl/lbist/alb_lbist_defs.vh``; software sees
the same numbers in ``sw/lbist/alb_lbist_regs.h``; ``make test`` checks that the two agree.

Block diagram
-------------

::

             TCK domain                  |                 clk domain
  tck tms  +------------+  bundle (held, |  +----------+ strobes  +-------------+ scan_en, clk_en[D]
  tdi ---->| alb_tap    |--toggle req/ack+->| alb_xing |--------->| alb_seq     |------------------->
  trst_n   | FSM, IR,   |                |  |          |  config  | run FSM,    | lbist_active
  tdo <----| shared DR  |<-snapshot------+--|          |<--status-| shift/capt. |
           +------------+<-progress(Gray)+--|          |          +--+-------+--+
                                         |  +----------+             |       |
                                         |                 +---------v-+   +-v-----------+
                                         |  chain_si[C] <--| alb_prpg  |   | alb_cmp     |<- chain_so[C]
                                         |                 | LFSR, PS  |   | masks, MISR |
                                         |                 +-----^-----+   | ckpts, cmp  |
                                         |                       | flush   +------+------+
                                         |                 +-----+-----+          |
                                         |                 | alb_diag  |<---------+ so samples
                                         |                 | flush,    |
                                         |                 | errors,   |
                                         |                 | STATUS    |
                                         |                 +-----------+

Configurations
--------------

============== ===== ===== ==============================================
parameter      mcu   pad   meaning
============== ===== ===== ==============================================
NUM_CHAINS     32    4     scan chains driven
MAX_CHAIN_LEN  1024  64    longest legal chain
PRPG_W         64    32    LFSR width (seed and polynomial fields)
MISR_W         64    32    MISR width
NUM_DOMAINS    4     1     capture domains, captured in index order
MASK_ENTRIES   32    4     X-mask windows (at least NUM_CHAINS: one per chain)
CKPT_DEPTH     16    8     signature checkpoints kept (power of two)
PATTERN_W      16    16    pattern counter width (1..65535 patterns)
IDCODE         (1)   (1)   32-bit IDCODE, LSB 1; (1) 0x1A1B0001 in both
============== ===== ===== ==============================================

``rtl/lbist/mcu.f`` and ``rtl/lbist/pad.f`` list the sources of each; their tops
``alb_lbist_mcu`` and ``alb_lbist_pad`` bind the parameters and instantiate ``alb_lbist``. PRPG_W
and MISR_W are 32 or 64 (the MISR polynomial table has those two widths).

Ports of ``alb_lbist``
----------------------

=================== ===== ==== ===========================================================
port                dir   dom  meaning
=================== ===== ==== ===========================================================
clk                 in    clk  system clock, 50 MHz
rst_n               in    clk  synchronous reset, active low
tck, tms, tdi       in    tck  JTAG
trst_n              in    -    TRST*, or the chip's power-on reset where there is no pin
tdo, tdo_en         out   tck  TDO and its output enable, both change on the falling edge; TDO goes to
                               0 at each falling edge outside Shift-DR and Shift-IR
scan_en             out   clk  scan enable to every chain's cells (registered)
clk_en[D]           out   clk  per-domain clock enables for the chip's clock gates (registered)
chain_si[C]         out   clk  scan-in of each chain (falling-edge lock-up flop)
chain_so[C]         in    clk  scan-out of each chain (sampled on the falling edge)
lbist_active        out   clk  high while the controller owns the clock gates (registered)
=================== ===== ==== ===========================================================

Clocks and resets
-----------------

* ``clk`` 50 MHz and ``tck`` 20 MHz, asynchronous. The design requires f_tck <= f_clk / 2.
* ``rst_n`` is synchronous to ``clk`` and resets every clk-domain control flop. One cycle after it
  is sampled low, every output to the chip is low. After it, CONFIG holds 0 (a RUN without a
  CONFIG ends in ERROR ZERO_PATTERNS), every STATUS field is 0 (IDLE, NONE) except the access
  flags a TLR sets, and the DIAG items read 0 with their valid bits 0.
* ``trst_n`` asserts asynchronously and is released through a two-flop synchronizer on ``tck``
  (``alb_rst_sync``). It resets only the TAP state machine, the IR, the TLR flag and the TDO enable.
  Everything else in the TCK domain resets synchronously while the state machine is in
  Test-Logic-Reset. TMS held high for five TCKs also reaches Test-Logic-Reset.
* No flop relies on an initial value. The crossing's holding registers and the synchronizer flops
  are not reset: holding registers change only at an accepted update, synchronizers follow their
  input within two cycles.

Integration
-----------

* While ``lbist_active`` is high the chip's clock gates take ``clk_en``, and the chip holds its
  functional resets and I/O. ``lbist_active`` rises at least two cycles before the first pulse
  and falls after the last; ``clk_en`` and ``scan_en`` are low whenever it is low.
* A pulse on ``clk_en[d]`` in cycle t gates the clock edge that ends cycle t (an ICG latches
  the enable while the clock is low).
* ``chain_si`` is launched on the falling edge and ``chain_so`` sampled on the falling edge before
  the shift edge: half a clk cycle of hold margin against the clock gate's insertion delay.
* SDC: ``clk`` and ``tck`` are asynchronous, but every path between them is a held bundle, a Gray
  code or a synchronizer input, so instead of a clock group (which would drop the bounds) each
  direction is bounded with ``set_max_delay -ignore_clock_latency`` of one destination period.
  ``syn/lbist/alb_lbist.sdc`` carries these; TRST* is a false path (asynchronous assert,
  synchronized release).
* Chains may differ in length, as scan insertion leaves them. CONFIG's chain length L is the
  longest chain and sets the shifts of every load; CHAINLEN gives each shorter chain its own
  length L_c for the flush checks. A chain without an entry has L_c = L.

JTAG registers
--------------

5-bit IR, captured as ``00001``. IDCODE is selected in Test-Logic-Reset. The TAP core shared with
the memory BIST (``alb_tap``) decodes IDCODE and BYPASS and applies the length, result and
LOST_WRITE rules below; ``alb_lbist_regmap`` gives it the private registers of this table
(Unit interfaces, "TAP core and register map").

====== ======== ===================== ===================================================
IR     register update (Update-DR)    capture (Capture-DR), LSB nearest TDO
====== ======== ===================== ===================================================
0x01   IDCODE   -                     IDCODE
0x08   CONFIG   configuration         result
0x09   MASK     window op             result
0x0A   EXPECT   expected signature    result
0x0B   CONTROL  RUN, STOP, CLEAR      result
0x0C   STATUS   - (read only)         result, status fields, patterns done
0x0D   DIAG     item index            result, index echo, item data
0x0E   CHAINLEN chain, length         result
0x1F   BYPASS   -                     0 (one bit); also every undefined code
====== ======== ===================== ===================================================

Every private register captures the **result** field in bits [1:0]: the outcome of the most
recent Update-DR of a writable private register (CONFIG, MASK, EXPECT, CHAINLEN, CONTROL, DIAG).
A STATUS
update leaves it unchanged. Test-Logic-Reset sets it to OK.

====== =============== ==============================================================
code   result          meaning
====== =============== ==============================================================
0      OK              accepted and sent to the clk side
1      DROPPED_BUSY    the crossing still held the previous bundle
2      DROPPED_SHORT   fewer shifts than the register length since Capture-DR
====== =============== ==============================================================

An update is applied only if at least the register's length was shifted since Capture-DR; with
more, the register keeps the last bits shifted in (daisy chains). A dropped CONFIG, MASK, EXPECT
or CHAINLEN update sets the TCK-side LOST_WRITE flag, which every later bundle carries to the clk side; an
accepted CONFIG clears it (the CONFIG bundle carries 0). The flag resets in Test-Logic-Reset.

Field layouts, bits from the LSB (the first bit shifted in). Widths: CIW = clog2(NUM_CHAINS),
CLW = clog2(MAX_CHAIN_LEN + 1), MLW = clog2(MAX_CHAIN_LEN + 17), KW = clog2(CKPT_DEPTH).

**CONFIG** (update)

============ ============ ======== ======== =================================================
field        width        mcu bits pad bits  meaning
============ ============ ======== ======== =================================================
patterns     PATTERN_W    15:0     15:0     N, patterns to run (0 is ZERO_PATTERNS)
seed         PRPG_W       79:16    47:16    LFSR seed (0 is ZERO_SEED)
poly         PRPG_W       143:80   79:48    c0..c(W-1) of the LFSR polynomial, x^W implicit
chain_len    CLW          154:144  86:80    L, configured chain length 1..MAX_CHAIN_LEN
shift_div    4            158:155  90:87    divider = field + 1 (1..16)
ckpt_log2    4            162:159  94:91    k, checkpoint every 2^k patterns
settle       2            164:163  96:95    s = field + 1 (1..4 cycles)
============ ============ ======== ======== =================================================

Length 165 (mcu), 97 (pad).

**MASK** (update). Length 39 (mcu), 36 (pad).

========= ========== ======== ======== ================================================
field     width      mcu bits pad bits  meaning
========= ========== ======== ======== ================================================
op        2          1:0      1:0      0 NOP, 1 ADD window, 2 CLEAR all windows
chain     CIW        6:2      3:2      chain masked
first     PATTERN_W  22:7     19:4     first pattern masked
last      PATTERN_W  38:23    35:20    last pattern masked (inclusive)
========= ========== ======== ======== ================================================

**EXPECT** (update). Length 69 (mcu), 36 (pad).

========= ========== ======== ======== ================================================
field     width      mcu bits pad bits  meaning
========= ========== ======== ======== ================================================
final     1          0        0        1: the final signature; 0: checkpoint ``index``
index     KW         4:1      3:1      checkpoint j
signature MISR_W     68:5     35:4     expected signature
========= ========== ======== ======== ================================================

**CHAINLEN** (update). Length 16 (mcu), 9 (pad). An applied CONFIG sets every entry to 0.

========= ========== ======== ======== ================================================
field     width      mcu bits pad bits  meaning
========= ========== ======== ======== ================================================
chain     CIW        4:0      1:0      chain c
length    CLW        15:5     8:2      L_c, chain c's length; 0 means L
========= ========== ======== ======== ================================================

**CONTROL** (update). Length 3: bit 0 RUN, bit 1 STOP, bit 2 CLEAR. With several bits set, STOP
acts first if a run is active, else CLEAR, else RUN.

**STATUS** (capture). Length 75 (mcu), 71 (pad).

============ ========== ======== ======== ================================================
field        width      mcu bits pad bits  meaning
============ ========== ======== ======== ================================================
result       2          1:0      1:0      result of the last update
state        4          5:2      5:2      run state (table below)
verdict      2          7:6      7:6      0 NONE, 1 PASS, 2 FAIL, 3 ERROR
err_code     4          11:8     11:8     error code (table below)
err_chain    CIW        16:12    13:12    chain of a flush error
err_phase    1          17       14       0 before the patterns, 1 after
fail_final   1          18       15       FAIL found at the final signature
fail_ckpt    KW         22:19    18:16    first failing checkpoint j
win_first    PATTERN_W  38:23    34:19    failing window, first pattern
win_last     PATTERN_W  54:39    50:35    failing window, last pattern
access       4          58:55    54:51    LOST_WRITE, WRITE_BUSY, MASK_FULL, TAP_RESET (bit 0..3)
progress     PATTERN_W  74:59    70:55    patterns unloaded in this run
============ ========== ======== ======== ================================================

**DIAG** (update: bits 7:0 item index; capture below). Length 75 (mcu), 43 (pad).

======== ============ ======== ======== ================================================
field    width        mcu bits pad bits  meaning
======== ============ ======== ======== ================================================
result   2            1:0      1:0      result of the last update
echo     8            9:2      9:2      item index the data belongs to
data     MISR_W + 1   74:10    42:10    item data
======== ============ ======== ======== ================================================

================= =========== ====================================================================
index [7:6]       [5:0]       data
================= =========== ====================================================================
0 chain           chain c     [MLW-1:0] measured length of the last flush, [MLW+3:MLW] chain code
                              (cleared as a flush starts, set as it ends; after a STOP in a
                              flush not defined)
1 checkpoint      j           [MISR_W-1:0] observed checkpoint j, [MISR_W] valid (cleared at RUN)
2 final           0           [MISR_W-1:0] final signature, [MISR_W] valid (cleared at RUN,
                              set on entering COMPARE)
================= =========== ====================================================================

An undefined item (class 3, a checkpoint j >= CKPT_DEPTH, a chain c >= NUM_CHAINS) returns data
0. The data returns through the status snapshot, so a read just after the index write can show
the previous item: software retries until the echo matches.

The crossing
------------

Three paths, nothing else crosses. The crossing (``alb_xing``) is shared with the memory BIST and
knows only widths and targets: one write strobe per target, the status word with its run flag, a
progress count (Alphecca-MBIST units, "Crossing").

**Config path, TCK to clk.** Two-phase toggle handshake.

* On the rising TCK edge into Update-DR the TAP latches ``accept`` (writable register, length
  reached, not busy) and the target, into flops that TRST* does not reset; both are recomputed on
  every rising edge, so they pulse for the Update-DR cycle only.
* On the falling edge in Update-DR, if ``accept`` and the TLR flag was low at the preceding rising
  edge, the holding register takes {target, LOST_WRITE, payload} and ``req`` toggles. The load
  depends only on flops that are stable over the falling edge, whatever TRST* does.
* Busy while ``req != ack_sync``. An update while busy is dropped (DROPPED_BUSY), never queued.
* clk side: a request is ``req_sync != ack``. The capture register takes the holding register and
  ``ack`` follows ``req_sync``; the next cycle pulses one write strobe for the target, with the
  payload held until the next capture.
* The TLR flag is set asynchronously by TRST* and otherwise loads ``tlr_next = (state_next ==
  TLR)``. The crossing takes ``tlr_next`` at every rising edge into two flops that TRST* does not
  touch; ``req`` resets to 0 only on a falling edge after both are high, that is after the state
  machine entered or stayed in Test-Logic-Reset at two rising edges in a row. The flag has then
  been high without a break for over one TCK, and stays high past that falling edge, so the clk
  side adopts on both sides of the change. A TRST* pulse alone, or a one-TCK visit, leaves
  ``req`` alone, which is harmless: ``ack`` already equals it. A TRST* edge near a TCK edge
  cannot fake two synchronous samples.
* The clk side adopts (``ack = req_sync``, no strobe) while the synchronized TLR flag is high and
  for 3 cycles after it falls, and during clk reset and for 3 cycles after its release.
* A TLR seen on the clk side sets the access flag TAP_RESET: a TAP reset may have swallowed an
  update already reported OK.
* TCK stopped: a request in flight completes on the clk side; the TCK side sees the ack when TCK
  resumes. Nothing is delivered twice.
* Latency, accepted Update-DR falling edge to the strobe: at most 5 clk cycles (up to 1 to the
  first clk edge, 2 sync, 1 detect and capture, 1 strobe), one more if the first synchronizer flop
  resolves late; the requirement is 8.

**Status path, clk to TCK.** The mirror image. The clk side loads the live status word into a held
snapshot and toggles ``s_req`` whenever the previous one is acknowledged, but not during clk reset,
nor while the synchronized TLR flag is high, nor for 3 cycles after either. In clk reset alone
``s_req`` and the snapshot hold, so a request in flight is neither withdrawn nor rewritten: the
TCK side copies the word it was offered. While the TAP resets both handshake flops go to 0:
the clk side clears ``s_req`` while the synchronized TLR flag is high, and the TCK side holds
``s_ack`` at 0 and copies nothing in Test-Logic-Reset and for 4 rising edges after it, longer
than that change takes to arrive. Both are then known after power-up, even from X. Otherwise the
TCK side, on a request, copies the snapshot into the register STATUS and DIAG capture from, and
acknowledges. A stopped TCK freezes the copy.

**Progress.** Patterns done, Gray-coded in a clk register, one synchronizer per bit, converted to
binary on the TCK side. It steps at most once per pattern (at least 5 clk cycles). It returns to
0 at RUN and clk reset, a multi-bit step. A run flag (state in CHECK .. COMPARE or ABORT) crosses
in the status snapshot with the status word: while the copied flag is low the TCK side takes a
value only when two consecutive samples agree; while it is high it takes every sample.

Run sequence
------------

::

  IDLE/DONE -RUN-> CHECK -> FLUSH_PRE -> LOAD -> {CAPTURE -> SHIFT} x N -> FLUSH_POST -> COMPARE -> DONE
  CHECK..COMPARE -STOP-> ABORT -> IDLE (ERROR, ABORTED)   clk reset -> IDLE   CLEAR in IDLE/DONE -> IDLE
  CHECK error or FLUSH_PRE error -> DONE (ERROR)

==== =========== ====================================================================
code state       what happens
==== =========== ====================================================================
0    IDLE        nothing; writes applied
1    CHECK       configuration and access checks; on error DONE with no pulse issued
2    FLUSH_PRE   chain flush (below); an error ends the run in DONE
3    LOAD        L shifts of pattern 0, MISR off
4    CAPTURE     SE low, launch and capture per domain, SE high
5    SHIFT       L shifts: unload pattern p into the MISR, load p + 1
6    FLUSH_POST  the flush again; an error is reported with phase post
7    COMPARE     final compare
8    DONE        verdict held; RUN starts again, CLEAR returns to IDLE
9    ABORT       enables low, SE low, lbist_active low, then IDLE
==== =========== ====================================================================

* RUN is accepted in IDLE and DONE and ignored otherwise. It clears verdict, error code, chain,
  phase, fail_final, failing checkpoint and window, progress and the observed-checkpoint and
  final valid bits. CLEAR in IDLE or DONE clears verdict, error code, chain, phase, fail_final,
  failing checkpoint and window; the observed checkpoints, final signature and progress stay
  readable until the next RUN, the chain items until the next flush starts.
* CHECK samples the check result no earlier than 2 cycles after the RUN strobe, so an access flag
  set by the RUN bundle itself (LOST_WRITE) is seen.
* STOP acts only in CHECK..COMPARE. CHECK lasts 3 cycles, shorter than any second JTAG update,
  so over the pins a STOP lands in FLUSH_PRE at the earliest. ABORT drops every ``clk_en`` at
  once, then ``scan_en``, then ``lbist_active``; IDLE within 8 clk cycles of the STOP strobe.
  A STOP strobe in the cycle of an unload's last shift leaves that pattern out of progress and
  its checkpoint unstored. A STOP drops the compares not yet decided and the report keeps those
  decided before it: a strobe 1 to 3 cycles after an unload's last shift stores that checkpoint
  (valid in DIAG) but does not compare it, and one in COMPARE's first cycle leaves the stored
  final signature uncompared.
* CONFIG, MASK, EXPECT and CHAINLEN writes that arrive in CHECK..ABORT are not applied and set
  WRITE_BUSY;
  CONTROL and DIAG writes are always applied. The CONFIG register cannot change during a run, so
  it is the run's copy.
* ``lbist_active`` is high from FLUSH_PRE to the end of FLUSH_POST: 3 + q cycles before the
  first flush pulse and 6 after the last; between a flush's last pulse and LOAD's first, and
  between the last unload pulse and the second flush's first, lie 4 + q idle cycles.

**Pattern timing.** Edges numbered within a pattern; a pulse "at edge e" is an enable high in the
cycle that ends at edge e. Divider q, settle s, D domains, chain length L:

=========================== ============================================================
edges                       what
=========================== ============================================================
q, 2q, .. Lq                shift pulse on every ``clk_en``, SE high
Lq + 1                      SE falls (no pulse)
Lq + s + 1 + 2d             launch of domain d (d = 0 .. D-1), SE low
Lq + s + 2 + 2d             capture of domain d
Lq + s + 2D + 1             SE rises (no pulse)
Lq + 2s + 2D                last edge of the pattern; the next pattern's first pulse is at q
=========================== ============================================================

* Pattern period = L x q + 2s + 2D cycles with no other bubble. At q = 1, s = 4, D = 4 this is
  L + 16, the requirement's bound.
* SE changes only on an edge without a pulse and holds s periods before the next pulse, on both
  sides of capture; the one exception is a clk reset, after which every output is low at once.
  No two domains pulse in the same cycle outside shift.
* The PRPG, the flush generator and the MISR advance on the shift pulse's edge.

Pattern source
--------------

* LFSR (Galois, multiply by x): ``s_next = {s[W-2:0], 0} ^ (s[W-1] ? poly : 0)``. State 0 and
  c0 = 0 are refused at CHECK. The seed loads at CHECK; the LFSR steps on every shift pulse of
  LOAD and SHIFT, so shift t (t = 0, 1, .. of the run) sees state ``s_t`` = seed stepped t times.
* Phase shifter: chain c gets ``s[a_c] ^ s[b_c] ^ s[e_c]``, three distinct taps from the constant
  table ``rtl/lbist/alb_ps_taps.vh``, generated by ``scripts/gen_ps_taps.py``. Distinct tap sets
  give distinct phases of the m-sequence.
* The first bit shifted into a chain ends in its last cell: after the L shifts of a load, cell i
  (0 = nearest ``chain_si``) holds the bit of shift L - 1 - i of that load. A chain of L_c < L
  cells keeps the last L_c bits; its unload gives its L_c captured bits, then the first L - L_c
  bits of the next load, which enter the MISR like any other (they are known).
* ``chain_si`` is a falling-edge flop: outside FLUSH, LOAD and SHIFT and in reset it is 0; in a
  flush it takes the flush bit, else the phase-shifter bit.

Compaction
----------

* MISR (Galois, same form) with the fixed polynomial of ``rtl/lbist/alb_lbist_defs.vh``
  (x^64+x^4+x^3+x+1 and x^32+x^22+x^2+x+1, after Xilinx XAPP052 table 3). Cleared at RUN. On each shift pulse of SHIFT:
  ``m_next = step(m) ^ in`` with ``in[i]`` the XOR of ``so[c] & ~mask[c]`` over chains with
  c mod MISR_W = i. ``so`` is the falling-edge sample of that pulse's cycle (the bit leaving the
  chain at that edge).
* Mask window (chain, first, last) masks the chain's whole unload of every pattern p with
  first <= p <= last. ADD takes the next free entry; ADD on a full table sets MASK_FULL and is
  not stored. The mask vector of pattern p is computed from all entries in parallel during the
  capture window of p and registered before the unload starts. An X on a masked chain never
  reaches the MISR.
* Checkpoint j is the MISR after the unload of pattern (j + 1) x 2^k - 1. It is written to the
  observed store and compared with expected entry j if that entry was loaded. The final signature
  (after the unload of N - 1) is compared in COMPARE with the final expected register if loaded.
* Failing window: the run keeps the last loaded checkpoint m that matched before the first loaded
  mismatch j. FAIL reports checkpoint j with win_first = (m + 1) x 2^k (0 if none) and win_last =
  (j + 1) x 2^k - 1. A final mismatch with no checkpoint mismatch reports fail_final (fail_ckpt
  0) with win_last = N - 1. Expectations that contradict each other (a final that differs from a
  matching checkpoint taken after pattern N - 1) give an empty window, win_first > win_last.
* An unknown MISR bit compares as a mismatch (four-state simulation gives FAIL, never PASS or X).

Chain flush
-----------

All chains at once, SE high, at the configured divider, FLUSH_SHIFTS pulses (7252 mcu, 310 pad):

========= ===================== =============================================================
step      shifts                chain_si
========= ===================== =============================================================
zeros     MAX + 16              0
pass 0    MAX + 18              sequence b_i = (i >> 1) & 1, i.e. 0011 repeating
pass s    MAX + 10 each,        the sequence continues, inverted on chains whose index has
          s = 1 .. ceil(log2 C) bit s - 1 set
========= ===================== =============================================================

Index i counts shifts from the start of pass 0. o_c(t) is chain c's output after t shifts of pass 0
onward, taken by the falling-edge sample in the cycle of pulse t + 1. A chain of L cells and
polarity r shows ``o(t) = b_{t-L} ^ inv_c(pass of t-L) ^ r``.

* r_c = o_c(0). The first t with o_c(t) != r_c (searched over pass 0) is n_c; the measured length
  is n_c - 2 (0 if none).
* Pass-0 check: o_c(n_c + 1 .. n_c + 8) follow the sequence (bits b_3 .. b_10, XOR r_c).
* Polarity check s: the 8 samples at t = T_s + MAX + 2 .. T_s + MAX + 9 (T_s = start of pass s)
  equal ``b_{t-L_c} ^ inv_c(s) ^ r_c`` with L_c = n_c - 2, the measured length; any two chains
  differ in some pass, so a bridge or a cell that takes a neighbour chain's bit is found.
* Range: lengths up to MAX + 15 are measured. A chain 16 or more cells over MAX never shows its
  first 1 in pass 0 and reads STUCK0 (or the code its old contents give); it is reported as an
  error either way.

Per chain the first that holds, in this order, is its code: STUCK0 (every pass-0 sample 0), STUCK1
(every pass-0 sample 1), INVERTED (r_c = 1), LONG (n_c > L_c + 2), BAD_SEQUENCE (a check
bit wrong), SHORT (n_c - 2 < L_c), with L_c the chain's length (CHAINLEN, else L). The
lowest-numbered chain with a code gives the run's error.

Errors, access flags, verdict
-----------------------------

==== ============== ==================================================================
code error          cause
==== ============== ==================================================================
0    NONE
1    ZERO_PATTERNS  N = 0
2    BAD_CHAIN_LEN  L = 0 or L > MAX_CHAIN_LEN (err_chain 0); else a CHAINLEN entry > L
                    (err_chain: the lowest such chain)
3    ZERO_SEED      seed[PRPG_W-1:0] = 0
4    BAD_POLY       c0 = 0
5    BAD_CKPT       N > CKPT_DEPTH x 2^k
6    ACCESS         an access flag is set
7    STUCK0         flush, chain in err_chain
8    STUCK1
9    INVERTED
10   LONG
11   BAD_SEQUENCE
12   SHORT
13   ABORTED        STOP during a run
==== ============== ==================================================================

* CHECK tests codes 1 to 6 in that order; the first wins. One error code per run: the first
  recorded wins until RUN, CLEAR or clk reset.
* Access flags (clk side, sticky): LOST_WRITE (carried in a bundle), WRITE_BUSY (write during a
  run), MASK_FULL (ADD on a full table), TAP_RESET (TLR seen). An applied CONFIG clears them all,
  with the mask table, every expected entry and every CHAINLEN entry; nothing else but a clk
  reset clears them. RUN with any set ends in ERROR ACCESS.
* With ERROR the failing checkpoint, window and fail_final fields still show what the compare
  found (a chain that broke in the run usually also mismatches).
* Verdict at DONE: ERROR if an error code is set; else FAIL if a loaded expectation (checkpoint
  or final) mismatched; else PASS if the final expected signature was loaded, and so compared;
  else NONE. Checkpoints alone never give PASS: they cover only the patterns up to the last one
  reached, and a loaded checkpoint the run never reaches is not compared at all.

Tcl layer
---------

``sw/lbist/alb_lbist.tcl`` runs in OpenOCD (and in tclsh for its tests). ``lbist_select`` picks the
configuration and TAP. Each command is an IR scan and a DR scan of one register, followed by a
STATUS read (IR and DR scan) to check the result field.

======================================================= ==========================================
command                                                 does
======================================================= ==========================================
lbist_config -patterns N -seed S [-shift_div Q] [-poly  CONFIG; -poly defaults to the primitive
P] [-chain_len L] [-ckpt_log2 K] [-settle S]            polynomial of the PRPG width, -ckpt_log2
                                                        to ceil(log2(N / CKPT_DEPTH))
lbist_chain_len -chain C -length LC                     CHAINLEN, for each chain shorter than L
lbist_mask -chain C -from F -to T                       MASK ADD
lbist_expect SIG [CKPT ...]                             EXPECT of the final and checkpoints 0..
lbist_run                                               CLEAR if DONE, then RUN
lbist_status                                            PASS; FAIL patterns F..T checkpoint j or
                                                        FINAL; ERROR code chain c phase; NONE; or
                                                        the run state
lbist_stop, lbist_diag                                  STOP; chain lengths, codes, checkpoints
======================================================= ==========================================

A value that does not fit the configuration (a seed wider than PRPG_W, a chain out of range) is
refused before any scan. DROPPED_SHORT is an error; DROPPED_BUSY on CONFIG, CONTROL or DIAG is
retried, and on MASK, EXPECT or CHAINLEN (which set LOST_WRITE) the writes since the last
CONFIG are replayed from it.
