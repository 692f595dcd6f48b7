Verification plan
=================

Expected values come from the transaction-level model ``dv/lbist/model/alb_model.py`` (Python and
NumPy), written from the specification, or from an independent implementation; never from the
design. Benches run with assertions on (``--assert``) and random initial state
(``+verilator+rand+reset+2``) on fixed seeds.

================== ====================================================================
bench              what
================== ====================================================================
dv/common/tap      alb_tap alone: state table, reset by TMS and TRST*, IR, IDCODE, BYPASS,
                   TDO timing, scan-length rule, result field, accept/target timing
dv/common/xing     alb_xing alone, random clock ratios and synchronizer latency, traffic
                   on both paths, resets and stopped TCK; exactly-once-or-dropped scoreboard
dv/lbist/top       alb_lbist_mcu, alb_lbist_pad and a one-chain build with chain models,
                   driven over JTAG; chain defects and X sources; run control
dv/lbist/ocd       OpenOCD over remote_bitbang running the Tcl layer against alb_lbist_mcu
dv/lbist/fixture   the multiplier fixture alone: products under stalls, scan path
dv/lbist/model     model self-tests; the kyupy model of the fixture netlist
dv/lbist/regs      the register header against rtl/lbist/alb_lbist_defs.vh, the Tcl layer
                   against the header, both configurations
dv/lbist/fault     fault grading of the mcu fixture with kyupy (``make fault``)
dv/common/checkers bound concurrent assertions on alb_tap and alb_xing, compiled into every bench
dv/lbist/checkers  bound concurrent assertions on the other units, compiled into every bench
================== ====================================================================

JTAG task library
-----------------

