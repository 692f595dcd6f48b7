// MBIST diagnosis unit: configuration checks, access flags, verdict and errors, fail counts, the
// fail log and its drain, the REPAIR write path, STATUS and DIAG contents. Wiring of its parts.

module alb_mbist_diag #(
    parameter integer NUM_MEMS = 4,
    parameter integer ADDR_W = 12,
    parameter integer DATA_W = 32,
    parameter integer ROW_W = 9,
    parameter integer SPARE_ROWS_MAX = 2,
    parameter integer SPARE_IOS_MAX = 1,
    parameter integer USER_ELEMENTS = 16,
    parameter integer FAIL_LOG_DEPTH = 16,
    parameter [8*NUM_MEMS-1:0] MEM_ADDR_W = {8'd8, 8'd10, 8'd12, 8'd12},
    parameter [8*NUM_MEMS-1:0] MEM_DATA_W = {8'd16, 8'd32, 8'd32, 8'd32},
    parameter [8*NUM_MEMS-1:0] MEM_MUX_LOG2 = {8'd2, 8'd2, 8'd3, 8'd3},
    parameter [8*NUM_MEMS-1:0] MEM_SPARE_ROWS = {8'd0, 8'd1, 8'd2, 8'd2},
    parameter [8*NUM_MEMS-1:0] MEM_SPARE_IOS = {8'd0, 8'd1, 8'd1, 8'd1}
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
    fail_valid,
    fail_pass,
    fifo_drop,
    fifo_valid,
    fifo_rec,
    fifo_pop,
    first_valid,
    first_rec,
    rep_reg,
    unverified,
    rep_wr,
    rep_word,
    fuse_err,
    log_busy,
    status_word,
    status_run
);

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  localparam integer USER_LEN_W = USER_IDX_W + 1;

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
  input wire user_bad;
  output wire [ERR_W-1:0] check_code;
  input wire [STATE_W-1:0] state;
  input wire pass;
  input wire run_start;
  input wire check_fail;
  input wire run_done;
  input wire run_abort;
  input wire run_source;
  input wire [NUM_TGT-1:0] wr_strobe;
  input wire [PAYLOAD_W-1:0] wr_payload;
  input wire wr_lost_write;
  input wire tap_reset;
  input wire [NUM_MEMS-1:0] fail_valid;
  input wire [NUM_MEMS-1:0] fail_pass;
  input wire [NUM_MEMS-1:0] fifo_drop;
  input wire [NUM_MEMS-1:0] fifo_valid;
  input wire [NUM_MEMS*FREC_W-1:0] fifo_rec;
  output wire [NUM_MEMS-1:0] fifo_pop;
  input wire [2*NUM_MEMS-1:0] first_valid;  // SRAM n, pass p at bit 2n + p
  input wire [2*NUM_MEMS*FREC_W-1:0] first_rec;
  input wire [NUM_MEMS*RWORD_W-1:0] rep_reg;
  input wire [NUM_MEMS-1:0] unverified;
  output wire [NUM_MEMS-1:0] rep_wr;
  output wire [RWORD_W-1:0] rep_word;
  input wire fuse_err;
  output wire log_busy;
  output wire [STATUS_WORD_W-1:0] status_word;
  output wire status_run;

  wire rep_bad;
  wire [RUN_CNT_W-1:0] run_count;
  wire [NUM_MEMS*DCNT_W-1:0] fail_counts;
  wire [LOG_CNT_W-1:0] log_level;
  wire log_ovf;
  wire [DIAG_IDX_W-1:0] diag_echo;
  wire [DITEM_W-1:0] diag_data;
  wire [MEM_IDX_W-1:0] rep_echo;
  wire [RWORD_W-1:0] rep_show;
  wire rep_show_unverified;

  alb_mbist_diag_status #(
      .NUM_MEMS(NUM_MEMS),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ROW_W(ROW_W),
      .SPARE_ROWS_MAX(SPARE_ROWS_MAX),
      .SPARE_IOS_MAX(SPARE_IOS_MAX),
      .USER_ELEMENTS(USER_ELEMENTS),
      .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH),
      .MEM_DATA_W(MEM_DATA_W)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_algo(cfg_algo),
      .cfg_mem_en(cfg_mem_en),
      .cfg_bg(cfg_bg),
      .cfg_bg_set(cfg_bg_set),
      .cfg_pause(cfg_pause),
      .cfg_mode(cfg_mode),
      .cfg_log_all(cfg_log_all),
      .cfg_applied(cfg_applied),
      .user_len(user_len),
      .user_bad(user_bad),
      .check_code(check_code),
      .state(state),
      .pass(pass),
      .run_start(run_start),
      .check_fail(check_fail),
      .run_done(run_done),
      .run_abort(run_abort),
      .run_source(run_source),
      .wr_strobe(wr_strobe),
      .wr_payload(wr_payload),
      .wr_lost_write(wr_lost_write),
      .tap_reset(tap_reset),
      .rep_bad(rep_bad),
      .fail_valid(fail_valid),
      .fail_pass(fail_pass),
      .unverified(unverified),
      .fuse_err(fuse_err),
      .run_count(run_count),
      .fail_counts(fail_counts),
      .log_level(log_level),
      .log_ovf(log_ovf),
      .diag_echo(diag_echo),
      .diag_data(diag_data),
      .rep_echo(rep_echo),
      .rep_show(rep_show),
      .rep_show_unverified(rep_show_unverified),
      .status_word(status_word),
      .status_run(status_run)
  );

  alb_mbist_diag_log #(
      .NUM_MEMS(NUM_MEMS),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ROW_W(ROW_W),
      .SPARE_ROWS_MAX(SPARE_ROWS_MAX),
      .SPARE_IOS_MAX(SPARE_IOS_MAX),
      .USER_ELEMENTS(USER_ELEMENTS),
      .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .state(state),
      .run_start(run_start),
      .cfg_log_all(cfg_log_all),
      .run_count(run_count),
      .wr_diag(wr_strobe[TGT_DIAG]),
      .wr_payload(wr_payload),
      .fifo_valid(fifo_valid),
      .fifo_rec(fifo_rec),
      .fifo_pop(fifo_pop),
      .fifo_drop(fifo_drop),
      .first_valid(first_valid),
      .first_rec(first_rec),
      .fail_counts(fail_counts),
      .log_busy(log_busy),
      .log_level(log_level),
      .log_ovf(log_ovf),
      .diag_echo(diag_echo),
      .diag_data(diag_data)
  );

  alb_mbist_diag_repair #(
      .NUM_MEMS(NUM_MEMS),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ROW_W(ROW_W),
      .SPARE_ROWS_MAX(SPARE_ROWS_MAX),
      .SPARE_IOS_MAX(SPARE_IOS_MAX),
      .USER_ELEMENTS(USER_ELEMENTS),
      .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH),
      .MEM_ADDR_W(MEM_ADDR_W),
      .MEM_DATA_W(MEM_DATA_W),
      .MEM_MUX_LOG2(MEM_MUX_LOG2),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_IOS(MEM_SPARE_IOS)
  ) u_repair (
      .clk(clk),
      .rst_n(rst_n),
      .state(state),
      .wr_repair(wr_strobe[TGT_REPAIR]),
      .wr_payload(wr_payload),
      .rep_reg(rep_reg),
      .unverified(unverified),
      .rep_wr(rep_wr),
      .rep_word(rep_word),
      .rep_bad(rep_bad),
      .rep_echo(rep_echo),
      .rep_show(rep_show),
      .rep_show_unverified(rep_show_unverified)
  );

endmodule
