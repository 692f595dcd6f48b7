# Alphecca-LBIST

DFT IP for microcontroller dies, delivered as parameterized Verilog-2005 and reached through IEEE
1149.1 TAPs. Two blocks, each usable alone, share only the TAP core, the crossing and the
wrappers (`rtl/common/`):

- the **logic BIST** controller (release 1.0): up to 32 muxed-D scan chains loaded from a PRPG
  and phase shifter, launch-off-capture clock enables to up to four domains, an X-masked MISR
  with checkpoints, chain flush, PASS, FAIL or ERROR. It generates no clock: the chip's clock
  gates take its enables;
- the **memory BIST** controller with repair registers for the die's SRAMs (first build: the
  test path end to end; repair analysis and power-up self-repair are not built yet).

## Logic BIST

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

## Memory BIST

Memory BIST controller with repair registers for the die's SRAMs, reached through its own
1149.1 TAP (IDCODE part 0xA1B1). It runs March tests at speed on every SRAM in parallel through a
collar per SRAM and logs the fails; the repair registers hold a row and IO repair per SRAM and
drive the SRAMs' redundancy. Usable alone: it shares only `rtl/common/` with the LBIST.

```
          TCK domain              |                    clk domain
 tck tms ┌──────────────┐ bundle  |  ┌──────────┐ strobes ┌───────────────┐ op bus ┌────────────┐
 tdi ───►│ alb_tap core ├─────────┼─►│ alb_xing ├────────►│ alb_mbist_seq ├───────►│ collar x N │◄─► s_ (system)
 trst_n  │ + alb_mbist_ │         |  │          │ status  │ + _algo       │        │ mux, map,  │
 tdo ◄───┤   regmap     │◄────────┼──┤          │◄──┐     └───────────────┘        │ compare,   │◄─► m_ (SRAM
         └──────────────┘◄─Gray───┼──┤          │   │     ┌───────────────┐ fails  │ FIFO,      │    wrapper)
                                  |  └──────────┘   └─────┤ alb_mbist_diag│◄───────┤ repair reg │
                                  |                       │ checks, log,  ├───────►│            │
                                  |                       │ STATUS, DIAG  │ REPAIR └────────────┘
                                  |                       └───────────────┘
```

- Collar per SRAM: functional path a mux only (no added register; 0.81 ns port to port at the
  slow corner), test mode blocking system requests, op bus registered twice, counter mapped per
  the collar's own geometry in column-fast or row-fast order, backgrounds b0..b_log2(W) and the
  physical checkerboard, expected pipeline of depth 4 + READ_LAT, compare with X or Z counted as
  a fail, fail FIFO of 8 with credits, first fail per pass, repair register (por_n only) driving
  the SRAM's repair port.
- Controller: MATS+, March C-, March SS, March LR and Retention as a constant table and a user
  table of 16 (mcu) or 8 (pad) elements; one background or the set; one op per cycle on every SRAM
  with no bubble between ops, addresses, elements or backgrounds; pauses of exactly 2^p cycles;
  STOP to IDLE with every SRAM released in 4 cycles.
- Diagnosis: configuration checks (NO_MEMS, EMPTY_USER, BAD_BG, BAD_ALGO, BAD_PAUSE, BAD_MODE,
  ACCESS), access flags (LOST_WRITE, WRITE_BUSY, TAP_RESET, RUN_IGNORED, BAD_CONTROL, BAD_APPLY,
  BAD_REPAIR), fail log of 16 (mcu) or 4 (pad) records drained one per cycle from the lowest SRAM
  index, first-fail records and per-SRAM fail counts per pass in DIAG, run count and source in
  STATUS, REPAIR register writes checked word by word.
- OpenOCD Tcl layer `sw/mbist/alb_mbist.tcl` (`mbist_config`, `mbist_algo`, `mbist_run`,
  `mbist_status`, `mbist_diag`, `mbist_stop`) and C header `sw/mbist/alb_mbist_regs.h`, tested
  from OpenOCD over remote_bitbang against the mcu top (`dv/mbist/ocd`).
- Verification: a NumPy reference model, a SystemVerilog SRAM model with the fault table written
  apart from it, the collar's own bench, top benches over JTAG on mcu and pad (directed, every
  fault class on every SRAM, random on fixed seeds, four-state in Icarus), the PDK's OpenRAM
  512 x 32 macro behind a collar in Icarus, bound SVA checkers, and an abort proof.
