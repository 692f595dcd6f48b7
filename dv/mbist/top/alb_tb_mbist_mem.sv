// One SRAM of the MBIST top bench: its SRAM model on the collar's m_ ports, system traffic on the
// s_ ports (random while mbist_active is low, a held request while it is high), the pin checks
// of the functional path and the idle gaps between test ops.
`timescale 1ns / 1ps

module alb_tb_mbist_mem #(
    parameter integer INDEX = 0,
    parameter integer WORDS = 256,
    parameter integer WIDTH = 8,
    parameter integer MUX_LOG2 = 2,
    parameter integer SPARE_ROWS = 0,
    parameter integer SPARE_IOS = 0,
    parameter integer READ_LAT = 1,
    parameter integer ROW_W = 6,
    parameter integer IO_W = 3
) (
    input wire clk,
    input wire checks_on,  // after the power-up reset
    input wire mbist_active,
    input wire run_enabled,  // this SRAM is in the enable mask of the last CONFIG
    input wire random_traffic,  // 1: random requests while mbist_active is low; 0: none
    input wire held_write,  // kind of the request held while mbist_active is high
    output logic s_ce,
    output logic s_we,
    output logic [$clog2(WORDS)-1:0] s_addr,
    output logic [WIDTH-1:0] s_wdata,
    output logic [WIDTH-1:0] s_wmask,
    input wire [WIDTH-1:0] s_rdata,
    input wire m_ce,
    input wire m_we,
    input wire [$clog2(WORDS)-1:0] m_addr,
    input wire [WIDTH-1:0] m_wdata,
    input wire [WIDTH-1:0] m_wmask,
    output wire [WIDTH-1:0] m_rdata,
    input wire [(SPARE_ROWS > 0 ? SPARE_ROWS : 1)-1:0] rep_row_en,
    input wire [(SPARE_ROWS > 0 ? SPARE_ROWS : 1)*ROW_W-1:0] rep_row,
    input wire [(SPARE_IOS > 0 ? SPARE_IOS : 1)-1:0] rep_io_en,
    input wire [(SPARE_IOS > 0 ? SPARE_IOS : 1)*IO_W-1:0] rep_io
);

  localparam integer ADDR_BITS = $clog2(WORDS);

  alb_tb_sram #(
      .INDEX(INDEX),
      .WORDS(WORDS),
      .WIDTH(WIDTH),
      .MUX_LOG2(MUX_LOG2),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_IOS(SPARE_IOS),
      .READ_LAT(READ_LAT),
      .ROW_W(ROW_W),
      .IO_W(IO_W)
  ) u_sram (
      .clk(clk),
      .ce(m_ce),
      .we(m_we),
      .addr(m_addr),
      .wdata(m_wdata),
      .wmask(m_wmask),
      .rdata(m_rdata),
      .rep_row_en(rep_row_en),
      .rep_row(rep_row),
      .rep_io_en(rep_io_en),
      .rep_io(rep_io)
  );

  // Initial content and faults again from the +sram<INDEX>_ files (the sense latches stay).
  task automatic load_sram;
    u_sram.load();
  endtask

  // ---------------------------------------------------------------- system traffic
  // Requests change on the falling edge. The first cycle the chip sees mbist_active it holds its
  // users (no request); from the next one on a request made in test mode is held on the pins:
  // a word no background or its inverse can be (the poison), so it is told apart from test ops.
  logic hold_seen = 1'b0;  // declared values: processes at time 0 may run before any initial
  logic [ADDR_BITS-1:0] held_addr;
  logic [WIDTH-1:0] poison;
  logic [WIDTH-1:0] held_mask;
  logic held_kind;
  integer held_cycles;  // cycles the held request was on the pins
  integer held_reached;  // of those, cycles the SRAM took it (allowed only as mbist_active falls)
  integer test_mode_cycles;  // cycles m_ differed from s_ (the collar in test mode)
  logic reached_at_edge = 1'b0;

  // Idle cycles between test ops at the m_ pins, in the last test-mode span (mbist_active high
  // with this SRAM enabled): each gap as the ops before it and its idle cycles.
  localparam integer GAPS_MAX = 1024;
  logic active_seen = 1'b0;
  integer span_ops;  // test ops of the span so far
  integer span_idle;  // idle cycles since the last of them
  integer gap_count;
  integer gap_ops[GAPS_MAX];
  integer gap_idle[GAPS_MAX];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [31:0] bits;
    bits = 0;
    for (int i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) bits = $urandom;
      word[i] = bits[i%32];
    end
    return word;
  endfunction

  // Backgrounds and their inverses: all 0, all 1, b_k = bit (i >> (k - 1)) & 1.
  function automatic logic is_pattern(input logic [WIDTH-1:0] word);
    logic [WIDTH-1:0] bk;
    is_pattern = (word == '0) || (word == '1);
    for (int k = 1; (1 << (k - 1)) < WIDTH; k++) begin
      for (int i = 0; i < WIDTH; i++) bk[i] = (i >> (k - 1)) & 1;
      if (word == bk || word == ~bk) is_pattern = 1'b1;
    end
  endfunction

  task automatic new_poison;
    poison = random_word();
    while (is_pattern(poison)) poison = random_word();
    held_addr = ADDR_BITS'($urandom_range(0, WORDS - 1));
    held_mask = held_write ? '1 : random_word();
    held_kind = held_write;
  endtask

  initial begin
    s_ce = 1'b0;
    s_we = 1'b0;
    s_addr = '0;
    s_wdata = '0;
    s_wmask = '0;
    hold_seen = 1'b0;
    held_cycles = 0;
    held_reached = 0;
    test_mode_cycles = 0;
    reached_at_edge = 1'b0;
    active_seen = 1'b0;
    span_ops = 0;
    span_idle = 0;
    gap_count = 0;
    new_poison;
  end

  always @(negedge clk) begin
    if (mbist_active) begin
      if (!hold_seen) begin
        hold_seen = 1'b1;
        new_poison;
        s_ce <= 1'b0;
      end else begin
        s_ce <= 1'b1;
        s_we <= held_kind;
        s_addr <= held_addr;
        s_wdata <= poison;
        s_wmask <= held_mask;
      end
    end else begin
      hold_seen = 1'b0;
      // fields other than ce change every cycle too: the mux must pass them all
      s_ce <= random_traffic && ($urandom_range(0, 1) == 1);
      s_we <= $urandom_range(0, 1) == 1;
      s_addr <= ADDR_BITS'($urandom_range(0, WORDS - 1));
      s_wdata <= random_word();
      s_wmask <= random_word();
    end
  end

  // ---------------------------------------------------------------- pin checks
  // Out of test mode the collar is a mux: m_ = s_ and s_rdata = m_rdata. Its test-mode flop is
  // not a pin, but m_ differing from s_ shows it, and then s_rdata must be 0. A collar is out of
  // test mode whenever mbist_active is low, and always when its SRAM is not enabled.
  always @(posedge clk) begin : pins
    logic same;
    same = (m_ce === s_ce) && (m_we === s_we) && (m_addr === s_addr) && (m_wdata === s_wdata) &&
        (m_wmask === s_wmask);
    reached_at_edge = 1'b0;
    if (checks_on) begin
      if (!mbist_active || !run_enabled) begin
        if (!same)
          $fatal(
              1,
              "SRAM %0d: m_ differs from s_ out of test mode (ce %b/%b we %b/%b addr %0h/%0h)",
              INDEX,
              m_ce,
              s_ce,
              m_we,
              s_we,
              m_addr,
              s_addr
          );
        if (s_rdata !== m_rdata)
          $fatal(1, "SRAM %0d: s_rdata %0h, m_rdata %0h out of test mode", INDEX, s_rdata, m_rdata);
      end else begin
        if (!same) begin
          test_mode_cycles = test_mode_cycles + 1;
          if (s_rdata !== '0) $fatal(1, "SRAM %0d: s_rdata %0h in test mode", INDEX, s_rdata);
        end
        if (hold_seen && s_ce) begin
          held_cycles = held_cycles + 1;
          if (same && m_ce) begin
            held_reached = held_reached + 1;
            reached_at_edge = 1'b1;
          end
        end
        // a test op: an access that is not the system's (the held one reaches it only as the
        // span ends)
        if (!active_seen) begin
          span_ops  = 0;
          span_idle = 0;
          gap_count = 0;
        end
        if (m_ce === 1'b1 && !same) begin
          if (span_ops > 0 && span_idle > 0) begin
            if (gap_count < GAPS_MAX) begin
              gap_ops[gap_count]  = span_ops;
              gap_idle[gap_count] = span_idle;
            end
            gap_count = gap_count + 1;
          end
          span_ops  = span_ops + 1;
          span_idle = 0;
        end else if (span_ops > 0) begin
          span_idle = span_idle + 1;
        end
      end
      active_seen = mbist_active && run_enabled;
    end
  end

  task automatic print_gaps(input [8*32-1:0] tag);
    $display("SPAN %0s %0d ops=%0d gaps=%0d", tag, INDEX, span_ops, gap_count);
    for (int i = 0; i < gap_count && i < GAPS_MAX; i++)
      $display("GAP %0s %0d %0d %0d", tag, INDEX, gap_ops[i], gap_idle[i]);
  endtask

  // A held request the SRAM took at an edge: only the edge at which mbist_active falls may, the
  // collar being out of test mode one cycle before it (specification, "Run sequence").
  always @(negedge clk) begin
    if (checks_on && reached_at_edge && mbist_active)
      $fatal(
          1,
          "SRAM %0d: a request held in test mode reached the SRAM (addr %0h, write %b)",
          INDEX,
          held_addr,
          held_kind
      );
  end

endmodule
