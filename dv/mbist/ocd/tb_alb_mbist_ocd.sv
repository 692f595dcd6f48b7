// OpenOCD bench of Alphecca-MBIST: alb_mbist_mcu with an SRAM model per SRAM (content and faults
// from their +sram<k>_ plusargs), its TAP driven by OpenOCD over remote_bitbang (alb_rbb.c of the
// LBIST's OpenOCD bench). clk runs freely; each bitbang command takes one clk.
`timescale 1ns / 1ps

module tb_alb_mbist_ocd;

  localparam integer CLK_HALF_NS = 10;  // 50 MHz
  localparam integer POLL_GAP = 8;  // clk cycles between socket reads while idle
  localparam integer ACCEPT_TIMEOUT_MS = 30000;
  localparam integer FUSE_W = 29;  // SRAM index and repair word (mcu)

  import "DPI-C" function int rbb_open(
    input int port,
    input string port_file
  );
  import "DPI-C" function int rbb_accept(input int timeout_ms);
  import "DPI-C" function int rbb_next();
  import "DPI-C" function void rbb_reply(input int tdo);
  import "DPI-C" function void rbb_close();

  logic clk;
  logic rst_n;
  logic por_n;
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

  // ---------------------------------------------------------------- SRAM ports
  // SRAM 0: 4096 x 32, mux 8, 2 spare rows, 1 spare IO, read latency 1
  wire m_ram0_ce;
  wire m_ram0_we;
  wire [11:0] m_ram0_addr;
  wire [31:0] m_ram0_wdata;
  wire [31:0] m_ram0_wmask;
  wire [31:0] m_ram0_rdata;
  wire [31:0] s_ram0_rdata;
  wire [1:0] m_ram0_rep_row_en;
  wire [17:0] m_ram0_rep_row;
  wire m_ram0_rep_io_en;
  wire [4:0] m_ram0_rep_io;
  // SRAM 1: 4096 x 32, mux 8, 2 spare rows, 1 spare IO, read latency 2
  wire m_ram1_ce;
  wire m_ram1_we;
  wire [11:0] m_ram1_addr;
  wire [31:0] m_ram1_wdata;
  wire [31:0] m_ram1_wmask;
  wire [31:0] m_ram1_rdata;
  wire [31:0] s_ram1_rdata;
  wire [1:0] m_ram1_rep_row_en;
  wire [17:0] m_ram1_rep_row;
  wire m_ram1_rep_io_en;
  wire [4:0] m_ram1_rep_io;
  // SRAM 2: 1024 x 32, mux 4, 1 spare row, 1 spare IO, read latency 1
  wire m_ram2_ce;
  wire m_ram2_we;
  wire [9:0] m_ram2_addr;
  wire [31:0] m_ram2_wdata;
  wire [31:0] m_ram2_wmask;
  wire [31:0] m_ram2_rdata;
  wire [31:0] s_ram2_rdata;
  wire m_ram2_rep_row_en;
  wire [7:0] m_ram2_rep_row;
  wire m_ram2_rep_io_en;
  wire [4:0] m_ram2_rep_io;
  // SRAM 3: 256 x 16, mux 4, no spares, read latency 1
  wire m_ram3_ce;
  wire m_ram3_we;
  wire [7:0] m_ram3_addr;
  wire [15:0] m_ram3_wdata;
  wire [15:0] m_ram3_wmask;
  wire [15:0] m_ram3_rdata;
  wire [15:0] s_ram3_rdata;

  // The system side is idle: OpenOCD is the only user of the SRAMs here.
  alb_mbist_mcu u_dut (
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
      .s_fuse_data({FUSE_W{1'b0}}),
      .fuse_err(fuse_err),
      .s_ram0_ce(1'b0),
      .s_ram0_we(1'b0),
      .s_ram0_addr(12'd0),
      .s_ram0_wdata(32'd0),
      .s_ram0_wmask(32'd0),
      .s_ram0_rdata(s_ram0_rdata),
      .m_ram0_ce(m_ram0_ce),
      .m_ram0_we(m_ram0_we),
      .m_ram0_addr(m_ram0_addr),
      .m_ram0_wdata(m_ram0_wdata),
      .m_ram0_wmask(m_ram0_wmask),
      .m_ram0_rdata(m_ram0_rdata),
      .m_ram0_rep_row_en(m_ram0_rep_row_en),
      .m_ram0_rep_row(m_ram0_rep_row),
      .m_ram0_rep_io_en(m_ram0_rep_io_en),
      .m_ram0_rep_io(m_ram0_rep_io),
      .s_ram1_ce(1'b0),
      .s_ram1_we(1'b0),
      .s_ram1_addr(12'd0),
      .s_ram1_wdata(32'd0),
      .s_ram1_wmask(32'd0),
      .s_ram1_rdata(s_ram1_rdata),
      .m_ram1_ce(m_ram1_ce),
      .m_ram1_we(m_ram1_we),
      .m_ram1_addr(m_ram1_addr),
      .m_ram1_wdata(m_ram1_wdata),
      .m_ram1_wmask(m_ram1_wmask),
      .m_ram1_rdata(m_ram1_rdata),
      .m_ram1_rep_row_en(m_ram1_rep_row_en),
      .m_ram1_rep_row(m_ram1_rep_row),
      .m_ram1_rep_io_en(m_ram1_rep_io_en),
      .m_ram1_rep_io(m_ram1_rep_io),
      .s_ram2_ce(1'b0),
      .s_ram2_we(1'b0),
      .s_ram2_addr(10'd0),
      .s_ram2_wdata(32'd0),
      .s_ram2_wmask(32'd0),
      .s_ram2_rdata(s_ram2_rdata),
      .m_ram2_ce(m_ram2_ce),
      .m_ram2_we(m_ram2_we),
      .m_ram2_addr(m_ram2_addr),
      .m_ram2_wdata(m_ram2_wdata),
      .m_ram2_wmask(m_ram2_wmask),
      .m_ram2_rdata(m_ram2_rdata),
      .m_ram2_rep_row_en(m_ram2_rep_row_en),
      .m_ram2_rep_row(m_ram2_rep_row),
      .m_ram2_rep_io_en(m_ram2_rep_io_en),
      .m_ram2_rep_io(m_ram2_rep_io),
      .s_ram3_ce(1'b0),
      .s_ram3_we(1'b0),
      .s_ram3_addr(8'd0),
      .s_ram3_wdata(16'd0),
      .s_ram3_wmask(16'd0),
      .s_ram3_rdata(s_ram3_rdata),
      .m_ram3_ce(m_ram3_ce),
      .m_ram3_we(m_ram3_we),
      .m_ram3_addr(m_ram3_addr),
      .m_ram3_wdata(m_ram3_wdata),
      .m_ram3_wmask(m_ram3_wmask),
      .m_ram3_rdata(m_ram3_rdata)
  );

  // ROW_W and IO_W: one field of that SRAM's repair port
  alb_tb_sram #(
      .INDEX(0),
      .WORDS(4096),
      .WIDTH(32),
      .MUX_LOG2(3),
      .SPARE_ROWS(2),
      .SPARE_IOS(1),
      .READ_LAT(1),
      .ROW_W(9),
      .IO_W(5)
  ) u_sram0 (
      .clk(clk),
      .ce(m_ram0_ce),
      .we(m_ram0_we),
      .addr(m_ram0_addr),
      .wdata(m_ram0_wdata),
      .wmask(m_ram0_wmask),
      .rdata(m_ram0_rdata),
      .rep_row_en(m_ram0_rep_row_en),
      .rep_row(m_ram0_rep_row),
      .rep_io_en(m_ram0_rep_io_en),
      .rep_io(m_ram0_rep_io)
  );

  alb_tb_sram #(
      .INDEX(1),
      .WORDS(4096),
      .WIDTH(32),
      .MUX_LOG2(3),
      .SPARE_ROWS(2),
      .SPARE_IOS(1),
      .READ_LAT(2),
      .ROW_W(9),
      .IO_W(5)
  ) u_sram1 (
      .clk(clk),
      .ce(m_ram1_ce),
      .we(m_ram1_we),
      .addr(m_ram1_addr),
      .wdata(m_ram1_wdata),
      .wmask(m_ram1_wmask),
      .rdata(m_ram1_rdata),
      .rep_row_en(m_ram1_rep_row_en),
      .rep_row(m_ram1_rep_row),
      .rep_io_en(m_ram1_rep_io_en),
      .rep_io(m_ram1_rep_io)
  );

  alb_tb_sram #(
      .INDEX(2),
      .WORDS(1024),
      .WIDTH(32),
      .MUX_LOG2(2),
      .SPARE_ROWS(1),
      .SPARE_IOS(1),
      .READ_LAT(1),
      .ROW_W(8),
      .IO_W(5)
  ) u_sram2 (
      .clk(clk),
      .ce(m_ram2_ce),
      .we(m_ram2_we),
      .addr(m_ram2_addr),
      .wdata(m_ram2_wdata),
      .wmask(m_ram2_wmask),
      .rdata(m_ram2_rdata),
      .rep_row_en(m_ram2_rep_row_en),
      .rep_row(m_ram2_rep_row),
      .rep_io_en(m_ram2_rep_io_en),
      .rep_io(m_ram2_rep_io)
  );

  alb_tb_sram #(
      .INDEX(3),
      .WORDS(256),
      .WIDTH(16),
      .MUX_LOG2(2),
      .SPARE_ROWS(0),
      .SPARE_IOS(0),
      .READ_LAT(1),
      .ROW_W(6),
      .IO_W(4)
  ) u_sram3 (
      .clk(clk),
      .ce(m_ram3_ce),
      .we(m_ram3_we),
      .addr(m_ram3_addr),
      .wdata(m_ram3_wdata),
      .wmask(m_ram3_wmask),
      .rdata(m_ram3_rdata),
      .rep_row_en(1'b0),  // no spares: no repair port
      .rep_row(6'd0),
      .rep_io_en(1'b0),
      .rep_io(4'd0)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_NS) clk = ~clk;
  end

  // ---------------------------------------------------------------- bitbang command loop
  logic srst;  // system reset requested by the client
  assign rst_n = por_n & ~srst;

  initial begin : bitbang
    integer port;
    integer max_cycles;
    integer cycles;
    integer idle_wait;
    integer commands;
    integer cmd;
    string  port_file;

    por_n = 1'b0;
    srst = 1'b0;
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    trst_n = 1'b0;

    max_cycles = 40_000_000;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    port = 0;
    void'($value$plusargs("rbb_port=%d", port));
    port_file = "";
    void'($value$plusargs("rbb_port_file=%s", port_file));

    // Power-on: TRST*, por_n and rst_n together, TRST* released first.
    repeat (4) @(posedge clk);
    trst_n = 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk) por_n = 1'b1;

    port = rbb_open(port, port_file);
    if (port < 0) $fatal(1, "cannot open the remote_bitbang port");
    if (rbb_accept(ACCEPT_TIMEOUT_MS) != 0) $fatal(1, "OpenOCD did not connect");

    cycles = 0;
    idle_wait = 0;
    commands = 0;
    forever begin
      @(negedge clk);  // pins change half a clk period away from the clk-domain edges
      cycles = cycles + 1;
      if (cycles > max_cycles) begin
        rbb_close();
        $fatal(1, "watchdog: %0d clk cycles, %0d bitbang commands", cycles, commands);
      end
      if (idle_wait > 0) begin
        idle_wait = idle_wait - 1;
      end else begin
        cmd = rbb_next();
        if (cmd == -1) begin
          idle_wait = POLL_GAP - 1;
        end else if (cmd == -2) begin
          rbb_close();
          $display("rbb: client closed the connection after %0d clk cycles", cycles);
          $finish;
        end else begin
          commands = commands + 1;
          case (cmd)
            "0", "1", "2", "3", "4", "5", "6", "7": {tck, tms, tdi} = 3'(cmd - "0");
            "R": rbb_reply(int'(tdo));
            "r", "s", "t", "u": begin
              trst_n = ((cmd - "r") & 2) == 0;
              srst   = ((cmd - "r") & 1) != 0;
            end
            "Q": begin
              rbb_close();
              $display("rbb: quit after %0d clk cycles, %0d bitbang commands", cycles, commands);
              $finish;
            end
            default: ;  // blink and unknown commands
          endcase
        end
      end
    end
  end

endmodule
