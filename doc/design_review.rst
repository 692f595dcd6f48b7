Design review
=============

Three rounds. The architecture was reviewed before any design work, with only the requirements
and the plan to go on; the refinements this specification adds (flush pass lengths, crossing reset
rules, CONFIG as the run's copy, result field, run-control rules, unit timing contracts, verdict
rule) were reviewed the same way. The rest came up while the RTL, the benches and the proofs were
written and run. A second review of the plan, again from the requirements and the plan alone,
worked five more cases after the first release (V1 to V5). Defects found after the LBIST
release and a review of their fix are D1 to D11. Every finding was worked through a concrete
case.

Severity: high = data corruption, hang, a good die reported failing or the reverse, a torn or
repeated transfer; medium = a wrong report or lost diagnosis; low = cosmetic.

Architecture
------------

=== ==== ============================================== ================================================ =============================================
id  sev  failing case                                   fix                                              covered by
=== ==== ============================================== ================================================ =============================================
X1  high RUN delivered (req = ack = 1); a clk reset     clk side adopts (ack = req_sync, no strobe)      xing bench: clk reset after odd and even
         resets the synchronizer and ack to 0; after    during clk reset and 3 cycles after; syn-        transfer counts and mid-transfer
         release req_sync != ack delivers RUN again     chronizers are not reset                         (``test_xing``)
X2  high TCK stopped, req = ack = 1; TRST* resets the   TLR flag set asynchronously by TRST*, loads      xing bench: TRST*-style flag with TCK
         FSM but the TLR flag lags; on the first TCK    state_next == TLR; req resets only on a          stopped, then resumed (``test_xing``)
         req falls with the flag and can win the race   falling edge where the flag was already high
X3  high TRST* in the setup window of the Update-DR     accept and target latched on the rising edge     TAP bench: TRST* swept across the half cycle
         falling edge tears the holding register load   in flops TRST* does not reset; the falling-edge  before the falling edge (``test_tap``)
                                                        load uses only those
X4  high Short MASK scan dropped, then a TMS reset      access flags on the clk side (LOST_WRITE carried top: ``mcu_mask_full`` (33 windows),
         clears the TCK flag; RUN runs unmasked and a   in every bundle, WRITE_BUSY, MASK_FULL,          ``mcu_mask_short_tms_reset``,
         good die FAILs                                 TAP_RESET); RUN refused while any is set         ``pad_mask_short_tms_reset``
X5  med  No TRST*: after a watchdog reset the clk side  trst_n is TRST* or the power-on reset            integration notes (spec "Clocks and resets")
         ignores the path until a TLR
X6  med  pad at 500 kHz TCK: progress changes between   two-sample rule only outside a run               top: ``pad_slow_progress``
         every two samples and never shows                                                               (9 distinct readings during the run)
X7  med  TLR clears s_ack while the clk side rewrites   TCK side adopts in TLR                           xing bench: TLR during snapshot traffic
         the snapshot; a changing word is copied                                                         (``test_xing``)
S1  high SE rose in the cycle of the first shift pulse; SE changes only on a pulse-free edge and holds   top bench output monitor (every case);
         far cells load functional data                 s cycles before every pulse, both sides          ``a_se_settle``, ``a_se_hold_after_pulse``, proof ``formal/lbist/alb_seq_se.sby``
S2  high STOP in DONE turns PASS into ERROR; STOP in    STOP only in CHECK..COMPARE; RUN in IDLE/DONE    top: ``mcu_stop_done``, ``mcu_stop_idle_stuck``,
         IDLE hides a later STUCK0                      clears the verdict; flags cleared only by CONFIG ``pad_stop_idle_short``, ``mcu_stop_*``
S3  med  pad with a 64-bit seed field: 0x1_00000000     seed and polynomial fields PRPG_W wide           ``pad_zero_seed``; Tcl layer refuses a 33-bit
         loads 0 and runs all-zero patterns                                                              seed (``test_tcl_fields``)
S4  med  pad cannot hold the 16x16 fixture              8x8 instance, 189 cells in 4 x 64                top: ``pad_fx``
S5  low  lock-up stage resamples the LFSR after an      lock-up stage reset and forced low outside       ``a_si_zero_when_disabled``, ``a_si_zero_in_reset``;
         abort; X after reset                           FLUSH, LOAD and SHIFT                            routed pad netlist from X (``make pnr``)
