// Status side of alb_mbist_diag: configuration checks, access flags, error code and verdict,
// per-SRAM status, fail counts, run count and source, and the status word.

module alb_mbist_diag_status #(
    parameter integer NUM_MEMS = 4,
    parameter integer ADDR_W = 12,
    parameter integer DATA_W = 32,
    parameter integer ROW_W = 9,
    parameter integer SPARE_ROWS_MAX = 2,
    parameter integer SPARE_IOS_MAX = 1,
    parameter integer USER_ELEMENTS = 16,
    parameter integer FAIL_LOG_DEPTH = 16,
    parameter [8*NUM_MEMS-1:0] MEM_DATA_W = {8'd16, 8'd32, 8'd32, 8'd32}
) (
    clk,
    rst_n,
    cfg_algo,
    cfg_mem_en,
    cfg_bg,
    cfg_bg_set,
    cfg_pause,
    cfg_mode,
    cfg_log_all,
    cfg_applied,
    user_len,
    user_bad,
    check_code,
    state,
    pass,
    run_start,
    check_fail,
    run_done,
    run_abort,
    run_source,
    wr_strobe,
    wr_payload,
    wr_lost_write,
    tap_reset,
    rep_bad,
    fail_valid,
    fail_pass,
    unverified,
    fuse_err,
    run_count,
    fail_counts,
    log_level,
    log_ovf,
    diag_echo,
    diag_data,
    rep_echo,
    rep_show,
    rep_show_unverified,
    status_word,
    status_run
);

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  localparam integer USER_LEN_W = USER_IDX_W + 1;  // n = 0 .. USER_ELEMENTS, as the algorithm store
  localparam integer FAIL_SUM_W = MEM_IDX_W + 1;  // 0..NUM_MEMS fails in one cycle
  localparam [FAIL_CNT_W-1:0] FAIL_CNT_MAX = {FAIL_CNT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [ALGO_W-1:0] cfg_algo;
  input wire [NUM_MEMS-1:0] cfg_mem_en;
  input wire [BG_W-1:0] cfg_bg;
  input wire cfg_bg_set;
  input wire [PAUSE_W-1:0] cfg_pause;
  input wire [MODE_W-1:0] cfg_mode;
  input wire cfg_log_all;
  input wire cfg_applied;
  input wire [USER_LEN_W-1:0] user_len;
  input wire user_bad;  // a user pause element with p > PAUSE_MAX
  output wire [ERR_W-1:0] check_code;
  input wire [STATE_W-1:0] state;
  input wire pass;
  input wire run_start;
  input wire check_fail;
  input wire run_done;
  input wire run_abort;
  input wire run_source;  // with run_start
  input wire [NUM_TGT-1:0] wr_strobe;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PAYLOAD_W-1:0] wr_payload;  // only the CONTROL and REPAIR write bits are read here
  /* verilator lint_on UNUSEDSIGNAL */
  input wire wr_lost_write;
  input wire tap_reset;
  input wire rep_bad;  // pulse: a REPAIR write was invalid
  input wire [NUM_MEMS-1:0] fail_valid;
  input wire [NUM_MEMS-1:0] fail_pass;
  input wire [NUM_MEMS-1:0] unverified;
  input wire fuse_err;
  output wire [RUN_CNT_W-1:0] run_count;
  output wire [NUM_MEMS*DCNT_W-1:0] fail_counts;
  input wire [LOG_CNT_W-1:0] log_level;
  input wire log_ovf;
  input wire [DIAG_IDX_W-1:0] diag_echo;
  input wire [DITEM_W-1:0] diag_data;
  input wire [MEM_IDX_W-1:0] rep_echo;
  input wire [RWORD_W-1:0] rep_show;
  input wire rep_show_unverified;
  output wire [STATUS_WORD_W-1:0] status_word;
  output wire status_run;

  // ---------------------------------------------------------------- CONTROL decode
  // The seq decides on the same strobe and state, so the two agree on what a command did.
  wire [CTL_LEN-1:0] ctl_bits = wr_payload[CTL_RUN_BIT+:CTL_LEN];
  wire ctl_write = wr_strobe[TGT_CONTROL];
  wire ctl_multi = (ctl_bits & (ctl_bits - 1'b1)) != {CTL_LEN{1'b0}};  // more than one bit
  wire ctl_single = ctl_write && !ctl_multi;
  wire run_active = (state != ST_IDLE) && (state != ST_DONE);  // CHECK..ABORT
  wire clear_cmd = ctl_single && ctl_bits[CTL_CLEAR_BIT] && !run_active;

  // ---------------------------------------------------------------- access flags
  reg [ACC_W-1:0] acc_reg;
  reg [ACC_W-1:0] acc_next;

  wire busy_write = (wr_strobe[TGT_CONFIG] || wr_strobe[TGT_ALGO] ||
      (wr_strobe[TGT_REPAIR] && wr_payload[REP_WRITE_BIT])) && run_active;

  always @* begin
    acc_next = cfg_applied ? {ACC_W{1'b0}} : acc_reg;  // clear first, then this cycle's sets
    if ((|wr_strobe) && wr_lost_write) begin
      acc_next[ACC_LOST_WRITE] = 1'b1;
    end
    if (busy_write) begin
      acc_next[ACC_WRITE_BUSY] = 1'b1;
    end
    if (tap_reset) begin
      acc_next[ACC_TAP_RESET] = 1'b1;
    end
    if (ctl_single && ctl_bits[CTL_RUN_BIT] && run_active) begin
      acc_next[ACC_RUN_IGNORED] = 1'b1;
    end
    if (ctl_write && ctl_multi) begin
      acc_next[ACC_BAD_CONTROL] = 1'b1;
    end
    if (ctl_single && ctl_bits[CTL_APPLY_BIT]) begin
      acc_next[ACC_BAD_APPLY] = 1'b1;  // no analysis in this build: never a valid solution
    end
    if (rep_bad) begin
      acc_next[ACC_BAD_REPAIR] = 1'b1;
    end
  end

  // ---------------------------------------------------------------- configuration checks
  // BAD_BG: a single code past log2 of the widest enabled SRAM, i.e. past every enabled one's.
  wire [NUM_MEMS-1:0] bg_fits;
  reg [ERR_W-1:0] check_code_reg;
  reg [ERR_W-1:0] check_code_next;

  genvar g;
  generate
    for (g = 0; g < NUM_MEMS; g = g + 1) begin : g_bg_fits
      localparam integer MEM_BG_MAX = $clog2(MEM_DATA_W[8*g+:8]);
      assign bg_fits[g] = cfg_mem_en[g] && ({1'b0, cfg_bg} <= MEM_BG_MAX[BG_W:0]);
    end
  endgenerate

  // First match of the specification's list; flags set this cycle count already.
  always @* begin
    if (acc_next != {ACC_W{1'b0}}) begin
      check_code_next = ERR_ACCESS;
    end else if (cfg_mem_en == {NUM_MEMS{1'b0}}) begin
      check_code_next = ERR_NO_MEMS;
    end else if (cfg_algo > ALGO_USER) begin
      check_code_next = ERR_BAD_ALGO;
    end else if (cfg_algo == ALGO_USER && user_len == {USER_LEN_W{1'b0}}) begin
      check_code_next = ERR_EMPTY_USER;
    end else if ((cfg_algo == ALGO_RETENTION && cfg_pause > PAUSE_MAX[PAUSE_W-1:0]) ||
                 (cfg_algo == ALGO_USER && user_bad)) begin
      check_code_next = ERR_BAD_PAUSE;
    end else if (!cfg_bg_set && cfg_bg != BG_CHECKER && bg_fits == {NUM_MEMS{1'b0}}) begin
      check_code_next = ERR_BAD_BG;
    end else if (cfg_mode != MODE_TEST || cfg_log_all != LOG_FIRST) begin
      check_code_next = ERR_BAD_MODE;  // this build runs mode TEST, log mode first
    end else begin
      check_code_next = ERR_NONE;
    end
  end

  // ---------------------------------------------------------------- per-SRAM failed flags, counts
  // A fail counts toward `failed` in the pass that decides: the verify pass in REPAIR mode.
  wire decide_pass = (cfg_mode == MODE_REPAIR) ? PASS_VERIFY : PASS_TEST;

  reg [NUM_MEMS-1:0] failed_reg;
  reg [NUM_MEMS-1:0] failed_next;
  reg [NUM_MEMS*DCNT_W-1:0] count_reg;  // SRAM n: test pass, verify pass
  reg [NUM_MEMS*DCNT_W-1:0] count_next;
  reg [FAIL_CNT_W-1:0] total_reg;
  reg [FAIL_CNT_W-1:0] total_next;
  reg [FAIL_SUM_W-1:0] fail_sum;
  reg [FAIL_CNT_W:0] total_sum;
  reg [FAIL_CNT_W-1:0] count_field;
  integer n;
  integer i;
  integer j;

  always @* begin
    failed_next = (run_start || clear_cmd) ? {NUM_MEMS{1'b0}} : failed_reg;
    for (n = 0; n < NUM_MEMS; n = n + 1) begin
      if (fail_valid[n] && fail_pass[n] == decide_pass) begin
        failed_next[n] = 1'b1;
      end
    end
  end

  always @* begin
    count_next = count_reg;
    for (i = 0; i < NUM_MEMS; i = i + 1) begin
      count_field = count_reg[i*DCNT_W+DCNT_TEST_LSB+:FAIL_CNT_W];
      if (run_start) begin
        count_field = {FAIL_CNT_W{1'b0}};
      end else if (fail_valid[i] && fail_pass[i] == PASS_TEST && count_field != FAIL_CNT_MAX) begin
        count_field = count_field + 1'b1;
      end
      count_next[i*DCNT_W+DCNT_TEST_LSB+:FAIL_CNT_W] = count_field;
      count_field = count_reg[i*DCNT_W+DCNT_VERIFY_LSB+:FAIL_CNT_W];
      if (run_start) begin
        count_field = {FAIL_CNT_W{1'b0}};
      end else if (fail_valid[i] && fail_pass[i] == PASS_VERIFY &&
                   count_field != FAIL_CNT_MAX) begin
        count_field = count_field + 1'b1;
      end
      count_next[i*DCNT_W+DCNT_VERIFY_LSB+:FAIL_CNT_W] = count_field;
    end
  end

  always @* begin
    fail_sum = {FAIL_SUM_W{1'b0}};
    for (j = 0; j < NUM_MEMS; j = j + 1) begin
      fail_sum = fail_sum + {{(FAIL_SUM_W - 1) {1'b0}}, fail_valid[j]};
    end
    total_sum = {1'b0, total_reg} + {{(FAIL_CNT_W + 1 - FAIL_SUM_W) {1'b0}}, fail_sum};
    if (run_start) begin
      total_next = {FAIL_CNT_W{1'b0}};
    end else if (total_sum[FAIL_CNT_W]) begin
      total_next = FAIL_CNT_MAX;  // saturate
    end else begin
      total_next = total_sum[FAIL_CNT_W-1:0];
    end
  end

  // ---------------------------------------------------------------- error code, verdict
  reg [ERR_W-1:0] err_code_reg;
  reg [ERR_W-1:0] err_code_next;
  reg [VERDICT_W-1:0] verdict_reg;
  reg [VERDICT_W-1:0] verdict_next;

  always @* begin
    err_code_next = err_code_reg;
    if (run_start || clear_cmd) begin
      err_code_next = ERR_NONE;
    end
    if (err_code_next == ERR_NONE) begin  // the first recorded error wins
      if (check_fail) begin
        err_code_next = check_code_reg;
      end else if (run_abort) begin
        err_code_next = ERR_ABORTED;
      end
    end
  end

  always @* begin
    verdict_next = verdict_reg;
    if (run_start || clear_cmd) begin
      verdict_next = VERDICT_NONE;
    end
    if (check_fail || run_abort) begin
      verdict_next = VERDICT_ERROR;
    end else if (run_done) begin
      if (err_code_next != ERR_NONE) begin
        verdict_next = VERDICT_ERROR;
      end else if ((failed_next & cfg_mem_en) != {NUM_MEMS{1'b0}}) begin
        verdict_next = VERDICT_FAIL;
      end else begin
        verdict_next = VERDICT_PASS;
      end
    end
  end

  // ---------------------------------------------------------------- registers
  reg [RUN_CNT_W-1:0] run_count_reg;
  reg source_reg;
  reg [STATE_W-1:0] state_show_reg;  // state and pass one cycle late, beside the verdict
  reg pass_show_reg;
  reg status_run_reg;
  reg [NUM_MEMS-1:0] unverified_reg;  // copies of por_n state: follow their inputs, not reset
  reg fuse_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg <= {ACC_W{1'b0}};
      check_code_reg <= ERR_NONE;
      failed_reg <= {NUM_MEMS{1'b0}};
      count_reg <= {(NUM_MEMS * DCNT_W) {1'b0}};
      total_reg <= {FAIL_CNT_W{1'b0}};
      err_code_reg <= ERR_NONE;
      verdict_reg <= VERDICT_NONE;
      run_count_reg <= {RUN_CNT_W{1'b0}};
      source_reg <= SOURCE_TAP;
      state_show_reg <= ST_IDLE;
      pass_show_reg <= PASS_TEST;
      status_run_reg <= 1'b0;
    end else begin
      acc_reg <= acc_next;
      check_code_reg <= check_code_next;
      failed_reg <= failed_next;
      count_reg <= count_next;
      total_reg <= total_next;
      err_code_reg <= err_code_next;
      verdict_reg <= verdict_next;
      if (run_start) begin
        run_count_reg <= run_count_reg + 1'b1;
        source_reg <= run_source;
      end
      state_show_reg <= state;
      pass_show_reg  <= pass;
      status_run_reg <= run_active;  // the crossing takes every progress sample while high
    end
  end

  always @(posedge clk) begin
    unverified_reg <= unverified;
    fuse_err_reg   <= fuse_err;
  end

  // ---------------------------------------------------------------- outputs and the status word
  assign check_code = check_code_reg;
  assign run_count = run_count_reg;
  assign fail_counts = count_reg;
  assign status_run = status_run_reg;

  assign status_word[SW_STATE_LSB+:STATE_W] = state_show_reg;
  assign status_word[SW_VERDICT_LSB+:VERDICT_W] = verdict_reg;
  assign status_word[SW_ERR_CODE_LSB+:ERR_W] = err_code_reg;
  assign status_word[SW_ACCESS_LSB+:ACC_W] = acc_reg;
  assign status_word[SW_SOURCE_BIT] = source_reg;
  assign status_word[SW_RUN_CNT_LSB+:RUN_CNT_W] = run_count_reg;
  assign status_word[SW_FUSE_ERR_BIT] = fuse_err_reg;
  assign status_word[SW_PASS_BIT] = pass_show_reg;

  generate
    for (g = 0; g < NUM_MEMS; g = g + 1) begin : g_mem_status
      assign status_word[SW_MEM_LSB+g*MSTAT_W+MSTAT_FAILED_BIT] = failed_reg[g];
      // No analysis or verify pass in this build: every SRAM's repair status is NONE.
      assign status_word[SW_MEM_LSB+g*MSTAT_W+MSTAT_RSTAT_LSB+:RSTAT_W] = RS_NONE;
      assign status_word[SW_MEM_LSB+g*MSTAT_W+MSTAT_UNVERIFIED_BIT] = unverified_reg[g];
    end
  endgenerate

  assign status_word[SW_FAILS_LSB+:FAIL_CNT_W] = total_reg;
  assign status_word[SW_LOG_LEVEL_LSB+:LOG_CNT_W] = log_level;
  assign status_word[SW_LOG_OVF_BIT] = log_ovf;
  assign status_word[SW_DIAG_IDX_LSB+:DIAG_IDX_W] = diag_echo;
  assign status_word[SW_DIAG_DATA_LSB+:DITEM_W] = diag_data;
  assign status_word[SW_REP_IDX_LSB+:MEM_IDX_W] = rep_echo;
  assign status_word[SW_REP_REG_LSB+:RWORD_W] = rep_show;
  assign status_word[SW_REP_UNVERIFIED_BIT] = rep_show_unverified;

endmodule
