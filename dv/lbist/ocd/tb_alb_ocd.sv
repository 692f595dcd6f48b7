// OpenOCD bench: alb_lbist_mcu with behavioural chains (or, with ALB_FIXTURE, the multiplier
// fixture) and clock gates, its TAP driven by OpenOCD over remote_bitbang (alb_rbb.c).
// clk runs freely; each bitbang command takes one clk.
`timescale 1ns / 1ps

module tb_alb_ocd;

  localparam integer NUM_CHAINS = 32;
  localparam integer NUM_DOMAINS = 4;
  localparam integer MAX_CELLS = 64;  // room for chains longer than the 12 configured
  localparam integer DEFAULT_CELLS = 12;
  localparam integer CLK_HALF_NS = 10;  // 50 MHz
  localparam integer POLL_GAP = 8;  // clk cycles between socket reads while idle
  localparam integer ACCEPT_TIMEOUT_MS = 30000;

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

  // ---------------------------------------------------------------- clock gates and chains
  wire [NUM_DOMAINS-1:0] gclk;
  logic [15:0] chain_cells[NUM_CHAINS];

  genvar gd;
  genvar gc;
  generate
    for (gd = 0; gd < NUM_DOMAINS; gd = gd + 1) begin : g_icg
      alb_tb_icg u_icg (
          .clk (clk),
          .en  (clk_en[gd]),
          .gclk(gclk[gd])
      );
    end
  endgenerate

`ifdef ALB_FIXTURE
  // Fixture: 16x16 multiplier on 32 chains of 12 cells over the four gated clocks.
  // +stuck_so=<c> holds chain_so[c] at 0 for the whole run (a broken chain).
  // +stuck_d=<k> [+stuck_d_value=<v>] holds the functional input d of multiplier cell k at v
  // (default 0): a stuck-at fault that only capture sees, so the flush passes and the run FAILs.
  localparam integer FX_WIDTH = 16;
  localparam integer FX_CHAIN_LEN = 12;
  localparam integer FX_MUL_CELLS = 22 * FX_WIDTH + 13;  // fixture, "Cell layout and counts"
  wire  [NUM_CHAINS-1:0] fx_chain_so;
  logic [NUM_CHAINS-1:0] stuck_so_mask;

  initial begin : stuck_so_arg
    integer stuck_chain;
    stuck_so_mask = '0;
    if ($value$plusargs("stuck_so=%d", stuck_chain)) begin
      if (stuck_chain < 0 || stuck_chain >= NUM_CHAINS)
        $fatal(1, "stuck_so chain %0d out of range", stuck_chain);
      stuck_so_mask[stuck_chain] = 1'b1;
    end
  end

  alb_fx_top #(
      .WIDTH(FX_WIDTH),
      .NUM_CHAINS(NUM_CHAINS),
      .CHAIN_LEN(FX_CHAIN_LEN),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_fixture (
      .gclk(gclk),
      .scan_en(scan_en),
      .chain_si(chain_si),
      .chain_so(fx_chain_so)
  );

  assign chain_so = fx_chain_so & ~stuck_so_mask;

  integer stuck_d_cell;
  logic   stuck_d_value;
  logic   stuck_d_read;

  initial begin : stuck_d_arg
    integer value;
    stuck_d_cell = -1;
    value = 0;
    if ($value$plusargs("stuck_d=%d", stuck_d_cell)) begin
      if (stuck_d_cell < 0 || stuck_d_cell >= FX_MUL_CELLS)
        $fatal(1, "stuck_d cell %0d out of range 0..%0d", stuck_d_cell, FX_MUL_CELLS - 1);
      void'($value$plusargs("stuck_d_value=%d", value));
      if (value != 0 && value != 1) $fatal(1, "stuck_d_value %0d is not 0 or 1", value);
    end
    stuck_d_value = value[0];
    stuck_d_read  = 1'b1;
  end

  // A force per cell: generate blocks take only constant indices.
  genvar gk;
  generate
    for (gk = 0; gk < FX_MUL_CELLS; gk = gk + 1) begin : g_stuck_d
      initial begin
        wait (stuck_d_read === 1'b1);
        if (stuck_d_cell == gk) force u_fixture.u_mul.g_cell[gk].u_cell.d = stuck_d_value;
      end
    end
  endgenerate
`else
  generate
    for (gc = 0; gc < NUM_CHAINS; gc = gc + 1) begin : g_chain
      alb_tb_chain #(
          .CHAIN_INDEX(gc),
          .MAX_CELLS  (MAX_CELLS)
      ) u_chain (
          .gclk(gclk[gc%NUM_DOMAINS]),
          .scan_en(scan_en),
          .si(chain_si[gc]),
          .length(chain_cells[gc]),
          .so(chain_so[gc])
      );
    end
  endgenerate
`endif

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_NS) clk = ~clk;
  end

  // ---------------------------------------------------------------- bitbang command loop
  logic por_n;  // power-on reset of the bench
  logic srst;  // system reset requested by the client
  assign rst_n = por_n & ~srst;

  initial begin : bitbang
    integer port;
    integer cells;
    integer max_cycles;
    integer cycles;
    integer idle_wait;
    integer commands;
    integer cmd;
    integer c;
    string  port_file;

    por_n = 1'b0;
    srst = 1'b0;
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    trst_n = 1'b0;

    cells = DEFAULT_CELLS;
    void'($value$plusargs("chain_cells=%d", cells));
    for (c = 0; c < NUM_CHAINS; c = c + 1) begin
      integer given;
      given = cells;
      void'($value$plusargs($sformatf("chain_cells_%0d=%%d", c), given));
      if (given < 1 || given > MAX_CELLS) $fatal(1, "chain %0d: %0d cells out of range", c, given);
      chain_cells[c] = given[15:0];
    end
    max_cycles = 20_000_000;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    port = 0;
    void'($value$plusargs("rbb_port=%d", port));
    port_file = "";
    void'($value$plusargs("rbb_port_file=%s", port_file));

    // Power-on: TRST* and clk reset together, TRST* released first.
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
