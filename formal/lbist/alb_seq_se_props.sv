// Proof harness of alb_seq: scan enable is low in every launch or capture pulse cycle, under
// any CONFIG write, CONTROL strobe and response of alb_diag and alb_cmp.

module alb_seq_se_props #(
    parameter integer NUM_CHAINS = 4,
    parameter integer MAX_CHAIN_LEN = 64,
    parameter integer PRPG_W = 32,
    parameter integer MISR_W = 32,
    parameter integer NUM_DOMAINS = 2,
    parameter integer MASK_ENTRIES = 4,
    parameter integer CKPT_DEPTH = 8,
    parameter integer PATTERN_W = 16
) (
    clk,
    rst_n,
    wr_config,
    wr_control,
    wr_payload,
    check_err,
    flush_done,
    flush_fail,
    cmp_done
);

  `include "alb_lbist_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire wr_config;
  input wire wr_control;
  input wire [PAYLOAD_W-1:0] wr_payload;
  input wire [ERR_W-1:0] check_err;
  input wire flush_done;
  input wire flush_fail;
  input wire cmp_done;

  localparam [NUM_DOMAINS-1:0] ALL_DOMAINS = {NUM_DOMAINS{1'b1}};

  wire [STATE_W-1:0] state;
  wire scan_en;
  wire [NUM_DOMAINS-1:0] clk_en;

  alb_seq #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_W(PRPG_W),
      .MISR_W(MISR_W),
      .NUM_DOMAINS(NUM_DOMAINS),
      .MASK_ENTRIES(MASK_ENTRIES),
      .CKPT_DEPTH(CKPT_DEPTH),
      .PATTERN_W(PATTERN_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .wr_config(wr_config),
      .wr_control(wr_control),
      .wr_payload(wr_payload),
      .cfg_patterns(),
      .cfg_seed(),
      .cfg_poly(),
      .cfg_chain_len(),
      .cfg_klog(),
      .cfg_applied(),
      .state(state),
      .run_active(),
      .run_start(),
      .clear_cmd(),
      .check_fail(),
      .run_abort(),
      .run_done(),
      .prpg_load(),
      .pattern_shift(),
      .shift_pulse(),
      .si_enable(),
      .si_flush(),
      .flush_start(),
      .flush_phase(),
      .misr_step(),
      .misr_clear(),
      .pat_idx(),
      .capture_start(),
      .unload_done(),
      .compare_start(),
      .patterns_done(),
      .check_err(check_err),
      .flush_done(flush_done),
      .flush_fail(flush_fail),
      .cmp_done(cmp_done),
      .scan_en(scan_en),
      .clk_en(clk_en),
      .lbist_active()
  );

  // Launch or capture pulse: a partial enable, or any enable in CAPTURE (with one domain a
  // launch looks like a shift pulse).
  wire lc_pulse = (clk_en != {NUM_DOMAINS{1'b0}}) &&
      ((state == ST_CAPTURE) || (clk_en != ALL_DOMAINS));

  // Checked from the first edge after a clk reset: the outputs are registered.
  reg reset_done = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_done <= 1'b1;
    end
  end

  always @* begin
    if (reset_done && lc_pulse) begin
      assert (!scan_en);
    end
  end

endmodule