C1  high Scan-mux pin faults predicted PASS by a        verdict "not PASS" counts; the prediction        ``dv/lbist/fault/test_fault_coverage.py``,
         capture-only model but caught by the flush     simulates the flush in shift mode                ``dv/lbist/fault/test_fault_injection.py``
C2  high Sticky flags cleared before CHECK              as X4 and S2                                     as X4 and S2
C3  high Only the final loaded; N = 5000 with k = 8     lbist_expect takes the checkpoints; k =          ``mcu_bad_ckpt``, ``mcu_fail_ckpt``,
         overruns the store; window wrong               ceil(log2(N / CKPT_DEPTH)); BAD_CKPT; window     ``mcu_fail_final``, ``pad_fail_ckpt_first``
                                                        from the last loaded match                       ``mcu_flip_sparse_ckpts``, ``pad_flip_final_only``
C4  med  checkpoint 15 and the final share a word;      final in its own register; CKPT_DEPTH + 1 valid  ``mcu_pass_all_ckpts``, ``mcu_no_expect``
         an unwritten word is compared                  bits; NONE with nothing loaded                   ``mcu_fx_4096`` (16 checkpoints and final)
C5  med  1025- and 1033-cell chains misreported; an     MAX + 16 zeros, 16 spare shifts in pass 0,       ``mcu_long_one`` (1025), ``mcu_long_nine``,
         inverting cell reads STUCK1                    INVERTED, LONG rule                              (1033), ``*_short_one``, ``*_invert_*``, ``*_stuck[01]_*``
C6  med  a bridge or a cell taking a neighbour chain's  polarity passes                                  ``*_bridge_*``, ``*_steal_*``
         bit passes the flush; the run FAILs
C7  med  X tests pass vacuously                         random X stream in two-state, x in four-state;   ``*_x_*`` (two X seeds; masks removed FAIL),
                                                        compare gives FAIL on unknown                    ``pad_x4_*``, ``mcu_x4_unmasked`` (Icarus)
C8  med  OpenOCD sleeps between polls; a harness that   clk runs freely, non-blocking socket poll        ``dv/lbist/ocd/test_ocd.py`` (chain models and
         advances clk per byte never finishes                                                            the 16x16 fixture, 4,096 patterns)
=== ==== ============================================== ================================================ =============================================

This specification's refinements
--------------------------------

=== ==== ============================================== ================================================ =============================================
id  sev  failing case                                   fix                                              covered by
=== ==== ============================================== ================================================ =============================================
R1  high Status path: a clk reset withdraws an s_req    s_req never changes except by a toggle after     xing bench: clk resets and TLR visits
         toggle the TCK side has not acknowledged; the  its ack; in clk reset with the TLR flag high it  overlapping snapshot traffic (``test_xing``)
         stale ack later lets the clk side reload the   returns to 0 only with nothing outstanding; no
         snapshot while the TCK side copies it: torn    publish during reset, TLR or 3 cycles after
         STATUS
