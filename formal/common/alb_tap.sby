# TAP core alb_tap state machine under any register map (every map_ input free). TCK toggles on
# every global step; TMS, TDI, TRST* and busy are free. Checked: after every rising TCK edge the
# state equals the 1149.1 next-state table applied to the state and TMS before it; TRST* gives
# Test-Logic-Reset at once and its release takes two rising edges; the TLR flag equals "state is
# Test-Logic-Reset"; five rising edges with TMS high reach Test-Logic-Reset from any state.
# Widths of the LBIST pad (lbist_pad) and of the MBIST pad and mcu (mbist_pad, mbist_mcu);
# unbounded (abc pdr) from an arbitrary initial state. Run from the repository root: paths in
# [files] are relative to it.

[tasks]
lbist_pad
mbist_pad
mbist_mcu

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
lbist_pad: read_slang --top alb_tap_props alb_tap_props.sv alb_tap.v alb_rst_sync.v
mbist_pad: read_slang -D ALB_MBIST --top alb_tap_props alb_tap_props.sv alb_tap.v alb_rst_sync.v
mbist_mcu: read_slang -D ALB_MBIST -G NUM_MEMS=4 -G ADDR_W=12 -G DATA_W=32 -G ROW_W=9 -G SPARE_ROWS_MAX=2 -G USER_ELEMENTS=16 -G FAIL_LOG_DEPTH=16 --top alb_tap_props alb_tap_props.sv alb_tap.v alb_rst_sync.v
prep -top alb_tap_props
# read_slang drops (* gclk *): make the harness's gclk flops step on every global step
formalff -clk2ff w:gclk %x:+[CLK] t:$dff %i

[files]
formal/common/alb_tap_props.sv
rtl/common/alb_tap.v
rtl/common/alb_rst_sync.v
rtl/common/alb_tap_defs.vh
rtl/lbist/alb_lbist_defs.vh
rtl/mbist/alb_mbist_defs.vh
