// Top-level bench of Alphecca-LBIST: the block with behavioural chains (or, with +fixture, the
// multiplier fixture) and clock gates, driven over JTAG from a case file (+case=<path>) whose
// expected values come from the model; the case's scenario picks the command sequence.
`timescale 1ns / 1ps

module tb_alb_top;

  // Fields of every width are compared as zero-extended 64-bit or integer values.
  /* verilator lint_off WIDTHEXPAND */

`ifdef ALB_CFG_MCU
  localparam integer NUM_CHAINS = 32;
  localparam integer MAX_CHAIN_LEN = 1024;
  localparam integer PRPG_W = 64;
  localparam integer MISR_W = 64;
  localparam integer NUM_DOMAINS = 4;
  localparam integer MASK_ENTRIES = 32;
  localparam integer CKPT_DEPTH = 16;
  localparam integer PATTERN_W = 16;
  localparam integer FX_WIDTH = 16;  // fixture: 16x16 multiplier on 32 x 12 cells
  localparam integer FX_CHAIN_LEN = 12;
  localparam bit HAS_FIXTURE = 1'b1;
`elsif ALB_CFG_PAD
  localparam integer NUM_CHAINS = 4;
  localparam integer MAX_CHAIN_LEN = 64;
  localparam integer PRPG_W = 32;
  localparam integer MISR_W = 32;
  localparam integer NUM_DOMAINS = 1;
  localparam integer MASK_ENTRIES = 4;
  localparam integer CKPT_DEPTH = 8;
  localparam integer PATTERN_W = 16;
  localparam integer FX_WIDTH = 8;  // fixture: 8x8 multiplier on 4 x 64 cells
  localparam integer FX_CHAIN_LEN = 64;
  localparam bit HAS_FIXTURE = 1'b1;
`else  // ALB_CFG_ONE: pad with a single chain
`ifndef ALB_CFG_ONE
  initial $fatal(1, "define ALB_CFG_MCU, ALB_CFG_PAD or ALB_CFG_ONE");
`endif
  localparam integer NUM_CHAINS = 1;
  localparam integer MAX_CHAIN_LEN = 64;
  localparam integer PRPG_W = 32;
  localparam integer MISR_W = 32;
  localparam integer NUM_DOMAINS = 1;
  localparam integer MASK_ENTRIES = 4;
  localparam integer CKPT_DEPTH = 8;
  localparam integer PATTERN_W = 16;
  localparam integer FX_WIDTH = 8;
  localparam integer FX_CHAIN_LEN = 64;
  localparam bit HAS_FIXTURE = 1'b0;  // the multiplier does not fit one chain
