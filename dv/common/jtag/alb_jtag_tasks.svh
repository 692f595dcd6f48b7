// JTAG task library, included inside a bench module that declares logic tck, tms, tdi, trst_n
// and wires tdo and tdo_en. Inputs change while TCK is low, TDO is sampled four-state at the rising
// edge, and the library tracks the TAP state it believes the target is in (-1 before a reset).

localparam int JTAG_MAX_DR = 256;

localparam int JTAG_TLR = 0;
localparam int JTAG_RTI = 1;
localparam int JTAG_SELECT_DR = 2;
localparam int JTAG_CAPTURE_DR = 3;
localparam int JTAG_SHIFT_DR = 4;
localparam int JTAG_EXIT1_DR = 5;
localparam int JTAG_PAUSE_DR = 6;
localparam int JTAG_EXIT2_DR = 7;
localparam int JTAG_UPDATE_DR = 8;
localparam int JTAG_SELECT_IR = 9;
localparam int JTAG_CAPTURE_IR = 10;
localparam int JTAG_SHIFT_IR = 11;
localparam int JTAG_EXIT1_IR = 12;
localparam int JTAG_PAUSE_IR = 13;
localparam int JTAG_EXIT2_IR = 14;
localparam int JTAG_UPDATE_IR = 15;

int jtag_half_ns = 25;  // 20 MHz
int jtag_state = -1;
int jtag_tms_ones = 0;  // consecutive TMS-high cycles, resolves an unknown state
int jtag_cycles = 0;
// Stop TCK (low) for jtag_stop_ns after the jtag_stop_after_edges-th TCK cycle from now, at any
// point of a scan; 0 disarms.
int jtag_stop_after_edges = 0;
int jtag_stop_ns = 0;
// A TDO bit sampled while tdo_en is high must be 0 or 1: an X or Z ends the simulation with
// $fatal (only a four-state simulator can see one). A bench whose model predicts X in some bits
// of a DR capture sets those bits in jtag_tdo_x_ok for that scan and compares them itself.
logic [JTAG_MAX_DR-1:0] jtag_tdo_x_ok = '0;
int jtag_dr_bit = -1;  // bit of the DR scan being shifted, -1 outside one
int jtag_ir = -1;  // last IR shifted in, for the message

function automatic int jtag_next_state(int state, bit tms_bit);
  case (state)
    JTAG_TLR: return tms_bit ? JTAG_TLR : JTAG_RTI;
    JTAG_RTI: return tms_bit ? JTAG_SELECT_DR : JTAG_RTI;
    JTAG_SELECT_DR: return tms_bit ? JTAG_SELECT_IR : JTAG_CAPTURE_DR;
    JTAG_CAPTURE_DR: return tms_bit ? JTAG_EXIT1_DR : JTAG_SHIFT_DR;
    JTAG_SHIFT_DR: return tms_bit ? JTAG_EXIT1_DR : JTAG_SHIFT_DR;
    JTAG_EXIT1_DR: return tms_bit ? JTAG_UPDATE_DR : JTAG_PAUSE_DR;
    JTAG_PAUSE_DR: return tms_bit ? JTAG_EXIT2_DR : JTAG_PAUSE_DR;
    JTAG_EXIT2_DR: return tms_bit ? JTAG_UPDATE_DR : JTAG_SHIFT_DR;
    JTAG_UPDATE_DR: return tms_bit ? JTAG_SELECT_DR : JTAG_RTI;
    JTAG_SELECT_IR: return tms_bit ? JTAG_TLR : JTAG_CAPTURE_IR;
    JTAG_CAPTURE_IR: return tms_bit ? JTAG_EXIT1_IR : JTAG_SHIFT_IR;
    JTAG_SHIFT_IR: return tms_bit ? JTAG_EXIT1_IR : JTAG_SHIFT_IR;
    JTAG_EXIT1_IR: return tms_bit ? JTAG_UPDATE_IR : JTAG_PAUSE_IR;
    JTAG_PAUSE_IR: return tms_bit ? JTAG_EXIT2_IR : JTAG_PAUSE_IR;
    JTAG_EXIT2_IR: return tms_bit ? JTAG_UPDATE_IR : JTAG_SHIFT_IR;
    JTAG_UPDATE_IR: return tms_bit ? JTAG_SELECT_DR : JTAG_RTI;
    default: return -1;
  endcase
endfunction

