Known issues
============

Failing tests, missed targets, limits and features not yet built, one line and a reason each.

=============================================== ===================================================
item                                            reason
=============================================== ===================================================
CI time over the half-hour aim                  ``make check`` took 55 minutes in a fresh clone
                                                (``.ci/run``): coverage rebuilds four benches and
                                                mutants build one bench each
mcu not laid out                                ``make pnr`` lays out pad, the smallest shipped
                                                configuration, as the sign-off asks; mcu is
                                                synthesized and timed only (``make synth``: hold
                                                -0.31 ns at the fast corner before clock trees)
Hold buffers in the pad layout                  the SDC's 0.5 ns clock uncertainty also applies
                                                to hold; the flow adds 2,451 buffers (about 20%
                                                of the cell area) to meet it; a smaller hold
                                                uncertainty was not tried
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
STOP in CHECK not reachable over the pins       CHECK is shorter than one JTAG update; only the
                                                abort proof covers it
DROPPED_BUSY not reachable over the pins        at the specified clocks the busy window is
                                                shorter than an update; only the TAP bench
                                                reaches it
Idle global clock in the TAP and sequencer      read_slang ignores the harnesses' ``gclk``
proofs                                          attribute, so those proofs also allow steps with
                                                no clock edge; sound for abc pdr, not tightened
                                                as the crossing proofs were
``lbist_config -chain_len`` above MAX           the Tcl layer passes any value that fits the field
                                                and leaves it to CHECK (ERROR BAD_CHAIN_LEN), so
                                                that software can reach that check
=============================================== ===================================================
