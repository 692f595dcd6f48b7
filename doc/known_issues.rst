Known issues
============

Failing tests, missed targets, limits and features not yet built, one line and a reason each.

=============================================== ===================================================
item                                            reason
=============================================== ===================================================
LBIST mcu not laid out                          ``make pnr`` lays out pad, the smallest shipped
                                                configuration, as the sign-off asks; mcu is
                                                synthesized and timed only (``make synth``)
Progress after a clk reset in mid-run           one reading may be wrong until the status shows
                                                IDLE (LBIST spec "The crossing"); the verdict is
                                                not affected
A chain 16 or more cells over MAX reads STUCK0  its first 1 never arrives in pass 0 (LBIST spec
                                                "Chain flush"); it is still an error
X check of unmasked MISR inputs in Verilator    Verilator is two-state; the bound
                                                ``a_so_known_unmasked`` only fires in a four-state
                                                simulator
STOP in CHECK not reachable over the pins       LBIST and MBIST: CHECK is shorter than one JTAG
                                                update; only the abort proofs cover it (MBIST: also
                                                STOP in ABORT, 4 cycles)
DROPPED_BUSY not reachable over the pins        at the specified clocks the busy window is shorter
                                                than an update; only the TAP bench reaches it
``lbist_config -chain_len`` above MAX           the Tcl layer passes any value that fits the field
                                                and leaves it to CHECK (ERROR BAD_CHAIN_LEN), so
                                                that software can reach that check
Synthesis buffering before placement            ``syn/sta.tcl`` runs ``repair_design`` without
                                                ``-pre_placement``; on MBIST mcu it leaves slew and
                                                fanout violations (worst: a fail-log read-address
                                                net of 292 loads), which set its +1.35 ns clk-group
                                                slack; with ``-pre_placement`` the slack is +11.3
                                                ns at 12.7% more area (tried on a copy, not
                                                adopted: it changes the LBIST's figures too)
Isolation cells in synthesis                    ``syn/synth.tcl`` lets ABC map to ``lpflow``
                                                isolation cells, which the flow's sky130hd platform
                                                marks don't-use for single-domain designs (144 and
                                                276 of them on MBIST mcu); not changed this release
MBIST: ANALYZE, REPAIR and VERIFY modes, log    not built: CHECK refuses them with ERROR BAD_MODE;
mode all                                        the credits that log mode all needs are built and
                                                tested at the collar and controller, not at the top
MBIST: repair analysis (BIRA), APPLY            not built: APPLY always sets BAD_APPLY (no valid
                                                solution exists); DIAG solution items read valid 0;
                                                every per-SRAM repair status reads NONE
MBIST: fuse load port, power-up self-repair     not built: ``s_fuse_ready``, ``fuse_err``,
                                                ``bisr_done`` and ``bisr_pass`` read 0;
                                                ``bisr_start`` is ignored; the run source is always
                                                TAP
MBIST: a used bad spare gives VERIFY_FAIL       the repair analysis will know nothing of the
                                                spares' health (architecture limit; a spare
                                                pre-test is later work)
MBIST: coverage, mutants, fault and repair      not built: ``make coverage``, ``make mutants`` and
campaigns                                       ``make fault`` cover the LBIST only
MBIST: layout                                   ``make pnr`` lays out the LBIST's pad only; the
                                                MBIST is synthesized and timed (``make synth``)
MBIST: read-register hold before layout         ``make synth``: -0.03 ns at the fast corner on
                                                ``m_ram<k>_rdata`` into the collar's read register
                                                (no logic between port and D pin; the wrapper
                                                contract lets read data change at the edge); a
                                                layout's hold repair adds the delay, but the MBIST
                                                is not laid out
MBIST: the log in ABORT's first cycle           the specification's rule (one more record drained,
                                                a read at the compare counted) is read from the RTL
                                                and not tested; the STOP cases check the log with
                                                nothing in flight
Crossing proof across a clk reset               ``alb_xing`` props: a request that a clk reset
                                                adopts stays pending, so "delivered once" is not
                                                proved across a clk reset (it can hide a fault, not
                                                fail falsely); the xing bench's clk-reset cases
                                                check it in simulation
MBIST: DIAG and REPAIR rewrite of the same      the echo already matches before the new data
index                                           arrives; software compares the data it reads back
                                                with what it wrote
MBIST: chip bench, both TAPs on one chain       not built (the Tcl layers use distinct TAP names,
                                                ``alb.tap`` and ``mbist.tap``, so one session can
                                                drive both)
MBIST: the two SRAM models on spare IOs         the specification does not say whether a spare IO
                                                has its own sense latch or uses the latch of the IO
                                                it replaces, nor how an address-decoder fault acts
                                                on a repaired row; the Python model and the SV
                                                model chose differently; no case of this build
                                                reaches it (repair runs do)
=============================================== ===================================================
