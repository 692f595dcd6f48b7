// Response compactor: falling-edge scan-out sample, X mask AND, spatial XOR into the MISR.
// The mask window table (alb_cmp_mask) and the checkpoint store and compares (alb_cmp_ckpt) sit below.

module alb_cmp #(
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
    chain_so,
    so_sample,
    wr_mask,
    wr_expect,
    wr_payload,
    run_active,
    cfg_applied,
    cfg_patterns,
    cfg_klog,
    run_start,
    run_abort,
    misr_clear,
    misr_step,
    capture_start,
    pat_idx,
    unload_done,
    compare_start,
    cmp_done,
    cmp_fail,
    fail_final,
    fail_ckpt,
    win_first,
    win_last,
    final_compared,
    mask_full_err,
    diag_ckpt_idx,
    diag_ckpt_sig,
    diag_ckpt_valid,
    final_sig,
    final_valid
);

  `include "alb_lbist_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_CHAINS-1:0] chain_so;
  output wire [NUM_CHAINS-1:0] so_sample;
  input wire wr_mask;
  input wire wr_expect;
  // Shared bundle: only the MASK and EXPECT fields are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PAYLOAD_W-1:0] wr_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire run_active;
  input wire cfg_applied;
  input wire [PATTERN_W-1:0] cfg_patterns;
  input wire [KLOG_W-1:0] cfg_klog;
  input wire run_start;
  input wire run_abort;  // STOP: compares not yet decided are dropped
  input wire misr_clear;
  input wire misr_step;
  input wire capture_start;
  input wire [PATTERN_W-1:0] pat_idx;
  input wire unload_done;
  input wire compare_start;
  output wire cmp_done;
  output wire cmp_fail;
  output wire fail_final;
  output wire [CKPT_IDX_W-1:0] fail_ckpt;
  output wire [PATTERN_W-1:0] win_first;
  output wire [PATTERN_W-1:0] win_last;
  output wire final_compared;
  output wire mask_full_err;
  input wire [CKPT_IDX_W-1:0] diag_ckpt_idx;
  output wire [MISR_W-1:0] diag_ckpt_sig;
  output wire diag_ckpt_valid;
  output wire [MISR_W-1:0] final_sig;
  output wire final_valid;

  // Chain c feeds MISR input c mod MISR_W: chains are taken in groups of MISR_W, zero padded.
  localparam integer MISR_GROUPS = (NUM_CHAINS + MISR_W - 1) / MISR_W;

  // ---------------------------------------------------------------- scan-out sample
  // Falling edge: the bit that leaves each chain at the next rising (shift) edge.
  reg [NUM_CHAINS-1:0] so_sample_reg;

  always @(negedge clk) begin
    if (!rst_n) begin
      so_sample_reg <= {NUM_CHAINS{1'b0}};
    end else begin
      so_sample_reg <= chain_so;
    end
  end

  assign so_sample = so_sample_reg;

  // ---------------------------------------------------------------- X mask and spatial XOR
  wire [NUM_CHAINS-1:0] mask_vec;
  wire [NUM_CHAINS-1:0] so_masked;
  wire [MISR_GROUPS*MISR_W-1:0] so_padded;
  wire [MISR_W-1:0] misr_in;

  assign so_masked = so_sample_reg & ~mask_vec;  // X & 0 = 0: a masked X never enters

  genvar b;
  genvar i;
  genvar g;
  generate
    for (b = 0; b < MISR_GROUPS * MISR_W; b = b + 1) begin : g_pad
      if (b < NUM_CHAINS) begin : g_chain
        assign so_padded[b] = so_masked[b];
      end else begin : g_none
        assign so_padded[b] = 1'b0;
      end
    end
    for (i = 0; i < MISR_W; i = i + 1) begin : g_misr_in
      wire [MISR_GROUPS-1:0] column;
      for (g = 0; g < MISR_GROUPS; g = g + 1) begin : g_group
        assign column[g] = so_padded[g*MISR_W+i];
      end
      assign misr_in[i] = ^column;
    end
  endgenerate

  // ---------------------------------------------------------------- MISR (Galois, multiply by x)
  reg [MISR_W-1:0] misr_reg;
  reg [MISR_W-1:0] misr_next;

  always @(*) begin
    misr_next = misr_reg;
    if (run_start || misr_clear) begin
      misr_next = {MISR_W{1'b0}};
    end else if (misr_step) begin
      misr_next = {misr_reg[MISR_W-2:0], 1'b0} ^ ({MISR_W{misr_reg[MISR_W-1]}} & MISR_POLY) ^
          misr_in;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      misr_reg <= {MISR_W{1'b0}};
    end else begin
      misr_reg <= misr_next;
    end
  end

  // ---------------------------------------------------------------- sub-blocks
  alb_cmp_mask #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_W(PRPG_W),
      .MISR_W(MISR_W),
      .NUM_DOMAINS(NUM_DOMAINS),
      .MASK_ENTRIES(MASK_ENTRIES),
      .CKPT_DEPTH(CKPT_DEPTH),
      .PATTERN_W(PATTERN_W)
  ) u_mask (
      .clk(clk),
      .rst_n(rst_n),
      .wr_mask(wr_mask),
      .mask_payload(wr_payload[MASK_LEN-1:0]),
      .run_active(run_active),
      .cfg_applied(cfg_applied),
      .capture_start(capture_start),
      .pat_idx(pat_idx),
      .mask_vec(mask_vec),
      .mask_full_err(mask_full_err)
  );

  alb_cmp_ckpt #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_W(PRPG_W),
      .MISR_W(MISR_W),
      .NUM_DOMAINS(NUM_DOMAINS),
      .MASK_ENTRIES(MASK_ENTRIES),
      .CKPT_DEPTH(CKPT_DEPTH),
      .PATTERN_W(PATTERN_W)
  ) u_ckpt (
      .clk(clk),
      .rst_n(rst_n),
      .wr_expect(wr_expect),
      .exp_payload(wr_payload[EXP_LEN-1:0]),
      .run_active(run_active),
      .cfg_applied(cfg_applied),
      .cfg_patterns(cfg_patterns),
      .cfg_klog(cfg_klog),
      .run_start(run_start),
      .run_abort(run_abort),
      .unload_done(unload_done),
      .pat_idx(pat_idx),
      .compare_start(compare_start),
      .misr(misr_reg),
      .cmp_done(cmp_done),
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
      .final_valid(final_valid)
  );

endmodule
