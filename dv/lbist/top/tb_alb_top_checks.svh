// Checks of tb_alb_top: the pin-level TAP tracker, the monitor of the chip outputs against the
// specification's pattern timing, and the STATUS, pulse and DIAG checks against the case file.

  // ---------------------------------------------------------------- pin-level TAP tracker
  // Follows TMS, TDI and TRST* with the 1149.1 state table: the IR the bench has loaded and the
  // shifts since Capture-DR, so the bench knows which Update-DR is a complete CONTROL write.
  integer tap_pins_state;
  reg [IR_W-1:0] ir_pins_shift;
  reg [IR_W-1:0] ir_pins;
  integer dr_pins_shifts;
  integer complete_writes;  // Update-DR of a writable register with its length shifted
  logic ctl_pending;  // a complete CONTROL Update-DR waits for its strobe at alb_seq
  realtime ctl_update_time;  // of that Update-DR's falling edge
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
    ctl_update_time = 0.0;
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
        ctl_update_time = $realtime;
        ctl_edges = 0;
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
  integer last_unload_cycle;  // cycle of the last shift of the latest unload, -1 before one
  integer settle_cycles;
  integer shift_div;
  integer pattern_period;
  // strobes at alb_seq
  integer run_strobes;
  integer run_strobe_cycle;
  logic stop_seen;
  integer stop_cycle;
  integer stop_state_seen;
  integer stop_visit_offset;  // cycle of that state's visit the strobe came in, 0 = first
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
  integer state_entry;  // first cycle of the current visit of probe_state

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
      last_unload_cycle = -1;
      run_strobes = 0;
      run_strobe_cycle = -1;
      stop_seen = 1'b0;
      stop_cycle = -1;
      stop_state_seen = -1;
      stop_visit_offset = -1;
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
    state_entry = 0;
  end

  always @(posedge clk) begin : monitor
    integer d;
    clk_cycles = clk_cycles + 1;
    if (max_cycles > 0 && clk_cycles > max_cycles)
      $fatal(1, "%0s: watchdog, %0d clk cycles", case_name, clk_cycles);

    // CONTROL latency: clk edges after the Update-DR falling edge through the strobe cycle (an
    // edge at the same instant cannot take the update, whichever process runs first)
    if (ctl_pending && $realtime > ctl_update_time) begin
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
      if (probe_state != state_prev) state_entry = clk_cycles;
      if (probe_wr_control && probe_payload[CTL_STOP_BIT]) begin
        stop_seen = 1'b1;
        stop_cycle = clk_cycles;
        stop_state_seen = probe_state;
        stop_visit_offset = clk_cycles - state_entry;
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
          if (shifts_since_capture == cfg_chain_len) begin
            unloads = unloads + 1;
            last_unload_cycle = clk_cycles;
          end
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

  // ---------------------------------------------------------------- STATUS and DIAG checks
  logic [JTAG_MAX_DR-1:0] status;  // the last STATUS scan

  function automatic [63:0] status_field(input integer lsb, input integer width);
    status_field = status[lsb+:64] & ((64'd1 << width) - 1);
  endfunction

  // Out-of-line compares: Verilator inlines every task call, and a compare's message inlined at
  // each call site made much of the bench's C++.
  function automatic void compare_value(input [8*64-1:0] name, input [8*40-1:0] field,
                                        input [63:0] got, input [63:0] expected);
    /*verilator no_inline_task*/
    if (got !== expected)
      $fatal(1, "%0s: %0s is 0x%0h, expected 0x%0h", name, field, got, expected);
  endfunction

  function automatic void compare_count(input [8*64-1:0] name, input [8*40-1:0] field,
                                        input integer got, input integer expected);
    /*verilator no_inline_task*/
    if (got != expected)
      $fatal(1, "%0s: %0s is %0d, expected %0d", name, field, got, expected);
  endfunction

  task automatic check_value(input [8*40-1:0] field, input [63:0] got, input [63:0] expected);
    compare_value(case_name, field, got, expected);
  endtask

  task automatic check_count(input [8*40-1:0] field, input integer got, input integer expected);
    compare_count(case_name, field, got, expected);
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

  // STATUS and DIAG of an aborted run. A STOP drops every compare not yet decided when it acts
  // and the report keeps those decided before it. Where the strobe lands, counted from the last
  // shift of the latest unload (cycle U): in U it replaces the unload's end, so that pattern is
  // neither counted in progress nor its checkpoint stored; a checkpoint is decided in U + 4, so
  // a strobe in U + 1 .. U + 3 finds it stored but drops its compare. The final signature is
  // taken as COMPARE starts and decided in its second cycle.
  task automatic check_aborted;
    integer gap;
    integer progress;
    integer ckpts_decided;
    integer final_decided;
    integer final_taken;
    integer stored;
    integer i;
    reg [DIAG_DATA_W-1:0] item;
    reg [7:0] index;
    begin
      poll_state(ST_IDLE, stop_cycle);
      read_status;
      gap = (last_unload_cycle < 0) ? -1 : stop_cycle - last_unload_cycle;
      if (stop_unload_gap >= 0 && gap != stop_unload_gap)
        $fatal(
            1,
            "%0s: STOP strobe %0d cycles after the last unload, the case aims at %0d",
            case_name,
            gap,
            stop_unload_gap
        );
      progress = (gap == 0) ? unloads - 1 : unloads;
      ckpts_decided = ((gap >= 1 && gap <= 3) ? progress - 1 : progress) >> cfg_klog;
      final_taken = (stop_state_seen == ST_COMPARE) ? 1 : 0;
      final_decided = (final_taken != 0 && stop_visit_offset >= 1) ? 1 : 0;
      if (!abort_given[final_decided][ckpts_decided])
        $fatal(
            1,
            "%0s: no model STATUS for a STOP after %0d checkpoint compares (final %0d)",
            case_name,
            ckpts_decided,
            final_decided
        );
      $display("%0s: STOP %0d cycles after the last unload, %0d checkpoints and final %0d decided",
               case_name, gap, ckpts_decided, final_decided);
      check_value("abort result", status_field(F_RESULT, RESULT_W), RES_OK);
      check_value("abort state", status_field(F_STATE, STATE_W), ST_IDLE);
      check_value("abort verdict", status_field(F_VERDICT, VERDICT_W),
                  abort_verdict[final_decided][ckpts_decided]);
      check_value("abort err_code", status_field(F_ERR_CODE, ERR_W), ERR_ABORTED);
      check_value("abort err_chain", status_field(F_ERR_CHAIN, CHAIN_IDX_W), 0);
      check_value("abort err_phase", status_field(F_ERR_PHASE, 1), 0);
      check_value("abort fail_final", status_field(F_FAIL_FINAL, 1),
                  abort_fail_final[final_decided][ckpts_decided]);
      check_value("abort fail_ckpt", status_field(F_FAIL_CKPT, CKPT_IDX_W),
                  abort_fail_ckpt[final_decided][ckpts_decided]);
      check_value("abort win_first", status_field(F_WIN_FIRST, PATTERN_W),
                  abort_win_first[final_decided][ckpts_decided]);
      check_value("abort win_last", status_field(F_WIN_LAST, PATTERN_W),
                  abort_win_last[final_decided][ckpts_decided]);
      check_value("abort access", status_field(F_ACCESS, ACC_W), 64'd0);
      check_value("abort progress", status_field(F_PROGRESS, PATTERN_W), progress);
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

      // DIAG: the checkpoints of the counted patterns are stored, the final once COMPARE began
      for (i = 0; i < CKPT_DEPTH; i = i + 1) begin
        stored = (((i + 1) << cfg_klog) <= progress) ? 1 : 0;
        index  = {DIAG_CLASS_CKPT, i[5:0]};
        diag_read(index, item);
        if (item[DITEM_VALID_BIT] !== stored[0])
          $fatal(
              1,
              "%0s: after the abort checkpoint %0d valid is %b, expected %0d",
              case_name,
              i,
              item[DITEM_VALID_BIT],
              stored
          );
        if (stored != 0 && item[MISR_W-1:0] !== exp_ckpt_sig[i][MISR_W-1:0])
          $fatal(
              1,
              "%0s: after the abort checkpoint %0d is 0x%0h, expected 0x%0h",
              case_name,
              i,
              item[MISR_W-1:0],
              exp_ckpt_sig[i][MISR_W-1:0]
          );
      end
      diag_read({DIAG_CLASS_FINAL, 6'd0}, item);
      check_value("abort final valid", {63'd0, item[DITEM_VALID_BIT]}, final_taken);
      if (final_taken != 0)
        check_value("abort final signature", {{(64 - MISR_W) {1'b0}}, item[MISR_W-1:0]},
                    exp_final_sig);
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
