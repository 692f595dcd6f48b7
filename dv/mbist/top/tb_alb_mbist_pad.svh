// alb_mbist_pad and its SRAM sides, for tb_alb_mbist_top (included in the bench module).

  // SRAM 0: 256 x 8, mux 4, 1 spare row, 1 spare IO, read latency 1
  wire s_ram0_ce;
  wire s_ram0_we;
  wire [7:0] s_ram0_addr;
  wire [7:0] s_ram0_wdata;
  wire [7:0] s_ram0_wmask;
  wire [7:0] s_ram0_rdata;
  wire m_ram0_ce;
  wire m_ram0_we;
  wire [7:0] m_ram0_addr;
  wire [7:0] m_ram0_wdata;
  wire [7:0] m_ram0_wmask;
  wire [7:0] m_ram0_rdata;
  wire [0:0] m_ram0_rep_row_en;
  wire [5:0] m_ram0_rep_row;
  wire [0:0] m_ram0_rep_io_en;
  wire [2:0] m_ram0_rep_io;

  alb_mbist_pad u_dut (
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
      .m_ram0_rep_io(m_ram0_rep_io)
  );

  alb_tb_mbist_mem #(
      .INDEX(0),
      .WORDS(256),
      .WIDTH(8),
      .MUX_LOG2(2),
      .SPARE_ROWS(1),
      .SPARE_IOS(1),
      .READ_LAT(1),
      .ROW_W(6),
      .IO_W(3)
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

  // Repair port pins of every SRAM, as the SRAM models see them.
  task automatic print_pins(input [8*32-1:0] tag);
    $display("PINS %0s 0 %0h %0h %0h %0h", tag, m_ram0_rep_row_en, m_ram0_rep_row,
             m_ram0_rep_io_en, m_ram0_rep_io);
  endtask

  // SRAM models: initial content and faults again from their files (sense latches stay).
  task automatic load_srams;
    u_mem0.load_sram();
  endtask

  // Held-request counts of every SRAM side since the start.
  task automatic print_held(input [8*32-1:0] tag);
    $display("HELD %0s 0 %0d %0d %0d", tag, u_mem0.held_cycles, u_mem0.held_reached,
             u_mem0.test_mode_cycles);
  endtask

  // Test ops and the idle gaps between them at every SRAM's pins, in its last test-mode span.
  task automatic print_gaps(input [8*32-1:0] tag);
    u_mem0.print_gaps(tag);
  endtask
