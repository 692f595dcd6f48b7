// Unit bench of the SRAM model: every fault class, the steering, read latency and hold, the
// steering check, load and dump; expected values worked out by hand from the specification's
// fault table and wrapper contract. +test=<name> picks the case list, +workdir=<dir> the files.
`timescale 1ns / 1ps

module tb_alb_sram;

  localparam integer CLK_HALF_NS = 10;
  localparam integer ROW_W = 9;  // mcu maxima
  localparam integer IO_W = 5;

  // Model A: 32 x 8, mux 4 (8 rows), 2 spare rows, 2 spare IOs, read latency 1.
  // Address a is row a >> 2, column a & 3; bit i sits on bit line 4i + column.
  localparam integer A_WORDS = 32;
  localparam integer A_WIDTH = 8;
  localparam integer A_PROWS = 10;
  localparam integer A_BL = 40;
  // Model B: 16 x 4, mux 2, no spares, read latency 2.
  localparam integer B_WORDS = 16;
  localparam integer B_WIDTH = 4;
  // Model C: SRAM 0 of mcu, 4096 x 32, mux 8, 2 spare rows, 1 spare IO, read latency 1.
  localparam integer C_WORDS = 4096;
  localparam integer C_WIDTH = 32;
  localparam integer C_PROWS = 514;
  localparam integer C_BL = 264;

  logic clk = 1'b0;
  always #(CLK_HALF_NS * 1ns) clk = ~clk;

  int errors = 0;
  int checks = 0;
  string workdir;
  string test_name;

  task automatic fail(input string what);
    errors++;
    $display("ERROR %0t: %0s", $time, what);
  endtask

  // ---------------------------------------------------------------- model A
  logic a_ce = 1'b0;
  logic a_we = 1'b0;
  logic [4:0] a_addr = '0;
  logic [A_WIDTH-1:0] a_wdata = '0;
  logic [A_WIDTH-1:0] a_wmask = '0;
  wire [A_WIDTH-1:0] a_rdata;
  logic [1:0] a_rep_row_en = '0;
  logic [2*ROW_W-1:0] a_rep_row = '0;
  logic [1:0] a_rep_io_en = '0;
  logic [2*IO_W-1:0] a_rep_io = '0;

  alb_tb_sram #(
      .INDEX(0),
      .WORDS(A_WORDS),
      .WIDTH(A_WIDTH),
      .MUX_LOG2(2),
      .SPARE_ROWS(2),
      .SPARE_IOS(2),
      .READ_LAT(1),
      .ROW_W(ROW_W),
      .IO_W(IO_W)
  ) u_a (
      .clk(clk),
      .ce(a_ce),
      .we(a_we),
      .addr(a_addr),
      .wdata(a_wdata),
      .wmask(a_wmask),
      .rdata(a_rdata),
      .rep_row_en(a_rep_row_en),
      .rep_row(a_rep_row),
      .rep_io_en(a_rep_io_en),
      .rep_io(a_rep_io)
  );

  // ---------------------------------------------------------------- model B
  logic b_ce = 1'b0;
  logic b_we = 1'b0;
  logic [3:0] b_addr = '0;
  logic [B_WIDTH-1:0] b_wdata = '0;
  logic [B_WIDTH-1:0] b_wmask = '0;
  wire [B_WIDTH-1:0] b_rdata;

  alb_tb_sram #(
      .INDEX(1),
      .WORDS(B_WORDS),
      .WIDTH(B_WIDTH),
      .MUX_LOG2(1),
      .SPARE_ROWS(0),
      .SPARE_IOS(0),
      .READ_LAT(2),
      .ROW_W(ROW_W),
      .IO_W(IO_W)
  ) u_b (
      .clk(clk),
      .ce(b_ce),
      .we(b_we),
      .addr(b_addr),
      .wdata(b_wdata),
      .wmask(b_wmask),
      .rdata(b_rdata),
      .rep_row_en(1'b0),
      .rep_row({ROW_W{1'b0}}),
      .rep_io_en(1'b0),
      .rep_io({IO_W{1'b0}})
  );

  // ---------------------------------------------------------------- model C
  logic c_ce = 1'b0;
  logic c_we = 1'b0;
  logic [11:0] c_addr = '0;
  logic [C_WIDTH-1:0] c_wdata = '0;
  logic [C_WIDTH-1:0] c_wmask = '0;
  wire [C_WIDTH-1:0] c_rdata;
  logic [1:0] c_rep_row_en = '0;
  logic [2*ROW_W-1:0] c_rep_row = '0;
  logic c_rep_io_en = 1'b0;
  logic [IO_W-1:0] c_rep_io = '0;

  alb_tb_sram #(
      .INDEX(2),
      .WORDS(C_WORDS),
      .WIDTH(C_WIDTH),
      .MUX_LOG2(3),
      .SPARE_ROWS(2),
      .SPARE_IOS(1),
      .READ_LAT(1),
      .ROW_W(ROW_W),
      .IO_W(IO_W)
  ) u_c (
      .clk(clk),
      .ce(c_ce),
      .we(c_we),
      .addr(c_addr),
      .wdata(c_wdata),
      .wmask(c_wmask),
      .rdata(c_rdata),
      .rep_row_en(c_rep_row_en),
      .rep_row(c_rep_row),
      .rep_io_en(c_rep_io_en),
      .rep_io(c_rep_io)
  );

  // ---------------------------------------------------------------- read checks at the sample edge
  // Expected read data by sample edge (edge count mod 16), per model.
  localparam integer DUE_SLOTS = 16;
  int edges = 0;
  bit a_due[DUE_SLOTS];
  logic [A_WIDTH-1:0] a_due_data[DUE_SLOTS];
  bit b_due[DUE_SLOTS];
  logic [B_WIDTH-1:0] b_due_data[DUE_SLOTS];
  bit c_due[DUE_SLOTS];
  logic [C_WIDTH-1:0] c_due_data[DUE_SLOTS];
  bit b_x_due[DUE_SLOTS];  // B's rdata must be unknown at that edge (four-state runs)

  initial begin
    for (int i = 0; i < DUE_SLOTS; i++) begin
      a_due[i]   = 1'b0;
      b_due[i]   = 1'b0;
      c_due[i]   = 1'b0;
      b_x_due[i] = 1'b0;
    end
  end

  always @(posedge clk) begin : sample
    int slot;
    edges = edges + 1;
    slot  = edges % DUE_SLOTS;
    if (a_due[slot]) begin
      checks++;
      if (a_rdata !== a_due_data[slot])
        fail($sformatf("A read: got %h, want %h", a_rdata, a_due_data[slot]));
      a_due[slot] = 1'b0;
    end
    if (b_due[slot]) begin
      checks++;
      if (b_rdata !== b_due_data[slot])
        fail($sformatf("B read: got %h, want %h", b_rdata, b_due_data[slot]));
      b_due[slot] = 1'b0;
    end
    if (b_x_due[slot]) begin
      checks++;
      if (!$isunknown(b_rdata)) fail($sformatf("B rdata %h should be unknown", b_rdata));
      b_x_due[slot] = 1'b0;
    end
    if (c_due[slot]) begin
      checks++;
      if (c_rdata !== c_due_data[slot])
        fail($sformatf("C read: got %h, want %h", c_rdata, c_due_data[slot]));
      c_due[slot] = 1'b0;
    end
  end

  // One request per task call, held for exactly one rising edge.
  task automatic a_op(input bit write, input int address, input logic [A_WIDTH-1:0] data,
                      input logic [A_WIDTH-1:0] mask, input bit check,
                      input logic [A_WIDTH-1:0] expected);
    @(negedge clk);
    a_ce = 1'b1;
    a_we = write;
    a_addr = 5'(address);
    a_wdata = data;
    a_wmask = mask;
    if (!write && check) begin
      a_due[(edges+2)%DUE_SLOTS] = 1'b1;  // request at edge + 1, sample one edge later
      a_due_data[(edges+2)%DUE_SLOTS] = expected;
    end
    @(posedge clk);
    #1 a_ce = 1'b0;
  endtask

  task automatic wr(input int address, input logic [A_WIDTH-1:0] data);
    a_op(1'b1, address, data, '1, 1'b0, '0);
  endtask

  task automatic wr_mask(input int address, input logic [A_WIDTH-1:0] data,
                         input logic [A_WIDTH-1:0] mask);
    a_op(1'b1, address, data, mask, 1'b0, '0);
  endtask

  task automatic rd(input int address, input logic [A_WIDTH-1:0] expected);
    a_op(1'b0, address, '0, '0, 1'b1, expected);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic b_op(input bit write, input int address, input logic [B_WIDTH-1:0] data,
                      input bit check, input logic [B_WIDTH-1:0] expected);
    @(negedge clk);
    b_ce = 1'b1;
    b_we = write;
    b_addr = 4'(address);
    b_wdata = data;
    b_wmask = '1;
    if (!write && check) begin
      b_due[(edges+3)%DUE_SLOTS] = 1'b1;  // request at edge + 1, sample two edges later
      b_due_data[(edges+3)%DUE_SLOTS] = expected;
    end
    @(posedge clk);
    #1 b_ce = 1'b0;
  endtask

  // ---------------------------------------------------------------- fault files and repairs
  int file_count = 0;

  function automatic string write_file(input string name, input string text);
    int fd;
    string path;
    path = $sformatf("%0s/%0s_%0d.txt", workdir, name, file_count);
    file_count++;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot write %0s", path);
    $fwrite(fd, "%0s", text);
    $fclose(fd);
    return path;
  endfunction

  function automatic string fill_file(input int rows, input int digits, input string digit);
    string text;
    string line;
    line = "";
    for (int i = 0; i < digits; i++) line = {line, digit};
    text = "";
    for (int r = 0; r < rows; r++) text = {text, line, "\n"};
    return write_file("fill", text);
  endfunction

  string a_zeros;
  string a_ones;

  // Loads model A with all zeros (or all ones) and the given descriptor lines; no repair.
  task automatic a_load(input string faults, input bit ones = 1'b0);
    string path;
    path = "";
    if (faults != "") path = write_file("faults", faults);
    a_rep_row_en = '0;
    a_rep_io_en  = '0;
    #1;
    if (ones) u_a.load_files(a_ones, path);
    else u_a.load_files(a_zeros, path);
  endtask

  task automatic rep_row(input int slot, input int row);
    a_rep_row_en[slot] = 1'b1;
    a_rep_row[slot*ROW_W+:ROW_W] = ROW_W'(row);
    #1;
  endtask

  task automatic rep_io(input int slot, input int io);
    a_rep_io_en[slot] = 1'b1;
    a_rep_io[slot*IO_W+:IO_W] = IO_W'(io);
    #1;
  endtask

  task automatic no_repair();
    a_rep_row_en = '0;
    a_rep_io_en  = '0;
    #1;
  endtask

  task automatic expect_steering(input bit expected, input string what);
    checks++;
    if (u_a.steering_ok() !== expected)
      fail($sformatf("steering_ok() = %0d, want %0d: %0s", !expected, expected, what));
  endtask

  task automatic expect_cell(input int prow, input int bl, input logic value, input string what);
    checks++;
    if (u_a.cells[prow][bl] !== value)
      fail($sformatf(
           "cell {%0d, %0d} = %b, want %b: %0s", prow, bl, u_a.cells[prow][bl], value, what));
  endtask

  // ---------------------------------------------------------------- cases on model A
  // Addresses used: 6 = row 1 column 2 (bit 3 on bit line 14), 4, 5 in row 1; 8 = row 2 column 0
  // (bit 0 on bit line 0), 9 = row 2 column 1; 13 = row 3 column 1 (bit 1 on bit line 5).
  task automatic case_plain();
    a_load("");
    wr(6, 8'hA5);
    rd(6, 8'hA5);  // read in the cycle after the write
    wr_mask(6, 8'hFF, 8'h0F);
    rd(6, 8'hAF);
    wr_mask(6, 8'h00, 8'h03);
    rd(6, 8'hAC);
    rd(5, 8'h00);
    idle(3);
    checks++;
    if (a_rdata !== 8'h00) fail("A rdata not held after the read");
  endtask

  task automatic case_stuck_at();
    a_load("SA 1 14 0 0 1 0\n");
    wr(6, 8'h00);
    rd(6, 8'h08);
    wr(6, 8'hFF);
    rd(6, 8'hFF);
    a_load("SA 1 14 0 0 0 0\n", 1'b1);
    rd(6, 8'hF7);
    rep_row(0, 1);
    wr(6, 8'hFF);
    rd(6, 8'hFF);
  endtask

  task automatic case_transition();
    a_load("TF 1 14 0 0 1 0\n");  // up transition fails
    wr(6, 8'hFF);
    rd(6, 8'hF7);
    wr(6, 8'h00);
    rd(6, 8'h00);
    a_load("TF 1 14 0 0 0 0\n", 1'b1);  // down transition fails
    wr(6, 8'h00);
    rd(6, 8'h08);
    wr(6, 8'hFF);
    rd(6, 8'hFF);
  endtask

  task automatic case_write_disturb();
    a_load("WDF 1 14 0 0 0 0\n");
    wr(6, 8'h00);  // writes the value held: flips
    rd(6, 8'h08);
    wr(6, 8'h08);  // holds 1, writes 1: flips
    rd(6, 8'h00);
    wr(6, 8'hFF);  // a transition writes normally
    rd(6, 8'hFF);
  endtask

  task automatic case_read_faults();
    a_load("RDF 1 14 0 0 0 0\n");
    rd(6, 8'h08);  // flips and returns the flipped value
    rd(6, 8'h00);
    a_load("DRDF 1 14 0 0 0 0\n");
    rd(6, 8'h00);  // right value, cell flips
    rd(6, 8'h08);
    rd(6, 8'h00);
    a_load("IRF 1 14 0 0 0 0\n");
    rd(6, 8'h08);
    rd(6, 8'h08);  // cell unchanged
    wr(6, 8'hFF);
    rd(6, 8'hF7);
  endtask

  task automatic case_retention();
    a_load("DRF 1 14 0 0 1 10\n");
    wr(6, 8'h00);  // written at edge w
    rd(6, 8'h00);  // w + 1
    idle(9);
    rd(6, 8'h08);  // w + 11: leaked to 1, and holds it
    rd(6, 8'h08);
    wr(6, 8'h00);
    idle(1);
    rd(6, 8'h00);  // w' + 2
    // The load counts as the last write.
    a_load("DRF 1 14 0 0 0 12\n", 1'b1);
    rd(6, 8'hFF);
    idle(12);
    rd(6, 8'hF7);
  endtask

  task automatic case_stuck_open();
    a_load("SOF 1 14 0 0 0 0\n");
    wr(5, 8'hFF);
    rd(5, 8'hFF);  // every IO's latch now 1
    rd(6, 8'h08);  // bit 3 from the latch
    rd(4, 8'h00);  // latches 0
    wr(6, 8'hFF);
    rd(6, 8'hF7);
    rd(5, 8'hFF);
    // The latches persist across a load.
    a_load("SOF 1 14 0 0 0 0\n");
    rd(6, 8'h08);
    // IO 3 repaired: the spare IO column is read, not the stuck-open cell.
    rep_io(1, 3);
    wr(6, 8'h00);
    rd(6, 8'h00);
  endtask

  task automatic case_coupling();
    // Inversion on a rise of addr 8 bit 0; victim addr 13 bit 1.
    a_load("CFIN 2 0 3 5 1 0\n");
    wr(8, 8'h01);
    rd(13, 8'h02);
    wr(8, 8'h01);  // no transition
    rd(13, 8'h02);
    wr(8, 8'h00);  // a fall
    rd(13, 8'h02);
    wr(8, 8'h01);
    rd(13, 8'h00);
    // Idempotent, same word: aggressor bit 1 rises to 1 sets victim bit 0 to 1, after the write
    // that also writes the victim 0.
    a_load("CFID 2 4 2 0 3 0\n");
    wr(8, 8'h02);
    rd(8, 8'h03);
    // Idempotent on a fall, victim set to 0.
    a_load("CFID 2 0 3 5 0 0\n");
    wr(13, 8'h02);
    wr(8, 8'h01);
    rd(13, 8'h02);
    wr(8, 8'h00);
    rd(13, 8'h00);
    // State: while the aggressor holds 1, the victim is 0 after every operation.
    a_load("CFST 2 0 3 5 1 0\n");
    wr(13, 8'h02);
    rd(13, 8'h02);  // aggressor 0
    wr(8, 8'h01);  // aggressor 1: victim cleared after this write
    rd(13, 8'h00);
    wr(13, 8'h02);
    rd(13, 8'h00);
    // While the aggressor holds 0, the victim is 1: any operation sets it.
    a_load("CFST 2 0 3 5 2 0\n");
    rd(0, 8'h00);
    rd(13, 8'h02);
  endtask

  task automatic case_address_faults();
    a_load("AF_NONE 6 0 0 0 0 0\n");
    wr(6, 8'h55);
    rd(6, 8'hFF);
    rd(5, 8'h00);
    rep_row(0, 1);  // the spare row's decoder takes the access
    wr(6, 8'h55);
    rd(6, 8'h55);
    a_load("AF_OTHER 6 9 0 0 0 0\n");
    wr(6, 8'h55);
    rd(9, 8'h55);
    rd(6, 8'h55);
    wr(9, 8'h33);
    rd(6, 8'h33);
    for (int i = 0; i < A_WIDTH; i++) expect_cell(1, 4 * i + 2, 1'b0, "AF_OTHER own cells");
    a_load("AF_MULTI 6 9 0 0 0 0\n");
    wr(6, 8'h0F);
    rd(9, 8'h0F);
    wr(9, 8'hF0);
    rd(6, 8'h00);
    wr(6, 8'hFF);
    rd(6, 8'hFF);
    rd(9, 8'hFF);
  endtask

  task automatic case_line_faults();
    a_load("ROW 2 0 0 0 1 0\n");
    wr(8, 8'h00);
    rd(8, 8'hFF);
    rep_io(0, 0);  // the spare IO column of the row is stuck too
    rd(8, 8'hFF);
    rep_row(0, 2);
    wr(8, 8'h00);
    rd(8, 8'h00);
    a_load("ROW 8 0 0 0 0 0\n");  // spare row 0 stuck at 0
    rep_row(0, 1);
    wr(6, 8'hFF);
    rd(6, 8'h00);
    a_load("IO 5 0 0 0 0 0\n");
    wr(0, 8'hFF);
    rd(0, 8'hDF);
    rep_row(0, 0);  // spare rows included
    wr(0, 8'hFF);
    rd(0, 8'hDF);
    rep_io(0, 5);
    wr(0, 8'hFF);
    rd(0, 8'hFF);
    a_load("IO 8 0 0 0 1 0\n");  // spare IO 0 stuck at 1
    rep_io(0, 5);
    wr(0, 8'h00);
    rd(0, 8'h20);
    no_repair();
    rep_io(1, 5);
    wr(0, 8'h00);
    rd(0, 8'h00);
  endtask

  task automatic case_steering();
    a_load("");
    rep_row(1, 1);  // row 1 to spare row 1 (physical row 9)
    rep_io(0, 3);  // IO 3 to spare IO 0 (bit lines 32..35)
    wr(6, 8'hFF);
    rd(6, 8'hFF);
    for (int i = 0; i < A_WIDTH; i++) expect_cell(9, 4 * i + 2, (i != 3), "spare row 9");
    expect_cell(9, 34, 1'b1, "spare IO 0 in spare row 9");
    for (int i = 0; i < A_WIDTH; i++) expect_cell(1, 4 * i + 2, 1'b0, "row 1 unused");
    no_repair();
    rd(6, 8'h00);
    // Two slots on one row or IO: the lower index wins.
    rep_row(0, 1);
    rep_row(1, 1);
    rep_io(0, 3);
    rep_io(1, 3);
    wr(4, 8'h08);
    expect_cell(8, 32, 1'b1, "spare row 0, spare IO 0");
    expect_cell(9, 36, 1'b0, "spare row 1, spare IO 1 unused");
  endtask

  task automatic case_steering_check();
    a_load("SA 1 14 0 0 1 0\nSA 8 14 0 0 0 0\n");
    expect_steering(1'b0, "SA, no repair");
    rep_row(0, 1);
    expect_steering(1'b0, "SA, to a spare row with the same cell stuck");
    no_repair();
    rep_row(1, 1);
    expect_steering(1'b1, "SA, to a good spare row");
    no_repair();
    rep_io(0, 3);
    expect_steering(1'b1, "SA, IO repair");
    a_load("SA 1 14 0 0 1 0\nIO 8 0 0 0 1 0\n");
    rep_io(0, 3);
    expect_steering(1'b0, "SA, to a stuck spare IO");
    no_repair();
    rep_io(1, 3);
    expect_steering(1'b1, "SA, to the good spare IO");
    a_load("ROW 3 0 0 0 0 0\n");
    rep_io(0, 0);
    expect_steering(1'b0, "ROW, IO repair only");
    rep_row(0, 3);
    expect_steering(1'b1, "ROW, row repair");
    a_load("IO 5 0 0 0 0 0\n");
    rep_row(0, 0);
    rep_row(1, 1);
    expect_steering(1'b0, "IO, row repairs only");
    rep_io(0, 5);
    expect_steering(1'b1, "IO, IO repair");
    a_load("CFIN 2 0 3 5 1 0\n");
    rep_row(0, 2);
    expect_steering(1'b0, "coupling, aggressor's row repaired");
    rep_row(1, 3);
    expect_steering(1'b1, "coupling, victim's row repaired");
    a_load("AF_OTHER 6 9 0 0 0 0\n");
    rep_row(0, 2);
    expect_steering(1'b0, "AF_OTHER, other row repaired");
    rep_row(1, 1);
    expect_steering(1'b1, "AF_OTHER, its own row repaired");
    a_load("SA 9 3 0 0 1 0\nROW 8 0 0 0 1 0\nIO 9 0 0 0 1 0\n");
    expect_steering(1'b1, "defects in spares only");
    a_load("SA 1 14 0 0 1 0\nROW 9 0 0 0 0 0\n");
    rep_row(1, 1);
    rep_io(0, 3);
    expect_steering(1'b0, "row and IO crossing into a stuck spare row");
    a_load("SA 1 14 0 0 1 0\nSA 9 14 0 0 0 0\n");
    rep_row(1, 1);
    rep_io(0, 3);
    expect_steering(1'b1, "row and IO crossing: the spare IO cell of spare row 1 is good");
  endtask

  // ---------------------------------------------------------------- read latency 2 (model B)
  task automatic case_latency2();
    u_b.load_files(fill_file(8, 2, "0"), "");
    b_op(1'b1, 3, 4'h9, 1'b0, '0);
    b_op(1'b0, 3, '0, 1'b1, 4'h9);  // read after write, next cycle
    b_op(1'b1, 4, 4'h6, 1'b0, '0);
    b_op(1'b0, 4, '0, 1'b1, 4'h6);
    b_op(1'b0, 3, '0, 1'b1, 4'h9);  // back to back
    b_op(1'b0, 4, '0, 1'b1, 4'h6);
    idle(4);
    checks++;
    if (b_rdata !== 4'h6) fail("B rdata not held");
`ifdef ALB_FOUR_STATE
    // Between a new read and its data the old data need not hold: the model drives X.
    b_op(1'b0, 3, '0, 1'b1, 4'h9);
    b_x_due[(edges+1)%DUE_SLOTS] = 1'b1;
    idle(3);
