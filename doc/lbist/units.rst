Unit interfaces
===============

Every LBIST unit takes the configuration parameters (NUM_CHAINS, MAX_CHAIN_LEN, PRPG_W, MISR_W,
NUM_DOMAINS, MASK_ENTRIES, CKPT_DEPTH, PATTERN_W) and includes ``alb_lbist_defs.vh`` for the names
below; the shared TAP core and crossing take widths only. "reg" marks an output driven straight from a flop; "pulse" is high for one cycle. All
clk-side pulses and levels are registered unless the table says "comb".

Wrappers
--------

============ =============================================================
module       ports
============ =============================================================
alb_sync     #(WIDTH, STAGES=2) clk, d[WIDTH], q[WIDTH]. Not reset.
alb_rst_sync clk, arst_n (asynchronous), rst_n: asserts at once, releases after two clk edges.
alb_ram      #(DEPTH, WIDTH) clk, wr_en, wr_addr, wr_data, rd_en, rd_addr, rd_data (registered,
             one cycle after rd_en). Flop array, no reset (valid bits live beside it).
============ =============================================================

TAP core and register map (tck)
-------------------------------

``alb_tap`` is the TAP core shared with the memory BIST: its ports are in the Alphecca-MBIST
units document, section "TAP core". The LBIST binds DR_W to its longest register (CONFIG: 165 on
mcu, 97 on pad), TGT_W = 3, PAYLOAD_W = CFG_LEN and its IDCODE; ``alb_lbist`` computes DR_W.

``alb_lbist_regmap`` (combinational) takes ``ir``, ``result``, ``tck_status_word`` and
``tck_progress`` and drives the core's ``map_`` ports. IDCODE, BYPASS and every other code are
the core's (``map_hit`` low).

======== ======== ======== ============ =========== ============ ===============================
IR       map_len  writable lost on drop clears lost target       capture
======== ======== ======== ============ =========== ============ ===============================
CONFIG   CFG_LEN  yes      yes          yes         TGT_CONFIG   result
MASK     MASK_LEN yes      yes                      TGT_MASK     result
EXPECT   EXP_LEN  yes      yes                      TGT_EXPECT   result
CHAINLEN CLEN_LEN yes      yes                      TGT_CHAINLEN result
CONTROL  CTL_LEN  yes                               TGT_CONTROL  result
STATUS   STAT_LEN                                                progress, status fields, result
DIAG     DIAG_LEN yes                               TGT_DIAG     echo and item data, result
======== ======== ======== ============ =========== ============ ===============================

alb_xing (both)
---------------

The crossing shared with the memory BIST: its ports are in the Alphecca-MBIST units document,
section "Crossing". The LBIST binds TGT_W = 3, NUM_TGT = 6, PAYLOAD_W = CFG_LEN, STATUS_W =
STATUS_WORD_W and PROGRESS_W = PATTERN_W; ``alb_lbist`` names the strobes ``wr_config``,
``wr_mask``, ``wr_expect``, ``wr_control``, ``wr_diag`` and ``wr_chain_len`` (``wr_strobe``
bit TGT_*), feeds ``progress`` from ``patterns_done``, and drives ``status_run`` from the status
word: state in CHECK .. COMPARE or ABORT.

alb_seq (clk)
-------------

================ ==== ============================================================
port             dir  meaning
================ ==== ============================================================
wr_config        in   CONFIG strobe; applied when not run_active
wr_control       in   CONTROL strobe (RUN, STOP, CLEAR bits of wr_payload)
wr_payload       in
cfg_patterns ..  out  reg, the CONFIG register fields other units read: cfg_patterns, cfg_seed,
                      cfg_poly, cfg_chain_len, cfg_klog (divider and settle stay inside)
cfg_applied      out  comb, wr_config & ~run_active (clears mask table, expected, access flags)
state            out  reg, ST_*
run_active       out  state in CHECK .. ABORT
run_start        out  pulse, first cycle of CHECK
clear_cmd        out  pulse, a CLEAR was accepted
check_fail       out  pulse, CHECK found check_err != 0 (alb_diag records the code)
run_abort        out  pulse, first cycle of ABORT (alb_diag records ABORTED)
run_done         out  pulse, first cycle of DONE (alb_diag sets the verdict)
prpg_load        out  pulse in CHECK: LFSR takes cfg_seed
pattern_shift    out  reg, high in the shift-pulse cycles of LOAD and SHIFT
shift_pulse      out  reg, high in every shift-pulse cycle (FLUSH, LOAD, SHIFT)
si_enable        out  reg, lock-up stage enabled (flush, LOAD, SHIFT)
si_flush         out  reg, lock-up stage takes the flush bits
flush_start      out  pulse, at least one cycle before the first pulse of a flush
flush_phase      out  reg, 0 in FLUSH_PRE, 1 in FLUSH_POST
misr_step        out  reg, high in the shift-pulse cycles of SHIFT
misr_clear       out  pulse with run_start
pat_idx          out  reg, pattern p of the current CAPTURE and SHIFT
capture_start    out  pulse, first cycle of CAPTURE for pat_idx
unload_done      out  pulse, cycle after the last misr_step of pattern pat_idx
compare_start    out  pulse, first cycle of COMPARE
patterns_done    out  reg, unloaded patterns; 0 at run_start and reset
check_err        in   from alb_diag, registered check result
flush_done       in   pulse from alb_diag, flush evaluated
flush_fail       in   with flush_done: a chain has a code
cmp_done         in   pulse from alb_cmp, final compare done
scan_en, clk_en, out  reg, to the chip
lbist_active
================ ==== ============================================================

