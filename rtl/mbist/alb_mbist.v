// Alphecca-MBIST top: memory BIST controller with repair registers behind an IEEE 1149.1 TAP, a
// collar per SRAM. Wiring only. SRAM n's ports sit in the flat vectors at that SRAM's own widths.

module alb_mbist #(
    parameter integer NUM_MEMS = 4,
    parameter integer ADDR_W = 12,
    parameter integer DATA_W = 32,
    parameter integer ROW_W = 9,
    parameter integer SPARE_ROWS_MAX = 2,
    parameter integer SPARE_IOS_MAX = 1,
    parameter integer USER_ELEMENTS = 16,
    parameter integer FAIL_LOG_DEPTH = 16,
    parameter [31:0] IDCODE = 32'h1A1B_1001,
    // Per-SRAM geometry, one GEOM_W-bit field per SRAM, SRAM n at [8n+7:8n].
    parameter [8*NUM_MEMS-1:0] MEM_ADDR_W = {8'd8, 8'd10, 8'd12, 8'd12},
    parameter [8*NUM_MEMS-1:0] MEM_DATA_W = {8'd16, 8'd32, 8'd32, 8'd32},
    parameter [8*NUM_MEMS-1:0] MEM_MUX_LOG2 = {8'd2, 8'd2, 8'd3, 8'd3},
    parameter [8*NUM_MEMS-1:0] MEM_SPARE_ROWS = {8'd0, 8'd1, 8'd2, 8'd2},
    parameter [8*NUM_MEMS-1:0] MEM_SPARE_IOS = {8'd0, 8'd1, 8'd1, 8'd1},
    parameter [8*NUM_MEMS-1:0] MEM_READ_LAT = {8'd1, 8'd1, 8'd2, 8'd1}
) (
    clk,
    rst_n,
    por_n,
    tck,
    tms,
    tdi,
    trst_n,
    tdo,
    tdo_en,
    mbist_active,
    bisr_start,
    bisr_done,
    bisr_pass,
    s_fuse_valid,
    s_fuse_ready,
    s_fuse_data,
    fuse_err,
    s_ce,
    s_we,
    s_addr,
    s_wdata,
    s_wmask,
    s_rdata,
    m_ce,
    m_we,
    m_addr,
    m_wdata,
    m_wmask,
    m_rdata,
    m_rep_row_en,
    m_rep_row,
    m_rep_io_en,
    m_rep_io
);

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  // ---------------------------------------------------------------- geometry fields and offsets
  function integer geom;  // field n of a geometry vector
    input [8*NUM_MEMS-1:0] vec;
    input integer n;
    begin
      geom = 0;
      geom[7:0] = vec[8*n+:8];
    end
  endfunction

  function integer row_bits;  // SRAM n's row address bits
    input integer n;
    begin
      row_bits = geom(MEM_ADDR_W, n) - geom(MEM_MUX_LOG2, n);
    end
  endfunction

  function integer io_bits;  // SRAM n's IO index bits
    input integer n;
    begin
      io_bits = (geom(MEM_DATA_W, n) > 1) ? $clog2(geom(MEM_DATA_W, n)) : 1;
    end
  endfunction

  // Offset of SRAM n in a flat port vector: the sum of the widths of SRAMs below it.
  localparam integer F_ADDR = 0;
  localparam integer F_DATA = 1;
  localparam integer F_ROW_EN = 2;
  localparam integer F_ROW = 3;
  localparam integer F_IO_EN = 4;
  localparam integer F_IO = 5;

  function integer port_w;
    input integer field;
    input integer n;
    begin
      case (field)
        F_ADDR: port_w = geom(MEM_ADDR_W, n);
        F_DATA: port_w = geom(MEM_DATA_W, n);
        F_ROW_EN: port_w = geom(MEM_SPARE_ROWS, n);
        F_ROW: port_w = geom(MEM_SPARE_ROWS, n) * row_bits(n);
        F_IO_EN: port_w = geom(MEM_SPARE_IOS, n);
        default: port_w = geom(MEM_SPARE_IOS, n) * io_bits(n);
      endcase
    end
  endfunction

  function integer port_ofs;
    input integer field;
    input integer n;
    integer k;
    begin
      port_ofs = 0;
      for (k = 0; k < n; k = k + 1) begin
        port_ofs = port_ofs + port_w(field, k);
      end
    end
  endfunction

  function integer at_least_one;  // a flat vector of no bits still has one (tied off)
    input integer w;
    begin
      at_least_one = (w > 0) ? w : 1;
    end
  endfunction

  function integer max2;
    input integer a;
    input integer b;
    begin
      max2 = (a > b) ? a : b;
    end
  endfunction

  localparam integer ALL_ADDR_W = port_ofs(F_ADDR, NUM_MEMS);
  localparam integer ALL_DATA_W = port_ofs(F_DATA, NUM_MEMS);
  localparam integer ALL_ROW_EN_W = at_least_one(port_ofs(F_ROW_EN, NUM_MEMS));
  localparam integer ALL_ROW_W = at_least_one(port_ofs(F_ROW, NUM_MEMS));
  localparam integer ALL_IO_EN_W = at_least_one(port_ofs(F_IO_EN, NUM_MEMS));
  localparam integer ALL_IO_W = at_least_one(port_ofs(F_IO, NUM_MEMS));
  localparam integer FUSE_W = MEM_IDX_W + RWORD_W;  // SRAM index, then the repair word

  // ---------------------------------------------------------------- JTAG register lengths
  localparam integer CONFIG_DR_LEN = max2(CFG_LEN, RESULT_W);
  localparam integer ALGO_DR_LEN = max2(ALG_LEN, RESULT_W);
  localparam integer CONTROL_DR_LEN = max2(CTL_LEN, RESULT_W);
  localparam integer DIAG_DR_LEN = max2(DIAG_LEN, DIAG_UPD_LEN);
  localparam integer REPAIR_DR_LEN = max2(REP_LEN, REP_UPD_LEN);
  localparam integer WRITE_LEN_MAX = max2(
      max2(CONFIG_DR_LEN, ALGO_DR_LEN), max2(CONTROL_DR_LEN, REPAIR_DR_LEN)
  );
  localparam integer READ_LEN_MAX = max2(max2(STAT_LEN, DIAG_DR_LEN), IDCODE_LEN);
  localparam integer DR_W = max2(WRITE_LEN_MAX, READ_LEN_MAX);  // the longest register
  localparam integer LEN_W = $clog2(DR_W + 1);
  localparam integer USER_LEN_W = USER_IDX_W + 1;

  // ---------------------------------------------------------------- elaboration checks
  genvar i;
  generate
    if (CFG_LEN > PAYLOAD_W || ALG_LEN > PAYLOAD_W || CTL_LEN > PAYLOAD_W ||
        DIAG_UPD_LEN > PAYLOAD_W || REP_UPD_LEN > PAYLOAD_W) begin : g_bad_payload
      initial $error("alb_mbist: PAYLOAD_W must be the longest written register");
    end
    if (NUM_MEMS < 1 || NUM_MEMS > 16) begin : g_bad_mems
      initial $error("alb_mbist: NUM_MEMS must be 1..16 (DIAG first-fail items 2n + p)");
    end
    if (FAIL_LOG_DEPTH < 2 || FAIL_LOG_DEPTH > 32) begin : g_bad_log_depth
      initial $error("alb_mbist: FAIL_LOG_DEPTH must be 2..32 (DIAG log items 0..31)");
    end
    if (USER_ELEMENTS < 1 || USER_ELEMENTS > 16) begin : g_bad_user
      initial $error("alb_mbist: USER_ELEMENTS must be 1..16 (element index field)");
    end
    if (SPARE_ROWS_MAX < 1 || SPARE_ROWS_MAX > 2 || SPARE_IOS_MAX < 1 || SPARE_IOS_MAX > 2)
    begin : g_bad_spare_max
      initial $error("alb_mbist: SPARE_ROWS_MAX and SPARE_IOS_MAX must be 1..2");
    end
    for (i = 0; i < NUM_MEMS; i = i + 1) begin : g_geom_check
      localparam integer MEM_A = geom(MEM_ADDR_W, i);
      localparam integer MEM_D = geom(MEM_DATA_W, i);
      localparam integer MEM_M = geom(MEM_MUX_LOG2, i);
      localparam integer MEM_R = geom(MEM_SPARE_ROWS, i);
      localparam integer MEM_C = geom(MEM_SPARE_IOS, i);
      localparam integer MEM_L = geom(MEM_READ_LAT, i);
      if (MEM_A > ADDR_W || MEM_D > DATA_W || MEM_A - MEM_M > ROW_W || MEM_R > SPARE_ROWS_MAX ||
          MEM_C > SPARE_IOS_MAX) begin : g_past_max
        initial $error("alb_mbist: an SRAM's geometry exceeds the configuration maxima");
      end
      if (MEM_D < 1 || MEM_A < 1 || MEM_M >= MEM_A) begin : g_bad_shape
        initial $error("alb_mbist: an SRAM needs a width, an address and at least two rows");
      end
      if (MEM_L < 1 || MEM_L > 2) begin : g_bad_lat
        initial $error("alb_mbist: an SRAM's read latency must be 1 or 2");
      end
    end
  endgenerate

  // ---------------------------------------------------------------- ports
  input wire clk;
  input wire rst_n;
  input wire por_n;
  input wire tck;
  input wire tms;
  input wire tdi;
  input wire trst_n;
  output wire tdo;
  output wire tdo_en;
  output wire mbist_active;
  /* verilator lint_off UNUSEDSIGNAL */  // power-up self-repair and the fuse port: not built yet
  input wire bisr_start;
  input wire s_fuse_valid;
  input wire [FUSE_W-1:0] s_fuse_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire bisr_done;
  output wire bisr_pass;
  output wire s_fuse_ready;
  output wire fuse_err;
  input wire [NUM_MEMS-1:0] s_ce;
  input wire [NUM_MEMS-1:0] s_we;
  input wire [ALL_ADDR_W-1:0] s_addr;
  input wire [ALL_DATA_W-1:0] s_wdata;
  input wire [ALL_DATA_W-1:0] s_wmask;
  output wire [ALL_DATA_W-1:0] s_rdata;
  output wire [NUM_MEMS-1:0] m_ce;
  output wire [NUM_MEMS-1:0] m_we;
  output wire [ALL_ADDR_W-1:0] m_addr;
  output wire [ALL_DATA_W-1:0] m_wdata;
  output wire [ALL_DATA_W-1:0] m_wmask;
  input wire [ALL_DATA_W-1:0] m_rdata;
  output wire [ALL_ROW_EN_W-1:0] m_rep_row_en;
  output wire [ALL_ROW_W-1:0] m_rep_row;
  output wire [ALL_IO_EN_W-1:0] m_rep_io_en;
  output wire [ALL_IO_W-1:0] m_rep_io;

  // Not built yet: no self-repair run and no fuse word is ever taken (ready low).
  assign bisr_done = 1'b0;
  assign bisr_pass = 1'b0;
  assign s_fuse_ready = 1'b0;
  assign fuse_err = 1'b0;

  // ---------------------------------------------------------------- TCK domain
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
  wire busy;
  wire [STATUS_WORD_W-1:0] tck_status_word;
  wire [PROGRESS_W-1:0] tck_progress;

  // ---------------------------------------------------------------- crossing, clk side
  wire [NUM_TGT-1:0] wr_strobe;
  wire [PAYLOAD_W-1:0] wr_payload;
  wire wr_lost_write;
  wire tap_reset;
  wire [STATUS_WORD_W-1:0] status_word;
  wire status_run;

  // ---------------------------------------------------------------- controller and algorithm store
  wire [ALGO_W-1:0] cfg_algo;
  wire [NUM_MEMS-1:0] cfg_mem_en;
  wire [BG_W-1:0] cfg_bg;
  wire cfg_bg_set;
  wire cfg_row_fast;
  wire [PAUSE_W-1:0] cfg_pause;
  wire [MODE_W-1:0] cfg_mode;
  wire cfg_log_all;
  wire cfg_applied;
  wire [ERR_W-1:0] check_code;
  wire [STATE_W-1:0] state;
  wire run_active;
  wire pass;
  wire run_start;
  wire check_fail;
  wire run_done;
  wire run_abort;
  wire [PROGRESS_W-1:0] progress;
  wire [ELEM_IDX_W-1:0] elem_idx;
  wire [ELEM_W-1:0] cur_elem;
  wire cur_last;
  wire [ELEM_W-1:0] next_elem;
  wire [ELEM_IDX_W-1:0] next_idx;
  wire next_last;
  wire [USER_LEN_W-1:0] user_len;
  wire user_bad;
  wire op_valid;
  wire op_write;
  wire op_data;
  wire [CNT_W-1:0] op_count;
  wire [BG_W-1:0] op_bg;
  wire [ELEM_IDX_W-1:0] op_elem;
  wire [OP_IDX_W-1:0] op_idx;
  wire op_pass;
  wire op_cancel;
  wire [NUM_MEMS-1:0] test_en;
  wire [NUM_MEMS-1:0] repair_off;

  // ---------------------------------------------------------------- collars and diagnosis
  wire [2*NUM_MEMS-1:0] credit_ret;
  wire [NUM_MEMS-1:0] collar_busy;
  wire log_busy;
  wire [NUM_MEMS-1:0] fail_valid;
  wire [NUM_MEMS-1:0] fail_pass;
  wire [NUM_MEMS-1:0] fifo_drop;
  wire [NUM_MEMS-1:0] fifo_valid;
  wire [NUM_MEMS*FREC_W-1:0] fifo_rec;
  wire [NUM_MEMS-1:0] fifo_pop;
  wire [2*NUM_MEMS-1:0] first_valid;
  wire [2*NUM_MEMS*FREC_W-1:0] first_rec;
  wire [NUM_MEMS-1:0] rep_wr;
  wire [RWORD_W-1:0] rep_word;
  wire [NUM_MEMS*RWORD_W-1:0] rep_reg;
  wire [NUM_MEMS-1:0] unverified;

  alb_tap #(
      .DR_W(DR_W),
      .TGT_W(TGT_W),
      .PAYLOAD_W(PAYLOAD_W),
      .IDCODE(IDCODE)
  ) u_tap (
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

  alb_mbist_regmap #(
      .NUM_MEMS(NUM_MEMS),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ROW_W(ROW_W),
      .SPARE_ROWS_MAX(SPARE_ROWS_MAX),
      .SPARE_IOS_MAX(SPARE_IOS_MAX),
      .USER_ELEMENTS(USER_ELEMENTS),
      .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH),
      .DR_W(DR_W)
  ) u_regmap (
      .ir(ir),
      .result(result),
      .tck_status_word(tck_status_word),
      .tck_progress(tck_progress),
      .map_hit(map_hit),
      .map_len(map_len),
      .map_writable(map_writable),
      .map_lost_on_drop(map_lost_on_drop),
      .map_clears_lost(map_clears_lost),
      .map_target(map_target),
      .map_capture(map_capture)
  );

  alb_xing #(
      .TGT_W(TGT_W),
      .NUM_TGT(NUM_TGT),
      .PAYLOAD_W(PAYLOAD_W),
      .STATUS_W(STATUS_WORD_W),
      .PROGRESS_W(PROGRESS_W)
  ) u_xing (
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
      .progress(progress)
  );

  alb_mbist_seq #(
      .NUM_MEMS(NUM_MEMS),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ROW_W(ROW_W),
      .SPARE_ROWS_MAX(SPARE_ROWS_MAX),
      .SPARE_IOS_MAX(SPARE_IOS_MAX),
      .USER_ELEMENTS(USER_ELEMENTS),
      .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH),
      .MEM_ADDR_W(MEM_ADDR_W),
      .MEM_DATA_W(MEM_DATA_W)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .wr_config(wr_strobe[TGT_CONFIG]),
      .wr_control(wr_strobe[TGT_CONTROL]),
      .wr_payload(wr_payload),
      .cfg_algo(cfg_algo),
      .cfg_mem_en(cfg_mem_en),
      .cfg_bg(cfg_bg),
      .cfg_bg_set(cfg_bg_set),
      .cfg_row_fast(cfg_row_fast),
      .cfg_pause(cfg_pause),
      .cfg_mode(cfg_mode),
      .cfg_log_all(cfg_log_all),
      .cfg_applied(cfg_applied),
      .check_code(check_code),
      .state(state),
      .run_active(run_active),
      .pass(pass),
      .run_start(run_start),
      .check_fail(check_fail),
      .run_done(run_done),
      .run_abort(run_abort),
      .progress(progress),
      .elem_idx(elem_idx),
      .cur_elem(cur_elem),
      .cur_last(cur_last),
      .next_elem(next_elem),
      .next_idx(next_idx),
      .next_last(next_last),
      .op_valid(op_valid),
      .op_write(op_write),
      .op_data(op_data),
      .op_count(op_count),
      .op_bg(op_bg),
      .op_elem(op_elem),
      .op_idx(op_idx),
      .op_pass(op_pass),
      .op_cancel(op_cancel),
      .test_en(test_en),
      .repair_off(repair_off),
      .mbist_active(mbist_active),
      .credit_ret(credit_ret),
      .collar_busy(collar_busy),
      .log_busy(log_busy)
  );

  alb_mbist_algo #(
      .NUM_MEMS(NUM_MEMS),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ROW_W(ROW_W),
      .SPARE_ROWS_MAX(SPARE_ROWS_MAX),
      .SPARE_IOS_MAX(SPARE_IOS_MAX),
      .USER_ELEMENTS(USER_ELEMENTS),
      .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH)
  ) u_algo (
      .clk(clk),
      .rst_n(rst_n),
      .wr_algo(wr_strobe[TGT_ALGO]),
      .wr_payload(wr_payload),
      .cfg_applied(cfg_applied),
      .run_active(run_active),
      .run_algo(cfg_algo),
      .run_pause(cfg_pause),
      .elem_idx(elem_idx),
      .cur_elem(cur_elem),
      .cur_last(cur_last),
      .next_elem(next_elem),
      .next_idx(next_idx),
      .next_last(next_last),
      .user_len(user_len),
      .user_bad(user_bad)
  );

  generate
    for (i = 0; i < NUM_MEMS; i = i + 1) begin : g_collar
      localparam integer A_OFS = port_ofs(F_ADDR, i);
      localparam integer A_W = port_w(F_ADDR, i);
      localparam integer D_OFS = port_ofs(F_DATA, i);
      localparam integer D_W = port_w(F_DATA, i);
      localparam integer R_NUM = geom(MEM_SPARE_ROWS, i);
      localparam integer C_NUM = geom(MEM_SPARE_IOS, i);
      localparam integer RE_OFS = port_ofs(F_ROW_EN, i);
      localparam integer RR_OFS = port_ofs(F_ROW, i);
      localparam integer CE_OFS = port_ofs(F_IO_EN, i);
      localparam integer CC_OFS = port_ofs(F_IO, i);
      localparam integer RE_W = at_least_one(port_w(F_ROW_EN, i));
      localparam integer RR_W = at_least_one(port_w(F_ROW, i));
      localparam integer CE_W = at_least_one(port_w(F_IO_EN, i));
      localparam integer CC_W = at_least_one(port_w(F_IO, i));

      // The collar's repair ports: one tied-off bit when it has no spare of that kind.
      wire [RE_W-1:0] rep_row_en;
      wire [RR_W-1:0] rep_row;
      wire [CE_W-1:0] rep_io_en;
      wire [CC_W-1:0] rep_io;

      alb_mbist_collar #(
          .NUM_MEMS(NUM_MEMS),
          .ADDR_W(ADDR_W),
          .DATA_W(DATA_W),
          .ROW_W(ROW_W),
          .SPARE_ROWS_MAX(SPARE_ROWS_MAX),
          .SPARE_IOS_MAX(SPARE_IOS_MAX),
          .USER_ELEMENTS(USER_ELEMENTS),
          .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH),
          .MEM_ADDR_W(geom(MEM_ADDR_W, i)),
          .MEM_DATA_W(geom(MEM_DATA_W, i)),
          .MEM_MUX_LOG2(geom(MEM_MUX_LOG2, i)),
          .MEM_SPARE_ROWS(R_NUM),
          .MEM_SPARE_IOS(C_NUM),
          .MEM_READ_LAT(geom(MEM_READ_LAT, i))
      ) u_collar (
          .clk(clk),
          .rst_n(rst_n),
          .por_n(por_n),
          .s_ce(s_ce[i]),
          .s_we(s_we[i]),
          .s_addr(s_addr[A_OFS+:A_W]),
          .s_wdata(s_wdata[D_OFS+:D_W]),
          .s_wmask(s_wmask[D_OFS+:D_W]),
          .s_rdata(s_rdata[D_OFS+:D_W]),
          .m_ce(m_ce[i]),
          .m_we(m_we[i]),
          .m_addr(m_addr[A_OFS+:A_W]),
          .m_wdata(m_wdata[D_OFS+:D_W]),
          .m_wmask(m_wmask[D_OFS+:D_W]),
          .m_rdata(m_rdata[D_OFS+:D_W]),
          .m_rep_row_en(rep_row_en),
          .m_rep_row(rep_row),
          .m_rep_io_en(rep_io_en),
          .m_rep_io(rep_io),
          .test_en(test_en[i]),
          .repair_off(repair_off[i]),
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
          .credit_ret(credit_ret[2*i+:2]),
          .busy(collar_busy[i]),
          .fail_valid(fail_valid[i]),
          .fail_pass(fail_pass[i]),
          .fifo_drop(fifo_drop[i]),
          .fifo_valid(fifo_valid[i]),
          .fifo_rec(fifo_rec[i*FREC_W+:FREC_W]),
          .fifo_pop(fifo_pop[i]),
          .first_valid(first_valid[2*i+:2]),
          .first_rec(first_rec[2*i*FREC_W+:2*FREC_W]),
          .rep_wr(rep_wr[i]),
          .rep_word(rep_word),
          .rep_verified(1'b0),  // VERIFY mode: not built yet
          .rep_reg(rep_reg[i*RWORD_W+:RWORD_W]),
          .unverified(unverified[i]),
          .run_start(run_start)
      );

      // Repair ports into the flat vectors; an SRAM without spares has none (its tie-off unused).
      if (R_NUM > 0) begin : g_rows
        assign m_rep_row_en[RE_OFS+:R_NUM] = rep_row_en;
        assign m_rep_row[RR_OFS+:RR_W] = rep_row;
      end else begin : g_no_rows
        /* verilator lint_off UNUSEDSIGNAL */
        wire rows_tied_off = |{rep_row_en, rep_row};
        /* verilator lint_on UNUSEDSIGNAL */
      end
      if (C_NUM > 0) begin : g_ios
        assign m_rep_io_en[CE_OFS+:C_NUM] = rep_io_en;
        assign m_rep_io[CC_OFS+:CC_W] = rep_io;
      end else begin : g_no_ios
        /* verilator lint_off UNUSEDSIGNAL */
        wire ios_tied_off = |{rep_io_en, rep_io};
        /* verilator lint_on UNUSEDSIGNAL */
      end
    end

    // A configuration with no spare of a kind still has one port bit, tied off.
    if (port_ofs(F_ROW_EN, NUM_MEMS) == 0) begin : g_no_rows_at_all
      assign m_rep_row_en = 1'b0;
      assign m_rep_row = 1'b0;
    end
    if (port_ofs(F_IO_EN, NUM_MEMS) == 0) begin : g_no_ios_at_all
      assign m_rep_io_en = 1'b0;
      assign m_rep_io = 1'b0;
    end
  endgenerate

  alb_mbist_diag #(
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
      .MEM_SPARE_IOS(MEM_SPARE_IOS)
  ) u_diag (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_algo(cfg_algo),
      .cfg_mem_en(cfg_mem_en),
      .cfg_bg(cfg_bg),
      .cfg_bg_set(cfg_bg_set),
      .cfg_pause(cfg_pause),
      .cfg_mode(cfg_mode),
      .cfg_log_all(cfg_log_all),
      .cfg_applied(cfg_applied),
      .user_len(user_len),
      .user_bad(user_bad),
      .check_code(check_code),
      .state(state),
      .pass(pass),
      .run_start(run_start),
      .check_fail(check_fail),
      .run_done(run_done),
      .run_abort(run_abort),
      .run_source(SOURCE_TAP),  // every run starts over the TAP until self-repair is built
      .wr_strobe(wr_strobe),
      .wr_payload(wr_payload),
      .wr_lost_write(wr_lost_write),
      .tap_reset(tap_reset),
      .fail_valid(fail_valid),
      .fail_pass(fail_pass),
      .fifo_drop(fifo_drop),
      .fifo_valid(fifo_valid),
      .fifo_rec(fifo_rec),
      .fifo_pop(fifo_pop),
      .first_valid(first_valid),
      .first_rec(first_rec),
      .rep_reg(rep_reg),
      .unverified(unverified),
      .rep_wr(rep_wr),
      .rep_word(rep_word),
      .fuse_err(1'b0),  // fuse port: not built yet
      .log_busy(log_busy),
      .status_word(status_word),
      .status_run(status_run)
  );

endmodule