`endif
  localparam [31:0] IDCODE_VALUE = 32'h1A1B_0001;

  `include "alb_lbist_defs.vh"

  localparam integer MAX_CELLS = MAX_CHAIN_LEN + 40;  // room for chains longer than configured
  localparam integer MAX_MASKS = 2 * MASK_ENTRIES;  // a case may overfill the table
  localparam integer CLK_HALF_NS = 10;  // 50 MHz
  localparam integer STROBE_TIMEOUT = 64;  // clk edges an accepted CONTROL update may take

  // STATUS capture fields
  localparam integer F_RESULT = 0;
  localparam integer F_STATE = STAT_FIELDS_LSB + SW_STATE_LSB;
  localparam integer F_VERDICT = STAT_FIELDS_LSB + SW_VERDICT_LSB;
  localparam integer F_ERR_CODE = STAT_FIELDS_LSB + SW_ERR_CODE_LSB;
  localparam integer F_ERR_CHAIN = STAT_FIELDS_LSB + SW_ERR_CHAIN_LSB;
  localparam integer F_ERR_PHASE = STAT_FIELDS_LSB + SW_ERR_PHASE_BIT;
  localparam integer F_FAIL_FINAL = STAT_FIELDS_LSB + SW_FAIL_FINAL_BIT;
  localparam integer F_FAIL_CKPT = STAT_FIELDS_LSB + SW_FAIL_CKPT_LSB;
  localparam integer F_WIN_FIRST = STAT_FIELDS_LSB + SW_WIN_FIRST_LSB;
  localparam integer F_WIN_LAST = STAT_FIELDS_LSB + SW_WIN_LAST_LSB;
  localparam integer F_ACCESS = STAT_FIELDS_LSB + SW_ACCESS_LSB;
  localparam integer F_PROGRESS = STAT_PROGRESS_LSB;

  // ---------------------------------------------------------------- pins
  logic clk;
  logic rst_n;
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  wire tdo;
  wire tdo_en;
  wire scan_en;
  wire [NUM_DOMAINS-1:0] clk_en;
  wire [NUM_CHAINS-1:0] chain_si;
  wire [NUM_CHAINS-1:0] chain_so;
  wire lbist_active;

  `include "alb_jtag_tasks.svh"

  // ---------------------------------------------------------------- design under test
`ifdef ALB_CFG_MCU
  alb_lbist_mcu u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .scan_en(scan_en),
      .clk_en(clk_en),
      .chain_si(chain_si),
      .chain_so(chain_so),
      .lbist_active(lbist_active)
  );
  `define ALB_CORE u_dut.u_lbist
`elsif ALB_CFG_PAD
  alb_lbist_pad u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .scan_en(scan_en),
      .clk_en(clk_en),
      .chain_si(chain_si),
      .chain_so(chain_so),
      .lbist_active(lbist_active)
  );
  `define ALB_CORE u_dut.u_lbist
`else
  alb_lbist #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_W(PRPG_W),
      .MISR_W(MISR_W),
      .NUM_DOMAINS(NUM_DOMAINS),
      .MASK_ENTRIES(MASK_ENTRIES),
      .CKPT_DEPTH(CKPT_DEPTH),
      .PATTERN_W(PATTERN_W),
      .IDCODE(IDCODE_VALUE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .scan_en(scan_en),
      .clk_en(clk_en),
      .chain_si(chain_si),
      .chain_so(chain_so),
      .lbist_active(lbist_active)
  );
  `define ALB_CORE u_dut
`endif

  // Timing probes only: the sequencer's state and its CONTROL strobe. No check reads a value
  // from them; they say when to act and which cycle a measurement starts or ends.
  wire [STATE_W-1:0] probe_state = `ALB_CORE.u_seq.state;
  wire probe_wr_control = `ALB_CORE.u_seq.wr_control;
  wire [PAYLOAD_W-1:0] probe_payload = `ALB_CORE.u_seq.wr_payload;

  `include "tb_alb_top_harness.svh"
  `include "tb_alb_top_case.svh"
  `include "tb_alb_top_checks.svh"
  `include "tb_alb_top_driver.svh"
  `include "tb_alb_top_scenarios.svh"

  // ---------------------------------------------------------------- test sequence
  initial begin : test
    integer i;
    integer tck_half_ns;
    integer start_cycle;
    reg [DIAG_DATA_W-1:0] item;

    monitor_on = 1'b0;
    monitor_reset;
    current_ir = IR_IDCODE;
    rst_n = 1'b0;
    max_cycles = 0;
    read_case;
    for (i = 0; i < NUM_CHAINS; i = i + 1) chain_cells[i] = chain_cells_given[i][15:0];
    shift_div = cfg_div + 1;
    settle_cycles = cfg_settle + 1;
    pattern_period = cfg_chain_len * shift_div + 2 * settle_cycles + 2 * NUM_DOMAINS;
    run_cycles = 2 * FLUSH_SHIFTS * shift_div + (cfg_patterns + 1) * pattern_period;

    // Resets: clk reset and TRST* together, then a TMS reset with the clk side running.
    tck_half_ns = 25;
    if (case_tck_half_ns > 0) tck_half_ns = case_tck_half_ns;
    i = $value$plusargs("tck_half_ns=%d", tck_half_ns);  // a plusarg overrides the case
    if (tck_half_ns < 2 * CLK_HALF_NS) $fatal(1, "TCK must be at most f_clk / 2");
    jtag_init();
    jtag_set_half_period(tck_half_ns);
    // budget: the runs, the JTAG traffic (which scales with the TCK period), a stopped TCK
    if (max_cycles == 0)
      max_cycles = 4 * run_cycles + 8000 * tck_half_ns + tck_stop_ns / (2 * CLK_HALF_NS);
    if (scenario == "tck_stop") max_cycles = max_cycles + 2 * run_cycles + 6000;
    repeat (4) @(posedge clk);
    jtag_reset_trst(200);
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    monitor_on = 1'b1;
    jtag_reset_tms();
    current_ir = IR_IDCODE;

    // IDCODE is selected by Test-Logic-Reset.
    dr_in = 0;
    drv_dr_scan(IDCODE_LEN);
    check_value("IDCODE", {32'd0, dr_out[31:0]}, {32'd0, IDCODE_VALUE});

    read_status;
    check_value("initial result", status_field(F_RESULT, RESULT_W), RES_OK);
    // the TMS reset was seen by the clk side
    check_reset_state("at power-up", 64'd1 << ACC_TAP_RESET);

    if (scenario == "run" || scenario == "slow_progress") begin
      setup_run(RES_OK);
      run_and_check;
      if (progress_values < min_progress_values)
        $fatal(
            1,
            "%0s: %0d distinct progress readings during the run, %0d required",
            case_name,
            progress_values,
            min_progress_values
        );
      if (min_progress_values > 0)
        $display(
            "%0s: %0d distinct intermediate progress readings, last %0d",
            case_name,
            progress_values,
            last_progress
        );
    end else if (scenario == "no_config") begin
      run_without_config("at power-up", 64'd1 << ACC_TAP_RESET);
      setup_run(RES_OK);
      run_and_check;
    end else if (scenario == "stop") begin
      scenario_stop;
    end else if (scenario == "stop_done") begin
      // STOP acts only in CHECK..COMPARE: in DONE the verdict stays.
      setup_run(RES_OK);
      run_and_check;
      write_control(3'b001 << CTL_STOP_BIT, RES_OK);
      wait_cycles(100);
      read_status;
      check_outcome;
      check_pulses;
    end else if (scenario == "stop_idle") begin
      // STOP in IDLE leaves nothing behind: the next run reports its own result.
      setup_run(RES_OK);
      write_control(3'b001 << CTL_STOP_BIT, RES_OK);
      wait_cycles(100);
      read_status;
      check_value("state after STOP in IDLE", status_field(F_STATE, STATE_W), ST_IDLE);
      check_value("verdict after STOP in IDLE", status_field(F_VERDICT, VERDICT_W), VERDICT_NONE);
      check_value("err_code after STOP in IDLE", status_field(F_ERR_CODE, ERR_W), ERR_NONE);
      run_and_check;
    end else if (scenario == "clear_done") begin
      // CLEAR in DONE: IDLE, verdict NONE; signatures and progress stay readable.
      setup_run(RES_OK);
      run_and_check;
      write_control(3'b001 << CTL_CLEAR_BIT, RES_OK);
      wait_status("state after CLEAR", F_STATE, STATE_W, ST_IDLE);
      check_value("verdict after CLEAR", status_field(F_VERDICT, VERDICT_W), VERDICT_NONE);
      check_value("err_code after CLEAR", status_field(F_ERR_CODE, ERR_W), ERR_NONE);
      check_value("fail_final after CLEAR", status_field(F_FAIL_FINAL, 1), 0);
      check_value("fail_ckpt after CLEAR", status_field(F_FAIL_CKPT, CKPT_IDX_W), 0);
      check_value("win_first after CLEAR", status_field(F_WIN_FIRST, PATTERN_W), 0);
      check_value("win_last after CLEAR", status_field(F_WIN_LAST, PATTERN_W), 0);
      check_value("progress after CLEAR", status_field(F_PROGRESS, PATTERN_W), exp_progress);
      diag_read({DIAG_CLASS_FINAL, 6'd0}, item);
      check_value("final valid after CLEAR", {63'd0, item[DITEM_VALID_BIT]}, exp_final_valid);
      if (exp_final_valid != 0)
        check_value("final signature after CLEAR", {{(64 - MISR_W) {1'b0}}, item[MISR_W-1:0]},
                    exp_final_sig);
    end else if (scenario == "run_again") begin
      // RUN in DONE runs again; a changed final expectation gives the second run its own verdict.
      if (exp2_verdict < 0) $fatal(1, "%0s: run_again needs exp2_verdict", case_name);
      setup_run(RES_OK);
      run_and_check;
      write_expect_final(expect2_final_sig);
      exp_verdict = exp2_verdict;
      exp_fail_final = exp2_fail_final;
      exp_fail_ckpt = exp2_fail_ckpt;
      exp_win_first = exp2_win_first;
      exp_win_last = exp2_win_last;
      run_and_check;
    end else if (scenario == "clk_reset") begin
      scenario_clk_reset;
    end else if (scenario == "trst_shift") begin
      scenario_trst_shift;
    end else if (scenario == "tck_stop") begin
      scenario_tck_stop;
    end else if (scenario == "mask_short") begin
      scenario_short_write(IR_MASK, MASK_LEN);
    end else if (scenario == "chainlen_short") begin
      scenario_short_write(IR_CHAINLEN, CLEN_LEN);
    end else if (scenario == "chainlen_busy") begin
      scenario_chainlen_busy;
    end else if (scenario == "noisy_tms") begin
      scenario_noisy_tms;
    end else begin
      $fatal(1, "%0s: unknown scenario %0s", case_name, scenario);
    end

    if (ctl_latency_count == 0) $fatal(1, "%0s: no CONTROL latency was measured", case_name);
    $display("TARGET control_latency %0d %0d", ctl_latency_worst, CONTROL_LATENCY_MAX);
    $display("TEST PASSED %0s", case_name);
    $finish;
  end

  /* verilator lint_on WIDTHEXPAND */

endmodule
