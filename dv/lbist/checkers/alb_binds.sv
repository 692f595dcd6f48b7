// Binds the unit checkers into every instance of their units; compile with the RTL and the
// alb_*_checker.sv files of dv/common/checkers and dv/lbist/checkers to turn the assertions on.

`default_nettype none  // a renamed unit signal is an error, not a new net

bind alb_seq alb_seq_checker #(
    .NUM_CHAINS(NUM_CHAINS),
    .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
    .PRPG_W(PRPG_W),
    .MISR_W(MISR_W),
    .NUM_DOMAINS(NUM_DOMAINS),
    .MASK_ENTRIES(MASK_ENTRIES),
    .CKPT_DEPTH(CKPT_DEPTH),
    .PATTERN_W(PATTERN_W)
) u_seq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wr_config(wr_config),
    .wr_control(wr_control),
    .wr_payload(wr_payload),
    .state(state),
    .run_active(run_active),
    .run_abort(run_abort),
    .shift_pulse(shift_pulse),
    .pattern_shift(pattern_shift),
    .misr_step(misr_step),
    .scan_en(scan_en),
    .clk_en(clk_en),
    .lbist_active(lbist_active)
);

bind alb_prpg alb_prpg_checker #(
    .NUM_CHAINS(NUM_CHAINS),
    .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
    .PRPG_W(PRPG_W),
    .MISR_W(MISR_W),
    .NUM_DOMAINS(NUM_DOMAINS),
    .MASK_ENTRIES(MASK_ENTRIES),
    .CKPT_DEPTH(CKPT_DEPTH),
    .PATTERN_W(PATTERN_W)
) u_prpg_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_seed(cfg_seed),
    .cfg_poly(cfg_poly),
    .prpg_load(prpg_load),
    .pattern_shift(pattern_shift),
    .si_enable(si_enable),
    .si_flush(si_flush),
    .flush_bits(flush_bits),
    .chain_si(chain_si),
    .lfsr(lfsr_reg)
);

// alb_cmp's checker also reads the sequencer's run state, so it is bound where both are seen.
bind alb_lbist alb_cmp_checker #(
    .NUM_CHAINS(NUM_CHAINS),
    .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
    .PRPG_W(PRPG_W),
    .MISR_W(MISR_W),
    .NUM_DOMAINS(NUM_DOMAINS),
    .MASK_ENTRIES(MASK_ENTRIES),
    .CKPT_DEPTH(CKPT_DEPTH),
    .PATTERN_W(PATTERN_W)
) u_cmp_checker (
    .clk(clk),
    .rst_n(rst_n),
    .so_sample(so_sample),
    .misr_step(misr_step),
    .wr_mask(wr_mask),
    .wr_payload(wr_payload),
    .run_active(run_active),
    .run_start(run_start),
    .run_state(state),
    .mask_full_err(mask_full_err),
    .final_compared(final_compared),
    .mask_vec(u_cmp.mask_vec),
    .mask_count(u_cmp.u_mask.count_reg),
    .ckpt_compare(u_cmp.u_ckpt.ckpt_s2_cmp_reg)
);

bind alb_lbist alb_cover #(
    .NUM_CHAINS(NUM_CHAINS),
    .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
    .PRPG_W(PRPG_W),
    .MISR_W(MISR_W),
    .NUM_DOMAINS(NUM_DOMAINS),
    .MASK_ENTRIES(MASK_ENTRIES),
    .CKPT_DEPTH(CKPT_DEPTH),
    .PATTERN_W(PATTERN_W)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .tck(tck),
    .trst_n(trst_n),
    .tlr(tlr),
    .upd_accept(upd_accept),
    .tap_shift_dr(u_tap.state_reg == u_tap.TAP_SHIFT_DR),
    .tap_result(u_tap.result_reg),
    .busy(busy),
    .wr_control(wr_control),
    .wr_payload(wr_payload),
    .state(state),
    .check_fail(check_fail),
    .check_err(check_err),
    .err_code(u_diag.u_status.err_code_reg),
    .err_phase(u_diag.u_status.err_phase_reg),
    .verdict(u_diag.u_status.verdict_reg),
    .fail_final(fail_final),
    .misr_step(misr_step),
    .so_sample(so_sample),
    .mask_vec(u_cmp.mask_vec),
    .scan_en(scan_en),
    .clk_en(clk_en)
);

`default_nettype wire
