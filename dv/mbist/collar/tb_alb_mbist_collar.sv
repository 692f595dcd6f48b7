// Unit bench of alb_mbist_collar with the SRAM model behind it: random system traffic, test ops
// from a bench op-bus driver, cancel, resets and repair writes, checked every cycle against a
// scoreboard written from the specification's collar section. +seed=<n>, +runs=<n>.
`timescale 1ns / 1ps

module tb_alb_mbist_collar;

  // Block maxima of mcu; the geometry is one of mcu's SRAMs.
  localparam integer NUM_MEMS = 4;
  localparam integer ADDR_W = 12;
  localparam integer DATA_W = 32;
  localparam integer ROW_W = 9;
  localparam integer SPARE_ROWS_MAX = 2;
  localparam integer SPARE_IOS_MAX = 1;
  localparam integer USER_ELEMENTS = 16;
  localparam integer FAIL_LOG_DEPTH = 16;
`ifdef ALB_COLLAR_SRAM1
  localparam integer MEM_ADDR_W = 12;  // 4096 x 32, mux 8, 2 spare rows, 1 spare IO, RL 2
  localparam integer MEM_DATA_W = 32;
  localparam integer MEM_MUX_LOG2 = 3;
  localparam integer MEM_SPARE_ROWS = 2;
  localparam integer MEM_SPARE_IOS = 1;
  localparam integer MEM_READ_LAT = 2;
  localparam string GEOMETRY = "sram1";
