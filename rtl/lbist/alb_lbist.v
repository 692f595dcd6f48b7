// Alphecca-LBIST top: logic BIST controller behind an IEEE 1149.1 TAP. Wiring, with the shared DR
// length and the crossing's run flag.

module alb_lbist #(
    parameter integer NUM_CHAINS = 32,
    parameter integer MAX_CHAIN_LEN = 1024,
    parameter integer PRPG_W = 64,
    parameter integer MISR_W = 64,
    parameter integer NUM_DOMAINS = 4,
    parameter integer MASK_ENTRIES = 32,
    parameter integer CKPT_DEPTH = 16,
    parameter integer PATTERN_W = 16,
    parameter [31:0] IDCODE = 32'h1A1B_0001
) (
    input wire clk,
    input wire rst_n,
    input wire tck,
    input wire tms,
    input wire tdi,
    input wire trst_n,
    output wire tdo,
    output wire tdo_en,
    output wire scan_en,
    output wire [NUM_DOMAINS-1:0] clk_en,
    output wire [NUM_CHAINS-1:0] chain_si,
    input wire [NUM_CHAINS-1:0] chain_so,
    output wire lbist_active
);

  `include "alb_lbist_defs.vh"

  // ---------------------------------------------------------------- shared DR geometry
  function integer max_len;
    input integer a;
    input integer b;
    begin
      max_len = (a > b) ? a : b;
    end
  endfunction

  localparam integer WRITE_LEN_MAX = max_len(
      max_len(CFG_LEN, MASK_LEN), max_len(max_len(EXP_LEN, CTL_LEN), CLEN_LEN)
  );
  localparam integer READ_LEN_MAX = max_len(max_len(STAT_LEN, DIAG_LEN), IDCODE_LEN);
  localparam integer DR_W = max_len(WRITE_LEN_MAX, READ_LEN_MAX);  // the longest register
  localparam integer LEN_W = $clog2(DR_W + 1);

  // Elaboration checks on the configuration.
  generate
    if (MASK_LEN > PAYLOAD_W || EXP_LEN > PAYLOAD_W || CLEN_LEN > PAYLOAD_W ||
        DIAG_IDX_W > PAYLOAD_W) begin : g_bad_payload
      initial $error("alb_lbist: CONFIG must be the longest written register");
    end
    if (PRPG_W != 32 && PRPG_W != 64) begin : g_bad_prpg_w
      initial $error("alb_lbist: PRPG_W must be 32 or 64");
    end
    if (MISR_W != 32 && MISR_W != 64) begin : g_bad_misr_w
      initial $error("alb_lbist: MISR_W must be 32 or 64");
    end
    if ((CKPT_DEPTH & (CKPT_DEPTH - 1)) != 0 || CKPT_DEPTH > 64) begin : g_bad_ckpt
      initial $error("alb_lbist: CKPT_DEPTH must be a power of two up to 64");
    end
    if (NUM_CHAINS > 64 || NUM_CHAINS < 1) begin : g_bad_chains
      initial $error("alb_lbist: NUM_CHAINS must be 1..64 (DIAG index)");
    end
    // One window per chain at the least: any chain may carry an X source.
    if (MASK_ENTRIES < NUM_CHAINS) begin : g_bad_mask_entries
      initial $error("alb_lbist: MASK_ENTRIES must be at least NUM_CHAINS");
    end
  endgenerate

  // ---------------------------------------------------------------- TCK domain
  wire tlr;
  wire tlr_next;
  wire [IR_W-1:0] ir;
  wire [RESULT_W-1:0] result;
  wire map_hit;
  wire [LEN_W-1:0] map_len;
  wire map_writable;
  wire map_lost_on_drop;
  wire map_clears_lost;
  wire [TGT_W-1:0] map_target;
  wire [DR_W-1:0] map_capture;
  wire upd_accept;
  wire [TGT_W-1:0] upd_target;
  wire [PAYLOAD_W-1:0] upd_payload;
  wire upd_lost_write;
  wire busy;
  wire [STATUS_WORD_W-1:0] tck_status_word;
  wire [PATTERN_W-1:0] tck_progress;

  // ---------------------------------------------------------------- crossing, clk side
  wire [NUM_TGT-1:0] wr_strobe;
  wire wr_config;
  wire wr_mask;
  wire wr_expect;
  wire wr_control;
  wire wr_diag;
  wire wr_chain_len;
  wire [PAYLOAD_W-1:0] wr_payload;
  wire wr_lost_write;
  wire tap_reset;
  wire [STATUS_WORD_W-1:0] status_word;
  wire status_run;

  // ---------------------------------------------------------------- sequencer
  wire [PATTERN_W-1:0] cfg_patterns;
  wire [PRPG_W-1:0] cfg_seed;
  wire [PRPG_W-1:0] cfg_poly;
  wire [CHAIN_LEN_W-1:0] cfg_chain_len;
  wire [KLOG_W-1:0] cfg_klog;
  wire cfg_applied;
  wire [STATE_W-1:0] state;
  wire run_active;
  wire run_start;
  wire clear_cmd;
  wire check_fail;
  wire run_abort;
  wire run_done;
  wire prpg_load;
  wire pattern_shift;
  wire shift_pulse;
  wire si_enable;
  wire si_flush;
  wire flush_start;
  wire flush_phase;
  wire misr_step;
  wire misr_clear;
  wire [PATTERN_W-1:0] pat_idx;
  wire capture_start;
  wire unload_done;
  wire compare_start;
  wire [PATTERN_W-1:0] patterns_done;

  // ---------------------------------------------------------------- compactor and diagnosis
  wire [NUM_CHAINS-1:0] so_sample;
  wire [NUM_CHAINS-1:0] flush_bits;
  wire [ERR_W-1:0] check_err;
  wire flush_done;
  wire flush_fail;
  wire cmp_done;
  wire cmp_fail;
  wire fail_final;
  wire [CKPT_IDX_W-1:0] fail_ckpt;
  wire [PATTERN_W-1:0] win_first;
  wire [PATTERN_W-1:0] win_last;
  wire final_compared;
  wire mask_full_err;
  wire [CKPT_IDX_W-1:0] diag_ckpt_idx;
  wire [MISR_W-1:0] diag_ckpt_sig;
  wire diag_ckpt_valid;
  wire [MISR_W-1:0] final_sig;
  wire final_valid;

  alb_tap #(
      .DR_W(DR_W),
      .TGT_W(TGT_W),
      .PAYLOAD_W(PAYLOAD_W),
      .IDCODE(IDCODE)
  ) u_tap (
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .tlr(tlr),
      .tlr_next(tlr_next),
      .ir(ir),
      .result(result),
      .map_hit(map_hit),
      .map_len(map_len),
      .map_writable(map_writable),
      .map_lost_on_drop(map_lost_on_drop),
      .map_clears_lost(map_clears_lost),
      .map_target(map_target),
      .map_capture(map_capture),
      .upd_accept(upd_accept),
      .upd_target(upd_target),
      .upd_payload(upd_payload),
      .upd_lost_write(upd_lost_write),
      .busy(busy)
  );

  alb_lbist_regmap #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_W(PRPG_W),
      .MISR_W(MISR_W),
      .NUM_DOMAINS(NUM_DOMAINS),
      .MASK_ENTRIES(MASK_ENTRIES),
      .CKPT_DEPTH(CKPT_DEPTH),
      .PATTERN_W(PATTERN_W),
      .DR_W(DR_W)
  ) u_regmap (
      .ir(ir),
      .result(result),
      .tck_status_word(tck_status_word),
      .tck_progress(tck_progress),
      .map_hit(map_hit),
      .map_len(map_len),
      .map_writable(map_writable),
      .map_lost_on_drop(map_lost_on_drop),
      .map_clears_lost(map_clears_lost),
      .map_target(map_target),
      .map_capture(map_capture)
  );

  alb_xing #(
      .TGT_W(TGT_W),
      .NUM_TGT(NUM_TGT),
      .PAYLOAD_W(PAYLOAD_W),
      .STATUS_W(STATUS_WORD_W),
      .PROGRESS_W(PATTERN_W)
  ) u_xing (
      .tck(tck),
      .tlr(tlr),
      .tlr_next(tlr_next),
      .upd_accept(upd_accept),
      .upd_target(upd_target),
      .upd_payload(upd_payload),
      .upd_lost_write(upd_lost_write),
      .busy(busy),
      .tck_status_word(tck_status_word),
      .tck_progress(tck_progress),
      .clk(clk),
      .rst_n(rst_n),
      .wr_strobe(wr_strobe),
      .wr_payload(wr_payload),
      .wr_lost_write(wr_lost_write),
      .tap_reset(tap_reset),
      .status_word(status_word),
      .status_run(status_run),
      .progress(patterns_done)
  );

  // Write strobes by crossing target.
  assign wr_config = wr_strobe[TGT_CONFIG];
  assign wr_mask = wr_strobe[TGT_MASK];
  assign wr_expect = wr_strobe[TGT_EXPECT];
  assign wr_control = wr_strobe[TGT_CONTROL];
  assign wr_diag = wr_strobe[TGT_DIAG];
  assign wr_chain_len = wr_strobe[TGT_CHAINLEN];

  // A run is shown in these states: progress then steps by one, so the TCK side takes every
  // sample (specification, "The crossing").
  assign status_run = ((status_word[SW_STATE_LSB+:STATE_W] >= ST_CHECK) &&
      (status_word[SW_STATE_LSB+:STATE_W] <= ST_COMPARE)) ||
      (status_word[SW_STATE_LSB+:STATE_W] == ST_ABORT);

  alb_seq #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_W(PRPG_W),
      .MISR_W(MISR_W),
      .NUM_DOMAINS(NUM_DOMAINS),
      .MASK_ENTRIES(MASK_ENTRIES),
      .CKPT_DEPTH(CKPT_DEPTH),
      .PATTERN_W(PATTERN_W)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .wr_config(wr_config),
      .wr_control(wr_control),
      .wr_payload(wr_payload),
      .cfg_patterns(cfg_patterns),
      .cfg_seed(cfg_seed),
      .cfg_poly(cfg_poly),
      .cfg_chain_len(cfg_chain_len),
      .cfg_klog(cfg_klog),
      .cfg_applied(cfg_applied),
      .state(state),
      .run_active(run_active),
      .run_start(run_start),
      .clear_cmd(clear_cmd),
      .check_fail(check_fail),
      .run_abort(run_abort),
      .run_done(run_done),
      .prpg_load(prpg_load),
      .pattern_shift(pattern_shift),
      .shift_pulse(shift_pulse),
      .si_enable(si_enable),
      .si_flush(si_flush),
      .flush_start(flush_start),
      .flush_phase(flush_phase),
      .misr_step(misr_step),
      .misr_clear(misr_clear),
      .pat_idx(pat_idx),
      .capture_start(capture_start),
      .unload_done(unload_done),
      .compare_start(compare_start),
      .patterns_done(patterns_done),
      .check_err(check_err),
      .flush_done(flush_done),
      .flush_fail(flush_fail),
      .cmp_done(cmp_done),
      .scan_en(scan_en),
      .clk_en(clk_en),
      .lbist_active(lbist_active)
  );

  alb_prpg #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_W(PRPG_W),
      .MISR_W(MISR_W),
      .NUM_DOMAINS(NUM_DOMAINS),
      .MASK_ENTRIES(MASK_ENTRIES),
      .CKPT_DEPTH(CKPT_DEPTH),
      .PATTERN_W(PATTERN_W)
  ) u_prpg (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_seed(cfg_seed),
      .cfg_poly(cfg_poly),
      .prpg_load(prpg_load),
      .pattern_shift(pattern_shift),
      .si_enable(si_enable),
      .si_flush(si_flush),
      .flush_bits(flush_bits),
      .chain_si(chain_si)
  );

  alb_cmp #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_W(PRPG_W),
      .MISR_W(MISR_W),
      .NUM_DOMAINS(NUM_DOMAINS),
      .MASK_ENTRIES(MASK_ENTRIES),
      .CKPT_DEPTH(CKPT_DEPTH),
      .PATTERN_W(PATTERN_W)
  ) u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .chain_so(chain_so),
      .so_sample(so_sample),
      .wr_mask(wr_mask),
      .wr_expect(wr_expect),
      .wr_payload(wr_payload),
      .run_active(run_active),
      .cfg_applied(cfg_applied),
      .cfg_patterns(cfg_patterns),
      .cfg_klog(cfg_klog),
      .run_start(run_start),
      .run_abort(run_abort),
      .misr_clear(misr_clear),
      .misr_step(misr_step),
      .capture_start(capture_start),
      .pat_idx(pat_idx),
      .unload_done(unload_done),
      .compare_start(compare_start),
      .cmp_done(cmp_done),
      .cmp_fail(cmp_fail),
      .fail_final(fail_final),
      .fail_ckpt(fail_ckpt),
      .win_first(win_first),
      .win_last(win_last),
      .final_compared(final_compared),
      .mask_full_err(mask_full_err),
      .diag_ckpt_idx(diag_ckpt_idx),
      .diag_ckpt_sig(diag_ckpt_sig),
      .diag_ckpt_valid(diag_ckpt_valid),
      .final_sig(final_sig),
      .final_valid(final_valid)
  );

  alb_diag #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_W(PRPG_W),
      .MISR_W(MISR_W),
      .NUM_DOMAINS(NUM_DOMAINS),
      .MASK_ENTRIES(MASK_ENTRIES),
      .CKPT_DEPTH(CKPT_DEPTH),
      .PATTERN_W(PATTERN_W)
  ) u_diag (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_patterns(cfg_patterns),
      .cfg_seed(cfg_seed),
      .cfg_poly(cfg_poly),
      .cfg_chain_len(cfg_chain_len),
      .cfg_klog(cfg_klog),
      .check_err(check_err),
      .flush_start(flush_start),
      .flush_phase(flush_phase),
      .shift_pulse(shift_pulse),
      .so_sample(so_sample),
      .flush_bits(flush_bits),
      .flush_done(flush_done),
      .flush_fail(flush_fail),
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
      .wr_payload(wr_payload),
      .wr_lost_write(wr_lost_write),
      .tap_reset(tap_reset),
      .mask_full_err(mask_full_err),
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
