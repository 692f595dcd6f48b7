// REPAIR register path of alb_mbist_diag: SRAM selection, the written word's check against that
// SRAM's geometry, the write to its collar, and the selected register for the status word.

module alb_mbist_diag_repair #(
    parameter integer NUM_MEMS = 4,
    parameter integer ADDR_W = 12,
    parameter integer DATA_W = 32,
    parameter integer ROW_W = 9,
    parameter integer SPARE_ROWS_MAX = 2,
    parameter integer SPARE_IOS_MAX = 1,
    /* verilator lint_off UNUSEDPARAM */  // every unit takes the full configuration
    parameter integer USER_ELEMENTS = 16,
    parameter integer FAIL_LOG_DEPTH = 16,
    /* verilator lint_on UNUSEDPARAM */
    parameter [8*NUM_MEMS-1:0] MEM_ADDR_W = {8'd8, 8'd10, 8'd12, 8'd12},
    parameter [8*NUM_MEMS-1:0] MEM_DATA_W = {8'd16, 8'd32, 8'd32, 8'd32},
    parameter [8*NUM_MEMS-1:0] MEM_MUX_LOG2 = {8'd2, 8'd2, 8'd3, 8'd3},
    parameter [8*NUM_MEMS-1:0] MEM_SPARE_ROWS = {8'd0, 8'd1, 8'd2, 8'd2},
    parameter [8*NUM_MEMS-1:0] MEM_SPARE_IOS = {8'd0, 8'd1, 8'd1, 8'd1}
) (
    clk,
    rst_n,
    state,
    wr_repair,
    wr_payload,
    rep_reg,
    unverified,
    rep_wr,
    rep_word,
    rep_bad,
    rep_echo,
    rep_show,
    rep_show_unverified
);

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  // Within a slot of the repair word: the enable, then the row or IO.
  localparam integer SLOT_EN_BIT = 0;
  localparam integer SLOT_FIELD_LSB = 1;

  input wire clk;
  input wire rst_n;
  input wire [STATE_W-1:0] state;
  input wire wr_repair;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PAYLOAD_W-1:0] wr_payload;  // the REPAIR fields
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NUM_MEMS*RWORD_W-1:0] rep_reg;  // every collar's repair register
  input wire [NUM_MEMS-1:0] unverified;
  output wire [NUM_MEMS-1:0] rep_wr;
  output wire [RWORD_W-1:0] rep_word;
  output wire rep_bad;  // pulse: an invalid word, nothing written (BAD_REPAIR)
  output wire [MEM_IDX_W-1:0] rep_echo;
  output wire [RWORD_W-1:0] rep_show;
  output wire rep_show_unverified;

  wire [MEM_IDX_W-1:0] upd_mem = wr_payload[REP_MEM_LSB+:MEM_IDX_W];
  wire upd_write = wr_payload[REP_WRITE_BIT];
  wire [RWORD_W-1:0] upd_word = wr_payload[REP_WORD_LSB+:RWORD_W];
  wire run_active = (state != ST_IDLE) && (state != ST_DONE);  // writes refused: WRITE_BUSY

  // ---------------------------------------------------------------- word check, per SRAM geometry
  // Every own slot's row or IO within the SRAM's rows and width (the collar keeps only those
  // bits, so the word reads back whole), no two enabled slots on one row or IO, and slots past
  // its spare counts all 0 (it has no register for them).
  wire [NUM_MEMS-1:0] word_ok;

  // Field n of a geometry vector, as an integer.
  function integer geom;
    input [8*NUM_MEMS-1:0] vec;
    input integer idx;
    begin
      geom = 0;
      geom[7:0] = vec[8*idx+:8];
    end
  endfunction

  genvar g;
  genvar r;
  genvar q;
  generate
    for (g = 0; g < NUM_MEMS; g = g + 1) begin : g_check
      localparam integer MEM_ROWS = 1 << (geom(MEM_ADDR_W, g) - geom(MEM_MUX_LOG2, g));
      localparam integer MEM_WIDTH = geom(MEM_DATA_W, g);
      localparam integer MEM_ROWS_SPARE = geom(MEM_SPARE_ROWS, g);
      localparam integer MEM_IOS_SPARE = geom(MEM_SPARE_IOS, g);
      localparam [ROW_W:0] ROW_LIMIT = MEM_ROWS[ROW_W:0];
      localparam [IO_W:0] IO_LIMIT = MEM_WIDTH[IO_W:0];

      wire [SPARE_ROWS_MAX-1:0] row_ok;
      wire [SPARE_IOS_MAX-1:0] io_ok;
      wire [SPARE_ROWS_MAX*SPARE_ROWS_MAX-1:0] row_clash;
      wire [SPARE_IOS_MAX*SPARE_IOS_MAX-1:0] io_clash;

      for (r = 0; r < SPARE_ROWS_MAX; r = r + 1) begin : g_row
        localparam integer SLOT = RW_ROWS_LSB + r * RW_ROW_SLOT_W;
        if (r < MEM_ROWS_SPARE) begin : g_own
          assign row_ok[r] = ({1'b0, upd_word[SLOT+SLOT_FIELD_LSB+:ROW_W]} < ROW_LIMIT);
        end else begin : g_none
          assign row_ok[r] = (upd_word[SLOT+:RW_ROW_SLOT_W] == {RW_ROW_SLOT_W{1'b0}});
        end
        // Slots past the count are 0 when the word is valid, so only own pairs can clash.
        for (q = 0; q < SPARE_ROWS_MAX; q = q + 1) begin : g_pair
          localparam integer OTHER = RW_ROWS_LSB + q * RW_ROW_SLOT_W;
          if (q > r && q < MEM_ROWS_SPARE) begin : g_upper
            assign row_clash[r*SPARE_ROWS_MAX+q] =
                upd_word[SLOT+SLOT_EN_BIT] && upd_word[OTHER+SLOT_EN_BIT] &&
                (upd_word[SLOT+SLOT_FIELD_LSB+:ROW_W] == upd_word[OTHER+SLOT_FIELD_LSB+:ROW_W]);
          end else begin : g_lower
            assign row_clash[r*SPARE_ROWS_MAX+q] = 1'b0;
          end
        end
      end

      for (r = 0; r < SPARE_IOS_MAX; r = r + 1) begin : g_io
        localparam integer SLOT = RW_IOS_LSB + r * RW_IO_SLOT_W;
        if (r < MEM_IOS_SPARE) begin : g_own
          assign io_ok[r] = ({1'b0, upd_word[SLOT+SLOT_FIELD_LSB+:IO_W]} < IO_LIMIT);
        end else begin : g_none
          assign io_ok[r] = (upd_word[SLOT+:RW_IO_SLOT_W] == {RW_IO_SLOT_W{1'b0}});
        end
        for (q = 0; q < SPARE_IOS_MAX; q = q + 1) begin : g_pair
          localparam integer OTHER = RW_IOS_LSB + q * RW_IO_SLOT_W;
          if (q > r && q < MEM_IOS_SPARE) begin : g_upper
            assign io_clash[r*SPARE_IOS_MAX+q] =
                upd_word[SLOT+SLOT_EN_BIT] && upd_word[OTHER+SLOT_EN_BIT] &&
                (upd_word[SLOT+SLOT_FIELD_LSB+:IO_W] == upd_word[OTHER+SLOT_FIELD_LSB+:IO_W]);
          end else begin : g_lower
            assign io_clash[r*SPARE_IOS_MAX+q] = 1'b0;
          end
        end
      end

      assign word_ok[g] = (&row_ok) && (&io_ok) && !(|row_clash) && !(|io_clash);
    end
  endgenerate

  reg upd_ok;
  reg [NUM_MEMS-1:0] upd_onehot;
  integer n;

  always @* begin
    upd_ok = 1'b0;  // an index at or past NUM_MEMS matches no SRAM
    upd_onehot = {NUM_MEMS{1'b0}};
    for (n = 0; n < NUM_MEMS; n = n + 1) begin
      if (upd_mem == n[MEM_IDX_W-1:0]) begin
        upd_ok = word_ok[n];
        upd_onehot[n] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- write, selection, read-back
  // The echo moves with the data: a write lands in the collar one edge after rep_wr, and the
  // selected register is copied one edge later, beside its echo.
  reg [NUM_MEMS-1:0] rep_wr_reg;
  reg [RWORD_W-1:0] rep_word_reg;
  reg rep_bad_reg;
  reg [MEM_IDX_W-1:0] sel_reg;
  reg [MEM_IDX_W-1:0] sel_d1_reg;
  reg [MEM_IDX_W-1:0] echo_reg;
  reg [RWORD_W-1:0] show_reg;
  reg show_unverified_reg;
  reg [RWORD_W-1:0] show_next;
  reg show_unverified_next;
  integer i;

  always @* begin
    show_next = {RWORD_W{1'b0}};
    show_unverified_next = 1'b0;
    for (i = 0; i < NUM_MEMS; i = i + 1) begin
      if (sel_d1_reg == i[MEM_IDX_W-1:0]) begin
        show_next = rep_reg[i*RWORD_W+:RWORD_W];
        show_unverified_next = unverified[i];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rep_wr_reg <= {NUM_MEMS{1'b0}};
      rep_bad_reg <= 1'b0;
      sel_reg <= {MEM_IDX_W{1'b0}};
      sel_d1_reg <= {MEM_IDX_W{1'b0}};
      echo_reg <= {MEM_IDX_W{1'b0}};
    end else begin
      rep_wr_reg <= (wr_repair && upd_write && !run_active && upd_ok) ? upd_onehot :
          {NUM_MEMS{1'b0}};
      rep_bad_reg <= wr_repair && upd_write && !run_active && !upd_ok;
      if (wr_repair) begin
        sel_reg <= upd_mem;  // with write 0 the update only selects the SRAM shown
      end
      sel_d1_reg <= sel_reg;
      echo_reg   <= sel_d1_reg;
    end
  end

  // Data: qualified by rep_wr, or copies that follow the collars' registers.
  always @(posedge clk) begin
    if (wr_repair) begin
      rep_word_reg <= upd_word;
    end
    show_reg <= show_next;
    show_unverified_reg <= show_unverified_next;
  end

  assign rep_wr = rep_wr_reg;
  assign rep_word = rep_word_reg;
  assign rep_bad = rep_bad_reg;
  assign rep_echo = echo_reg;
  assign rep_show = show_reg;
  assign rep_show_unverified = show_unverified_reg;

endmodule