``dv/common/jtag/alb_jtag_tasks.svh`` is included inside a bench module that declares
``logic tck, tms, tdi, trst_n;`` and ``wire tdo, tdo_en;``. TDO is sampled four-state at the
rising edge; an X or Z while ``tdo_en`` is high stops the run (``$fatal``) unless the bench set
that bit in ``jtag_tdo_x_ok``, where its model predicts X (the LBIST's unmasked X cases).

=============================================== ===============================================
task                                            does
=============================================== ===============================================
jtag_init()                                     pins idle: tck 0, tms 1, tdi 0, trst_n 1
jtag_set_half_period(int ns)                    TCK half period (default 25 ns, 20 MHz)
jtag_clock(bit tms, bit tdi, output logic tdo)  one TCK cycle
jtag_reset_tms()                                5 TCKs TMS high, then Run-Test/Idle
jtag_reset_trst(int ns)                         TRST* low for ns, then Run-Test/Idle
jtag_ir_scan(bit [4:0] ir,                      Run-Test/Idle to Run-Test/Idle
output logic [4:0] c)
jtag_dr_scan(int len, din, output dout)         ``logic [JTAG_MAX_DR-1:0]`` (256), RTI to RTI
jtag_dr_scan_cut(len, din, output dout,         shift only ``nshift`` bits, then Exit1 and
int nshift, bit update)                         Update-DR (``update``) or back to TLR by TMS
jtag_stop_tck(int ns)                           hold TCK low for ns (at any point of a scan via
                                                ``jtag_stop_after_edges`` / ``jtag_stop_ns``)
jtag_tms_walk(int n, int seed)                  n TCKs of random TMS and TDI
jtag_goto(state)                                walk the shortest path to a TAP state
=============================================== ===============================================

Behavioural chain model
-----------------------

``dv/lbist/top/alb_tb_chain.sv``: chain c of length L in domain c mod NUM_DOMAINS, cells x[0..L-1],
x[0] nearest ``chain_si``, x[L-1] drives ``chain_so``. On its domain's gated clock edge:

* ``scan_en`` high: shift, ``x[i] <= x[i-1]``, ``x[0] <= chain_si``;
* ``scan_en`` low (launch, capture): ``x[i] <= x[(i+1) mod L] ^ (x[i] & x[(i+2) mod L]) ^ k``,
  with k = 1 when (c + i) mod 3 = 0.

Launch then capture gives the response F(F(load)). The model implements the same function.
Each domain's clock is gated by a latch-based ICG model (``dv/lbist/top/alb_tb_icg.sv``).

Coverage
--------

The LBIST's test benches are built with ``--coverage-line --coverage-user``
(``dv/cov/alb_cov.vlt`` keeps dv/ out of the code figures), so ``make test`` writes the coverage
data of every Verilator run, unit benches, fixture, one-chain and OpenOCD runs included;
``make coverage`` runs the tests first if needed, then ``dv/cov/alb_cov.py`` merges the files with
``verilator_coverage`` and writes the table per rtl/ file to ``build/cov/coverage.txt``. Left
out: the Icarus cases (no Verilator coverage).

* Lines: every point Verilator 5.052 puts in rtl/ code, one per block: always body, if and else
  arm (an empty else too), elsif, case item, ?: arm inside an always block. Continuous
  assignments carry none.
* Branches: the same points without the always bodies, i.e. the arms of every decision.
* A point is hit if any configuration or instance hit it.
* It fails under 90 % of lines or branches after exclusions, on a cover point of dv/\*/checkers
  never hit, on a simulation that left no coverage file (a failed or crashed run), on an unparsed
  line, on a failing test and on an exclusion that matches nothing.

Exclusions (``dv/cov/exclusions.txt``, a reason each): the case default of the full 16-state TAP
encoding, the TAP's constant function ``max_len`` (elaboration only) and ``c_masked_x``, which
needs a four-state X and is counted by the Icarus cases.

Cover points of ``dv/lbist/checkers/alb_cover.sv``, bound into ``alb_lbist``; the other checkers
add their own (a full pattern, an abort from CAPTURE, a STOP in DONE ignored, checkpoint and final
compares, a full mask table, an update while busy, crossing resets in flight).

========================= ==================================================== ==========================
cover point               what                                                 reached by
========================= ==================================================== ==========================
c_trst_in_shift_dr        TRST* falls with the TAP in Shift-DR                 ``*_trst_shift_dr``
c_tck_stopped_in_transfer TCK still for 4 us while a bundle is held            ``*_tck_stop``
c_dropped_short           result DROPPED_SHORT                                 ``*_mask_short*``
c_check_error             CHECK finds an error                                 ``mcu_bad_ckpt``
c_zero_seed               CHECK finds ZERO_SEED                                ``*_zero_seed``
c_access_error            CHECK finds an access flag set                       ``*_mask_short*``
c_stuck0 .. c_short       each flush code recorded: STUCK0, STUCK1, INVERTED,  chain defect cases
                          LONG, BAD_SEQUENCE, SHORT
c_chain_broke_in_run      a flush code in phase post                           ``*_break_*``
c_stop_flush_pre ..       STOP in FLUSH_PRE, LOAD, CAPTURE, SHIFT, FLUSH_POST, ``mcu_stop_*``
c_stop_compare            COMPARE (CHECK is shorter than any JTAG update)
c_masked_data_dropped     a masked chain's bit is 1 while the MISR steps       ``*_pass_masked``, X cases
c_fail_at_checkpoint      FAIL at a checkpoint                                 ``mcu_fail_ckpt``
c_fail_at_final           FAIL at the final signature                          ``mcu_fail_final``
c_pass                    PASS                                                 every passing run
c_capture_d0 .. d3        launch and capture pulse pair of each domain         every run with patterns
========================= ==================================================== ==========================

DROPPED_BUSY is not reachable over the pins at the specified clocks (the busy window is shorter
than an update); the tap bench reaches it (``c_update_dr_while_busy``).

Measured by ``make coverage`` in the release's ``.ci/run``: lines 452 of 452 (100 %), branches
370 of 370 (100 %) after the 5 excluded points, all 39 cover points hit; 206 simulations. The
undefined DIAG items (class 3, a checkpoint j >= CKPT_DEPTH, a chain c >= NUM_CHAINS) are read
by every top case.

Top-level scenarios
-------------------

A case (JSON in ``dv/tests/cases/lbist/top`` and ``dv/tests/cases/lbist/chain``) names its
configuration, run settings, expectations to load and, optionally, a ``scenario`` and chain
defects; the runner (``test_top.py``, ``test_chains.py``) computes every expected value with the
model and writes the bench's case file.

============== ===========================================================================
scenario       what the bench does
============== ===========================================================================
run            CONFIG, MASK, EXPECT, RUN, poll STATUS, check every field, DIAG read-back
stop           STOP parked in Pause-DR and released on the clk edge that lands in a phase
               (its middle, or cycle ``stop_offset`` of it), or written once progress reads
               ``stop_progress``; the bench finds where the strobe landed relative to the last
               unload and COMPARE and checks the fail fields and DIAG valid bits against the
               model's STATUS for that landing (``*_stop_*fail_ckpt``, ``*_stop_compare_*``,
               ``*_stop_ckpt_gap*``)