`endif
  endtask

  // ---------------------------------------------------------------- four-state cases (Icarus)
`ifdef ALB_FOUR_STATE
  task automatic case_four_state();
    logic [A_WIDTH-1:0] got;
    // No init file at time 0: every cell unknown, and a read returns X.
    a_op(1'b0, 7, '0, '0, 1'b0, '0);
    @(posedge clk);
    got = a_rdata;
    checks++;
    if (got !== 8'hxx) fail($sformatf("uninitialised read %b, want all X", got));
    a_load("");
    u_a.xz_addr = 6;
    wr(6, 8'hFF);
    a_op(1'b0, 6, '0, '0, 1'b0, '0);
    @(posedge clk);
    got = a_rdata;
    checks++;
    if (got !== 8'b1111_11zx) fail($sformatf("X/Z read %b, want 111111zx", got));
    u_a.xz_addr = -1;
    // Strict read data: X except at the sample edge.
    u_a.strict_rdata = 1'b1;
    rd(6, 8'hFF);
    @(posedge clk);  // the sample edge
    @(posedge clk);
    checks++;
    if (a_rdata !== 8'hxx) fail($sformatf("strict rdata %b after the sample edge", a_rdata));
    u_a.strict_rdata = 1'b0;
    // A write with an unknown mask bit leaves that cell unknown.
    wr_mask(6, 8'h00, 8'b0000_000x);
    rd(6, 8'b1111_111x);
  endtask
`endif

  // ---------------------------------------------------------------- random traffic (model C)
  // Fault-free 4096 x 32 against a shadow memory: random masks, addresses in a small window so
  // reads meet recent writes, and a random repair per phase (the content reloaded with it).
  localparam integer PHASES = 6;
  localparam integer PHASE_OPS = 3000;

  task automatic case_random(input int seed);
    logic [C_WIDTH-1:0] shadow[C_WORDS];
    string zeros;
    int rng;
    int base;
    int address;
    logic [C_WIDTH-1:0] data;
    logic [C_WIDTH-1:0] mask;
    rng   = seed;
    zeros = fill_file(C_PROWS, 66, "0");
    for (int phase = 0; phase < PHASES; phase++) begin
      c_rep_row_en = 2'($urandom(rng));
      c_rep_row = {9'($urandom % 512), 9'($urandom % 512)};
      c_rep_io_en = 1'($urandom);
      c_rep_io = 5'($urandom % 32);
      #1;
      u_c.load_files(zeros, "");
      for (int i = 0; i < C_WORDS; i++) shadow[i] = '0;
      base = $urandom % (C_WORDS - 64);
      for (int n = 0; n < PHASE_OPS; n++) begin
        address = base + ($urandom % 64);
        if (($urandom % 16) == 0) address = $urandom % C_WORDS;
        @(negedge clk);
        c_ce = ($urandom % 8) != 0;
        c_we = $urandom % 2;
        c_addr = 12'(address);
        data = $urandom;
        mask = (($urandom % 2) == 0) ? '1 : $urandom;
        c_wdata = data;
        c_wmask = mask;
        if (c_ce && c_we) begin
          shadow[address] = (shadow[address] & ~mask) | (data & mask);
        end else if (c_ce) begin
          c_due[(edges+2)%DUE_SLOTS] = 1'b1;
          c_due_data[(edges+2)%DUE_SLOTS] = shadow[address];
        end
      end
      @(negedge clk);
      c_ce = 1'b0;
      idle(2);
    end
  endtask

  // ---------------------------------------------------------------- load and dump
  // +expect=<file>: the word at each logical address after loading +sram0_init; the bench checks
  // every read, then writes each word inverted, and the dump at $finish shows it.
  task automatic case_load_dump();
    logic [A_WIDTH-1:0] expected[A_WORDS];
    string path;
    if (!$value$plusargs("expect=%s", path)) $fatal(1, "load_dump needs +expect=<file>");
    $readmemh(path, expected);
    for (int i = 0; i < A_WORDS; i++) rd(i, expected[i]);
    for (int i = 0; i < A_WORDS; i++) wr(i, ~expected[i]);
    for (int i = 0; i < A_WORDS; i++) rd(i, ~expected[i]);
    idle(2);
  endtask

  initial begin : run
    int seed;
    seed = 1;
    if (!$value$plusargs("workdir=%s", workdir)) $fatal(1, "+workdir=<dir> is required");
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "+test=<name> is required");
    void'($value$plusargs("seed=%d", seed));
    a_zeros = fill_file(A_PROWS, 10, "0");
    a_ones  = fill_file(A_PROWS, 10, "f");
    idle(2);
    if (test_name == "faults") begin
      case_plain();
      case_stuck_at();
      case_transition();
      case_write_disturb();
      case_read_faults();
      case_retention();
      case_stuck_open();
      case_coupling();
      case_address_faults();
      case_line_faults();
      case_steering();
      case_steering_check();
      case_latency2();
    end else if (test_name == "four_state") begin
`ifdef ALB_FOUR_STATE
      case_four_state();
      case_latency2();
`else
      $fatal(1, "four_state runs in the four-state (Icarus) build");
`endif
    end else if (test_name == "random") begin
      case_random(seed);
    end else if (test_name == "load_dump") begin
      case_load_dump();
    end else if (test_name != "load_only") begin  // load_only: the plusargs' files, at time 0
      $fatal(1, "unknown test %0s", test_name);
    end
    idle(4);
    if (errors != 0 || checks == 0)
      $fatal(1, "FAIL tb_alb_sram test=%0s: %0d errors in %0d checks", test_name, errors, checks);
    $display("PASS tb_alb_sram test=%0s seed=%0d checks=%0d", test_name, seed, checks);
    $finish;
  end

endmodule
