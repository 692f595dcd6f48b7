// Fault-injection bench: alb_lbist_mcu runs the coverage run over JTAG on the fixture's gate
// netlist with one stuck-at pin tied from time 0 (+fault=<n>, 0 = fault-free) and prints
// "VERDICT <n> <PASS|FAIL|ERROR|NONE> <err_code> <err_chain>".
`timescale 1ns / 1ps

module tb_alb_inject;

  localparam integer NUM_CHAINS = 32;
  localparam integer MAX_CHAIN_LEN = 1024;
  localparam integer PRPG_W = 64;
  localparam integer MISR_W = 64;
  localparam integer NUM_DOMAINS = 4;
  localparam integer MASK_ENTRIES = 32;
  localparam integer CKPT_DEPTH = 16;
  localparam integer PATTERN_W = 16;

  `include "alb_lbist_defs.vh"

  localparam integer CLK_HALF_NS = 10;  // 50 MHz; TCK stays at the task library's 20 MHz
  localparam integer CHAIN_LEN = 12;  // the mcu fixture's chains (32 x 12 cells)
  localparam [DIV_W-1:0] DIV_FIELD = 0;  // divider 1
  localparam [SETTLE_W-1:0] SETTLE_FIELD = 3;  // s = 4: the L + 16 pattern of the requirement
  localparam [31:0] IDCODE_VALUE = 32'h1A1B_0001;

  localparam integer F_RESULT = 0;
  localparam integer F_STATE = STAT_FIELDS_LSB + SW_STATE_LSB;
  localparam integer F_VERDICT = STAT_FIELDS_LSB + SW_VERDICT_LSB;
  localparam integer F_ERR_CODE = STAT_FIELDS_LSB + SW_ERR_CODE_LSB;
  localparam integer F_ERR_CHAIN = STAT_FIELDS_LSB + SW_ERR_CHAIN_LSB;
  localparam integer F_ACCESS = STAT_FIELDS_LSB + SW_ACCESS_LSB;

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
  wire [NUM_DOMAINS-1:0] gclk;
  wire [NUM_CHAINS-1:0] chain_si;
  wire [NUM_CHAINS-1:0] chain_so;
  wire lbist_active;

  `include "alb_jtag_tasks.svh"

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

  genvar gd;
  generate
    for (gd = 0; gd < NUM_DOMAINS; gd = gd + 1) begin : g_icg
      alb_tb_icg u_icg (
          .clk (clk),
          .en  (clk_en[gd]),
          .gclk(gclk[gd])
      );
    end
  endgenerate

  // The Yosys netlist of alb_fx_top (parameters fixed at synthesis), cells of alb_fx_gates.v.
  alb_fx_top u_fixture (
      .gclk(gclk),
      .scan_en(scan_en),
      .chain_si(chain_si),
      .chain_so(chain_so)
  );

  // ---------------------------------------------------------------- the fault
  integer fault_number;

`define ALB_FX u_fixture
  initial begin : inject
    if (!$value$plusargs("fault=%d", fault_number)) fault_number = 0;
    if (fault_number < 0)
      $fatal(1, "+fault=%0d: fault numbers start at 1, 0 is fault-free", fault_number);
    `include "alb_fault_forces.svh"
  end
`undef ALB_FX

  // ---------------------------------------------------------------- clock and watchdog
  integer clk_cycles;
  integer max_cycles;

  initial begin
    clk = 1'b0;
    clk_cycles = 0;
    max_cycles = 0;
    forever #(CLK_HALF_NS) clk = ~clk;
  end

  always @(posedge clk) begin
    clk_cycles = clk_cycles + 1;
    if (max_cycles > 0 && clk_cycles > max_cycles)
      $fatal(1, "fault %0d: watchdog, %0d clk cycles", fault_number, clk_cycles);
  end

  // ---------------------------------------------------------------- run parameters (+expect file)
  // Lines "patterns N", "seed H", "poly H", "klog K", "ckpt J H", "final H": the run of the
  // coverage test and the fault-free fixture's signatures, written by the test from the model.
  integer cfg_patterns;
  reg [63:0] cfg_seed;
  reg [63:0] cfg_poly;
  integer cfg_klog;
  reg ckpt_given[CKPT_DEPTH];
  reg [63:0] ckpt_sig[CKPT_DEPTH];
  reg final_given;
  reg [63:0] final_sig;

  task automatic read_expect;
    reg [8*1024-1:0] path;
    reg [8*1024-1:0] line;
    reg [8*16-1:0] key;
    reg [63:0] value;
    integer fd;
    integer n;
    integer j;
    begin
      if (!$value$plusargs("expect=%s", path)) $fatal(1, "no +expect=<path>");
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %0s", path);
      cfg_patterns = -1;
      cfg_seed = 64'd0;
      cfg_poly = 64'd0;
      cfg_klog = -1;
      final_given = 1'b0;
      final_sig = 64'd0;
      for (j = 0; j < CKPT_DEPTH; j = j + 1) begin
        ckpt_given[j] = 1'b0;
        ckpt_sig[j]   = 64'd0;
      end
      while (!$feof(
          fd
      )) begin
        line = 0;
        key = 0;
        n = $fgets(line, fd);
        if (n > 0) n = $sscanf(line, "%s", key);
        if (n <= 0) begin
          // blank line
        end else if (key == "ckpt") begin
          n = $sscanf(line, "%s %d %h", key, j, value);
          if (n != 3 || j < 0 || j >= CKPT_DEPTH) $fatal(1, "bad checkpoint line: %0s", line);
          ckpt_given[j] = 1'b1;
          ckpt_sig[j]   = value;
        end else if (key == "patterns" || key == "klog") begin
          n = $sscanf(line, "%s %d", key, j);
          if (n != 2) $fatal(1, "bad line: %0s", line);
          if (key == "patterns") cfg_patterns = j;
          else cfg_klog = j;
        end else if (key == "seed" || key == "poly" || key == "final") begin
          n = $sscanf(line, "%s %h", key, value);
          if (n != 2) $fatal(1, "bad line: %0s", line);
          if (key == "seed") cfg_seed = value;
          else if (key == "poly") cfg_poly = value;
          else begin
            final_given = 1'b1;
            final_sig   = value;
          end
        end else begin
          $fatal(1, "unknown line in %0s: %0s", path, line);
        end
      end
      $fclose(fd);
      if (cfg_patterns < 1 || cfg_klog < 0 || cfg_seed == 0 || cfg_poly == 0 || !final_given)
        $fatal(1, "%0s lacks the run or the final signature", path);
    end
  endtask

  // ---------------------------------------------------------------- JTAG access
  logic [JTAG_MAX_DR-1:0] dr_in;
  logic [JTAG_MAX_DR-1:0] dr_out;
  logic [JTAG_MAX_DR-1:0] status;
  reg [IR_W-1:0] current_ir;

  function automatic integer status_field(input integer lsb, input integer width);
    status_field = integer'(status[lsb+:32] & ((32'd1 << width) - 1));
  endfunction

  task automatic select_ir(input [IR_W-1:0] ir);
    bit [4:0] captured;
    begin
      if (ir != current_ir) begin
        jtag_ir_scan(ir, captured);
        if (captured != IR_CAPTURE)
          $fatal(1, "fault %0d: IR captured %b, expected %b", fault_number, captured, IR_CAPTURE);
        current_ir = ir;
      end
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

  // Every write must be accepted: a dropped one would turn the run into a wrong verdict.
  task automatic write_dr(input [8*16-1:0] reg_name, input [IR_W-1:0] ir, input integer len);
    integer result;
    begin
      select_ir(ir);
      jtag_dr_scan(len, dr_in, dr_out);
      read_status;
      result = status_field(F_RESULT, RESULT_W);
      if (result != RES_OK)
        $fatal(1, "fault %0d: %0s write result %0d", fault_number, reg_name, result);
    end
  endtask

  task automatic write_expect(input bit is_final, input integer index, input [63:0] signature);
    begin
      dr_in = 0;
      dr_in[EXP_FINAL_BIT] = is_final;
      dr_in[EXP_INDEX_LSB+:CKPT_IDX_W] = index[CKPT_IDX_W-1:0];
      dr_in[EXP_SIG_LSB+:MISR_W] = signature[MISR_W-1:0];
      write_dr("EXPECT", IR_EXPECT, EXP_LEN);
    end
  endtask

  // ---------------------------------------------------------------- the run
  function automatic string verdict_name(input integer verdict);
    case (verdict)
      VERDICT_NONE: verdict_name = "NONE";
      VERDICT_PASS: verdict_name = "PASS";
      VERDICT_FAIL: verdict_name = "FAIL";
      default: verdict_name = "ERROR";
    endcase
  endfunction

  initial begin : test
    integer j;
    integer run_cycles;
    integer start_cycle;
    integer polls;
    integer access;
    integer state;

    rst_n = 1'b0;
    current_ir = IR_IDCODE;
    read_expect;
    run_cycles = 2 * FLUSH_SHIFTS * (DIV_FIELD + 1) + (cfg_patterns + 1) *
        (CHAIN_LEN * (DIV_FIELD + 1) + 2 * (SETTLE_FIELD + 1) + 2 * NUM_DOMAINS);
    max_cycles = 2 * run_cycles + 100000;  // the run and the JTAG set-up around it

    // TCK runs while TRST* is low: a synchronizer that starts at 0 from random initial state
    // gives the TAP flops no negedge, and only a clock edge under reset sets them, as the
    // level-sensitive reset does in silicon.
    jtag_init();
    trst_n = 1'b0;
    repeat (4) begin
      #(jtag_half_ns * 1ns) tck = 1'b1;
      #(jtag_half_ns * 1ns) tck = 1'b0;
    end
    jtag_reset_trst(200);
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    jtag_reset_tms();
    current_ir = IR_IDCODE;
    dr_in = 0;
    jtag_dr_scan(IDCODE_LEN, dr_in, dr_out);
    if (dr_out[31:0] != IDCODE_VALUE)
      $fatal(1, "fault %0d: IDCODE 0x%h, expected 0x%h", fault_number, dr_out[31:0], IDCODE_VALUE);

    // CONFIG clears the access flags the TAP resets set, then every expectation.
    dr_in = 0;
    dr_in[CFG_PATTERNS_LSB+:PATTERN_W] = cfg_patterns[PATTERN_W-1:0];
    dr_in[CFG_SEED_LSB+:PRPG_W] = cfg_seed[PRPG_W-1:0];
    dr_in[CFG_POLY_LSB+:PRPG_W] = cfg_poly[PRPG_W-1:0];
    dr_in[CFG_CHAIN_LEN_LSB+:CHAIN_LEN_W] = CHAIN_LEN[CHAIN_LEN_W-1:0];
    dr_in[CFG_DIV_LSB+:DIV_W] = DIV_FIELD;
    dr_in[CFG_KLOG_LSB+:KLOG_W] = cfg_klog[KLOG_W-1:0];
    dr_in[CFG_SETTLE_LSB+:SETTLE_W] = SETTLE_FIELD;
    write_dr("CONFIG", IR_CONFIG, CFG_LEN);
    access = status_field(F_ACCESS, ACC_W);
    for (j = 0; j < 8 && access != 0; j = j + 1) begin  // the snapshot may lag the write
      read_status;
      access = status_field(F_ACCESS, ACC_W);
    end
    if (access != 0) $fatal(1, "fault %0d: access flags 0x%h after CONFIG", fault_number, access);
    for (j = 0; j < CKPT_DEPTH; j = j + 1) begin
      if (ckpt_given[j]) write_expect(1'b0, j, ckpt_sig[j]);
    end
    write_expect(1'b1, 0, final_sig);

    dr_in = 0;
    dr_in[CTL_RUN_BIT] = 1'b1;
    write_dr("CONTROL", IR_CONTROL, CTL_LEN);
    start_cycle = clk_cycles;

    // Poll until DONE, then once more so the snapshot holds DONE's fields.
    polls = 0;
    read_status;
    state = status_field(F_STATE, STATE_W);
    while (state != ST_DONE) begin
      if (clk_cycles - start_cycle > 2 * run_cycles + 20000)
        $fatal(1, "fault %0d: watchdog, state %0d after %0d clk cycles and %0d polls",
               fault_number, state, clk_cycles - start_cycle, polls);
      read_status;
      state = status_field(F_STATE, STATE_W);
      polls = polls + 1;
    end
    read_status;
    $display("fault %0d: DONE after %0d clk cycles, %0d polls", fault_number,
             clk_cycles - start_cycle, polls);
    $display("VERDICT %0d %0s %0d %0d", fault_number,
             verdict_name(status_field(F_VERDICT, VERDICT_W)), status_field(F_ERR_CODE, ERR_W),
             status_field(F_ERR_CHAIN, CHAIN_IDX_W));
    $finish;
  end

endmodule
