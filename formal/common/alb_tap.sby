# alb_tap state machine. TCK toggles on each global step; TMS and TRST* are free. Checked: after
# every rising TCK edge the state equals the 1149.1 next-state table applied to the state and TMS
# before it; TRST* gives Test-Logic-Reset at once and its release takes two rising edges; the TLR
# flag equals "state is Test-Logic-Reset"; five rising edges with TMS high reach Test-Logic-Reset
# from any state. pad configuration; unbounded (abc pdr) from an arbitrary initial state. Run
# from the repository root: paths in [files] are relative to it.

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang --top alb_tap_props alb_tap_props.sv alb_tap.v alb_rst_sync.v
prep -top alb_tap_props

[files]
formal/common/alb_tap_props.sv
rtl/common/alb_tap.v
rtl/common/alb_rst_sync.v
rtl/lbist/alb_lbist_defs.vh