stop_done      STOP in DONE: verdict kept
stop_idle      STOP in IDLE, then RUN on a defective chain: its own error
clear_done     CLEAR in DONE: IDLE and NONE, diagnosis still readable
run_again      RUN in DONE with a new (wrong) expectation: the model's FAIL
clk_reset      rst_n pulse mid-run: outputs low one cycle later, then a passing run
trst_shift     TRST* in Shift-DR of CONFIG: no update, TAP_RESET, then a passing run
tck_stop       TCK stopped after the RUN update for the whole run: one RUN delivered
mask_short     short MASK scan, RUN (LOST_WRITE) or TMS reset then RUN (TAP_RESET)
chainlen_short the same with a short CHAINLEN scan
chainlen_busy  CHAINLEN write landing in SHIFT: WRITE_BUSY, not applied (else the post-run
               flush would read LONG), verdict unaffected
noisy_tms      random TMS and TDI walk during the run, then TMS reset: run unharmed
slow_progress  TCK at 0.5 MHz on pad: progress nondecreasing, several readings, ends at N
no_config      RUN straight after power-up, no CONFIG: ERROR ZERO_PATTERNS, then a normal run
============== ===========================================================================

Every case also checks every STATUS field and the DIAG items after the power-up reset
(``clk_reset`` again after its clk reset); ``reset_ckpt_data`` adds the checkpoint items' data.

Chain defects (plusargs of ``alb_tb_chain``): stuck at 0 or 1 at any cell, from any pattern (a
chain that breaks mid-run), an inverting cell, a length other than the configured one, a bridge
(wired-AND or -OR) between two chains, a cell whose scan enable is stuck at 0 taking a neighbour
chain's bit, a captured bit flipped at one pattern, and an X source on a pattern window (a seeded
random stream in Verilator, ``1'bx`` in Icarus). The ``ALB_FIXTURE`` build runs the multiplier
fixture instead of the chain models, with expected signatures from the kyupy model of its netlist.
Thirteen random cases come from a fixed seed in ``test_top.py``; the last seven draw unequal
chains with matching CHAINLEN entries. A case's ``chain_cells`` and ``chain_lens`` give chains
of other lengths and their CHAINLEN entries.

Every bench compiles the bound checkers of ``dv/common/checkers`` and ``dv/lbist/checkers``;
their cover properties (a full pattern, an abort from CAPTURE, a STOP in DONE ignored, a
checkpoint compare, a full mask table) are reached by the top cases. Targets are printed by the
top cases as ``TARGET`` lines and checked by ``test_targets``.

Mutants
-------