- Not built yet (doc/known_issues.rst): the ANALYZE, REPAIR and VERIFY modes, log mode all, repair
  analysis (BIRA), APPLY, the fuse load port and power-up self-repair. CHECK refuses those modes
  with ERROR BAD_MODE, APPLY sets BAD_APPLY, and `bisr_done`, `bisr_pass`, `s_fuse_ready` and
  `fuse_err` read 0.

Configurations: `mcu` (four SRAMs: 4096 x 32 at read latency 1 and 2, 1024 x 32, 256 x 16 without
spares) and `pad` (one 256 x 8); file lists `rtl/mbist/mcu.f`, `rtl/mbist/pad.f`.

## Use

Tools: Verilator 5, slang, Yosys with read_slang, Icarus Verilog, OpenOCD, tclsh, gcc, Python 3
(the Makefile makes a venv in `build/` with NumPy, pytest and kyupy 0.0.5 from PyPI; kyupy 0.0.6
is not served here).

```
make demo        # the LBIST Tcl layer from OpenOCD on the mcu top with the 16x16 fixture: a good die,
                 # a stuck-at fault and a broken chain, as a transcript checked against the model
make check       # the test command, as CI runs it: lint, elab, test, formal, fault, coverage, mutants
make all         # lint, elab and test alone (both blocks, all four configurations)
make -j4 formal  # SymbiYosys proofs, one target each
make fault       # LBIST: fault grading of the fixture with kyupy, and the 200-fault injection
make coverage    # LBIST: line and branch coverage of rtl/ and the test plan's cover points
make mutants     # LBIST: 30 planted one-line faults, each run against its test on a copy
make synth       # sky130hd synthesis and timing of every configuration (outside CI)
make pnr         # release layout of the LBIST's pad with the OpenROAD flow, netlist checks (outside CI)
```

Each block builds alone from its file lists: `rtl/lbist/mcu.f`, `rtl/lbist/pad.f`,
`rtl/mbist/mcu.f`, `rtl/mbist/pad.f`; the make fragments `lbist.mk` and `mbist.mk` hold each
block's rules.

## Measured results

Filled from the make target named beside each figure.

**Logic BIST**

