// Chain integrity and diagnosis unit: flush test of every chain, configuration checks, sticky
// errors and access flags, verdict, STATUS and DIAG contents. Wiring of its three sub-blocks.

module alb_diag #(
    parameter integer NUM_CHAINS = 32,
    parameter integer MAX_CHAIN_LEN = 1024,
    parameter integer PRPG_W = 64,
    parameter integer MISR_W = 64,
    parameter integer NUM_DOMAINS = 4,
    parameter integer MASK_ENTRIES = 32,
    parameter integer CKPT_DEPTH = 16,
    parameter integer PATTERN_W = 16
) (
    clk,
    rst_n,
    cfg_patterns,
    cfg_seed,
    cfg_poly,
    cfg_chain_len,
    cfg_klog,
    check_err,
    flush_start,
    flush_phase,
    shift_pulse,
    so_sample,
    flush_bits,
    flush_done,
    flush_fail,
    state,
    run_start,
    clear_cmd,
    check_fail,
    run_abort,
    run_done,
    run_active,
    cfg_applied,
    wr_config,
    wr_mask,
    wr_expect,
    wr_control,
    wr_diag,
    wr_chain_len,
    wr_payload,
    wr_lost_write,
    tap_reset,
    mask_full_err,
    cmp_fail,
    fail_final,
    fail_ckpt,
    win_first,
    win_last,
    final_compared,
    diag_ckpt_idx,
    diag_ckpt_sig,
    diag_ckpt_valid,
    final_sig,
    final_valid,
    status_word
);

  `include "alb_lbist_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [PATTERN_W-1:0] cfg_patterns;
  input wire [PRPG_W-1:0] cfg_seed;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PRPG_W-1:0] cfg_poly;  // only c0 is checked here
  input wire [PAYLOAD_W-1:0] wr_payload;  // only the DIAG and CHAINLEN fields are read here
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CHAIN_LEN_W-1:0] cfg_chain_len;
  input wire [KLOG_W-1:0] cfg_klog;
  output wire [ERR_W-1:0] check_err;
  input wire flush_start;
  input wire flush_phase;
  input wire shift_pulse;
  input wire [NUM_CHAINS-1:0] so_sample;
  output wire [NUM_CHAINS-1:0] flush_bits;
  output wire flush_done;
  output wire flush_fail;
  input wire [STATE_W-1:0] state;
  input wire run_start;
  input wire clear_cmd;
  input wire check_fail;
  input wire run_abort;
  input wire run_done;
  input wire run_active;
  input wire cfg_applied;
  input wire wr_config;
  input wire wr_mask;
  input wire wr_expect;
  input wire wr_control;
  input wire wr_diag;
  input wire wr_chain_len;
  input wire wr_lost_write;
  input wire tap_reset;
  input wire mask_full_err;
  input wire cmp_fail;
  input wire fail_final;
  input wire [CKPT_IDX_W-1:0] fail_ckpt;
  input wire [PATTERN_W-1:0] win_first;
  input wire [PATTERN_W-1:0] win_last;
  input wire final_compared;
  output wire [CKPT_IDX_W-1:0] diag_ckpt_idx;
  input wire [MISR_W-1:0] diag_ckpt_sig;
  input wire diag_ckpt_valid;
  input wire [MISR_W-1:0] final_sig;
  input wire final_valid;
  output wire [STATUS_WORD_W-1:0] status_word;

  wire [CHAIN_IDX_W-1:0] flush_chain;
  wire [ERR_W-1:0] flush_code;
  wire [NUM_CHAINS*MEAS_LEN_W-1:0] chain_len_vec;
  wire [NUM_CHAINS*ERR_W-1:0] chain_code_vec;
  wire [NUM_CHAINS*CHAIN_LEN_W-1:0] exp_len_vec;
  wire len_over;
  wire [CHAIN_IDX_W-1:0] len_over_chain;

  alb_diag_len #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_W(PRPG_W),
      .MISR_W(MISR_W),
      .NUM_DOMAINS(NUM_DOMAINS),
      .MASK_ENTRIES(MASK_ENTRIES),
      .CKPT_DEPTH(CKPT_DEPTH),
      .PATTERN_W(PATTERN_W)
  ) u_len (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_chain_len(cfg_chain_len),
      .cfg_applied(cfg_applied),
      .run_active(run_active),
      .wr_chain_len(wr_chain_len),
      .wr_chain(wr_payload[CLEN_CHAIN_LSB+:CHAIN_IDX_W]),
      .wr_len(wr_payload[CLEN_LEN_LSB+:CHAIN_LEN_W]),
      .exp_len_vec(exp_len_vec),
      .len_over(len_over),
      .len_over_chain(len_over_chain)
  );

  alb_diag_flush #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_W(PRPG_W),
      .MISR_W(MISR_W),
      .NUM_DOMAINS(NUM_DOMAINS),
      .MASK_ENTRIES(MASK_ENTRIES),
      .CKPT_DEPTH(CKPT_DEPTH),
      .PATTERN_W(PATTERN_W)
  ) u_flush (
      .clk(clk),
      .rst_n(rst_n),
      .exp_len_vec(exp_len_vec),
      .flush_start(flush_start),
      .shift_pulse(shift_pulse),
      .so_sample(so_sample),
      .flush_bits(flush_bits),
      .flush_done(flush_done),
      .flush_fail(flush_fail),
      .fail_chain(flush_chain),
      .fail_code(flush_code),
      .chain_len_vec(chain_len_vec),
      .chain_code_vec(chain_code_vec)
  );

  alb_diag_status #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_W(PRPG_W),
      .MISR_W(MISR_W),
      .NUM_DOMAINS(NUM_DOMAINS),
      .MASK_ENTRIES(MASK_ENTRIES),
      .CKPT_DEPTH(CKPT_DEPTH),
      .PATTERN_W(PATTERN_W)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_patterns(cfg_patterns),
      .cfg_seed(cfg_seed),
      .cfg_poly_c0(cfg_poly[0]),
      .cfg_chain_len(cfg_chain_len),
      .cfg_klog(cfg_klog),
      .len_over(len_over),
      .len_over_chain(len_over_chain),
      .check_err(check_err),
      .state(state),
      .run_start(run_start),
      .clear_cmd(clear_cmd),
      .check_fail(check_fail),
      .run_abort(run_abort),
      .run_done(run_done),
      .run_active(run_active),
      .cfg_applied(cfg_applied),
      .wr_config(wr_config),
      .wr_mask(wr_mask),
      .wr_expect(wr_expect),
      .wr_control(wr_control),
      .wr_diag(wr_diag),
      .wr_chain_len(wr_chain_len),
      .wr_diag_idx(wr_payload[DIAG_INDEX_LSB+:DIAG_IDX_W]),
      .wr_lost_write(wr_lost_write),
      .tap_reset(tap_reset),
      .mask_full_err(mask_full_err),
      .flush_done(flush_done),
      .flush_fail(flush_fail),
      .flush_phase(flush_phase),
      .flush_chain(flush_chain),
      .flush_code(flush_code),
      .chain_len_vec(chain_len_vec),
      .chain_code_vec(chain_code_vec),
      .cmp_fail(cmp_fail),
      .fail_final(fail_final),
      .fail_ckpt(fail_ckpt),
      .win_first(win_first),
      .win_last(win_last),
      .final_compared(final_compared),
      .diag_ckpt_idx(diag_ckpt_idx),
      .diag_ckpt_sig(diag_ckpt_sig),
      .diag_ckpt_valid(diag_ckpt_valid),
      .final_sig(final_sig),
      .final_valid(final_valid),
      .status_word(status_word)
  );

endmodule