``make mutants`` checks that the tests catch planted faults. ``dv/mutants/mutants.tsv`` holds 30
one-line RTL faults, each a deliberate test bug as old text, new text, the bench and the pytest
node that must catch it. ``dv/mutants/run_mutants.py`` first runs every listed test on an
unmutated copy (a test that fails there makes the run fail), 4 at a time, on the benches of
``BUILD``, which ``make`` brings up to date first;
then, 4 at a time, copies rtl/, dv/, sw/, scripts/, syn/, the Makefile and its fragments (``*.mk``) to
``build/mutants/<id>``, replaces the old text (it must occur exactly once in its file), builds the
one bench there and runs the test. Benches built by the runner take the Makefile's
``SIM_FLAGS`` (the same Verilator options, so the same design), without coverage counters, with
the generated C++ compiled at ``-O0`` instead of Verilator's ``-Os``: a pad top bench at one job builds in
66 s instead of 216 s (186 s at ``-O1``), and the tests it runs take seconds either way. A
failing test (an assertion, a model mismatch, a bound checker or the bench's cycle watchdog) is a
kill; a build error or a wall-clock timeout is an error. It exits non-zero on an error or on a
survivor that the table does not waive; results go to ``build/mutants/results.tsv``. The product
RTL is never changed.

The lines were drawn once, from the tree of this release, and the table is not redrawn:

.. code-block:: sh

   python3 dv/mutants/run_mutants.py --pools build/draw
   shuf -n 15 --random-source=<(yes 20261219) build/draw/control.txt
   shuf -n 15 --random-source=<(yes 20261219) build/draw/datapath.txt

Candidates are the statement lines of rtl/\*/alb_*.v but the configuration tops: assignments
and ``if`` / ``else if`` lines, without declarations, port lists, generate conditions or
``begin``/``end`` lines, and only lines whose text is unique in their file (the table finds a line
by its text). Control (553 lines) is every condition line and every assignment to a state,
counter, handshake, enable, reset or steering flag (the list is ``CONTROL_TARGETS`` in the
runner); datapath (306 lines) is the rest: LFSR, phase shifter, MISR, mask and compare data,
shift registers, holding registers and field packing. Each fault is an operator swap, an
off-by-one, a wrong index or source, a dropped term, an inverted condition or a swapped branch
target, tested in pad (every drawn line exists there).

Last run, ``make mutants BUILD=<folder>`` (4 at a time, on a shared 8-core machine, rtl/ as of
2026-12-19 06:10 UTC): 11 min 36 s, of which 2 min 7 s for the baseline (two of its three benches
reused, the tap bench rebuilt); 28 of 30 killed, 2 waived, 0 survived, 0 errors; pad_pass alone
killed 8. Each mutant takes 37 s to 126 s, build and test.

===== ========================================= ===========================================
id    survivor                                  status
===== ========================================= ===========================================
m05   flush lead-in one cycle shorter           waived: within the spec (reason in the table)
m19   CONFIG chain length reset to all ones     waived: not observable at the pins
===== ========================================= ===========================================

The five survivors of the first run (m18, m20, m23, m25, m29) are killed by checks of the values
"Clocks and resets" and "Ports" in the specification state. Every top case reads every STATUS
field and the DIAG final, first and last checkpoint and chain items after the power-up reset, and
``clk_reset`` does so again after its clk reset, followed by a RUN without CONFIG (ERROR
ZERO_PATTERNS); ``pad_no_config`` makes that RUN straight after power-up (m18). The tap bench
checks TDO 1 ns after every falling edge while ``tdo_en`` is low (m25).

``pad_reset_ckpt_data`` also checks the checkpoint items' data after a reset. It failed when it
was written: the observed-checkpoint store is an ``alb_ram`` without reset and DIAG returned its
word beside valid 0. DIAG now masks that word with the valid bit (design review R15).

Layout
------

``make pnr`` (release, outside CI) runs the stock OpenROAD flow on ``alb_lbist_pad``
(``syn/lbist/pnr_config.mk``: the RTL through the slang front end, ``syn/lbist/alb_lbist.sdc``
unchanged, slow ss_100C_1v60 and fast ff_n40C_1v95 corners, no macros). ``syn/pnr/pnr_report.py``
reads the flow's reports and fails on an unrouted net, a router DRC violation, negative setup or
hold slack at either corner, or a missing or unparsed figure. Then ``dv/lbist/netlist`` runs the
routed netlist in Icarus with the kit's functional cell models: from every flop X, rst_n and
TRST* are pulsed and scan_en, clk_en, chain_si, lbist_active and tdo_en must be known before every
edge of both clocks for about 4,900 clk cycles; and one run: IDCODE, then a 20-pattern PASS on four 16-cell chain
models with the model's signature, and FAIL against a wrong one. The top bench cannot take the
netlist (it probes internal scopes), so ``dv/lbist/netlist/tb_alb_netlist_x.sv`` has its own JTAG
sequence.

Last run, ``make pnr`` on this release's RTL (shared TAP core and crossing, hold uncertainty
0.1 ns): 8,331 cells, 96,138 um2, 40.7% utilisation, 8,388 of 8,388 nets routed, 0 DRC, 7 hold
buffers; slow corner setup +0.554 ns, hold +0.481 ns; fast corner setup +2.394 ns, hold +0.100 ns;
flow 28.5 min on 4 cores; both netlist checks pass.
