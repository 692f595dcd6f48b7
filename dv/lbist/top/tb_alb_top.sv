// Top-level bench of Alphecca-LBIST: the block with behavioural chains (or, with ALB_FIXTURE, the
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
  alb_fx_top #(
      .WIDTH(FX_WIDTH),
      .NUM_CHAINS(NUM_CHAINS),
      .CHAIN_LEN(FX_CHAIN_LEN),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_fixture (
      .gclk(gclk),
      .scan_en(scan_en),
      .chain_si(chain_si),
      .chain_so(chain_so)
  );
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

  // ---------------------------------------------------------------- case file contents
  reg [8*64-1:0] case_name;
  reg [8*32-1:0] scenario;
  integer cfg_patterns;
  reg [63:0] cfg_seed;
  reg [63:0] cfg_poly;
  integer cfg_chain_len;
  integer cfg_div;
  integer cfg_klog;
  integer cfg_settle;
  integer case_cells;
  integer chain_cells_given[NUM_CHAINS];  // per-chain cell count, -1 for the default
  integer chain_len_entry[NUM_CHAINS];  // CHAINLEN entry to write after CONFIG, -1 for none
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
  reg [63:0] exp_final_xbits;  // bits the four-state model leaves unknown
  reg [63:0] exp_ckpt_xbits[CKPT_DEPTH];
  logic [JTAG_MAX_DR-1:0] diag_x_ok;  // DIAG capture bits that may read X
  reg [63:0] exp_ckpt_sig[CKPT_DEPTH];
  reg exp_chain_given[NUM_CHAINS];
  integer exp_chain_len[NUM_CHAINS];
  integer exp_chain_code[NUM_CHAINS];
  integer exp_shift_pulses;
  integer exp_capture_pulses;
  integer exp_active;
  integer max_cycles;
  // scenario parameters
  integer stop_state;  // state the STOP strobe must land in (stop), or the reset trigger
  integer stop_occurrence;  // which visit of that state, 0 = first
  integer reset_delay;  // clk cycles into that visit before rst_n falls
  integer reset_cycles;  // clk cycles rst_n is held low
  integer case_tck_half_ns;
  integer tck_stop_ns;
  integer walk_len;
  integer walk_seed;
  integer cut_bits;  // bits before TRST* (trst_shift); bits of a short MASK or CHAINLEN scan
  integer tms_reset;  // mask_short, chainlen_short: TMS reset between the short scan and RUN
  integer min_progress_values;  // distinct intermediate progress readings required
  integer busy_chain;  // chainlen_busy: the entry written during the run
  integer busy_len;
  integer reset_ckpt_data;  // also check the checkpoint items' data after a reset, not only valid
  reg [63:0] expect2_final_sig;  // run_again: final expectation of the second run
  integer exp2_verdict;
  integer exp2_fail_final;
  integer exp2_fail_ckpt;
  integer exp2_win_first;
  integer exp2_win_last;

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
      scenario = "run";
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
        exp_ckpt_xbits[i] = 64'd0;
      end
      for (i = 0; i < NUM_CHAINS; i = i + 1) begin
        exp_chain_given[i] = 1'b0;
        exp_chain_len[i] = 0;
        exp_chain_code[i] = 0;
        chain_cells_given[i] = -1;
        chain_len_entry[i] = -1;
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
      exp_final_xbits = 64'd0;
      exp_shift_pulses = -1;
      exp_capture_pulses = -1;
      exp_active = -1;
      max_cycles = 0;
      stop_state = -1;
      stop_occurrence = 0;
      reset_delay = 2;
      reset_cycles = 3;
      case_tck_half_ns = 0;
      tck_stop_ns = 0;
      walk_len = 0;
      walk_seed = 1;
      cut_bits = 0;
      tms_reset = 0;
      min_progress_values = 0;
      busy_chain = 0;
      busy_len = 0;
      reset_ckpt_data = 0;
      expect2_final_sig = 64'd0;
      exp2_verdict = -1;
      exp2_fail_final = 0;
      exp2_fail_ckpt = 0;
      exp2_win_first = 0;
      exp2_win_last = 0;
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
        end else if (key == "scenario") begin
          n = $sscanf(line, "%s %s", key, scenario);
        end else if (key == "mask") begin
          n = $sscanf(line, "%s %d %d %d", key, a, b, c);
          if (n != 4 || num_masks >= MAX_MASKS) $fatal(1, "bad mask line: %0s", line);
          mask_chain[num_masks] = a;
          mask_first[num_masks] = b;
          mask_last[num_masks] = c;
          num_masks = num_masks + 1;
        end else if (key == "expect_ckpt" || key == "exp_ckpt" || key == "exp_ckpt_xbits") begin
          n = $sscanf(line, "%s %d %h", key, a, value);
          if (n != 3 || a < 0 || a >= CKPT_DEPTH) $fatal(1, "bad checkpoint line: %0s", line);
          if (key == "expect_ckpt") begin
            load_ckpt[a] = 1'b1;
            load_ckpt_sig[a] = value;
          end else if (key == "exp_ckpt_xbits") begin
            exp_ckpt_xbits[a] = value;
          end else begin
            exp_ckpt_valid[a] = 1'b1;
            exp_ckpt_sig[a]   = value;
          end
        end else if (key == "chain_cells") begin
          n = $sscanf(line, "%s %d %d", key, a, b);
          if (n != 3 || a < 0 || a >= NUM_CHAINS) $fatal(1, "bad chain_cells line: %0s", line);
          chain_cells_given[a] = b;
        end else if (key == "chain_len_entry") begin
          n = $sscanf(line, "%s %d %d", key, a, b);
          if (n != 3 || a < 0 || a >= NUM_CHAINS || b < 0 || b >= (1 << CHAIN_LEN_W))
            $fatal(1, "bad chain_len_entry line: %0s", line);
          chain_len_entry[a] = b;
        end else if (key == "exp_chain") begin
          n = $sscanf(line, "%s %d %d %d", key, a, b, c);
          if (n != 4 || a < 0 || a >= NUM_CHAINS) $fatal(1, "bad chain line: %0s", line);
          exp_chain_given[a] = 1'b1;
          exp_chain_len[a]   = b;
          exp_chain_code[a]  = c;
        end else if (key == "seed" || key == "poly" || key == "expect_final" ||
                     key == "exp_final_sig" || key == "expect2_final" ||
                     key == "exp_final_xbits") begin
          n = $sscanf(line, "%s %h", key, value);
          if (n != 2) $fatal(1, "bad line: %0s", line);
          if (key == "seed") cfg_seed = value;
          else if (key == "poly") cfg_poly = value;
          else if (key == "exp_final_sig") exp_final_sig = value;
          else if (key == "exp_final_xbits") exp_final_xbits = value;
          else if (key == "expect2_final") expect2_final_sig = value;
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
          else if (key == "stop_state") stop_state = a;
          else if (key == "stop_occurrence") stop_occurrence = a;
          else if (key == "reset_delay") reset_delay = a;
          else if (key == "reset_cycles") reset_cycles = a;
          else if (key == "tck_half_ns") case_tck_half_ns = a;
          else if (key == "tck_stop_ns") tck_stop_ns = a;
          else if (key == "walk_len") walk_len = a;
          else if (key == "walk_seed") walk_seed = a;
          else if (key == "cut_bits") cut_bits = a;
          else if (key == "tms_reset") tms_reset = a;
          else if (key == "min_progress_values") min_progress_values = a;
          else if (key == "busy_chain") busy_chain = a;
          else if (key == "busy_len") busy_len = a;
          else if (key == "reset_ckpt_data") reset_ckpt_data = a;
          else if (key == "exp2_verdict") exp2_verdict = a;
          else if (key == "exp2_fail_final") exp2_fail_final = a;
          else if (key == "exp2_fail_ckpt") exp2_fail_ckpt = a;
          else if (key == "exp2_win_first") exp2_win_first = a;
          else if (key == "exp2_win_last") exp2_win_last = a;
          else $fatal(1, "unknown case key: %0s", line);
        end
      end
      $fclose(fd);
      if (cfg_patterns < 0 || exp_state < 0 || exp_verdict < 0 || exp_err_code < 0 ||
          exp_progress < 0 || exp_final_valid < 0 || exp_shift_pulses < 0 ||
          exp_capture_pulses < 0 || exp_active < 0)
        $fatal(1, "case file %0s lacks a config or expected field", path);
      // Unknown MISR bits read X over TDO: X in the expected signatures, which are compared bit for
      // bit, and allowed in the data field of DIAG reads (the echo and valid bits stay known).
      diag_x_ok = 0;
      for (b = 0; b < 64; b = b + 1) begin
        if (exp_final_xbits[b]) exp_final_sig[b] = 1'bx;
        for (i = 0; i < CKPT_DEPTH; i = i + 1) if (exp_ckpt_xbits[i][b]) exp_ckpt_sig[i][b] = 1'bx;
      end
      for (i = 0; i < CKPT_DEPTH; i = i + 1) if (exp_ckpt_xbits[i] != 0) diag_x_ok = 1;
      if (exp_final_xbits != 0) diag_x_ok = 1;
      if (diag_x_ok != 0) diag_x_ok = {MISR_W{1'b1}} << DIAG_DATA_LSB;
      if (case_cells < 0) case_cells = cfg_chain_len;
      if ($value$plusargs("chain_cells=%d", a)) case_cells = a;
      for (i = 0; i < NUM_CHAINS; i = i + 1) begin
        if (chain_cells_given[i] < 0) chain_cells_given[i] = case_cells;
        if (chain_cells_given[i] < 1 || chain_cells_given[i] > MAX_CELLS)
          $fatal(1, "chain %0d cells %0d out of range", i, chain_cells_given[i]);
      end
`ifdef ALB_FIXTURE
      for (i = 0; i < NUM_CHAINS; i = i + 1) begin
        if (chain_cells_given[i] != FX_CHAIN_LEN)
          $fatal(
              1,
              "fixture chains have %0d cells, the case asks %0d",
              FX_CHAIN_LEN,
              chain_cells_given[i]
          );
      end
`endif
    end
  endtask

  // ---------------------------------------------------------------- pin-level TAP tracker
  // Follows TMS, TDI and TRST* with the 1149.1 state table: the IR the bench has loaded and the
  // shifts since Capture-DR, so the bench knows which Update-DR is a complete CONTROL write.
  integer tap_pins_state;
  reg [IR_W-1:0] ir_pins_shift;
  reg [IR_W-1:0] ir_pins;
  integer dr_pins_shifts;
  integer complete_writes;  // Update-DR of a writable register with its length shifted
  logic ctl_pending;  // a complete CONTROL Update-DR waits for its strobe at alb_seq
  integer ctl_edges;
  integer ctl_latency_worst;
  integer ctl_latency_count;

  function automatic integer dr_length(input [IR_W-1:0] ir);
    case (ir)
      IR_CONFIG: dr_length = CFG_LEN;
      IR_MASK: dr_length = MASK_LEN;
      IR_EXPECT: dr_length = EXP_LEN;
      IR_CONTROL: dr_length = CTL_LEN;
      IR_DIAG: dr_length = DIAG_LEN;
      IR_CHAINLEN: dr_length = CLEN_LEN;
      default: dr_length = 0;  // not writable
    endcase
  endfunction

  initial begin
    tap_pins_state = -1;
    ir_pins = IR_IDCODE;
    ir_pins_shift = 0;
    dr_pins_shifts = 0;
    complete_writes = 0;
    ctl_pending = 1'b0;
    ctl_edges = 0;
    ctl_latency_worst = 0;
    ctl_latency_count = 0;
  end

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_pins_state = JTAG_TLR;
      ir_pins = IR_IDCODE;
    end else if (tap_pins_state >= 0) begin
      if (tap_pins_state == JTAG_CAPTURE_DR) dr_pins_shifts = 0;
      else if (tap_pins_state == JTAG_SHIFT_DR) dr_pins_shifts = dr_pins_shifts + 1;
      if (tap_pins_state == JTAG_SHIFT_IR) ir_pins_shift = {tdi, ir_pins_shift[IR_W-1:1]};
      tap_pins_state = jtag_next_state(tap_pins_state, tms);
      if (tap_pins_state == JTAG_TLR) ir_pins = IR_IDCODE;
    end
  end

  always @(negedge tck) begin : tracker_update
    integer length;
    length = dr_length(ir_pins);
    if (tap_pins_state == JTAG_UPDATE_IR) ir_pins = ir_pins_shift;
    if (tap_pins_state == JTAG_UPDATE_DR && length > 0 && dr_pins_shifts >= length) begin
      complete_writes = complete_writes + 1;
      if (ir_pins == IR_CONTROL) begin
        ctl_pending = 1'b1;  // latency counted from this falling edge
        ctl_edges   = 0;
      end
    end
  end

  // ---------------------------------------------------------------- monitor of the chip outputs
  // Counts and checks pulses against the pattern timing of the specification; counters restart
  // at each RUN write (monitor_reset). One block does all clk-edge bookkeeping, so its order is
  // fixed: clk_cycles is the index of the edge that ends the cycle being looked at.
  logic monitor_on;
  integer clk_cycles;
  integer shift_pulses[NUM_DOMAINS];
  integer capture_pulses[NUM_DOMAINS];
  integer gclk_edges[NUM_DOMAINS];
  integer active_cycles;
  integer active_rises;
  integer active_age;
  integer se_age;
  logic se_prev;
  logic pulse_prev;
  logic rst_n_prev;  // rst_n as the previous edge sampled it
  logic active_prev;
  logic after_capture;
  integer last_shift_cycle;
  integer last_capture_cycle;
  integer launch_cycle[NUM_DOMAINS];
  logic launch_pending[NUM_DOMAINS];
  integer launches;
  integer period_max;
  integer shifts_since_capture;
  integer unloads;  // patterns whose unload completed at the pins
  integer settle_cycles;
  integer shift_div;
  integer pattern_period;
  // strobes at alb_seq
  integer run_strobes;
  integer run_strobe_cycle;
  logic stop_seen;
  integer stop_cycle;
  integer stop_state_seen;
  logic idle_after_stop;
  integer abort_cycles;
  integer abort_worst;
  // visit of a watched state
  integer watch_state;
  integer watch_occurrence;
  integer watch_visits;
  integer watch_entry;
  integer watch_exit;
  integer state_prev;

  task automatic monitor_reset;
    integer d;
    begin
      active_cycles = 0;
      active_rises = 0;
      active_age = 0;
      se_age = 1000;
      se_prev = 1'b0;
      pulse_prev = 1'b0;
      rst_n_prev = 1'b1;
      active_prev = 1'b0;
      after_capture = 1'b0;
      last_shift_cycle = -1;
      last_capture_cycle = -1;
      launches = 0;
      period_max = 0;
      shifts_since_capture = 0;
      unloads = 0;
      run_strobes = 0;
      run_strobe_cycle = -1;
      stop_seen = 1'b0;
      stop_cycle = -1;
      stop_state_seen = -1;
      idle_after_stop = 1'b0;
      abort_cycles = -1;
      watch_visits = 0;
      watch_entry = -1;
      watch_exit = -1;
      for (d = 0; d < NUM_DOMAINS; d = d + 1) begin
        shift_pulses[d] = 0;
        capture_pulses[d] = 0;
        gclk_edges[d] = 0;
        launch_cycle[d] = -1;
        launch_pending[d] = 1'b0;
      end
    end
  endtask

  initial begin
    clk_cycles = 0;
    abort_worst = 0;
    watch_state = -1;
    watch_occurrence = 0;
    state_prev = ST_IDLE;
  end

  always @(posedge clk) begin : monitor
    integer d;
    clk_cycles = clk_cycles + 1;
    if (max_cycles > 0 && clk_cycles > max_cycles)
      $fatal(1, "%0s: watchdog, %0d clk cycles", case_name, clk_cycles);

    // CONTROL latency: clk edges from the Update-DR falling edge through the strobe cycle
    if (ctl_pending) begin
      ctl_edges = ctl_edges + 1;
      if (probe_wr_control) begin
        ctl_pending = 1'b0;
        ctl_latency_count = ctl_latency_count + 1;
        if (ctl_edges > ctl_latency_worst) ctl_latency_worst = ctl_edges;
        if (ctl_edges > CONTROL_LATENCY_MAX)
          $fatal(
              1,
              "%0s: CONTROL strobe %0d clk cycles after Update-DR, bound %0d",
              case_name,
              ctl_edges,
              CONTROL_LATENCY_MAX
          );
      end else if (ctl_edges > STROBE_TIMEOUT) begin
        $fatal(1, "%0s: accepted CONTROL update never reached alb_seq", case_name);
      end
    end

    if (monitor_on) begin
      if (probe_wr_control && probe_payload[CTL_RUN_BIT] && !probe_payload[CTL_STOP_BIT]) begin
        run_strobes = run_strobes + 1;
        run_strobe_cycle = clk_cycles;
      end
      if (probe_wr_control && probe_payload[CTL_STOP_BIT]) begin
        stop_seen = 1'b1;
        stop_cycle = clk_cycles;
        stop_state_seen = probe_state;
      end
      // Abort: no clock enable from the cycle after the STOP strobe; time to IDLE.
      if (stop_seen && clk_cycles > stop_cycle) begin
        if (clk_en != 0)
          $fatal(
              1,
              "%0s: clk_en %b %0d cycles after the STOP strobe",
              case_name,
              clk_en,
              clk_cycles - stop_cycle
          );
        if (!idle_after_stop && probe_state == ST_IDLE) begin
          idle_after_stop = 1'b1;
          abort_cycles = clk_cycles - stop_cycle;
        end
      end
      if (probe_state != state_prev) begin
        if (probe_state == watch_state) begin
          if (watch_visits == watch_occurrence) watch_entry = clk_cycles;
          watch_visits = watch_visits + 1;
        end
        if (state_prev == watch_state && watch_visits == watch_occurrence + 1 && watch_exit < 0)
          watch_exit = clk_cycles;
      end
      state_prev = probe_state;

      if (lbist_active) begin
        active_cycles = active_cycles + 1;
        active_age = active_age + 1;
        if (!active_prev) active_rises = active_rises + 1;
      end else begin
        active_age = 0;
        if (clk_en != 0 || scan_en)
          $fatal(
              1,
              "%0s: clk_en %b scan_en %b while lbist_active low (cycle %0d)",
              case_name,
              clk_en,
              scan_en,
              clk_cycles
          );
      end
      active_prev = lbist_active;
      se_age = (scan_en == se_prev) ? se_age + 1 : 1;
      // a clk reset drops every output at once, whatever the edge carried
      if (scan_en != se_prev && pulse_prev && rst_n_prev)
        $fatal(
            1,
            "%0s: scan_en changed on an edge that carries a pulse (cycle %0d)",
            case_name,
            clk_cycles
        );
      if (clk_en != 0 && active_age < 3)
        $fatal(
            1,
            "%0s: pulse %0d cycles after lbist_active rose (cycle %0d)",
            case_name,
            active_age,
            clk_cycles
        );
      if (clk_en != 0 && scan_en) begin
        if (clk_en != {NUM_DOMAINS{1'b1}})
          $fatal(
              1,
              "%0s: shift pulse on clk_en %b, not on every domain (cycle %0d)",
              case_name,
              clk_en,
              clk_cycles
          );
        if (after_capture) begin
          if (se_age < settle_cycles)
            $fatal(
                1,
                "%0s: first shift %0d cycles after scan_en rose, settle %0d (cycle %0d)",
                case_name,
                se_age,
                settle_cycles,
                clk_cycles
            );
          if (clk_cycles - last_capture_cycle != settle_cycles + shift_div)
            $fatal(
                1,
                "%0s: first shift %0d cycles after the last capture, expected %0d",
                case_name,
                clk_cycles - last_capture_cycle,
                settle_cycles + shift_div
            );
        end
        after_capture = 1'b0;
        last_shift_cycle = clk_cycles;
        for (d = 0; d < NUM_DOMAINS; d = d + 1) shift_pulses[d] = shift_pulses[d] + 1;
        if (launches > 0) begin
          shifts_since_capture = shifts_since_capture + 1;
          if (shifts_since_capture == cfg_chain_len) unloads = unloads + 1;
        end
      end
      if (clk_en != 0 && !scan_en) begin
        if ((clk_en & (clk_en - 1'b1)) != 0)
          $fatal(
              1,
              "%0s: capture-mode pulse on several domains, clk_en %b (cycle %0d)",
              case_name,
              clk_en,
              clk_cycles
          );
        if (se_age < settle_cycles)
          $fatal(
              1,
              "%0s: capture pulse %0d cycles after scan_en fell, settle %0d (cycle %0d)",
              case_name,
              se_age,
              settle_cycles,
              clk_cycles
          );
        shifts_since_capture = 0;
        for (d = 0; d < NUM_DOMAINS; d = d + 1) begin
          if (clk_en[d]) begin
            capture_pulses[d] = capture_pulses[d] + 1;
            if (!launch_pending[d]) begin
              // launch of domain d: domain 0 at s + 1 after the last shift, then every 2 cycles
              if (d == 0) begin
                if (clk_cycles - last_shift_cycle != settle_cycles + 1)
                  $fatal(
                      1,
                      "%0s: launch %0d cycles after the last shift, expected %0d",
                      case_name,
                      clk_cycles - last_shift_cycle,
                      settle_cycles + 1
                  );
                if (launches > 0) begin
                  if (clk_cycles - launch_cycle[0] != pattern_period)
                    $fatal(
                        1,
                        "%0s: pattern period %0d cycles, expected %0d (pattern %0d)",
                        case_name,
                        clk_cycles - launch_cycle[0],
                        pattern_period,
                        launches
                    );
                  if (clk_cycles - launch_cycle[0] > period_max)
                    period_max = clk_cycles - launch_cycle[0];
                end
                launches = launches + 1;
              end else if (clk_cycles - launch_cycle[d-1] != 2) begin
                $fatal(1, "%0s: launch of domain %0d %0d cycles after domain %0d, expected 2",
                       case_name, d, clk_cycles - launch_cycle[d-1], d - 1);
              end
              launch_cycle[d]   = clk_cycles;
              launch_pending[d] = 1'b1;
            end else begin
              if (clk_cycles != launch_cycle[d] + 1)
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
        last_capture_cycle = clk_cycles;
      end
      se_prev = scan_en;
      pulse_prev = (clk_en != 0);
      rst_n_prev = rst_n;
    end
  end

  generate
    for (gd = 0; gd < NUM_DOMAINS; gd = gd + 1) begin : g_gclk_count
      always @(posedge gclk[gd]) begin
        if (monitor_on) gclk_edges[gd] = gclk_edges[gd] + 1;
      end
    end
  endgenerate

  // ---------------------------------------------------------------- JTAG driver process
  // The scans run in this one process and the test sequence hands them over: Verilator inlines
  // every task call, and a scan inlined at each of the bench's call sites takes gcc minutes.
  localparam integer DRV_IR = 1;
  localparam integer DRV_DR = 2;
  localparam integer DRV_GOTO = 3;
  logic [JTAG_MAX_DR-1:0] dr_in;
  logic [JTAG_MAX_DR-1:0] dr_out;
  logic drv_req;
  logic drv_ack;
  integer drv_kind;
  integer drv_len;
  integer drv_nshift;
  integer drv_target;
  reg [IR_W-1:0] drv_ir;
  bit [4:0] drv_ir_capture;

  initial begin
    drv_req = 1'b0;
    drv_ack = 1'b0;
  end

  always begin : jtag_driver
    wait (drv_req !== drv_ack);
    case (drv_kind)
      DRV_IR:  jtag_ir_scan(drv_ir, drv_ir_capture);
      DRV_DR:  jtag_dr_scan_cut(drv_len, dr_in, dr_out, drv_nshift, 1'b1);
      default: jtag_goto(drv_target);
    endcase
    drv_ack = drv_req;
  end

  task automatic drv_call(input integer kind);
    begin
      drv_kind = kind;
      drv_req  = ~drv_ack;
      wait (drv_ack === drv_req);
    end
  endtask

  task automatic drv_ir_scan(input [IR_W-1:0] ir, output bit [4:0] captured);
    begin
      drv_ir = ir;
      drv_call(DRV_IR);
      captured = drv_ir_capture;
    end
  endtask

  // Shift nshift bits of dr_in (fewer than len: a short scan), then Update-DR; dr_out collects TDO.
  task automatic drv_dr_scan_cut(input integer len, input integer nshift);
    begin
      drv_len = len;
      drv_nshift = nshift;
      drv_call(DRV_DR);
    end
  endtask

  task automatic drv_dr_scan(input integer len);
    drv_dr_scan_cut(len, len);
  endtask

  task automatic drv_goto(input integer target_state);
    begin
      drv_target = target_state;
      drv_call(DRV_GOTO);
    end
  endtask

  // ---------------------------------------------------------------- JTAG access helpers
  logic [JTAG_MAX_DR-1:0] status;
  reg [IR_W-1:0] current_ir;
  integer run_cycles;  // one run's clk cycles by the specification's timing
  integer last_progress;
  integer progress_values;  // distinct readings 0 < progress < N during the run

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
        drv_ir_scan(ir, ir_capture);
        check_value("IR capture", {59'd0, ir_capture}, {59'd0, IR_CAPTURE});
        current_ir = ir;
      end
    end
  endtask

  task automatic read_status;
    begin
      select_ir(IR_STATUS);
      dr_in = 0;
      drv_dr_scan(STAT_LEN);
      status = dr_out;
    end
  endtask

  function automatic [63:0] status_field(input integer lsb, input integer width);
    status_field = status[lsb+:64] & ((64'd1 << width) - 1);
  endfunction

  // A write scan captures the result of the previous update (prev_result); STATUS then shows
  // this one's.
  task automatic write_dr_after(input [8*24-1:0] reg_name, input [IR_W-1:0] ir, input integer len,
                                input [RESULT_W-1:0] prev_result);
    begin
      select_ir(ir);
      drv_dr_scan(len);
      check_value({reg_name, " capture"}, {62'd0, dr_out[F_RESULT+:RESULT_W]}, {62'd0, prev_result
                  });
      read_status;
      check_value({reg_name, " result"}, {62'd0, status[F_RESULT+:RESULT_W]}, {62'd0, RES_OK});
    end
  endtask

  task automatic write_dr(input [8*24-1:0] reg_name, input [IR_W-1:0] ir, input integer len);
    write_dr_after(reg_name, ir, len, RES_OK);
  endtask

  // Fields that come through the status snapshot may lag an update by a few TCKs: re-read.
  task automatic wait_status(input [8*40-1:0] field, input integer lsb, input integer width,
                             input [63:0] expected);
    integer tries;
    reg [63:0] got;
    begin
      tries = 0;
      got   = status_field(lsb, width);
      while (got != expected && tries < 8) begin
        read_status;
        got   = status_field(lsb, width);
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
      jtag_tdo_x_ok = diag_x_ok;
      drv_dr_scan(DIAG_LEN);  // writes the index
      tries = 0;
      dr_out[DIAG_ECHO_LSB+:DIAG_IDX_W] = ~index;
      while (dr_out[DIAG_ECHO_LSB+:DIAG_IDX_W] != index) begin
        if (tries == 32) $fatal(1, "%0s: DIAG echo never showed index 0x%0h", case_name, index);
        drv_dr_scan(DIAG_LEN);
        tries = tries + 1;
      end
      jtag_tdo_x_ok = 0;
      data = dr_out[DIAG_DATA_LSB+:DIAG_DATA_W];
    end
  endtask

  // ---------------------------------------------------------------- command sequences
  task automatic load_config_dr;
    begin
      dr_in = 0;
      dr_in[CFG_PATTERNS_LSB+:PATTERN_W] = cfg_patterns[PATTERN_W-1:0];
      dr_in[CFG_SEED_LSB+:PRPG_W] = cfg_seed[PRPG_W-1:0];
      dr_in[CFG_POLY_LSB+:PRPG_W] = cfg_poly[PRPG_W-1:0];
      dr_in[CFG_CHAIN_LEN_LSB+:CHAIN_LEN_W] = cfg_chain_len[CHAIN_LEN_W-1:0];
      dr_in[CFG_DIV_LSB+:DIV_W] = cfg_div[DIV_W-1:0];
      dr_in[CFG_KLOG_LSB+:KLOG_W] = cfg_klog[KLOG_W-1:0];
      dr_in[CFG_SETTLE_LSB+:SETTLE_W] = cfg_settle[SETTLE_W-1:0];
    end
  endtask

  task automatic load_chainlen_dr(input integer chain, input integer length);
    begin
      dr_in = 0;
      dr_in[CLEN_CHAIN_LSB+:CHAIN_IDX_W] = chain[CHAIN_IDX_W-1:0];
      dr_in[CLEN_LEN_LSB+:CHAIN_LEN_W] = length[CHAIN_LEN_W-1:0];
    end
  endtask

  task automatic write_expect_final(input [63:0] signature);
    begin
      dr_in = 0;
      dr_in[EXP_FINAL_BIT] = 1'b1;
      dr_in[EXP_SIG_LSB+:MISR_W] = signature[MISR_W-1:0];
      write_dr("EXPECT final", IR_EXPECT, EXP_LEN);
    end
  endtask

  // CONFIG (empties the mask table and the expected store, clears the access flags), then the
  // case's masks and expectations: the order of the Tcl layer.
  task automatic setup_run(input [RESULT_W-1:0] prev_result);
    integer i;
    begin
      load_config_dr;
      write_dr_after("CONFIG", IR_CONFIG, CFG_LEN, prev_result);
      wait_status("access after CONFIG", F_ACCESS, ACC_W, 64'd0);
      if (status_field(F_STATE, STATE_W) != ST_IDLE && status_field(F_STATE, STATE_W) != ST_DONE)
        $fatal(
            1,
            "%0s: state %0d after CONFIG, not IDLE or DONE",
            case_name,
            status_field(
                F_STATE, STATE_W
            )
        );
      for (i = 0; i < NUM_CHAINS; i = i + 1) begin
        if (chain_len_entry[i] >= 0) begin
          load_chainlen_dr(i, chain_len_entry[i]);
          write_dr("CHAINLEN", IR_CHAINLEN, CLEN_LEN);
        end
      end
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
      if (load_final) write_expect_final(load_final_sig);
    end
  endtask

  task automatic write_control(input [CTL_LEN-1:0] bits, input [RESULT_W-1:0] prev_result);
    begin
      dr_in = 0;
      dr_in[CTL_LEN-1:0] = bits;
      write_dr_after("CONTROL", IR_CONTROL, CTL_LEN, prev_result);
    end
  endtask

  task automatic start_run(input [RESULT_W-1:0] prev_result);
    begin
      monitor_reset;
      write_control(3'b001 << CTL_RUN_BIT, prev_result);
    end
  endtask

  // CONTROL scan shifted and parked in Pause-DR with TCK low; control_release updates it.
  task automatic control_park(input [CTL_LEN-1:0] bits, input [RESULT_W-1:0] prev_result);
    bit tdo_bit;
    integer i;
    begin
      select_ir(IR_CONTROL);
      drv_goto(JTAG_SHIFT_DR);
      dr_out = 0;
      for (i = 0; i < CTL_LEN; i = i + 1) begin
        jtag_clock(i == CTL_LEN - 1, bits[i], tdo_bit);
        dr_out[i] = tdo_bit;
      end
      jtag_clock(1'b0, 1'b0, tdo_bit);  // Pause-DR
      check_value("CONTROL capture", {62'd0, dr_out[F_RESULT+:RESULT_W]}, {62'd0, prev_result});
    end
  endtask

  // Exit2-DR and Update-DR starting 1 ns after clk edge at_cycle, so the update always meets the
  // clk side in the same phase.
  task automatic control_release(input integer at_cycle);
    bit tdo_bit;
    begin
      if (clk_cycles >= at_cycle)
        $fatal(
            1,
            "%0s: CONTROL release at cycle %0d is already past (%0d)",
            case_name,
            at_cycle,
            clk_cycles
        );
      while (clk_cycles < at_cycle) begin
        @(posedge clk);
        #1;
      end
      jtag_clock(1'b1, 1'b0, tdo_bit);  // Exit2-DR
      jtag_clock(1'b1, 1'b0, tdo_bit);  // Update-DR
      jtag_clock(1'b0, 1'b0, tdo_bit);  // Run-Test/Idle
    end
  endtask

  task automatic wait_cycles(input integer n);
    begin
      repeat (n) @(posedge clk);
      #1;
    end
  endtask

  // Poll STATUS until the run state reads `state`; progress read during the run never falls.
  task automatic poll_state(input integer state, input integer start_cycle);
    integer polls;
    integer progress;
    integer state_read;
    begin
      polls = 0;
      last_progress = -1;
      progress_values = 0;
      read_status;
      while (status_field(
          F_STATE, STATE_W
      ) != state) begin
        state_read = status_field(F_STATE, STATE_W);
        progress   = status_field(F_PROGRESS, PATTERN_W);
        if (state_read >= ST_CHECK && state_read <= ST_COMPARE) begin
          if (progress < last_progress)
            $fatal(
                1,
                "%0s: progress fell from %0d to %0d during the run",
                case_name,
                last_progress,
                progress
            );
          if (progress > cfg_patterns)
            $fatal(1, "%0s: progress %0d beyond %0d patterns", case_name, progress, cfg_patterns);
          if (progress > 0 && progress < cfg_patterns && progress != last_progress)
            progress_values = progress_values + 1;
          last_progress = progress;
        end
        if (clk_cycles - start_cycle > 20000 + 2 * run_cycles)
          $fatal(
              1,
              "%0s: watchdog, state %0d not reached after %0d clk cycles (state %0d, %0d polls)",
              case_name,
              state,
              clk_cycles - start_cycle,
              state_read,
              polls
          );
        read_status;
        polls = polls + 1;
      end
      $display("%0s: state %0d after %0d clk cycles, %0d polls", case_name, state,
               clk_cycles - start_cycle, polls);
    end
  endtask

  task automatic check_outcome;
    begin
      check_value("result", status_field(F_RESULT, RESULT_W), RES_OK);
      check_value("state", status_field(F_STATE, STATE_W), exp_state);
      check_value("verdict", status_field(F_VERDICT, VERDICT_W), exp_verdict);
      check_value("err_code", status_field(F_ERR_CODE, ERR_W), exp_err_code);
      check_value("err_chain", status_field(F_ERR_CHAIN, CHAIN_IDX_W), exp_err_chain);
      check_value("err_phase", status_field(F_ERR_PHASE, 1), exp_err_phase);
      check_value("fail_final", status_field(F_FAIL_FINAL, 1), exp_fail_final);
      check_value("fail_ckpt", status_field(F_FAIL_CKPT, CKPT_IDX_W), exp_fail_ckpt);
      check_value("win_first", status_field(F_WIN_FIRST, PATTERN_W), exp_win_first);
      check_value("win_last", status_field(F_WIN_LAST, PATTERN_W), exp_win_last);
      check_value("access", status_field(F_ACCESS, ACC_W), exp_access);
      check_value("progress", status_field(F_PROGRESS, PATTERN_W), exp_progress);
    end
  endtask

  // Pulses issued since the RUN write, from the specification's pattern and flush counts.
  task automatic check_pulses;
    integer i;
    begin
      for (i = 0; i < NUM_DOMAINS; i = i + 1) begin
        check_count("shift pulses", shift_pulses[i], exp_shift_pulses);
        check_count("capture pulses", capture_pulses[i], exp_capture_pulses);
        check_count("gated clock edges", gclk_edges[i], exp_shift_pulses + exp_capture_pulses);
      end
      check_count("launches timed", launches, exp_capture_pulses / 2);
      check_count("unloads at the pins", unloads, exp_progress);
      check_count("RUN strobes at alb_seq", run_strobes, 1);
      if (exp_active == 0) check_count("lbist_active cycles", active_cycles, 0);
      else begin
        check_count("lbist_active rises", active_rises, 1);
        if (active_cycles < exp_shift_pulses + exp_capture_pulses)
          $fatal(
              1,
              "%0s: lbist_active high for %0d cycles, fewer than the %0d pulses",
              case_name,
              active_cycles,
              exp_shift_pulses + exp_capture_pulses
          );
      end
    end
  endtask

  // DIAG: final signature, observed checkpoints, per-chain flush results.
  task automatic check_diag;
    integer i;
    reg [DIAG_DATA_W-1:0] item;
    reg [7:0] index;
    begin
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
      // Undefined items read as 0 (spec, "JTAG registers", DIAG).
      diag_read(8'hC0, item);
      if (item !== {DIAG_DATA_W{1'b0}}) $fatal(1, "%0s: DIAG item 0xC0 is 0x%0h", case_name, item);
      if (CKPT_DEPTH < 64) begin
        index = {DIAG_CLASS_CKPT, 6'(CKPT_DEPTH)};
        diag_read(index, item);
        if (item !== {DIAG_DATA_W{1'b0}})
          $fatal(1, "%0s: DIAG checkpoint %0d is 0x%0h", case_name, CKPT_DEPTH, item);
      end
      if (NUM_CHAINS < 64) begin
        index = {DIAG_CLASS_CHAIN, 6'(NUM_CHAINS)};
        diag_read(index, item);
        if (item !== {DIAG_DATA_W{1'b0}})
          $fatal(1, "%0s: DIAG chain %0d is 0x%0h", case_name, NUM_CHAINS, item);
      end
    end
  endtask

  task automatic report_period;
    begin
      // the requirement's bound holds at divider 1
      if (shift_div == 1 && launches >= 2) begin
        $display("TARGET pattern_period_D%0d_L%0d_s%0d %0d %0d", NUM_DOMAINS, cfg_chain_len,
                 settle_cycles, period_max, cfg_chain_len + 16);
        if (period_max > cfg_chain_len + 16)
          $fatal(
              1,
              "%0s: pattern period %0d over the bound L + 16 = %0d",
              case_name,
              period_max,
              cfg_chain_len + 16
          );
      end
    end
  endtask

  // A whole run checked: STATUS when it ends, pulses, DIAG.
  task automatic finish_run(input integer start_cycle);
    begin
      poll_state(ST_DONE, start_cycle);
      read_status;  // a second copy, with the progress count settled
      check_outcome;
      check_pulses;
      report_period;
      check_diag;
    end
  endtask

  task automatic run_and_check;
    integer start_cycle;
    begin
      start_cycle = clk_cycles;
      start_run(RES_OK);
      finish_run(start_cycle);
    end
  endtask

  // STATUS of an aborted run: the verdict and code of the specification; progress is what the
  // pins unloaded.
  task automatic check_aborted;
    begin
      poll_state(ST_IDLE, stop_cycle);
      read_status;
      check_value("abort result", status_field(F_RESULT, RESULT_W), RES_OK);
      check_value("abort verdict", status_field(F_VERDICT, VERDICT_W), VERDICT_ERROR);
      check_value("abort err_code", status_field(F_ERR_CODE, ERR_W), ERR_ABORTED);
      check_value("abort access", status_field(F_ACCESS, ACC_W), 64'd0);
      check_value("abort progress", status_field(F_PROGRESS, PATTERN_W), unloads);
      if (!idle_after_stop) $fatal(1, "%0s: alb_seq never reached IDLE after STOP", case_name);
      if (abort_cycles > abort_worst) abort_worst = abort_cycles;
      if (abort_cycles > ABORT_CYCLES_MAX)
        $fatal(
            1,
            "%0s: IDLE %0d cycles after the STOP strobe, bound %0d",
            case_name,
            abort_cycles,
            ABORT_CYCLES_MAX
        );
      if (lbist_active || scan_en || clk_en != 0)
        $fatal(1, "%0s: outputs not low after the abort", case_name);
    end
  endtask

  // After a reset every STATUS field is 0 (IDLE, NONE) but the access flags a TLR sets, and the
  // DIAG items read 0 with their valid bits 0 ("Clocks and resets"). First, last and final items.
  task automatic check_reset_state(input [8*16-1:0] when, input [63:0] access);
    reg [DIAG_DATA_W-1:0] item;
    reg [7:0] index;
    integer i;
    begin
      read_status;
      wait_status({when, " state"}, F_STATE, STATE_W, ST_IDLE);
      wait_status({when, " access"}, F_ACCESS, ACC_W, access);
      wait_status({when, " progress"}, F_PROGRESS, PATTERN_W, 0);
      check_value({when, " verdict"}, status_field(F_VERDICT, VERDICT_W), VERDICT_NONE);
      check_value({when, " err_code"}, status_field(F_ERR_CODE, ERR_W), ERR_NONE);
      check_value({when, " err_chain"}, status_field(F_ERR_CHAIN, CHAIN_IDX_W), 0);
      check_value({when, " err_phase"}, status_field(F_ERR_PHASE, 1), 0);
      check_value({when, " fail_final"}, status_field(F_FAIL_FINAL, 1), 0);
      check_value({when, " fail_ckpt"}, status_field(F_FAIL_CKPT, CKPT_IDX_W), 0);
      check_value({when, " win_first"}, status_field(F_WIN_FIRST, PATTERN_W), 0);
      check_value({when, " win_last"}, status_field(F_WIN_LAST, PATTERN_W), 0);
      diag_read({DIAG_CLASS_FINAL, 6'd0}, item);
      if (item !== {DIAG_DATA_W{1'b0}})
        $fatal(1, "%0s: DIAG final item 0x%0h %0s, expected 0", case_name, item, when);
      for (i = 0; i < 2; i = i + 1) begin
        index = {DIAG_CLASS_CKPT, 6'(i * (CKPT_DEPTH - 1))};
        diag_read(index, item);
        if (item[DITEM_VALID_BIT] !== 1'b0 ||
            (reset_ckpt_data != 0 && item !== {DIAG_DATA_W{1'b0}}))
          $fatal(1, "%0s: DIAG item 0x%0h is 0x%0h %0s, expected 0", case_name, index, item, when);
        index = {DIAG_CLASS_CHAIN, 6'(i * (NUM_CHAINS - 1))};
        diag_read(index, item);
        if (item !== {DIAG_DATA_W{1'b0}})
          $fatal(1, "%0s: DIAG item 0x%0h is 0x%0h %0s, expected 0", case_name, index, item, when);
      end
    end
  endtask

  // RUN with no CONFIG since the reset: CONFIG holds 0, so CHECK ends in ERROR ZERO_PATTERNS and
  // no pulse is issued.
  task automatic run_without_config(input [8*16-1:0] when, input [63:0] access);
    integer start_cycle;
    begin
      start_cycle = clk_cycles;
      start_run(RES_OK);
      poll_state(ST_DONE, start_cycle);
      read_status;
      check_value({when, " verdict"}, status_field(F_VERDICT, VERDICT_W), VERDICT_ERROR);
      check_value({when, " err_code"}, status_field(F_ERR_CODE, ERR_W), ERR_ZERO_PATTERNS);
      check_value({when, " err_chain"}, status_field(F_ERR_CHAIN, CHAIN_IDX_W), 0);
      check_value({when, " err_phase"}, status_field(F_ERR_PHASE, 1), 0);
      check_value({when, " fail_final"}, status_field(F_FAIL_FINAL, 1), 0);
      check_value({when, " win_last"}, status_field(F_WIN_LAST, PATTERN_W), 0);
      check_value({when, " access"}, status_field(F_ACCESS, ACC_W), access);
      check_value({when, " progress"}, status_field(F_PROGRESS, PATTERN_W), 0);
      check_count("pulses of a run without CONFIG", shift_pulses[0] + capture_pulses[0], 0);
      check_count("lbist_active cycles without CONFIG", active_cycles, 0);
      check_count("RUN strobes without CONFIG", run_strobes, 1);
    end
  endtask

  // ---------------------------------------------------------------- scenarios
  // stop: a reference run measures when the target state comes after the RUN strobe and how long
  // the parked CONTROL update takes to reach alb_seq; the second run (RUN in DONE) gets a STOP
  // aimed at the middle of that state; a third run from IDLE must pass as the first did.
  task automatic scenario_stop;
    integer fire_latency;
    integer target_offset;
    integer target_len;
    integer target_cycle;
    integer release_cycle;
    integer start_cycle;
    integer gclk_at_stop  [NUM_DOMAINS];
    integer i;
    begin
      if (stop_state < ST_CHECK || stop_state > ST_COMPARE)
        $fatal(1, "%0s: stop_state %0d is not a run state", case_name, stop_state);
      watch_state = stop_state;
      watch_occurrence = stop_occurrence;
      setup_run(RES_OK);
      monitor_reset;
      start_cycle = clk_cycles;
      control_park(3'b001 << CTL_RUN_BIT, RES_OK);
      control_release(clk_cycles + 2);
      finish_run(start_cycle);
      if (watch_entry < 0 || watch_exit < 0)
        $fatal(
            1,
            "%0s: the reference run never left visit %0d of state %0d",
            case_name,
            stop_occurrence,
            stop_state
        );
      target_offset = watch_entry - run_strobe_cycle;
      target_len = watch_exit - watch_entry;

      // second run: the same parked-release timing gives the same latency
      monitor_reset;
      control_park(3'b001 << CTL_RUN_BIT, RES_OK);
      release_cycle = clk_cycles + 2;
      control_release(release_cycle);
      while (run_strobe_cycle < 0) wait_cycles(1);
      fire_latency = run_strobe_cycle - release_cycle;
      target_cycle = run_strobe_cycle + target_offset + target_len / 2;
      control_park(3'b001 << CTL_STOP_BIT, RES_OK);
      control_release(target_cycle - fire_latency);
      while (!stop_seen) wait_cycles(1);
      if (stop_state_seen != stop_state)
        $fatal(
            1,
            "%0s: STOP strobe landed in state %0d, aimed at %0d (visit %0d, %0d cycles)",
            case_name,
            stop_state_seen,
            stop_state,
            stop_occurrence,
            target_len
        );
      @(negedge clk);  // the last edge the strobe cycle may gate is past
      for (i = 0; i < NUM_DOMAINS; i = i + 1) gclk_at_stop[i] = gclk_edges[i];
      check_aborted;
      for (i = 0; i < NUM_DOMAINS; i = i + 1)
      check_count("gated clock edges after STOP", gclk_edges[i], gclk_at_stop[i]);
      $display("TARGET abort_to_idle %0d %0d", abort_cycles, ABORT_CYCLES_MAX);
      $display("%0s: STOP in state %0d (visit %0d of %0d cycles), IDLE after %0d cycles",
               case_name, stop_state_seen, stop_occurrence, target_len, abort_cycles);

      // third run, from IDLE after the abort
      run_and_check;
    end
  endtask

  // clk_reset: rst_n falls in a visit of the given state; every chip output is low one cycle
  // after it is sampled low; then a new CONFIG and RUN must pass.
  task automatic scenario_clk_reset;
    integer start_cycle;
    integer gclk_at_reset[NUM_DOMAINS];
    integer i;
    begin
      watch_state = stop_state;
      watch_occurrence = stop_occurrence;
      setup_run(RES_OK);
      start_run(RES_OK);
      start_cycle = clk_cycles;
      while (watch_entry < 0) begin
        wait_cycles(1);
        if (clk_cycles - start_cycle > 2 * run_cycles + 1000)
          $fatal(1, "%0s: state %0d visit %0d never came", case_name, stop_state, stop_occurrence);
      end
      wait_cycles(reset_delay);
      @(negedge clk) rst_n = 1'b0;
      if (probe_state != stop_state)
        $fatal(1, "%0s: reset in state %0d, not %0d", case_name, probe_state, stop_state);
      @(posedge clk);  // the edge that samples rst_n low
      #1;
      for (i = 0; i < NUM_DOMAINS; i = i + 1) gclk_at_reset[i] = gclk_edges[i];
      @(posedge clk);
      #1;
      // one cycle after the sampling edge
      if (clk_en != 0 || scan_en || lbist_active || chain_si != 0)
        $fatal(
            1,
            "%0s: clk_en %b scan_en %b lbist_active %b chain_si %b a cycle into reset",
            case_name,
            clk_en,
            scan_en,
            lbist_active,
            chain_si
        );
      repeat (reset_cycles - 1) begin
        @(posedge clk);
        #1;
        if (clk_en != 0 || scan_en || lbist_active || chain_si != 0)
          $fatal(1, "%0s: outputs not low during reset", case_name);
      end
      @(negedge clk) rst_n = 1'b1;
      wait_cycles(20);
      if (clk_en != 0 || scan_en || lbist_active || chain_si != 0)
        $fatal(1, "%0s: outputs not low after reset", case_name);
      for (i = 0; i < NUM_DOMAINS; i = i + 1)
      check_count("gated clock edges after reset", gclk_edges[i], gclk_at_reset[i]);
      check_reset_state("after clk reset", 0);  // no TLR: no access flag
      run_without_config("after clk reset", 0);
      setup_run(RES_OK);
      run_and_check;
    end
  endtask

  // trst_shift: a second CONFIG scan cut by TRST* in Shift-DR is not applied; the clk side
  // records TAP_RESET, so RUN ends in ERROR ACCESS; a full CONFIG then gives a good run.
  task automatic scenario_trst_shift;
    bit tdo_bit;
    integer i;
    integer start_cycle;
    begin
      setup_run(RES_OK);
      select_ir(IR_CONFIG);
      load_config_dr;
      dr_in[CFG_PATTERNS_LSB+:PATTERN_W] = 0;  // would be ZERO_PATTERNS if it were applied
      drv_goto(JTAG_SHIFT_DR);
      for (i = 0; i < cut_bits; i = i + 1) jtag_clock(1'b0, dr_in[i], tdo_bit);
      jtag_reset_trst(200);
      current_ir = IR_IDCODE;
      read_status;
      check_value("result after TRST*", status_field(F_RESULT, RESULT_W), RES_OK);
      wait_status("access after TRST*", F_ACCESS, ACC_W, 64'd1 << ACC_TAP_RESET);
      check_value("state after TRST*", status_field(F_STATE, STATE_W), ST_IDLE);
      start_cycle = clk_cycles;
      start_run(RES_OK);
      poll_state(ST_DONE, start_cycle);
      read_status;
      check_value("verdict after TRST*", status_field(F_VERDICT, VERDICT_W), VERDICT_ERROR);
      check_value("err_code after TRST*", status_field(F_ERR_CODE, ERR_W), ERR_ACCESS);
      check_value("access at RUN", status_field(F_ACCESS, ACC_W), 64'd1 << ACC_TAP_RESET);
      check_count("pulses of a refused run", shift_pulses[0] + capture_pulses[0], 0);
      check_count("lbist_active cycles of a refused run", active_cycles, 0);
      setup_run(RES_OK);
      run_and_check;
    end
  endtask

  // tck_stop: TCK stops right after the Update-DR of RUN; the run completes meanwhile, and
  // after TCK resumes STATUS shows the run done, delivered once.
  task automatic scenario_tck_stop;
    bit tdo_bit;
    integer i;
    integer start_cycle;
    begin
      setup_run(RES_OK);
      select_ir(IR_CONTROL);
      monitor_reset;
      start_cycle = clk_cycles;
      drv_goto(JTAG_SHIFT_DR);
      for (i = 0; i < CTL_LEN; i = i + 1) jtag_clock(i == CTL_LEN - 1, i == CTL_RUN_BIT, tdo_bit);
      jtag_clock(1'b1, 1'b0, tdo_bit);  // Update-DR; TCK then stays low
      if (tck_stop_ns == 0) tck_stop_ns = (run_cycles + 2000) * 2 * CLK_HALF_NS;
      jtag_stop_tck(tck_stop_ns);
      if (lbist_active || probe_state != ST_DONE)
        $fatal(1, "%0s: the run had not finished in %0d ns of stopped TCK", case_name, tck_stop_ns);
      check_count("shift pulses while TCK stopped", shift_pulses[0], exp_shift_pulses);
      check_count("capture pulses while TCK stopped", capture_pulses[0], exp_capture_pulses);
      jtag_clock(1'b0, 1'b0, tdo_bit);  // Run-Test/Idle
      read_status;  // the first reading after TCK resumes
      check_value("state after TCK resumed", status_field(F_STATE, STATE_W), ST_DONE);
      check_value("verdict after TCK resumed", status_field(F_VERDICT, VERDICT_W), exp_verdict);
      finish_run(start_cycle);
      wait_cycles(2000);  // a second delivery of RUN would start another run
      check_pulses;
    end
  endtask

  // mask_short, chainlen_short: a MASK or CHAINLEN scan shorter than the register is dropped;
  // RUN then ends in ERROR ACCESS (LOST_WRITE carried by the RUN bundle, or TAP_RESET after a
  // TMS reset).
  task automatic scenario_short_write(input [IR_W-1:0] ir, input integer len);
    integer start_cycle;
    begin
      setup_run(RES_OK);
      select_ir(ir);
      if (ir == IR_CHAINLEN) begin
        load_chainlen_dr(0, 1);  // chain 0, one cell
      end else begin
        dr_in = 0;
        dr_in[MASK_OP_LSB+:MASK_OP_W] = MASK_OP_ADD;
      end
      drv_dr_scan_cut(len, cut_bits);
      read_status;
      check_value("short scan result", status_field(F_RESULT, RESULT_W), RES_DROPPED_SHORT);
      if (tms_reset != 0) begin
        jtag_reset_tms();
        current_ir = IR_IDCODE;
      end
      start_cycle = clk_cycles;
      start_run((tms_reset != 0) ? RES_OK : RES_DROPPED_SHORT);
      finish_run(start_cycle);
    end
  endtask

  // chainlen_busy: a CHAINLEN write lands in the run's SHIFT state; it is not applied (an entry
  // that would make the post-run flush fail) and sets WRITE_BUSY; the verdict stays the model's.
  task automatic scenario_chainlen_busy;
    integer start_cycle;
    begin
      setup_run(RES_OK);
      start_cycle = clk_cycles;
      start_run(RES_OK);
      while (probe_state != ST_SHIFT) begin
        wait_cycles(1);
        if (clk_cycles - start_cycle > 2 * run_cycles + 1000)
          $fatal(1, "%0s: the run never reached SHIFT", case_name);
      end
      select_ir(IR_CHAINLEN);
      load_chainlen_dr(busy_chain, busy_len);
      drv_dr_scan(CLEN_LEN);
      check_value("CHAINLEN capture", {62'd0, dr_out[F_RESULT+:RESULT_W]}, {62'd0, RES_OK});
      wait_cycles(CONTROL_LATENCY_MAX);  // the strobe has reached the clk side
      if (probe_state < ST_CHECK || probe_state > ST_COMPARE)
        $fatal(1, "%0s: the run ended before the CHAINLEN write landed", case_name);
      read_status;
      check_value("CHAINLEN result", status_field(F_RESULT, RESULT_W), RES_OK);
      finish_run(start_cycle);
    end
  endtask

  // noisy_tms: a random TMS/TDI walk while the run proceeds, then a TMS reset; the walk made no
  // complete write, so the run ends as the model says, with TAP_RESET recorded.
  task automatic scenario_noisy_tms;
    integer start_cycle;
    integer writes_before;
    begin
      setup_run(RES_OK);
      start_cycle = clk_cycles;
      start_run(RES_OK);
      while (!lbist_active) wait_cycles(1);
      writes_before = complete_writes;
      jtag_tms_walk(walk_len, walk_seed);
      if (complete_writes != writes_before)
        $fatal(
            1,
            "%0s: walk seed %0d made %0d complete writes; pick a seed that makes none",
            case_name,
            walk_seed,
            complete_writes - writes_before
        );
      if (!lbist_active) $fatal(1, "%0s: the run ended before the walk did", case_name);
      jtag_reset_tms();
      current_ir = IR_IDCODE;
      dr_in = 0;
      drv_dr_scan(IDCODE_LEN);
      check_value("IDCODE after the walk", {32'd0, dr_out[31:0]}, {32'd0, IDCODE_VALUE});
      finish_run(start_cycle);
    end
  endtask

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