| figure | measured | target | make target |
|---|---|---|---|
| pattern period at divider 1, mcu, s = 4 | L + 16 (28 at L = 12, 1,040 at L = 1,024) | L + 16 | `make test` (`TARGET` lines, `test_targets`) |
| CONTROL update to the sequencer | 4 clk worst over the top cases; 4 from the loading TCK edge in the crossing bench | 8 clk | `make test` |
| STOP strobe to IDLE | 4 clk | 8 clk | `make test`, proof in `make formal` |
| stuck-at coverage of the 16x16 fixture, 4,096 patterns | 99.58% (12,595 of 12,648 collapsed faults; 53 undetected, listed by the test) | 92% | `make fault` |
| 200 sampled faults injected, verdict vs kyupy | 200 of 200 agree | 198 | `make fault` |
| mcu synthesis, sky130hd slow / fast corner (ss 100C 1.60 V, ff -40C 1.95 V), 50 / 20 MHz | 28,999 cells, 291,628 um2; setup +2.73 / +3.24 ns, hold +0.27 / +0.09 ns | no negative slack | `make synth` |
| pad synthesis, same corners | 7,275 cells, 79,935 um2; setup +2.73 / +3.24 ns, hold +0.27 / +0.09 ns | no negative slack | `make synth` |
| pad layout, OpenROAD flow, slow / fast corner (this release's RTL) | 8,334 cells, 95,346 um2 (40.4% utilisation), 8,396 of 8,396 nets routed, 0 DRC, 1 hold buffer; setup +0.576 / +2.400 ns, hold +0.543 / +0.093 ns; the routed netlist leaves reset from X with every control output known and passes an IDCODE read and a run | every net routed, 0 DRC, no negative slack | `make pnr` (flow 34.4 min on 4 cores) |
| pad layout before and after the hold uncertainty of 0.1 ns (setup keeps 0.5 ns) | before: 10,523 cells, 117,170 um2, 2,143 hold buffers, setup +0.557 / +2.393 ns, hold +1.137 / +0.064 ns; after: 8,382 cells, 95,728 um2, 2 hold buffers, setup +0.574 / +2.401 ns, hold +0.486 / +0.100 ns (both on the RTL before the shared TAP core, every net routed, 0 DRC) | every net routed, 0 DRC, no negative slack | `make pnr` |
| line and branch coverage of rtl/ (LBIST and common units), after 5 excluded points | 452 of 452 lines, 370 of 370 branches, 39 of 39 cover points, from the instrumented benches that `make test` runs | 90%, every cover point | `make coverage` |
| planted one-line faults (deliberate test bugs, on copies) | 28 of 30 killed, 2 waived with reasons, 0 survived (519 s) | 30, at most 2 waived | `make mutants` |

**Memory BIST**

| figure | measured | target | make target |
|---|---|---|---|
| March C- over mcu's four SRAMs, one background, RUN strobe to DONE | 40,973 cycles | 10 x 4096 + 64 = 41,024 | `make test` (`TARGET` lines, `test_targets`) |
| March C-, mcu, background set (7) | 286,733 cycles | 7 x 10 x 4096 + 64 = 286,784 | `make test` |
| CONTROL update to the controller | 5 clk worst over the top cases | 8 clk | `make test` |
| STOP strobe to IDLE, every SRAM released | 4 clk | 8 clk | `make test`, proof in `make formal` |
| collar functional path, port to port, slow corner | 0.81 ns (`s_ram0_addr` to `m_ram0_addr`, one mux) | 1.0 ns | `make synth` |
| mcu synthesis, slow / fast corner | 14,472 cells, 228,373 um2; setup +0.19 / +0.76 ns (the functional group; clk group +1.35 / +11.90 ns), hold +0.18 / -0.03 ns | no negative slack | `make synth` |
| pad synthesis, slow / fast corner | 5,377 cells, 63,691 um2; setup +0.19 / +0.76 ns (clk group +10.80 / +12.61 ns), hold +0.18 / -0.03 ns | no negative slack | `make synth` |
| hold on the SRAM port paths, mcu and pad, slow / fast corner | worst +0.18 / -0.03 ns (`m_ram<k>_rdata` into the read register; known issues); system request to SRAM +0.24 / +0.04, read data to system +0.30 / +0.03, collar register to SRAM +0.93 / +0.24 ns | no negative slack (at layout) | `make synth` |

**Both**

| figure | measured | target | make target |
|---|---|---|---|
| tests | 757 passed: LBIST and common units 351, MBIST 406; `make fault` 6 passed | | `make test`, `make fault` |
| proofs: TAP core (any register map) and reset, crossing bundle and status copy (real and late-resolving synchronizer) at LBIST pad, MBIST pad and mcu widths; LBIST SE in capture and abort bound; MBIST abort bound | 35 of 35 tasks pass | | `make formal` |
| `make check` in a fresh clone, 8 cores, empty HOME, nothing beside it (`.ci/run`) | 706 s (11.8 min) for both blocks, one parallel make run | half an hour; the LBIST's part at most 20 minutes | `.ci/run` |

Synthesis timing is before placement: wire-load models, ideal clocks, high-fanout nets buffered by
OpenROAD's `repair_design`, and the unbuffered `rst_n` tree not timed; hold is left to the
layout, which meets it on the LBIST's pad. `syn/sta_check.py` fails `make synth` on negative
setup slack, an STA warning or a `check_setup` finding (a port without delays, an unconstrained
endpoint), and on the MBIST also on a functional path over 1.0 ns or a kind of SRAM port path
with no timed hold check; it prints hold. The mcu layouts are not run. The fault figures are
kyupy 0.0.5's collapsed stuck-at faults of the fixture's Yosys netlist, scan-cell pins included;
kyupy 0.0.5 has no fault collapsing, so `dv/lbist/fault/alb_faults.py` collapses by structural
equivalence; the fixture, the kyupy model and the fault scripts are unchanged since those figures
were printed.

## Releases

- **LBIST 1.0.1**, 2026-12-19: a STOP keeps the failing checkpoint, window and fail_final that
  the compares decided before it and drops the rest; `make synth` fails on timing. For it:
  `.ci/run` in a fresh clone, `make synth` of every configuration and `make pnr` of the LBIST's
  pad on this release's RTL, `make demo`.
- **LBIST 1.0**, 2026-12-19. For it: `.ci/run` in a fresh clone (lint, elab, test, formal,
  fault, coverage, mutants of both blocks' CI parts), `make synth` of every configuration and
  `make pnr` of the LBIST's pad on this release's RTL, `make demo`.
- **MBIST**, not released: the test path end to end (TEST mode, log mode first) is built and
  tested; repair analysis, the repair modes, the fuse port and power-up self-repair are not
  built yet (doc/known_issues.rst).

## Documents

`doc/lbist/spec.rst` and `doc/mbist/spec.rst` (specifications), `doc/lbist/units.rst` and
`doc/mbist/units.rst` (unit interfaces), `doc/verification.rst` and `doc/mbist/verification.rst`
(test plans), `doc/lbist/fixture.rst` (the multiplier fixture), `doc/design_review.rst`,
`doc/known_issues.rst` (what is not built or not met yet).
