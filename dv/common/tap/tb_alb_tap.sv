`timescale 1ns / 1ps
// Unit bench for the TAP core alb_tap with the LBIST register map: a cycle model of the 1149.1 TAP
// and the private registers, written from the specification, is compared with the pair on every
// TCK edge under directed and random scans. Configuration: mcu by default, pad with +define+ALB_PAD.

module tb_alb_tap;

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
  localparam [31:0] IDCODE = 32'h1A1B_0001;

  `include "alb_lbist_defs.vh"

  // Register lengths from the specification's tables ("JTAG registers").
`ifdef ALB_PAD
  localparam int LEN_CONFIG = 97;
  localparam int LEN_MASK = 36;
  localparam int LEN_EXPECT = 36;
  localparam int LEN_CHAINLEN = 9;
  localparam int LEN_STATUS = 71;
  localparam int LEN_DIAG = 43;
`else
  localparam int LEN_CONFIG = 165;
  localparam int LEN_MASK = 39;
  localparam int LEN_EXPECT = 69;
  localparam int LEN_CHAINLEN = 16;
  localparam int LEN_STATUS = 75;
  localparam int LEN_DIAG = 75;
`endif
  localparam int LEN_CONTROL = 3;
  localparam int LEN_IDCODE = 32;
  localparam int DR_W = LEN_CONFIG;  // the longest register in both configurations
  localparam int LEN_W = $clog2(DR_W + 1);

  localparam int MODEL_W = 256;
  localparam int RANDOM_OPS = 400;
  localparam int MAX_TCK_CYCLES = 400000;

  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  wire tdo;
  wire tdo_en;
  wire tlr;
  wire tlr_next;
  wire [IR_W-1:0] ir;
  wire [RESULT_W-1:0] result;
  wire map_hit;
  wire [LEN_W-1:0] map_len;
  wire map_writable;
  wire map_lost_on_drop;
  wire map_clears_lost;
  wire [TGT_W-1:0] map_target;
  wire [DR_W-1:0] map_capture;
  wire upd_accept;
  wire [TGT_W-1:0] upd_target;
  wire [PAYLOAD_W-1:0] upd_payload;
  wire upd_lost_write;
  logic busy;
  logic [STATUS_WORD_W-1:0] status_word;
  logic [PATTERN_W-1:0] progress;

  `include "alb_jtag_tasks.svh"

  alb_tap #(
      .DR_W(DR_W),
      .TGT_W(TGT_W),
      .PAYLOAD_W(PAYLOAD_W),
      .IDCODE(IDCODE)
  ) dut (
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .tlr(tlr),
      .tlr_next(tlr_next),
      .ir(ir),
      .result(result),
      .map_hit(map_hit),
      .map_len(map_len),
      .map_writable(map_writable),
      .map_lost_on_drop(map_lost_on_drop),
      .map_clears_lost(map_clears_lost),
      .map_target(map_target),
      .map_capture(map_capture),
      .upd_accept(upd_accept),
      .upd_target(upd_target),
      .upd_payload(upd_payload),
      .upd_lost_write(upd_lost_write),
      .busy(busy)
  );

  alb_lbist_regmap #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_W(PRPG_W),
      .MISR_W(MISR_W),
      .NUM_DOMAINS(NUM_DOMAINS),
      .MASK_ENTRIES(MASK_ENTRIES),
      .CKPT_DEPTH(CKPT_DEPTH),
      .PATTERN_W(PATTERN_W),
      .DR_W(DR_W)
  ) map (
      .ir(ir),
      .result(result),
      .tck_status_word(status_word),
      .tck_progress(progress),
      .map_hit(map_hit),
      .map_len(map_len),
      .map_writable(map_writable),
      .map_lost_on_drop(map_lost_on_drop),
      .map_clears_lost(map_clears_lost),
      .map_target(map_target),
      .map_capture(map_capture)
  );

  int seed;
  string phase = "start";

  task automatic fail(string msg);
    $fatal(1, "tb_alb_tap seed=%0d cfg=%s [%s] t=%0.1f ns: %s", seed, CFG_NAME, phase, $realtime,
           msg);
  endtask

  // ---------------------------------------------------------------- register map, from the specification
  function automatic int reg_len(bit [IR_W-1:0] ir);
    case (ir)
      IR_IDCODE: return LEN_IDCODE;
      IR_CONFIG: return LEN_CONFIG;
      IR_MASK: return LEN_MASK;
      IR_EXPECT: return LEN_EXPECT;
      IR_CONTROL: return LEN_CONTROL;
      IR_STATUS: return LEN_STATUS;
      IR_DIAG: return LEN_DIAG;
      IR_CHAINLEN: return LEN_CHAINLEN;
      default: return 1;  // BYPASS and every undefined code
    endcase
  endfunction

  function automatic bit is_writable(bit [IR_W-1:0] ir);
    return ir == IR_CONFIG || ir == IR_MASK || ir == IR_EXPECT || ir == IR_CONTROL ||
        ir == IR_DIAG || ir == IR_CHAINLEN;
  endfunction

  function automatic bit is_private(bit [IR_W-1:0] ir);
    return is_writable(ir) || ir == IR_STATUS;
  endfunction

  function automatic bit sets_lost_write(bit [IR_W-1:0] ir);
    return ir == IR_CONFIG || ir == IR_MASK || ir == IR_EXPECT || ir == IR_CHAINLEN;
  endfunction

  function automatic bit [TGT_W-1:0] target_of(bit [IR_W-1:0] ir);
    case (ir)
      IR_CONFIG: return TGT_CONFIG;
      IR_MASK: return TGT_MASK;
      IR_EXPECT: return TGT_EXPECT;
      IR_CONTROL: return TGT_CONTROL;
      IR_CHAINLEN: return TGT_CHAINLEN;
      default: return TGT_DIAG;
    endcase
  endfunction

  // ---------------------------------------------------------------- the bench's own state table
  int next_table[16][2];

  initial begin
    next_table[JTAG_TLR] = '{JTAG_RTI, JTAG_TLR};
    next_table[JTAG_RTI] = '{JTAG_RTI, JTAG_SELECT_DR};
    next_table[JTAG_SELECT_DR] = '{JTAG_CAPTURE_DR, JTAG_SELECT_IR};
    next_table[JTAG_CAPTURE_DR] = '{JTAG_SHIFT_DR, JTAG_EXIT1_DR};
    next_table[JTAG_SHIFT_DR] = '{JTAG_SHIFT_DR, JTAG_EXIT1_DR};
    next_table[JTAG_EXIT1_DR] = '{JTAG_PAUSE_DR, JTAG_UPDATE_DR};
    next_table[JTAG_PAUSE_DR] = '{JTAG_PAUSE_DR, JTAG_EXIT2_DR};
    next_table[JTAG_EXIT2_DR] = '{JTAG_SHIFT_DR, JTAG_UPDATE_DR};
    next_table[JTAG_UPDATE_DR] = '{JTAG_RTI, JTAG_SELECT_DR};
    next_table[JTAG_SELECT_IR] = '{JTAG_CAPTURE_IR, JTAG_TLR};
    next_table[JTAG_CAPTURE_IR] = '{JTAG_SHIFT_IR, JTAG_EXIT1_IR};
    next_table[JTAG_SHIFT_IR] = '{JTAG_SHIFT_IR, JTAG_EXIT1_IR};
    next_table[JTAG_EXIT1_IR] = '{JTAG_PAUSE_IR, JTAG_UPDATE_IR};
    next_table[JTAG_PAUSE_IR] = '{JTAG_PAUSE_IR, JTAG_EXIT2_IR};
    next_table[JTAG_EXIT2_IR] = '{JTAG_SHIFT_IR, JTAG_UPDATE_IR};
    next_table[JTAG_UPDATE_IR] = '{JTAG_RTI, JTAG_SELECT_DR};
  end

  // ---------------------------------------------------------------- reference model (updated on each rising TCK edge)
  int m_state = -1;  // -1 until a reset makes it known
  int m_tms_ones = 0;
  bit [1:0] m_sync = 2'b11;  // TRST* release synchronizer
  bit [IR_W-1:0] m_ir = IR_IDCODE;
  bit [IR_W-1:0] m_ir_shift = '0;
  bit m_ir_shift_known = 0;
  bit [MODEL_W-1:0] m_dr = '0;
  bit [MODEL_W-1:0] m_dr_known = '0;  // capture bits the specification leaves open are unknown
  int m_len = 1;
  int m_count = 0;
  bit [RESULT_W-1:0] m_result = RES_OK;
  bit m_result_known = 1;  // short and busy together: the specification gives no precedence
  bit m_lost = 0;
  bit m_accept = 0;
  bit [TGT_W-1:0] m_target = '0;
  bit [MODEL_W-1:0] m_payload = '0;
  int m_payload_len = 1;
  bit m_payload_lost = 0;
  bit checks_on = 0;

  int trans_seen[16][2];
  int n_accept[6];
  int n_drop_short = 0;
  int n_drop_busy = 0;
  int n_checks = 0;
  int tck_cycles = 0;

  task automatic model_capture_dr();
    m_len = reg_len(m_ir);
    m_count = 0;
    m_dr = '0;
    m_dr_known = '0;
    if (is_private(m_ir)) begin
      m_dr[1:0] = m_result;
      m_dr_known[1:0] = {2{m_result_known}};
    end
    case (m_ir)
      IR_IDCODE: begin
        m_dr[31:0] = IDCODE;
        m_dr_known[31:0] = '1;
      end
      IR_STATUS: begin
        m_dr[STAT_FIELDS_LSB+:SW_STAT_W] = status_word[SW_STAT_W-1:0];
        m_dr[STAT_PROGRESS_LSB+:PATTERN_W] = progress;
        m_dr_known[LEN_STATUS-1:RESULT_W] = '1;
      end
      IR_DIAG: begin
        m_dr[DIAG_ECHO_LSB+:DIAG_IDX_W] = status_word[SW_DIAG_IDX_LSB+:DIAG_IDX_W];
        m_dr[DIAG_DATA_LSB+:DIAG_DATA_W] = status_word[SW_DIAG_DATA_LSB+:DIAG_DATA_W];
        m_dr_known[LEN_DIAG-1:RESULT_W] = '1;
      end
      IR_CONFIG, IR_MASK, IR_EXPECT, IR_CONTROL, IR_CHAINLEN: ;  // result only; rest unspecified
      default: m_dr_known[0] = 1'b1;  // BYPASS captures 0
    endcase
  endtask

  // Rising edge into Update-DR: the scan-length rule, the result field and LOST_WRITE.
  task automatic model_update_dr(output bit accept);
    bit long_enough;
    accept = 0;
    if (!is_writable(m_ir)) return;
    long_enough = m_count >= m_len;
    if (!long_enough || busy) begin
      if (!long_enough && busy) m_result_known = 0;
      else begin
        m_result = long_enough ? RES_DROPPED_BUSY : RES_DROPPED_SHORT;
        m_result_known = 1;
      end
      if (!long_enough) n_drop_short++;
      else n_drop_busy++;
      if (sets_lost_write(m_ir)) m_lost = 1;
    end else begin
      accept = 1;
      m_result = RES_OK;
      m_result_known = 1;
      m_target = target_of(m_ir);
      m_payload = m_dr;
      m_payload_len = m_len;
      m_payload_lost = (m_ir == IR_CONFIG) ? 1'b0 : m_lost;
      if (m_ir == IR_CONFIG) m_lost = 0;
      n_accept[target_of(m_ir)]++;
    end
  endtask

  task automatic model_reset_tlr();
    m_ir = IR_IDCODE;
    m_result = RES_OK;
    m_result_known = 1;
    m_lost = 0;
  endtask

  task automatic model_rising_edge();
    bit in_reset;
    bit accept_next;
    int prev_state;
    int next_state;
    in_reset = !m_sync[1] || !trst_n;
    m_sync = trst_n ? {m_sync[0], 1'b1} : 2'b00;
    m_tms_ones = tms ? m_tms_ones + 1 : 0;
    prev_state = m_state;
    if (in_reset) next_state = JTAG_TLR;
    else if (prev_state < 0) next_state = (m_tms_ones >= 5) ? JTAG_TLR : -1;
    else next_state = next_table[prev_state][tms];
    accept_next = 0;
    if (prev_state >= 0 && !in_reset) begin
      trans_seen[prev_state][tms]++;
      case (prev_state)
        JTAG_TLR: model_reset_tlr();
        JTAG_CAPTURE_DR: model_capture_dr();
        JTAG_SHIFT_DR: begin
          m_dr = m_dr >> 1;
          m_dr_known = m_dr_known >> 1;
          m_dr[m_len-1] = tdi;
          m_dr_known[m_len-1] = 1'b1;
          m_count++;
        end
        JTAG_CAPTURE_IR: begin
          m_ir_shift = IR_CAPTURE;
          m_ir_shift_known = 1;
        end
        JTAG_SHIFT_IR: m_ir_shift = {tdi, m_ir_shift[IR_W-1:1]};
        JTAG_UPDATE_IR: m_ir = m_ir_shift;
        default: ;
      endcase
      if (next_state == JTAG_UPDATE_DR) model_update_dr(accept_next);
    end
    if (next_state == JTAG_TLR) model_reset_tlr();
    m_accept = accept_next;
    m_state = next_state;
  endtask

  // ---------------------------------------------------------------- checks against the model
  task automatic check_bundle(string when);
    if (upd_accept !== m_accept)
      fail($sformatf("%s: upd_accept=%b, model %b (%s)", when, upd_accept, m_accept,
                     jtag_state_name(m_state)));
    if (m_accept) begin
      if (upd_target !== m_target)
        fail($sformatf("%s: upd_target=%0d, expected %0d", when, upd_target, m_target));
      if (upd_lost_write !== m_payload_lost)
        fail($sformatf("%s: upd_lost_write=%b, expected %b", when, upd_lost_write, m_payload_lost));
      for (int i = 0; i < m_payload_len; i++)
        if (upd_payload[i] !== m_payload[i])
          fail($sformatf("%s: upd_payload[%0d]=%b, expected %b (len %0d)", when, i, upd_payload[i],
                         m_payload[i], m_payload_len));
    end
    n_checks++;
  endtask

  task automatic check_before_rising_edge();
    bit shifting;
    shifting = m_state == JTAG_SHIFT_DR || m_state == JTAG_SHIFT_IR;
    if (tdo_en !== shifting)
      fail($sformatf("tdo_en=%b in %s", tdo_en, jtag_state_name(m_state)));
    if (m_state == JTAG_SHIFT_DR && m_dr_known[0] && tdo !== m_dr[0])
      fail($sformatf("TDO=%b, expected %b in Shift-DR, IR %02h, bit %0d", tdo, m_dr[0], m_ir,
                     m_count));
    if (m_state == JTAG_SHIFT_IR && m_ir_shift_known && tdo !== m_ir_shift[0])
      fail($sformatf("TDO=%b, expected %b in Shift-IR", tdo, m_ir_shift[0]));
    if (tlr !== (m_state == JTAG_TLR))
      fail($sformatf("tlr=%b in %s", tlr, jtag_state_name(m_state)));
    // Also while TRST* holds the state machine in Test-Logic-Reset: then it follows TMS.
    if (tlr_next !== (next_table[m_state][tms] == JTAG_TLR))
      fail($sformatf("tlr_next=%b in %s with TMS %b", tlr_next, jtag_state_name(m_state), tms));
    // The core's ir and result ports, which the register map decodes: ir loads on the falling
    // edge in Update-IR (the model at the edge after), result at the rising edge in
    // Test-Logic-Reset (the model at TRST* and at the edge that enters it).
    if (m_state != JTAG_UPDATE_IR && ir !== m_ir)
      fail($sformatf("ir=%02h, expected %02h in %s", ir, m_ir, jtag_state_name(m_state)));
    if (m_state != JTAG_TLR && m_result_known && !trst_since_rise && result !== m_result)
      fail($sformatf("result=%0d, expected %0d in %s", result, m_result, jtag_state_name(m_state)));
    check_bundle("before rising edge");
  endtask

  bit trst_since_rise = 0;  // TRST* fell since the last rising edge

  always @(posedge tck) begin
    tck_cycles++;
    if (tck_cycles > MAX_TCK_CYCLES) fail("watchdog: TCK cycle limit");
    if (checks_on && m_state >= 0) check_before_rising_edge();
    model_rising_edge();
    trst_since_rise = 0;
  end

  // What the unit offers at each falling edge, where alb_xing loads the bundle.
  bit fall_accept;
  bit [TGT_W-1:0] fall_target;
  bit [PAYLOAD_W-1:0] fall_payload;
  int accept_pulses = 0;
  bit [TGT_W-1:0] last_target;
  bit [PAYLOAD_W-1:0] last_payload;
  bit last_lost_write;

  always @(negedge tck) begin
    fall_accept = upd_accept;
    fall_target = upd_target;
    fall_payload = upd_payload;
    if (upd_accept === 1'b1) begin
      accept_pulses++;
      last_target = upd_target;
      last_payload = upd_payload;
      last_lost_write = upd_lost_write;
    end
    if (checks_on && m_state >= 0) check_bundle("falling edge");
  end

  always @(negedge trst_n) begin
    trst_since_rise = 1;
    m_sync = 2'b00;
    m_state = JTAG_TLR;
    model_reset_tlr();
    #0.1;
    if (checks_on && trst_n === 1'b0 && (tlr !== 1'b1 || tdo_en !== 1'b0))
      fail($sformatf("TRST*: tlr=%b tdo_en=%b, expected 1 and 0 at once", tlr, tdo_en));
  end

  // TDO and its enable change on the falling edge only (the enable also at TRST*).
  realtime last_fall = -1.0;
  realtime last_rise = -1.0;
  always @(negedge tck) last_fall = $realtime;
  always @(posedge tck) last_rise = $realtime;
  always @(tdo)
    if (checks_on && $realtime != last_fall) fail("TDO changed away from a falling TCK edge");
  always @(tdo_en)
    if (checks_on && $realtime != last_fall && trst_n !== 1'b0)
      fail("tdo_en changed away from a falling TCK edge");
  always @(upd_accept or upd_target)
    if (checks_on && $realtime != last_rise) fail("upd_* changed away from a rising TCK edge");

  // TDO is 0 while tdo_en is low, from the first falling edge ("Ports"). A TRST* that falls
  // between the edge and the check drops tdo_en at once and leaves TDO to the next edge.
  realtime last_trst_fall = -1.0;
  always @(negedge trst_n) last_trst_fall = $realtime;
  always @(negedge tck) begin : tdo_idle_check
    realtime edge_time;
    edge_time = $realtime;
    #1;
    if (tdo_en === 1'b0 && tdo !== 1'b0 && last_trst_fall < edge_time)
      fail($sformatf("TDO=%b while tdo_en is low, 1 ns after a falling edge", tdo));
  end

  // ---------------------------------------------------------------- inputs the crossing would drive
  bit busy_random = 0;

  function automatic logic [STATUS_WORD_W-1:0] random_status_word();
    logic [STATUS_WORD_W-1:0] word;
    for (int i = 0; i < STATUS_WORD_W; i += 32) word[i+:32] = $urandom;
    return word;
  endfunction

  always @(negedge tck) begin
    status_word <= random_status_word();
    progress <= PATTERN_W'($urandom);
    if (busy_random) busy <= 1'($urandom_range(0, 1));
  end

  // ---------------------------------------------------------------- helpers
  function automatic logic [JTAG_MAX_DR-1:0] random_bits();
    logic [JTAG_MAX_DR-1:0] bits;
    for (int i = 0; i < JTAG_MAX_DR; i += 32) bits[i+:32] = $urandom;
    return bits;
  endfunction

  task automatic set_busy(bit value);
    busy_random = 0;
    busy = value;
  endtask

  task automatic ir_scan(bit [IR_W-1:0] ir);
    bit [IR_W-1:0] captured;
    jtag_ir_scan(ir, captured);
    if (captured !== IR_CAPTURE)
      fail($sformatf("IR captured %05b, expected %05b", captured, IR_CAPTURE));
  endtask

  task automatic read_result(output bit [RESULT_W-1:0] result);
    logic [JTAG_MAX_DR-1:0] dout;
    ir_scan(IR_STATUS);  // a STATUS update leaves the result field alone
    jtag_dr_scan(LEN_STATUS, '0, dout);
    result = dout[RESULT_W-1:0];
  endtask

  task automatic expect_result(bit [RESULT_W-1:0] expected, string what);
    bit [RESULT_W-1:0] result;
    read_result(result);
    if (result !== expected)
      fail($sformatf("%s: result field %0d, expected %0d", what, result, expected));
  endtask

  // One write through the given register; checks that it is or is not accepted.
  task automatic write_reg(bit [IR_W-1:0] ir, int nshift, logic [JTAG_MAX_DR-1:0] data,
                           bit accepted, bit lost_write);
    logic [JTAG_MAX_DR-1:0] dout;
    int len;
    int pulses_before;
    len = reg_len(ir);
    ir_scan(ir);
    pulses_before = accept_pulses;
    jtag_dr_scan_cut(len, data, dout, nshift, 1'b1);
    if (accept_pulses != pulses_before + (accepted ? 1 : 0))
      fail($sformatf("IR %02h, %0d shifts: %0d upd_accept pulses, expected %0d", ir, nshift,
                     accept_pulses - pulses_before, accepted ? 1 : 0));
    if (accepted) begin
      if (last_target !== target_of(ir))
        fail($sformatf("IR %02h: target %0d, expected %0d", ir, last_target, target_of(ir)));
      if (last_lost_write !== lost_write)
        fail($sformatf("IR %02h: upd_lost_write %b, expected %b", ir, last_lost_write, lost_write));
      for (int i = 0; i < len; i++)
        if (last_payload[i] !== data[nshift-len+i])
          fail($sformatf("IR %02h, %0d shifts: payload bit %0d is %b, expected the last %0d bits",
                         ir, nshift, i, last_payload[i], len));
    end
  endtask

  task automatic expect_idcode(string what);
    logic [JTAG_MAX_DR-1:0] din;
    logic [JTAG_MAX_DR-1:0] dout;
    din = random_bits();
    jtag_dr_scan(LEN_IDCODE + 8, din, dout);
    if (dout[31:0] !== IDCODE || dout[39:32] !== din[7:0])
      fail($sformatf("%s: DR read %010h, expected IDCODE %08h then TDI", what, dout[39:0], IDCODE));
  endtask

  // TRST* released: hold TMS high while the synchronizer lets go, then Run-Test/Idle.
  task automatic trst_settle();
    bit tdo_bit;
    repeat (3) jtag_clock(1'b1, 1'b0, tdo_bit);
    jtag_state = JTAG_TLR;
    jtag_clock(1'b0, 1'b0, tdo_bit);
  endtask

  // ---------------------------------------------------------------- directed tests
  task automatic test_reset_and_idcode();
    phase = "IDCODE after reset";
    jtag_reset_tms();
    checks_on = 1;
    if (m_state != JTAG_RTI) fail("model did not resolve the state after five TMS-high TCKs");
    expect_idcode("after TMS reset");
    ir_scan(IR_BYPASS);
    jtag_reset_trst(40);
    expect_idcode("after TRST*");
    ir_scan(IR_CONFIG);
    jtag_reset_tms();
    expect_idcode("after TMS reset from CONFIG");
  endtask

  task automatic test_opcodes();
    logic [JTAG_MAX_DR-1:0] din;
    logic [JTAG_MAX_DR-1:0] dout;
    int len;
    phase = "opcodes";
    set_busy(0);
    for (int op = 0; op < 32; op++) begin
      ir_scan(IR_W'(op));
      len = reg_len(IR_W'(op));
      din = random_bits();
      jtag_dr_scan(len + 8, din, dout);
      // A register of length len passes TDI to TDO len shifts later.
      if (dout[len+:8] !== din[7:0])
        fail($sformatf("IR %02h: TDO is not TDI delayed by %0d shifts", op, len));
      if (len == 1 && dout[0] !== 1'b0) fail($sformatf("IR %02h: BYPASS captured 1", op));
    end
  endtask

  // Each of the 32 transitions, then probes that tell the reached state apart by tdo_en, the IR
  // capture value and the data scanned through; the model checks every edge on the way.
  task automatic test_state_table();
    bit tdo_bit;
    int expected;
    phase = "state table";
    for (int s = 0; s < 16; s++)
      for (int t = 0; t < 2; t++)
        if (jtag_next_state(s, t[0]) != next_table[s][t])
          fail($sformatf("library and bench tables differ at state %0d, TMS %0d", s, t));
    for (int s = 0; s < 16; s++) begin
      for (int t = 0; t < 2; t++) begin
        jtag_goto(JTAG_RTI);
        jtag_goto(s);
        if (m_state != s) fail($sformatf("walk to %s ended in %s", jtag_state_name(s),
                                         jtag_state_name(m_state)));
        expected = next_table[s][t];
        jtag_clock(t[0], 1'($urandom), tdo_bit);
        if (m_state != expected || jtag_state != expected)
          fail($sformatf("%s TMS %0d: model %s, library %s", jtag_state_name(s), t,
                         jtag_state_name(m_state), jtag_state_name(jtag_state)));
        jtag_goto(JTAG_SHIFT_DR);
        repeat (6) jtag_clock(1'b0, 1'($urandom), tdo_bit);
        jtag_goto(JTAG_SHIFT_IR);
        repeat (6) jtag_clock(1'b0, 1'($urandom), tdo_bit);
        jtag_goto(JTAG_RTI);
      end
    end
    jtag_reset_tms();
  endtask

  task automatic test_tlr_five();
    bit tdo_bit;
    phase = "TLR within five TCKs";
    for (int s = 0; s < 16; s++) begin
      ir_scan(IR_CONTROL);
      jtag_goto(s);
      repeat (5) jtag_clock(1'b1, 1'($urandom), tdo_bit);
      #1;
      if (tlr !== 1'b1) fail($sformatf("not in Test-Logic-Reset 5 TCKs after %s",
                                       jtag_state_name(s)));
      jtag_clock(1'b0, 1'b0, tdo_bit);
      expect_idcode($sformatf("TLR from %s", jtag_state_name(s)));
    end
  endtask

  task automatic test_scan_length();
    bit [IR_W-1:0] regs[6] = '{IR_CONFIG, IR_MASK, IR_EXPECT, IR_CONTROL, IR_DIAG, IR_CHAINLEN};
    logic [JTAG_MAX_DR-1:0] data;
    int len;
    int extra;
    phase = "scan length";
    set_busy(0);
    jtag_reset_tms();
    for (int r = 0; r < 6; r++) begin
      len = reg_len(regs[r]);
      write_reg(regs[r], len - 1, random_bits(), 0, 0);
      expect_result(RES_DROPPED_SHORT, $sformatf("IR %02h, len - 1 shifts", regs[r]));
      write_reg(regs[r], 0, random_bits(), 0, 0);
      expect_result(RES_DROPPED_SHORT, $sformatf("IR %02h, no shift", regs[r]));
      jtag_reset_tms();  // clears LOST_WRITE
      write_reg(regs[r], len, random_bits(), 1, 0);
      expect_result(RES_OK, $sformatf("IR %02h, exact length", regs[r]));
      extra = $urandom_range(1, JTAG_MAX_DR - len);
      data = random_bits();
      write_reg(regs[r], len + extra, data, 1, 0);
      expect_result(RES_OK, $sformatf("IR %02h, %0d extra shifts", regs[r], extra));
      write_reg(regs[r], len + 1, random_bits(), 1, 0);
    end
  endtask

  task automatic test_result_and_lost_write();
    logic [JTAG_MAX_DR-1:0] dout;
    phase = "result and LOST_WRITE";
    set_busy(0);
    jtag_reset_tms();
    write_reg(IR_MASK, LEN_MASK, random_bits(), 1, 0);
    set_busy(1);  // busy held high: every write dropped, nothing queued
    write_reg(IR_CONFIG, LEN_CONFIG, random_bits(), 0, 0);
    expect_result(RES_DROPPED_BUSY, "CONFIG while busy");
    expect_result(RES_DROPPED_BUSY, "STATUS update leaves the result");
    write_reg(IR_CONTROL, LEN_CONTROL, random_bits(), 0, 0);
    write_reg(IR_DIAG, LEN_DIAG + 3, random_bits(), 0, 0);
    write_reg(IR_EXPECT, LEN_EXPECT, random_bits(), 0, 0);
    expect_result(RES_DROPPED_BUSY, "EXPECT while busy");
    write_reg(IR_CONTROL, LEN_CONTROL - 1, random_bits(), 0, 0);
    expect_result(RES_DROPPED_SHORT, "short CONTROL while busy");
    write_reg(IR_CONTROL, LEN_CONTROL, random_bits(), 0, 0);
    ir_scan(IR_IDCODE);
    jtag_dr_scan(LEN_IDCODE, random_bits(), dout);
    ir_scan(5'h03);
    jtag_dr_scan(1, random_bits(), dout);
    expect_result(RES_DROPPED_BUSY, "IDCODE and BYPASS updates leave the result");
    set_busy(0);
    write_reg(IR_CONTROL, LEN_CONTROL, random_bits(), 1, 1);
    expect_result(RES_OK, "CONTROL after busy");
    write_reg(IR_DIAG, LEN_DIAG, random_bits(), 1, 1);
    write_reg(IR_CONFIG, LEN_CONFIG, random_bits(), 1, 0);  // CONFIG carries 0 and clears the flag
    write_reg(IR_EXPECT, LEN_EXPECT, random_bits(), 1, 0);
    write_reg(IR_CONTROL, 1, random_bits(), 0, 0);
    write_reg(IR_DIAG, LEN_DIAG - 1, random_bits(), 0, 0);
    write_reg(IR_MASK, LEN_MASK, random_bits(), 1, 0);  // dropped CONTROL, DIAG set nothing
    write_reg(IR_MASK, LEN_MASK - 1, random_bits(), 0, 0);
    expect_result(RES_DROPPED_SHORT, "short MASK");
    write_reg(IR_CONTROL, LEN_CONTROL, random_bits(), 1, 1);
    jtag_reset_tms();
    expect_result(RES_OK, "Test-Logic-Reset sets OK");
    write_reg(IR_CONTROL, LEN_CONTROL, random_bits(), 1, 0);  // and clears LOST_WRITE
    set_busy(1);
    write_reg(IR_MASK, LEN_MASK, random_bits(), 0, 0);
    jtag_reset_trst(30);
    set_busy(0);
    write_reg(IR_EXPECT, LEN_EXPECT, random_bits(), 1, 0);
    // CHAINLEN: a short or a busy drop sets LOST_WRITE, as for MASK and EXPECT.
    write_reg(IR_CHAINLEN, LEN_CHAINLEN, random_bits(), 1, 0);
    expect_result(RES_OK, "CHAINLEN");
    write_reg(IR_CHAINLEN, LEN_CHAINLEN - 1, random_bits(), 0, 0);
    expect_result(RES_DROPPED_SHORT, "short CHAINLEN");
    write_reg(IR_CONTROL, LEN_CONTROL, random_bits(), 1, 1);
    write_reg(IR_CONFIG, LEN_CONFIG, random_bits(), 1, 0);
    set_busy(1);
    write_reg(IR_CHAINLEN, LEN_CHAINLEN, random_bits(), 0, 0);
    expect_result(RES_DROPPED_BUSY, "CHAINLEN while busy");
    set_busy(0);
    write_reg(IR_CHAINLEN, LEN_CHAINLEN + 2, random_bits(), 1, 1);
    write_reg(IR_CONFIG, LEN_CONFIG, random_bits(), 1, 0);
  endtask

  // TRST* in Shift-DR: no update, Test-Logic-Reset, IDCODE selected.
  task automatic test_trst_in_shift();
    bit tdo_bit;
    int pulses_before;
    int shifts;
    phase = "TRST* in Shift-DR";
    set_busy(0);
    for (int trial = 0; trial < 6; trial++) begin
      ir_scan(IR_CONFIG);
      pulses_before = accept_pulses;
      shifts = (trial < 3) ? $urandom_range(1, LEN_CONFIG - 1) : LEN_CONFIG + trial;
      jtag_goto(JTAG_SHIFT_DR);
      repeat (shifts) jtag_clock(1'b0, 1'($urandom), tdo_bit);
      fork
        begin
          #((jtag_half_ns * $urandom_range(1, 19) / 10.0 + 0.3) * 1ns);
          trst_n = 1'b0;
        end
      join_none
      repeat (4) jtag_clock(1'b0, 1'($urandom), tdo_bit);  // the probe keeps shifting
      if (tlr !== 1'b1) fail("TRST* in Shift-DR: tlr low");
      jtag_clock(1'b1, 1'b0, tdo_bit);  // a scan that would have reached Update-DR
      jtag_clock(1'b1, 1'b0, tdo_bit);
      trst_n = 1'b1;
      trst_settle();
      if (accept_pulses != pulses_before) fail("TRST* in Shift-DR: an update was accepted");
      expect_idcode("after TRST* in Shift-DR");
      expect_result(RES_OK, "after TRST* in Shift-DR");
    end
  endtask

  // TRST* swept across the high half of the Update-DR cycle: at the falling edge the unit offers
  // the whole new bundle or none.
  task automatic test_trst_sweep();
    logic [JTAG_MAX_DR-1:0] data;
    bit tdo_bit;
    real offset;
    int steps;
    int whole = 0;
    int none = 0;
    phase = "TRST* sweep over Update-DR";
    set_busy(0);
    steps = 2 * jtag_half_ns;
    for (int k = 1; k <= steps + 3; k++) begin
      if (k <= steps) offset = jtag_half_ns * k / real'(steps);
      else if (k == steps + 1) offset = jtag_half_ns - 0.05;
      else if (k == steps + 2) offset = jtag_half_ns - 0.001;
      else offset = 0.001;
      ir_scan(IR_CONFIG);
      data = random_bits();
      jtag_goto(JTAG_SHIFT_DR);
      for (int i = 0; i < LEN_CONFIG; i++) jtag_clock(i == LEN_CONFIG - 1, data[i], tdo_bit);
      fork
        begin
          #((jtag_half_ns + offset) * 1ns);
          trst_n = 1'b0;
        end
      join_none
      jtag_clock(1'b1, 1'b0, tdo_bit);  // into Update-DR; its falling edge ends the call
      #0.01;  // let the falling-edge sampler run
      if (fall_accept) begin
        if (fall_target !== TGT_CONFIG || fall_payload !== data[PAYLOAD_W-1:0])
          fail($sformatf("TRST* %0.3f ns into Update-DR: mixed bundle at the falling edge",
                         offset));
        whole++;
      end else none++;
      #((jtag_half_ns / 2.0 + 0.3) * 1ns);
      trst_n = 1'b1;
      trst_settle();
    end
    $display("tb_alb_tap: TRST* sweep over Update-DR: %0d whole bundles, %0d none", whole, none);
  endtask

  // ---------------------------------------------------------------- random traffic
  function automatic bit [IR_W-1:0] random_ir();
    bit [IR_W-1:0] regs[8] = '{IR_CONFIG, IR_MASK, IR_EXPECT, IR_CONTROL, IR_DIAG, IR_STATUS,
                               IR_IDCODE, IR_CHAINLEN};
    if ($urandom_range(0, 3) == 0) return IR_W'($urandom);
    return regs[$urandom_range(0, 7)];
  endfunction

  // A DR scan of about the register's length, with optional pauses and either exit path.
  task automatic random_dr_scan(int len);
    bit tdo_bit;
    int nshift;
    int pause_at;
    case ($urandom_range(0, 7))
      0: nshift = 0;
      1: nshift = 1;
      2: nshift = len - 1;
      3, 4: nshift = len;
      5: nshift = len + 1;
      6: nshift = len + $urandom_range(2, 40);
      default: nshift = $urandom_range(0, len + 40);
    endcase
    pause_at = ($urandom_range(0, 2) == 0 && nshift > 1) ? $urandom_range(1, nshift - 1) : -1;
    jtag_goto(JTAG_RTI);
    jtag_clock(1'b1, 1'b0, tdo_bit);  // Select-DR-Scan
    jtag_clock(1'b0, 1'b0, tdo_bit);  // Capture-DR
    if (nshift == 0) jtag_clock(1'b1, 1'b0, tdo_bit);
    else begin
      jtag_clock(1'b0, 1'b0, tdo_bit);
      for (int i = 0; i < nshift; i++) begin
        jtag_clock(i == nshift - 1 || i == pause_at - 1, 1'($urandom), tdo_bit);
        if (i == pause_at - 1) begin
          repeat ($urandom_range(1, 3)) jtag_clock(1'b0, 1'b0, tdo_bit);  // Pause-DR
          jtag_clock(1'b1, 1'b0, tdo_bit);  // Exit2-DR
          jtag_clock(1'b0, 1'b0, tdo_bit);  // Shift-DR
        end
      end
    end
    if ($urandom_range(0, 3) == 0) begin
      jtag_clock(1'b0, 1'b0, tdo_bit);  // Pause-DR
      jtag_clock(1'b1, 1'b0, tdo_bit);  // Exit2-DR
    end
    jtag_clock(1'b1, 1'b0, tdo_bit);  // Update-DR
    jtag_clock(1'($urandom_range(0, 1)), 1'b0, tdo_bit);  // Run-Test/Idle or straight on
  endtask

  bit trst_pulse_done = 1;

  task automatic random_trst_during(int cycles_ahead);
    trst_pulse_done = 0;
    fork
      begin
        #((jtag_half_ns * $urandom_range(1, 2 * cycles_ahead) + 0.3) * 1ns);
        trst_n = 1'b0;
        #(($urandom_range(1, 3 * jtag_half_ns) + 0.3) * 1ns);
        trst_n = 1'b1;
        trst_pulse_done = 1;
      end
    join_none
  endtask

  task automatic test_random();
    bit [IR_W-1:0] ir;
    bit trst_pending;
    phase = "random";
    for (int op = 0; op < RANDOM_OPS; op++) begin
      trst_pending = 0;
      jtag_set_half_period($urandom_range(0, 3) == 0 ? $urandom_range(4, 60) : 25);
      busy_random = $urandom_range(0, 2) == 0;
      if (!busy_random) busy = ($urandom_range(0, 3) == 0);
      if ($urandom_range(0, 9) == 0) begin
        jtag_stop_after_edges = $urandom_range(1, 30);
        jtag_stop_ns = $urandom_range(1, 500);
      end
      case ($urandom_range(0, 15))
        0: jtag_reset_tms();
        1: jtag_reset_trst($urandom_range(1, 100));
        2, 3: begin
          jtag_tms_walk($urandom_range(1, 24), $urandom);
          jtag_reset_tms();
        end
        4: begin
          bit [IR_W-1:0] captured;
          random_trst_during(60);
          trst_pending = 1;
          ir = random_ir();
          jtag_ir_scan(ir, captured);  // TRST* may cut it: the model checks every edge instead
          random_dr_scan(reg_len(ir));
        end
        5, 6: ir_scan(random_ir());
        default: begin
          ir = random_ir();
          if ($urandom_range(0, 1) == 0) begin
            ir_scan(ir);
            random_dr_scan(reg_len(ir));
          end else random_dr_scan(reg_len(m_ir));
        end
      endcase
      jtag_stop_after_edges = 0;
      if (trst_pending) begin
        wait (trst_pulse_done);
        jtag_reset_tms();  // the library's state is stale after an unannounced TRST*
      end
      if (m_state < 0 || jtag_state != m_state) begin
        jtag_reset_tms();
      end
    end
    busy_random = 0;
  endtask

  task automatic check_coverage();
    for (int s = 0; s < 16; s++)
      for (int t = 0; t < 2; t++)
        if (trans_seen[s][t] == 0)
          fail($sformatf("transition %s TMS %0d never exercised", jtag_state_name(s), t));
    for (int g = 0; g < 6; g++)
      if (n_accept[g] == 0) fail($sformatf("no accepted update for target %0d", g));
    if (n_drop_short == 0 || n_drop_busy == 0) fail("no DROPPED_SHORT or DROPPED_BUSY update");
  endtask

  initial begin
    real max_time_ns;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int s = 0; s < 16; s++) trans_seen[s] = '{0, 0};
    for (int g = 0; g < 6; g++) n_accept[g] = 0;
    busy = 0;
    status_word = '0;
    progress = '0;
    jtag_init();
    #7;
    test_reset_and_idcode();
    test_opcodes();
    test_state_table();
    test_tlr_five();
    test_scan_length();
    test_result_and_lost_write();
    test_trst_in_shift();
    test_trst_sweep();
    test_random();
    jtag_reset_tms();
    check_coverage();
    $display("PASS tb_alb_tap seed=%0d cfg=%s tck_cycles=%0d checks=%0d accepts=%0d",
             seed, CFG_NAME, tck_cycles, n_checks, accept_pulses);
    $finish;
  end

  initial begin
    #(50ms);
    fail("watchdog: simulation time limit");
  end

endmodule
