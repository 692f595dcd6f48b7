# alb_seq abort bound. CONFIG, CONTROL strobes, check_err, flush_done, flush_fail and cmp_done
# are free, so a STOP strobe can hit every state and sub-phase of a run. A harness counter starts
# at the strobe (STOP in CHECK..COMPARE). Checked: from the first clk reset on, every clk_en is low
# from the cycle after the strobe until IDLE, and IDLE comes before the counter reaches
# ABORT_CYCLES_MAX (8). pad sizes with two domains; unbounded (abc pdr). One clock and no
# multiclock: every step is a clk cycle, the clock never idles. Run from the repository root:
# paths in [files] are relative to it.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top alb_seq_abort_props alb_seq_abort_props.sv alb_seq.v
prep -top alb_seq_abort_props

[files]
formal/lbist/alb_seq_abort_props.sv
rtl/lbist/alb_seq.v
rtl/lbist/alb_lbist_defs.vh
rtl/common/alb_tap_defs.vh
