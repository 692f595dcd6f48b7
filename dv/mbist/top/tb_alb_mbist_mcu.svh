// alb_mbist_mcu and its SRAM sides, for tb_alb_mbist_top (included in the bench module).

  // SRAM 0: 4096 x 32, mux 8, 2 spare rows, 1 spare IO, read latency 1
  wire s_ram0_ce;
  wire s_ram0_we;
  wire [11:0] s_ram0_addr;
  wire [31:0] s_ram0_wdata;
  wire [31:0] s_ram0_wmask;
  wire [31:0] s_ram0_rdata;
  wire m_ram0_ce;
  wire m_ram0_we;
  wire [11:0] m_ram0_addr;
  wire [31:0] m_ram0_wdata;
  wire [31:0] m_ram0_wmask;
  wire [31:0] m_ram0_rdata;
  wire [1:0] m_ram0_rep_row_en;
  wire [17:0] m_ram0_rep_row;
  wire [0:0] m_ram0_rep_io_en;
  wire [4:0] m_ram0_rep_io;

  // SRAM 1: 4096 x 32, mux 8, 2 spare rows, 1 spare IO, read latency 2
  wire s_ram1_ce;
  wire s_ram1_we;
  wire [11:0] s_ram1_addr;
  wire [31:0] s_ram1_wdata;
  wire [31:0] s_ram1_wmask;
  wire [31:0] s_ram1_rdata;
  wire m_ram1_ce;
  wire m_ram1_we;
  wire [11:0] m_ram1_addr;
  wire [31:0] m_ram1_wdata;
  wire [31:0] m_ram1_wmask;
  wire [31:0] m_ram1_rdata;
  wire [1:0] m_ram1_rep_row_en;
  wire [17:0] m_ram1_rep_row;
  wire [0:0] m_ram1_rep_io_en;
  wire [4:0] m_ram1_rep_io;

  // SRAM 2: 1024 x 32, mux 4, 1 spare row, 1 spare IO, read latency 1
  wire s_ram2_ce;
  wire s_ram2_we;
  wire [9:0] s_ram2_addr;
  wire [31:0] s_ram2_wdata;
  wire [31:0] s_ram2_wmask;
  wire [31:0] s_ram2_rdata;
  wire m_ram2_ce;
  wire m_ram2_we;
  wire [9:0] m_ram2_addr;
  wire [31:0] m_ram2_wdata;
  wire [31:0] m_ram2_wmask;
  wire [31:0] m_ram2_rdata;
  wire [0:0] m_ram2_rep_row_en;
  wire [7:0] m_ram2_rep_row;
  wire [0:0] m_ram2_rep_io_en;
  wire [4:0] m_ram2_rep_io;

  // SRAM 3: 256 x 16, mux 4, no spares, read latency 1
  wire s_ram3_ce;
  wire s_ram3_we;
  wire [7:0] s_ram3_addr;
  wire [15:0] s_ram3_wdata;
  wire [15:0] s_ram3_wmask;
  wire [15:0] s_ram3_rdata;
  wire m_ram3_ce;
  wire m_ram3_we;
  wire [7:0] m_ram3_addr;
  wire [15:0] m_ram3_wdata;
  wire [15:0] m_ram3_wmask;
  wire [15:0] m_ram3_rdata;
  wire m_ram3_rep_row_en = 1'b0;  // no spares: no repair port
  wire [5:0] m_ram3_rep_row = '0;
  wire m_ram3_rep_io_en = 1'b0;
  wire [3:0] m_ram3_rep_io = '0;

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
      .bisr_start(bisr_start),
      .bisr_done(bisr_done),
      .bisr_pass(bisr_pass),
      .s_fuse_valid(s_fuse_valid),
      .s_fuse_ready(s_fuse_ready),
      .s_fuse_data(s_fuse_data),
      .fuse_err(fuse_err),
      .s_ram0_ce(s_ram0_ce),
      .s_ram0_we(s_ram0_we),
      .s_ram0_addr(s_ram0_addr),
      .s_ram0_wdata(s_ram0_wdata),
      .s_ram0_wmask(s_ram0_wmask),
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
      .s_ram1_ce(s_ram1_ce),
      .s_ram1_we(s_ram1_we),
      .s_ram1_addr(s_ram1_addr),
      .s_ram1_wdata(s_ram1_wdata),
      .s_ram1_wmask(s_ram1_wmask),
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
      .s_ram2_ce(s_ram2_ce),
      .s_ram2_we(s_ram2_we),
      .s_ram2_addr(s_ram2_addr),
      .s_ram2_wdata(s_ram2_wdata),
      .s_ram2_wmask(s_ram2_wmask),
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
      .s_ram3_ce(s_ram3_ce),
      .s_ram3_we(s_ram3_we),
      .s_ram3_addr(s_ram3_addr),
      .s_ram3_wdata(s_ram3_wdata),
      .s_ram3_wmask(s_ram3_wmask),
      .s_ram3_rdata(s_ram3_rdata),
      .m_ram3_ce(m_ram3_ce),
      .m_ram3_we(m_ram3_we),
      .m_ram3_addr(m_ram3_addr),
      .m_ram3_wdata(m_ram3_wdata),
      .m_ram3_wmask(m_ram3_wmask),
      .m_ram3_rdata(m_ram3_rdata)
  );

  alb_tb_mbist_mem #(
      .INDEX(0),
      .WORDS(4096),
      .WIDTH(32),
      .MUX_LOG2(3),
      .SPARE_ROWS(2),
      .SPARE_IOS(1),
      .READ_LAT(1),
      .ROW_W(9),
      .IO_W(5)
  ) u_mem0 (
      .clk(clk),
      .checks_on(checks_on),
      .mbist_active(mbist_active),
      .run_enabled(run_enabled[0]),
      .random_traffic(random_traffic),
      .held_write(held_write),
      .s_ce(s_ram0_ce),
      .s_we(s_ram0_we),
      .s_addr(s_ram0_addr),
      .s_wdata(s_ram0_wdata),
      .s_wmask(s_ram0_wmask),
      .s_rdata(s_ram0_rdata),
      .m_ce(m_ram0_ce),
      .m_we(m_ram0_we),
      .m_addr(m_ram0_addr),
      .m_wdata(m_ram0_wdata),
      .m_wmask(m_ram0_wmask),
      .m_rdata(m_ram0_rdata),
      .rep_row_en(m_ram0_rep_row_en),
      .rep_row(m_ram0_rep_row),
      .rep_io_en(m_ram0_rep_io_en),
      .rep_io(m_ram0_rep_io)
  );

  alb_tb_mbist_mem #(
      .INDEX(1),
      .WORDS(4096),
      .WIDTH(32),
      .MUX_LOG2(3),
      .SPARE_ROWS(2),
      .SPARE_IOS(1),
      .READ_LAT(2),
      .ROW_W(9),
      .IO_W(5)
  ) u_mem1 (
      .clk(clk),
      .checks_on(checks_on),
      .mbist_active(mbist_active),
      .run_enabled(run_enabled[1]),
      .random_traffic(random_traffic),
      .held_write(held_write),
      .s_ce(s_ram1_ce),
      .s_we(s_ram1_we),
      .s_addr(s_ram1_addr),
      .s_wdata(s_ram1_wdata),
      .s_wmask(s_ram1_wmask),
      .s_rdata(s_ram1_rdata),
      .m_ce(m_ram1_ce),
      .m_we(m_ram1_we),
      .m_addr(m_ram1_addr),
      .m_wdata(m_ram1_wdata),
      .m_wmask(m_ram1_wmask),
      .m_rdata(m_ram1_rdata),
      .rep_row_en(m_ram1_rep_row_en),
      .rep_row(m_ram1_rep_row),
      .rep_io_en(m_ram1_rep_io_en),
      .rep_io(m_ram1_rep_io)
  );

  alb_tb_mbist_mem #(
      .INDEX(2),
      .WORDS(1024),
      .WIDTH(32),
      .MUX_LOG2(2),
      .SPARE_ROWS(1),
      .SPARE_IOS(1),
      .READ_LAT(1),
      .ROW_W(8),
      .IO_W(5)
  ) u_mem2 (
      .clk(clk),
      .checks_on(checks_on),
      .mbist_active(mbist_active),
      .run_enabled(run_enabled[2]),
      .random_traffic(random_traffic),
      .held_write(held_write),
      .s_ce(s_ram2_ce),
      .s_we(s_ram2_we),
      .s_addr(s_ram2_addr),
      .s_wdata(s_ram2_wdata),
      .s_wmask(s_ram2_wmask),
      .s_rdata(s_ram2_rdata),
      .m_ce(m_ram2_ce),
      .m_we(m_ram2_we),
      .m_addr(m_ram2_addr),
      .m_wdata(m_ram2_wdata),
      .m_wmask(m_ram2_wmask),
      .m_rdata(m_ram2_rdata),
      .rep_row_en(m_ram2_rep_row_en),
      .rep_row(m_ram2_rep_row),
      .rep_io_en(m_ram2_rep_io_en),
      .rep_io(m_ram2_rep_io)
  );

  alb_tb_mbist_mem #(
      .INDEX(3),
      .WORDS(256),
      .WIDTH(16),
      .MUX_LOG2(2),
      .SPARE_ROWS(0),
      .SPARE_IOS(0),
      .READ_LAT(1),
      .ROW_W(6),
      .IO_W(4)
  ) u_mem3 (
      .clk(clk),
      .checks_on(checks_on),
      .mbist_active(mbist_active),
      .run_enabled(run_enabled[3]),
      .random_traffic(random_traffic),
      .held_write(held_write),
      .s_ce(s_ram3_ce),
      .s_we(s_ram3_we),
      .s_addr(s_ram3_addr),
      .s_wdata(s_ram3_wdata),
      .s_wmask(s_ram3_wmask),
      .s_rdata(s_ram3_rdata),
      .m_ce(m_ram3_ce),
      .m_we(m_ram3_we),
      .m_addr(m_ram3_addr),
      .m_wdata(m_ram3_wdata),
      .m_wmask(m_ram3_wmask),
      .m_rdata(m_ram3_rdata),
      .rep_row_en(m_ram3_rep_row_en),
      .rep_row(m_ram3_rep_row),
      .rep_io_en(m_ram3_rep_io_en),
      .rep_io(m_ram3_rep_io)
  );

  // Repair port pins of every SRAM, as the SRAM models see them.
  task automatic print_pins(input [8*32-1:0] tag);
    $display("PINS %0s 0 %0h %0h %0h %0h", tag, m_ram0_rep_row_en, m_ram0_rep_row,
             m_ram0_rep_io_en, m_ram0_rep_io);
    $display("PINS %0s 1 %0h %0h %0h %0h", tag, m_ram1_rep_row_en, m_ram1_rep_row,
             m_ram1_rep_io_en, m_ram1_rep_io);
    $display("PINS %0s 2 %0h %0h %0h %0h", tag, m_ram2_rep_row_en, m_ram2_rep_row,
             m_ram2_rep_io_en, m_ram2_rep_io);
    $display("PINS %0s 3 %0h %0h %0h %0h", tag, m_ram3_rep_row_en, m_ram3_rep_row,
             m_ram3_rep_io_en, m_ram3_rep_io);
  endtask

  // SRAM models: initial content and faults again from their files (sense latches stay).
  task automatic load_srams;
    u_mem0.load_sram();
    u_mem1.load_sram();
    u_mem2.load_sram();
    u_mem3.load_sram();
  endtask

  // Held-request counts of every SRAM side since the start.
  task automatic print_held(input [8*32-1:0] tag);
    $display("HELD %0s 0 %0d %0d %0d", tag, u_mem0.held_cycles, u_mem0.held_reached,
             u_mem0.test_mode_cycles);
    $display("HELD %0s 1 %0d %0d %0d", tag, u_mem1.held_cycles, u_mem1.held_reached,
             u_mem1.test_mode_cycles);
    $display("HELD %0s 2 %0d %0d %0d", tag, u_mem2.held_cycles, u_mem2.held_reached,
             u_mem2.test_mode_cycles);
    $display("HELD %0s 3 %0d %0d %0d", tag, u_mem3.held_cycles, u_mem3.held_reached,
             u_mem3.test_mode_cycles);
  endtask

  // Test ops and the idle gaps between them at every SRAM's pins, in its last test-mode span.
  task automatic print_gaps(input [8*32-1:0] tag);
    u_mem0.print_gaps(tag);
    u_mem1.print_gaps(tag);
    u_mem2.print_gaps(tag);
    u_mem3.print_gaps(tag);
  endtask
