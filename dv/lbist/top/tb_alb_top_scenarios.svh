// Scenarios of tb_alb_top: the command sequences a case's "scenario" key selects beyond a
// plain run.

  // ---------------------------------------------------------------- scenarios
  // stop: a reference run measures when the target state comes after the RUN strobe and how long
  // the parked CONTROL update takes to reach alb_seq; the second run (RUN in DONE) gets a STOP
  // aimed at a cycle of that state's visit (stop_offset, else its middle); a last run from IDLE
  // must pass as the first did. With stop_progress the STOP is instead written once STATUS
  // shows that progress, in a run from IDLE, with no reference run.
  task automatic scenario_stop;
    integer fire_latency;
    integer target_offset;
    integer target_len;
    integer aim_offset;
    integer target_cycle;
    integer release_cycle;
    integer start_cycle;
    integer gclk_at_stop  [NUM_DOMAINS];
    integer i;
    begin
      if (stop_progress > 0) begin
        setup_run(RES_OK);
        start_cycle = clk_cycles;
        start_run(RES_OK);
        wait_progress(stop_progress, start_cycle);
        write_control(3'b001 << CTL_STOP_BIT, RES_OK);
        while (!stop_seen) wait_cycles(1);
        if (stop_state_seen < ST_LOAD || stop_state_seen > ST_SHIFT)
          $fatal(
              1,
              "%0s: STOP after progress %0d landed in state %0d, not among the patterns",
              case_name,
              stop_progress,
              stop_state_seen
          );
      end else begin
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
        aim_offset = (stop_offset >= 0) ? stop_offset : target_len / 2;
        if (aim_offset >= target_len)
          $fatal(
              1,
              "%0s: stop_offset %0d beyond the visit's %0d cycles",
              case_name,
              stop_offset,
              target_len
          );

        // second run: the same parked-release timing gives the same latency
        monitor_reset;
        control_park(3'b001 << CTL_RUN_BIT, RES_OK);
        release_cycle = clk_cycles + 2;
        control_release(release_cycle);
        while (run_strobe_cycle < 0) wait_cycles(1);
        fire_latency = run_strobe_cycle - release_cycle;
        target_cycle = run_strobe_cycle + target_offset + aim_offset;
        control_park(3'b001 << CTL_STOP_BIT, RES_OK);
        control_release(target_cycle - fire_latency);
        while (!stop_seen) wait_cycles(1);
        if (stop_state_seen != stop_state || watch_entry < 0 ||
            stop_cycle - watch_entry != aim_offset)
          $fatal(
              1,
              "%0s: STOP strobe landed in state %0d cycle %0d, aimed at %0d cycle %0d (visit %0d)",
              case_name,
              stop_state_seen,
              stop_visit_offset,
              stop_state,
              aim_offset,
              stop_occurrence
          );
      end
      @(negedge clk);  // the last edge the strobe cycle may gate is past
      for (i = 0; i < NUM_DOMAINS; i = i + 1) gclk_at_stop[i] = gclk_edges[i];
      check_aborted;
      for (i = 0; i < NUM_DOMAINS; i = i + 1)
      check_count("gated clock edges after STOP", gclk_edges[i], gclk_at_stop[i]);
      $display("TARGET abort_to_idle %0d %0d", abort_cycles, ABORT_CYCLES_MAX);
      if (stop_progress > 0)
        $display(
            "%0s: STOP after progress %0d in state %0d cycle %0d, IDLE after %0d cycles",
            case_name,
            stop_progress,
            stop_state_seen,
            stop_visit_offset,
            abort_cycles
        );
      else
        $display(
            "%0s: STOP in state %0d cycle %0d (visit %0d of %0d cycles), IDLE after %0d cycles",
            case_name,
            stop_state_seen,
            stop_visit_offset,
            stop_occurrence,
            target_len,
            abort_cycles
        );

      // last run, from IDLE after the abort
      run_and_check;
    end
  endtask

  // Poll STATUS during a run until progress reads at least count.
  task automatic wait_progress(input integer count, input integer start_cycle);
    begin
      read_status;
      while (status_field(
          F_PROGRESS, PATTERN_W
      ) < count) begin
        if (status_field(F_STATE, STATE_W) == ST_DONE)
          $fatal(1, "%0s: the run ended before progress reached %0d", case_name, count);
        if (clk_cycles - start_cycle > 20000 + 2 * run_cycles)
          $fatal(1, "%0s: progress never reached %0d", case_name, count);
        read_status;
      end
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
