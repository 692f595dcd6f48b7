# alb_mbist_seq abort bound. CONFIG and CONTROL strobes, check_code, the algorithm store's
# elements, credit returns and the busy inputs are free, so a STOP strobe can hit every state,
# element, pause and stall of a run. A harness counter starts at the strobe (STOP in CHECK..VERIFY
# and DRAIN). Checked: from the cycle after the strobe op_valid and every test_en are low, op_cancel
# is high until IDLE, IDLE comes before the counter reaches ABORT_CYCLES_MAX (8) and mbist_active
# is low there. pad sizes; unbounded (abc pdr). Run from the repository root.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top alb_mbist_abort_props alb_mbist_abort_props.sv alb_mbist_seq.v
prep -top alb_mbist_abort_props

[files]
formal/mbist/alb_mbist_abort_props.sv
rtl/mbist/alb_mbist_seq.v
rtl/mbist/alb_mbist_defs.vh
rtl/common/alb_tap_defs.vh
