// Checkpoint and final signature handling: observed and expected checkpoint stores (alb_ram),
// the final expected register, the pipelined compares and the failing window.

module alb_cmp_ckpt #(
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
    wr_expect,
    exp_payload,
    run_active,
    cfg_applied,
    cfg_patterns,
    cfg_klog,
    run_start,
    run_abort,
    unload_done,
    pat_idx,
    compare_start,
    misr,
    cmp_done,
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
    final_valid
);

  `include "alb_lbist_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire wr_expect;
  input wire [EXP_LEN-1:0] exp_payload;
  input wire run_active;
  input wire cfg_applied;
  input wire [PATTERN_W-1:0] cfg_patterns;
  input wire [KLOG_W-1:0] cfg_klog;
  input wire run_start;
  input wire run_abort;
  input wire unload_done;
  input wire [PATTERN_W-1:0] pat_idx;
  input wire compare_start;
  input wire [MISR_W-1:0] misr;
  output wire cmp_done;
  output wire cmp_fail;
  output wire fail_final;
  output wire [CKPT_IDX_W-1:0] fail_ckpt;
  output wire [PATTERN_W-1:0] win_first;
  output wire [PATTERN_W-1:0] win_last;
  output wire final_compared;
  input wire [CKPT_IDX_W-1:0] diag_ckpt_idx;
  output wire [MISR_W-1:0] diag_ckpt_sig;
  output wire diag_ckpt_valid;
  output wire [MISR_W-1:0] final_sig;
  output wire final_valid;

  localparam integer PNUM_W = PATTERN_W + 1;  // p + 1 reaches 2^PATTERN_W
  localparam integer CNUM_W = CKPT_IDX_W + 1;  // j + 1 reaches CKPT_DEPTH
  localparam [PNUM_W-1:0] PNUM_ONE = 1;
  localparam [31:0] DEPTH_32 = CKPT_DEPTH;
  localparam [PNUM_W-1:0] PNUM_DEPTH = DEPTH_32[PNUM_W-1:0];
  localparam [CNUM_W-1:0] CNUM_ONE = 1;
  localparam [PATTERN_W-1:0] PAT_ONE = 1;

  // ---------------------------------------------------------------- expected store
  wire exp_write;
  wire exp_is_final;
  wire [CKPT_IDX_W-1:0] exp_index;
  wire [MISR_W-1:0] exp_sig;
  wire exp_ram_write;

  assign exp_write = wr_expect && !run_active;
  assign exp_is_final = exp_payload[EXP_FINAL_BIT];
  assign exp_index = exp_payload[EXP_INDEX_LSB+:CKPT_IDX_W];
  assign exp_sig = exp_payload[EXP_SIG_LSB+:MISR_W];
  assign exp_ram_write = exp_write && !exp_is_final;

  reg [CKPT_DEPTH-1:0] exp_valid_reg;
  reg [CKPT_DEPTH-1:0] exp_valid_next;
  reg final_exp_valid_reg;
  reg final_exp_valid_next;
  reg [MISR_W-1:0] final_exp_reg;
  reg [MISR_W-1:0] final_exp_next;

  always @(*) begin
    exp_valid_next = exp_valid_reg;
    final_exp_valid_next = final_exp_valid_reg;
    final_exp_next = final_exp_reg;
    if (cfg_applied) begin
      exp_valid_next = {CKPT_DEPTH{1'b0}};
      final_exp_valid_next = 1'b0;
    end else if (exp_write) begin
      if (exp_is_final) begin
        final_exp_valid_next = 1'b1;
        final_exp_next = exp_sig;
      end else begin
        exp_valid_next[exp_index] = 1'b1;
      end
    end
  end


  // ---------------------------------------------------------------- checkpoint pipeline
  // Stage 0 (unload_done): is p = pat_idx a checkpoint, and which j.
  // Stage 1: write observed RAM[j], read expected RAM[j].
  // Stage 2: compare register.  Stage 3: decision.  The MISR holds through stage 3.
  wire [PNUM_W-1:0] pat_num;
  wire [PNUM_W-1:0] interval_low;
  wire [PNUM_W-1:0] ckpt_num;
  wire [PNUM_W-1:0] ckpt_j;
  wire ckpt_hit;

  assign pat_num = {1'b0, pat_idx} + PNUM_ONE;
  assign interval_low = ~({PNUM_W{1'b1}} << cfg_klog);  // low k bits set
  assign ckpt_num = pat_num >> cfg_klog;
  assign ckpt_j = ckpt_num - PNUM_ONE;
  // CHECK refuses N > CKPT_DEPTH x 2^k; the range test keeps j from aliasing regardless.
  assign ckpt_hit = unload_done && ((pat_num & interval_low) == {PNUM_W{1'b0}}) &&
      (ckpt_j < PNUM_DEPTH);

  reg ckpt_s1_go_reg;
  reg [CKPT_IDX_W-1:0] ckpt_s1_idx_reg;
  reg ckpt_s2_cmp_reg;
  reg ckpt_s2_cmp_next;
  reg [CKPT_IDX_W-1:0] ckpt_s2_idx_reg;
  reg ckpt_s3_cmp_reg;
  reg [CKPT_IDX_W-1:0] ckpt_s3_idx_reg;
  reg ckpt_equal_reg;
  reg ckpt_equal_next;
  reg [CKPT_DEPTH-1:0] obs_valid_reg;
  reg [CKPT_DEPTH-1:0] obs_valid_next;
  wire [MISR_W-1:0] exp_rd_data;

  always @(*) begin
    ckpt_s2_cmp_next = ckpt_s1_go_reg && exp_valid_reg[ckpt_s1_idx_reg];
    // Four-state: an X bit makes the equality X, which the decision takes as a mismatch.
    ckpt_equal_next  = (misr == exp_rd_data);
    obs_valid_next   = obs_valid_reg;
    if (run_start) begin
      obs_valid_next = {CKPT_DEPTH{1'b0}};
    end else if (ckpt_s1_go_reg) begin
      obs_valid_next[ckpt_s1_idx_reg] = 1'b1;
    end
  end

  alb_ram #(
      .DEPTH(CKPT_DEPTH),
      .WIDTH(MISR_W)
  ) u_obs_ram (
      .clk(clk),
      .wr_en(ckpt_s1_go_reg),
      .wr_addr(ckpt_s1_idx_reg),
      .wr_data(misr),
      .rd_en(1'b1),
      .rd_addr(diag_ckpt_idx),
      .rd_data(diag_ckpt_sig)
  );

  alb_ram #(
      .DEPTH(CKPT_DEPTH),
      .WIDTH(MISR_W)
  ) u_exp_ram (
      .clk(clk),
      .wr_en(exp_ram_write),
      .wr_addr(exp_index),
      .wr_data(exp_sig),
      .rd_en(ckpt_s1_go_reg),
      .rd_addr(ckpt_s1_idx_reg),
      .rd_data(exp_rd_data)
  );

  // ---------------------------------------------------------------- final signature
  reg [MISR_W-1:0] final_sig_reg;
  reg [MISR_W-1:0] final_sig_next;
  reg final_valid_reg;
  reg final_valid_next;
  reg final_equal_reg;
  reg final_equal_next;
  reg final_decide_reg;  // decision cycle, the one after compare_start
  reg cmp_done_reg;

  always @(*) begin
    final_sig_next   = final_sig_reg;
    final_valid_next = final_valid_reg;
    final_equal_next = final_equal_reg;
    if (run_start) begin
      final_sig_next   = {MISR_W{1'b0}};
      final_valid_next = 1'b0;
    end else if (compare_start) begin
      final_sig_next   = misr;
      final_valid_next = 1'b1;
      final_equal_next = (misr == final_exp_reg);
    end
  end

  // ---------------------------------------------------------------- decisions and failing window
  reg last_match_valid_reg;
  reg last_match_valid_next;
  reg [CKPT_IDX_W-1:0] last_match_idx_reg;
  reg [CKPT_IDX_W-1:0] last_match_idx_next;
  reg cmp_fail_reg;
  reg cmp_fail_next;
  reg fail_final_reg;
  reg fail_final_next;
  reg [CKPT_IDX_W-1:0] fail_ckpt_reg;
  reg [CKPT_IDX_W-1:0] fail_ckpt_next;
  reg [PATTERN_W-1:0] win_first_reg;
  reg [PATTERN_W-1:0] win_first_next;
  reg [PATTERN_W-1:0] win_last_reg;
  reg [PATTERN_W-1:0] win_last_next;

  wire [CNUM_W-1:0] match_num;
  wire [CNUM_W-1:0] fail_num;
  wire [PATTERN_W-1:0] window_start;
  wire [PATTERN_W-1:0] ckpt_last_pattern;

  assign match_num = {1'b0, last_match_idx_reg} + CNUM_ONE;
  assign fail_num = {1'b0, ckpt_s3_idx_reg} + CNUM_ONE;
  // (m + 1) x 2^k, or 0 with no match; both fit PATTERN_W since CHECK bounds N.
  assign window_start = last_match_valid_reg ?
      ({{(PATTERN_W - CNUM_W) {1'b0}}, match_num} << cfg_klog) : {PATTERN_W{1'b0}};
  assign ckpt_last_pattern = ({{(PATTERN_W - CNUM_W) {1'b0}}, fail_num} << cfg_klog) - PAT_ONE;

  always @(*) begin
    last_match_valid_next = last_match_valid_reg;
    last_match_idx_next = last_match_idx_reg;
    cmp_fail_next = cmp_fail_reg;
    fail_final_next = fail_final_reg;
    fail_ckpt_next = fail_ckpt_reg;
    win_first_next = win_first_reg;
    win_last_next = win_last_reg;
    if (run_start) begin
      last_match_valid_next = 1'b0;
      last_match_idx_next = {CKPT_IDX_W{1'b0}};
      cmp_fail_next = 1'b0;
      fail_final_next = 1'b0;
      fail_ckpt_next = {CKPT_IDX_W{1'b0}};
      win_first_next = {PATTERN_W{1'b0}};
      win_last_next = {PATTERN_W{1'b0}};
    end else if (ckpt_s3_cmp_reg && !cmp_fail_reg && !run_abort) begin
      // Positive test first: an unknown equality falls through to the mismatch.
      if (ckpt_equal_reg) begin
        last_match_valid_next = 1'b1;
        last_match_idx_next   = ckpt_s3_idx_reg;
      end else begin
        cmp_fail_next  = 1'b1;
        fail_ckpt_next = ckpt_s3_idx_reg;
        win_first_next = window_start;
        win_last_next  = ckpt_last_pattern;
      end
    end else if (final_decide_reg && final_exp_valid_reg && !cmp_fail_reg && !run_abort) begin
      if (final_equal_reg) begin
        fail_final_next = 1'b0;
      end else begin
        cmp_fail_next   = 1'b1;
        fail_final_next = 1'b1;
        win_first_next  = window_start;
        win_last_next   = cfg_patterns - PAT_ONE;
      end
    end
  end

  // PASS needs the final expectation loaded and compared: checkpoints alone cover only the
  // patterns up to the last one reached, so they feed FAIL and the window but never PASS.
  reg final_compared_reg;
  reg final_compared_next;

  always @(*) begin
    final_compared_next = final_compared_reg;
    if (run_start) begin
      final_compared_next = 1'b0;
    end else if (final_decide_reg && final_exp_valid_reg && !run_abort) begin
      final_compared_next = 1'b1;
    end
  end

  // ---------------------------------------------------------------- registers
  reg diag_ckpt_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      exp_valid_reg <= {CKPT_DEPTH{1'b0}};
      final_exp_valid_reg <= 1'b0;
      final_exp_reg <= {MISR_W{1'b0}};
      final_compared_reg <= 1'b0;
      ckpt_s1_go_reg <= 1'b0;
      ckpt_s1_idx_reg <= {CKPT_IDX_W{1'b0}};
      ckpt_s2_cmp_reg <= 1'b0;
      ckpt_s2_idx_reg <= {CKPT_IDX_W{1'b0}};
      ckpt_s3_cmp_reg <= 1'b0;
      ckpt_s3_idx_reg <= {CKPT_IDX_W{1'b0}};
      ckpt_equal_reg <= 1'b0;
      obs_valid_reg <= {CKPT_DEPTH{1'b0}};
      final_sig_reg <= {MISR_W{1'b0}};
      final_valid_reg <= 1'b0;
      final_equal_reg <= 1'b0;
      final_decide_reg <= 1'b0;
      cmp_done_reg <= 1'b0;
      last_match_valid_reg <= 1'b0;
      last_match_idx_reg <= {CKPT_IDX_W{1'b0}};
      cmp_fail_reg <= 1'b0;
      fail_final_reg <= 1'b0;
      fail_ckpt_reg <= {CKPT_IDX_W{1'b0}};
      win_first_reg <= {PATTERN_W{1'b0}};
      win_last_reg <= {PATTERN_W{1'b0}};
      diag_ckpt_valid_reg <= 1'b0;
    end else begin
      exp_valid_reg <= exp_valid_next;
      final_exp_valid_reg <= final_exp_valid_next;
      final_exp_reg <= final_exp_next;
      final_compared_reg <= final_compared_next;
      // run_start flushes a checkpoint still in flight from an aborted run
      ckpt_s1_go_reg <= ckpt_hit && !run_start;
      ckpt_s1_idx_reg <= ckpt_j[CKPT_IDX_W-1:0];
      // a STOP drops the compares in flight: the report keeps those decided before it
      ckpt_s2_cmp_reg <= ckpt_s2_cmp_next && !run_start && !run_abort;
      ckpt_s2_idx_reg <= ckpt_s1_idx_reg;
      ckpt_s3_cmp_reg <= ckpt_s2_cmp_reg && !run_start && !run_abort;
      ckpt_s3_idx_reg <= ckpt_s2_idx_reg;
      ckpt_equal_reg <= ckpt_equal_next;
      obs_valid_reg <= obs_valid_next;
      final_sig_reg <= final_sig_next;
      final_valid_reg <= final_valid_next;
      final_equal_reg <= final_equal_next;
      final_decide_reg <= compare_start && !run_start && !run_abort;
      cmp_done_reg <= final_decide_reg;
      last_match_valid_reg <= last_match_valid_next;
      last_match_idx_reg <= last_match_idx_next;
      cmp_fail_reg <= cmp_fail_next;
      fail_final_reg <= fail_final_next;
      fail_ckpt_reg <= fail_ckpt_next;
      win_first_reg <= win_first_next;
      win_last_reg <= win_last_next;
      diag_ckpt_valid_reg <= obs_valid_reg[diag_ckpt_idx];
    end
  end

  assign cmp_done = cmp_done_reg;
  assign cmp_fail = cmp_fail_reg;
  assign fail_final = fail_final_reg;
  assign fail_ckpt = fail_ckpt_reg;
  assign win_first = win_first_reg;
  assign win_last = win_last_reg;
  assign final_compared = final_compared_reg;
  assign diag_ckpt_valid = diag_ckpt_valid_reg;
  assign final_sig = final_sig_reg;
  assign final_valid = final_valid_reg;

endmodule
