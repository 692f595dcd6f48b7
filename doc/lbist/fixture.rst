Fixture under test
==================

The pipelined multiplier with a FIFO (ready/valid) interface and ten stages of the slides
"Multi-paradigm C++ HDL" (section "Cheetah: Example"), written by hand with the plain
mux-before-flop scan cell that the same slides insert by netlist introspection (section on CHDL
scan-chain insertion). Its ports are held and observed by wrapper scan cells, so the whole block is
tested through its chains. Sources in ``dv/lbist/fixture``; it is dv code written to the RTL rules.

========================= ==================================================================
module                    what
========================= ==================================================================
``alb_fx_scan_cell``      ``q <= se ? si : d`` on the rising edge; no reset; scan out is q
``alb_fx_mul``            the multiplier, its stall logic and all its cells, flat index k
``alb_fx_top``            ``alb_fx_mul`` plus pad cells, chain and domain maps
========================= ==================================================================

``alb_fx_top`` ports: ``gclk[NUM_DOMAINS]`` (one gated clock per domain, from the bench's ICG
models), ``scan_en``, ``chain_si[NUM_CHAINS]``, ``chain_so[NUM_CHAINS]``.

Block diagram
-------------

::

   input wrapper cells (hold in capture, d = q)
   in_a[W] in_b[W]          in_valid        out_ready --------------------------+ ready[11]
      |      |                 |                                                |
   +--v------v--+   +----------v-+   +-----------+         +-----------+        |
   | W partial  |-->| stage 1    |-->| stage 2   |-->...-->| stage 10  |--> out_valid,
   | products,  |   | valid,     |   | valid,    |         | valid,    |    product[2W]
   | one adder  |   | product    |   | product   |         | product   |
   | array      |   +------------+   +-----------+         +-----------+
   +------------+    ready[1] <------- ready[2] <-- ... <-- ready[10] <-----+
                        |
                        +--> in_ready observe cell (d = in_ready)

   ready[i] = !valid[i] | ready[i+1]; stage i loads {valid, product} from stage i-1 when ready[i],
   else holds. Stage 1 loads in_valid and the product of the input cells. No '*' operator.

Cell layout and counts
----------------------

Flat index k, one cell each:

=============================== ==================== ============ ============
cells                           k                    W = 16       W = 8
=============================== ==================== ============ ============
in_a bits 0..W-1                0 ..                 0..15        0..7
in_b bits 0..W-1                W ..                 16..31       8..15
in_valid                        2W                   32           16
out_ready                       2W + 1               33           17
stage s (1..10): valid,         2W + 2 + (s-1)(2W+1) 34 + 33(s-1) 18 + 17(s-1)
then product bits 0..2W-1
in_ready observe cell           2W + 2 + 10(2W+1)    364          188
pad cells                       up to C x L - 1      365..383     189..255
=============================== ==================== ============ ============

Multiplier cells: 2W + 2 input cells + 10 (2W + 1) stage cells + 1 observe cell = 22W + 13, that
is 365 (W = 16) and 189 (W = 8). Pad cells (``d = q``) fill the chains to C x L.

====== ===== ========== ========= ========= ======= ====== ==========================
config W     NUM_CHAINS CHAIN_LEN NUM_DOM.  cells   pads   per domain 0 / 1 / 2 / 3
====== ===== ========== ========= ========= ======= ====== ==========================
mcu    16    32         12        4         384     19     137 / 71 / 104 / 72
pad    8     4          64        1         256     67     256
====== ===== ========== ========= ========= ======= ====== ==========================

Elaboration fails (``$error`` and out-of-range selects) when the multiplier's cells do not fit
C x L, or when NUM_DOMAINS is outside 1..4.

Chain map
---------

Cell k is in chain ``k mod NUM_CHAINS`` at position ``k div NUM_CHAINS``; position 0 is nearest
``chain_si``, and ``chain_so`` is the last position (L - 1). After L shifts, position p holds the
bit shifted in at shift L - 1 - p. Every chain has exactly CHAIN_LEN cells.

Domain map
----------

With four domains (the mcu map):

================================ ======
cells                            domain
================================ ======
input wrapper cells, stages 1..3 0
stages 4..5                      1
stages 6..8                      2
stages 9..10, observe cell       3
pad cells                        chain mod NUM_DOMAINS
================================ ======

With fewer domains a stage's four-domain number d4 becomes d4 x NUM_DOMAINS / 4; with one domain
every cell is in domain 0. The stall chain crosses domains (ready[i] reads later stages), so the
capture order of the domains changes the response.

Every mcu chain crosses domains. Shift pulses all domains together, which is exact in zero-delay
simulation; a real integration puts a lock-up latch where a chain crosses from one clock domain
to the next.

Cell names
----------

The kyupy model maps chain positions to the netlist's flops by k:

===================== ================================================= =========================
cells                 RTL instance                                      scan cell in the netlist  
===================== ================================================= =========================
k < multiplier cells  ``alb_fx_top.u_mul.g_cell[k].u_cell``             ``u_mul.g_cell[k].u_cell``      
pad cells             ``alb_fx_top.g_pad[k].u_cell``                    ``g_pad[k].u_cell``      
===================== ================================================= =========================

``alb_fx_top`` also has the flat vectors ``cell_q[k]``, ``cell_si[k]`` and ``cell_clk[k]``
(the domain clock of cell k); ``alb_fx_mul`` has ``cell_d[k]``.

Netlist
-------

``dv/lbist/fixture/netlist.ys`` (run by ``dv/lbist/model/alb_fixture.py`` into the build folder;
the netlist is never committed) keeps each scan cell as one library cell ``alb_fx_sdff`` (one mux,
one flop, as a library scan flop would be) and maps the logic with
``abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX`` to the cells of ``dv/lbist/fixture/alb_fx_gates.v``, so
the same netlist runs in kyupy (a custom library entry ``DI=MUX21(d,si,se) q=DFF(DI,clk)``) and in
Verilator. Scan cells keep their names,
``u_mul.g_cell[k].u_cell`` and ``g_pad[k].u_cell``. Without the kept cell, synthesis folds the
scan mux into an enable flop wherever a cell holds (``d = q``) and the scan-mux pins leave the
fault list.

mcu: 2,234 cells, of which 384 ``alb_fx_sdff``, 318 ``mux2``, 688 ``nand2``, 475 ``xor2``, 317
``and2``, 28 ``xnor2``, 17 ``or2``, 4 ``nor2``, 3 ``inv`` (Yosys 0.69; the fault names depend on
the Yosys and ABC version).

Verification
------------

Run on both configurations, in Icarus and in Verilator with random initial state:

* functional: scan_en low, one clock for all domains, chains first loaded with zeros; the bench
  drives the input cells' outputs and streams random operands under random ``out_ready`` stalls
  (about 11,600 products in 20,000 cycles), checking each product against a*b computed by the
  bench, order, no loss or duplication, in_ready against the bench's occupancy count, one product
  per cycle without stalls, and exactly ten in flight under a full stall;
* shift: three random loads per chain through the ICG models; every cell holds the bit the chain
  map gives and the previous load leaves ``chain_so`` after CHAIN_LEN shifts; one capture pulse per
  domain changes no cell outside that domain and no input or pad cell.

Both benches run in ``make test`` (``dv/lbist/fixture/test_fixture_rtl.py``).
