// Top-level bench of Alphecca-MBIST: alb_mbist_mcu (ALB_CFG_MCU) or alb_mbist_pad (ALB_CFG_PAD)
// with an SRAM model and system traffic per SRAM, driven over JTAG by a command script
// (+script=<path>) that the Python test writes; readings are printed for it to decode.
`timescale 1ns / 1ps

module tb_alb_mbist_top;

`ifdef ALB_CFG_MCU
  localparam integer NUM_MEMS = 4;
  localparam integer ADDR_W = 12;
  localparam integer DATA_W = 32;
  localparam integer ROW_W = 9;
  localparam integer SPARE_ROWS_MAX = 2;
  localparam integer SPARE_IOS_MAX = 1;
  localparam integer USER_ELEMENTS = 16;
  localparam integer FAIL_LOG_DEPTH = 16;
`elsif ALB_CFG_PAD
  localparam integer NUM_MEMS = 1;
  localparam integer ADDR_W = 8;
  localparam integer DATA_W = 8;
  localparam integer ROW_W = 6;
  localparam integer SPARE_ROWS_MAX = 1;
  localparam integer SPARE_IOS_MAX = 1;
  localparam integer USER_ELEMENTS = 8;
  localparam integer FAIL_LOG_DEPTH = 4;
`else
  initial $fatal(1, "define ALB_CFG_MCU or ALB_CFG_PAD");
  localparam integer NUM_MEMS = 1;
  localparam integer ADDR_W = 8;
  localparam integer DATA_W = 8;
  localparam integer ROW_W = 6;
  localparam integer SPARE_ROWS_MAX = 1;
  localparam integer SPARE_IOS_MAX = 1;
  localparam integer USER_ELEMENTS = 8;
  localparam integer FAIL_LOG_DEPTH = 4;
`endif

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  localparam integer CLK_HALF_NS = 10;  // 50 MHz
  localparam integer TCK_HALF_MIN_NS = 2 * CLK_HALF_NS;  // f_tck <= f_clk / 2
  localparam integer STROBE_TIMEOUT = 64;  // clk cycles an accepted CONTROL update may take
  localparam integer ECHO_TRIES = 32;  // DIAG and REPAIR scans until the echo shows the index

  // DR lengths: the longer of a register's update and capture layouts
  localparam integer LEN_CONFIG = CFG_LEN;
  localparam integer LEN_ALGO = ALG_LEN;
  localparam integer LEN_CONTROL = CTL_LEN;
  localparam integer LEN_STATUS = STAT_LEN;
  localparam integer LEN_DIAG = (DIAG_UPD_LEN > DIAG_LEN) ? DIAG_UPD_LEN : DIAG_LEN;
  localparam integer LEN_REPAIR = (REP_UPD_LEN > REP_LEN) ? REP_UPD_LEN : REP_LEN;

  localparam integer F_STATE = STAT_FIELDS_LSB + SW_STATE_LSB;  // STATUS capture

  // ---------------------------------------------------------------- pins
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
  logic bisr_start;
  wire bisr_done;
  wire bisr_pass;
  logic s_fuse_valid;
  wire s_fuse_ready;
  logic [MEM_IDX_W+RWORD_W-1:0] s_fuse_data;
  wire fuse_err;

  `include "alb_jtag_tasks.svh"

  // bench controls of the SRAM sides
  logic checks_on = 1'b0;  // declared values: processes at time 0 may run before any initial
  logic random_traffic = 1'b1;
  logic held_write = 1'b1;
  logic [NUM_MEMS-1:0] run_enabled = '0;

  // ---------------------------------------------------------------- design under test and SRAMs
`ifdef ALB_CFG_MCU
  `include "tb_alb_mbist_mcu.svh"
`else
  `include "tb_alb_mbist_pad.svh"