alb_prpg (clk)
--------------

============================= ==== =============================================
port                          dir  meaning
============================= ==== =============================================
cfg_seed, cfg_poly            in
prpg_load, pattern_shift      in   load the seed; step on a pattern shift pulse
si_enable, si_flush           in
flush_bits[NUM_CHAINS]        in   from alb_diag, valid in every flush pulse cycle
chain_si[NUM_CHAINS]          out  falling-edge lock-up flops; 0 in reset and when disabled
============================= ==== =============================================

alb_cmp (clk)
-------------

============================ ==== ===============================================
port                         dir  meaning
============================ ==== ===============================================
chain_so[NUM_CHAINS]         in   from the chip
so_sample[NUM_CHAINS]        out  falling-edge sample of chain_so (alb_diag reads it too)
wr_mask, wr_expect,          in   applied when not run_active
wr_payload, run_active
cfg_applied                  in   empties the mask table, clears every expected valid bit
cfg_patterns, cfg_klog       in
run_start, misr_clear        in   clear MISR, observed valid bits, failing-window state
run_abort                    in   drops the compares not yet decided
misr_step, capture_start,    in   from alb_seq
pat_idx, unload_done,
compare_start
cmp_done                     out  pulse, final compare done
cmp_fail                     out  reg, a loaded expectation mismatched in this run
fail_final, fail_ckpt,       out  reg, the failing checkpoint and window
win_first, win_last
final_compared               out  reg, the final expected signature was loaded and compared in this run
mask_full_err                out  pulse, ADD on a full table
diag_ckpt_idx                in   checkpoint number for DIAG
diag_ckpt_sig, _valid        out  observed checkpoint (registered read)
final_sig, final_valid       out  reg, final signature of the last run
============================ ==== ===============================================

alb_diag (clk)
--------------

============================ ==== ===============================================
port                         dir  meaning
============================ ==== ===============================================
cfg_patterns, cfg_seed,       in   for the checks
cfg_poly, cfg_chain_len,
cfg_klog
check_err                    out  reg, first failing check of the current configuration and
                                  access flags (ERR_NONE if none)
flush_start, flush_phase,    in   from alb_seq
shift_pulse
so_sample                    in   from alb_cmp
flush_bits[NUM_CHAINS]       out  reg, flush bit of the current pulse cycle, per chain
flush_done, flush_fail       out  pulse, after the last flush pulse's sample is evaluated
state, run_start, clear_cmd, in   from alb_seq
check_fail, run_abort,
run_done,
run_active, cfg_applied
wr_config, wr_mask,          in   from alb_xing: access flags, the DIAG index and the CHAINLEN
wr_expect, wr_control,            table (per-chain L_c, in flops)
wr_diag, wr_chain_len,
wr_payload, wr_lost_write,
tap_reset
mask_full_err                in   from alb_cmp
cmp_fail .. final_compared   in   from alb_cmp, for the verdict and STATUS
diag_ckpt_idx                out  to alb_cmp
diag_ckpt_sig .. final_valid in   from alb_cmp
status_word                  out  reg [STATUS_WORD_W-1:0], the live status word
============================ ==== ===============================================

Timing contracts
----------------

* A strobe's payload is valid in the strobe cycle and held after it.
* ``flush_bits`` must hold the bit of flush pulse g in the cycle of pulse g: the generator steps
  on each ``shift_pulse`` edge after ``flush_start``. The lock-up flop samples it at the falling
  edge of that cycle.
* ``so_sample`` in the cycle of a pulse is the bit leaving the chain at that pulse's edge.
* ``unload_done`` is high in the cycle after the last ``misr_step`` of pattern ``pat_idx``, while
  ``pat_idx`` still names it. The MISR then holds its value for that cycle and at least 3 more.
* ``capture_start`` is high in the first cycle of CAPTURE, with ``pat_idx`` already the new
  pattern (for p >= 1, the cycle after ``unload_done``). The first ``misr_step`` of that pattern
  comes at least 3 cycles later, so the mask vector has two register stages to settle.

Coding conventions
------------------

* Verilog-2005, one module per file, module prefix ``alb_``, registers ``*_reg`` with their next
  values ``*_next``; synchronous reset everywhere except the TAP's TRST*.
* A unit's ports are listed in its header and declared in its body after
  ``` `include "alb_lbist_defs.vh"```, since their widths use its names (slang refuses a name used
  before its declaration).
* Synchronizers only through ``alb_sync`` and ``alb_rst_sync``; storage arrays through ``alb_ram``.
* Assertions live in bound SystemVerilog checkers under ``dv/common/checkers`` and
  ``dv/lbist/checkers``, never in the RTL.

Phase-shifter table
-------------------

``rtl/lbist/alb_ps_taps.vh`` is generated by ``scripts/gen_ps_taps.py`` and included in
``alb_prpg``. For each PRPG width it holds one packed constant of 64 chains x 24 bits, chain c at
``[24c +: 24]`` = {a, b, e} (8 bits each, a > b > e), one chain per line::

  localparam [64*24-1:0] PS_TAPS_W64 = {
      8'd61, 8'd40, 8'd7,  // chain 63
      ...
      8'd55, 8'd21, 8'd3  // chain 0
  };

The model reads the same lines. Within a width the 64 tap sets are distinct, no two share two
taps, and under the default PRPG polynomial no chain's stream equals another's shifted by fewer
than 2048 bits (with a sparse polynomial, taps {a, b, e} and {a-1, b-1, e-1} would give the same
stream one bit apart). A user polynomial keeps the distinct phases but not that separation bound.
