Alphecca-MBIST units
====================

What passes between the units of ``alb_mbist``. Widths are those of ``alb_mbist_defs.vh``; NM is
NUM_MEMS. Every unit is on ``clk`` unless marked TCK. Pulses last one cycle; "level" signals are
registered.

Top
---

``alb_mbist`` is wiring only::

  alb_tap (core) <-> alb_mbist_regmap        TCK: IR decode, lengths, capture sources
  alb_xing                                   config bundle, status snapshot, Gray progress
  alb_mbist_seq <-> alb_mbist_algo           run FSM, loops, op issue, credits
  alb_mbist_collar x NM                      one per SRAM, geometry from the parameter vectors
  alb_mbist_diag                             checks, flags, log, counts, STATUS, DIAG, REPAIR

TAP core (``rtl/common/alb_tap.v``, TCK)
----------------------------------------

Parameters DR_W (longest register of the block), TGT_W, PAYLOAD_W, IDCODE. The core has the
16-state machine, the IR, TRST* handling, TDO on the falling edge, IDCODE (0x01), BYPASS (0x1F and
every code the map does not claim), the shared DR with the length check, the result field and
LOST_WRITE, and the update handshake. LEN_W = clog2(DR_W + 1).

================== ===== ============ ==========================================================
port               dir   width        meaning
================== ===== ============ ==========================================================
ir                 out   IR_W         current instruction (changes on the falling edge)
result             out   RESULT_W     result of the last writable update
map_hit            in    1            ir selects a private register of the block
map_len            in    LEN_W        its length
map_writable       in    1            Update-DR of it is a write
map_lost_on_drop   in    1            a dropped update sets LOST_WRITE
map_clears_lost    in    1            an accepted update clears LOST_WRITE (CONFIG)
map_target         in    TGT_W        crossing target of the write
map_capture        in    DR_W         Capture-DR value, result field included
upd_accept         out   1            to the crossing: accepted write (one TCK, from Update-DR)
upd_target         out   TGT_W
upd_payload        out   PAYLOAD_W    the DR's low bits
upd_lost_write     out   1            LOST_WRITE carried by the bundle
busy               in    1            the crossing still holds the previous bundle
================== ===== ============ ==========================================================

``alb_mbist_regmap`` (TCK, combinational) takes ``ir``, ``result``, the TCK copy of the status
word and progress, and drives the ``map_`` ports: CONFIG, ALGO, CONTROL, STATUS, DIAG and REPAIR.

Crossing (``rtl/common/alb_xing.v``)
------------------------------------

Parameters TGT_W, NUM_TGT, PAYLOAD_W, STATUS_W, PROGRESS_W. As the LBIST's, with the clk-side
write strobes one-hot by target: ``wr_strobe[NUM_TGT-1:0]`` (MBIST: bit TGT_CONFIG, TGT_ALGO,
TGT_CONTROL, TGT_DIAG, TGT_REPAIR), ``wr_payload``, ``wr_lost_write``, ``tap_reset``;
``status_word`` and ``status_run`` in (``status_run``: a run is in progress, so progress steps by
one and the TCK side takes every sample); ``progress`` in; ``tck_status_word`` and
``tck_progress`` out.

Controller and algorithm store
------------------------------

