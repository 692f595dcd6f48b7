# Alphecca-LBIST

Logic BIST controller for microcontroller dies, delivered as parameterized Verilog-2005 IP and
reached through an IEEE 1149.1 TAP. It loads up to 32 muxed-D scan chains from a PRPG and phase
shifter, issues launch-off-capture clock enables to up to four domains, compacts the responses in
an X-masked MISR with checkpoints, tests its chains by flush, and reports PASS, FAIL or ERROR.
It generates no clock: the chip's clock gates take its enables.

```
          TCK domain               |                 clk domain
 tck tms ┌──────────┐  bundle      |  ┌──────────┐ strobes ┌──────────┐ scan_en, clk_en[D]
 tdi ───►│ alb_tap  ├──(toggle)────┼─►│ alb_xing ├────────►│ alb_seq  ├───────────────────►
 trst_n  │ FSM, IR, │              |  │          │ status  │ run FSM  │ lbist_active
 tdo ◄───┤ one DR   │◄─snapshot────┼──┤          │◄────────┤          │
         └──────────┘◄─Gray count──┼──┤          │         └─┬──────┬─┘
                                   |  └──────────┘  ┌────────▼─┐  ┌─▼────────┐
                                   |  chain_si[C] ◄─┤ alb_prpg │  │ alb_cmp  │◄── chain_so[C]
                                   |                │ LFSR, PS │  │ masks,   │
                                   |                └────▲─────┘  │ MISR,    │
                                   |                ┌────┴─────┐  │ ckpts    │
                                   |                │ alb_diag │◄─┴──────────┘
                                   |                │ flush,   │
                                   |                │ STATUS   │
                                   |                └──────────┘
```

## Features

- 1149.1 TAP: 16-state FSM, TRST* with synchronized release, 5-bit IR (IDCODE, BYPASS for every
  undefined code, private CONFIG, MASK, EXPECT, CHAINLEN, CONTROL, STATUS, DIAG), TDO on the
  falling edge,
  scan-length rule safe on a daisy chain, a result field in every private register.
- Crossing: configuration as a held bundle under a toggle handshake with adoption windows for TAP
  and clk resets; status as a held snapshot; progress as a Gray counter.
- Pattern source: Galois LFSR with run-time polynomial and seed, three-tap phase shifter per chain,
  falling-edge lock-up stage.
- Sequencer: shift divider 1..16, SE settle 1..4 cycles on both sides of capture, launch and
  capture per domain one cycle apart, domains in turn, pattern period exactly L x q + 2s + 2D,
  STOP and clk reset abort.
- Compactor: 32 (mcu) or 4 (pad) X-mask windows, at least one per chain, compared in parallel,
  spatial XOR into the MISR, checkpoints every 2^k patterns, expected checkpoints and final,
  failing window; PASS only on a compared final signature.
- Chain integrity: flush before and after the patterns; STUCK0, STUCK1, INVERTED, LONG,
  BAD_SEQUENCE and SHORT per chain with measured lengths, judged against each chain's own length
  (chains may differ; CHAINLEN sets the shorter ones); configuration checks and sticky access
  flags.
- OpenOCD Tcl layer `sw/lbist/alb_lbist.tcl` (`lbist_config`, `lbist_chain_len`, `lbist_mask`,
  `lbist_expect`, `lbist_run`, `lbist_status`, `lbist_stop`, `lbist_diag`) and C register header `sw/lbist/alb_lbist_regs.h`; tested
  from OpenOCD over remote_bitbang against the mcu top with chain models and with the 16x16
  multiplier fixture (`dv/lbist/ocd`).
- Verification: unit benches for the TAP and the crossing, top-level cases on both
  configurations (run control, TAP corner cases, chain defects, X sources, targets, the fixture),
  bound SVA checkers in every bench, a NumPy reference model, kyupy fault grading of the fixture,
  and SymbiYosys proofs (`doc/verification.rst`).

Configurations: `mcu` (32 chains of up to 1,024 cells, 64-bit PRPG and MISR, 4 domains) and `pad`
(4 chains of up to 64 cells, 32-bit, 1 domain); file lists `rtl/lbist/mcu.f`, `rtl/lbist/pad.f`.

## Use

