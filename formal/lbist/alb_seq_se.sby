# alb_seq scan enable against launch and capture. CONFIG is loaded by a free wr_config with a
# free payload (every divider, settle, chain length and pattern count), and CONTROL strobes,
# check_err, flush_done, flush_fail and cmp_done are free. Checked: from the first clk reset on,
# scan_en is low in every cycle whose clk_en is partial, or nonzero in CAPTURE. pad sizes with
# one, two and four domains (tasks d1, d2, d4); unbounded (abc pdr). One clock and no multiclock:
# every step is a clk cycle, the clock never idles. Run from the repository root: paths in [files]
# are relative to it.

[tasks]
d1
d2
d4

[options]
mode prove

[engines]
abc pdr

[script]
d1: read_slang --top alb_seq_se_props -G NUM_DOMAINS=1 alb_seq_se_props.sv alb_seq.v
d2: read_slang --top alb_seq_se_props -G NUM_DOMAINS=2 alb_seq_se_props.sv alb_seq.v
d4: read_slang --top alb_seq_se_props -G NUM_DOMAINS=4 alb_seq_se_props.sv alb_seq.v
prep -top alb_seq_se_props

[files]
formal/lbist/alb_seq_se_props.sv
rtl/lbist/alb_seq.v
rtl/lbist/alb_lbist_defs.vh
rtl/common/alb_tap_defs.vh
