Known issues
============

Failing tests, missed targets, limits and features not yet built, one line and a reason each.

=============================================== ===================================================
item                                            reason
=============================================== ===================================================
``make pnr`` not built                          the release layout flow (sky130hd, both corners,
                                                netlist start-from-X check) is not written yet
``make coverage`` and ``make mutants`` not      not written yet; the bound checkers and the unit
built                                           benches were each shown to fire on planted faults
                                                in copies, not in a mutant table
Synthesis hold slack -0.31 ns (fast corner)     pre-placement, ideal clocks with 0.5 ns
                                                uncertainty on back-to-back flops; hold repair is
                                                a place-and-route step, not run
Progress after a clk reset in mid-run           one reading may be wrong until the status shows
                                                IDLE (spec "The crossing"); the verdict is not
                                                affected
A chain 16 or more cells over MAX reads STUCK0  its first 1 never arrives in pass 0 (spec
                                                "Chain flush"); it is still an error
X check of unmasked MISR inputs in Verilator    Verilator is two-state; the bound
                                                ``a_so_known_unmasked`` only fires in a
                                                four-state simulator
Four-state verdict read as two-state            the JTAG task library samples TDO into a
                                                two-state bit, so an X in a STATUS field reads as
                                                0; the four-state X cases check FAIL, not the
                                                absence of X on TDO
``make formal`` not in CI                       five unbounded proofs pass in about 5 minutes;
                                                left out of CI to keep it short
CI time over the ten-minute aim                 about 30 minutes with ``make fault`` (kyupy
                                                coverage takes minutes); measured by ``.ci/run``
STOP in CHECK not reachable over the pins       CHECK is shorter than one JTAG update; only the
                                                abort proof covers it
=============================================== ===================================================
