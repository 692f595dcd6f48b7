// The controller with one collar and the PDK's OpenRAM 512 x 32 macro behind it, run over JTAG
// in Icarus: March C- on the good macro, or with one cell the bench holds stuck after the first
// w0 (+stuck_addr, +stuck_bit, +stuck_value). Expected results come in as plusargs.
`timescale 1ns / 1ps

module tb_alb_mbist_openram;

  // One SRAM, 512 x 32, column mux 4 (128 rows, as the macro is built), no spares.
  localparam integer NUM_MEMS = 1;
  localparam integer ADDR_W = 9;
  localparam integer DATA_W = 32;
  localparam integer ROW_W = 7;
  localparam integer SPARE_ROWS_MAX = 1;
  localparam integer SPARE_IOS_MAX = 1;
  localparam integer USER_ELEMENTS = 8;
  localparam integer FAIL_LOG_DEPTH = 4;
  localparam [31:0] IDCODE_VALUE = 32'h1A1B_1001;

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  localparam integer WORDS = 1 << ADDR_W;
  localparam integer CLK_HALF_NS = 10;  // 50 MHz
  localparam integer RUN_TIMEOUT_SCANS = 400;
  localparam integer ECHO_TRIES = 32;
  localparam integer MAX_EXPECTED = 8;  // failing reads a case may name
  localparam integer MARCH_C_READS = 5 * WORDS;
  localparam integer MARCH_C_ELEMENTS = 6;
  localparam integer CONFIG_DR_LEN = (CFG_LEN > RESULT_W) ? CFG_LEN : RESULT_W;
  localparam integer CONTROL_DR_LEN = (CTL_LEN > RESULT_W) ? CTL_LEN : RESULT_W;
  localparam integer DIAG_DR_LEN = (DIAG_LEN > DIAG_UPD_LEN) ? DIAG_LEN : DIAG_UPD_LEN;
  localparam integer F_STATE = STAT_FIELDS_LSB + SW_STATE_LSB;
  localparam integer F_VERDICT = STAT_FIELDS_LSB + SW_VERDICT_LSB;
  localparam integer F_ERR = STAT_FIELDS_LSB + SW_ERR_CODE_LSB;
  localparam integer F_RUN_CNT = STAT_FIELDS_LSB + SW_RUN_CNT_LSB;
  localparam integer F_MEM0 = STAT_FIELDS_LSB + SW_MEM_LSB;
  localparam integer F_FAILS = STAT_FIELDS_LSB + SW_FAILS_LSB;
  localparam integer F_LOG_LEVEL = STAT_FIELDS_LSB + SW_LOG_LEVEL_LSB;
  localparam integer F_LOG_OVF = STAT_FIELDS_LSB + SW_LOG_OVF_BIT;

  // ---------------------------------------------------------------- pins
  logic clk = 1'b0;
  always #(CLK_HALF_NS * 1ns) clk = ~clk;
  logic rst_n = 1'b0;
  logic por_n = 1'b0;
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  wire tdo;
  wire tdo_en;
  wire mbist_active;
  wire bisr_done;
  wire bisr_pass;
  wire s_fuse_ready;
  wire fuse_err;
  wire [31:0] s_rdata;
  wire m_ce;
  wire m_we;
  wire [ADDR_W-1:0] m_addr;
  wire [31:0] m_wdata;
  wire [31:0] m_wmask;
  wire [31:0] m_rdata;
  wire m_rep_row_en;
  wire m_rep_row;
  wire m_rep_io_en;
  wire m_rep_io;

  `include "alb_jtag_tasks.svh"

  // ---------------------------------------------------------------- design under test
  alb_mbist #(
      .NUM_MEMS(NUM_MEMS),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ROW_W(ROW_W),
      .SPARE_ROWS_MAX(SPARE_ROWS_MAX),
      .SPARE_IOS_MAX(SPARE_IOS_MAX),
      .USER_ELEMENTS(USER_ELEMENTS),
      .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH),
      .IDCODE(IDCODE_VALUE),
      .MEM_ADDR_W(8'd9),
      .MEM_DATA_W(8'd32),
      .MEM_MUX_LOG2(8'd2),
      .MEM_SPARE_ROWS(8'd0),
      .MEM_SPARE_IOS(8'd0),
      .MEM_READ_LAT(8'd1)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .por_n(por_n),
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .mbist_active(mbist_active),
      .bisr_start(1'b0),
      .bisr_done(bisr_done),
      .bisr_pass(bisr_pass),
      .s_fuse_valid(1'b0),
      .s_fuse_ready(s_fuse_ready),
      .s_fuse_data({(MEM_IDX_W + RWORD_W) {1'b0}}),
      .fuse_err(fuse_err),
      .s_ce(1'b0),
      .s_we(1'b0),
      .s_addr({ADDR_W{1'b0}}),
      .s_wdata(32'd0),
      .s_wmask(32'd0),
      .s_rdata(s_rdata),
      .m_ce(m_ce),
      .m_we(m_we),
      .m_addr(m_addr),
      .m_wdata(m_wdata),
      .m_wmask(m_wmask),
      .m_rdata(m_rdata),
      .m_rep_row_en(m_rep_row_en),
      .m_rep_row(m_rep_row),
      .m_rep_io_en(m_rep_io_en),
      .m_rep_io(m_rep_io)
  );

  alb_tb_openram_sram u_sram (
      .clk(clk),
      .ce(m_ce),
      .we(m_we),
      .addr(m_addr),
      .wdata(m_wdata),
      .wmask(m_wmask),
      .rdata(m_rdata)
  );

  // Icarus has no bind: the checker is placed here on the collar's compare inputs.
  alb_tb_compare_x_checker #(
      .WIDTH(32)
  ) u_x_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(u_dut.g_collar[0].u_collar.rd_valid_reg),
      .read_data(u_dut.g_collar[0].u_collar.rd_data_reg),
      .expected(u_dut.g_collar[0].u_collar.rd_side_reg[31:0])
  );

  // ---------------------------------------------------------------- the stuck cell
  // Armed by the macro's first write to the address (the initial w0); from then on the value is
  // put back into the array after every falling edge, the edge the macro writes at (Icarus
  // cannot force a word of an array).
  int stuck_addr = -1;
  int stuck_bit = 0;
  int stuck_value = 1;
  bit stuck_armed = 1'b0;

  always @(posedge clk) begin
    if (stuck_addr >= 0 && m_ce === 1'b1 && m_we === 1'b1 && m_addr == stuck_addr)
      stuck_armed <= 1'b1;
  end

  always @(negedge clk) begin
    if (stuck_armed) begin
      #(1ns);
      u_sram.u_macro.mem[stuck_addr][stuck_bit] = stuck_value[0];
    end
  end

  // ---------------------------------------------------------------- JTAG access
  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $display("ERROR: %0s", what);
  endtask

  task automatic scan(input logic [IR_W-1:0] ir, input int len, input logic [JTAG_MAX_DR-1:0] din,
                      output logic [JTAG_MAX_DR-1:0] dout);
    bit [IR_W-1:0] ir_captured;
    jtag_ir_scan(ir, ir_captured);
    if (ir_captured !== IR_CAPTURE) fail($sformatf("IR captured %b", ir_captured));
    jtag_dr_scan(len, din, dout);
  endtask

  task automatic read_status(output logic [JTAG_MAX_DR-1:0] status);
    scan(IR_STATUS, STAT_LEN, '0, status);
  endtask

  // A DIAG item: select it, then scan until the echo shows its index.
  task automatic read_diag(input int item, output logic [DITEM_W-1:0] data);
    logic [JTAG_MAX_DR-1:0] din;
    logic [JTAG_MAX_DR-1:0] dout;
    int tries;
    din = '0;
    din[DIAG_INDEX_LSB+:DIAG_IDX_W] = DIAG_IDX_W'(item);
    scan(IR_DIAG, DIAG_DR_LEN, din, dout);
    tries = 0;
    while (dout[DIAG_ECHO_LSB+:DIAG_IDX_W] !== DIAG_IDX_W'(item) && tries < ECHO_TRIES) begin
      jtag_dr_scan(DIAG_DR_LEN, din, dout);
      tries++;
    end
    if (tries == ECHO_TRIES) fail($sformatf("DIAG echo never showed item 0x%0h", item));
    data = dout[DIAG_DATA_LSB+:DITEM_W];
  endtask

  function automatic int diag_item(input int class_code, input int number);
    return (class_code << DIAG_NUM_W) | number;
  endfunction

  // ---------------------------------------------------------------- the run
  initial begin : run
    logic [JTAG_MAX_DR-1:0] din;
    logic [JTAG_MAX_DR-1:0] dout;
    logic [JTAG_MAX_DR-1:0] status;
    logic [DITEM_W-1:0] item;
    logic [FREC_W-1:0] want[MAX_EXPECTED];
    logic [FREC_W-1:0] got_rec;
    int element;
    int op;
    string text;
    int expect_verdict;
    int expect_fails;
    int log_count;
    int scans;
    string name;

    expect_verdict = VERDICT_PASS;
    expect_fails   = 0;
    void'($value$plusargs("stuck_addr=%d", stuck_addr));
    void'($value$plusargs("stuck_bit=%d", stuck_bit));
    void'($value$plusargs("stuck_value=%d", stuck_value));
    void'($value$plusargs("expect_verdict=%d", expect_verdict));
    void'($value$plusargs("expect_fails=%d", expect_fails));

    jtag_init();
    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    por_n = 1'b1;
    jtag_reset_trst(100);

    scan(IR_IDCODE, IDCODE_LEN, '0, dout);
    if (dout[31:0] !== IDCODE_VALUE) fail($sformatf("IDCODE %h", dout[31:0]));

    // CONFIG (it also clears the access flags a TAP reset sets): March C-, SRAM 0, b0, TEST.
    din = '0;
    din[CFG_ALGO_LSB+:ALGO_W] = ALGO_MARCH_C_MINUS;
    din[CFG_MEM_EN_LSB] = 1'b1;
    din[CFG_BG_LSB+:BG_W] = '0;
    din[CFG_MODE_LSB+:MODE_W] = MODE_TEST;
    din[CFG_LOG_ALL_BIT] = LOG_FIRST;
    scan(IR_CONFIG, CONFIG_DR_LEN, din, dout);
    din = '0;
    din[CTL_RUN_BIT] = 1'b1;
    scan(IR_CONTROL, CONTROL_DR_LEN, din, dout);

    scans = 0;
    read_status(status);
    while (status[F_STATE+:STATE_W] !== ST_DONE && scans < RUN_TIMEOUT_SCANS) begin
      read_status(status);
      scans++;
    end
    if (scans == RUN_TIMEOUT_SCANS) fail($sformatf("no DONE: state %0d", status[F_STATE+:STATE_W]));

    // STATUS
    if (status[F_VERDICT+:VERDICT_W] !== VERDICT_W'(expect_verdict))
      fail($sformatf("verdict %0d, want %0d", status[F_VERDICT+:VERDICT_W], expect_verdict));
    if (status[F_ERR+:ERR_W] !== ERR_NONE) fail($sformatf("error %0d", status[F_ERR+:ERR_W]));
    if (status[F_MEM0+MSTAT_FAILED_BIT] !== (expect_fails != 0))
      fail($sformatf("SRAM 0 failed flag %b", status[F_MEM0+MSTAT_FAILED_BIT]));
    if (status[F_FAILS+:FAIL_CNT_W] !== FAIL_CNT_W'(expect_fails))
      fail($sformatf("fails %0d, want %0d", status[F_FAILS+:FAIL_CNT_W], expect_fails));
    log_count = (expect_fails < FAIL_LOG_DEPTH) ? expect_fails : FAIL_LOG_DEPTH;
    if (status[F_LOG_LEVEL+:LOG_CNT_W] !== LOG_CNT_W'(log_count))
      fail($sformatf("log level %0d, want %0d", status[F_LOG_LEVEL+:LOG_CNT_W], log_count));
    if (status[F_LOG_OVF] !== (expect_fails > FAIL_LOG_DEPTH)) fail("log overflow flag");
    if (status[STAT_PROGRESS_LSB+:PROGRESS_W] !== PROGRESS_W'(MARCH_C_ELEMENTS))
      fail($sformatf("progress %0d", status[STAT_PROGRESS_LSB+:PROGRESS_W]));

    // DIAG: fail count of the test pass, the first fail, the log records.
    read_diag(diag_item(DIAG_CLASS_COUNT, 0), item);
    if (item[DCNT_TEST_LSB+:FAIL_CNT_W] !== FAIL_CNT_W'(expect_fails))
      fail($sformatf("DIAG count %0d", item[DCNT_TEST_LSB+:FAIL_CNT_W]));
    // The expected records: the stuck cell's address and bit, each failing read's element and op
    // (+expect_op<k>=<element>:<op>), the test pass, background 0.
    for (int k = 0; k < expect_fails && k < MAX_EXPECTED; k++) begin
      name = $sformatf("expect_op%0d=%%s", k);
      if (!$value$plusargs(name, text) || $sscanf(text, "%d:%d", element, op) != 2)
        $fatal(1, "+expect_op%0d=<element>:<op> is required", k);
      want[k] = '0;
      want[k][FREC_PASS_BIT] = PASS_TEST;
      want[k][FREC_ADDR_LSB+:ADDR_W] = ADDR_W'(stuck_addr);
      want[k][FREC_VEC_LSB+stuck_bit] = 1'b1;
      want[k][FREC_ELEM_LSB+:ELEM_IDX_W] = ELEM_IDX_W'(element);
      want[k][FREC_OP_LSB+:OP_IDX_W] = OP_IDX_W'(op);
      want[k][FREC_BG_LSB+:BG_W] = '0;
    end
    read_diag(diag_item(DIAG_CLASS_FIRST, 0), item);
    if (item[DFIRST_VALID_BIT] !== (expect_fails != 0)) fail("first fail valid bit");
    got_rec = item[DFIRST_REC_LSB+:FREC_W];
    if (expect_fails != 0 && got_rec !== want[0])
      fail($sformatf("first fail %h, want %h", got_rec, want[0]));
    for (int k = 0; k < log_count; k++) begin
      read_diag(diag_item(DIAG_CLASS_LOG, k), item);
      got_rec = item[DLOG_ENTRY_LSB+LOG_REC_LSB+:FREC_W];
      if (item[DLOG_VALID_BIT] !== 1'b1 || got_rec !== want[k] ||
          item[DLOG_ENTRY_LSB+LOG_SEQ_LSB+:SEQ_W] !== SEQ_W'(k) ||
          item[DLOG_ENTRY_LSB+LOG_MEM_LSB+:MEM_IDX_W] !== '0 ||
          item[DLOG_RUN_LSB+:RUN_CNT_W] !== status[F_RUN_CNT+:RUN_CNT_W])
        fail($sformatf("log record %0d: %h, want %h with sequence %0d", k, item, want[k], k));
    end

    // The compare saw every read of March C-, none of them unknown; the wrapper's masks.
    if (u_x_check.violations != 0) fail($sformatf("%0d X checks failed", u_x_check.violations));
    if (u_x_check.reads != MARCH_C_READS)
      fail($sformatf("the compare saw %0d reads, want %0d", u_x_check.reads, MARCH_C_READS));
    if (u_sram.mask_errors != 0) fail("write masks not whole bytes");
    if (stuck_addr >= 0 && !stuck_armed) fail("the stuck cell was never armed");

    if (errors != 0) $fatal(1, "FAIL tb_alb_mbist_openram: %0d errors", errors);
    $display("PASS tb_alb_mbist_openram verdict=%0d fails=%0d reads=%0d", expect_verdict,
             expect_fails, u_x_check.reads);
    $finish;
  end

endmodule