Tools: Verilator 5, slang, Yosys with read_slang, Icarus Verilog, OpenOCD, tclsh, gcc, Python 3
(the Makefile makes a venv in `build/` with NumPy, pytest and kyupy 0.0.5 from PyPI; kyupy 0.0.6
is not served here).

```
make demo        # one mcu run over JTAG: CONFIG, EXPECT, RUN, STATUS, checked against the model
make check       # the test command, as CI runs it: lint, elab, test, formal, fault, coverage, mutants
make all         # lint, elab and test alone
make -j4 formal  # SymbiYosys proofs, one target each
make fault       # fault grading of the fixture with kyupy, and the 200-fault injection
make coverage    # line and branch coverage of rtl/ and the test plan's cover points
make mutants     # 30 planted one-line faults, each run against its test on a copy
make synth       # sky130hd synthesis and timing of both configurations (outside CI)
make pnr         # release layout of pad with the OpenROAD flow, netlist checks (outside CI)
```

## Measured results

Filled from the make target named beside each figure.

| figure | measured | target | make target |
|---|---|---|---|
| pattern period at divider 1, mcu, s = 4 | L + 16 (28 at L = 12, 1,040 at L = 1,024) | L + 16 | `make test` (`TARGET` lines, `test_targets`) |
| CONTROL update to the sequencer | 4 clk worst over the top cases; 4 from the loading TCK edge in the crossing bench | 8 clk | `make test` |
| STOP strobe to IDLE | 4 clk | 8 clk | `make test`, proof in `make formal` |
| stuck-at coverage of the 16x16 fixture, 4,096 patterns | 99.58% (12,595 of 12,648 collapsed faults; 53 undetected, listed by the test) | 92% | `make fault` |
| 200 sampled faults injected, verdict vs kyupy | 200 of 200 agree | 198 | `make fault` |
| mcu synthesis, sky130hd slow corner (ss 100C 1.60 V), 50 / 20 MHz | 28,985 cells, 291,238 um2, worst setup slack +2.73 ns | no negative slack | `make synth` |
| pad synthesis, same corner | 7,241 cells, 80,172 um2, worst setup slack +2.73 ns | no negative slack | `make synth` |
| pad layout, OpenROAD flow, slow / fast corner | 10,523 cells, 117,170 um2 (49.2% of 500 x 500 um), 10,583 of 10,583 nets routed, 0 DRC; setup +0.56 / +2.39 ns, hold +1.14 / +0.06 ns; the routed netlist leaves reset from X with every control output known and passes an IDCODE read and a run | every net routed, 0 DRC, no negative slack | `make pnr` (flow 29 min on 4 cores) |
| proofs: TAP table and reset, crossing bundle and status copy (real and late-resolving synchronizer), SE in capture, abort bound | 14 of 14 tasks pass, 22 s at -j4 | | `make formal` |
| line and branch coverage of rtl/, after 5 excluded points | 446 of 446 lines, 367 of 367 branches, 39 of 39 cover points | 90%, every cover point | `make coverage` |
| planted one-line faults (deliberate test bugs, on copies) | 28 of 30 killed, 2 waived with reasons, 0 survived | 30, at most 2 waived | `make mutants` |

Synthesis timing is before placement: wire-load models, ideal clocks, high-fanout nets buffered by
OpenROAD's `repair_design`, and the unbuffered `rst_n` tree not timed; its hold slack (-0.31 ns,
fast corner) is left to the layout, which meets hold on pad. The mcu layout is not run. The fault figures are
kyupy 0.0.5's collapsed stuck-at faults of the fixture's Yosys netlist, scan-cell pins included;
kyupy 0.0.5 has no fault collapsing, so `dv/lbist/fault/alb_faults.py` collapses by structural
equivalence. `make check` took 55 minutes in a fresh clone on 8 cores (`.ci/run`): lint, elab
and test about 23 (with a layout finishing beside it), formal under 1, fault 5, coverage 15,
mutants 11.

## Documents

`doc/lbist/spec.rst` (specification), `doc/lbist/units.rst` (unit interfaces),
`doc/verification.rst` (test plan), `doc/lbist/fixture.rst` (the multiplier fixture),
`doc/design_review.rst`, `doc/known_issues.rst` (what is not built or not met yet).