`endif

  // Timing probes only: the controller's state and its CONTROL strobe say when to act and
  // which cycle a measurement starts or ends; no reading is taken from them.
  wire [STATE_W-1:0] probe_state = u_dut.u_mbist.u_seq.state;
  wire probe_wr_control = u_dut.u_mbist.u_seq.wr_control;
  wire [PAYLOAD_W-1:0] probe_payload = u_dut.u_mbist.u_seq.wr_payload;

  // clk 50 MHz from a random phase against TCK
  integer clk_phase_ps;
  initial begin
    clk = 1'b0;
    clk_phase_ps = $urandom_range(0, 2 * CLK_HALF_NS * 1000 - 1);
    #(clk_phase_ps * 1ps);
    forever #(CLK_HALF_NS) clk = ~clk;
  end

  // TCK jitter: each half period the nominal one plus up to jitter_ns, never faster
  integer tck_half_ns;
  integer jitter_ns;
  logic   jitter_hold;  // fixed TCK while an update is aimed at a clk cycle

  initial begin
    tck_half_ns = 25;  // 20 MHz
    jitter_ns   = 0;
    jitter_hold = 1'b0;
  end

  always @(tck) begin
    if (jitter_hold || jitter_ns == 0) jtag_half_ns = tck_half_ns;
    else jtag_half_ns = tck_half_ns + $urandom_range(0, jitter_ns);
  end

  // ---------------------------------------------------------------- pin-level TAP tracker
  // Follows TMS, TDI and TRST* with the 1149.1 state table, so the bench knows which Update-DR
  // is a complete CONTROL write and when its strobe must reach the controller.
  integer tap_pins_state;
  reg [IR_W-1:0] ir_pins_shift;
  reg [IR_W-1:0] ir_pins;
  integer dr_pins_shifts;
  logic ctl_pending = 1'b0;
  integer ctl_edges;
  integer ctl_latency_worst;
  integer ctl_latency_count;

  initial begin
    tap_pins_state = -1;
    ir_pins = IR_IDCODE;
    ir_pins_shift = 0;
    dr_pins_shifts = 0;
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

  always @(negedge tck) begin
    if (tap_pins_state == JTAG_UPDATE_IR) ir_pins = ir_pins_shift;
    if (tap_pins_state == JTAG_UPDATE_DR && ir_pins == IR_CONTROL && dr_pins_shifts >= LEN_CONTROL
        && !ctl_pending) begin
      ctl_pending = 1'b1;  // latency counted from this falling edge
      ctl_edges   = 0;
    end
  end

  // ---------------------------------------------------------------- controller monitor
  // clk_cycles is the index of the edge that ends the cycle being looked at.
  integer clk_cycles = 0;
  integer max_cycles = 0;
  integer run_strobe_cycle;  // last RUN strobe taken in IDLE or DONE
  integer done_cycle;  // first DONE after it
  integer stop_cycle = -1;  // last STOP strobe in a run state
  integer stop_state_seen;
  integer idle_after_stop;  // cycles from the STOP strobe to IDLE
  integer release_after_stop;  // cycles from the STOP strobe to mbist_active low
  integer state_prev;
  integer state_entry[16];  // last entry and exit edge of each state code
  integer state_exit[16];
  integer rst_low_edges = 0;  // edges that sampled rst_n low, in a row
  integer rst_last_width = 0;  // of the last reset pulse, taken at the edge that sampled it high
  logic rst_release_edge = 1'b0;  // this edge sampled rst_n high after a pulse

  function automatic logic run_state(input integer state);
    return state >= ST_CHECK && state <= ST_VERIFY;
  endfunction

  task automatic monitor_reset;
    run_strobe_cycle = -1;
    done_cycle = -1;
    stop_cycle = -1;
    stop_state_seen = -1;
    idle_after_stop = -1;
    release_after_stop = -1;
    for (int s = 0; s < 16; s++) begin
      state_entry[s] = -1;
      state_exit[s]  = -1;
    end
  endtask

  initial begin
    clk_cycles = 0;
    max_cycles = 0;
    state_prev = ST_IDLE;
    rst_low_edges = 0;
    rst_last_width = 0;
    rst_release_edge = 1'b0;
    monitor_reset;
  end

  always @(posedge clk) begin : monitor
    clk_cycles = clk_cycles + 1;
    if (max_cycles > 0 && clk_cycles > max_cycles)
      $fatal(1, "watchdog: %0d clk cycles", clk_cycles);
    rst_release_edge = rst_n && (rst_low_edges > 0);
    if (rst_release_edge) rst_last_width = rst_low_edges;
    rst_low_edges = rst_n ? 0 : rst_low_edges + 1;

    if (ctl_pending) begin
      ctl_edges = ctl_edges + 1;
      if (probe_wr_control) begin
        ctl_pending = 1'b0;
        ctl_latency_count = ctl_latency_count + 1;
        if (ctl_edges > ctl_latency_worst) ctl_latency_worst = ctl_edges;
      end else if (ctl_edges > STROBE_TIMEOUT) begin
        $fatal(1, "a complete CONTROL update never reached the controller");
      end
    end

    if (checks_on && rst_n && probe_wr_control) begin
      if (probe_payload[CTL_LEN-1:0] == (1 << CTL_RUN_BIT) &&
          (probe_state == ST_IDLE || probe_state == ST_DONE)) begin
        run_strobe_cycle = clk_cycles;
        done_cycle = -1;
      end
      if (probe_payload[CTL_LEN-1:0] == (1 << CTL_STOP_BIT) && run_state(probe_state)) begin
        stop_cycle = clk_cycles;
        stop_state_seen = probe_state;
        idle_after_stop = -1;
        release_after_stop = -1;
      end
    end
    if (probe_state != state_prev) begin
      state_entry[probe_state] = clk_cycles;
      state_exit[state_prev]   = clk_cycles;
      if (probe_state == ST_DONE && done_cycle < 0 && run_strobe_cycle >= 0)
        done_cycle = clk_cycles;
    end
    state_prev = probe_state;
    if (stop_cycle >= 0 && clk_cycles > stop_cycle) begin
      if (idle_after_stop < 0 && probe_state == ST_IDLE) idle_after_stop = clk_cycles - stop_cycle;
      if (release_after_stop < 0 && !mbist_active) release_after_stop = clk_cycles - stop_cycle;
      if (clk_cycles - stop_cycle > ABORT_CYCLES_MAX + 1 && mbist_active)
        $fatal(1, "mbist_active high %0d cycles after the STOP strobe", clk_cycles - stop_cycle);
    end
  end

  // One cycle after rst_n is sampled low the controller is in IDLE and every collar out of test
  // mode (specification, "Clocks and resets"); the SRAM sides check the mux from then on. That
  // cycle ends at the second edge of a longer pulse, or at the release edge of a one-cycle one.
  always @(negedge clk) begin
    if (checks_on && (rst_low_edges >= 2 || rst_release_edge) &&
        (mbist_active || probe_state != ST_IDLE))
      $fatal(
          1,
          "%0d cycles into rst_n (released %b): mbist_active %b, state %0d",
          rst_low_edges,
          rst_release_edge,
          mbist_active,
          probe_state
      );
  end

  // ---------------------------------------------------------------- JTAG driver process
  // The scans run in this one process and the command loop hands them over: Verilator inlines
  // every task call, and a scan inlined at each call site takes gcc minutes.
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
  integer tck_stop_ns;  // armed: TCK stops this long after the next DR scan's Update-DR

  initial begin
    drv_req = 1'b0;
    drv_ack = 1'b0;
    tck_stop_ns = 0;
  end

  always begin : jtag_driver
    wait (drv_req !== drv_ack);
    case (drv_kind)
      DRV_IR:  jtag_ir_scan(drv_ir, drv_ir_capture);
      DRV_DR: begin
        if (tck_stop_ns > 0) begin
          if (jtag_state != JTAG_RTI) jtag_goto(JTAG_RTI);
          // Select-DR, Capture-DR, Shift-DR, the shifts, then Update-DR: stop after its fall
          jtag_stop_after_edges = 3 + drv_nshift + 1;
          jtag_stop_ns = tck_stop_ns;
          tck_stop_ns = 0;
        end
        jtag_dr_scan_cut(drv_len, dr_in, dr_out, drv_nshift, 1'b1);
      end
      default: jtag_goto(drv_target);
    endcase
    drv_ack = drv_req;
  end

  task automatic drv_call(input integer kind);
    drv_kind = kind;
    drv_req  = ~drv_ack;
    wait (drv_ack === drv_req);
  endtask

  task automatic drv_dr_scan_cut(input integer len, input integer nshift);
    drv_len = len;
    drv_nshift = nshift;
    drv_call(DRV_DR);
  endtask

  task automatic drv_goto(input integer target_state);
    drv_target = target_state;
    drv_call(DRV_GOTO);
  endtask

  // ---------------------------------------------------------------- register access
  reg [IR_W-1:0] current_ir;

  function automatic integer reg_ir(input [8*16-1:0] name);
    case (name)
      "CONFIG": return IR_CONFIG;
      "ALGO": return IR_ALGO;
      "CONTROL": return IR_CONTROL;
      "STATUS": return IR_STATUS;
      "DIAG": return IR_DIAG;
      "REPAIR": return IR_REPAIR;
      "IDCODE": return IR_IDCODE;
      "BYPASS": return IR_BYPASS;
      default: return -1;
    endcase
  endfunction

  function automatic integer reg_len(input [8*16-1:0] name);
    case (name)
      "CONFIG": return LEN_CONFIG;
      "ALGO": return LEN_ALGO;
      "CONTROL": return LEN_CONTROL;
      "STATUS": return LEN_STATUS;
      "DIAG": return LEN_DIAG;
      "REPAIR": return LEN_REPAIR;
      "IDCODE": return IDCODE_LEN;
      "BYPASS": return 1;
      default: return -1;
    endcase
  endfunction

  task automatic select_ir(input [IR_W-1:0] ir);
    if (ir != current_ir) begin
      drv_ir = ir;
      drv_call(DRV_IR);
      if (drv_ir_capture != IR_CAPTURE)
        $fatal(1, "IR capture %b, expected %b", drv_ir_capture, IR_CAPTURE);
      current_ir = ir;
    end
  endtask

  task automatic scan_reg(input [8*16-1:0] name, input integer nshift);
    integer ir;
    ir = reg_ir(name);
    if (ir < 0) $fatal(1, "unknown register %0s", name);
    select_ir(ir[IR_W-1:0]);
    drv_dr_scan_cut(reg_len(name), nshift);
  endtask

  task automatic read_status;
    dr_in = 0;
    scan_reg("STATUS", LEN_STATUS);
  endtask

  // DIAG and REPAIR data come through the status snapshot: scan until the echo shows the index,
  // then once more, so the reading was captured after the update took effect.
  task automatic read_selected(input [8*16-1:0] name, input integer echo_lsb, input integer echo_w,
                               input integer index);
    integer tries;
    integer echo;
    tries = 0;
    echo  = -1;
    while (echo != index) begin
      if (tries == ECHO_TRIES) $fatal(1, "%0s echo never showed index 0x%0h", name, index);
      scan_reg(name, reg_len(name));
      echo  = (dr_out >> echo_lsb) & ((1 << echo_w) - 1);
      tries = tries + 1;
    end
    scan_reg(name, reg_len(name));
    echo = (dr_out >> echo_lsb) & ((1 << echo_w) - 1);
    if (echo != index) $fatal(1, "%0s echo 0x%0h after it showed 0x%0h", name, echo, index);
  endtask

  task automatic wait_cycles(input integer n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // Poll STATUS until the run state reads `state`; progress read during the run never falls.
  task automatic poll_state(input integer state, input integer budget);
    integer start_cycle;
    integer polls;
    integer state_read;
    integer progress;
    integer last_progress;
    integer progress_values;  // distinct progress readings in run states
    start_cycle = clk_cycles;
    polls = 0;
    last_progress = -1;
    progress_values = 0;
    read_status;
    state_read = (dr_out >> F_STATE) & ((1 << STATE_W) - 1);
    while (state_read != state) begin
      progress = (dr_out >> STAT_PROGRESS_LSB) & ((1 << PROGRESS_W) - 1);
      if (run_state(state_read)) begin
        if (progress < last_progress)
          $fatal(1, "progress fell from %0d to %0d during the run", last_progress, progress);
        if (progress != last_progress) progress_values = progress_values + 1;
        last_progress = progress;
      end
      if (clk_cycles - start_cycle > budget)
        $fatal(
            1,
            "watchdog: state %0d not read after %0d clk cycles (%0d polls, reading %0d)",
            state,
            clk_cycles - start_cycle,
            polls,
            state_read
        );
      read_status;
      state_read = (dr_out >> F_STATE) & ((1 << STATE_W) - 1);
      polls = polls + 1;
    end
    $display("POLL state=%0d cycles=%0d polls=%0d progress_values=%0d", state,
             clk_cycles - start_cycle, polls, progress_values);
  endtask

  // ---------------------------------------------------------------- resets
  task automatic pulse_reset(input integer cycles, input logic with_por);
    @(negedge clk);
    rst_n = 1'b0;
    if (with_por) por_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    por_n = 1'b1;
  endtask

  // rst_n falls `delay` cycles into the controller's next visit of `state`.
  task automatic reset_in(input integer state, input integer delay, input integer cycles,
                          input integer budget);
    integer start_cycle;
    start_cycle = clk_cycles;
    while (probe_state != state) begin
      @(posedge clk);
      #1;
      if (clk_cycles - start_cycle > budget) $fatal(1, "watchdog: state %0d never came", state);
    end
    wait_cycles(delay);
    @(negedge clk);
    if (probe_state != state)
      $fatal(1, "rst_n aimed at state %0d falls in state %0d", state, probe_state);
    $display("RESET state=%0d delay=%0d cycle=%0d", state, delay, clk_cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    // after the release edge: the pulse's width in edges, mbist_active and the state
    @(posedge clk);
    @(negedge clk);
    $display("RELEASE edges=%0d active=%0b idle=%0b", rst_last_width, mbist_active,
             probe_state == ST_IDLE);
  endtask

  // ---------------------------------------------------------------- aimed CONTROL updates
  // A CONTROL scan shifted and parked in Pause-DR; its release (Exit2-DR, Update-DR) starts 1 ns
  // after a chosen clk edge with TCK unjittered, so every release meets the clk side in the same
  // phase and takes the same number of cycles to the strobe.
  task automatic control_park(input [CTL_LEN-1:0] bits);
    bit tdo_bit;
    select_ir(IR_CONTROL);
    drv_goto(JTAG_SHIFT_DR);
    for (int i = 0; i < CTL_LEN; i++) jtag_clock(i == CTL_LEN - 1, bits[i], tdo_bit);
    jtag_clock(1'b0, 1'b0, tdo_bit);  // Pause-DR
  endtask

  task automatic control_release(input integer at_cycle);
    bit tdo_bit;
    while (clk_cycles < at_cycle) begin
      @(posedge clk);
      #1;
    end
    jtag_clock(1'b1, 1'b0, tdo_bit);  // Exit2-DR
    jtag_clock(1'b1, 1'b0, tdo_bit);  // Update-DR
    jtag_clock(1'b0, 1'b0, tdo_bit);  // Run-Test/Idle
  endtask

  task automatic wait_probe_run(input integer budget);
    integer start_cycle;
    start_cycle = clk_cycles;
    while (run_strobe_cycle < 0) begin
      wait_cycles(1);
      if (clk_cycles - start_cycle > budget) $fatal(1, "RUN never reached the controller");
    end
  endtask

  task automatic wait_probe_done(input integer budget);
    integer start_cycle;
    start_cycle = clk_cycles;
    while (done_cycle < 0) begin
      wait_cycles(1);
      if (clk_cycles - start_cycle > budget) $fatal(1, "watchdog: the run never reached DONE");
    end
  endtask

  // stop_in: a reference run measures when `state` comes after the RUN strobe and how long it
  // lasts; a second run gets a STOP aimed at `at` cycles into that visit (the middle if `at` is
  // negative). Prints where it landed, or that no release can reach it (the visit ends before
  // the earliest STOP over the pins).
  task automatic stop_in(input integer state, input integer budget, input integer at);
    integer release_cycle;
    integer fire_latency;
    integer offset;
    integer len;
    integer target_cycle;
    integer earliest;
    integer start_cycle;
    jitter_hold = 1'b1;
    monitor_reset;
    control_park(1 << CTL_RUN_BIT);
    control_release(clk_cycles + 2);
    wait_probe_run(STROBE_TIMEOUT);
    wait_probe_done(budget);
    if (state_entry[state] < 0 || state_exit[state] < state_entry[state])
      $fatal(1, "the reference run never left state %0d", state);
    offset = state_entry[state] - run_strobe_cycle;
    len = state_exit[state] - state_entry[state];

    monitor_reset;
    control_park(1 << CTL_RUN_BIT);
    release_cycle = clk_cycles + 2;
    control_release(release_cycle);
    wait_probe_run(STROBE_TIMEOUT);
    fire_latency = run_strobe_cycle - release_cycle;
    target_cycle = run_strobe_cycle + offset + ((at < 0) ? len / 2 : at);
    control_park(1 << CTL_STOP_BIT);
    earliest = clk_cycles + 1 + fire_latency - run_strobe_cycle;
    if (clk_cycles + 1 + fire_latency > target_cycle) begin
      control_release(clk_cycles + 1);
    end else begin
      control_release(target_cycle - fire_latency);
    end
    start_cycle = clk_cycles;
    while (stop_cycle < 0 && probe_state != ST_DONE) begin
      wait_cycles(1);
      if (clk_cycles - start_cycle > budget) $fatal(1, "watchdog: no STOP and no DONE");
    end
    while (stop_cycle >= 0 && idle_after_stop < 0) begin
      wait_cycles(1);
      if (clk_cycles - stop_cycle > 4 * ABORT_CYCLES_MAX) $fatal(1, "no IDLE after the STOP");
    end
    wait_cycles(2);
    $display(
        "STOP state=%0d landed=%0d offset=%0d len=%0d earliest=%0d idle=%0d release=%0d at=%0d",
        state, stop_state_seen, offset, len, earliest, idle_after_stop, release_after_stop,
        stop_cycle - state_entry[state]);
    if (stop_cycle >= 0)
      $display("TARGET abort_to_idle measured=%0d limit=%0d", idle_after_stop, ABORT_CYCLES_MAX);
    jitter_hold = 1'b0;
  endtask

  // ---------------------------------------------------------------- command script
  // One command a line; readings print as "READ <tag> <hex>" (the captured DR, LSB first in).
  function automatic [7:0] first_char(input [8*32-1:0] word);
    first_char = 8'd0;
    for (int i = 0; i < 32; i++) if (word[8*i+:8] != 8'd0) first_char = word[8*i+:8];
  endfunction

  task automatic run_script(input [8*1024-1:0] path);
    reg [8*1024-1:0] line;
    reg [8*32-1:0] cmd;
    reg [8*32-1:0] tag;
    reg [8*16-1:0] name;
    reg [JTAG_MAX_DR-1:0] value;
    integer fd;
    integer n;
    integer a;
    integer b;
    integer c;
    integer line_no;
    bit tdo_bit;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open script %0s", path);
    line_no = 0;
    while (!$feof(
        fd
    )) begin
      line = 0;
      n = $fgets(line, fd);
      line_no = line_no + 1;
      cmd = 0;
      if (n > 0) n = $sscanf(line, "%s", cmd);
      if (n <= 0 || first_char(cmd) == "#") begin
        // blank line or comment
      end else if (cmd == "tck_half") begin
        if ($sscanf(line, "%s %d", cmd, a) != 2 || a < TCK_HALF_MIN_NS)
          $fatal(1, "line %0d: bad tck_half", line_no);
        tck_half_ns  = a;
        jtag_half_ns = a;
      end else if (cmd == "jitter") begin
        if ($sscanf(line, "%s %d", cmd, a) != 2) $fatal(1, "line %0d: bad jitter", line_no);
        jitter_ns = a;
      end else if (cmd == "watchdog") begin
        if ($sscanf(line, "%s %d", cmd, a) != 2) $fatal(1, "line %0d: bad watchdog", line_no);
        max_cycles = clk_cycles + a;
      end else if (cmd == "traffic") begin
        if ($sscanf(line, "%s %s", cmd, name) != 2) $fatal(1, "line %0d: bad traffic", line_no);
        if (name == "random") random_traffic = 1'b1;
        else if (name == "idle") random_traffic = 1'b0;
        else $fatal(1, "line %0d: traffic random or idle", line_no);
      end else if (cmd == "held") begin
        if ($sscanf(line, "%s %s", cmd, name) != 2) $fatal(1, "line %0d: bad held", line_no);
        if (name == "write") held_write = 1'b1;
        else if (name == "read") held_write = 1'b0;
        else $fatal(1, "line %0d: held write or read", line_no);
      end else if (cmd == "enabled") begin
        if ($sscanf(line, "%s %h", cmd, value) != 2) $fatal(1, "line %0d: bad enabled", line_no);
        run_enabled = value[NUM_MEMS-1:0];
      end else if (cmd == "sram_load") begin
        load_srams;
      end else if (cmd == "ir") begin
        // raw IR scan: prints the captured IR
        if ($sscanf(line, "%s %s %h", cmd, tag, value) != 3) $fatal(1, "line %0d: bad ir", line_no);
        drv_ir = value[IR_W-1:0];
        drv_call(DRV_IR);
        current_ir = value[IR_W-1:0];
        $display("READ %0s %0h", tag, drv_ir_capture);
      end else if (cmd == "dr") begin
        // raw DR scan of the current IR: length, value
        if ($sscanf(line, "%s %s %d %h", cmd, tag, a, value) != 4)
          $fatal(1, "line %0d: bad dr", line_no);
        dr_in = value;
        drv_dr_scan_cut(a, a);
        $display("READ %0s %0h", tag, dr_out);
      end else if (cmd == "write" || cmd == "config") begin
        // DR scan of a register at its length
        if (cmd == "config") begin
          n = $sscanf(line, "%s %s %h", cmd, tag, value);
          name = "CONFIG";
          n = n + 1;
          run_enabled = value[CFG_MEM_EN_LSB+:NUM_MEMS];
        end else begin
          n = $sscanf(line, "%s %s %s %h", cmd, tag, name, value);
        end
        if (n != 4 || reg_len(name) < 0) $fatal(1, "line %0d: bad write", line_no);
        dr_in = value;
        scan_reg(name, reg_len(name));
        $display("READ %0s %0h", tag, dr_out);
      end else if (cmd == "scan") begin
        // a scan of nshift bits (short or long) with Update-DR
        if ($sscanf(line, "%s %s %s %d %h", cmd, tag, name, a, value) != 5 || reg_len(name) < 0)
          $fatal(1, "line %0d: bad scan", line_no);
        dr_in = value;
        scan_reg(name, a);
        $display("READ %0s %0h", tag, dr_out);
      end else if (cmd == "status") begin
        if ($sscanf(line, "%s %s", cmd, tag) != 2) $fatal(1, "line %0d: bad status", line_no);
        read_status;
        $display("READ %0s %0h", tag, dr_out);
      end else if (cmd == "status_wait") begin
        // STATUS again until a field reads a value: fields that cross as the snapshot lag
        if ($sscanf(line, "%s %s %d %d %h", cmd, tag, a, b, value) != 5)
          $fatal(1, "line %0d: bad status_wait", line_no);
        read_status;
        c = 0;
        while (((dr_out >> a) & ((1 << b) - 1)) != value && c < ECHO_TRIES) begin
          read_status;
          c = c + 1;
        end
        $display("READ %0s %0h", tag, dr_out);
      end else if (cmd == "diag") begin
        // DIAG update value (index, POP fields), then the reading of that index
        if ($sscanf(line, "%s %s %h", cmd, tag, value) != 3)
          $fatal(1, "line %0d: bad diag", line_no);
        dr_in = value;
        scan_reg("DIAG", LEN_DIAG);
        $display("READ %0s_write %0h", tag, dr_out);
        dr_in[DIAG_POP_BIT] = 1'b0;  // the readings only select
        read_selected("DIAG", DIAG_ECHO_LSB, DIAG_IDX_W, value[DIAG_INDEX_LSB+:DIAG_IDX_W]);
        $display("READ %0s %0h", tag, dr_out);
      end else if (cmd == "repair") begin
        // REPAIR update value (index, write flag, word), then the reading of that SRAM
        if ($sscanf(line, "%s %s %h", cmd, tag, value) != 3)
          $fatal(1, "line %0d: bad repair", line_no);
        dr_in = value;
        scan_reg("REPAIR", LEN_REPAIR);
        $display("READ %0s_write %0h", tag, dr_out);
        dr_in[REP_WRITE_BIT] = 1'b0;  // the readings only select
        read_selected("REPAIR", REP_ECHO_LSB, MEM_IDX_W, value[REP_MEM_LSB+:MEM_IDX_W]);
        $display("READ %0s %0h", tag, dr_out);
      end else if (cmd == "run") begin
        if ($sscanf(line, "%s %s", cmd, tag) != 2) $fatal(1, "line %0d: bad run", line_no);
        monitor_reset;
        dr_in = 1 << CTL_RUN_BIT;
        scan_reg("CONTROL", LEN_CONTROL);
        $display("READ %0s %0h", tag, dr_out);
      end else if (cmd == "wait") begin
        if ($sscanf(line, "%s %d", cmd, a) != 2) $fatal(1, "line %0d: bad wait", line_no);
        wait_cycles(a);
      end else if (cmd == "wait_state") begin
        if ($sscanf(line, "%s %d %d", cmd, a, b) != 3)
          $fatal(1, "line %0d: bad wait_state", line_no);
        poll_state(a, b);
      end else if (cmd == "target") begin
        // cycles from the last accepted RUN strobe to DONE
        if ($sscanf(line, "%s %s %d", cmd, tag, a) != 3) $fatal(1, "line %0d: bad target", line_no);
        if (run_strobe_cycle < 0 || done_cycle < 0) $fatal(1, "target %0s: no run to DONE", tag);
        $display("TARGET %0s measured=%0d limit=%0d", tag, done_cycle - run_strobe_cycle, a);
      end else if (cmd == "rst") begin
        if ($sscanf(line, "%s %d", cmd, a) != 2) $fatal(1, "line %0d: bad rst", line_no);
        pulse_reset(a, 1'b0);
      end else if (cmd == "por") begin
        if ($sscanf(line, "%s %d", cmd, a) != 2) $fatal(1, "line %0d: bad por", line_no);
        pulse_reset(a, 1'b1);
      end else if (cmd == "rst_in") begin
        if ($sscanf(line, "%s %d %d %d %d", cmd, a, b, c, n) != 5)
          $fatal(1, "line %0d: bad rst_in", line_no);
        reset_in(a, b, c, n);
      end else if (cmd == "stop_in") begin
        // state, budget, and the STOP's cycle into the state's visit (-1: the middle)
        if ($sscanf(line, "%s %d %d %d", cmd, a, b, c) != 4 || c < -1)
          $fatal(1, "line %0d: bad stop_in", line_no);
        stop_in(a, b, c);
      end else if (cmd == "trst_shift") begin
        // a DR scan of a register cut by TRST* after nshift bits in Shift-DR
        if ($sscanf(line, "%s %s %d %h", cmd, name, a, value) != 4 || reg_ir(name) < 0)
          $fatal(1, "line %0d: bad trst_shift", line_no);
        select_ir(reg_ir(name));
        drv_goto(JTAG_SHIFT_DR);
        for (int i = 0; i < a; i++) jtag_clock(1'b0, value[i], tdo_bit);
        jtag_reset_trst(200);
        current_ir = IR_IDCODE;
      end else if (cmd == "tms_reset") begin
        jtag_reset_tms();
        current_ir = IR_IDCODE;
      end else if (cmd == "tck_stop") begin
        // arm: TCK stops for this many ns after the next DR scan's Update-DR
        if ($sscanf(line, "%s %d", cmd, a) != 2) $fatal(1, "line %0d: bad tck_stop", line_no);
        tck_stop_ns = a;
      end else if (cmd == "cycle") begin
        if ($sscanf(line, "%s %s", cmd, tag) != 2) $fatal(1, "line %0d: bad cycle", line_no);
        $display("CYCLE %0s %0d", tag, clk_cycles);
      end else if (cmd == "gaps") begin
        if ($sscanf(line, "%s %s", cmd, tag) != 2) $fatal(1, "line %0d: bad gaps", line_no);
        print_gaps(tag);
      end else if (cmd == "held_report") begin
        if ($sscanf(line, "%s %s", cmd, tag) != 2) $fatal(1, "line %0d: bad held_report", line_no);
        print_held(tag);
      end else if (cmd == "pins") begin
        if ($sscanf(line, "%s %s", cmd, tag) != 2) $fatal(1, "line %0d: bad pins", line_no);
        print_pins(tag);
      end else begin
        $fatal(1, "line %0d: unknown command %0s", line_no, cmd);
      end
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------- test sequence
  initial begin : test
    reg [8*1024-1:0] path;
    checks_on = 1'b0;
    random_traffic = 1'b1;
    held_write = 1'b1;
    run_enabled = '0;
    current_ir = IR_IDCODE;
    rst_n = 1'b0;
    por_n = 1'b0;
    bisr_start = 1'b0;
    s_fuse_valid = 1'b0;
    s_fuse_data = '0;
    if (!$value$plusargs("script=%s", path)) $fatal(1, "no +script=<path>");
    // power-up: clk reset, power-on reset and TRST* together, then a TMS reset with clk running
    jtag_init();
    jtag_set_half_period(tck_half_ns);
    repeat (4) @(posedge clk);
    jtag_reset_trst(200);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    por_n = 1'b1;
    checks_on = 1'b1;
    jtag_reset_tms();
    run_script(path);
    $display("TARGET control_latency measured=%0d limit=%0d count=%0d", ctl_latency_worst,
             CONTROL_LATENCY_MAX, ctl_latency_count);
    $display("SCRIPT DONE cycles=%0d", clk_cycles);
    $finish;
  end

endmodule
