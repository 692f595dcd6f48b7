// Run controller: CONFIG register, run state machine, shift divider and counter, SE settle,
// per-domain launch and capture enables and the abort sequence.

module alb_seq #(
    /* verilator lint_off UNUSEDPARAM */  // every unit takes the full configuration
    parameter integer NUM_CHAINS = 32,
    parameter integer MAX_CHAIN_LEN = 1024,
    parameter integer PRPG_W = 64,
    parameter integer MISR_W = 64,
    parameter integer NUM_DOMAINS = 4,
    parameter integer MASK_ENTRIES = 32,
    parameter integer CKPT_DEPTH = 16,
    parameter integer PATTERN_W = 16
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    wr_config,
    wr_control,
    wr_payload,
    cfg_patterns,
    cfg_seed,
    cfg_poly,
    cfg_chain_len,
    cfg_klog,
    cfg_applied,
    state,
    run_active,
    run_start,
    clear_cmd,
    check_fail,
    run_abort,
    run_done,
    prpg_load,
    pattern_shift,
    shift_pulse,
    si_enable,
    si_flush,
    flush_start,
    flush_phase,
    misr_step,
    misr_clear,
    pat_idx,
    capture_start,
    unload_done,
    compare_start,
    patterns_done,
    check_err,
    flush_done,
    flush_fail,
    cmp_done,
    scan_en,
    clk_en,
    lbist_active
);

  `include "alb_lbist_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire wr_config;
  input wire wr_control;
  input wire [PAYLOAD_W-1:0] wr_payload;
  output wire [PATTERN_W-1:0] cfg_patterns;
  output wire [PRPG_W-1:0] cfg_seed;
  output wire [PRPG_W-1:0] cfg_poly;
  output wire [CHAIN_LEN_W-1:0] cfg_chain_len;
  output wire [KLOG_W-1:0] cfg_klog;
  output wire cfg_applied;
  output wire [STATE_W-1:0] state;
  output wire run_active;
  output wire run_start;
  output wire clear_cmd;
  output wire check_fail;
  output wire run_abort;
  output wire run_done;
  output wire prpg_load;
  output wire pattern_shift;
  output wire shift_pulse;
  output wire si_enable;
  output wire si_flush;
  output wire flush_start;
  output wire flush_phase;
  output wire misr_step;
  output wire misr_clear;
  output wire [PATTERN_W-1:0] pat_idx;
  output wire capture_start;
  output wire unload_done;
  output wire compare_start;
  output wire [PATTERN_W-1:0] patterns_done;
  input wire [ERR_W-1:0] check_err;
  input wire flush_done;
  input wire flush_fail;
  input wire cmp_done;
  output wire scan_en;
  output wire [NUM_DOMAINS-1:0] clk_en;
  output wire lbist_active;

  // ---------------------------------------------------------------- local sizes and sub-phases
  localparam integer SETTLE_MAX = 1 << SETTLE_W;
  localparam integer WIN_W = $clog2(2 * SETTLE_MAX + 2 * NUM_DOMAINS + 2);
  localparam integer SHIFT_CNT_W = (FLUSH_CNT_W > CHAIN_LEN_W) ? FLUSH_CNT_W : CHAIN_LEN_W;
  localparam integer AUX_W = 2;
  localparam integer PHASE_W = 3;

  // Cycles from flush_start (and SE / lbist_active rise) to the divider start: covers
  // s <= SETTLE_MAX and two idle cycles after lbist_active rises.
  localparam [AUX_W-1:0] FLUSH_LEAD_LAST = 2'd3;
  localparam [AUX_W-1:0] CHECK_DECIDE = 2'd2;  // check_err registered twice since run_start
  localparam [AUX_W-1:0] CHECK_FAILED = 2'd3;  // check_fail cycle, DONE next
  localparam [AUX_W-1:0] ABORT_SE_OFF = 2'd1;
  localparam [AUX_W-1:0] ABORT_LAST = 2'd2;

  localparam integer FLUSH_TERM = FLUSH_SHIFTS - 1;
  localparam integer DOMAINS_X2 = 2 * NUM_DOMAINS;

  // Sub-phases of the shift states (FLUSH_PRE, FLUSH_POST, LOAD, SHIFT).
  localparam [PHASE_W-1:0] PH_NONE = 3'd0;
  localparam [PHASE_W-1:0] PH_LEAD = 3'd1;  // flush lead-in, SE high, no pulse
  localparam [PHASE_W-1:0] PH_PULSE = 3'd2;  // shift pulses at the divider
  localparam [PHASE_W-1:0] PH_WAIT = 3'd3;  // wait for flush_done
  localparam [PHASE_W-1:0] PH_SE_OFF = 3'd4;  // SE low, lbist_active high
  localparam [PHASE_W-1:0] PH_ACT_OFF = 3'd5;  // lbist_active low
  localparam [PHASE_W-1:0] PH_END = 3'd6;  // window position 0 after the last LOAD/SHIFT pulse

  // ---------------------------------------------------------------- CONFIG register (the run's copy)
  reg [PATTERN_W-1:0] cfg_patterns_reg;
  reg [PRPG_W-1:0] cfg_seed_reg;
  reg [PRPG_W-1:0] cfg_poly_reg;
  reg [CHAIN_LEN_W-1:0] cfg_chain_len_reg;
  reg [DIV_W-1:0] cfg_div_reg;
  reg [KLOG_W-1:0] cfg_klog_reg;
  reg [SETTLE_W-1:0] cfg_settle_reg;

  reg run_active_reg;
  wire cfg_load = wr_config & ~run_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_patterns_reg <= {PATTERN_W{1'b0}};
      cfg_seed_reg <= {PRPG_W{1'b0}};
      cfg_poly_reg <= {PRPG_W{1'b0}};
      cfg_chain_len_reg <= {CHAIN_LEN_W{1'b0}};
      cfg_div_reg <= {DIV_W{1'b0}};
      cfg_klog_reg <= {KLOG_W{1'b0}};
      cfg_settle_reg <= {SETTLE_W{1'b0}};
    end else if (cfg_load) begin
      cfg_patterns_reg <= wr_payload[CFG_PATTERNS_LSB+:PATTERN_W];
      cfg_seed_reg <= wr_payload[CFG_SEED_LSB+:PRPG_W];
      cfg_poly_reg <= wr_payload[CFG_POLY_LSB+:PRPG_W];
      cfg_chain_len_reg <= wr_payload[CFG_CHAIN_LEN_LSB+:CHAIN_LEN_W];
      cfg_div_reg <= wr_payload[CFG_DIV_LSB+:DIV_W];
      cfg_klog_reg <= wr_payload[CFG_KLOG_LSB+:KLOG_W];
      cfg_settle_reg <= wr_payload[CFG_SETTLE_LSB+:SETTLE_W];
    end
  end

  // ---------------------------------------------------------------- terminal counts
  // Registered from the CONFIG register, which is static from RUN on; CHECK lasts longer
  // than their one-cycle lag.
  reg [SHIFT_CNT_W-1:0] len_term_reg;  // L - 1
  reg [PATTERN_W-1:0] pat_term_reg;  // N - 1
  reg [WIN_W-1:0] lc_first_reg;  // window position of domain 0 launch: s
  reg [WIN_W-1:0] lc_last_reg;  // last capture: s + 2D - 1
  reg [WIN_W-1:0] se_rise_reg;  // first SE-high position after capture: s + 2D + 1
  reg [WIN_W-1:0] win_last_reg;  // last window position: 2s + 2D - 1

  wire [WIN_W-1:0] settle_cycles = {{(WIN_W - SETTLE_W) {1'b0}}, cfg_settle_reg} + 1'b1;
  wire [SHIFT_CNT_W-1:0] chain_len_ext = {{(SHIFT_CNT_W - CHAIN_LEN_W) {1'b0}}, cfg_chain_len_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      len_term_reg <= {SHIFT_CNT_W{1'b0}};
      pat_term_reg <= {PATTERN_W{1'b0}};
      lc_first_reg <= {WIN_W{1'b0}};
      lc_last_reg  <= {WIN_W{1'b0}};
      se_rise_reg  <= {WIN_W{1'b0}};
      win_last_reg <= {WIN_W{1'b0}};
    end else begin
      len_term_reg <= chain_len_ext - 1'b1;
      pat_term_reg <= cfg_patterns_reg - 1'b1;
      lc_first_reg <= settle_cycles;
      lc_last_reg  <= settle_cycles + DOMAINS_X2[WIN_W-1:0] - 1'b1;
      se_rise_reg  <= settle_cycles + DOMAINS_X2[WIN_W-1:0] + 1'b1;
      win_last_reg <= settle_cycles + settle_cycles + DOMAINS_X2[WIN_W-1:0] - 1'b1;
    end
  end

  // ---------------------------------------------------------------- sequencer position
  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] phase_next;
  reg [AUX_W-1:0] aux_reg;  // CHECK, flush lead-in and ABORT step
  reg [AUX_W-1:0] aux_next;
  reg [DIV_W-1:0] div_cnt_reg;  // cycle within the divider period, pulse at q - 1
  reg [DIV_W-1:0] div_cnt_next;
  reg [SHIFT_CNT_W-1:0] shift_cnt_reg;  // pulses done in this shift phase
  reg [SHIFT_CNT_W-1:0] shift_cnt_next;
  reg [SHIFT_CNT_W-1:0] shift_term_reg;  // index of its last pulse
  reg [SHIFT_CNT_W-1:0] shift_term_next;
  reg [WIN_W-1:0] win_reg;  // capture window position, 1 .. 2s + 2D - 1
  reg [WIN_W-1:0] win_next;
  reg [PATTERN_W-1:0] pat_idx_reg;
  reg [PATTERN_W-1:0] pat_idx_next;
  reg [PATTERN_W-1:0] patterns_done_reg;
  reg [PATTERN_W-1:0] patterns_done_next;
  reg flush_phase_reg;
  reg flush_phase_next;

  // Event pulses, set on the transition that starts their cycle.
  reg run_start_next;
  reg clear_cmd_next;
  reg check_fail_next;
  reg abort_next;
  reg run_done_next;
  reg flush_start_next;
  reg capture_start_next;
  reg unload_done_next;
  reg compare_start_next;

  wire stop_cmd = wr_control & wr_payload[CTL_STOP_BIT];
  wire clear_req = wr_control & wr_payload[CTL_CLEAR_BIT];
  wire run_req = wr_control & wr_payload[CTL_RUN_BIT];
  wire stoppable = run_active_reg & (state_reg != ST_ABORT);  // CHECK .. COMPARE
  wire pulse_now = (phase_reg == PH_PULSE) & (div_cnt_reg == cfg_div_reg);
  wire last_pulse_now = pulse_now & (shift_cnt_reg == shift_term_reg);

  always @* begin
    state_next = state_reg;
    phase_next = phase_reg;
    aux_next = aux_reg;
    div_cnt_next = div_cnt_reg;
    shift_cnt_next = shift_cnt_reg;
    shift_term_next = shift_term_reg;
    win_next = win_reg;
    pat_idx_next = pat_idx_reg;
    patterns_done_next = patterns_done_reg;
    flush_phase_next = flush_phase_reg;
    run_start_next = 1'b0;
    clear_cmd_next = 1'b0;
    check_fail_next = 1'b0;
    abort_next = 1'b0;
    run_done_next = 1'b0;
    flush_start_next = 1'b0;
    capture_start_next = 1'b0;
    unload_done_next = 1'b0;
    compare_start_next = 1'b0;

    // Divider and pulse count of a shift phase.
    if (phase_reg == PH_PULSE) begin
      if (pulse_now) begin
        div_cnt_next   = {DIV_W{1'b0}};
        shift_cnt_next = shift_cnt_reg + 1'b1;
      end else begin
        div_cnt_next = div_cnt_reg + 1'b1;
      end
    end

    if (stop_cmd && stoppable) begin
      state_next = ST_ABORT;
      phase_next = PH_NONE;
      aux_next   = {AUX_W{1'b0}};
      abort_next = 1'b1;
    end else begin
      case (state_reg)
        ST_IDLE, ST_DONE: begin
          if (clear_req) begin
            state_next = ST_IDLE;
            clear_cmd_next = 1'b1;
          end else if (run_req) begin
            state_next = ST_CHECK;
            aux_next = {AUX_W{1'b0}};
            run_start_next = 1'b1;
            pat_idx_next = {PATTERN_W{1'b0}};
            patterns_done_next = {PATTERN_W{1'b0}};
          end
        end

        ST_CHECK: begin
          if (aux_reg == CHECK_DECIDE) begin
            if (check_err != ERR_NONE) begin
              aux_next = CHECK_FAILED;
              check_fail_next = 1'b1;
            end else begin
              state_next = ST_FLUSH_PRE;
              phase_next = PH_LEAD;
              aux_next = {AUX_W{1'b0}};
              flush_start_next = 1'b1;
              flush_phase_next = ERR_PHASE_PRE;
            end
          end else if (aux_reg == CHECK_FAILED) begin
            state_next = ST_DONE;
            run_done_next = 1'b1;
          end else begin
            aux_next = aux_reg + 1'b1;
          end
        end

        ST_FLUSH_PRE, ST_FLUSH_POST: begin
          case (phase_reg)
            PH_LEAD: begin
              if (aux_reg == FLUSH_LEAD_LAST) begin
                phase_next = PH_PULSE;
                div_cnt_next = {DIV_W{1'b0}};
                shift_cnt_next = {SHIFT_CNT_W{1'b0}};
                shift_term_next = FLUSH_TERM[SHIFT_CNT_W-1:0];
              end else begin
                aux_next = aux_reg + 1'b1;
              end
            end
            PH_PULSE: begin
              if (last_pulse_now) begin
                phase_next = PH_WAIT;
              end
            end
            PH_WAIT: begin
              if (flush_done) begin
                if (state_reg == ST_FLUSH_PRE && !flush_fail) begin
                  state_next = ST_LOAD;
                  phase_next = PH_PULSE;
                  div_cnt_next = {DIV_W{1'b0}};
                  shift_cnt_next = {SHIFT_CNT_W{1'b0}};
                  shift_term_next = len_term_reg;
                end else begin
                  phase_next = PH_SE_OFF;
                end
              end
            end
            PH_SE_OFF: begin
              phase_next = PH_ACT_OFF;
            end
            default: begin  // PH_ACT_OFF
              phase_next = PH_NONE;
              if (state_reg == ST_FLUSH_PRE) begin
                state_next = ST_DONE;
                run_done_next = 1'b1;
              end else begin
                state_next = ST_COMPARE;
                compare_start_next = 1'b1;
              end
            end
          endcase
        end

        ST_LOAD, ST_SHIFT: begin
          if (phase_reg == PH_PULSE) begin
            if (last_pulse_now) begin
              phase_next = PH_END;
              if (state_reg == ST_SHIFT) begin
                unload_done_next   = 1'b1;
                patterns_done_next = patterns_done_reg + 1'b1;
              end
            end
          end else begin  // PH_END: window position 0, SE still high
            if (state_reg == ST_SHIFT && pat_idx_reg == pat_term_reg) begin
              state_next = ST_FLUSH_POST;
              phase_next = PH_LEAD;
              aux_next = {AUX_W{1'b0}};
              flush_start_next = 1'b1;
              flush_phase_next = ERR_PHASE_POST;
            end else begin
              state_next = ST_CAPTURE;
              phase_next = PH_NONE;
              win_next = {{(WIN_W - 1) {1'b0}}, 1'b1};
              capture_start_next = 1'b1;
              if (state_reg == ST_SHIFT) begin
                pat_idx_next = pat_idx_reg + 1'b1;
              end
            end
          end
        end

        ST_CAPTURE: begin
          if (win_reg == win_last_reg) begin
            state_next = ST_SHIFT;
            phase_next = PH_PULSE;
            div_cnt_next = {DIV_W{1'b0}};
            shift_cnt_next = {SHIFT_CNT_W{1'b0}};
            shift_term_next = len_term_reg;
          end else begin
            win_next = win_reg + 1'b1;
          end
        end

        ST_COMPARE: begin
          if (cmp_done) begin
            state_next = ST_DONE;
            run_done_next = 1'b1;
          end
        end

        ST_ABORT: begin
          if (aux_reg == ABORT_LAST) begin
            state_next = ST_IDLE;
          end else begin
            aux_next = aux_reg + 1'b1;
          end
        end

        default: begin
          state_next = ST_IDLE;
          phase_next = PH_NONE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------- outputs of the next cycle
  reg scan_en_reg;
  reg scan_en_next;
  reg lbist_active_reg;
  reg lbist_active_next;
  reg [NUM_DOMAINS-1:0] clk_en_reg;
  wire [NUM_DOMAINS-1:0] clk_en_next;
  reg si_enable_reg;
  reg si_enable_next;
  reg si_flush_reg;
  reg shift_pulse_reg;
  reg pattern_shift_reg;
  reg misr_step_reg;

  wire in_flush_next = (state_next == ST_FLUSH_PRE) | (state_next == ST_FLUSH_POST);
  wire in_pattern_next = (state_next == ST_LOAD) | (state_next == ST_SHIFT);
  wire flush_se_next = (phase_next == PH_LEAD) | (phase_next == PH_PULSE) | (phase_next == PH_WAIT);
  wire shift_pulse_next = (phase_next == PH_PULSE) & (div_cnt_next == cfg_div_reg);
  wire lc_window_next = (state_next == ST_CAPTURE) & (win_next >= lc_first_reg) &
      (win_next <= lc_last_reg);
  /* verilator lint_off UNUSEDSIGNAL */  // bit 0 tells launch from capture: both enable d
  wire [WIN_W-1:0] lc_offset_next = win_next - lc_first_reg;  // 2d launch, 2d + 1 capture
  /* verilator lint_on UNUSEDSIGNAL */

  genvar d;
  generate
    for (d = 0; d < NUM_DOMAINS; d = d + 1) begin : g_domain
      localparam [WIN_W-2:0] DOMAIN_CODE = d;
      assign clk_en_next[d] = shift_pulse_next |
          (lc_window_next & (lc_offset_next[WIN_W-1:1] == DOMAIN_CODE));
    end
  endgenerate

  always @* begin
    case (state_next)
      ST_FLUSH_PRE, ST_FLUSH_POST: scan_en_next = flush_se_next;
      ST_LOAD, ST_SHIFT: scan_en_next = 1'b1;
      ST_CAPTURE: scan_en_next = (win_next >= se_rise_reg);
      ST_ABORT: scan_en_next = (aux_next < ABORT_SE_OFF) ? scan_en_reg : 1'b0;
      default: scan_en_next = 1'b0;
    endcase
  end

  always @* begin
    case (state_next)
      ST_FLUSH_PRE, ST_FLUSH_POST: lbist_active_next = (phase_next != PH_ACT_OFF);
      ST_LOAD, ST_SHIFT, ST_CAPTURE: lbist_active_next = 1'b1;
      ST_ABORT: lbist_active_next = (aux_next < ABORT_LAST) ? lbist_active_reg : 1'b0;
      default: lbist_active_next = 1'b0;
    endcase
  end

  always @* begin
    si_enable_next = in_pattern_next | (in_flush_next & flush_se_next);
  end

  // ---------------------------------------------------------------- registers
  reg run_start_reg;
  reg clear_cmd_reg;
  reg check_fail_reg;
  reg abort_reg;
  reg run_done_reg;
  reg flush_start_reg;
  reg capture_start_reg;
  reg unload_done_reg;
  reg compare_start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      phase_reg <= PH_NONE;
      aux_reg <= {AUX_W{1'b0}};
      div_cnt_reg <= {DIV_W{1'b0}};
      shift_cnt_reg <= {SHIFT_CNT_W{1'b0}};
      shift_term_reg <= {SHIFT_CNT_W{1'b0}};
      win_reg <= {WIN_W{1'b0}};
      pat_idx_reg <= {PATTERN_W{1'b0}};
      patterns_done_reg <= {PATTERN_W{1'b0}};
      flush_phase_reg <= 1'b0;
      run_active_reg <= 1'b0;
      run_start_reg <= 1'b0;
      clear_cmd_reg <= 1'b0;
      check_fail_reg <= 1'b0;
      abort_reg <= 1'b0;
      run_done_reg <= 1'b0;
      flush_start_reg <= 1'b0;
      capture_start_reg <= 1'b0;
      unload_done_reg <= 1'b0;
      compare_start_reg <= 1'b0;
      scan_en_reg <= 1'b0;
      lbist_active_reg <= 1'b0;
      clk_en_reg <= {NUM_DOMAINS{1'b0}};
      si_enable_reg <= 1'b0;
      si_flush_reg <= 1'b0;
      shift_pulse_reg <= 1'b0;
      pattern_shift_reg <= 1'b0;
      misr_step_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      phase_reg <= phase_next;
      aux_reg <= aux_next;
      div_cnt_reg <= div_cnt_next;
      shift_cnt_reg <= shift_cnt_next;
      shift_term_reg <= shift_term_next;
      win_reg <= win_next;
      pat_idx_reg <= pat_idx_next;
      patterns_done_reg <= patterns_done_next;
      flush_phase_reg <= flush_phase_next;
      run_active_reg <= (state_next != ST_IDLE) & (state_next != ST_DONE);
      run_start_reg <= run_start_next;
      clear_cmd_reg <= clear_cmd_next;
      check_fail_reg <= check_fail_next;
      abort_reg <= abort_next;
      run_done_reg <= run_done_next;
      flush_start_reg <= flush_start_next;
      capture_start_reg <= capture_start_next;
      unload_done_reg <= unload_done_next;
      compare_start_reg <= compare_start_next;
      scan_en_reg <= scan_en_next;
      lbist_active_reg <= lbist_active_next;
      clk_en_reg <= clk_en_next;
      si_enable_reg <= si_enable_next;
      si_flush_reg <= in_flush_next & flush_se_next;
      shift_pulse_reg <= shift_pulse_next;
      pattern_shift_reg <= shift_pulse_next & in_pattern_next;
      misr_step_reg <= shift_pulse_next & (state_next == ST_SHIFT);
    end
  end

  // ---------------------------------------------------------------- output wiring
  assign cfg_patterns = cfg_patterns_reg;
  assign cfg_seed = cfg_seed_reg;
  assign cfg_poly = cfg_poly_reg;
  assign cfg_chain_len = cfg_chain_len_reg;
  assign cfg_klog = cfg_klog_reg;
  assign cfg_applied = cfg_load;
  assign state = state_reg;
  assign run_active = run_active_reg;
  assign run_start = run_start_reg;
  assign clear_cmd = clear_cmd_reg;
  assign check_fail = check_fail_reg;
  assign run_abort = abort_reg;
  assign run_done = run_done_reg;
  assign prpg_load = run_start_reg;
  assign pattern_shift = pattern_shift_reg;
  assign shift_pulse = shift_pulse_reg;
  assign si_enable = si_enable_reg;
  assign si_flush = si_flush_reg;
  assign flush_start = flush_start_reg;
  assign flush_phase = flush_phase_reg;
  assign misr_step = misr_step_reg;
  assign misr_clear = run_start_reg;
  assign pat_idx = pat_idx_reg;
  assign capture_start = capture_start_reg;
  assign unload_done = unload_done_reg;
  assign compare_start = compare_start_reg;
  assign patterns_done = patterns_done_reg;
  assign scan_en = scan_en_reg;
  assign clk_en = clk_en_reg;
  assign lbist_active = lbist_active_reg;

endmodule
