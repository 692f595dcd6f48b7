Alphecca-MBIST specification
============================

Memory BIST controller for the SRAMs of a microcontroller die, reached through its own IEEE
1149.1 TAP. It runs March tests at speed on every SRAM in parallel through a collar per SRAM,
logs the fails, holds a row and IO repair per SRAM in registers that drive the SRAMs'
redundancy, and reports PASS, FAIL, REPAIRED or ERROR. It shares the TAP core, the crossing and
the wrappers with the LBIST (Alphecca-LBIST specification, sections "JTAG registers" and "The
crossing") and needs nothing else of it.

Shared widths, codes and field positions live in ``rtl/mbist/alb_mbist_defs.vh`` (after
``rtl/common/alb_tap_defs.vh``); software sees the same numbers in ``sw/mbist/alb_mbist_regs.h``;
``make test`` checks that the two agree.

Block diagram
-------------

::

          TCK domain              |                     clk domain
 tck tms +-------------+ bundle   |  +----------+ strobes +---------------+ op bus (registered)
 tdi --->| alb_tap     |--------->|->| alb_xing |-------->| alb_mbist_seq |-----+-------------+
 trst_n  | + alb_mbist |          |  |          | status  | run FSM, loops|     |             |
 tdo <---|   _regmap   |<-snapshot|--|          |<---+    | counter, issue|  +--v---------+ +-v---------+
         +-------------+<-Gray----|--|          |    |    +-------^-------+  | collar 0   | | collar n  |
                                  |  +----------+    |    +-------+-------+  | mux, map,  | |           |
                                  |                  |    | alb_mbist_algo|  | expected,  | |           |
                                  |                  |    | built-in, user|  | compare,   | |           |
                                  |  +---------------+-+  +---------------+  | FIFO, first| |           |
                                  |  | alb_mbist_diag  |<--- fail records ---| fails,     | |           |
                                  |  | checks, flags,  |    (lowest index)   | repair reg | |           |
                                  |  | log, counts,    |---- repair writes ->+--^-----+---+ +-----------+
                                  |  | STATUS, DIAG    |                  s_ ---+     +--- m_ (SRAM wrapper)
                                  |  +-----------------+

Configurations
--------------

============== ==================================== ============================== ==============
parameter      mcu                                  pad                            meaning
============== ==================================== ============================== ==============
NUM_MEMS       4                                    1                              SRAMs, a collar each
SRAM 0         4096 x 32, mux 8, 2 rows, 1 IO, RL 1 256 x 8, mux 4, 1 row, 1 IO,   geometry
                                                    RL 1
SRAM 1         4096 x 32, mux 8, 2 rows, 1 IO, RL 2 -
SRAM 2         1024 x 32, mux 4, 1 row, 1 IO, RL 1  -
SRAM 3         256 x 16, mux 4, no spares, RL 1     -
USER_ELEMENTS  16                                   8                              user table entries
MAX_OPS        8                                    8                              ops per element
FIFO_DEPTH     8                                    8                              fail records per collar
FAIL_LOG_DEPTH 16                                   4                              fail log entries
IDCODE         0x1A1B1001                           0x1A1B1001                     part 0xA1B1 (LBIST 0xA1B0)
============== ==================================== ============================== ==============

"mux" is the column mux, "rows" the spare rows, "IO" the spare IOs and RL the read latency. The
maxima over a configuration's SRAMs size the shared fields:

========================== ===== ===== ====================================
maximum                    mcu   pad   field
========================== ===== ===== ====================================
ADDR_W                     12    8     address and counter bits
DATA_W                     32    8     word width
ROW_W                      9     6     row bits
SPARE_ROWS_MAX             2     1     spare row slots of a repair word
SPARE_IOS_MAX              1     1     spare IO slots of a repair word
========================== ===== ===== ====================================

A collar's geometry is its own parameter set: words and column mux powers of two, width, spare
rows 0..2, spare IOs 0..2, read latency 1 or 2. ``alb_mbist`` takes them as vectors of 8-bit
fields, SRAM n at bits ``[8n+7:8n]``: MEM_ADDR_W, MEM_DATA_W, MEM_MUX_LOG2, MEM_SPARE_ROWS,
MEM_SPARE_IOS, MEM_READ_LAT. ``rtl/mbist/mcu.f`` and ``rtl/mbist/pad.f`` list the sources of
``alb_mbist_mcu`` and ``alb_mbist_pad``, which bind them and bring out each SRAM's ports.

Ports
-----

Of ``alb_mbist_mcu`` and ``alb_mbist_pad``; ``<k>`` is the SRAM index, W its width, A its
address bits, R and C its spare rows and IOs (ports of an SRAM without spares are absent).

======================= ===== ==== ==================================================================
port                    dir   dom  meaning
======================= ===== ==== ==================================================================
clk                     in    clk  system clock, 50 MHz; also every SRAM's clock
rst_n                   in    clk  synchronous reset, active low
por_n                   in    clk  power-on reset, synchronous: repair registers and self-repair state
tck, tms, tdi           in    tck  JTAG
trst_n                  in    -    TRST*, or the chip's power-on reset where there is no pin
tdo, tdo_en             out   tck  TDO and its enable, both on the falling edge
mbist_active            out   clk  high while any collar may be in test mode: the chip holds the SRAMs' users
bisr_start              in    clk  power-up self-repair request (rising edge)
bisr_done, bisr_pass    out   clk  power-up self-repair finished, and every SRAM CLEAN or REPAIRED
s_fuse_valid            in    clk  fuse load port, ready/valid (``s_fuse_ready`` out)
s_fuse_data             in    clk  fuse word: SRAM index and repair word
fuse_err                out   clk  sticky: a fuse word was invalid
s_ram<k>_ce, _we        in    clk  system request: chip enable, write enable
s_ram<k>_addr [A]       in    clk  system address
s_ram<k>_wdata [W]      in    clk  system write data
s_ram<k>_wmask [W]      in    clk  system per-bit write mask
s_ram<k>_rdata [W]      out   clk  read data to the system (0 in test mode)
m_ram<k>_ce, _we        out   clk  to the SRAM wrapper
m_ram<k>_addr [A]       out   clk
m_ram<k>_wdata [W]      out   clk
m_ram<k>_wmask [W]      out   clk
m_ram<k>_rdata [W]      in    clk  from the SRAM wrapper, READ_LAT cycles after the request
m_ram<k>_rep_row_en [R] out   clk  spare row r in use
m_ram<k>_rep_row [R x]  out   clk  the row spare row r replaces, ROW bits each
m_ram<k>_rep_io_en [C]  out   clk  spare IO c in use
m_ram<k>_rep_io [C x]   out   clk  the IO spare IO c replaces, log2(W) bits each
======================= ===== ==== ==================================================================

Every output is a register or a mux of registered test values and the system's inputs. The
functional path ``s_`` to ``m_`` and ``m_ram<k>_rdata`` to ``s_ram<k>_rdata`` is a mux only,
selected by the collar's test-mode flop.

Clocks and resets
-----------------

* ``clk`` 50 MHz and ``tck`` 20 MHz, asynchronous, f_tck <= f_clk / 2. All SRAMs of one
  controller are on ``clk``; SRAMs on other clocks need another controller.
* ``rst_n`` resets every clk-domain control flop except the ``por_n`` state: the controller is in
  IDLE and every collar out of test mode one cycle after ``rst_n`` is sampled low. After it the
  CONFIG register holds 0, every STATUS field is 0 except the access flags a TLR sets and the
  ``por_n`` state, and the DIAG items read 0 with their valid bits 0.
* ``por_n`` resets the repair registers, the ``unverified`` flags, ``fuse_err`` and the
  power-up self-repair state. A warm reset (``rst_n`` alone) never takes a repair from an SRAM.
* ``trst_n``: as the LBIST's (TRST* asynchronous assert, synchronized release; the rest of the
  TCK domain resets in Test-Logic-Reset).

