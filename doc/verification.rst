Verification plan
=================

Expected values come from the transaction-level model ``dv/model/alb_model.py`` (Python and
NumPy), written from the specification, or from an independent implementation; never from the
design. Benches run with assertions on (``--assert``) and random initial state
(``+verilator+rand+reset+2``) on fixed seeds.

================= ====================================================================
bench             what
================= ====================================================================
dv/tap            alb_tap alone: state table, reset by TMS and TRST*, IR, IDCODE, BYPASS,
                  TDO timing, scan-length rule, result field, accept/target timing
dv/xing           alb_xing alone, random clock ratios and synchronizer latency, traffic
                  on both paths, resets and stopped TCK; exactly-once-or-dropped scoreboard
dv/top            alb_lbist_mcu, alb_lbist_pad and a one-chain build with chain models,
                  driven over JTAG; chain defects and X sources; run control
dv/ocd            OpenOCD over remote_bitbang running the Tcl layer against alb_lbist_mcu
dv/fixture        the multiplier fixture alone: products under stalls, scan path
dv/model          model self-tests; the kyupy model of the fixture netlist
dv/regs           the register header against rtl/alb_defs.vh, the Tcl layer against the
                  header, both configurations
dv/fault          fault grading of the mcu fixture with kyupy (``make fault``)
dv/checkers       bound concurrent assertions on every unit, compiled into every bench
================= ====================================================================

JTAG task library
-----------------

``dv/jtag/alb_jtag_tasks.svh`` is included inside a bench module that declares
``logic tck, tms, tdi, trst_n;`` and ``wire tdo;``. TDO is sampled at the rising edge.

=============================================== ===============================================
task                                            does
=============================================== ===============================================
jtag_init()                                     pins idle: tck 0, tms 1, tdi 0, trst_n 1
jtag_set_half_period(int ns)                    TCK half period (default 25 ns, 20 MHz)
jtag_clock(bit tms, bit tdi, output bit tdo)    one TCK cycle
jtag_reset_tms()                                5 TCKs TMS high, then Run-Test/Idle
jtag_reset_trst(int ns)                         TRST* low for ns, then Run-Test/Idle
jtag_ir_scan(bit [4:0] ir, output bit [4:0] c)  Run-Test/Idle to Run-Test/Idle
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

``dv/top/alb_tb_chain.sv``: chain c of length L in domain c mod NUM_DOMAINS, cells x[0..L-1],
x[0] nearest ``chain_si``, x[L-1] drives ``chain_so``. On its domain's gated clock edge:

* ``scan_en`` high: shift, ``x[i] <= x[i-1]``, ``x[0] <= chain_si``;
* ``scan_en`` low (launch, capture): ``x[i] <= x[(i+1) mod L] ^ (x[i] & x[(i+2) mod L]) ^ k``,
  with k = 1 when (c + i) mod 3 = 0.

Launch then capture gives the response F(F(load)). The model implements the same function.
Each domain's clock is gated by a latch-based ICG model (``dv/top/alb_tb_icg.sv``).

Cover points
------------

Listed with the tests that reach them in ``doc/design_review.rst`` and below as the suite grows.

Top-level scenarios
-------------------

A case (JSON in ``dv/tests/cases/top`` and ``dv/tests/cases/chain``) names its configuration,
run settings, expectations to load and, optionally, a ``scenario`` and chain defects; the runner
(``test_top.py``, ``test_chains.py``) computes every expected value with the model and writes the
bench's case file.

============== ===========================================================================
scenario       what the bench does
============== ===========================================================================
run            CONFIG, MASK, EXPECT, RUN, poll STATUS, check every field, DIAG read-back
stop           STOP parked in Pause-DR and released on the clk edge that lands in a phase
stop_done      STOP in DONE: verdict kept
stop_idle      STOP in IDLE, then RUN on a defective chain: its own error
clear_done     CLEAR in DONE: IDLE and NONE, diagnosis still readable
run_again      RUN in DONE with a new (wrong) expectation: the model's FAIL
clk_reset      rst_n pulse mid-run: outputs low one cycle later, then a passing run
trst_shift     TRST* in Shift-DR of CONFIG: no update, TAP_RESET, then a passing run
tck_stop       TCK stopped after the RUN update for the whole run: one RUN delivered
mask_short     short MASK scan, RUN (LOST_WRITE) or TMS reset then RUN (TAP_RESET)
noisy_tms      random TMS and TDI walk during the run, then TMS reset: run unharmed
slow_progress  TCK at 0.5 MHz on pad: progress nondecreasing, several readings, ends at N
============== ===========================================================================

Chain defects (plusargs of ``alb_tb_chain``): stuck at 0 or 1 at any cell, from any pattern (a
chain that breaks mid-run), an inverting cell, a length other than the configured one, a bridge
(wired-AND or -OR) between two chains, a cell whose scan enable is stuck at 0 taking a neighbour
chain's bit, a captured bit flipped at one pattern, and an X source on a pattern window (a seeded
random stream in Verilator, ``1'bx`` in Icarus). The ``ALB_FIXTURE`` build runs the multiplier
fixture instead of the chain models, with expected signatures from the kyupy model of its netlist.
Six random cases come from a fixed seed in ``test_top.py``.

Every bench compiles the bound checkers of ``dv/checkers``; their cover properties (a full
pattern, an abort from CAPTURE, a STOP in DONE ignored, a checkpoint compare, a full mask table)
are reached by the top cases. Targets are printed by the top cases as ``TARGET`` lines and checked
by ``test_targets``.
