Alphecca-MBIST verification
===========================

Expected values come from the transaction-level model ``dv/mbist/model/alb_mbist_model.py``
(Python and NumPy), written from the specification, or from an independent implementation;
never from the design. Verilator benches run with assertions on and random initial state
(``+verilator+rand+reset+2``) on fixed seeds; the Icarus runs are four-state.

=================== ===================================================================
bench               what
=================== ===================================================================
dv/mbist/model      model self-tests: element lists and lengths, the no-bubble schedule and
                    issue cycles, up/down and row-fast visits on every geometry, background
                    words, every fault class against the published detection claims, the
                    log order of four SRAMs failing in one cycle, FIFO drops, field packers
                    against the specification's tables, the model's sizes against the include
dv/mbist/sram       the SystemVerilog SRAM model (``alb_tb_sram``): the wrapper contract,
                    repair steering, every fault class, load and dump, bad files; Verilator
                    and Icarus
dv/mbist/collar     ``alb_mbist_collar`` with the SRAM model and a scoreboard written from
                    the specification: functional transparency under random system traffic,
                    no system request in test mode, test ops of both orders and every
                    background, counts past the SRAM, read latency 1 and 2, cancel, resets,
                    the FIFO full rule, credits, first fails, the repair register; two
                    geometries, 6 seeds in Verilator, X and Z reads in Icarus
dv/mbist/top        ``alb_mbist_mcu`` and ``alb_mbist_pad`` over JTAG with one SRAM model each
                    and random system traffic: 54 directed cases, every fault class on every
                    SRAM, 18 random cases run twice (sense latches carried over), 4 pad
                    cases four-state in Icarus, the targets (``TARGET`` lines); the idle
                    cycles between test ops measured at each SRAM's pins against the pause
                    lengths of the table (``*_user_pause_*``)
dv/mbist/openram    the PDK's OpenRAM ``sky130_sram_2kbyte_1rw1r_32x512_8`` model behind a
                    contract wrapper and a collar without spares, run by ``alb_mbist`` over
                    JTAG in Icarus: March C- PASS, a stuck cell FAIL at its address, no X at
                    the compare; a missing PDK file fails the test
dv/mbist/regs       the register header against ``alb_mbist_defs.vh`` under each top's
                    parameters; the Tcl layer's fields, packing, refusals and retries
dv/mbist/ocd        OpenOCD over remote_bitbang running ``sw/mbist/alb_mbist.tcl`` against
                    ``alb_mbist_mcu``: PASS, planted faults read back against the model, a
                    user algorithm, log overflow, STOP mid-run, refused arguments
dv/mbist/checkers   bound assertions on the controller (credits, op gaps equal to the
                    pauses passed and no other bubble, test_en only between runs,
                    mbist_active covering test mode across rst_n, the STOP bound), the
                    collars (mux transparency, no system request in test mode, cancel, FIFO
                    occupancy and the drop rule) and diagnosis (one pop a cycle, lowest index
                    first, no drop in log mode all); the common TAP and crossing checkers
                    bind to the MBIST's instances too
formal/mbist        ``alb_mbist_abort``: STOP strobe to IDLE with test_en and op_valid low
                    within 8 cycles (abc pdr, pad sizes)
=================== ===================================================================

Two SRAM models
---------------

The Python model and the bench's SystemVerilog model implement the specification's fault
table independently and load the same files: the initial content (one hex line per physical
row) and the fault descriptor (``CLASS A0 A1 A2 A3 VALUE PARAM``). Each top case writes both with
the model's writers, runs the bench, decodes every STATUS, DIAG and REPAIR capture with the
model's decoders and compares it with the model's result: verdict, per-SRAM failed flags,
per-pass fail counts, first fails, the whole log in order with sequence numbers, log level and
overflow, progress.

Command scripts
---------------

``tb_alb_mbist_top`` runs a plain-text script that the test writes: register writes by name,
raw and short scans, TRST* in Shift-DR, TCK stopped after Update-DR, waits for a state with a
cycle watchdog, rst_n aimed at a state (one cycle wide or more, ``*_reset_pulse_*``), STOP
aimed at a state by a reference run or at an op-issue cycle (then the log, counts and first
fails are checked against the model's run stopped there, ``*_stop_kept*``), and reads. One
build per configuration serves every case.

Not run or not reachable
------------------------

* STOP in CHECK and in ABORT cannot be reached over the pins: CHECK lasts 3 cycles and an abort
  4, shorter than any second JTAG update; the abort proof covers them.
* The checkers do not run in Icarus (no ``bind``); its four-state cases check the pins and the
  readings.
* Coverage, mutants, the fault and repair campaigns and the MBIST layout are not built yet
  (Known issues).