The SRAM wrapper contract
-------------------------

The integrator's wrapper (RAMs sit behind wrappers) is synchronous single-port:

* inputs ``ce``, ``we``, ``addr``, ``wdata``, ``wmask`` are registered at the rising edge; a
  write stores ``wdata`` in the bits where ``wmask`` is 1; read data is valid to be sampled at
  the READ_LAT-th rising edge after the one that took the read, and holds until the next read;
* logical address = {row, column}, the column being the low log2(mux) bits; data bit i of the
  word at column x sits on physical bit line i x mux + x of its row;
* repair port: per spare row {enable, row address}, per spare IO {enable, IO index}. Steering:
  an access to a repaired row goes to its spare row; then bit i of the word comes from the spare
  IO column if IO i is repaired. The spare IO column spans every row, spare rows included, so a
  row repair and an IO repair cross correctly. With two spare rows on one row, or two spare IOs
  on one IO, the lower index wins (the controller never writes such a word).
* a read after a write to the same address in the next cycle returns the written data.

The collar
----------

One per SRAM, all on ``clk``::

  op bus ->[input reg]-> map count, expand background ->[test op reg]-> m_ ports
                                                                    |    SRAM (READ_LAT)
  expected word, element, op, pass, address ... carried alongside ->+-> [read reg] <- m_rdata
                                                                         |
                                                  XOR, X or Z is a fail  v
                                                                   [compare reg] -> fail: FIFO (8),
                                                                                    first fail of the
                                                                                    pass, fail count

