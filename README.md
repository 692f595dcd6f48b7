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
  undefined code, private CONFIG, MASK, EXPECT, CONTROL, STATUS, DIAG), TDO on the falling edge,
  scan-length rule safe on a daisy chain, a result field in every private register.
- Crossing: configuration as a held bundle under a toggle handshake with adoption windows for TAP
  and clk resets; status as a held snapshot; progress as a Gray counter.
- Pattern source: Galois LFSR with run-time polynomial and seed, three-tap phase shifter per chain,
  falling-edge lock-up stage.
- Sequencer: shift divider 1..16, SE settle 1..4 cycles on both sides of capture, launch and
  capture per domain one cycle apart, domains in turn, pattern period exactly L x q + 2s + 2D,
  STOP and clk reset abort.
- Compactor: 16 (mcu) or 4 (pad) X-mask windows compared in parallel, spatial XOR into the MISR,
  checkpoints every 2^k patterns, expected checkpoints and final, failing window.
- Chain integrity: flush before and after the patterns; STUCK0, STUCK1, INVERTED, LONG,
  BAD_SEQUENCE and SHORT per chain with measured lengths; configuration checks and sticky access
  flags.
- OpenOCD Tcl layer `sw/alb_lbist.tcl` (`lbist_config`, `lbist_mask`, `lbist_expect`, `lbist_run`,
  `lbist_status`, `lbist_stop`, `lbist_diag`) and C register header `sw/alb_lbist_regs.h`.

Configurations: `mcu` (32 chains of up to 1,024 cells, 64-bit PRPG and MISR, 4 domains) and `pad`
(4 chains of up to 64 cells, 32-bit, 1 domain); file lists `rtl/mcu.f`, `rtl/pad.f`.

## Use

Tools: Verilator 5, slang, Yosys with read_slang, Icarus Verilog, OpenOCD, tclsh, gcc, Python 3
(the Makefile makes a venv in `build/` with NumPy, pytest and kyupy 0.0.5 from PyPI; kyupy 0.0.6
is not served here).

```
make demo        # one mcu run over JTAG: CONFIG, EXPECT, RUN, STATUS, checked against the model
make all         # the test command: lint, elab and test, as CI runs it
make synth       # sky130hd synthesis and timing of both configurations (outside CI)
```

## Measured results

Filled from the make target named beside each figure.

| figure | value | target |
|---|---|---|
| (measured at the end of the session) | | |

## Documents

`doc/spec.rst` (specification), `doc/units.rst` (unit interfaces), `doc/verification.rst` (test
plan), `doc/fixture.rst` (the multiplier fixture), `doc/design_review.rst`,
`doc/known_issues.rst`.
