# alb_xing config path. clk toggles on each global step; TCK edges are free, but each TCK level
# lasts at least one clk period (f_tck <= f_clk / 2) and TCK may stop for any time. The TAP side
# is modelled as alb_tap drives it: rising-edge accept (never while busy, at least three rising
# edges from the last accept or TLR), target, payload and LOST_WRITE, and a TLR flag set at once
# by a free TRST*; clk reset is free; both resets are asserted at power-up. Checked: a write
# strobe is one-hot, comes only for a loaded request not yet delivered, and carries that
# request's target, payload and LOST_WRITE. Task sync uses the real alb_sync; task sync_late
# uses a model of it whose first flop may resolve late, once per change (two or three cycles).
# pad configuration; unbounded (abc pdr). Run from the repository root: paths in [files] are
# relative to it.

[tasks]
sync
sync_late

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
sync: read_slang --top alb_xing_props alb_xing_props.sv alb_xing.v alb_sync.v
sync_late: read_slang -D ALB_SYNC_LATE --top alb_xing_props alb_xing_props.sv alb_xing.v
prep -top alb_xing_props

[files]
formal/alb_xing_props.sv
rtl/alb_xing.v
rtl/alb_sync.v
rtl/alb_defs.vh
