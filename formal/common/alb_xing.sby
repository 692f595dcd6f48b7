# The crossing alb_xing, both handshake paths. clk toggles on each global step; TCK edges are free,
# but each TCK level lasts at least one clk period (f_tck <= f_clk / 2) and TCK may stop for any
# time.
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
#     live word then, and the copy is 0 after TLR, else that word (the word includes the run
#     flag, which crosses with it). k-induction, depth 40.
#   status_cover: a copy after a clk reset that came while a status transfer was in flight.
# *_late use a model of alb_sync whose first flop may resolve late, once per change (two or three
# cycles). Widths of the LBIST pad (tasks without prefix) and of the MBIST pad and mcu (mbist_pad_*,
# mbist_mcu_*); unbounded (abc pdr, k-induction). Run from the repository root.

[tasks]
sync ctl
sync_data data
sync_late ctl late
sync_late_data data late
status ctl status
status_data data status
status_late ctl status late
status_late_data data status late
status_cover cover status
mbist_pad_sync ctl mbist
mbist_pad_sync_data data mbist
mbist_pad_sync_late ctl late mbist
mbist_pad_sync_late_data data late mbist
mbist_pad_status ctl status mbist
mbist_pad_status_data data status mbist
mbist_pad_status_late ctl status late mbist
mbist_pad_status_late_data data status late mbist
mbist_pad_status_cover cover status mbist
mbist_mcu_sync ctl mbist mcu
mbist_mcu_sync_data data mbist mcu
mbist_mcu_sync_late ctl late mbist mcu
mbist_mcu_sync_late_data data late mbist mcu
mbist_mcu_status ctl status mbist mcu
mbist_mcu_status_data data status mbist mcu
mbist_mcu_status_late ctl status late mbist mcu
mbist_mcu_status_late_data data status late mbist mcu
mbist_mcu_status_cover cover status mbist mcu

[options]
ctl: mode prove
data: mode prove
data: depth 40
cover: mode cover
cover: depth 80
multiclock on

[engines]
ctl: abc pdr
data: smtbmc yices
cover: smtbmc

[script]
# The harness's defines by tag; mcu binds the MBIST mcu's parameters; late replaces alb_sync.
--pycode-begin--
defines = {"data": "ALB_XING_DATA", "status": "ALB_XING_STATUS", "late": "ALB_SYNC_LATE",
           "mbist": "ALB_MBIST"}
flags = "".join(f"-D {name} " for tag, name in defines.items() if tag in tags)
if "mcu" in tags:
    flags += ("-G NUM_MEMS=4 -G ADDR_W=12 -G DATA_W=32 -G ROW_W=9 -G SPARE_ROWS_MAX=2 "
              "-G USER_ELEMENTS=16 -G FAIL_LOG_DEPTH=16 ")
sync = "" if "late" in tags else " alb_sync.v"
output(f"read_slang {flags}--top alb_xing_props alb_xing_props.sv alb_xing.v{sync}")
--pycode-end--
prep -top alb_xing_props
# read_slang drops (* gclk *): make the harness's gclk flops step on every global step
formalff -clk2ff w:gclk %x:+[CLK] t:$dff %i

[files]
formal/common/alb_xing_props.sv
rtl/common/alb_xing.v
rtl/common/alb_sync.v
rtl/common/alb_tap_defs.vh
rtl/lbist/alb_lbist_defs.vh
rtl/mbist/alb_mbist_defs.vh