* **Test mux.** The collar's test-mode flop loads the controller's ``test_en`` for that SRAM,
  which changes only between runs. In test mode the ``m_`` ports carry the test op register and
  system requests are not passed (``m_ce`` is the test op's); ``s_rdata`` reads 0. Out of test
  mode ``m_`` = ``s_`` and ``s_rdata`` = ``m_rdata``, through the mux only.
* **Op bus.** Registered at the controller and again at the collar input. It carries
  {valid, write, data d, count, background code, element index, op index, pass} and a cancel
  line; the mapping order is a run-static input.
* **Counter mapping.** The counter spans the largest enabled SRAM; a collar ignores counts at or
  past its own word count. Column-fast: the address is the count. Row-fast: the count's low
  log2(rows) bits are the row and the next log2(mux) bits the column. Each collar maps with its
  own geometry.
* **Background.** Code k in 0..log2(W): b0 all zeros, or b_k with bit i = (i >> (k - 1)) & 1
  (b1 = 0xAAAA..., b2 = 0xCCCC..., b3 = 0xF0F0...). A code past the collar's own log2(W) gives
  b0. Code 7 is the physical checkerboard: the word is
  {W{row[0] XOR column[0]}} (with mux >= 2 adjacent bit lines alternate). The word written or
  expected for data d is background XOR {W{d}}.
* **Pipeline.** Op issue (the controller's op register loads) at edge e; collar input register at
  e + 1; test op register and ``m_`` ports at e + 2; the SRAM takes the request at e + 3; the read
  register samples ``m_rdata`` at e + 3 + READ_LAT; the compare register loads at
  e + 4 + READ_LAT. Depth P = 4 + READ_LAT (5 or 6). The expected word, address, element, op,
  pass and background travel with the op.
* **Compare.** Fail vector = expected XOR read, a bit that reads X or Z counting as 1 (case
  inequality), so four-state simulation never passes on unknown data. A read fails when its
  vector is not 0.
* **Fail FIFO.** FIFO_DEPTH = 8 records {pass, address, fail vector, element, op, background}. A
  fail registered at edge f enters the FIFO at edge f + 1 if, after that edge's pop, there is
  room; otherwise it is dropped and counted (overflow). A record can leave at the edge after
  it entered.
* **Credits.** The controller holds a counter per collar, FIFO_DEPTH at run start. In log mode
  all an issued read that the collar will perform (SRAM enabled, count below its size) takes one,
  and the collar returns one when that read passes at the compare register and one when a
  record leaves its FIFO. Op issue stops while any enabled collar has no credit, so no record
  is dropped. In log mode first no credit is taken and issue never stops.
* **First fails.** Each collar keeps the first failing record of each pass (test, verify),
  whatever the log does; valid bits clear at RUN.
* **Repair register.** {apply, per spare row {en, row}, per spare IO {en, IO}} and an
  ``unverified`` flag, reset only by ``por_n``. While ``apply`` is set it drives the repair port
  (registered outputs), except in an analysis pass, which forces the port off.
* **Cancel.** At an abort the cancel line clears every valid bit in the collar's pipeline, so no
  further test op reaches the ``m_`` port.

Algorithms
----------

A March element is {order up or down, 1..8 operations, each a read or a write of data d} or a
pause of exactly 2^p idle cycles (p = 0..24). ⇕ runs up. Built-in (a constant table):

============== ===== =========================================================================
algorithm      code  elements
============== ===== =========================================================================
MATS+          0     ⇕(w0); ⇑(r0,w1); ⇓(r1,w0)                                          (5N)
March C-       1     ⇕(w0); ⇑(r0,w1); ⇑(r1,w0); ⇓(r0,w1); ⇓(r1,w0); ⇕(r0)              (10N)
March SS       2     ⇕(w0); ⇑(r0,r0,w0,r0,w1); ⇑(r1,r1,w1,r1,w0); ⇓(r0,r0,w0,r0,w1);
                     ⇓(r1,r1,w1,r1,w0); ⇕(r0)                                           (22N)
March LR       3     ⇕(w0); ⇓(r0,w1); ⇑(r1,w0,r0,w1); ⇑(r1,w0); ⇑(r0,w1,r1,w0); ⇕(r0)  (14N)
Retention      4     ⇕(w0); pause; ⇑(r0,w1); pause; ⇑(r1), each pause 2^p, p = CONFIG.pause (4N)
USER           5     the user table, elements 0..n-1
============== ===== =========================================================================

Element encoding (table entry, ALGO register; ELEM_W = 21):

======== ======= ==============================================================
bits     field   meaning
======== ======= ==============================================================
0        pause   1: a pause element of 2^p cycles, p in bits 9:5
1        down    address order: 0 up, 1 down
4:2      nops    operations - 1
20:5     ops     op j in bits 5+2j+1:5+2j: bit 0 write (1) or read (0), bit 1 data d
======== ======= ==============================================================

Element indices in records count from 0 within the algorithm, pauses included.

**Backgrounds.** CONFIG selects one background (code 0..log2(Wmax), or 7 the checkerboard) or
the set: codes 0..log2(Wmax) then the checkerboard, Wmax being the widest enabled SRAM (mcu 7
backgrounds, pad 5). Each background runs the whole algorithm.

**Op issue.** One operation per cycle to every SRAM, with no bubble between operations,
addresses, elements or backgrounds; the only idle cycles are pauses and credit stalls. For each
background, for each element, for each count (up: 0..N-1, down: N-1..0, N the largest enabled
SRAM's word count), the element's operations in order. A pause element issues nothing for exactly
2^p cycles between the last op before it and the first op after it.

Run length with no stall, for M operations per word, the largest enabled SRAM of N words, B
backgrounds and the pauses: M x N x B + pauses + at most 64 cycles of start and drain, per pass.

Run modes
---------

CONFIG's mode: TEST (0), one pass with the held repair as it is; ANALYZE (1), one pass on the raw
array (repair port forced off) with the repair analysis on, solutions held for APPLY; REPAIR (2),
ANALYZE then APPLY then a verify pass with the repair applied; VERIFY (3), like TEST, and reports
per SRAM whether the held repair verifies. Log mode: first (0) or all (1).

Run sequence
------------

::

  IDLE/DONE -RUN-> CHECK -> TEST { background { element { count { op } } } } -> DRAIN -> DONE
            REPAIR mode: DRAIN -> APPLY -> VERIFY { ... } -> DRAIN -> DONE
  CHECK..VERIFY -STOP-> ABORT -> IDLE (ERROR ABORTED)   rst_n -> IDLE   CLEAR in IDLE/DONE -> IDLE
  CHECK error -> DONE (ERROR)

==== ======= ===========================================================================
code state   what happens
==== ======= ===========================================================================
0    IDLE    nothing; writes applied
1    CHECK   configuration and access checks; on error DONE with no SRAM touched
2    TEST    op issue of the test (or analysis) pass; collars of enabled SRAMs in test mode
3    DRAIN   issue done; waits for the last result in every collar, every FIFO drained and the
             analysis settled
4    APPLY   REPAIR mode: the solutions written to the repair registers
5    VERIFY  op issue of the verify pass
6    DONE    verdict held; RUN starts again, CLEAR returns to IDLE
7    ABORT   op issue stopped, in-flight ops cancelled, test mode off, then IDLE
==== ======= ===========================================================================

* RUN is accepted in IDLE and DONE; in CHECK..ABORT it is ignored and sets RUN_IGNORED. At RUN
  the run count steps, the run source is recorded, and the verdict, error code, per-SRAM status,
  fail counts, first fails, the log (level, overflow, sequence) and progress clear.
* CHECK samples the check result no earlier than 2 cycles after the RUN strobe, so an access
  flag set by the RUN bundle itself is seen. Checks, first match wins: ACCESS (an access flag is
  set), NO_MEMS (no SRAM enabled), BAD_ALGO (code 6 or 7), EMPTY_USER (USER with n = 0),
  BAD_PAUSE (Retention with CONFIG.pause > 24, or USER with a pause element of p > 24), BAD_BG
  (a single background code past log2(Wmax) and not 7), BAD_MODE (a mode or log mode this
  build lacks).
* STOP acts in CHECK..VERIFY and DRAIN: ABORT, then IDLE with verdict ERROR, error ABORTED,
  every SRAM released, within 8 clk cycles of the STOP strobe. The log, fail counts and first
  fails keep what they held at the end of ABORT's first cycle; the records then still in the
  collars' FIFOs are discarded, without log_ovf. ``rst_n`` releases every SRAM in one cycle and
  resets the rest ("Clocks and resets").
* CLEAR in IDLE or DONE clears the verdict, error code and per-SRAM status; the log, first fails
  and counts stay readable until the next RUN.
* APPLY is taken only in DONE after an ANALYZE run whose solutions are still valid; otherwise it
  is ignored and sets BAD_APPLY. RUN, CONFIG, CLEAR and ``rst_n`` invalidate the solutions.
* A CONTROL write with more than one command bit is ignored and sets BAD_CONTROL.
* CONFIG, ALGO and REPAIR writes that arrive in CHECK..ABORT are not applied and set WRITE_BUSY;
  CONTROL and DIAG writes are always applied.
* ``mbist_active`` rises with the first collar's test-mode request and falls one cycle after the
  last collar's test mode drops.

**Drain and log.** Each cycle the log takes the head of the lowest-index non-empty FIFO. In log
mode first the log takes each record drained while it has room (a POP makes room) and discards
the rest (log overflow); the order is fixed by the op schedule and the pipeline depths, and the
model reproduces it. In log mode all the drain stalls while the log is full and resumes as DIAG POPs
make room. Every record gets a sequence number, its position in the run's log order (0, 1, ...).
A POP names the head record by run count and sequence number; one naming any other record is
ignored, so a retried or stale scan never loses a record.

Verdict, errors and per-SRAM status
-----------------------------------

Verdict: 0 NONE, 1 PASS (no fail on any enabled SRAM in the pass that decides), 2 FAIL,
3 REPAIRED (REPAIR mode: every failing SRAM repaired and the verify pass clean), 4 ERROR.

Error codes: 0 NONE, 1 NO_MEMS, 2 EMPTY_USER, 3 BAD_BG, 4 BAD_ALGO, 5 BAD_PAUSE, 6 BAD_MODE,
7 ACCESS, 8 ABORTED.

Access flags (sticky, cleared by an applied CONFIG): bit 0 LOST_WRITE, 1 WRITE_BUSY,
2 TAP_RESET, 3 RUN_IGNORED, 4 BAD_CONTROL, 5 BAD_APPLY, 6 BAD_REPAIR.

Per SRAM: ``failed`` (a fail in the pass that decides), ``unverified``, and the repair status:
0 NONE (not analysed or verified in this run; TEST mode), 1 CLEAN, 2 REPAIRABLE (solution
found, not applied), 3 REPAIRED, 4 UNREPAIRABLE, 5 VERIFY_FAIL (applied and still failing),
6 NO_SPARES (failed with no redundancy).

JTAG registers
--------------

The TAP core's (LBIST specification, "JTAG registers"): 5-bit IR captured as ``00001``, IDCODE
in Test-Logic-Reset, BYPASS for 0x1F and every undefined code, the result field in bits [1:0] of
every private register, the length rule and LOST_WRITE (set by a dropped CONFIG, ALGO or REPAIR
update, cleared by an accepted CONFIG). For DIAG and REPAIR the length rule counts the longer of
the update and capture lengths.

====== ======== ================================== ===============================================
IR     register update (Update-DR)                 capture (Capture-DR), LSB nearest TDO
====== ======== ================================== ===============================================
0x01   IDCODE   -                                  IDCODE
0x08   CONFIG   configuration                      result
0x09   ALGO     user element or clear              result
0x0B   CONTROL  RUN, STOP, CLEAR, APPLY            result
0x0C   STATUS   - (read only)                      result, status fields, progress
0x0D   DIAG     item index, POP                    result, index echo, item data
0x0E   REPAIR   SRAM index, write flag, word       result, index echo, repair register, unverified
0x1F   BYPASS   -                                  0 (one bit); also every undefined code
====== ======== ================================== ===============================================

Fields from the LSB (the first bit shifted in).

**CONFIG** (update). Length 20 (mcu), 17 (pad). An applied CONFIG clears the access flags and
the user table (n = 0).

========= ======= ======== ======== ==========================================================
field     width   mcu bits pad bits meaning
========= ======= ======== ======== ==========================================================
algo      3       2:0      2:0      algorithm code
mem_en    NM      6:3      3        SRAM enable mask
bg        3       9:7      6:4      background code (0..log2(Wmax), 7 checkerboard)
bg_set    1       10       7        1: the background set, bg ignored
row_fast  1       11       8        address order: 0 column-fast, 1 row-fast
pause     5       16:12    13:9     p of the Retention pauses
mode      2       18:17    15:14    0 TEST, 1 ANALYZE, 2 REPAIR, 3 VERIFY
log_all   1       19       16       log mode: 0 first, 1 all
========= ======= ======== ======== ==========================================================

**ALGO** (update). Length 28 (mcu), 27 (pad). op 1 writes element ``index``; with ``last`` it
also sets n = index + 1. op 2 clears the table (n = 0). op 0 does nothing.

========= ======= ======== ======== ==========================================================
field     width   mcu bits pad bits meaning
========= ======= ======== ======== ==========================================================
op        2       1:0      1:0      0 NOP, 1 WRITE, 2 CLEAR
index     UIW     5:2      4:2      user element index
last      1       6        5        this element is the last: n = index + 1
element   21      27:7     26:6     the element (encoding above)
========= ======= ======== ======== ==========================================================

**CONTROL** (update). Length 4: bit 0 RUN, 1 STOP, 2 CLEAR, 3 APPLY; one per write.

**STATUS** (capture). Length 81 (mcu), 64 (pad).

============ ========= ======== ======== ====================================================
field        width     mcu bits pad bits meaning
============ ========= ======== ======== ====================================================
result       2         1:0      1:0      result of the last update
state        4         5:2      5:2      run state
verdict      3         8:6      8:6      verdict
err_code     4         12:9     12:9     error code
access       7         19:13    19:13    access flags
source       1         20       20       run source: 0 TAP, 1 power-up
run_count    8         28:21    28:21    steps at every run start
fuse_err     1         29       29       a fuse word was invalid (sticky, por_n)
pass         1         30       30       pass in op issue now or last: 0 test, 1 verify
mem          5 x NM    50:31    35:31    SRAM n at 31 + 5n: failed, repair status (3), unverified
fails        16        66:51    51:36    total failing reads of the run, saturating
log_level    LCW       71:67    54:52    records in the log
log_ovf      1         72       55       a record was dropped (FIFO full or log full)
progress     8         80:73    63:56    March elements completed in the run
============ ========= ======== ======== ====================================================

**DIAG** (update: index, POP; capture: result, echo, data). Update length 33; capture length 92
(mcu), 63 (pad). A DR scan is as long as the longer of the two.

========= ======= ======== ======== ==========================================================
field     width   mcu bits pad bits meaning
========= ======= ======== ======== ==========================================================
index     8       7:0      7:0      item: class [7:5], number [4:0]
pop       1       8        8        1: pop the head record, if it is the one named
pop_run   8       16:9     16:9     its run count
pop_seq   16      32:17    32:17    its sequence number
========= ======= ======== ======== ==========================================================

===== ======== ====== ============================================================================
class item     number data (from bit 0 of the data field)
===== ======== ====== ============================================================================
0     log      k      k-th record from the head: [0] valid, then the log entry {mem, record, seq},
                      then the run count
1     counts   n      SRAM n: [15:0] failing reads of the test pass, [31:16] of the verify pass
2     first    2n + p SRAM n, pass p: [0] valid, then the record
3     solution n      SRAM n's repair solution: [0] valid, [1] found, then the repair word
===== ======== ====== ============================================================================

Record (as a collar keeps it, FREC_W = 55 mcu, 27 pad): pass [0], address [ADDR_W:1], fail
vector [+DATA_W], element [+4], op [+3], background [+3]. Log entry: mem [MEM_IDX_W-1:0], record,
sequence [+16]. An undefined item returns data 0. The data returns through the status snapshot:
software retries until the echo matches.

**REPAIR** (update: SRAM index, write flag, repair word; capture: result, echo, the register,
``unverified``). Update length 30 (mcu), 14 (pad); capture 32 (mcu), 16 (pad).

Repair word, the maxima's layout (27 bits mcu, 12 pad): [0] apply, then per spare row slot
{en, row (ROW_W)}, then per spare IO slot {en, IO (log2 DATA_W)}, each slot's ``en`` at its LSB.
A written word is checked: SRAM index below NUM_MEMS; in every slot within that SRAM's spare
counts the row below its rows and the IO below its width, enabled or not (the register keeps
only those bits); every slot past its counts all 0; no two enabled slots on one row or one IO. A valid word
is written whole and sets ``unverified``; an invalid one writes nothing and sets BAD_REPAIR. A
write during a run is refused (WRITE_BUSY). With write 0 the update only selects the SRAM shown.

Fault models
------------

The bench's SRAM model and the Python model implement this table independently.

* Each run starts from an initial content given by the test (the same file for both models):
  one hex line per physical row, main rows then spare rows, bit line b at bit b (main bit lines
  0..W x mux - 1, then spare IO c's bit line at column x at W x mux + c x mux + x).
* A sense latch per IO starts at 0, persists across runs and changes only on reads: after each
  read it holds the bit the read returned on that IO.
* Faults are given in a descriptor, one per line:
  ``CLASS A0 A1 A2 A3 VALUE PARAM`` (decimal). Cell coordinates are physical {row, bit line};
  address-decoder faults take logical addresses.

========== ============== ===================================================================
class      arguments      behaviour
========== ============== ===================================================================
SA         row, bl; v     the cell always holds v
TF         row, bl; v     a write of v to a cell holding !v fails (v = 1: up, v = 0: down)
WDF        row, bl        a write of the value the cell holds flips it
RDF        row, bl        a read flips the cell and returns the flipped value
DRDF       row, bl        a read returns the right value and flips the cell
IRF        row, bl        a read returns the wrong value; the cell is unchanged
DRF        row, bl; v; P  a read at least P cycles after the cell's last write finds it, if it
                          holds !v, at v (returns and holds v); P avoids the test's own
                          write-to-read intervals
SOF        row, bl        a read returns the IO's sense latch
CFIN       aggr, vict; t  a transition of the aggressor to t (1 rise, 0 fall) inverts the
                          victim, after the operation completes
CFID       aggr, vict;    a transition of the aggressor to t sets the victim to v
           VALUE = t+2v   (VALUE bit 0 t, bit 1 v), after the operation completes
CFST       aggr, vict;    after every operation, while the aggressor holds s, the victim is set
           VALUE = s+2v   to v
AF_NONE    addr           the address reaches no cell: a write is lost, a read returns all ones
AF_OTHER   addr, addr2    the address reaches addr2's cells instead of its own
AF_MULTI   addr, addr2    the address reaches its own and addr2's cells: a write writes both, a
                          read returns the AND
ROW        row; v         a whole physical row stuck at v, the spare IO column included
IO         io; v          a whole IO stuck at v in every row, spare rows included (io >= W: a
                          spare IO)
========== ============== ===================================================================

* Aggressor and victim are {row, bit line} pairs (A0, A1 and A2, A3), in the same word or in
  different words. "After the operation completes": a write to the aggressor's word that also
  writes the victim sets the victim after the write.
* "Detects" means detects for every initial content tried: all zeros, all ones and seeded random
  contents.

Targets
-------

* March C- over mcu's four SRAMs in at most 10 x 4096 + 64 cycles with one background, and
  7 x 10 x 4096 + 64 with the background set; a REPAIR run at most twice that.
* CONTROL update to the controller within 8 clk cycles of Update-DR.
* STOP strobe to IDLE with every SRAM released within 8 clk cycles.
