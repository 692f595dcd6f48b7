# alb_xing, both handshake paths. clk toggles on each global step; TCK edges are free, but each
# TCK level lasts at least one clk period (f_tck <= f_clk / 2) and TCK may stop for any time.
# The TAP side is modelled as alb_tap drives it: rising-edge accept (never while busy, at least
# three rising edges from the last accept or TLR), target, payload, LOST_WRITE and tlr_next (free,
# as TMS gives it), and a TLR flag set at once by a free TRST* and otherwise loading tlr_next;
# clk reset is free; both resets are asserted at power-up. Data words are checked at one free
# bit position, so every bit is covered.
#   sync, sync_late: a write strobe is one-hot, comes only for a loaded request not yet
#     delivered, and carries that request's target and LOST_WRITE; the holding register loads
#     exactly at the harness's issue and never from a capture to the end of its strobe.
#   status, status_late: every TCK-side copy comes after a publish and at least one clk period
#     after the last one.
#   *_data: on top of those facts (assumed here, proved by the task without _data), the strobe
#     carries the issued payload; the copy takes the snapshot of the last publish, which is the
#     live word then, and the copy is 0 after TLR, else that word. k-induction, depth 40.
#   status_cover: a copy after a clk reset that came while a status transfer was in flight.
# *_late use a model of alb_sync whose first flop may resolve late, once per change (two or three
# cycles). pad configuration; unbounded (abc pdr, k-induction). Run from the repository root.

[tasks]
sync ctl
sync_data data
sync_late ctl
sync_late_data data
status ctl
status_data data
status_late ctl
status_late_data data
status_cover

[options]
ctl: mode prove
data: mode prove
data: depth 40
status_cover: mode cover
status_cover: depth 80
multiclock on

[engines]
ctl: abc pdr
data: smtbmc yices
status_cover: smtbmc

[script]
sync: read_slang --top alb_xing_props alb_xing_props.sv alb_xing.v alb_sync.v
sync_data: read_slang -D ALB_XING_DATA --top alb_xing_props alb_xing_props.sv alb_xing.v alb_sync.v
sync_late: read_slang -D ALB_SYNC_LATE --top alb_xing_props alb_xing_props.sv alb_xing.v
sync_late_data: read_slang -D ALB_XING_DATA -D ALB_SYNC_LATE --top alb_xing_props alb_xing_props.sv alb_xing.v
status: read_slang -D ALB_XING_STATUS --top alb_xing_props alb_xing_props.sv alb_xing.v alb_sync.v
status_data: read_slang -D ALB_XING_STATUS -D ALB_XING_DATA --top alb_xing_props alb_xing_props.sv alb_xing.v alb_sync.v
status_cover: read_slang -D ALB_XING_STATUS --top alb_xing_props alb_xing_props.sv alb_xing.v alb_sync.v
status_late: read_slang -D ALB_XING_STATUS -D ALB_SYNC_LATE --top alb_xing_props alb_xing_props.sv alb_xing.v
status_late_data: read_slang -D ALB_XING_STATUS -D ALB_XING_DATA -D ALB_SYNC_LATE --top alb_xing_props alb_xing_props.sv alb_xing.v
prep -top alb_xing_props
# read_slang drops (* gclk *): make the harness's gclk flops step on every global step
formalff -clk2ff w:gclk %x:+[CLK] t:$dff %i

[files]
formal/common/alb_xing_props.sv
rtl/common/alb_xing.v
rtl/common/alb_sync.v
rtl/lbist/alb_lbist_defs.vh