``alb_mbist_seq`` owns the CONFIG register (the run's copy: it cannot change during a run), the
run FSM, the background, element, address and op loops, the counter, pauses, credits and the
op bus; ``alb_mbist_algo`` the built-in table and the user table, presenting the current and
next elements (their interface is internal to the pair; see ``rtl/mbist/alb_mbist_algo.v``).

==================== ===== ============ =====================================================
port of seq          dir   width        meaning
==================== ===== ============ =====================================================
wr_config            in    1            CONFIG strobe (applied in IDLE and DONE only)
wr_control           in    1            CONTROL strobe
wr_payload           in    PAYLOAD_W
cfg_algo .. log_all  out   (CONFIG)     cfg_algo, cfg_mem_en, cfg_bg, cfg_bg_set, cfg_row_fast,
                                        cfg_pause, cfg_mode, cfg_log_all
cfg_applied          out   1            pulse: a CONFIG was applied
check_code           in    ERR_W        from diag: ERR_NONE or the first failing check
state                out   STATE_W      run state
pass                 out   1            pass in op issue now or last
run_start            out   1            pulse: RUN accepted (entering CHECK)
check_fail           out   1            pulse: CHECK ended in error (entering DONE)
run_done             out   1            pulse: entering DONE after the last pass
run_abort            out   1            pulse: entering ABORT
progress             out   PROGRESS_W   elements completed in the run (0 at RUN and rst_n)
op_valid             out   1            op bus, registered
op_write             out   1
op_data              out   1            d
op_count             out   CNT_W
op_bg                out   BG_W
op_elem              out   ELEM_IDX_W
op_idx               out   OP_IDX_W
op_pass              out   1
op_cancel            out   1            abort: the collars drop every op in flight
test_en              out   NM           per collar test-mode request, changes between runs only
repair_off           out   NM           analysis pass: repair port forced off
mbist_active         out   1
credit_ret           in    2 x NM       per collar, credits returned this cycle (0..2)
collar_busy          in    NM           per collar: an op in flight or the FIFO not empty
log_busy             in    1            from diag: the drain has not finished
user_len, user_bad   in    (algo)       n of the user table; a pause element with p > 24
==================== ===== ============ =====================================================

Collar
------

``alb_mbist_collar`` has the block maxima as parameters (so the definitions apply) and its own
geometry: MEM_ADDR_W, MEM_DATA_W, MEM_MUX_LOG2, MEM_SPARE_ROWS, MEM_SPARE_IOS, MEM_READ_LAT.
Records carry the address in ADDR_W and the vector in DATA_W bits, zero-extended.

==================== ===== ============== ==================================================
port                 dir   width          meaning
==================== ===== ============== ==================================================
s_ce .. s_rdata      -     (SRAM)         system side: s_ce, s_we, s_addr, s_wdata, s_wmask,
                                          s_rdata
m_ce .. m_rdata      -     (SRAM)         wrapper side: m_ce, m_we, m_addr, m_wdata,
                                          m_wmask, m_rdata
m_rep_row_en, _row   out   R, R x ROW     repair port (width 1 and tied off when R = 0)
m_rep_io_en, _io     out   C, C x IO      (width 1 and tied off when C = 0)
op_* , test_en,      in                   op bus from the controller, this collar's test_en
repair_off
cfg_row_fast         in    1              mapping order, static during a run
credit_ret           out   2              credits returned this cycle
busy                 out   1              an op in flight or the FIFO not empty
fail_valid           out   1              pulse: a failing read at the compare register
fail_pass            out   1              its pass
fifo_drop            out   1              pulse: a fail dropped at a full FIFO
fifo_valid           out   1              FIFO head valid
fifo_rec             out   FREC_W         FIFO head
fifo_pop             in    1              the drain takes the head
first_valid          out   2              first fail of pass p kept (bit p)
first_rec            out   2 x FREC_W     pass p at p x FREC_W
rep_wr               in    1              write the repair register (a checked word)
rep_word             in    RWORD_W
rep_reg              out   RWORD_W        the repair register
unverified           out   1
rep_verified         in    1              pulse: a clean verify of the held repair clears
                                          ``unverified`` (``rep_wr`` wins in the same cycle)
run_start            in    1              clears the first-fail valid bits and empties the FIFO
==================== ===== ============== ==================================================

Diagnosis
---------

``alb_mbist_diag`` computes ``check_code`` from the CONFIG fields and the user table, keeps the
access flags, the error code and verdict, the per-SRAM status, the fail counts, the fail log
(``alb_ram``, FAIL_LOG_DEPTH x LOG_W) and its drain, checks REPAIR words, and assembles the
status word (STATUS fields, the DIAG item chosen by the last DIAG write, the REPAIR register
chosen by the last REPAIR write). It takes the crossing's strobes, the seq's state and pulses,
and every collar's fail, FIFO, first-fail and repair ports (vectors by SRAM index), and drives
``fifo_pop``, ``rep_wr``, ``rep_word``, ``log_busy``, ``status_word`` and ``status_run``.