R2  high Config path: req cleared on the TLR flag alone xing bench: 1-TCK TLR visits at slow TCK         xing bench (``test_xing``)
         after a one-TCK TLR visit falls after the clk  (req cleared only while the flag is high and
         side's adopt window: RUN delivered twice       was high at the previous rising edge)
R3  high Only checkpoint 5 loaded, never reached (k =   PASS needs a compared expectation; since V3,     top: ``mcu_unreached_ckpt`` (verdict NONE)
         8, N = 1000): PASS on any die                  the final one (``final_compared``)
R4  high LOST_WRITE carried only by the RUN bundle      alb_diag takes wr_control; CHECK samples 2       top: ``mcu_mask_short`` (ERROR ACCESS)
         (EXPECT scan cut short, then RUN): never       cycles after the strobe
         seen, run gives PASS or NONE
R5  med  Phase-shifter sets {a,b,e} and {a-1,b-1,e-1}   generator rejects sets closer than 2048 bits     ``scripts/gen_ps_taps.py`` (checked at
         give the same stream one bit apart             under the default polynomial                     generation)
R6  med  CLEAR claimed to clear checkpoint valid bits   CLEAR clears the STATUS fields only; observed    ``mcu_clear_done``, ``pad_clear_done``
         that live in alb_cmp without a CLEAR input     data stays until RUN
R7  med  Progress at clk reset mid-run: a multi-bit     accepted: one reading may be wrong until the     not covered (documented limit)
         Gray step sampled in flight reads high once    status shows IDLE (architecture "The
                                                        crossing"); two-sample rule always would break
                                                        X6
R8  low  Abort never reaches DONE, verdict stayed NONE  verdict ERROR set on the abort                   ``mcu_stop_*``, ``pad_stop_capture``
R9  low  n_c = 1 gives measured length -1               floored at 0                                     ``dv/lbist/model/test_model.py``
R10 low  CONTROL latency quoted as 4                    at most 5 clk (+1 metastability) from the        top ``test_targets`` (worst 5), xing bench
                                                        falling edge                                     (worst 4 from the loading edge)
R11 low  A chain 16 or 17 cells over MAX reads STUCK0   documented range (spec "Chain flush")            model test
R12 low  fail_ckpt undefined on a FINAL fail; empty     fail_ckpt 0; contradictory expectations give an  model tests
         window on contradictory expectations           empty window
R13 high Status path at power-up: a reset-time change   TCK side holds s_ack at 0 and copies nothing in  xing bench: seeds 6, 17, 19, 22 failed before
         of s_req reached the TCK side after TLR; an    TLR and 4 edges after; s_req cleared while the   the fix; 40 seeds x 2 configurations pass
         unloaded snapshot was copied: garbage STATUS   TLR flag is seen
R14 med  TLR flag falls at a rising edge and TRST*      fixed by V2                                      as V2
         sets it again before the falling edge; req
         resets and a late-resolving synchronizer lets
         it beat the flag: a bundle repeats
R15 low  After reset, DIAG checkpoint items returned    DIAG masks the word with its valid bit           ``pad_reset_ckpt_data``
         the unreset store's word beside valid 0 (X
         in four-state simulation, old data after a
         clk reset)
=== ==== ============================================== ================================================ =============================================

Second review of the plan
-------------------------

=== ==== ============================================== ================================================ =============================================
id  sev  failing case                                   fix                                              covered by
=== ==== ============================================== ================================================ =============================================
V1  high 1,000 cells on 32 chains: 8 of 32 cells, 24 of fixed: CONFIG's L is the longest chain; the new  top: ``mcu_unequal_pass``, ``_no_entries``,
         31. L = 32 flags 24 good chains SHORT, L = 31  CHAINLEN register gives chain c its own L_c for  ``_short_30``, ``_long``, ``mcu_chainlen_*``,
         flags 8 LONG: a good die never passes          LONG and SHORT; CONFIG clears the entries; an    ``pad_unequal_*``, ``pad_chainlen_*``, random6
                                                        entry over L is BAD_CHAIN_LEN with its chain     to 12; ``test_ocd_unequal_chains``; model tests
V2  high req = ack = 1 after RUN; TRST* falls 1 ns      fixed: req resets only after tlr_next            proofs ``alb_xing`` sync and sync_late (late-
         before the edge that clocks req; req clears    (state_next == TLR, no TRST* part) was high at   resolving synchronizer; they pass with one
         1 ns after the flag rose; separate             two rising edges in a row; TRST* alone leaves    sample too, the second is margin); xing bench
         synchronizers let req_sync win: RUN strobed    req alone (ack equals it)                        directed cases: one-TCK TLR visit then TRST*
         twice, PASS cleared                                                                             before the falling edge, TRST* 1 ns before
                                                                                                         either edge; SVA on req's reset. The old rule
                                                                                                         fails the directed case on every seed
V3  high N = 4096, k = 8, only checkpoint 0 loaded; a   fixed: PASS only when the final expected         ``mcu_verdict_flip_after_ckpt0`` (NONE),
         defect first seen at pattern 300: PASS. N =    signature was loaded and compared                ``mcu_verdict_ckpt0_unreached``,
         100, k = 8, checkpoint 0 loaded, never         (``final_compared``); else FAIL on a loaded      ``mcu_verdict_ckpts_only`` (NONE),
         reached: PASS                                  mismatch, NONE otherwise                         ``mcu_verdict_ckpts_only_fail``,
                                                                                                         ``mcu_verdict_final_pass``; SVA
                                                                                                         ``a_final_compared_rises_in_compare``
V4  high s_req = 1, s_ack = 0, copy due at TCK edge T;  already handled: in clk reset alone s_req and    proofs ``alb_xing`` status and status_late
         a clk reset clears s_req, the clk side takes   the snapshot hold and nothing is published       (rst_n free, mid-transfer included; cover
         the old snapshot as acknowledged and rewrites  until 3 cycles after release (R1); the spec now  status_cover; they pass without the 3-cycle
         it into T: a torn STATUS                       says the snapshot holds too                      hold-off too, which is margin); xing bench:
                                                                                                         clk resets of 1 to 5 cycles with s_req !=
                                                                                                         s_ack at 2:1 and 1 MHz
V5  high mcu has 32 chains and 16 mask windows: an X    fixed: MASK_ENTRIES 32 on mcu; alb_lbist refuses ``mcu_x_masked_all_chains`` (two-state),
         spread over 20 chains cannot be masked         to elaborate with fewer entries than chains      ``mcu_x4_masked_all_chains`` (Icarus), both
                                                                                                         with an X on every chain; ``mcu_mask_full``
                                                                                                         (33 windows)
=== ==== ============================================== ================================================ =============================================

Defects found after the LBIST release
-------------------------------------

Found by running concrete cases against the released RTL, benches and flow. The STOP change (D1,
D2) was then reviewed the same way, from the specifications and the change alone (D7 to D11).

=== ==== ============================================== ================================================ =============================================
id  sev  failing case                                   fix                                              covered by
=== ==== ============================================== ================================================ =============================================
D1  med  LBIST N = 16, k = 1, checkpoint 2 expected     the status copies fail_final, fail_ckpt and the  ``{mcu,pad}_stop_progress_fail_ckpt``,
         wrong; STOP at progress 8, or in FLUSH_POST:   window on run_abort as on run_done               ``{mcu,pad}_stop_flush_post_fail_ckpt``;
         ERROR ABORTED with fail_ckpt 0, window 0..0                                                     every stop case checks the fields
D2  low  LBIST STOP strobe in COMPARE's first cycle:    a STOP drops every compare not yet decided (the  ``pad_stop_compare_first_final_wrong``,
         the final is decided in ABORT, bound checker   checkpoint stages and the final decision clear   ``mcu_stop_compare_first_final_right``,
         ``a_final_compared_rises_in_compare`` fires    on run_abort); the specification states the      ``*_stop_compare_second_*``,
                                                        drop window                                      ``*_stop_ckpt_gap{0,1,3,4}``
