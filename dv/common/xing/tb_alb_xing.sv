`timescale 1ns / 1ps
// Unit bench for the shared alb_xing on the LBIST's widths, with the random-latency alb_sync model: random clock ratios, TAP-like
// config traffic, status and progress traffic, stopped TCK, TAP and clk resets, then directed
// TRST* and clk-reset corners. Scoreboard: every accepted bundle delivered whole exactly once or,
// under a reset, dropped; every status copy a published word. mcu by default, pad with ALB_PAD.

module tb_alb_xing;

`ifdef ALB_PAD
  localparam integer NUM_CHAINS = 4;
  localparam integer MAX_CHAIN_LEN = 64;
  localparam integer PRPG_W = 32;
  localparam integer MISR_W = 32;
  localparam integer NUM_DOMAINS = 1;
  localparam integer MASK_ENTRIES = 4;
  localparam integer CKPT_DEPTH = 8;
  localparam string CFG_NAME = "pad";
`else
  localparam integer NUM_CHAINS = 32;
  localparam integer MAX_CHAIN_LEN = 1024;
  localparam integer PRPG_W = 64;
  localparam integer MISR_W = 64;
  localparam integer NUM_DOMAINS = 4;
  localparam integer MASK_ENTRIES = 32;
  localparam integer CKPT_DEPTH = 16;
  localparam string CFG_NAME = "mcu";
`endif
  localparam integer PATTERN_W = 16;

  `include "alb_lbist_defs.vh"

  localparam int EPISODES = 80;
  localparam int MAX_CLK_CYCLES = 2000000;
  localparam int WORD_KEY_LSB = SW_STATE_LSB + STATE_W;  // status word: state, 32-bit key, hash
  localparam int HIST = 1 << 18;  // status words remembered
  localparam int PD_LOG = 256;  // patterns_done changes remembered
  localparam int LATENCY_REQ = CONTROL_LATENCY_MAX;

  // ---------------------------------------------------------------- unit under test
  logic tck;
  logic tlr;
  logic tlr_next;
  logic upd_accept;
  logic [TGT_W-1:0] upd_target;
  logic [PAYLOAD_W-1:0] upd_payload;
  logic upd_lost_write;
  wire busy;
  wire [STATUS_WORD_W-1:0] tck_status_word;
  wire [PATTERN_W-1:0] tck_progress;
  logic clk;
  logic rst_n;
  wire [NUM_TGT-1:0] wr_strobe;
  wire [PAYLOAD_W-1:0] wr_payload;
  wire wr_lost_write;
  wire tap_reset;
  logic [STATUS_WORD_W-1:0] status_word;
  logic status_run;
  logic [PATTERN_W-1:0] patterns_done;

  alb_xing #(
      .TGT_W(TGT_W),
      .NUM_TGT(NUM_TGT),
      .PAYLOAD_W(PAYLOAD_W),
      .STATUS_W(STATUS_WORD_W),
      .PROGRESS_W(PATTERN_W)
  ) dut (
      .tck(tck),
      .tlr(tlr),
      .tlr_next(tlr_next),
      .upd_accept(upd_accept),
      .upd_target(upd_target),
      .upd_payload(upd_payload),
      .upd_lost_write(upd_lost_write),
      .busy(busy),
      .tck_status_word(tck_status_word),
      .tck_progress(tck_progress),
      .clk(clk),
      .rst_n(rst_n),
      .wr_strobe(wr_strobe),
      .wr_payload(wr_payload),
      .wr_lost_write(wr_lost_write),
      .tap_reset(tap_reset),
      .status_word(status_word),
      .status_run(status_run),
      .progress(patterns_done)
  );

  int seed;
  string phase = "start";
  bit started = 0;  // both sides out of their first reset

  task automatic fail(string msg);
    $fatal(1, "tb_alb_xing seed=%0d cfg=%s [%s] t=%0.3f ns: %s", seed, CFG_NAME, phase,
           $realtime, msg);
  endtask

  // ---------------------------------------------------------------- clocks
  int clk_period_ps;
  int tck_half_ps;
  bit tck_stopped = 0;
  bit ratio_exact = 0;
  realtime last_tck_edge = 0.0;
  realtime last_clk_edge = 0.0;
  int clk_cycles = 0;

  initial begin
    clk = 1'b0;
    #1;
    forever begin
      #((clk_period_ps / 2) * 1ps);
      last_clk_edge = $realtime;  // set where the clock moves: monitors may run before the edge's blocks
      clk = 1'b1;
      #((clk_period_ps - clk_period_ps / 2) * 1ps);
      clk = 1'b0;
    end
  end

  always @(posedge clk) begin
    clk_cycles++;
    if (clk_cycles > MAX_CLK_CYCLES) fail("watchdog: clk cycle limit");
  end


  // ---------------------------------------------------------------- status source: a counter key per clk cycle
  bit [STATE_W-1:0] run_state = ST_IDLE;
  int unsigned word_key = 0;
  bit [STATE_W-1:0] state_hist[HIST];

  function automatic logic [STATUS_WORD_W-1:0] make_word(int unsigned key, bit [STATE_W-1:0] state);
    logic [STATUS_WORD_W-1:0] word;
    int unsigned h;
    word = '0;
    word[SW_STATE_LSB+:STATE_W] = state;
    word[WORD_KEY_LSB+:32] = key;
    h = (key * 32'h9E37_79B1) ^ {28'h0, state} ^ 32'h5A5A_0F0F;
    for (int i = WORD_KEY_LSB + 32; i < STATUS_WORD_W; i++) begin
      h = h ^ (h << 13);
      h = h ^ (h >> 17);
      h = h ^ (h << 5);
      word[i] = h[0];
    end
    return word;
  endfunction

  // Whole word of some cycle, or 0 (reset value in Test-Logic-Reset) when allowed.
  function automatic string word_problem(logic [STATUS_WORD_W-1:0] word, bit zero_ok);
    int unsigned key;
    bit [STATE_W-1:0] state;
    if (word == '0) return zero_ok ? "" : "0 without a Test-Logic-Reset";
    key = word[WORD_KEY_LSB+:32];
    state = word[SW_STATE_LSB+:STATE_W];
    if (word !== make_word(key, state)) return "torn (no cycle's status word)";
    if (key > word_key) return "from the future";
    if (word_key - key >= HIST) return "older than the history kept";
    if (state_hist[key%HIST] != state) return "state field never held with that key";
    return "";
  endfunction

  // Keys of the words the clk side published (loaded into the snapshot).
  bit published_keys[int unsigned];
  always @(dut.snapshot_reg) published_keys[dut.snapshot_reg[WORD_KEY_LSB+:32]] = 1;

  // ---------------------------------------------------------------- progress source
  realtime pd_time[PD_LOG];
  bit [PATTERN_W-1:0] pd_value[PD_LOG];
  int pd_count = 0;

  task automatic log_progress(bit [PATTERN_W-1:0] value);
    pd_time[pd_count%PD_LOG] = $realtime;
    pd_value[pd_count%PD_LOG] = value;
    pd_count++;
  endtask

  // Did patterns_done hold the value at some time in [t_from, now]?
  function automatic bit progress_held(bit [PATTERN_W-1:0] value, realtime t_from);
    for (int n = pd_count - 1; n >= 0 && n > pd_count - PD_LOG; n--) begin
      if (pd_value[n%PD_LOG] == value) return 1;
      if (pd_time[n%PD_LOG] <= t_from) return 0;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------- scoreboard
  typedef struct {
    int seq;
    bit [TGT_W-1:0] target;
    bit [PAYLOAD_W-1:0] payload;
    bit lost_write;
    realtime issued;
    int clk_edges;  // rising clk edges since the loading falling TCK edge
    bit droppable;  // a TAP or clk reset overlapped it
  } bundle_t;

  bundle_t outstanding[$];
  int issued_count = 0;
  int delivered = 0;
  int dropped = 0;
  int worst_latency = 0;
  int latency_hist[16];
  bit req_parity = 0;  // bench's view of the toggle count since the last TAP reset
  int clk_edges_since_rst = 1000;

  int cov_stop_inflight = 0;
  int cov_trst_stopped_odd = 0;
  int cov_trst_update = 0;
  int cov_tms_tlr = 0;
  int cov_rst_mid = 0;
  int cov_rst_odd = 0;
  int cov_rst_even = 0;
  int cov_exact_ratio = 0;
  int cov_runs = 0;
  int status_copies = 0;
  int tlr_pulses = 0;
  int cov_rst_mid_status = 0;
  int cov_visit_trst = 0;
  int cov_trst_rise = 0;
  int cov_trst_fall = 0;

  // Directed cases: no random TLR, TRST*, stops or clk resets; updates only when asked.
  bit directed = 0;
  bit force_update = 0;
  bit [TGT_W-1:0] force_target;
  bit force_run = 0;  // CONTROL payload with RUN set
  bit force_tlr_visit = 0;  // enter Test-Logic-Reset by TMS at the next rising edge, for one TCK
  int trst_before_rise_ps = -1;  // TRST* this long before the next rising edge
  int trst_before_fall_ps = -1;  // TRST* this long before the next falling edge

  task automatic mark_all_droppable();
    foreach (outstanding[i]) outstanding[i].droppable = 1;
  endtask

  function automatic int target_index(bit [NUM_TGT-1:0] strobes);
    for (int i = 0; i < NUM_TGT; i++) if (strobes[i]) return i;
    return -1;
  endfunction

  bit clk_reset_applied = 0;
  always @(posedge clk) if (rst_n === 1'b0) clk_reset_applied = 1;

  // Strobes are registered: sample them mid-cycle.
  bit [PAYLOAD_W-1:0] last_strobe_payload;
  int cycles_since_strobe = 100;

  always @(negedge clk) begin
    bit [NUM_TGT-1:0] strobes;
    int tgt;
    int match;
    strobes = wr_strobe;
    if (!clk_reset_applied) strobes = '0;  // flops hold random values until the first reset edge
    cycles_since_strobe++;
    if (cycles_since_strobe <= 2 && wr_payload !== last_strobe_payload && strobes == 0)
      fail("wr_payload changed within two cycles after its strobe");
    if (strobes != 0) begin
      if ($countones(strobes) != 1) fail($sformatf("several strobes at once: %06b", strobes));
      tgt = target_index(strobes);
      match = -1;
      foreach (outstanding[i])
        if (match < 0 && outstanding[i].target == TGT_W'(tgt) && outstanding[i].payload == wr_payload &&
            outstanding[i].lost_write == wr_lost_write)
          match = i;
      if (match < 0) begin
        if (outstanding.size() == 0)
          fail($sformatf("strobe for target %0d with no accepted bundle (payload key %0d)", tgt,
                         wr_payload[31:0]));
        fail($sformatf("strobe target %0d key %0d lost %b does not match the held bundle: target %0d key %0d lost %b (mixed or repeated)",
                       tgt, wr_payload[31:0], wr_lost_write, outstanding[0].target,
                       outstanding[0].payload[31:0], outstanding[0].lost_write));
      end
      for (int i = 0; i < match; i++) begin
        if (!outstanding[0].droppable)
          fail($sformatf("bundle %0d lost without a reset", outstanding[0].seq));
        dropped++;
        void'(outstanding.pop_front());
      end
      if (!outstanding[0].droppable) begin
        if (outstanding[0].clk_edges > worst_latency) worst_latency = outstanding[0].clk_edges;
        latency_hist[outstanding[0].clk_edges > 15 ? 15 : outstanding[0].clk_edges]++;
      end
      if (tck_stopped) cov_stop_inflight++;
      delivered++;
      void'(outstanding.pop_front());
      last_strobe_payload = wr_payload;
      cycles_since_strobe = 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_all_droppable();
      clk_edges_since_rst = 0;
    end else clk_edges_since_rst++;
    foreach (outstanding[i]) begin
      if (outstanding[i].issued < $realtime) outstanding[i].clk_edges++;
      if (!outstanding[i].droppable && outstanding[i].clk_edges > LATENCY_REQ)
        fail($sformatf("bundle %0d not delivered within %0d clk cycles of its Update-DR",
                       outstanding[i].seq, LATENCY_REQ));
    end
  end

  // Outputs change only on their own clock's edges.
  always @(busy)
    if (started && $realtime != last_tck_edge)
      fail($sformatf("busy changed away from a TCK edge (last clk edge %0.3f ns)", last_clk_edge));
  always @(tck_status_word or tck_progress)
    if (started && $realtime != last_tck_edge)
      fail($sformatf("tck_status_word or tck_progress changed away from a TCK edge (last clk edge %0.3f ns)",
                     last_clk_edge));
  always @(wr_strobe or wr_payload or wr_lost_write or tap_reset)
    if (started && $realtime != last_clk_edge) fail("clk-side output changed away from a clk edge");

  // ---------------------------------------------------------------- TLR seen on the clk side
  bit tlr_unseen = 0;
  int clk_edges_since_tlr = 1000;
  int clk_edges_since_tlr_fell = 1000;

  always @(posedge tlr) begin
    tlr_pulses++;
    tlr_unseen = 1;
    mark_all_droppable();
  end

  always @(negedge clk) begin
    if (tlr) begin
      clk_edges_since_tlr = 0;
      clk_edges_since_tlr_fell = 0;
    end else begin
      clk_edges_since_tlr++;
      clk_edges_since_tlr_fell++;
    end
    if (tap_reset === 1'b1) tlr_unseen = 0;
    if (started && tap_reset === 1'b1 && clk_edges_since_tlr > 4)
      fail("tap_reset high more than 4 clk cycles after the TLR flag fell");
    if (started && tlr_unseen && !tlr && clk_edges_since_tlr_fell > 5)
      fail("a TLR flag pulse never reached tap_reset");
  end

  // ---------------------------------------------------------------- clk side: status source, runs, resets
  int clk_reset_delay = -1;  // requested by the TAP driver: assert rst_n low in this many cycles
  int mid_status_reset = 0;  // directed: a clk reset of this many cycles once s_req != s_ack
  int rst_left = 0;
  int run_timer = 10;
  int run_patterns_left = 0;
  int unsigned key_at_reset = 0;
  int unsigned key_at_run_end = 0;
  bit run_may_start = 0;

  function automatic bit state_running(bit [STATE_W-1:0] state);
    return (state >= ST_CHECK && state <= ST_COMPARE) || state == ST_ABORT;
  endfunction

  task automatic clk_reset_start(int cycles);
    if (outstanding.size() > 0) cov_rst_mid++;
    else if (req_parity) cov_rst_odd++;
    else cov_rst_even++;
    rst_left = cycles;
    rst_n <= 1'b0;
  endtask

  always @(posedge clk) begin
    bit [STATE_W-1:0] state_next;
    bit [PATTERN_W-1:0] done_next;
    state_next = run_state;
    done_next = patterns_done;
    // rst_n
    if (rst_left > 0) begin
      rst_left--;
      if (rst_left == 0) rst_n <= 1'b1;
    end else if (clk_reset_delay == 0) begin
      clk_reset_delay = -1;
      clk_reset_start($urandom_range(1, 10));
    end else if (clk_reset_delay > 0) begin
      clk_reset_delay--;
    end else if (mid_status_reset > 0 && rst_n && dut.s_req_reg != dut.s_ack_reg) begin
      clk_reset_start(mid_status_reset);  // a status transfer is in flight
      mid_status_reset = 0;
      cov_rst_mid_status++;
    end else if (started && !directed && $urandom_range(0, 2999) == 0) begin
      clk_reset_start($urandom_range(1, 10));
    end
    // the run as alb_seq would step it: patterns_done at most once per 5 cycles
    if (!rst_n) begin
      state_next = ST_IDLE;
      done_next = '0;
      run_timer = $urandom_range(5, 60);
      key_at_reset = word_key + 2;
      key_at_run_end = word_key + 1;
      run_may_start = 0;
    end else if (run_timer > 0) begin
      run_timer--;
    end else begin
      case (run_state)
        ST_IDLE, ST_DONE: if (run_may_start) begin
          // Software starts a run after STATUS showed the last one over.
          run_may_start = 0;
          state_next = ST_CHECK;
          done_next = '0;
          run_patterns_left = $urandom_range(1, 60);
          run_timer = $urandom_range(1, 3);
          cov_runs++;
        end else run_timer = 1;
        ST_CHECK: begin
          state_next = ST_FLUSH_PRE;
          run_timer = $urandom_range(2, 40);
        end
        ST_FLUSH_PRE, ST_SHIFT: begin
          if (run_state == ST_SHIFT) done_next = patterns_done + 1'b1;
          if (run_state == ST_SHIFT && --run_patterns_left == 0) begin
            state_next = ST_FLUSH_POST;
            run_timer = $urandom_range(2, 40);
          end else begin
            state_next = ST_CAPTURE;
            run_timer = $urandom_range(1, 3);
          end
          if ($urandom_range(0, 99) == 0) begin
            state_next = ST_ABORT;
            run_timer = 2;
          end
        end
        ST_CAPTURE: begin
          state_next = ST_SHIFT;
          run_timer = $urandom_range(2, 20);  // pattern period at least 5 cycles
        end
        ST_FLUSH_POST: begin
          state_next = ST_COMPARE;
          run_timer = 1;
        end
        ST_COMPARE: begin
          state_next = ST_DONE;
          run_timer = $urandom_range(5, 200);
          key_at_run_end = word_key + 1;
          run_may_start = 0;
        end
        default: begin  // ST_ABORT
          state_next = ST_IDLE;
          run_timer = $urandom_range(5, 200);
          key_at_run_end = word_key + 1;
          run_may_start = 0;
        end
      endcase
    end
    if (done_next != patterns_done) log_progress(done_next);
    run_state <= state_next;
    patterns_done <= done_next;
    word_key <= word_key + 1;
    state_hist[(word_key+1)%HIST] <= state_next;
    status_word <= make_word(word_key + 1, state_next);
    status_run <= state_running(state_next);  // the LBIST's rule, supplied with the word
  end

  // ---------------------------------------------------------------- TCK side checks
  realtime rise_times[64];
  int rise_count = 0;
  bit tlr_at_rise = 0;
  bit zero_word_ok = 1;
  bit zero_progress_ok = 1;
  int busy_run = 0;
  int tck_since_tlr = 1000;
  bit progress_waived = 0;
  int progress_waive_edges = 0;
  logic [STATUS_WORD_W-1:0] prev_copy = '0;

  bit copy_was_running = 0;
  bit [PATTERN_W-1:0] value_at_run_switch = '1;

  task automatic check_tck_outputs(string when);
    string problem;
    realtime t_from;
    bit copy_running;
    int window_edges;
    if (!started) return;
    problem = word_problem(tck_status_word, zero_word_ok);
    if (problem == "" && tck_status_word != '0 &&
        !published_keys.exists(tck_status_word[WORD_KEY_LSB+:32]))
      problem = "a word the clk side never loaded into the snapshot";
    if (problem != "")
      fail($sformatf("%s: tck_status_word %s (key %0d, state %0d)", when, problem,
                     tck_status_word[WORD_KEY_LSB+:32], tck_status_word[SW_STATE_LSB+:STATE_W]));
    if (tck_status_word != prev_copy) begin
      if (tck_status_word != '0) status_copies++;
      prev_copy = tck_status_word;
    end
    if (tck_status_word != '0) zero_word_ok = 0;
    if (tck_status_word != '0 && !state_running(tck_status_word[SW_STATE_LSB+:STATE_W]) &&
        tck_status_word[WORD_KEY_LSB+:32] >= key_at_run_end && !state_running(run_state))
      run_may_start = 1;
    // End the clk-reset waiver once the copy shows IDLE from after the reset.
    if (progress_waived && tck_status_word[SW_STATE_LSB+:STATE_W] == ST_IDLE &&
        tck_status_word[WORD_KEY_LSB+:32] >= key_at_reset && tck_status_word != '0) begin
      progress_waived = 0;
      progress_waive_edges = 6;
    end
    // With the copy showing a run every sample is taken, so the value is recent or the one
    // held when the copy switched to the run; otherwise the two-sample rule may hold an older one.
    copy_running = state_running(tck_status_word[SW_STATE_LSB+:STATE_W]) && tck_status_word != '0;
    if (copy_running && !copy_was_running) value_at_run_switch = tck_progress;
    copy_was_running = copy_running;
    if (tck_progress != value_at_run_switch) value_at_run_switch = '1;
    window_edges = copy_running ? 7 : 48;
    t_from = (rise_count >= window_edges) ?
        rise_times[(rise_count-window_edges)%64] - 2.0 * clk_period_ps / 1000.0 : 0.0;
    if (!progress_waived && progress_waive_edges == 0 && !(tck_progress == '0 && zero_progress_ok)
        && !(copy_running && tck_progress == value_at_run_switch)
        && !progress_held(tck_progress, t_from)) begin
      for (int n = pd_count - 6; n < pd_count; n++)
        if (n >= 0) $display("  patterns_done = %0d from %0.3f ns", pd_value[n%PD_LOG], pd_time[n%PD_LOG]);
      $display("  window from %0.3f ns; copy state %0d; TCK half %0d ps, clk %0d ps", t_from,
               tck_status_word[SW_STATE_LSB+:STATE_W], tck_half_ps, clk_period_ps);
      fail($sformatf("%s: tck_progress %0d was not held by patterns_done in the last %0d TCK cycles",
                     when, tck_progress, window_edges));
    end
    if (tck_progress != '0) zero_progress_ok = 0;
  endtask

  // Before each rising edge: values after the previous edges.
  task automatic check_before_rise();
    if (!started) return;
    if (tlr_at_rise && (tck_status_word != '0 || tck_progress != '0))
      fail("TCK-side copies not reset to 0 in Test-Logic-Reset");
    check_tck_outputs("before rising TCK");
    if (progress_waive_edges > 0) progress_waive_edges--;
    busy_run = busy ? busy_run + 1 : 0;
    if (busy_run > 16) fail("busy high for more than 16 TCK cycles");
  endtask

  // ---------------------------------------------------------------- TCK side: the TAP as the crossing sees it
  int tap_gap = 0;  // TCK cycles since the last Update-DR
  int next_gap = 7;
  int tlr_hold = 0;  // rising edges left in Test-Logic-Reset
  int episode_kind = 0;
  int seq_next = 1;
  bit [PAYLOAD_W-1:0] next_payload;
  bit [TGT_W-1:0] next_target;
  bit next_lost;

  function automatic bit [PAYLOAD_W-1:0] random_payload(int seq);
    bit [PAYLOAD_W-1:0] value;
    for (int i = 0; i < PAYLOAD_W; i += 32) value[i+:32] = $urandom;
    value[31:0] = seq;  // makes every bundle distinct
    return value;
  endfunction

  task automatic wait_ps(int ps);
    if (ps > 0) #(ps * 1ps);
  endtask

  task automatic stop_tck(int clk_cycles_stopped);
    tck_stopped = 1;
    wait_ps(clk_cycles_stopped * clk_period_ps + $urandom_range(0, clk_period_ps));
    tck_stopped = 0;
  endtask

  // Asynchronous set of the TLR flag, as TRST* does; the TAP then stays in Test-Logic-Reset for
  // the synchronizer's two edges (tlr_next follows TMS there) and at least one more.
  int trst_release_edges = 0;

  task automatic trst_now();
    tlr = 1'b1;
    tlr_hold = $urandom_range(3, 5);
    trst_release_edges = 2;
  endtask

  // tlr_next at the last two rising edges: req clears at the falling edge after both were high.
  bit tlr_next_q1 = 0;
  bit tlr_next_q2 = 0;

  task automatic tck_cycle();
    bit busy_at_rise;
    bit update_cycle;
    bit trst_in_high;
    bit enter_tlr;
    int split;
    // low phase: TMS for the coming rising edge, hence tlr_next (state_next == TLR)
    enter_tlr = 0;
    if (tlr_hold > 0) begin
      tlr_next = (trst_release_edges > 0) ? 1'($urandom) : (tlr_hold > 1);
    end else begin
      enter_tlr = force_tlr_visit || (!directed && tap_gap >= 3 && $urandom_range(0, 199) == 0);
      tlr_next = enter_tlr;
    end
    if (trst_before_rise_ps >= 0) begin
      wait_ps(tck_half_ps - trst_before_rise_ps);
      trst_now();
      cov_trst_rise++;
      wait_ps(trst_before_rise_ps);
      trst_before_rise_ps = -1;
    end else wait_ps(tck_half_ps);
    // rising edge
    check_before_rise();
    busy_at_rise = busy;
    tlr_at_rise = tlr;
    tlr_next_q2 = tlr_next_q1;
    tlr_next_q1 = tlr_next;
    rise_times[rise_count%64] = $realtime;
    rise_count++;
    last_tck_edge = $realtime;
    tck = 1'b1;
    update_cycle = 0;
    if (tlr_hold > 0) begin
      tlr_hold--;
      if (trst_release_edges > 0) trst_release_edges--;
      if (tlr_hold == 0) tlr <= 1'b0;  // leaves Test-Logic-Reset on this edge
      upd_accept <= 1'b0;
      tck_since_tlr = 0;
    end else if (enter_tlr) begin
      tlr <= 1'b1;  // TMS held high: the flag rises with the edge into Test-Logic-Reset
      tlr_hold = force_tlr_visit ? 1 : $urandom_range(1, 4);
      force_tlr_visit = 0;
      upd_accept <= 1'b0;
      cov_tms_tlr++;
    end else if ((directed ? force_update && tap_gap >= 7 : tap_gap >= next_gap) &&
                 tck_since_tlr >= 6) begin
      update_cycle = 1;
      next_target = directed ? force_target : TGT_W'($urandom_range(0, TGT_CHAINLEN));
      next_payload = random_payload(seq_next);
      if (directed && force_run) next_payload[CTL_RUN_BIT] = 1'b1;
      next_lost = 1'($urandom);
      upd_accept <= !busy_at_rise;  // the TAP drops an update while busy
      upd_target <= next_target;
      upd_payload <= next_payload;
      upd_lost_write <= next_lost;
      tap_gap = 0;
      next_gap = ($urandom_range(0, 3) == 0) ? $urandom_range(7, 40) : 7;
      force_update = 0;
    end else begin
      // Shifting: the shift register and decode move, accept stays low.
      upd_accept <= 1'b0;
      upd_target <= TGT_W'($urandom);
      upd_payload <= random_payload($urandom);
      upd_lost_write <= 1'($urandom);
    end
    tap_gap++;
    if (tlr_hold == 0) tck_since_tlr++;
    // high phase, optionally with TRST* in it
    trst_in_high = !directed && update_cycle && tlr_hold == 0 && $urandom_range(0, 24) == 0;
    if (trst_before_fall_ps >= 0) begin
      wait_ps(tck_half_ps - trst_before_fall_ps);
      trst_now();
      cov_trst_fall++;
      wait_ps(trst_before_fall_ps);
      trst_before_fall_ps = -1;
    end else if (trst_in_high) begin
      split = $urandom_range(1, tck_half_ps - 1);
      wait_ps(split);
      trst_now();
      cov_trst_update++;
      wait_ps(tck_half_ps - split);
    end else if (!directed && $urandom_range(0, 99) == 0) begin
      stop_tck($urandom_range(1, 40));  // stopped high
      wait_ps(tck_half_ps);
    end else wait_ps(tck_half_ps);
    // falling edge: the crossing loads when accept is high and the flag was low at the rise
    last_tck_edge = $realtime;
    tck = 1'b0;
    if (tlr_next_q1 && tlr_next_q2) req_parity = 0;
    if (upd_accept === 1'b1 && !tlr_at_rise) begin
      bundle_t b;
      b.seq = seq_next;
      b.target = next_target;
      b.payload = next_payload;
      b.lost_write = next_lost;
      b.issued = $realtime;
      b.clk_edges = 0;
      b.droppable = tlr || clk_edges_since_rst <= 6;
      outstanding.push_back(b);
      issued_count++;
      seq_next++;
      if (!(tlr_next_q1 && tlr_next_q2)) req_parity = !req_parity;
      if (!directed) begin
        if (episode_kind == 4 && $urandom_range(0, 1) == 0) clk_reset_delay = $urandom_range(0, 6);
        if (episode_kind == 2 || $urandom_range(0, 19) == 0) stop_tck($urandom_range(1, 60));
      end
    end
    if (directed) return;
    // after the falling edge: random stop, TRST* with TCK stopped
    if (episode_kind == 3 && tlr_hold == 0 && !busy && $urandom_range(0, 9) == 0) begin
      if (req_parity && outstanding.size() == 0) cov_trst_stopped_odd++;
      tck_stopped = 1;
      wait_ps($urandom_range(1, 20) * clk_period_ps);
      trst_now();
      stop_tck($urandom_range(1, 40));
    end else if ($urandom_range(0, 149) == 0) stop_tck($urandom_range(1, 100));
  endtask

  task automatic set_ratio();
    case ($urandom_range(0, 5))
      0, 1: begin  // exactly 2:1, at a random phase to clk
        tck_half_ps = clk_period_ps;
        ratio_exact = 1;
        cov_exact_ratio++;
        @(posedge clk);
        wait_ps($urandom_range(clk_period_ps / 10, clk_period_ps * 9 / 10));
      end
      2: begin
        tck_half_ps = $urandom_range(8 * clk_period_ps, 25 * clk_period_ps);
        ratio_exact = 0;
      end
      default: begin
        tck_half_ps = $urandom_range(clk_period_ps, 4 * clk_period_ps);
        ratio_exact = 0;
      end
    endcase
  endtask

  // ---------------------------------------------------------------- directed cases
  task automatic cycles(int n);
    repeat (n) tck_cycle();
  endtask

  // TCK cycles until busy is low and nothing is in flight; with busy low the clk side has taken
  // every request, so a bundle still listed was adopted under a reset: dropped.
  task automatic settle();
    int n;
    n = 0;
    while (1) begin
      #1ps;  // busy after the falling edge's updates
      if (!busy && tlr_hold == 0) begin
        while (outstanding.size() != 0 && outstanding[0].droppable) begin
          dropped++;
          void'(outstanding.pop_front());
        end
        if (outstanding.size() == 0) break;
      end
      tck_cycle();
      if (++n > 200) fail("directed case: crossing did not settle");
    end
  endtask

  task automatic update(bit [TGT_W-1:0] target, bit run);
    force_target = target;
    force_run = run;
    force_update = 1;
    while (force_update) tck_cycle();
    settle();
  endtask

  // A delivered RUN with req = ack = 1 (an odd toggle count since req last cleared).
  task automatic delivered_run_odd();
    update(TGT_CONTROL, 1);
    if (!req_parity) update(TGT_CONTROL, 1);
    cycles(4);  // the ack returns to the TCK side
  endtask

  task automatic pin_latency(int tlr_late, int req_late);
    dut.u_sync_tlr.force_late = tlr_late;
    dut.u_sync_req.force_late = req_late;
    dut.u_sync_ack.force_late = req_late;
  endtask

  task automatic set_tck(int kind);
    case (kind)
      0: tck_half_ps = clk_period_ps;  // 2:1, the fastest TCK allowed
      1: tck_half_ps = 6 * clk_period_ps;  // the flag's low gap outlasts the adopt window
      default: tck_half_ps = 500000;  // 1 MHz
    endcase
  endtask

  // (a) A one-TCK TLR visit, then TRST* just before the falling edge of the cycle that leaves
  // Test-Logic-Reset, with req = ack = 1, over each pinned synchronizer latency. The old rule
  // (clear on the flag at the rising and the falling edge) repeats the RUN at the slower TCKs with
  // the flag's synchronizer late and req's on time.
  task automatic test_visit_then_trst();
    phase = "one-TCK TLR visit, TRST* before the falling edge";
    for (int speed = 0; speed < 3; speed++)
      for (int tlr_late = 0; tlr_late < 2; tlr_late++)
        for (int req_late = 0; req_late < 2; req_late++)
          for (int lead = 0; lead < 3; lead++) begin
            set_tck(speed);
            pin_latency(-1, -1);
            delivered_run_odd();
            pin_latency(tlr_late, req_late);
            force_tlr_visit = 1;
            tck_cycle();  // enters Test-Logic-Reset
            trst_before_fall_ps = (lead == 0) ? 1000 : (lead == 1) ? clk_period_ps / 2 :
                $urandom_range(100, clk_period_ps - 100);
            tck_cycle();  // leaves it; TRST* sets the flag again before the falling edge
            cov_visit_trst++;
            cycles(12);
            settle();
            pin_latency(-1, -1);
            update(TGT_W'($urandom_range(0, TGT_CHAINLEN)), 0);  // the path still works
          end
  endtask

  // (b) TRST* 1 ns before a rising and before a falling TCK edge while req = ack = 1 after a
  // delivered RUN: the RUN is not delivered again.
  task automatic test_trst_near_edges();
    phase = "TRST* 1 ns before a TCK edge after a delivered RUN";
    for (int speed = 0; speed < 3; speed += 2)
      for (int edge_kind = 0; edge_kind < 2; edge_kind++)
        for (int late = 0; late < 4; late++) begin
          set_tck(speed);
          pin_latency(-1, -1);
          delivered_run_odd();
          pin_latency(late[0], late[1]);
          if (edge_kind == 0) trst_before_rise_ps = 1000;
          else trst_before_fall_ps = 1000;
          tck_cycle();
          cycles(10);
          settle();
          pin_latency(-1, -1);
          update(TGT_CONTROL, 0);
        end
  endtask

  // (c) clk reset pulses of 1 to 5 cycles while a status transfer is in flight (s_req != s_ack),
  // at 2:1 and 1 MHz TCK, with config traffic: every copy a published word, every bundle once
  // or dropped.
  task automatic test_clk_reset_mid_status();
    int copies_before;
    int resets_before;
    int n;
    phase = "clk reset during a status transfer";
    copies_before = 0;
    for (int speed = 0; speed < 3; speed += 2)
      for (int len = 1; len <= 5; len++) begin
        set_tck(speed);
        pin_latency(-1, -1);
        copies_before = status_copies;
        resets_before = cov_rst_mid_status;
        mid_status_reset = len;
        n = 0;
        while (mid_status_reset != 0 || status_copies < copies_before + 2) begin
          if (mid_status_reset != 0) copies_before = status_copies;  // count copies after it
          if (!busy && !force_update && $urandom_range(0, 3) == 0) begin
            force_target = TGT_W'($urandom_range(0, TGT_CHAINLEN));
            force_run = 0;
            force_update = 1;
          end
          tck_cycle();
          if (++n > 2000) fail($sformatf("no status copy after a %0d-cycle clk reset", len));
        end
        force_update = 0;
        settle();
        if (cov_rst_mid_status != resets_before + 1) fail("clk reset mid status transfer not applied");
      end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    clk_period_ps = $urandom_range(16000, 24000);
    tck_half_ps = clk_period_ps * 2;
    for (int i = 0; i < 16; i++) latency_hist[i] = 0;
    for (int i = 0; i < HIST; i++) state_hist[i] = ST_IDLE;
    // power-up: clk reset and the TAP's power-on reset (TRST*) together
    tck = 1'b0;
    tlr = 1'b1;
    tlr_hold = 4;
    upd_accept = 1'b0;
    upd_target = '0;
    upd_payload = '0;
    upd_lost_write = 1'b0;
    rst_n = 1'b0;
    rst_left = 8;
    status_word = make_word(0, ST_IDLE);
    status_run = 1'b0;
    patterns_done = '0;
    log_progress('0);
    repeat (8) tck_cycle();
    started = 1;
    for (int episode = 0; episode < EPISODES; episode++) begin
      episode_kind = episode % 5;
      phase = $sformatf("episode %0d kind %0d", episode, episode_kind);
      set_ratio();
      repeat ($urandom_range(60, 160)) tck_cycle();
    end
    // directed corners, then back to random traffic
    phase = "directed";
    episode_kind = 0;
    directed = 1;
    settle();
    test_visit_then_trst();
    test_trst_near_edges();
    test_clk_reset_mid_status();
    directed = 0;
    tck_half_ps = clk_period_ps * 2;
    // quiet: no resets, no updates, everything in flight settles
    phase = "drain";
    episode_kind = 0;
    next_gap = 1000000;
    tap_gap = 0;
    tck_half_ps = clk_period_ps * 2;
    repeat (40) tck_cycle();
    foreach (outstanding[i])
      if (!outstanding[i].droppable) fail($sformatf("bundle %0d never delivered", outstanding[i].seq));
      else dropped++;
    if (busy) fail("busy still high after the drain");
    if (delivered < 100) fail($sformatf("only %0d bundles delivered", delivered));
    if (status_copies < 50) fail($sformatf("only %0d status copies seen", status_copies));
    if (cov_stop_inflight == 0) fail("no delivery while TCK was stopped");
    if (cov_trst_stopped_odd == 0) fail("no TRST* with TCK stopped after an odd transfer count");
    if (cov_trst_update == 0) fail("no TRST* inside an Update-DR cycle");
    if (cov_tms_tlr == 0) fail("no Test-Logic-Reset by TMS");
    if (cov_rst_mid == 0 || cov_rst_odd == 0 || cov_rst_even == 0)
      fail($sformatf("clk reset coverage: mid %0d odd %0d even %0d", cov_rst_mid, cov_rst_odd,
                     cov_rst_even));
    if (cov_exact_ratio == 0) fail("no episode at exactly 2:1");
    if (cov_runs < 5) fail("too few runs for the progress checks");
    if (cov_visit_trst != 36 || cov_trst_rise != 8 || cov_trst_fall != 44 ||
        cov_rst_mid_status != 10)
      fail($sformatf("directed coverage: visit+TRST* %0d, TRST* before rise %0d, before fall %0d, clk reset mid status %0d",
                     cov_visit_trst, cov_trst_rise, cov_trst_fall, cov_rst_mid_status));
    $display("tb_alb_xing: latency from the loading falling TCK edge to the strobe, clk cycles:");
    for (int i = 0; i < 16; i++)
      if (latency_hist[i] > 0) $display("  %0d: %0d bundles", i, latency_hist[i]);
    $display("PASS tb_alb_xing seed=%0d cfg=%s clk=%0d ps issued=%0d delivered=%0d dropped=%0d worst_latency=%0d clk (requirement %0d) tlr_pulses=%0d clk_resets=%0d status_copies=%0d",
             seed, CFG_NAME, clk_period_ps, issued_count, delivered, dropped, worst_latency,
             LATENCY_REQ, tlr_pulses, cov_rst_mid + cov_rst_odd + cov_rst_even, status_copies);
    $finish;
  end

  // After a clk reset one progress reading may be wrong until the copy shows IDLE (the copy may
  // still show a run when the multi-bit step to 0 arrives).
  always @(posedge clk)
    if (!rst_n && started) progress_waived = 1;

  always @(negedge tck) check_tck_outputs("falling TCK");

  always @(posedge tck)
    if (tlr) begin
      zero_word_ok = 1;
      zero_progress_ok = 1;
    end

  initial begin
    #(200ms);
    fail("watchdog: simulation time limit");
  end

endmodule
