// Gate-level bench of the routed alb_lbist_pad (Icarus, four-state, sky130_fd_sc_hd models):
// power-up from X, both resets, control outputs known from release on; then IDCODE and one
// passing run on chain models, with expected values from the model given as plusargs.
`timescale 1ns / 1ps

module tb_alb_netlist_x;

  localparam integer NUM_CHAINS = 4;
  localparam integer MAX_CHAIN_LEN = 64;
  localparam integer PRPG_W = 32;
  localparam integer MISR_W = 32;
  localparam integer NUM_DOMAINS = 1;
  localparam integer MASK_ENTRIES = 4;
  localparam integer CKPT_DEPTH = 8;
  localparam integer PATTERN_W = 16;

  `include "alb_lbist_defs.vh"

  localparam integer CLK_HALF_NS = 10;  // 50 MHz
  localparam integer RESET_TCKS = 4;  // TCK cycles with both resets low
  localparam integer RESET_CLKS = 12;  // clk cycles with rst_n low
  localparam integer IDLE_TCKS = 160;  // TCKs after release before any scan (400 clk cycles)
  localparam integer POLL_LIMIT = 400;  // STATUS reads before the run is declared hung

  localparam integer F_RESULT = 0;
  localparam integer F_STATE = STAT_FIELDS_LSB + SW_STATE_LSB;
  localparam integer F_VERDICT = STAT_FIELDS_LSB + SW_VERDICT_LSB;
  localparam integer F_ERR_CODE = STAT_FIELDS_LSB + SW_ERR_CODE_LSB;
  localparam integer F_FAIL_FINAL = STAT_FIELDS_LSB + SW_FAIL_FINAL_BIT;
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

  `include "alb_jtag_tasks.svh"

  // ---------------------------------------------------------------- run settings (from the model)
  integer cfg_patterns;
  integer cfg_chain_len;
  integer cfg_div;
  integer cfg_klog;
  integer cfg_settle;
  reg [63:0] cfg_seed;
  reg [63:0] cfg_poly;
  reg [63:0] exp_final_sig;
  reg [63:0] exp_idcode;
  integer exp_fail_verdict;  // verdict of the rerun against a wrong final expectation
  reg [15:0] chain_cells;

  initial begin
    integer found;
    found = $value$plusargs("patterns=%d", cfg_patterns);
    found = found & $value$plusargs("chain_len=%d", cfg_chain_len);
    found = found & $value$plusargs("div=%d", cfg_div);
    found = found & $value$plusargs("klog=%d", cfg_klog);
    found = found & $value$plusargs("settle=%d", cfg_settle);
    found = found & $value$plusargs("seed=%h", cfg_seed);
    found = found & $value$plusargs("poly=%h", cfg_poly);
    found = found & $value$plusargs("final=%h", exp_final_sig);
    found = found & $value$plusargs("idcode=%h", exp_idcode);
    found = found & $value$plusargs("fail_verdict=%d", exp_fail_verdict);
    if (found == 0) $fatal(1, "missing plusarg: see test_netlist.py");
    chain_cells = cfg_chain_len[15:0];
  end

  // ---------------------------------------------------------------- clock gate and chains
  wire gclk;
  genvar gc;

  alb_tb_icg u_icg (
      .clk (clk),
      .en  (clk_en[0]),
      .gclk(gclk)
  );

  generate
    for (gc = 0; gc < NUM_CHAINS; gc = gc + 1) begin : g_chain
      alb_tb_chain #(
          .CHAIN_INDEX(gc),
          .MAX_CELLS  (MAX_CHAIN_LEN + 40)
      ) u_chain (
          .gclk(gclk),
          .scan_en(scan_en),
          .si(chain_si[gc]),
          .length(chain_cells),
          .so(chain_so[gc])
      );
    end
  endgenerate

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_NS) clk = ~clk;
  end

  // ---------------------------------------------------------------- unknown-output monitor
  // Sampled just before every edge of either clock once both resets are released: an output
  // that is x or z there is a control output the chip would see unknown.
  logic monitor_on = 1'b0;
  integer samples = 0;
  integer unknown_samples = 0;
  integer clk_after_release = 0;
  wire [NUM_DOMAINS+NUM_CHAINS+2:0] control_outputs;
  assign control_outputs = {scan_en, clk_en, chain_si, lbist_active, tdo_en};

  task automatic sample_outputs(input [8*8-1:0] edge_name);
    begin
      samples = samples + 1;
      if ($isunknown(control_outputs)) begin
        if (unknown_samples < 8)
          $display(
              "%0t: unknown output before %0s edge: %b (scan_en clk_en chain_si lbist_active tdo_en)",
              $time,
              edge_name,
              control_outputs
          );
        unknown_samples = unknown_samples + 1;
      end
    end
  endtask

  always @(clk) begin
    if (monitor_on) begin
      #(CLK_HALF_NS - 1);
      sample_outputs("clk");
    end
  end

  always @(posedge clk) if (monitor_on) clk_after_release = clk_after_release + 1;

  always @(tck) if (monitor_on) sample_outputs("tck");

  // ---------------------------------------------------------------- JTAG access
  logic [JTAG_MAX_DR-1:0] dr_in;
  logic [JTAG_MAX_DR-1:0] dr_out;
  logic [JTAG_MAX_DR-1:0] status;
  integer errors = 0;

  task automatic check_value(input [8*32-1:0] field, input [63:0] got, input [63:0] expected);
    begin
      if (got !== expected) begin
        $display("ERROR %0s: 0x%0h, expected 0x%0h", field, got, expected);
        errors = errors + 1;
      end
    end
  endtask

  function automatic [63:0] status_field(input integer lsb, input integer width);
    status_field = status[lsb+:64] & ((64'd1 << width) - 1);
  endfunction

  task automatic select_ir(input [IR_W-1:0] ir);
    bit [4:0] captured;
    begin
      jtag_ir_scan(ir, captured);
      check_value("IR capture", {59'd0, captured}, {59'd0, IR_CAPTURE});
    end
  endtask

  task automatic read_status;
    begin
      select_ir(IR_STATUS);
      dr_in = 0;
      jtag_dr_scan(STAT_LEN, dr_in, dr_out);
      status = dr_out;
    end
  endtask

  // A write scan captures the result of the previous update; STATUS then shows this one's.
  task automatic write_dr(input [8*32-1:0] reg_name, input [IR_W-1:0] ir, input integer len);
    begin
      select_ir(ir);
      jtag_dr_scan(len, dr_in, dr_out);
      check_value({reg_name, " capture"}, {62'd0, dr_out[F_RESULT+:RESULT_W]}, {62'd0, RES_OK});
      read_status;
      check_value({reg_name, " result"}, {62'd0, status[F_RESULT+:RESULT_W]}, {62'd0, RES_OK});
    end
  endtask

  task automatic write_expect_final(input [63:0] signature);
    begin
      dr_in = 0;
      dr_in[EXP_FINAL_BIT] = 1'b1;
      dr_in[EXP_SIG_LSB+:MISR_W] = signature[MISR_W-1:0];
      write_dr("EXPECT", IR_EXPECT, EXP_LEN);
    end
  endtask

  task automatic run_to_done;
    integer polls;
    begin
      dr_in = 0;
      dr_in[CTL_RUN_BIT] = 1'b1;
      write_dr("CONTROL", IR_CONTROL, CTL_LEN);
      polls = 0;
      read_status;
      while (status[F_STATE+:STATE_W] != ST_DONE && polls < POLL_LIMIT) begin
        read_status;
        polls = polls + 1;
      end
      if (polls == POLL_LIMIT) $fatal(1, "run not DONE after %0d STATUS reads", polls);
    end
  endtask

  // Observed final signature through DIAG; the echo says when the item has arrived.
  task automatic read_final_signature(output [63:0] signature, output valid);
    integer tries;
    reg [DIAG_IDX_W-1:0] index;
    begin
      index = {DIAG_CLASS_FINAL, {DIAG_NUM_W{1'b0}}};
      select_ir(IR_DIAG);
      dr_in = 0;
      dr_in[DIAG_INDEX_LSB+:DIAG_IDX_W] = index;
      jtag_dr_scan(DIAG_LEN, dr_in, dr_out);
      tries = 0;
      jtag_dr_scan(DIAG_LEN, dr_in, dr_out);
      while (dr_out[DIAG_ECHO_LSB+:DIAG_IDX_W] !== index && tries < 32) begin
        jtag_dr_scan(DIAG_LEN, dr_in, dr_out);
        tries = tries + 1;
      end
      check_value("DIAG echo", {56'd0, dr_out[DIAG_ECHO_LSB+:DIAG_IDX_W]}, {56'd0, index});
      signature = 64'd0;
      signature[MISR_W-1:0] = dr_out[DIAG_DATA_LSB+:MISR_W];
      valid = dr_out[DIAG_DATA_LSB+DITEM_VALID_BIT];
    end
  endtask

  // ---------------------------------------------------------------- test sequence
  reg [63:0] observed;
  reg observed_valid;
  bit tdo_bit;
  integer verdict;

  initial begin
    // Power-up: every flop of the netlist is x; both resets low while both clocks run.
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    rst_n = 1'b0;
    trst_n = 1'b0;
    repeat (RESET_TCKS) jtag_clock(1'b1, 1'b0, tdo_bit);
    repeat (RESET_CLKS) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    #5;  // TCK low, between its edges
    trst_n = 1'b1;
    jtag_state = JTAG_TLR;
    monitor_on = 1'b1;
    repeat (IDLE_TCKS) jtag_clock(1'b1, 1'b0, tdo_bit);  // TMS high: the TAP stays in TLR
    $display("XCHECK clk_cycles %0d samples %0d unknown %0d", clk_after_release, samples,
             unknown_samples);

    // IDCODE: selected in Test-Logic-Reset, then again by an IR scan.
    jtag_goto(JTAG_RTI);
    dr_in = 0;
    jtag_dr_scan(IDCODE_LEN, dr_in, dr_out);
    check_value("IDCODE after TLR", {32'd0, dr_out[IDCODE_LEN-1:0]}, exp_idcode);
    select_ir(IR_IDCODE);
    jtag_dr_scan(IDCODE_LEN, dr_in, dr_out);
    check_value("IDCODE", {32'd0, dr_out[IDCODE_LEN-1:0]}, exp_idcode);
    $display("IDCODE %08h", dr_out[IDCODE_LEN-1:0]);

    // CONFIG (clears the TAP_RESET flag of the power-up), EXPECT final, RUN.
    dr_in = 0;
    dr_in[CFG_PATTERNS_LSB+:PATTERN_W] = cfg_patterns[PATTERN_W-1:0];
    dr_in[CFG_SEED_LSB+:PRPG_W] = cfg_seed[PRPG_W-1:0];
    dr_in[CFG_POLY_LSB+:PRPG_W] = cfg_poly[PRPG_W-1:0];
    dr_in[CFG_CHAIN_LEN_LSB+:CHAIN_LEN_W] = cfg_chain_len[CHAIN_LEN_W-1:0];
    dr_in[CFG_DIV_LSB+:DIV_W] = cfg_div[DIV_W-1:0];
    dr_in[CFG_KLOG_LSB+:KLOG_W] = cfg_klog[KLOG_W-1:0];
    dr_in[CFG_SETTLE_LSB+:SETTLE_W] = cfg_settle[SETTLE_W-1:0];
    write_dr("CONFIG", IR_CONFIG, CFG_LEN);
    write_expect_final(exp_final_sig);
    run_to_done;
    verdict = status_field(F_VERDICT, VERDICT_W);
    check_value("verdict", status_field(F_VERDICT, VERDICT_W), VERDICT_PASS);
    check_value("err_code", status_field(F_ERR_CODE, ERR_W), ERR_NONE);
    check_value("access", status_field(F_ACCESS, ACC_W), 64'd0);
    check_value("progress", status_field(F_PROGRESS, PATTERN_W), cfg_patterns);
    read_final_signature(observed, observed_valid);
    check_value("final valid", {63'd0, observed_valid}, 64'd1);
    check_value("final signature", observed, exp_final_sig);
    $display("RUN verdict %0d signature %08h", verdict, observed[MISR_W-1:0]);

    // The same run against a wrong final expectation: the compare is live in the netlist.
    write_expect_final(exp_final_sig ^ 64'd1);
    run_to_done;
    check_value("verdict, wrong expectation", status_field(F_VERDICT, VERDICT_W), exp_fail_verdict);
    check_value("fail_final", status_field(F_FAIL_FINAL, 1), 64'd1);
    $display("RERUN verdict %0d", status_field(F_VERDICT, VERDICT_W));

    $display("XCHECK_END clk_cycles %0d samples %0d unknown %0d", clk_after_release, samples,
             unknown_samples);
    if (unknown_samples != 0) errors = errors + 1;
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