`else
  localparam integer MEM_ADDR_W = 8;  // 256 x 16, mux 4, no spares, RL 1
  localparam integer MEM_DATA_W = 16;
  localparam integer MEM_MUX_LOG2 = 2;
  localparam integer MEM_SPARE_ROWS = 0;
  localparam integer MEM_SPARE_IOS = 0;
  localparam integer MEM_READ_LAT = 1;
  localparam string GEOMETRY = "sram3";
`endif

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  localparam integer W = MEM_DATA_W;
  localparam integer RL = MEM_READ_LAT;
  localparam integer WORDS = 1 << MEM_ADDR_W;
  localparam integer MUX = 1 << MEM_MUX_LOG2;
  localparam integer MEM_ROW_W = MEM_ADDR_W - MEM_MUX_LOG2;
  localparam integer ROWS = 1 << MEM_ROW_W;
  localparam integer MEM_IO_W = $clog2(W);
  localparam integer BG_LOG = $clog2(W);  // highest b_k code of this width
  localparam integer PROWS = ROWS + MEM_SPARE_ROWS;
  localparam integer BL = W * MUX + MEM_SPARE_IOS * MUX;
  localparam integer HEX_DIGITS = (BL + 3) / 4;
  localparam integer ROW_PORTS = (MEM_SPARE_ROWS > 0) ? MEM_SPARE_ROWS : 1;
  localparam integer ROW_PORT_W = (MEM_SPARE_ROWS > 0) ? MEM_SPARE_ROWS * MEM_ROW_W : 1;
  localparam integer IO_PORTS = (MEM_SPARE_IOS > 0) ? MEM_SPARE_IOS : 1;
  localparam integer IO_PORT_W = (MEM_SPARE_IOS > 0) ? MEM_SPARE_IOS * MEM_IO_W : 1;
  localparam integer COUNTS = 1 << CNT_W;
  localparam integer CLK_HALF_NS = 10;
  localparam integer RING = 64;  // edges of look-ahead in the scoreboard rings

  // ---------------------------------------------------------------- pins
  logic clk = 1'b0;
  always #(CLK_HALF_NS * 1ns) clk = ~clk;

  logic rst_n;
  logic por_n;
  logic s_ce;
  logic s_we;
  logic [MEM_ADDR_W-1:0] s_addr;
  logic [W-1:0] s_wdata;
  logic [W-1:0] s_wmask;
  wire [W-1:0] s_rdata;
  wire m_ce;
  wire m_we;
  wire [MEM_ADDR_W-1:0] m_addr;
  wire [W-1:0] m_wdata;
  wire [W-1:0] m_wmask;
  wire [W-1:0] m_rdata;
  wire [ROW_PORTS-1:0] m_rep_row_en;
  wire [ROW_PORT_W-1:0] m_rep_row;
  wire [IO_PORTS-1:0] m_rep_io_en;
  wire [IO_PORT_W-1:0] m_rep_io;
  logic test_en;
  logic repair_off;
  logic cfg_row_fast;
  logic op_valid;
  logic op_write;
  logic op_data;
  logic [CNT_W-1:0] op_count;
  logic [BG_W-1:0] op_bg;
  logic [ELEM_IDX_W-1:0] op_elem;
  logic [OP_IDX_W-1:0] op_idx;
  logic op_pass;
  logic op_cancel;
  wire [1:0] credit_ret;
  wire busy;
  wire fail_valid;
  wire fail_pass;
  wire fifo_drop;
  wire fifo_valid;
  wire [FREC_W-1:0] fifo_rec;
  wire fifo_pop;
  wire [1:0] first_valid;
  wire [2*FREC_W-1:0] first_rec;
  logic rep_wr;
  logic [RWORD_W-1:0] rep_word;
  logic rep_verified;
  wire [RWORD_W-1:0] rep_reg;
  wire unverified;
  logic run_start;
  logic pop_en;  // the drain's backpressure

  assign fifo_pop = fifo_valid & pop_en;  // as the diag's drain: takes the head when it can

  alb_mbist_collar #(
      .NUM_MEMS(NUM_MEMS),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ROW_W(ROW_W),
      .SPARE_ROWS_MAX(SPARE_ROWS_MAX),
      .SPARE_IOS_MAX(SPARE_IOS_MAX),
      .USER_ELEMENTS(USER_ELEMENTS),
      .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH),
      .MEM_ADDR_W(MEM_ADDR_W),
      .MEM_DATA_W(MEM_DATA_W),
      .MEM_MUX_LOG2(MEM_MUX_LOG2),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_IOS(MEM_SPARE_IOS),
      .MEM_READ_LAT(MEM_READ_LAT)
  ) u_collar (
      .clk(clk),
      .rst_n(rst_n),
      .por_n(por_n),
      .s_ce(s_ce),
      .s_we(s_we),
      .s_addr(s_addr),
      .s_wdata(s_wdata),
      .s_wmask(s_wmask),
      .s_rdata(s_rdata),
      .m_ce(m_ce),
      .m_we(m_we),
      .m_addr(m_addr),
      .m_wdata(m_wdata),
      .m_wmask(m_wmask),
      .m_rdata(m_rdata),
      .m_rep_row_en(m_rep_row_en),
      .m_rep_row(m_rep_row),
      .m_rep_io_en(m_rep_io_en),
      .m_rep_io(m_rep_io),
      .test_en(test_en),
      .repair_off(repair_off),
      .cfg_row_fast(cfg_row_fast),
      .op_valid(op_valid),
      .op_write(op_write),
      .op_data(op_data),
      .op_count(op_count),
      .op_bg(op_bg),
      .op_elem(op_elem),
      .op_idx(op_idx),
      .op_pass(op_pass),
      .op_cancel(op_cancel),
      .credit_ret(credit_ret),
      .busy(busy),
      .fail_valid(fail_valid),
      .fail_pass(fail_pass),
      .fifo_drop(fifo_drop),
      .fifo_valid(fifo_valid),
      .fifo_rec(fifo_rec),
      .fifo_pop(fifo_pop),
      .first_valid(first_valid),
      .first_rec(first_rec),
      .rep_wr(rep_wr),
      .rep_word(rep_word),
      .rep_verified(rep_verified),
      .rep_reg(rep_reg),
      .unverified(unverified),
      .run_start(run_start)
  );

  // The SRAM model's repair fields are MEM_ROW_W and MEM_IO_W wide; with no spare of a kind the
  // collar's one tied-off bit is widened.
  wire [ROW_PORTS*MEM_ROW_W-1:0] sram_rep_row = m_rep_row;
  wire [  IO_PORTS*MEM_IO_W-1:0] sram_rep_io = m_rep_io;

  alb_tb_sram #(
      .INDEX(0),
      .WORDS(WORDS),
      .WIDTH(W),
      .MUX_LOG2(MEM_MUX_LOG2),
      .SPARE_ROWS(MEM_SPARE_ROWS),
      .SPARE_IOS(MEM_SPARE_IOS),
      .READ_LAT(RL),
      .ROW_W(MEM_ROW_W),
      .IO_W(MEM_IO_W)
  ) u_sram (
      .clk(clk),
      .ce(m_ce),
      .we(m_we),
      .addr(m_addr),
      .wdata(m_wdata),
      .wmask(m_wmask),
      .rdata(m_rdata),
      .rep_row_en(m_rep_row_en),
      .rep_row(sram_rep_row),
      .rep_io_en(m_rep_io_en),
      .rep_io(sram_rep_io)
  );

  // ---------------------------------------------------------------- errors and random numbers
  int errors = 0;
  int checks = 0;
  int seed = 1;
  int edge_n = 0;  // rising edges since time 0
  string workdir;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR edge %0d: %0s", edge_n, what);
    if (errors == 20) $display("(further errors not shown)");
  endtask

  // xorshift32: the same stimulus for a seed in every simulator
  logic [31:0] rng_state = 32'h1;
  logic [31:0] sys_rng_state = 32'h1;

  function automatic logic [31:0] xorshift(input logic [31:0] s);
    logic [31:0] t;
    t = s ^ (s << 13);
    t = t ^ (t >> 17);
    return t ^ (t << 5);
  endfunction

  function automatic int unsigned rand32();
    rng_state = xorshift(rng_state);
    return rng_state;
  endfunction

  function automatic int unsigned below(input int unsigned n);
    return rand32() % n;
  endfunction

  function automatic bit chance(input int percent);
    return below(100) < percent;
  endfunction

  function automatic logic [W-1:0] rand_word();
    logic [63:0] bits;
    bits = {rand32(), rand32()};
    return bits[W-1:0];
  endfunction

  // ---------------------------------------------------------------- the specification's mapping
  function automatic int map_count(input int count, input bit row_fast);
    int row;
    int col;
    if (!row_fast) return count;
    row = count & (ROWS - 1);
    col = (count >> MEM_ROW_W) & (MUX - 1);
    return (row << MEM_MUX_LOG2) | col;
  endfunction

  function automatic logic [W-1:0] background(input int code, input int address);
    logic [W-1:0] word;
    int row;
    int col;
    word = '0;
    if (code == BG_CHECKER) begin
      row  = address >> MEM_MUX_LOG2;
      col  = address & (MUX - 1);
      word = {W{1'(row ^ col)}};
    end else if (code >= 1 && code <= BG_LOG) begin
      for (int i = 0; i < W; i++) word[i] = (i >> (code - 1)) & 1;
    end
    return word;
  endfunction

  function automatic logic [FREC_W-1:0] record(input bit pass, input int address,
                                               input logic [W-1:0] vector, input int elem,
                                               input int idx, input int bg);
    logic [FREC_W-1:0] rec;
    rec = '0;
    rec[FREC_PASS_BIT] = pass;
    rec[FREC_ADDR_LSB+:ADDR_W] = ADDR_W'(address);
    rec[FREC_VEC_LSB+:W] = vector;
    rec[FREC_ELEM_LSB+:ELEM_IDX_W] = ELEM_IDX_W'(elem);
    rec[FREC_OP_LSB+:OP_IDX_W] = OP_IDX_W'(idx);
    rec[FREC_BG_LSB+:BG_W] = BG_W'(bg);
    return rec;
  endfunction

  // ---------------------------------------------------------------- scoreboard state
  localparam integer CERTAIN = 0;
  localparam integer MAYBE = 1;  // a cancel may or may not have killed it
  localparam integer DEAD = 2;

  bit test_mode_m = 1'b0;  // the collar's test-mode flop, as the model has it

  // Requests due at the SRAM, by request edge.
  bit req_valid[RING];
  bit req_write[RING];
  int req_addr[RING];
  logic [W-1:0] req_word[RING];
  int req_issue[RING];
  bit req_pass[RING];
  int req_elem[RING];
  int req_idx[RING];
  int req_bg[RING];
  // Reads taken by the SRAM, by the edge their data is sampled.
  bit rd_valid[RING];
  bit rd_test[RING];  // a test read (else a system read)
  bit rd_known[RING];  // the shadow knows the data
  logic [W-1:0] rd_pred[RING];
  logic [W-1:0] rd_expected[RING];
  int rd_addr[RING];
  int rd_issue[RING];
  bit rd_pass[RING];
  int rd_elem[RING];
  int rd_idx[RING];
  int rd_bg[RING];
  // Compare results, by the edge they are visible at (compare register edge + 1).
  bit cmp_valid[RING];
  bit cmp_fail[RING];
  int cmp_issue[RING];
  logic [FREC_W-1:0] cmp_rec[RING];
  // Edges at which a reset or a cancel may clear the collar's pipeline.
  localparam integer KILLS = 8;
  int kill_lo[KILLS];  // a kill happens at one edge in lo..hi (a reset: lo = hi)
  int kill_hi[KILLS];
  int kill_next = 0;
  int last_issue_edge = -1000;
  int read_issued[RING];  // edge of the read issued at that slot (count below the size)

  // Shadow of the SRAM's logical content, with the bench's stuck faults.
  logic [W-1:0] shadow[WORDS];
  bit shadow_known[WORDS];
  logic [W-1:0] stuck_mask[WORDS];
  logic [W-1:0] stuck_value[WORDS];
  int xz_address = -1;

  // Fail FIFO, as the specification's full and drop rule has it.
  logic [FREC_W-1:0] fifo_m[FIFO_DEPTH];
  int fifo_count_m = 0;
  int fifo_count_prev = 0;  // after the edge before
  // A fail that entered the FIFO at an edge where a cancel may act: the collar may have dropped
  // it with the pipeline. Resolved at the next edge from what the collar shows (cancel runs pop
  // every cycle, so it is then the head).
  bit maybe_entry = 1'b0;
  int maybe_pos;
  bit maybe_first = 1'b0;  // it also set the first fail of its pass
  bit maybe_pass;
  // First fails per pass, after the last edge.
  bit first_valid_m[2];
  logic [FREC_W-1:0] first_rec_m[2];
  // Credits and drops: events up to this edge, with and without those a cancel may have
  // killed; the collar's own counts.
  int credit_low = 0;
  int credit_high = 0;
  int credit_low_prev = 0;
  int credit_collar = 0;
  int drop_m = 0;
  int drop_m_prev = 0;
  int drop_collar = 0;
  int test_reads = 0;  // test reads the SRAM took
  int xz_reads = 0;  // of those, reads with an X or Z bit (four-state runs)
  int fail_count = 0;
  // Repair register.
  logic [RWORD_W-1:0] rep_reg_m = '0;
  bit unverified_m = 1'b0;
  int rep_changed_edge = 0;

  // ---------------------------------------------------------------- kill windows
  function automatic int kill_status(input int lo, input int hi);
    // CERTAIN if no kill can fall in lo..hi, DEAD if one surely does, MAYBE otherwise.
    int status;
    status = CERTAIN;
    for (int k = 0; k < KILLS; k++) begin
      if (kill_lo[k] >= lo && kill_hi[k] <= hi) status = DEAD;
      else if (status == CERTAIN && kill_hi[k] >= lo && kill_lo[k] <= hi) status = MAYBE;
    end
    return status;
  endfunction

  task automatic add_kill(input int lo, input int hi);
    kill_lo[kill_next] = lo;
    kill_hi[kill_next] = hi;
    kill_next = (kill_next + 1) % KILLS;
  endtask

  function automatic logic [W-1:0] shadow_read(input int address);
    logic [W-1:0] word;
    word = (shadow[address] & ~stuck_mask[address]) | (stuck_value[address] & stuck_mask[address]);
    if (address == xz_address) begin
      word[0] = 1'bx;
      word[1] = 1'bz;
    end
    return word;
  endfunction

  // ---------------------------------------------------------------- expected repair port
  function automatic bit rep_row_en_m(input int r);
    return rep_reg_m[RW_APPLY_BIT] && !repair_off &&
        rep_reg_m[RW_ROWS_LSB+r*RW_ROW_SLOT_W+RW_SLOT_EN_BIT];
  endfunction

  function automatic bit rep_io_en_m(input int c);
    return rep_reg_m[RW_APPLY_BIT] && !repair_off &&
        rep_reg_m[RW_IOS_LSB+c*RW_IO_SLOT_W+RW_SLOT_EN_BIT];
  endfunction

  function automatic int rep_row_m(input int r);
    return rep_reg_m[RW_ROWS_LSB+r*RW_ROW_SLOT_W+RW_SLOT_VALUE_LSB+:ROW_W];
  endfunction

  function automatic int rep_io_m(input int c);
    return rep_reg_m[RW_IOS_LSB+c*RW_IO_SLOT_W+RW_SLOT_VALUE_LSB+:IO_W];
  endfunction

  // ---------------------------------------------------------------- one rising edge
  // Next inputs, set by the scenario before each call of cycle().
  bit nxt_op_valid;
  bit nxt_op_write;
  bit nxt_op_data;
  int nxt_op_count;
  int nxt_op_bg;
  int nxt_op_elem;
  int nxt_op_idx;
  bit nxt_op_pass;
  bit nxt_cancel;
  bit nxt_run_start;
  bit nxt_rep_wr;
  logic [RWORD_W-1:0] nxt_rep_word;
  bit nxt_rep_verified;
  bit nxt_rst_n = 1'b1;
  bit nxt_por_n = 1'b1;
  bit nxt_test_en = 1'b0;
  bit nxt_repair_off = 1'b0;
  bit nxt_row_fast = 1'b0;
  int pop_percent = 100;
  bit checks_on = 1'b0;  // after the first reset
  bit trace = 1'b0;  // +trace: one line per edge

  task automatic check_pins();
    int slot;
    int status;
    logic [W-1:0] vector;
    slot = edge_n % RING;
    // Functional mux and test mode.
    if (!test_mode_m) begin
      checks++;
      if (m_ce !== s_ce || m_we !== s_we || m_addr !== s_addr || m_wdata !== s_wdata ||
          m_wmask !== s_wmask)
        fail("out of test mode the m_ port differs from the s_ port");
      if (s_rdata !== m_rdata) fail("out of test mode s_rdata differs from m_rdata");
      if (req_valid[slot] && kill_status(req_issue[slot] + 1, req_issue[slot] + 2) == CERTAIN)
        fail("bench: a test op issued out of test mode");
    end else begin
      checks++;
      if (s_rdata !== '0) fail($sformatf("in test mode s_rdata = %h, want 0", s_rdata));
      status = req_valid[slot] ? kill_status(req_issue[slot] + 1, req_issue[slot] + 2) : DEAD;
      if (status == CERTAIN && m_ce !== 1'b1) begin
        fail($sformatf("test op of edge %0d missing at the m_ port", req_issue[slot]));
      end else if (status == DEAD && m_ce !== 1'b0) begin
        fail("a request at the m_ port in test mode with no test op due");
      end else if (m_ce === 1'b1) begin
        if (m_we !== req_write[slot] || m_addr !== MEM_ADDR_W'(req_addr[slot]))
          fail($sformatf(
               "test op of edge %0d: we %b addr %0d, want we %b addr %0d",
               req_issue[slot],
               m_we,
               m_addr,
               req_write[slot],
               req_addr[slot]
               ));
        if (req_write[slot] && (m_wdata !== req_word[slot] || m_wmask !== '1))
          fail($sformatf(
               "test write of edge %0d: data %h mask %h, want %h mask all ones",
               req_issue[slot],
               m_wdata,
               m_wmask,
               req_word[slot]
               ));
      end
    end
    // Read data at its sample edge: the shadow's view, and for a test read the compare.
    if (rd_valid[slot]) begin
      if (rd_known[slot]) begin
        checks++;
        if (m_rdata !== rd_pred[slot])
          fail($sformatf(
               "SRAM read of address %0d: %h, the shadow says %h",
               rd_addr[slot],
               m_rdata,
               rd_pred[slot]
               ));
      end
      if (rd_test[slot]) begin
        // Case inequality: a bit that reads X or Z fails.
        for (int i = 0; i < W; i++) vector[i] = (rd_expected[slot][i] !== m_rdata[i]);
        if ($isunknown(m_rdata)) xz_reads++;
        cmp_valid[(edge_n+2)%RING] = 1'b1;
        cmp_fail[(edge_n+2)%RING] = (vector != '0);
        cmp_issue[(edge_n+2)%RING] = rd_issue[slot];
        cmp_rec[(edge_n+2)%RING] =
            record(rd_pass[slot], rd_addr[slot], vector, rd_elem[slot], rd_idx[slot], rd_bg[slot]);
      end
      rd_valid[slot] = 1'b0;
    end
    req_valid[slot] = 1'b0;
  endtask

  // The compare register's result visible at this edge; returns 1 with the record if a fail
  // enters the FIFO logic at this edge.
  task automatic check_compare(output bit entered, output logic [FREC_W-1:0] rec);
    int slot;
    int status;
    slot = edge_n % RING;
    entered = 1'b0;
    rec = '0;
    status = cmp_valid[slot] ? kill_status(cmp_issue[slot] + 1, edge_n - 1) : DEAD;
    checks++;
    if (status == CERTAIN) begin
      if (fail_valid !== cmp_fail[slot])
        fail(
            $sformatf(
            "fail_valid %b, want %b (read of edge %0d)", fail_valid, cmp_fail[slot], cmp_issue[slot]
            ));
      if (cmp_fail[slot]) begin
        entered = 1'b1;
        rec = cmp_rec[slot];
      end else begin
        credit_low++;
        credit_high++;
      end
    end else if (status == MAYBE) begin
      if (fail_valid === 1'b1) begin
        if (!cmp_fail[slot]) fail("fail_valid for a passing read that a cancel may have killed");
        entered = 1'b1;
        rec = cmp_rec[slot];
      end else if (!cmp_fail[slot]) begin
        credit_high++;
      end
    end else if (fail_valid !== 1'b0) begin
      fail("fail_valid with no read due at the compare register");
    end
    if (entered) begin
      fail_count++;
      if (fail_pass !== rec[FREC_PASS_BIT]) fail("fail_pass differs from the read's pass");
    end
    cmp_valid[slot] = 1'b0;
  endtask

  task automatic resolve_maybe_entry();
    bit alt_valid;
    if (!maybe_entry) return;
    maybe_entry = 1'b0;
    alt_valid   = (fifo_count_m - 1 != 0);
    if (fifo_valid === 1'b0 && alt_valid == 1'b0 && maybe_pos == 0) begin
      for (int i = 0; i + 1 < FIFO_DEPTH; i++) fifo_m[i] = fifo_m[i+1];
      fifo_count_m--;
      fail_count--;
      if (maybe_first && first_valid[maybe_pass] === 1'b0) first_valid_m[maybe_pass] = 1'b0;
    end
  endtask

  task automatic check_outputs(input bit entered, input logic [FREC_W-1:0] rec, input bit drop_now);
    logic [FREC_W-1:0] got;
    bit early_valid[2];
    logic [FREC_W-1:0] early_rec[2];
    resolve_maybe_entry();
    // FIFO head, as the model has it after the last edge.
    checks++;
    if (fifo_valid !== (fifo_count_m != 0))
      fail($sformatf("fifo_valid %b, the model holds %0d records", fifo_valid, fifo_count_m));
    else if (fifo_count_m != 0 && fifo_rec !== fifo_m[0])
      fail($sformatf("FIFO head %h, want %h", fifo_rec, fifo_m[0]));
    // First fails: kept with the compare register's load (visible now) or one edge later.
    for (int p = 0; p < 2; p++) begin
      early_valid[p] = first_valid_m[p];
      early_rec[p]   = first_rec_m[p];
    end
    if (entered && !early_valid[rec[FREC_PASS_BIT]]) begin
      early_valid[rec[FREC_PASS_BIT]] = 1'b1;
      early_rec[rec[FREC_PASS_BIT]]   = rec;
    end
    for (int p = 0; p < 2; p++) begin
      got = first_rec[p*FREC_W+:FREC_W];
      checks++;
      if (!((first_valid[p] === early_valid[p] && (!early_valid[p] || got === early_rec[p])) ||
            (first_valid[p] === first_valid_m[p] && (!first_valid_m[p] || got === first_rec_m[p]))))
        fail($sformatf(
             "first fail of pass %0d: valid %b rec %h, want valid %b rec %h",
             p,
             first_valid[p],
             got,
             early_valid[p],
             early_rec[p]
             ));
    end
    // Credits and drops: the collar may report an event at its edge or one edge later.
    credit_collar += credit_ret;
    drop_collar += fifo_drop;
    checks++;
    if (credit_collar < credit_low_prev || credit_collar > credit_high)
      fail($sformatf(
           "credits returned %0d, want %0d..%0d", credit_collar, credit_low_prev, credit_high));
    if (drop_collar < drop_m_prev || drop_collar > drop_m + drop_now)
      fail($sformatf("drops %0d, want %0d..%0d", drop_collar, drop_m_prev, drop_m + drop_now));
    // Repair register, unverified and the port (registered: settled two edges after a change).
    checks++;
    if (rep_reg !== rep_reg_m) fail($sformatf("rep_reg %h, want %h", rep_reg, rep_reg_m));
    if (unverified !== unverified_m)
      fail($sformatf("unverified %b, want %b", unverified, unverified_m));
    if (edge_n - rep_changed_edge >= 3) begin
      for (int r = 0; r < MEM_SPARE_ROWS; r++) begin
        if (m_rep_row_en[r] !== rep_row_en_m(
                r
            ) || (rep_row_en_m(
                r
            ) && m_rep_row[r*MEM_ROW_W+:MEM_ROW_W] !== MEM_ROW_W'(rep_row_m(
                r
            ))))
          fail($sformatf(
               "repair port row slot %0d: en %b row %0d",
               r,
               m_rep_row_en[r],
               m_rep_row[r*MEM_ROW_W+:MEM_ROW_W]
               ));
      end
      for (int c = 0; c < MEM_SPARE_IOS; c++) begin
        if (m_rep_io_en[c] !== rep_io_en_m(
                c
            ) || (rep_io_en_m(
                c
            ) && m_rep_io[c*MEM_IO_W+:MEM_IO_W] !== MEM_IO_W'(rep_io_m(
                c
            ))))
          fail($sformatf(
               "repair port IO slot %0d: en %b IO %0d",
               c,
               m_rep_io_en[c],
               m_rep_io[c*MEM_IO_W+:MEM_IO_W]
               ));
      end
      if (MEM_SPARE_ROWS == 0 && (m_rep_row_en !== '0 || m_rep_row !== '0))
        fail("tied-off row repair port not 0");
      if (MEM_SPARE_IOS == 0 && (m_rep_io_en !== '0 || m_rep_io !== '0))
        fail("tied-off IO repair port not 0");
    end
  endtask

  // busy: an op in flight or the FIFO not empty.
  task automatic check_busy();
    bit must;
    bit quiet;
    int e;
    must = (fifo_count_m != 0 && fifo_count_prev != 0);
    for (int back = 3; back <= 4 + RL; back++) begin
      e = edge_n - back;
      if (read_issued[e%RING] == e && kill_status(e + 1, edge_n - 1) == CERTAIN) must = 1'b1;
    end
    quiet = (fifo_count_m == 0 && fifo_count_prev == 0 && edge_n - last_issue_edge > RL + 7);
    checks++;
    if (must && busy !== 1'b1) fail("busy low with a read in flight or records in the FIFO");
    if (quiet && busy !== 1'b0) fail("busy high with nothing in flight and the FIFO empty");
  endtask

  // Model of the edge: the SRAM takes the m_ request, the FIFO pops and pushes, the flops load.
  task automatic update_model(input bit entered, input logic [FREC_W-1:0] rec, input bit pop,
                              input bit drop_now);
    int slot;
    int due;
    slot = edge_n % RING;
    fifo_count_prev = fifo_count_m;
    // The SRAM takes whatever is on the m_ port.
    if (m_ce === 1'b1) begin
      if (m_we === 1'b1) begin
        shadow[m_addr] = (shadow[m_addr] & ~m_wmask) | (m_wdata & m_wmask);
      end else begin
        due = (edge_n + RL) % RING;
        rd_valid[due] = 1'b1;
        rd_test[due] = test_mode_m;
        rd_known[due] = shadow_known[m_addr];
        rd_pred[due] = shadow_read(m_addr);
        rd_addr[due] = m_addr;
        if (test_mode_m) begin
          test_reads++;
          rd_expected[due] = req_word[slot];
          rd_issue[due] = req_issue[slot];
          rd_pass[due] = req_pass[slot];
          rd_elem[due] = req_elem[slot];
          rd_idx[due] = req_idx[slot];
          rd_bg[due] = req_bg[slot];
        end
      end
    end
    if (!rst_n) begin
      // Synchronous reset: every control flop but the por_n state; what was not yet returned
      // or reported is gone.
      fifo_count_m = 0;
      first_valid_m[0] = 1'b0;
      first_valid_m[1] = 1'b0;
      test_mode_m = 1'b0;
      credit_low = credit_collar;
      credit_high = credit_collar;
      drop_m = drop_collar;
    end else begin
      if (pop) begin
        if (fifo_count_m == 0) fail("bench: pop with the model's FIFO empty");
        for (int i = 0; i + 1 < FIFO_DEPTH; i++) fifo_m[i] = fifo_m[i+1];
        fifo_count_m--;
      end
      if (entered) begin
        maybe_entry = (kill_status(edge_n, edge_n) != CERTAIN);
        maybe_pos   = fifo_count_m;
        maybe_pass  = rec[FREC_PASS_BIT];
        maybe_first = !first_valid_m[rec[FREC_PASS_BIT]];
        if (!drop_now) begin
          fifo_m[fifo_count_m] = rec;
          fifo_count_m++;
        end else begin
          drop_m++;
          maybe_entry = 1'b0;
        end
        if (!first_valid_m[rec[FREC_PASS_BIT]]) begin
          first_valid_m[rec[FREC_PASS_BIT]] = 1'b1;
          first_rec_m[rec[FREC_PASS_BIT]]   = rec;
        end
      end
      if (run_start) begin  // clears the first fails and empties the FIFO
        first_valid_m[0] = 1'b0;
        first_valid_m[1] = 1'b0;
        fifo_count_m = 0;
      end
      test_mode_m = test_en;
    end
    credit_low_prev = credit_low;
    drop_m_prev = drop_m;
    if (!por_n) begin
      rep_reg_m = '0;
      unverified_m = 1'b0;
      rep_changed_edge = edge_n;
    end else if (rep_wr) begin
      rep_reg_m = rep_word;
      unverified_m = 1'b1;
      rep_changed_edge = edge_n;
    end else if (rep_verified) begin
      unverified_m = 1'b0;
    end
    // A new repair steers the system's data elsewhere: unknown until the next reload.
    if (rep_changed_edge == edge_n) for (int a = 0; a < WORDS; a++) shadow_known[a] = 1'b0;
  endtask

  // Drives the inputs of the next edge and files the issued op's request.
  task automatic apply_inputs();
    int due;
    int address;
    if (nxt_repair_off != repair_off) begin
      rep_changed_edge = edge_n;
      for (int a = 0; a < WORDS; a++) shadow_known[a] = 1'b0;
    end
    rst_n <= nxt_rst_n;
    por_n <= nxt_por_n;
    test_en <= nxt_test_en;
    repair_off <= nxt_repair_off;
    cfg_row_fast <= nxt_row_fast;
    op_valid <= nxt_op_valid;
    op_write <= nxt_op_write;
    op_data <= nxt_op_data;
    op_count <= CNT_W'(nxt_op_count);
    op_bg <= BG_W'(nxt_op_bg);
    op_elem <= ELEM_IDX_W'(nxt_op_elem);
    op_idx <= OP_IDX_W'(nxt_op_idx);
    op_pass <= nxt_op_pass;
    op_cancel <= nxt_cancel;
    run_start <= nxt_run_start;
    rep_wr <= nxt_rep_wr;
    rep_word <= nxt_rep_word;
    rep_verified <= nxt_rep_verified;
    pop_en <= chance(pop_percent);
    if (nxt_op_valid) last_issue_edge = edge_n;
    if (nxt_op_valid && nxt_op_count < WORDS && !nxt_op_write) read_issued[edge_n%RING] = edge_n;
    if (nxt_op_valid && nxt_op_count < WORDS) begin
      due = (edge_n + 3) % RING;
      address = map_count(nxt_op_count, nxt_row_fast);
      req_valid[due] = 1'b1;
      req_write[due] = nxt_op_write;
      req_addr[due] = address;
      req_word[due] = background(nxt_op_bg, address) ^ {W{nxt_op_data}};
      req_issue[due] = edge_n;
      req_pass[due] = nxt_op_pass;
      req_elem[due] = nxt_op_elem;
      req_idx[due] = nxt_op_idx;
      req_bg[due] = nxt_op_bg;
    end
    // A cancel seen by the collar at edge + 1 or, registered, at edge + 2.
    if (nxt_cancel) add_kill(edge_n + 1, edge_n + 2);
    nxt_op_valid = 1'b0;
    nxt_cancel = 1'b0;
    nxt_run_start = 1'b0;
    nxt_rep_wr = 1'b0;
    nxt_rep_verified = 1'b0;
  endtask

  // Every rising edge, in one process: the checks on what the collar shows (the state after the
  // last edge), the model of this edge, then the next inputs.
  event edge_done;

  always @(posedge clk) begin : edge_process
    bit entered;
    bit pop_now;
    bit drop_now;
    logic [FREC_W-1:0] rec;
    edge_n++;
    entered = 1'b0;
    rec = '0;
    pop_now = (fifo_pop === 1'b1);
    drop_now = 1'b0;
    if (checks_on) begin
      check_pins();
      check_compare(entered, rec);
      if (pop_now) begin
        credit_low++;
        credit_high++;
      end
      // (At a reset edge a drop may still be reported; the reset then clears the count.)
      drop_now = entered && (fifo_count_m - pop_now >= FIFO_DEPTH);
      check_outputs(entered, rec, drop_now);
      check_busy();
    end
    if (trace) begin
      $write("edge %0d: tm %b m_ce %b we %b addr %0d rdata %h | ", edge_n, test_mode_m, m_ce, m_we,
             m_addr, m_rdata);
      $display("fail %b entered %b | fifo %b/%0d pop %b drop %b credit %0d busy %b | op %b",
               fail_valid, entered, fifo_valid, fifo_count_m, pop_now, fifo_drop, credit_ret, busy,
               op_valid);
    end
    if (!rst_n) add_kill(edge_n, edge_n);
    update_model(entered, rec, pop_now, drop_now);
    apply_inputs();
    ->edge_done;
  end

  // The scenario sets the next inputs, then waits for the edge that takes them.
  task automatic cycle();
    @(edge_done);
  endtask

  // ---------------------------------------------------------------- system traffic
  // Random requests on the s_ port, changed at a random point of each cycle; out of test mode
  // the m_ port follows within the cycle (a mux only).
  bit sys_traffic_on = 1'b1;

  function automatic int unsigned sys_rand();
    sys_rng_state = xorshift(sys_rng_state);
    return sys_rng_state;
  endfunction

  initial begin : system_traffic
    logic [63:0] bits;
    s_ce = 1'b0;
    s_we = 1'b0;
    s_addr = '0;
    s_wdata = '0;
    s_wmask = '0;
    forever begin
      @(posedge clk);
      #((1 + sys_rand() % 15) * 1ns);
      bits = {sys_rand(), sys_rand()};
      s_ce = sys_traffic_on && (sys_rand() % 4 != 0);
      s_we = sys_rand() % 2;
      s_addr = MEM_ADDR_W'(sys_rand());
      s_wdata = bits[W-1:0];
      s_wmask = (sys_rand() % 2) ? '1 : W'(sys_rand());
      #1;
      if (checks_on && !test_mode_m) begin
        checks++;
        if (m_ce !== s_ce || m_we !== s_we || m_addr !== s_addr || m_wdata !== s_wdata ||
            m_wmask !== s_wmask)
          fail("mid-cycle: the m_ port does not follow the s_ port");
      end
    end
  end

  // ---------------------------------------------------------------- SRAM content and faults
  int file_count = 0;

  function automatic string bench_file(input string name);
    file_count++;
    return $sformatf("%0s/%0s_%0d.txt", workdir, name, file_count);
  endfunction

  // Reloads the SRAM: all zeros or random content, and n_faults stuck faults on main cells,
  // rows and IOs; the shadow follows. Done between runs, with no request in flight.
  task automatic reload_sram(input bit random_content, input int n_faults);
    logic [4*HEX_DIGITS+31:0] row_bits;
    logic [BL-1:0] rows[PROWS];
    string init_path;
    string fault_path;
    int fd;
    int kind;
    int r;
    int b;
    int v;
    int address;
    for (r = 0; r < PROWS; r++) begin
      row_bits = '0;
      if (random_content) for (int k = 0; k < HEX_DIGITS; k += 8) row_bits[4*k+:32] = rand32();
      rows[r] = row_bits[BL-1:0];
    end
    init_path = bench_file("init");
    fd = $fopen(init_path, "w");
    if (fd == 0) $fatal(1, "cannot write %0s", init_path);
    for (r = 0; r < PROWS; r++) begin
      row_bits = '0;
      row_bits[BL-1:0] = rows[r];
      $fwrite(fd, "%h\n", row_bits[4*HEX_DIGITS-1:0]);
    end
    $fclose(fd);
    for (address = 0; address < WORDS; address++) begin
      for (int i = 0; i < W; i++)
      shadow[address][i] = rows[address>>MEM_MUX_LOG2][i*MUX+(address&(MUX-1))];
      shadow_known[address] = 1'b1;
      stuck_mask[address]   = '0;
      stuck_value[address]  = '0;
    end
    fault_path = "";
    if (n_faults > 0) begin
      fault_path = bench_file("faults");
      fd = $fopen(fault_path, "w");
      if (fd == 0) $fatal(1, "cannot write %0s", fault_path);
      for (int f = 0; f < n_faults; f++) begin
        kind = below(10);
        v = below(2);
        if (kind < 7) begin  // a stuck cell
          address = below(WORDS);
          b = below(W);
          $fwrite(fd, "SA %0d %0d 0 0 %0d 0\n", address >> MEM_MUX_LOG2,
                  b * MUX + (address & (MUX - 1)), v);
          stuck_mask[address][b]  = 1'b1;
          stuck_value[address][b] = v;
        end else if (kind < 9) begin  // a stuck row
          r = below(ROWS);
          $fwrite(fd, "ROW %0d 0 0 0 %0d 0\n", r, v);
          for (int x = 0; x < MUX; x++) begin
            stuck_mask[r*MUX+x]  = '1;
            stuck_value[r*MUX+x] = {W{v[0]}};
          end
        end else begin  // a stuck IO
          b = below(W);
          $fwrite(fd, "IO %0d 0 0 0 %0d 0\n", b, v);
          for (address = 0; address < WORDS; address++) begin
            stuck_mask[address][b]  = 1'b1;
            stuck_value[address][b] = v;
          end
        end
      end
      $fclose(fd);
    end
    u_sram.load_files(init_path, fault_path);
  endtask

  // ---------------------------------------------------------------- the scenario
  int credits;  // the bench controller's credit counter (log mode all)
  bit log_all;
  bit run_pass;
  int run_bg;  // background of the run; -1: random per op
  int element;

  // Issues one op, or, in log mode all, stalls while the collar has no credit.
  task automatic issue(input bit write, input bit data, input int count, input int op_index);
    credits += credit_ret;
    while (log_all && credits == 0) begin
      cycle();
      credits += credit_ret;
    end
    nxt_op_valid = 1'b1;
    nxt_op_write = write;
    nxt_op_data = data;
    nxt_op_count = count;
    nxt_op_bg = (run_bg < 0) ? below(8) : run_bg;
    nxt_op_elem = element;
    nxt_op_idx = op_index;
    nxt_op_pass = run_pass;
    if (log_all && !write && count < WORDS) credits--;
    cycle();
  endtask

  task automatic idle_cycle();
    credits += credit_ret;
    cycle();
  endtask

  function automatic int rand_count();
    // mostly this SRAM's words; sometimes any count of the counter (past the size if smaller)
    if (chance(80)) return below(WORDS);
    return below(COUNTS);
  endfunction

  // Random ops: reads, writes, read after write to one address, idle cycles.
  task automatic segment_random(input int ops);
    int count;
    bit data;
    for (int n = 0; n < ops; n++) begin
      count = rand_count();
      data  = below(2);
      case (below(
          6
      ))
        0: idle_cycle();
        1, 2: begin  // read after write, next cycle
          issue(1'b1, data, count, 0);
          issue(1'b0, data, count, 1);
        end
        3: issue(1'b1, data, count, below(MAX_OPS));
        default: issue(1'b0, below(2), count, below(MAX_OPS));
      endcase
    end
  endtask

  // A March-like element over a window of counts, up or down, 1..4 ops per count.
  task automatic segment_element(input int first, input int length);
    int nops;
    bit down;
    bit write [4];
    bit data  [4];
    int count;
    nops = 1 + below(4);
    down = below(2);
    for (int j = 0; j < nops; j++) begin
      write[j] = below(2);
      data[j]  = below(2);
    end
    for (int k = 0; k < length; k++) begin
      count = down ? first + length - 1 - k : first + k;
      count = count % COUNTS;
      for (int j = 0; j < nops; j++) issue(write[j], data[j], count, j);
    end
    element = (element + 1) % (1 << ELEM_IDX_W);
  endtask

  // Write a window of counts with data d, then read it back: passing reads unless the SRAM is
  // faulty.
  task automatic segment_write_read(input int first, input int length);
    bit data;
    int count;
    int bg;
    data = below(2);
    bg   = run_bg;
    if (run_bg < 0) run_bg = below(8);
    for (int k = 0; k < length; k++) issue(1'b1, data, (first + k) % COUNTS, 0);
    element = (element + 1) % (1 << ELEM_IDX_W);
    for (int k = 0; k < length; k++) issue(1'b0, data, (first + k) % COUNTS, 0);
    element = (element + 1) % (1 << ELEM_IDX_W);
    run_bg  = bg;
  endtask

  task automatic drain();
    int limit;
    pop_percent = 100;
    limit = 0;
    while ((fifo_count_m != 0 || edge_n - last_issue_edge <= RL + 8) && limit < 200) begin
      idle_cycle();
      limit++;
    end
    if (limit >= 200) fail("the FIFO did not drain");
  endtask

  // Checks of a run's end: nothing left, first fails and credits as the model has them.
  task automatic end_of_run(input bit exact_credits, input bit all_returned);
    repeat (3) idle_cycle();
    checks++;
    if (busy !== 1'b0 || fifo_valid !== 1'b0) fail("collar busy after the drain");
    if (exact_credits) begin
      checks++;
      if (credit_collar != credit_low || credit_low != credit_high)
        fail($sformatf("credits returned %0d, the model %0d", credit_collar, credit_low));
    end
    if (all_returned) begin
      checks++;
      if (drop_m == 0 && credit_collar != test_reads)
        fail($sformatf("credits returned %0d for %0d reads performed", credit_collar, test_reads));
    end
    if (log_all && all_returned) begin
      checks++;
      if (drop_collar != 0) fail("a record was dropped in log mode all");
      if (credits != FIFO_DEPTH) fail($sformatf("controller credits %0d at the end", credits));
    end
  endtask

  // A valid repair word of this geometry (slots past its spares 0, no two on one row or IO).
  function automatic logic [RWORD_W-1:0] random_repair_word();
    logic [RWORD_W-1:0] word;
    int rows_used[2];
    int ios_used[2];
    int value;
    word = '0;
    word[RW_APPLY_BIT] = below(4) != 0;
    rows_used[0] = -1;
    rows_used[1] = -1;
    ios_used[0] = -1;
    ios_used[1] = -1;
    // A slot within the spare counts keeps its row or IO, enabled or not.
    for (int r = 0; r < MEM_SPARE_ROWS; r++) begin
      value = below(ROWS);
      word[RW_ROWS_LSB+r*RW_ROW_SLOT_W+RW_SLOT_VALUE_LSB+:ROW_W] = ROW_W'(value);
      if (below(3) != 0 && value != rows_used[0]) begin
        rows_used[r] = value;
        word[RW_ROWS_LSB+r*RW_ROW_SLOT_W+RW_SLOT_EN_BIT] = 1'b1;
      end
    end
    for (int c = 0; c < MEM_SPARE_IOS; c++) begin
      value = below(W);
      word[RW_IOS_LSB+c*RW_IO_SLOT_W+RW_SLOT_VALUE_LSB+:IO_W] = IO_W'(value);
      if (below(3) != 0 && value != ios_used[0]) begin
        ios_used[c] = value;
        word[RW_IOS_LSB+c*RW_IO_SLOT_W+RW_SLOT_EN_BIT] = 1'b1;
      end
    end
    return word;
  endfunction

  task automatic reset_counts();
    credit_low = 0;
    credit_high = 0;
    credit_low_prev = 0;
    credit_collar = 0;
    drop_m = 0;
    drop_m_prev = 0;
    drop_collar = 0;
    test_reads = 0;
    fail_count = 0;
  endtask

  // One run: setup between runs, RUN, test mode, ops, an optional cancel or reset, the drain.
  int total_fails = 0;
  int total_drops = 0;
  int total_reads = 0;
  int total_cancels = 0;
  int total_left = 0;  // runs that left records for the next RUN to empty
  int total_resets = 0;

  bit run_setup_skip = 1'b0;

  task automatic run_one(input int run);
    int kind;
    int ops;
    int faults;
    bit stop_cancel;
    bit stop_reset;
    bit leave_records;
    int run_pop;
    bit repair_on;
    int stop_at;
    int first;
    // Between runs: the repair register, the repair port switch, the content.
`ifdef ALB_FOUR_STATE
    if (run == 0) begin  // reads the model's unknown content, so no steering change before it
      run_setup_skip = 1'b1;
    end
`endif
    if (!run_setup_skip && chance(40)) begin
      nxt_rep_wr   = 1'b1;
      nxt_rep_word = random_repair_word();
      idle_cycle();
    end
    if (chance(15)) begin  // with a write in the same cycle, the write wins
      nxt_rep_verified = 1'b1;
      if (chance(30)) begin
        nxt_rep_wr   = 1'b1;
        nxt_rep_word = random_repair_word();
      end
      idle_cycle();
    end
    if (!run_setup_skip && chance(
            5
        )) begin  // power-on reset, with the warm reset the chip gives with it
      nxt_por_n = 1'b0;
      nxt_rst_n = 1'b0;
      idle_cycle();
      nxt_por_n = 1'b1;
      nxt_rst_n = 1'b1;
    end
    if (!run_setup_skip) nxt_repair_off = chance(30);
    run_setup_skip = 1'b0;
    nxt_row_fast   = below(2);
    repeat (3) idle_cycle();
    repair_on = (rep_reg_m[RW_APPLY_BIT] && !repair_off);
    faults = (!repair_on && chance(60)) ? 1 + below(4) : 0;
`ifdef ALB_FOUR_STATE
    // The first run reads the model's unknown content, the second an X and Z address.
    if (run != 0) begin
      xz_address = (run == 1) ? below(WORDS) : -1;
      u_sram.xz_addr = xz_address;
      reload_sram(!repair_on, faults);
    end
`else
    reload_sram(!repair_on, faults);
`endif
    u_sram.strict_rdata = chance(50);
    // The run.
    log_all = below(2);
    credits = FIFO_DEPTH;
    run_pass = below(2);
    run_bg = chance(50) ? -1 : below(8);
    element = 0;
    run_pop = chance(50) ? 100 : (chance(50) ? 50 : 10);
    kind = run % 6;
    stop_cancel = (kind == 4);
    stop_reset = (kind == 5);
    if (stop_cancel) run_pop = 100;  // a maybe-killed fail is then seen at the FIFO head
    reset_counts();
    nxt_run_start = 1'b1;
    idle_cycle();
    pop_percent = run_pop;  // (no pop at the RUN edge, which may empty the FIFO)
    nxt_test_en = 1'b1;
    repeat (2) idle_cycle();
    ops = 100 + below(400);
    stop_at = (stop_cancel || stop_reset) ? 20 + below(ops - 20) : ops + 1;
    if (kind == 3) begin  // a full element over the counter
      segment_element(0, COUNTS);
    end
    for (int n = 0; n < ops && n < stop_at; n += 16) begin
      case (below(
          3
      ))
        0: segment_random(16);
        1: segment_element(rand_count(), 4 + below(12));
        default: segment_write_read(rand_count(), 4 + below(12));
      endcase
    end
    if (stop_cancel) begin
      total_cancels++;
      nxt_cancel = 1'b1;
      idle_cycle();
      repeat (below(4)) idle_cycle();
      nxt_test_en = 1'b0;
    end else if (stop_reset) begin
      total_resets++;
      nxt_rst_n   = 1'b0;
      nxt_test_en = 1'b0;
      idle_cycle();
      repeat (below(3)) idle_cycle();
      nxt_rst_n = 1'b1;
    end
    leave_records = (kind == 2 && (run / 6) % 2 == 0);
    if (leave_records) begin
      // Records left in the FIFO: the next RUN empties it.
      pop_percent = 0;
      while (edge_n - last_issue_edge <= RL + 8) idle_cycle();
      if (fifo_count_m != 0) total_left++;
      nxt_test_en = 1'b0;
      repeat (3) idle_cycle();
    end else begin
      drain();
      nxt_test_en = 1'b0;
      end_of_run(!stop_cancel, !stop_cancel && !stop_reset);
    end
    pop_percent = leave_records ? 0 : 100;
    total_fails += fail_count;
    total_drops += drop_m;
    total_reads += test_reads;
    // Out of test mode for a while: the system's traffic again.
    repeat (10 + below(20)) idle_cycle();
  endtask

  initial begin : run
    int runs;
    runs = 24;
    if (!$value$plusargs("workdir=%s", workdir)) $fatal(1, "+workdir=<dir> is required");
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("runs=%d", runs));
    trace = $test$plusargs("trace");
    rng_state = 32'h9E37_79B9 ^ seed;
    sys_rng_state = 32'h7F4A_7C15 ^ (seed * 3);
    for (int i = 0; i < RING; i++) begin
      req_valid[i] = 1'b0;
      rd_valid[i]  = 1'b0;
      cmp_valid[i] = 1'b0;
    end
    for (int k = 0; k < KILLS; k++) begin
      kill_lo[k] = -100;
      kill_hi[k] = -100;
    end
    first_valid_m[0] = 1'b0;
    first_valid_m[1] = 1'b0;
    for (int i = 0; i < RING; i++) read_issued[i] = -1000;
    // The shadow starts as the model does: unknown content, known to be unknown where the
    // simulator has four states; not known at all where it has two.
    for (int a = 0; a < WORDS; a++) begin
      shadow[a] = 'x;
      stuck_mask[a] = '0;
      stuck_value[a] = '0;
`ifdef ALB_FOUR_STATE
      shadow_known[a] = 1'b1;
`else
      shadow_known[a] = 1'b0;
`endif
    end
    // Power-up: both resets for a few cycles, then the checks start.
    rst_n = 1'b0;
    por_n = 1'b0;
    test_en = 1'b0;
    repair_off = 1'b0;
    cfg_row_fast = 1'b0;
    op_valid = 1'b0;
    op_write = 1'b0;
    op_data = 1'b0;
    op_count = '0;
    op_bg = '0;
    op_elem = '0;
    op_idx = '0;
    op_pass = 1'b0;
    op_cancel = 1'b0;
    run_start = 1'b0;
    rep_wr = 1'b0;
    rep_word = '0;
    rep_verified = 1'b0;
    pop_en = 1'b1;
    nxt_rst_n = 1'b0;
    nxt_por_n = 1'b0;
    nxt_rep_word = '0;
    repeat (3) cycle();
    nxt_rst_n = 1'b1;
    nxt_por_n = 1'b1;
    cycle();
    rep_changed_edge = edge_n;
    checks_on = 1'b1;
    repeat (20) idle_cycle();
    for (int r = 0; r < runs; r++) run_one(r);
    repeat (10) idle_cycle();
    $write("collar %0s: %0d runs, %0d test reads, %0d fails, %0d dropped, ", GEOMETRY, runs,
           total_reads, total_fails, total_drops);
    $display("%0d cancels, %0d resets, %0d X/Z reads, %0d left for the next RUN", total_cancels,
             total_resets, xz_reads, total_left);
    if (errors != 0 || checks == 0)
      $fatal(
          1,
          "FAIL tb_alb_mbist_collar %0s seed=%0d: %0d errors in %0d checks",
          GEOMETRY,
          seed,
          errors,
          checks
      );
    $display("PASS tb_alb_mbist_collar %0s seed=%0d checks=%0d", GEOMETRY, seed, checks);
    $finish;
  end

endmodule
