// Case file of tb_alb_top: the run settings, the writes to make and the expected outcome, all
// computed by the model (dv/lbist/top/test_top.py writes the file).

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
  integer stop_offset;  // cycle of that visit the STOP strobe is aimed at, 0 = first, -1 = middle
  integer stop_progress;  // > 0: STOP written once STATUS reads this progress, not aimed
  integer stop_unload_gap;  // cycles from the last unload's last shift to the STOP strobe, -1 = any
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
  // STATUS of an aborted run by where the STOP landed: [final decided][checkpoints decided]
  reg abort_given[2][CKPT_DEPTH+1];
  integer abort_verdict[2][CKPT_DEPTH+1];
  integer abort_fail_final[2][CKPT_DEPTH+1];
  integer abort_fail_ckpt[2][CKPT_DEPTH+1];
  integer abort_win_first[2][CKPT_DEPTH+1];
  integer abort_win_last[2][CKPT_DEPTH+1];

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
    integer ckpts_decided;
    integer final_decided;
    integer verdict;
    integer fail_final;
    integer fail_ckpt;
    integer win_first;
    integer win_last;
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
      for (i = 0; i <= CKPT_DEPTH; i = i + 1) begin
        abort_given[0][i] = 1'b0;
        abort_given[1][i] = 1'b0;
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
      stop_offset = -1;
      stop_progress = 0;
      stop_unload_gap = -1;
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
        end else if (key == "exp_abort") begin
          n = $sscanf(
              line,
              "%s %d %d %d %d %d %d %d",
              key,
              ckpts_decided,
              final_decided,
              verdict,
              fail_final,
              fail_ckpt,
              win_first,
              win_last
          );
          if (n != 8 || ckpts_decided < 0 || ckpts_decided > CKPT_DEPTH || final_decided < 0 ||
              final_decided > 1)
            $fatal(1, "bad exp_abort line: %0s", line);
          abort_given[final_decided][ckpts_decided] = 1'b1;
          abort_verdict[final_decided][ckpts_decided] = verdict;
          abort_fail_final[final_decided][ckpts_decided] = fail_final;
          abort_fail_ckpt[final_decided][ckpts_decided] = fail_ckpt;
          abort_win_first[final_decided][ckpts_decided] = win_first;
          abort_win_last[final_decided][ckpts_decided] = win_last;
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
          else if (key == "stop_offset") stop_offset = a;
          else if (key == "stop_progress") stop_progress = a;
          else if (key == "stop_unload_gap") stop_unload_gap = a;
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
      use_fixture = $test$plusargs("fixture") != 0;
      if (use_fixture && !HAS_FIXTURE) $fatal(1, "no fixture in this configuration");
      for (i = 0; i < NUM_CHAINS; i = i + 1) begin
        if (use_fixture && chain_cells_given[i] != FX_CHAIN_LEN)
          $fatal(
              1,
              "fixture chains have %0d cells, the case asks %0d",
              FX_CHAIN_LEN,
              chain_cells_given[i]
          );
      end
    end
  endtask
