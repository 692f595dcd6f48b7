// Run driver of tb_alb_top: the JTAG driver process, the register access and run sequence
// processes over it, and the command sequences of a run.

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

  // ---------------------------------------------------------------- register access process
  // IR selection, STATUS reads, register writes and DIAG reads run in this one process too, for the
  // same reason: the callers hand their arguments over and wait. The do_* tasks are its bodies.
  localparam integer ACC_SELECT = 1;
  localparam integer ACC_STATUS = 2;
  localparam integer ACC_WRITE = 3;
  localparam integer ACC_DIAG = 4;
  reg [IR_W-1:0] current_ir;
  integer run_cycles;  // one run's clk cycles by the specification's timing
  integer last_progress;
  integer progress_values;  // distinct readings 0 < progress < N during the run
  logic acc_req;
  logic acc_ack;
  integer acc_kind;
  reg [IR_W-1:0] acc_ir;
  integer acc_len;
  reg [8*24-1:0] acc_reg_name;
  reg [RESULT_W-1:0] acc_prev_result;
  reg [DIAG_IDX_W-1:0] acc_index;
  reg [DIAG_DATA_W-1:0] acc_data;

  initial begin
    acc_req = 1'b0;
    acc_ack = 1'b0;
  end

  always begin : register_access
    wait (acc_req !== acc_ack);
    case (acc_kind)
      ACC_SELECT: do_select_ir(acc_ir);
      ACC_STATUS: do_read_status;
      ACC_WRITE: do_write_dr_after(acc_reg_name, acc_ir, acc_len, acc_prev_result);
      default: do_diag_read(acc_index, acc_data);
    endcase
    acc_ack = acc_req;
  end

  task automatic acc_call(input integer kind);
    begin
      acc_kind = kind;
      acc_req  = ~acc_ack;
      wait (acc_ack === acc_req);
    end
  endtask

  task automatic do_select_ir(input [IR_W-1:0] ir);
    bit [4:0] ir_capture;
    begin
      if (ir != current_ir) begin
        drv_ir_scan(ir, ir_capture);
        check_value("IR capture", {59'd0, ir_capture}, {59'd0, IR_CAPTURE});
        current_ir = ir;
      end
    end
  endtask

  task automatic do_read_status;
    begin
      do_select_ir(IR_STATUS);
      dr_in = 0;
      drv_dr_scan(STAT_LEN);
      status = dr_out;
    end
  endtask

  // A write scan captures the result of the previous update (prev_result); STATUS then shows
  // this one's.
  task automatic do_write_dr_after(input [8*24-1:0] reg_name, input [IR_W-1:0] ir,
                                   input integer len, input [RESULT_W-1:0] prev_result);
    begin
      do_select_ir(ir);
      drv_dr_scan(len);
      check_value({reg_name, " capture"}, {62'd0, dr_out[F_RESULT+:RESULT_W]}, {62'd0, prev_result
                  });
      do_read_status;
      check_value({reg_name, " result"}, {62'd0, status[F_RESULT+:RESULT_W]}, {62'd0, RES_OK});
    end
  endtask

  task automatic do_diag_read(input [DIAG_IDX_W-1:0] index, output [DIAG_DATA_W-1:0] data);
    integer tries;
    begin
      do_select_ir(IR_DIAG);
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

  task automatic select_ir(input [IR_W-1:0] ir);
    begin
      acc_ir = ir;
      acc_call(ACC_SELECT);
    end
  endtask

  task automatic read_status;
    acc_call(ACC_STATUS);
  endtask

  // dr_in holds the register's bits.
  task automatic write_dr_after(input [8*24-1:0] reg_name, input [IR_W-1:0] ir, input integer len,
                                input [RESULT_W-1:0] prev_result);
    begin
      acc_reg_name = reg_name;
      acc_ir = ir;
      acc_len = len;
      acc_prev_result = prev_result;
      acc_call(ACC_WRITE);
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
    begin
      acc_index = index;
      acc_call(ACC_DIAG);
      data = acc_data;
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
  task automatic do_setup_run(input [RESULT_W-1:0] prev_result);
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
  task automatic do_poll_state(input integer state, input integer start_cycle);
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

  // A whole run checked: STATUS when it ends, pulses, DIAG.
  task automatic do_finish_run(input integer start_cycle);
    begin
      do_poll_state(ST_DONE, start_cycle);
      read_status;  // a second copy, with the progress count settled
      check_outcome;
      check_pulses;
      report_period;
      check_diag;
    end
  endtask

  // ---------------------------------------------------------------- run sequence process
  // setup_run, poll_state and finish_run run in this process, called like the two above.
  localparam integer SEQ_SETUP = 1;
  localparam integer SEQ_POLL = 2;
  localparam integer SEQ_FINISH = 3;
  logic seq_req;
  logic seq_ack;
  integer seq_kind;
  reg [RESULT_W-1:0] seq_prev_result;
  integer seq_state;
  integer seq_start_cycle;

  initial begin
    seq_req = 1'b0;
    seq_ack = 1'b0;
  end

  always begin : run_sequence
    wait (seq_req !== seq_ack);
    case (seq_kind)
      SEQ_SETUP: do_setup_run(seq_prev_result);
      SEQ_POLL: do_poll_state(seq_state, seq_start_cycle);
      default: do_finish_run(seq_start_cycle);
    endcase
    seq_ack = seq_req;
  end

  task automatic seq_call(input integer kind);
    begin
      seq_kind = kind;
      seq_req  = ~seq_ack;
      wait (seq_ack === seq_req);
    end
  endtask

  task automatic setup_run(input [RESULT_W-1:0] prev_result);
    begin
      seq_prev_result = prev_result;
      seq_call(SEQ_SETUP);
    end
  endtask

  task automatic poll_state(input integer state, input integer start_cycle);
    begin
      seq_state = state;
      seq_start_cycle = start_cycle;
      seq_call(SEQ_POLL);
    end
  endtask

  task automatic finish_run(input integer start_cycle);
    begin
      seq_start_cycle = start_cycle;
      seq_call(SEQ_FINISH);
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