D3  low  MBIST one-cycle rst_n pulse in op issue: pins  the checker models the collars' test-mode flops  ``{mcu,pad}_reset_pulse_test``,
         right, ``a_active_covers_test_mode`` fires on  with rst_n instead of ``$past(test_en)``; every  ``{mcu,pad}_reset_pulse_bg_set``
         the stale pre-reset mask                       checker's look-back audited, no other can fire
D4  low  MBIST USER {w0; pause 2^2; pause 2^1; ..}, or  the gap must equal the sum of the pauses passed  ``{mcu,pad}_user_pause_pair``, ``_bg_set``,
         a pause first or last with the background      between the two ops' elements, across the        ``_faults``; the bench measures the gaps at
         set: ``a_no_bubble`` fires on a legal gap      background boundary, from the user table         the SRAM pins against the table
D5  med  LBIST ``make synth`` with worst slack -1.25 ns one report check for both blocks, failing on     ``make synth``: a copy of a real report with
         or an SDC pattern that matches no port exits 0 negative setup slack, an STA warning or a        -1.25 ns and a log with an STA warning fail
                                                        ``check_setup`` finding                          (run by hand, not committed)
D6  med  MBIST SRAM ports had max delays only: no       0 ns input and output delays on clk (no side of  ``make synth``: hold reported on each of five
         hold check to ``m_ram*_addr``, from            the wrapper contract promises a hold time); the  kinds of SRAM port path, the check fails on a
         ``m_ram*_rdata`` or to ``s_ram*_rdata``; 34 +  1.0 ns port-to-port bounds ignore clock          kind with none; functional path unchanged
         34 ports without delays                        latency, so the functional figure is unchanged   (0.81 ns)