function automatic string jtag_state_name(int state);
  case (state)
    JTAG_TLR: return "Test-Logic-Reset";
    JTAG_RTI: return "Run-Test/Idle";
    JTAG_SELECT_DR: return "Select-DR-Scan";
    JTAG_CAPTURE_DR: return "Capture-DR";
    JTAG_SHIFT_DR: return "Shift-DR";
    JTAG_EXIT1_DR: return "Exit1-DR";
    JTAG_PAUSE_DR: return "Pause-DR";
    JTAG_EXIT2_DR: return "Exit2-DR";
    JTAG_UPDATE_DR: return "Update-DR";
    JTAG_SELECT_IR: return "Select-IR-Scan";
    JTAG_CAPTURE_IR: return "Capture-IR";
    JTAG_SHIFT_IR: return "Shift-IR";
    JTAG_EXIT1_IR: return "Exit1-IR";
    JTAG_PAUSE_IR: return "Pause-IR";
    JTAG_EXIT2_IR: return "Exit2-IR";
    JTAG_UPDATE_IR: return "Update-IR";
    default: return "unknown";
  endcase
endfunction

// Shortest TMS sequence from one state to another: {length, TMS bits (bit i first)} or -1.
// Returned packed because Icarus allows no output ports on functions.
function automatic int jtag_path(int from_state, int to_state);
  int result;
  int state;
  result = -1;
  // Written without declarations or returns inside the loops: Icarus 13 crashes on those.
  for (int len = 0; len <= 8 && result < 0; len++) begin
    for (int code = 0; code < (1 << len) && result < 0; code++) begin
      state = from_state;
      for (int i = 0; i < len; i++) state = jtag_next_state(state, 1'((code >> i) & 1));
      if (state == to_state) result = (len << 8) | code;
    end
  end
  return result;
endfunction

task automatic jtag_init();
  tck = 1'b0;
  tms = 1'b1;
  tdi = 1'b0;
  trst_n = 1'b1;
  jtag_state = -1;
  jtag_tms_ones = 0;
  jtag_stop_after_edges = 0;
endtask

task automatic jtag_set_half_period(int ns);
  jtag_half_ns = ns;
endtask

task automatic jtag_stop_tck(int ns);
  tck = 1'b0;
  #(ns * 1ns);
endtask

task automatic jtag_tdo_unknown(input logic tdo_bit);
  string where;
  where = jtag_state_name(jtag_state);
  if (jtag_dr_bit >= 0) where = $sformatf("%0s bit %0d", where, jtag_dr_bit);
  if (jtag_ir >= 0) where = $sformatf("%0s, IR 0x%02h", where, jtag_ir[4:0]);
  $fatal(1, "jtag: TDO is %b while tdo_en is high, in %0s", tdo_bit, where);
endtask

task automatic jtag_clock(input bit tms_bit, input bit tdi_bit, output logic tdo_bit);
  tms <= tms_bit;  // nonblocking: logic on the falling edge just before still sees the old value
  tdi <= tdi_bit;
  #(jtag_half_ns * 1ns);
  tdo_bit = tdo;  // driven since the previous falling edge
  if (tdo_en === 1'b1 && $isunknown(tdo_bit) && !(jtag_dr_bit >= 0 && jtag_tdo_x_ok[jtag_dr_bit]))
    jtag_tdo_unknown(tdo_bit);
  tck = 1'b1;
  jtag_tms_ones = tms_bit ? jtag_tms_ones + 1 : 0;
  if (jtag_state >= 0) jtag_state = jtag_next_state(jtag_state, tms_bit);
  else if (jtag_tms_ones >= 5) jtag_state = JTAG_TLR;
  #(jtag_half_ns * 1ns);
  tck = 1'b0;
  jtag_cycles++;
  if (jtag_stop_after_edges > 0) begin
    jtag_stop_after_edges--;
    if (jtag_stop_after_edges == 0) #(jtag_stop_ns * 1ns);
  end
endtask

task automatic jtag_reset_tms();
  bit tdo_bit;
  repeat (5) jtag_clock(1'b1, 1'b0, tdo_bit);
  jtag_clock(1'b0, 1'b0, tdo_bit);
endtask

task automatic jtag_reset_trst(int ns);
  bit tdo_bit;
  tck = 1'b0;
  trst_n = 1'b1;  // a real falling edge even at time 0 or from an initial 0
  #1ns;
  trst_n = 1'b0;
  #(ns * 1ns);
  // Two TCKs inside the reset: a simulator whose reset synchronizer starts at 0 sees no falling
  // edge on the TAP's reset, but the level is there at these clock edges, as in silicon.
  repeat (2) jtag_clock(1'b1, 1'b0, tdo_bit);
  trst_n = 1'b1;
  jtag_state = JTAG_TLR;
  // TRST* releases through a synchronizer on TCK: five TMS-high TCKs reach Test-Logic-Reset
  // whatever the reset did.
  repeat (5) jtag_clock(1'b1, 1'b0, tdo_bit);
  jtag_clock(1'b0, 1'b0, tdo_bit);
endtask

task automatic jtag_goto(int target_state);
  int path;
  bit tdo_bit;
  if (jtag_state < 0) repeat (5) jtag_clock(1'b1, 1'b0, tdo_bit);
  path = jtag_path(jtag_state, target_state);
  if (path < 0) $fatal(1, "jtag_goto: no path to state %0d", target_state);
  for (int i = 0; i < path[15:8]; i++) jtag_clock(path[i], 1'b0, tdo_bit);
endtask

task automatic jtag_tms_walk(int n, int seed);
  bit tdo_bit;
  int unsigned rng = (seed == 0) ? 32'h1234_5678 : seed;  // own xorshift: leaves $urandom alone
  for (int i = 0; i < n; i++) begin
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    jtag_clock(rng[3], rng[11], tdo_bit);
  end
endtask

task automatic jtag_ir_scan(input bit [4:0] ir, output logic [4:0] captured);
  logic tdo_bit;
  if (jtag_state != JTAG_RTI) jtag_goto(JTAG_RTI);
  jtag_clock(1'b1, 1'b0, tdo_bit);  // Select-DR-Scan
  jtag_clock(1'b1, 1'b0, tdo_bit);  // Select-IR-Scan
  jtag_clock(1'b0, 1'b0, tdo_bit);  // Capture-IR
  jtag_clock(1'b0, 1'b0, tdo_bit);  // Shift-IR
  for (int i = 0; i < 5; i++) begin
    jtag_clock(i == 4, ir[i], tdo_bit);
    captured[i] = tdo_bit;
  end
  jtag_ir = ir;
  jtag_clock(1'b1, 1'b0, tdo_bit);  // Update-IR
  jtag_clock(1'b0, 1'b0, tdo_bit);  // Run-Test/Idle
endtask

// Shift nshift bits of din (LSB first); dout collects what TDO gave. update = 1: Exit1-DR,
// Update-DR, Run-Test/Idle. update = 0: TMS high to Test-Logic-Reset; the DR column has no exit
// that avoids Update-DR, so the target sees an Update-DR after a cut scan either way.
task automatic jtag_dr_scan_cut(input int len, input logic [JTAG_MAX_DR-1:0] din,
                                output logic [JTAG_MAX_DR-1:0] dout, input int nshift,
                                input bit update);
  logic tdo_bit;
  dout = '0;
  if (nshift > JTAG_MAX_DR || len > JTAG_MAX_DR)
    $fatal(1, "jtag_dr_scan_cut: %0d bits exceed JTAG_MAX_DR", nshift);
  if (jtag_state != JTAG_RTI) jtag_goto(JTAG_RTI);
  jtag_clock(1'b1, 1'b0, tdo_bit);  // Select-DR-Scan
  jtag_clock(1'b0, 1'b0, tdo_bit);  // Capture-DR
  if (nshift == 0) begin
    jtag_clock(1'b1, 1'b0, tdo_bit);  // Exit1-DR
  end else begin
    jtag_clock(1'b0, 1'b0, tdo_bit);  // Shift-DR
    for (int i = 0; i < nshift; i++) begin
      jtag_dr_bit = i;
      jtag_clock(i == nshift - 1, din[i], tdo_bit);
      dout[i] = tdo_bit;
    end
    jtag_dr_bit = -1;
  end
  if (update) begin
    jtag_clock(1'b1, 1'b0, tdo_bit);  // Update-DR
    jtag_clock(1'b0, 1'b0, tdo_bit);  // Run-Test/Idle
  end else begin
    repeat (4) jtag_clock(1'b1, 1'b0, tdo_bit);  // Update-DR, Select-DR, Select-IR, TLR
  end
endtask

task automatic jtag_dr_scan(input int len, input logic [JTAG_MAX_DR-1:0] din,
                            output logic [JTAG_MAX_DR-1:0] dout);
  jtag_dr_scan_cut(len, din, dout, len, 1'b1);
endtask
