// Status side of alb_diag: configuration checks, sticky access flags and error code, verdict,
// DIAG item read-out and the live status word (see the specification, "Errors, access flags,
// verdict" and "JTAG registers").

module alb_diag_status #(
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
    cfg_poly_c0,
    cfg_chain_len,
    cfg_klog,
    len_over,
    len_over_chain,
    check_err,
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
    wr_diag_idx,
    wr_lost_write,
    tap_reset,
    mask_full_err,
    flush_done,
    flush_fail,
    flush_phase,
    flush_chain,
    flush_code,
    chain_len_vec,
    chain_code_vec,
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
  input wire cfg_poly_c0;
  input wire [CHAIN_LEN_W-1:0] cfg_chain_len;
  input wire [KLOG_W-1:0] cfg_klog;
  input wire len_over;  // a CHAINLEN entry > L, registered
  input wire [CHAIN_IDX_W-1:0] len_over_chain;  // the lowest such chain
  output wire [ERR_W-1:0] check_err;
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
  input wire [DIAG_IDX_W-1:0] wr_diag_idx;
  input wire wr_lost_write;
  input wire tap_reset;
  input wire mask_full_err;
  input wire flush_done;
  input wire flush_fail;
  input wire flush_phase;
  input wire [CHAIN_IDX_W-1:0] flush_chain;
  input wire [ERR_W-1:0] flush_code;
  input wire [NUM_CHAINS*MEAS_LEN_W-1:0] chain_len_vec;
  input wire [NUM_CHAINS*ERR_W-1:0] chain_code_vec;
  input wire cmp_fail;
  input wire fail_final;
  input wire [CKPT_IDX_W-1:0] fail_ckpt;
  input wire [PATTERN_W-1:0] win_first;
  input wire [PATTERN_W-1:0] win_last;
  input wire final_compared;  // the final expected signature was loaded and compared
  output wire [CKPT_IDX_W-1:0] diag_ckpt_idx;
  input wire [MISR_W-1:0] diag_ckpt_sig;
  input wire diag_ckpt_valid;
  input wire [MISR_W-1:0] final_sig;
  input wire final_valid;
  output wire [STATUS_WORD_W-1:0] status_word;

  // N > CKPT_DEPTH x 2^k, evaluated wide enough for k = 15.
  localparam integer LIM_W0 = $clog2(CKPT_DEPTH + 1) + (1 << KLOG_W) - 1;
  localparam integer LIM_W = (LIM_W0 > PATTERN_W) ? LIM_W0 : PATTERN_W;
  localparam [31:0] CKPT_DEPTH_32 = CKPT_DEPTH;
  localparam [31:0] MAX_LEN_32 = MAX_CHAIN_LEN;
  localparam [31:0] NUM_CHAINS_32 = NUM_CHAINS;
  localparam [LIM_W-1:0] CKPT_DEPTH_L = CKPT_DEPTH_32[LIM_W-1:0];
  localparam [CHAIN_LEN_W-1:0] MAX_LEN_C = MAX_LEN_32[CHAIN_LEN_W-1:0];
  localparam [DIAG_NUM_W:0] NUM_CHAINS_C = NUM_CHAINS_32[DIAG_NUM_W:0];
  localparam [DIAG_NUM_W:0] CKPT_DEPTH_C = CKPT_DEPTH_32[DIAG_NUM_W:0];
  localparam integer CHAIN_ITEM_W = MEAS_LEN_W + ERR_W;
  localparam integer SIG_ITEM_W = MISR_W + 1;

  // ---------------------------------------------------------------- access flags
  reg [ACC_W-1:0] acc_reg;
  reg [ACC_W-1:0] acc_next;

  wire lost_write_in;
  wire busy_write;

  assign lost_write_in = (wr_config || wr_mask || wr_expect || wr_control || wr_diag ||
      wr_chain_len) && wr_lost_write;
  assign busy_write = (wr_config || wr_mask || wr_expect || wr_chain_len) && run_active;

  always @* begin
    acc_next = cfg_applied ? {ACC_W{1'b0}} : acc_reg;  // clear first, then this cycle's sets
    if (lost_write_in) begin
      acc_next[ACC_LOST_WRITE] = 1'b1;
    end
    if (busy_write) begin
      acc_next[ACC_WRITE_BUSY] = 1'b1;
    end
    if (mask_full_err) begin
      acc_next[ACC_MASK_FULL] = 1'b1;
    end
    if (tap_reset) begin
      acc_next[ACC_TAP_RESET] = 1'b1;
    end
  end

  // ---------------------------------------------------------------- configuration checks
  reg [ERR_W-1:0] check_err_reg;
  reg [ERR_W-1:0] check_err_next;
  reg [CHAIN_IDX_W-1:0] check_chain_reg;  // err_chain of a BAD_CHAIN_LEN from an entry

  wire [LIM_W-1:0] ckpt_limit;
  wire [LIM_W-1:0] patterns_l;
  wire len_bad;  // L itself out of range

  assign len_bad = (cfg_chain_len == {CHAIN_LEN_W{1'b0}}) || (cfg_chain_len > MAX_LEN_C);

  assign ckpt_limit = CKPT_DEPTH_L << cfg_klog;
  generate
    if (LIM_W > PATTERN_W) begin : g_pat_ext
      assign patterns_l = {{(LIM_W - PATTERN_W) {1'b0}}, cfg_patterns};
    end else begin : g_pat_same
      assign patterns_l = cfg_patterns;
    end
  endgenerate

  always @* begin
    if (cfg_patterns == {PATTERN_W{1'b0}}) begin
      check_err_next = ERR_ZERO_PATTERNS;
    end else if (len_bad || len_over) begin
      check_err_next = ERR_BAD_CHAIN_LEN;
    end else if (cfg_seed == {PRPG_W{1'b0}}) begin
      check_err_next = ERR_ZERO_SEED;
    end else if (!cfg_poly_c0) begin
      check_err_next = ERR_BAD_POLY;
    end else if (patterns_l > ckpt_limit) begin
      check_err_next = ERR_BAD_CKPT;
    end else if (acc_next != {ACC_W{1'b0}}) begin  // flags set this cycle count already
      check_err_next = ERR_ACCESS;
    end else begin
      check_err_next = ERR_NONE;
    end
  end

  // ---------------------------------------------------------------- error code, verdict
  reg [ERR_W-1:0] err_code_reg;
  reg [ERR_W-1:0] err_code_next;
  reg [CHAIN_IDX_W-1:0] err_chain_reg;
  reg [CHAIN_IDX_W-1:0] err_chain_next;
  reg err_phase_reg;
  reg err_phase_next;
  reg [VERDICT_W-1:0] verdict_reg;
  reg [VERDICT_W-1:0] verdict_next;
  reg fail_final_reg;
  reg fail_final_next;
  reg [CKPT_IDX_W-1:0] fail_ckpt_reg;
  reg [CKPT_IDX_W-1:0] fail_ckpt_next;
  reg [PATTERN_W-1:0] win_first_reg;
  reg [PATTERN_W-1:0] win_first_next;
  reg [PATTERN_W-1:0] win_last_reg;
  reg [PATTERN_W-1:0] win_last_next;

  always @* begin
    err_code_next  = err_code_reg;
    err_chain_next = err_chain_reg;
    err_phase_next = err_phase_reg;
    if (run_start || clear_cmd) begin
      err_code_next  = ERR_NONE;
      err_chain_next = {CHAIN_IDX_W{1'b0}};
      err_phase_next = ERR_PHASE_PRE;
    end
    if (err_code_next == ERR_NONE) begin  // the first recorded error wins
      if (check_fail) begin
        err_code_next = check_err_reg;
        err_chain_next = (check_err_reg == ERR_BAD_CHAIN_LEN) ? check_chain_reg :
            {CHAIN_IDX_W{1'b0}};
        err_phase_next = ERR_PHASE_PRE;
      end else if (flush_done && flush_fail) begin
        err_code_next  = flush_code;
        err_chain_next = flush_chain;
        err_phase_next = flush_phase;
      end else if (run_abort) begin
        err_code_next  = ERR_ABORTED;
        err_chain_next = {CHAIN_IDX_W{1'b0}};
        err_phase_next = ERR_PHASE_PRE;
      end
    end
  end

  always @* begin
    verdict_next = verdict_reg;
    fail_final_next = fail_final_reg;
    fail_ckpt_next = fail_ckpt_reg;
    win_first_next = win_first_reg;
    win_last_next = win_last_reg;
    if (run_start || clear_cmd) begin
      verdict_next = VERDICT_NONE;
      fail_final_next = 1'b0;
      fail_ckpt_next = {CKPT_IDX_W{1'b0}};
      win_first_next = {PATTERN_W{1'b0}};
      win_last_next = {PATTERN_W{1'b0}};
    end
    if (run_done || run_abort) begin
      if (run_abort || err_code_next != ERR_NONE) begin  // ABORT returns to IDLE without DONE
        verdict_next = VERDICT_ERROR;
      end else if (cmp_fail) begin
        verdict_next = VERDICT_FAIL;
      end else if (final_compared) begin  // checkpoints alone never give PASS
        verdict_next = VERDICT_PASS;
      end else begin
        verdict_next = VERDICT_NONE;
      end
      fail_final_next = fail_final;
      fail_ckpt_next  = fail_ckpt;
      win_first_next  = win_first;
      win_last_next   = win_last;
    end
  end

  // ---------------------------------------------------------------- DIAG item
  // The index is delayed by the checkpoint read latency (one cycle) so echo and data stay paired.
  reg  [  DIAG_IDX_W-1:0] diag_idx_reg;
  reg  [  DIAG_IDX_W-1:0] diag_idx_d1_reg;
  reg  [  DIAG_IDX_W-1:0] diag_echo_reg;
  reg  [ DIAG_DATA_W-1:0] diag_data_reg;
  reg  [ DIAG_DATA_W-1:0] diag_data_next;

  wire [DIAG_CLASS_W-1:0] item_class;
  wire [  DIAG_NUM_W-1:0] item_num;
  wire [ CHAIN_IDX_W-1:0] item_chain;
  wire [CHAIN_ITEM_W-1:0] chain_item;
  wire [  SIG_ITEM_W-1:0] ckpt_item;
  wire [  SIG_ITEM_W-1:0] final_item;

  assign item_class = diag_idx_d1_reg[DIAG_IDX_W-1-:DIAG_CLASS_W];
  assign item_num = diag_idx_d1_reg[DIAG_NUM_W-1:0];
  assign item_chain = item_num[CHAIN_IDX_W-1:0];
  assign chain_item[DITEM_LEN_LSB+:MEAS_LEN_W] = chain_len_vec[item_chain*MEAS_LEN_W+:MEAS_LEN_W];
  assign chain_item[DITEM_CODE_LSB+:ERR_W] = chain_code_vec[item_chain*ERR_W+:ERR_W];
  // The observed store is not reset: an entry this run has not written reads 0.
  assign ckpt_item = {diag_ckpt_valid, diag_ckpt_sig & {MISR_W{diag_ckpt_valid}}};
  assign final_item = {final_valid, final_sig};

  always @* begin
    diag_data_next = {DIAG_DATA_W{1'b0}};
    case (item_class)
      DIAG_CLASS_CHAIN: begin
        if ({1'b0, item_num} < NUM_CHAINS_C) begin
          diag_data_next[CHAIN_ITEM_W-1:0] = chain_item;
        end
      end
      DIAG_CLASS_CKPT: begin
        if ({1'b0, item_num} < CKPT_DEPTH_C) begin
          diag_data_next[SIG_ITEM_W-1:0] = ckpt_item;
        end
      end
      DIAG_CLASS_FINAL: begin
        diag_data_next[SIG_ITEM_W-1:0] = final_item;
      end
      default: begin
        diag_data_next = {DIAG_DATA_W{1'b0}};
      end
    endcase
  end

  assign diag_ckpt_idx = diag_idx_reg[CKPT_IDX_W-1:0];

  // ---------------------------------------------------------------- registers
  reg [STATE_W-1:0] state_reg;  // aligns state with the verdict set on run_done

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg <= {ACC_W{1'b0}};
      check_err_reg <= ERR_NONE;
      check_chain_reg <= {CHAIN_IDX_W{1'b0}};
      err_code_reg <= ERR_NONE;
      err_chain_reg <= {CHAIN_IDX_W{1'b0}};
      err_phase_reg <= ERR_PHASE_PRE;
      verdict_reg <= VERDICT_NONE;
      fail_final_reg <= 1'b0;
      fail_ckpt_reg <= {CKPT_IDX_W{1'b0}};
      win_first_reg <= {PATTERN_W{1'b0}};
      win_last_reg <= {PATTERN_W{1'b0}};
      diag_idx_reg <= {DIAG_IDX_W{1'b0}};
      diag_idx_d1_reg <= {DIAG_IDX_W{1'b0}};
      diag_echo_reg <= {DIAG_IDX_W{1'b0}};
      diag_data_reg <= {DIAG_DATA_W{1'b0}};
      state_reg <= ST_IDLE;
    end else begin
      acc_reg <= acc_next;
      check_err_reg <= check_err_next;
      check_chain_reg <= len_bad ? {CHAIN_IDX_W{1'b0}} : len_over_chain;  // L's own error: no chain
      err_code_reg <= err_code_next;
      err_chain_reg <= err_chain_next;
      err_phase_reg <= err_phase_next;
      verdict_reg <= verdict_next;
      fail_final_reg <= fail_final_next;
      fail_ckpt_reg <= fail_ckpt_next;
      win_first_reg <= win_first_next;
      win_last_reg <= win_last_next;
      if (wr_diag) begin
        diag_idx_reg <= wr_diag_idx;
      end
      diag_idx_d1_reg <= diag_idx_reg;
      diag_echo_reg <= diag_idx_d1_reg;
      diag_data_reg <= diag_data_next;
      state_reg <= state;
    end
  end

  assign check_err = check_err_reg;

  assign status_word[SW_STATE_LSB+:STATE_W] = state_reg;
  assign status_word[SW_VERDICT_LSB+:VERDICT_W] = verdict_reg;
  assign status_word[SW_ERR_CODE_LSB+:ERR_W] = err_code_reg;
  assign status_word[SW_ERR_CHAIN_LSB+:CHAIN_IDX_W] = err_chain_reg;
  assign status_word[SW_ERR_PHASE_BIT] = err_phase_reg;
  assign status_word[SW_FAIL_FINAL_BIT] = fail_final_reg;
  assign status_word[SW_FAIL_CKPT_LSB+:CKPT_IDX_W] = fail_ckpt_reg;
  assign status_word[SW_WIN_FIRST_LSB+:PATTERN_W] = win_first_reg;
  assign status_word[SW_WIN_LAST_LSB+:PATTERN_W] = win_last_reg;
  assign status_word[SW_ACCESS_LSB+:ACC_W] = acc_reg;
  assign status_word[SW_DIAG_IDX_LSB+:DIAG_IDX_W] = diag_echo_reg;
  assign status_word[SW_DIAG_DATA_LSB+:DIAG_DATA_W] = diag_data_reg;

endmodule
