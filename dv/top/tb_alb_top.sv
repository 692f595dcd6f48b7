// Top-level bench of Alphecca-LBIST: the block with behavioural chains and clock gates, driven
// over JTAG from a case file (+case=<path>) whose expected values come from the model.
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
  localparam integer MASK_ENTRIES = 16;
  localparam integer CKPT_DEPTH = 16;
  localparam integer PATTERN_W = 16;
`elsif ALB_CFG_PAD
  localparam integer NUM_CHAINS = 4;
  localparam integer MAX_CHAIN_LEN = 64;
  localparam integer PRPG_W = 32;
  localparam integer MISR_W = 32;
  localparam integer NUM_DOMAINS = 1;
  localparam integer MASK_ENTRIES = 4;
  localparam integer CKPT_DEPTH = 8;
  localparam integer PATTERN_W = 16;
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
`endif
  localparam [31:0] IDCODE_VALUE = 32'h1A1B_0001;

  `include "alb_defs.vh"

  localparam integer MAX_CELLS = MAX_CHAIN_LEN + 40;  // room for chains longer than configured
  localparam integer MAX_MASKS = 2 * MASK_ENTRIES;  // a case may overfill the table
  localparam integer CLK_HALF_NS = 10;  // 50 MHz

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
`endif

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

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_NS) clk = ~clk;
  end

  // ---------------------------------------------------------------- case file contents
  reg [8*64-1:0] case_name;
  integer cfg_patterns;
  reg [63:0] cfg_seed;
  reg [63:0] cfg_poly;
  integer cfg_chain_len;
  integer cfg_div;
  integer cfg_klog;
  integer cfg_settle;
  integer case_cells;
  integer chain_cells_given[NUM_CHAINS];  // per-chain cell count, -1 for the default
  integer num_masks;
  integer mask_chain[MAX_MASKS];
  integer mask_first[MAX_MASKS];
  integer mask_last[MAX_MASKS];
  reg load_final;
  reg [63:0] load_final_sig;
  reg load_ckpt[CKPT_DEPTH];
  reg [63:0] load_ckpt_sig[CKPT_DEPTH];
  integer exp_state;
  integer exp_verdict;
  integer exp_err_code;
  integer exp_err_chain;
  integer exp_err_phase;
  integer exp_fail_final;
  integer exp_fail_ckpt;
  integer exp_win_first;
  integer exp_win_last;
  integer exp_access;
  integer exp_progress;
  integer exp_final_valid;
  reg [63:0] exp_final_sig;
  reg exp_ckpt_valid[CKPT_DEPTH];
  reg [63:0] exp_ckpt_sig[CKPT_DEPTH];
  reg exp_chain_given[NUM_CHAINS];
  integer exp_chain_len[NUM_CHAINS];
  integer exp_chain_code[NUM_CHAINS];
  integer exp_shift_pulses;
  integer exp_capture_pulses;
  integer exp_active;
  integer max_cycles;

  task automatic read_case;
    reg [8*1024-1:0] path;
    reg [8*1024-1:0] line;
    reg [8*32-1:0] key;
    reg [63:0] value;
    integer fd;
    integer n;
    integer a;
    integer b;
    integer c;
    integer i;
    begin
      if (!$value$plusargs("case=%s", path)) $fatal(1, "no +case=<path>");
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open case file %0s", path);
      case_name = "unnamed";
      cfg_patterns = -1;
      cfg_seed = 64'd0;
      cfg_poly = 64'd0;
      cfg_chain_len = 0;
      cfg_div = 0;
      cfg_klog = 0;
      cfg_settle = 0;
      case_cells = -1;
      num_masks = 0;
      load_final = 1'b0;
      load_final_sig = 64'd0;
      for (i = 0; i < CKPT_DEPTH; i = i + 1) begin
        load_ckpt[i] = 1'b0;
        load_ckpt_sig[i] = 64'd0;
        exp_ckpt_valid[i] = 1'b0;
        exp_ckpt_sig[i] = 64'd0;
      end
      for (i = 0; i < NUM_CHAINS; i = i + 1) begin
        exp_chain_given[i] = 1'b0;
        exp_chain_len[i] = 0;
        exp_chain_code[i] = 0;
        chain_cells_given[i] = -1;
      end
      exp_state = -1;
      exp_verdict = -1;
      exp_err_code = -1;
      exp_err_chain = 0;
      exp_err_phase = 0;
      exp_fail_final = 0;
      exp_fail_ckpt = 0;
      exp_win_first = 0;
      exp_win_last = 0;
      exp_access = 0;
      exp_progress = -1;
      exp_final_valid = -1;
      exp_final_sig = 64'd0;
      exp_shift_pulses = -1;
      exp_capture_pulses = -1;
      exp_active = -1;
      max_cycles = 0;
      while (!$feof(
          fd
      )) begin
        line = 0;
        n = $fgets(line, fd);
        key = 0;
        if (n > 0) n = $sscanf(line, "%s", key);
        if (n <= 0) begin
          // blank line
        end else if (key == "name") begin
          n = $sscanf(line, "%s %s", key, case_name);
        end else if (key == "mask") begin
          n = $sscanf(line, "%s %d %d %d", key, a, b, c);
          if (n != 4 || num_masks >= MAX_MASKS) $fatal(1, "bad mask line: %0s", line);
          mask_chain[num_masks] = a;
          mask_first[num_masks] = b;
          mask_last[num_masks] = c;
          num_masks = num_masks + 1;
        end else if (key == "expect_ckpt" || key == "exp_ckpt") begin
          n = $sscanf(line, "%s %d %h", key, a, value);
          if (n != 3 || a < 0 || a >= CKPT_DEPTH) $fatal(1, "bad checkpoint line: %0s", line);
          if (key == "expect_ckpt") begin
            load_ckpt[a] = 1'b1;
            load_ckpt_sig[a] = value;
          end else begin
            exp_ckpt_valid[a] = 1'b1;
            exp_ckpt_sig[a]   = value;
          end
        end else if (key == "chain_cells") begin
          n = $sscanf(line, "%s %d %d", key, a, b);
          if (n != 3 || a < 0 || a >= NUM_CHAINS) $fatal(1, "bad chain_cells line: %0s", line);
          chain_cells_given[a] = b;
        end else if (key == "exp_chain") begin
          n = $sscanf(line, "%s %d %d %d", key, a, b, c);
          if (n != 4 || a < 0 || a >= NUM_CHAINS) $fatal(1, "bad chain line: %0s", line);
          exp_chain_given[a] = 1'b1;
          exp_chain_len[a]   = b;
          exp_chain_code[a]  = c;
        end else if (key == "seed" || key == "poly" || key == "expect_final" ||
                     key == "exp_final_sig") begin
          n = $sscanf(line, "%s %h", key, value);
          if (n != 2) $fatal(1, "bad line: %0s", line);
          if (key == "seed") cfg_seed = value;
          else if (key == "poly") cfg_poly = value;
          else if (key == "exp_final_sig") exp_final_sig = value;
          else begin
            load_final = 1'b1;
            load_final_sig = value;
          end
        end else begin
          n = $sscanf(line, "%s %d", key, a);
          if (n != 2) $fatal(1, "bad line: %0s", line);
          if (key == "patterns") cfg_patterns = a;
          else if (key == "chain_len") cfg_chain_len = a;
          else if (key == "div") cfg_div = a;
          else if (key == "klog") cfg_klog = a;
          else if (key == "settle") cfg_settle = a;
          else if (key == "cells") case_cells = a;
          else if (key == "exp_state") exp_state = a;
          else if (key == "exp_verdict") exp_verdict = a;
          else if (key == "exp_err_code") exp_err_code = a;
          else if (key == "exp_err_chain") exp_err_chain = a;
          else if (key == "exp_err_phase") exp_err_phase = a;
          else if (key == "exp_fail_final") exp_fail_final = a;
          else if (key == "exp_fail_ckpt") exp_fail_ckpt = a;
          else if (key == "exp_win_first") exp_win_first = a;
          else if (key == "exp_win_last") exp_win_last = a;
          else if (key == "exp_access") exp_access = a;
          else if (key == "exp_progress") exp_progress = a;
          else if (key == "exp_final_valid") exp_final_valid = a;
          else if (key == "exp_shift_pulses") exp_shift_pulses = a;
          else if (key == "exp_capture_pulses") exp_capture_pulses = a;
          else if (key == "exp_active") exp_active = a;
          else if (key == "max_cycles") max_cycles = a;
          else $fatal(1, "unknown case key: %0s", line);
        end
      end
      $fclose(fd);
      if (cfg_patterns < 0 || exp_state < 0 || exp_verdict < 0 || exp_err_code < 0 ||
          exp_progress < 0 || exp_final_valid < 0 || exp_shift_pulses < 0 ||
          exp_capture_pulses < 0 || exp_active < 0)
        $fatal(1, "case file %0s lacks a config or expected field", path);
      if (case_cells < 0) case_cells = cfg_chain_len;
      if ($value$plusargs("chain_cells=%d", a)) case_cells = a;
      for (i = 0; i < NUM_CHAINS; i = i + 1) begin
        if (chain_cells_given[i] < 0) chain_cells_given[i] = case_cells;
        if (chain_cells_given[i] < 1 || chain_cells_given[i] > MAX_CELLS)
          $fatal(1, "chain %0d cells %0d out of range", i, chain_cells_given[i]);
      end
    end
  endtask

  // ---------------------------------------------------------------- monitor of the chip outputs
  // Counts and checks pulses against the pattern timing of the specification, from reset release.
  logic monitor_on;
  integer cycle_count;
  integer shift_pulses[NUM_DOMAINS];
  integer capture_pulses[NUM_DOMAINS];
  integer gclk_edges[NUM_DOMAINS];
  integer active_cycles;
  integer active_age;
  integer se_age;
  logic se_prev;
  logic pulse_prev;
  logic after_capture;
  integer last_shift_cycle;
  integer last_capture_cycle;
  integer launch_cycle[NUM_DOMAINS];
  logic launch_pending[NUM_DOMAINS];
  integer launches;
  integer settle_cycles;
  integer shift_div;
  integer pattern_period;

  task automatic monitor_reset;
    integer d;
    begin
      cycle_count = 0;
      active_cycles = 0;
      active_age = 0;
      se_age = 1000;
      se_prev = 1'b0;
      pulse_prev = 1'b0;
      after_capture = 1'b0;
      last_shift_cycle = -1;
      last_capture_cycle = -1;
      launches = 0;
      for (d = 0; d < NUM_DOMAINS; d = d + 1) begin
        shift_pulses[d] = 0;
        capture_pulses[d] = 0;
        gclk_edges[d] = 0;
        launch_cycle[d] = -1;
        launch_pending[d] = 1'b0;
      end
    end
  endtask

  always @(posedge clk) begin : monitor
    integer d;
    if (monitor_on) begin
      cycle_count = cycle_count + 1;
      if (max_cycles > 0 && cycle_count > max_cycles)
        $fatal(1, "%0s: watchdog, %0d clk cycles", case_name, cycle_count);
      if (lbist_active) begin
        active_cycles = active_cycles + 1;
        active_age = active_age + 1;
      end else begin
        active_age = 0;
        if (clk_en != 0 || scan_en)
          $fatal(
              1,
              "%0s: clk_en %b scan_en %b while lbist_active low (cycle %0d)",
              case_name,
              clk_en,
              scan_en,
              cycle_count
          );
      end
      se_age = (scan_en == se_prev) ? se_age + 1 : 1;
      if (scan_en != se_prev && pulse_prev)
        $fatal(
            1,
            "%0s: scan_en changed on an edge that carries a pulse (cycle %0d)",
            case_name,
            cycle_count
        );
      if (clk_en != 0 && active_age < 3)
        $fatal(
            1,
            "%0s: pulse %0d cycles after lbist_active rose (cycle %0d)",
            case_name,
            active_age,
            cycle_count
        );
      if (clk_en != 0 && scan_en) begin
        if (clk_en != {NUM_DOMAINS{1'b1}})
          $fatal(
              1,
              "%0s: shift pulse on clk_en %b, not on every domain (cycle %0d)",
              case_name,
              clk_en,
              cycle_count
          );
        if (after_capture) begin
          if (se_age < settle_cycles)
            $fatal(
                1,
                "%0s: first shift %0d cycles after scan_en rose, settle %0d (cycle %0d)",
                case_name,
                se_age,
                settle_cycles,
                cycle_count
            );
          if (cycle_count - last_capture_cycle != settle_cycles + shift_div)
            $fatal(
                1,
                "%0s: first shift %0d cycles after the last capture, expected %0d",
                case_name,
                cycle_count - last_capture_cycle,
                settle_cycles + shift_div
            );
        end
        after_capture = 1'b0;
        last_shift_cycle = cycle_count;
        for (d = 0; d < NUM_DOMAINS; d = d + 1) shift_pulses[d] = shift_pulses[d] + 1;
      end
      if (clk_en != 0 && !scan_en) begin
        if ((clk_en & (clk_en - 1'b1)) != 0)
          $fatal(
              1,
              "%0s: capture-mode pulse on several domains, clk_en %b (cycle %0d)",
              case_name,
              clk_en,
              cycle_count
          );
        if (se_age < settle_cycles)
          $fatal(
              1,
              "%0s: capture pulse %0d cycles after scan_en fell, settle %0d (cycle %0d)",
              case_name,
              se_age,
              settle_cycles,
              cycle_count
          );
        for (d = 0; d < NUM_DOMAINS; d = d + 1) begin
          if (clk_en[d]) begin
            capture_pulses[d] = capture_pulses[d] + 1;
            if (!launch_pending[d]) begin
              // launch of domain d: domain 0 at s + 1 after the last shift, then every 2 cycles
              if (d == 0) begin
                if (cycle_count - last_shift_cycle != settle_cycles + 1)
                  $fatal(
                      1,
                      "%0s: launch %0d cycles after the last shift, expected %0d",
                      case_name,
                      cycle_count - last_shift_cycle,
                      settle_cycles + 1
                  );
                if (launches > 0 && cycle_count - launch_cycle[0] != pattern_period)
                  $fatal(
                      1,
                      "%0s: pattern period %0d cycles, expected %0d (pattern %0d)",
                      case_name,
                      cycle_count - launch_cycle[0],
                      pattern_period,
                      launches
                  );
                launches = launches + 1;
              end else if (cycle_count - launch_cycle[d-1] != 2) begin
                $fatal(1, "%0s: launch of domain %0d %0d cycles after domain %0d, expected 2",
                       case_name, d, cycle_count - launch_cycle[d-1], d - 1);
              end
              launch_cycle[d]   = cycle_count;
              launch_pending[d] = 1'b1;
            end else begin
              if (cycle_count != launch_cycle[d] + 1)
                $fatal(
                    1, "%0s: capture of domain %0d not in the cycle after its launch", case_name, d
                );
              launch_pending[d] = 1'b0;
            end
          end else if (launch_pending[d]) begin
            $fatal(1, "%0s: domain %0d launched without capture", case_name, d);
          end
        end
        after_capture = 1'b1;
        last_capture_cycle = cycle_count;
      end
      se_prev = scan_en;
      pulse_prev = (clk_en != 0);
    end
  end

  generate
    for (gd = 0; gd < NUM_DOMAINS; gd = gd + 1) begin : g_gclk_count
      always @(posedge gclk[gd]) begin
        if (monitor_on) gclk_edges[gd] = gclk_edges[gd] + 1;
      end
    end
  endgenerate

  // ---------------------------------------------------------------- JTAG access helpers
  logic [JTAG_MAX_DR-1:0] dr_in;
  logic [JTAG_MAX_DR-1:0] dr_out;
  logic [JTAG_MAX_DR-1:0] status;
  reg [IR_W-1:0] current_ir;

  task automatic check_value(input [8*40-1:0] field, input [63:0] got, input [63:0] expected);
    begin
      if (got !== expected)
        $fatal(1, "%0s: %0s is 0x%0h, expected 0x%0h", case_name, field, got, expected);
    end
  endtask

  task automatic check_count(input [8*40-1:0] field, input integer got, input integer expected);
    begin
      if (got != expected)
        $fatal(1, "%0s: %0s is %0d, expected %0d", case_name, field, got, expected);
    end
  endtask

  task automatic select_ir(input [IR_W-1:0] ir);
    bit [4:0] ir_capture;
    begin
      if (ir != current_ir) begin
        jtag_ir_scan(ir, ir_capture);
        check_value("IR capture", {59'd0, ir_capture}, {59'd0, IR_CAPTURE});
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

  // A write scan captures the result of the previous update; STATUS then shows this one's.
  task automatic write_dr(input [8*24-1:0] reg_name, input [IR_W-1:0] ir, input integer len);
    begin
      select_ir(ir);
      jtag_dr_scan(len, dr_in, dr_out);
      check_value({reg_name, " capture"}, {62'd0, dr_out[F_RESULT+:RESULT_W]}, {62'd0, RES_OK});
      read_status;
      check_value({reg_name, " result"}, {62'd0, status[F_RESULT+:RESULT_W]}, {62'd0, RES_OK});
    end
  endtask

  // Fields that come through the status snapshot may lag an update by a few TCKs: re-read.
  task automatic wait_status(input [8*40-1:0] field, input integer lsb, input integer width,
                             input [63:0] expected);
    integer tries;
    reg [63:0] got;
    begin
      tries = 0;
      got   = status[lsb+:64] & ((64'd1 << width) - 1);
      while (got != expected && tries < 8) begin
        read_status;
        got   = status[lsb+:64] & ((64'd1 << width) - 1);
        tries = tries + 1;
      end
      check_value(field, got, expected);
    end
  endtask

  task automatic diag_read(input [DIAG_IDX_W-1:0] index, output [DIAG_DATA_W-1:0] data);
    integer tries;
    begin
      select_ir(IR_DIAG);
      dr_in = 0;
      dr_in[DIAG_INDEX_LSB+:DIAG_IDX_W] = index;
      jtag_dr_scan(DIAG_LEN, dr_in, dr_out);  // writes the index
      tries = 0;
      dr_out[DIAG_ECHO_LSB+:DIAG_IDX_W] = ~index;
      while (dr_out[DIAG_ECHO_LSB+:DIAG_IDX_W] != index) begin
        if (tries == 32) $fatal(1, "%0s: DIAG echo never showed index 0x%0h", case_name, index);
        jtag_dr_scan(DIAG_LEN, dr_in, dr_out);
        tries = tries + 1;
      end
      data = dr_out[DIAG_DATA_LSB+:DIAG_DATA_W];
    end
  endtask

  // ---------------------------------------------------------------- test sequence
  initial begin : test
    integer i;
    integer polls;
    integer poll_limit;
    integer start_cycle;
    integer run_cycles;
    integer tck_half_ns;
    reg [DIAG_DATA_W-1:0] item;
    reg [7:0] index;

    monitor_on = 1'b0;
    monitor_reset;
    current_ir = IR_IDCODE;
    rst_n = 1'b0;
    read_case;
    for (i = 0; i < NUM_CHAINS; i = i + 1) chain_cells[i] = chain_cells_given[i][15:0];
    shift_div = cfg_div + 1;
    settle_cycles = cfg_settle + 1;
    pattern_period = cfg_chain_len * shift_div + 2 * settle_cycles + 2 * NUM_DOMAINS;
    run_cycles = 2 * FLUSH_SHIFTS * shift_div + (cfg_patterns + 1) * pattern_period;

    // Resets: clk reset and TRST* together, then a TMS reset with the clk side running.
    tck_half_ns = 25;
    if ($value$plusargs("tck_half_ns=%d", tck_half_ns)) begin
      if (tck_half_ns < 2 * CLK_HALF_NS) $fatal(1, "TCK must be at most f_clk / 2");
    end
    jtag_init();
    jtag_set_half_period(tck_half_ns);
    // budget: the run, plus the JTAG traffic, which scales with the TCK period
    if (max_cycles == 0) max_cycles = 2 * run_cycles + 8000 * tck_half_ns;
    repeat (4) @(posedge clk);
    jtag_reset_trst(200);
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    monitor_on = 1'b1;
    jtag_reset_tms();
    current_ir = IR_IDCODE;

    // IDCODE is selected by Test-Logic-Reset.
    dr_in = 0;
    jtag_dr_scan(IDCODE_LEN, dr_in, dr_out);
    check_value("IDCODE", {32'd0, dr_out[31:0]}, {32'd0, IDCODE_VALUE});

    read_status;
    check_value("initial result", {62'd0, status[F_RESULT+:RESULT_W]}, {62'd0, RES_OK});
    check_value("initial state", {60'd0, status[F_STATE+:STATE_W]}, {60'd0, ST_IDLE});
    check_value("initial verdict", {62'd0, status[F_VERDICT+:VERDICT_W]}, {62'd0, VERDICT_NONE});
    check_value("initial err_code", {60'd0, status[F_ERR_CODE+:ERR_W]}, {60'd0, ERR_NONE});
    // the TMS reset was seen by the clk side
    wait_status("initial access", F_ACCESS, ACC_W, 64'd1 << ACC_TAP_RESET);

    // CONFIG empties the mask table and the expected store and clears the access flags.
    dr_in = 0;
    dr_in[CFG_PATTERNS_LSB+:PATTERN_W] = cfg_patterns[PATTERN_W-1:0];
    dr_in[CFG_SEED_LSB+:PRPG_W] = cfg_seed[PRPG_W-1:0];
    dr_in[CFG_POLY_LSB+:PRPG_W] = cfg_poly[PRPG_W-1:0];
    dr_in[CFG_CHAIN_LEN_LSB+:CHAIN_LEN_W] = cfg_chain_len[CHAIN_LEN_W-1:0];
    dr_in[CFG_DIV_LSB+:DIV_W] = cfg_div[DIV_W-1:0];
    dr_in[CFG_KLOG_LSB+:KLOG_W] = cfg_klog[KLOG_W-1:0];
    dr_in[CFG_SETTLE_LSB+:SETTLE_W] = cfg_settle[SETTLE_W-1:0];
    write_dr("CONFIG", IR_CONFIG, CFG_LEN);
    wait_status("access after CONFIG", F_ACCESS, ACC_W, 64'd0);
    check_value("state after CONFIG", {60'd0, status[F_STATE+:STATE_W]}, {60'd0, ST_IDLE});

    for (i = 0; i < num_masks; i = i + 1) begin
      dr_in = 0;
      dr_in[MASK_OP_LSB+:MASK_OP_W] = MASK_OP_ADD;
      dr_in[MASK_CHAIN_LSB+:CHAIN_IDX_W] = mask_chain[i][CHAIN_IDX_W-1:0];
      dr_in[MASK_FIRST_LSB+:PATTERN_W] = mask_first[i][PATTERN_W-1:0];
      dr_in[MASK_LAST_LSB+:PATTERN_W] = mask_last[i][PATTERN_W-1:0];
      write_dr("MASK", IR_MASK, MASK_LEN);
    end
    for (i = 0; i < CKPT_DEPTH; i = i + 1) begin
      if (load_ckpt[i]) begin
        dr_in = 0;
        dr_in[EXP_FINAL_BIT] = 1'b0;
        dr_in[EXP_INDEX_LSB+:CKPT_IDX_W] = i[CKPT_IDX_W-1:0];
        dr_in[EXP_SIG_LSB+:MISR_W] = load_ckpt_sig[i][MISR_W-1:0];
        write_dr("EXPECT checkpoint", IR_EXPECT, EXP_LEN);
      end
    end
    if (load_final) begin
      dr_in = 0;
      dr_in[EXP_FINAL_BIT] = 1'b1;
      dr_in[EXP_SIG_LSB+:MISR_W] = load_final_sig[MISR_W-1:0];
      write_dr("EXPECT final", IR_EXPECT, EXP_LEN);
    end

    // RUN, then poll STATUS until DONE.
    dr_in = 0;
    dr_in[CTL_RUN_BIT] = 1'b1;
    start_cycle = cycle_count;
    write_dr("CONTROL", IR_CONTROL, CTL_LEN);
    poll_limit = 20000 + 2 * run_cycles;
    polls = 0;
    while (status[F_STATE+:STATE_W] != ST_DONE) begin
      if (cycle_count - start_cycle > poll_limit)
        $fatal(
            1,
            "%0s: watchdog, no DONE after %0d clk cycles (state %0d, %0d polls)",
            case_name,
            cycle_count - start_cycle,
            status[F_STATE+:STATE_W],
            polls
        );
      read_status;
      polls = polls + 1;
    end
    $display("%0s: DONE after %0d clk cycles, %0d polls", case_name, cycle_count - start_cycle,
             polls);
    read_status;  // a second copy, with the progress count settled

    check_value("result", {62'd0, status[F_RESULT+:RESULT_W]}, {62'd0, RES_OK});
    check_value("state", {60'd0, status[F_STATE+:STATE_W]}, exp_state);
    check_value("verdict", {62'd0, status[F_VERDICT+:VERDICT_W]}, exp_verdict);
    check_value("err_code", {60'd0, status[F_ERR_CODE+:ERR_W]}, exp_err_code);
    check_value("err_chain", {{(64 - CHAIN_IDX_W) {1'b0}}, status[F_ERR_CHAIN+:CHAIN_IDX_W]},
                exp_err_chain);
    check_value("err_phase", {63'd0, status[F_ERR_PHASE]}, exp_err_phase);
    check_value("fail_final", {63'd0, status[F_FAIL_FINAL]}, exp_fail_final);
    check_value("fail_ckpt", {{(64 - CKPT_IDX_W) {1'b0}}, status[F_FAIL_CKPT+:CKPT_IDX_W]},
                exp_fail_ckpt);
    check_value("win_first", {48'd0, status[F_WIN_FIRST+:PATTERN_W]}, exp_win_first);
    check_value("win_last", {48'd0, status[F_WIN_LAST+:PATTERN_W]}, exp_win_last);
    check_value("access", {60'd0, status[F_ACCESS+:ACC_W]}, exp_access);
    check_value("progress", {48'd0, status[F_PROGRESS+:PATTERN_W]}, exp_progress);

    // Pulses issued, from the specification's pattern and flush counts.
    for (i = 0; i < NUM_DOMAINS; i = i + 1) begin
      check_count("shift pulses", shift_pulses[i], exp_shift_pulses);
      check_count("capture pulses", capture_pulses[i], exp_capture_pulses);
      check_count("gated clock edges", gclk_edges[i], exp_shift_pulses + exp_capture_pulses);
    end
    check_count("launches timed", launches, exp_capture_pulses / 2);
    if (exp_active == 0) check_count("lbist_active cycles", active_cycles, 0);
    else if (active_cycles < exp_shift_pulses + exp_capture_pulses)
      $fatal(
          1,
          "%0s: lbist_active high for %0d cycles, fewer than the %0d pulses",
          case_name,
          active_cycles,
          exp_shift_pulses + exp_capture_pulses
      );

    // DIAG: final signature, observed checkpoints, per-chain flush results.
    diag_read({DIAG_CLASS_FINAL, 6'd0}, item);
    check_value("final valid", {63'd0, item[DITEM_VALID_BIT]}, exp_final_valid);
    if (exp_final_valid != 0)
      check_value("final signature", {{(64 - MISR_W) {1'b0}}, item[MISR_W-1:0]}, exp_final_sig);
    for (i = 0; i < CKPT_DEPTH; i = i + 1) begin
      index = {DIAG_CLASS_CKPT, i[5:0]};
      diag_read(index, item);
      if (item[DITEM_VALID_BIT] !== exp_ckpt_valid[i])
        $fatal(
            1,
            "%0s: checkpoint %0d valid is %b, expected %b",
            case_name,
            i,
            item[DITEM_VALID_BIT],
            exp_ckpt_valid[i]
        );
      if (exp_ckpt_valid[i] && item[MISR_W-1:0] !== exp_ckpt_sig[i][MISR_W-1:0])
        $fatal(
            1,
            "%0s: checkpoint %0d signature is 0x%0h, expected 0x%0h",
            case_name,
            i,
            item[MISR_W-1:0],
            exp_ckpt_sig[i][MISR_W-1:0]
        );
    end
    for (i = 0; i < NUM_CHAINS; i = i + 1) begin
      if (exp_chain_given[i]) begin
        index = {DIAG_CLASS_CHAIN, i[5:0]};
        diag_read(index, item);
        if (item[DITEM_LEN_LSB+:MEAS_LEN_W] !== exp_chain_len[i][MEAS_LEN_W-1:0])
          $fatal(
              1,
              "%0s: chain %0d measured length %0d, expected %0d",
              case_name,
              i,
              item[DITEM_LEN_LSB+:MEAS_LEN_W],
              exp_chain_len[i]
          );
        if (item[DITEM_CODE_LSB+:ERR_W] !== exp_chain_code[i][ERR_W-1:0])
          $fatal(
              1,
              "%0s: chain %0d flush code %0d, expected %0d",
              case_name,
              i,
              item[DITEM_CODE_LSB+:ERR_W],
              exp_chain_code[i]
          );
      end
    end

    $display("TEST PASSED %0s", case_name);
    $finish;
  end

  /* verilator lint_on WIDTHEXPAND */

endmodule