D7  low  LBIST STOP 1 to 3 cycles after a failing       none: a STOP ends the compares; the              ``pad_stop_ckpt_gap1``, ``mcu_stop_ckpt_gap3``
         checkpoint's unload: the checkpoint reads      specification states that the checkpoint is
         valid in DIAG but its compare is dropped       stored but not compared
D8  low  LBIST STOP in COMPARE's first cycle with a     none, as D7; the specification says so           ``pad_stop_compare_first_final_wrong``
         wrong final: final valid in DIAG, fail_final 0
D9  low  LBIST STOP in an unload's last shift cycle:    none: the specification states it                ``pad_stop_ckpt_gap0``
         the pattern was shifted but is not counted and
         its checkpoint not stored
D10 low  LBIST STOP in FLUSH_PRE after pass 0: chain    none: chain items after a STOP in a flush are    not tested (the items are not defined there)
         items show lengths without codes, the last     not defined (specification)
         run's items are gone
D11 low  MBIST STOP: in ABORT's first cycle the drain   none: the specification says the log, counts     ``*_stop_kept*`` check the log, counts and
         still logs one record and a read at the        and first fails keep what they held at the end   first fails after a STOP with nothing in
         compare is counted, its record then discarded  of ABORT's first cycle, without log_ovf          flight; the first ABORT cycle itself is not
                                                                                                         tested
=== ==== ============================================== ================================================ =============================================

MBIST architecture review
-------------------------

The memory BIST's plan was reviewed before any design work, from the requirements and the plan
alone, by three reviewers with one part each (run control and the collar pipeline; repair
analysis and the repair registers; algorithms, fault models, registers and the verification
plan). They worked concrete cases by reading; nothing was built or simulated. All 27 findings
were accepted and folded into the plan before the specification was written. The table lists
each with what covers it in this build; findings about repair analysis, the repair modes, the
fuse port and power-up self-repair are covered when those are built (Known issues).

==== ==== ============================================ ============================================== ==============================================
id   sev  failing case                                 fix                                            covered by
==== ==== ============================================ ============================================== ==============================================
MB1  high FIFO of 4 with a pipeline of 5 or 6: in log  per-collar credits at the controller; FIFO     collar bench (credits, the FIFO full rule);
          mode all issue never starts (hang), or one   depth 8; pipeline depth 4 + READ_LAT by        SVA on credits (``alb_mbist_seq_checker``) and
          record drops in the mode that keeps all      formula; drain bound in the run overhead       on FIFO occupancy and drops
                                                                                                      (``alb_mbist_collar_checker``); the log mode
                                                                                                      all top case comes with log mode all
MB2  high power-up self-repair refused for the TAP's   self-repair run neither checks nor changes the with power-up self-repair
          TAP_RESET flag                               access flags
MB3  high soft repair on a repaired SRAM overwrites    run modes; analysis on the raw array; APPLY    with the repair modes
          the held repair                              writes whole solutions
MB4  high APPLY always applied: after a warm reset, in APPLY only in DONE after ANALYZE with valid    top: ``pad_bad_control`` (two command bits:
          a run, on SRAMs not in it; RUN and APPLY in  solutions; one command per CONTROL write, else BAD_CONTROL; APPLY: BAD_APPLY); APPLY after
          one write                                    BAD_CONTROL                                    rst_n and mid-run come with the repair modes
MB5  high bisr_done never rises after a STOP, rst_n or pending flag and edge detector in the por_n    with power-up self-repair
          an aborted TAP run: boot hangs               domain; run at any IDLE or DONE
MB6  high a RUN one cycle after bisr_start silently    RUN_IGNORED; run source and run count in       top: ``mcu_run_ignored``, ``pad_run_ignored``
          ignored; stale POP pops a new run's record   STATUS; records and POPs carry the run count   (RUN_IGNORED, run count); ``pad_pop`` (POP
                                                                                                      naming another record ignored)
MB7  high the target allowed 6 backgrounds, the set    target 7 x 10 x 4096 + 64                      ``test_targets``: TARGET lines of
          has 7                                                                                       ``mcu_march_c`` and ``mcu_march_c_bg_set``
