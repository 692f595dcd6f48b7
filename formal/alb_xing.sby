# alb_xing, both handshake paths. clk toggles on each global step; TCK edges are free, but each
# TCK level lasts at least one clk period (f_tck <= f_clk / 2) and TCK may stop for any time.
# The TAP side is modelled as alb_tap drives it: rising-edge accept (never while busy, at least
# three rising edges from the last accept or TLR), target, payload, LOST_WRITE and tlr_next (free,
# as TMS gives it), and a TLR flag set at once by a free TRST* and otherwise loading tlr_next;
# clk reset is free; both resets are asserted at power-up.
#   sync, sync_late: a write strobe is one-hot, comes only for a loaded request not yet
#     delivered, and carries that request's target, payload and LOST_WRITE.
#   status, status_late: every TCK-side copy takes a snapshot unchanged for at least one clk
#     period that equals the live word at the last publish; the copy is 0 after TLR, else that word.
#   status_cover: a copy after a clk reset that came while a status transfer was in flight.
# *_late use a model of alb_sync whose first flop may resolve late, once per change (two or three
# cycles). pad configuration; unbounded (abc pdr). Run from the repository root.

[tasks]
sync
sync_late
status
status_late
status_cover

[options]
~status_cover: mode prove
status_cover: mode cover
status_cover: depth 80
multiclock on

[engines]
~status_cover: abc pdr
status_cover: smtbmc

[script]
sync: read_slang --top alb_xing_props alb_xing_props.sv alb_xing.v alb_sync.v
sync_late: read_slang -D ALB_SYNC_LATE --top alb_xing_props alb_xing_props.sv alb_xing.v
status: read_slang -D ALB_XING_STATUS --top alb_xing_props alb_xing_props.sv alb_xing.v alb_sync.v
status_cover: read_slang -D ALB_XING_STATUS --top alb_xing_props alb_xing_props.sv alb_xing.v alb_sync.v
status_late: read_slang -D ALB_XING_STATUS -D ALB_SYNC_LATE --top alb_xing_props alb_xing_props.sv alb_xing.v
prep -top alb_xing_props

[files]
formal/alb_xing_props.sv
rtl/alb_xing.v
rtl/alb_sync.v
rtl/alb_defs.vh