MB8  med  checkerboard as set index 6: SRAM 3 (W = 16) checkerboard has its own code; a collar with   top: ``mcu_march_c_bg_set``,
          never sees it                                no index k uses b0                             ``mcu_row_fast_bg_set`` against the model
MB9  low  row-fast counted in SRAM 0's geometry        the op bus carries the counter; each collar    model tests (every geometry); collar bench
                                                       maps it by its own geometry                    (both orders); ``mcu_row_fast_bg_set``
MB10 high a defect in a used spare gives VERIFY_FAIL   declared limit                                 with the repair campaign; Known issues
MB11 high BIRA fed from the FIFO misses dropped fails  BIRA on the compare register                   with the BIRA
MB12 med  separate BIRA switch overwrites or halves a  one mode field                                 with the repair modes
          repair
MB13 high three writers of the repair registers        REPAIR writes refused during runs; fuse port   top: ``mcu_repair``, ``pad_repair`` (REPAIR
                                                       ready low beside APPLY or REPAIR               refused during a run: WRITE_BUSY); the fuse
                                                                                                      port comes with power-up self-repair
MB14 high a ready/valid port cannot refuse a word;     every word checked, invalid ones write nothing top: ``mcu_repair``, ``pad_repair`` (invalid
          out-of-range rows truncate                   and set BAD_REPAIR or fuse_err                 REPAIR words: nothing written, BAD_REPAIR);
                                                                                                      model ``test_repair_word_rule``; fuse words
                                                                                                      come with the fuse port
MB15 med  STOP between APPLY and verify leaves an      ``unverified`` per SRAM                        ``mcu_repair``, ``pad_repair`` (set by a
          unverified repair unreported                                                                write, kept by rst_n, cleared by por_n)
MB16 med  verify-pass records indistinguishable        pass bit in every record; first fail per pass  record layout in every fault case; the verify
                                                                                                      pass comes with the repair modes
MB17 med  spare IO in spare rows left open             wrapper contract: row first, then IO; the      SRAM model bench (``test_sram``); model tests;
                                                       spare IO spans every row                       campaign with the repair modes
MB18 high repair target true by definition             per-SRAM status equals the model's; the SRAM   repair campaign, with the repair modes
                                                       model checks the steering independently
MB19 low  (R, C) pairs in no shipped configuration     BIRA bench sweeps all nine                     with the BIRA
MB20 high the functional-path target has no limit      at most 1.0 ns port to port, slow corner       ``make synth`` (MBIST), outside CI
MB21 high a no-cell address reading its neighbour's    a no-cell read returns all ones                ``mcu_fault_af_none``, ``pad_fault_af_none``;
          value is never detected                                                                     model class tests
MB22 med  intra-word coupling and state coupling order coupling applied after the operation; state    ``*_fault_cfin``, ``*_fault_cfid``,
          left open                                    coupling after every operation                 ``*_fault_cfst``: the SV SRAM model and the
                                                                                                      Python model agree
MB23 med  write disturb and stuck-open depend on an    initial content file for both models; sense    every fault case loads its content file;
          unknown initial content                      latch per IO from 0, kept across runs          ``*_fault_wdf``, ``*_fault_sof``; random cases
                                                                                                      run twice with the latches carried over
MB24 med  retention detection depends on P and on      retention algorithm listed element by element; ``*_fault_drf``, ``mcu_last_op_fail``,
          tester stalls                                P away from the test's intervals               ``pad_last_op_fail``; campaign with the fault
                                                                                                      campaign
MB25 med  log interleaving unfixed                     depth 4 + READ_LAT; read latency per SRAM;     ``mcu_same_cycle_fails`` (exact order of four
                                                       mode all compares per-SRAM sequences           SRAMs), ``mcu_log_overflow``
MB26 med  498 of 500 lets two bugs ship                500 of 500                                     with the fault campaign
MB27 med  the OpenRAM model drives X; a wrong latency  an X or Z read bit is a fail; no-X assertion   ``test_openram`` (Icarus); collar bench in
          compares X and passes                        at the compare                                 Icarus with an SRAM that drives X; the four-
                                                                                                      state top cases
==== ==== ============================================ ============================================== ==============================================

