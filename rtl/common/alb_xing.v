// TCK-to-clk crossing: config bundle (held, toggle req/ack), status snapshot (held, toggle
// req/ack) and the Gray-coded progress counter. See the specification, "The crossing".

module alb_xing #(
    parameter integer NUM_CHAINS = 32,
    parameter integer MAX_CHAIN_LEN = 1024,
    parameter integer PRPG_W = 64,
    parameter integer MISR_W = 64,
    parameter integer NUM_DOMAINS = 4,
    parameter integer MASK_ENTRIES = 32,
    parameter integer CKPT_DEPTH = 16,
    parameter integer PATTERN_W = 16
) (
    tck,
    tlr,
    tlr_next,
    upd_accept,
    upd_target,
    upd_payload,
    upd_lost_write,
    busy,
    tck_status_word,
    tck_progress,
    clk,
    rst_n,
    wr_config,
    wr_mask,
    wr_expect,
    wr_control,
    wr_diag,
    wr_chain_len,
    wr_payload,
    wr_lost_write,
    tap_reset,
    status_word,
    patterns_done
);

  `include "alb_lbist_defs.vh"

  // Adopt window after the TLR flag or rst_n releases (specification, "The crossing").
  localparam integer HOLD_CYCLES = 3;
  localparam integer HOLD_CNT_W = 2;

  // ---------------------------------------------------------------- TCK side
  input wire tck;
  input wire tlr;
  input wire tlr_next;  // the TAP's synchronous next value of tlr (no TRST* part)
  input wire upd_accept;
  input wire [TGT_W-1:0] upd_target;
  input wire [PAYLOAD_W-1:0] upd_payload;
  input wire upd_lost_write;
  output wire busy;
  output wire [STATUS_WORD_W-1:0] tck_status_word;
  output wire [PATTERN_W-1:0] tck_progress;

  // ---------------------------------------------------------------- clk side
  input wire clk;
  input wire rst_n;
  output wire wr_config;
  output wire wr_mask;
  output wire wr_expect;
  output wire wr_control;
  output wire wr_diag;
  output wire wr_chain_len;
  output wire [PAYLOAD_W-1:0] wr_payload;
  output wire wr_lost_write;
  output wire tap_reset;
  input wire [STATUS_WORD_W-1:0] status_word;
  input wire [PATTERN_W-1:0] patterns_done;

  // Handshake flops read by the other clock's side, declared before use.
  reg req_reg;
  reg ack_reg;
  reg s_req_reg;
  reg s_ack_reg;

  // ================================================================ config path, TCK side
  reg tlr_seen_reg;  // TLR flag as sampled at the last rising edge
  reg tlr_sync1_reg;  // synchronous TLR value taken at the last rising edge
  reg tlr_sync2_reg;  // and at the one before
  reg [TGT_W-1:0] hold_target_reg;  // holding register: never reset, loads only on accept
  reg hold_lost_write_reg;
  reg [PAYLOAD_W-1:0] hold_payload_reg;
  wire ack_tck_sync;
  wire req_clear;

  always @(posedge tck) begin
    tlr_seen_reg  <= tlr;
    tlr_sync1_reg <= tlr_next;
    tlr_sync2_reg <= tlr_sync1_reg;
  end

  // req returns to 0 only after the state machine entered or stayed in Test-Logic-Reset at two
  // rising edges in a row. The flag then has been high without a break for over one TCK and
  // stays high past this falling edge, so the clk side is adopting on both sides of the change.
  // TRST* alone sets only the flag: a TRST* just before an edge, or a one-TCK visit, leaves req
  // alone, which is harmless because ack already equals it.
  assign req_clear = tlr_sync1_reg && tlr_sync2_reg;

  always @(negedge tck) begin
    if (req_clear) begin
      req_reg <= 1'b0;
    end else if (upd_accept && !tlr_seen_reg) begin
      req_reg <= ~req_reg;
    end
  end

  always @(negedge tck) begin
    if (upd_accept && !tlr_seen_reg) begin
      hold_target_reg <= upd_target;
      hold_lost_write_reg <= upd_lost_write;
      hold_payload_reg <= upd_payload;
    end
  end

  alb_sync #(
      .WIDTH(1)
  ) u_sync_ack (
      .clk(tck),
      .d  (ack_reg),
      .q  (ack_tck_sync)
  );

  assign busy = req_reg != ack_tck_sync;

  // ================================================================ clk side: syncs, adopt window
  wire tlr_sync;
  wire req_sync;
  wire s_ack_sync;
  reg [HOLD_CNT_W-1:0] hold_cnt_reg;
  reg [HOLD_CNT_W-1:0] hold_cnt_next;
  wire adopt;

  alb_sync #(
      .WIDTH(1)
  ) u_sync_tlr (
      .clk(clk),
      .d  (tlr),
      .q  (tlr_sync)
  );

  alb_sync #(
      .WIDTH(1)
  ) u_sync_req (
      .clk(clk),
      .d  (req_reg),
      .q  (req_sync)
  );

  alb_sync #(
      .WIDTH(1)
  ) u_sync_s_ack (
      .clk(clk),
      .d  (s_ack_reg),
      .q  (s_ack_sync)
  );

  always @* begin
    if (!rst_n || tlr_sync) begin
      hold_cnt_next = HOLD_CYCLES[HOLD_CNT_W-1:0];
    end else if (hold_cnt_reg != {HOLD_CNT_W{1'b0}}) begin
      hold_cnt_next = hold_cnt_reg - 1'b1;
    end else begin
      hold_cnt_next = hold_cnt_reg;
    end
  end

  always @(posedge clk) begin
    hold_cnt_reg <= hold_cnt_next;
  end

  assign adopt = !rst_n || tlr_sync || (hold_cnt_reg != {HOLD_CNT_W{1'b0}});
  assign tap_reset = tlr_sync;

  // ================================================================ config path, clk side
  reg wr_config_reg;
  reg wr_mask_reg;
  reg wr_expect_reg;
  reg wr_control_reg;
  reg wr_diag_reg;
  reg wr_chain_len_reg;
  reg [PAYLOAD_W-1:0] wr_payload_reg;
  reg wr_lost_write_reg;
  wire capture;

  assign capture = !adopt && (req_sync != ack_reg);

  // Adopting and acknowledging both end with ack = req_sync; only capture takes the bundle.
  always @(posedge clk) begin
    ack_reg <= req_sync;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_config_reg <= 1'b0;
      wr_mask_reg <= 1'b0;
      wr_expect_reg <= 1'b0;
      wr_control_reg <= 1'b0;
      wr_diag_reg <= 1'b0;
      wr_chain_len_reg <= 1'b0;
    end else begin
      wr_config_reg <= capture && (hold_target_reg == TGT_CONFIG);
      wr_mask_reg <= capture && (hold_target_reg == TGT_MASK);
      wr_expect_reg <= capture && (hold_target_reg == TGT_EXPECT);
      wr_control_reg <= capture && (hold_target_reg == TGT_CONTROL);
      wr_diag_reg <= capture && (hold_target_reg == TGT_DIAG);
      wr_chain_len_reg <= capture && (hold_target_reg == TGT_CHAINLEN);
    end
  end

  // Data, qualified by the strobes: not reset.
  always @(posedge clk) begin
    if (capture) begin
      wr_payload_reg <= hold_payload_reg;
      wr_lost_write_reg <= hold_lost_write_reg;
    end
  end

  assign wr_config = wr_config_reg;
  assign wr_mask = wr_mask_reg;
  assign wr_expect = wr_expect_reg;
  assign wr_control = wr_control_reg;
  assign wr_diag = wr_diag_reg;
  assign wr_chain_len = wr_chain_len_reg;
  assign wr_payload = wr_payload_reg;
  assign wr_lost_write = wr_lost_write_reg;

  // ================================================================ status path, clk side
  reg s_req_next;
  reg [STATUS_WORD_W-1:0] snapshot_reg;  // never reset, loads only on publish
  wire publish;

  // No publish in the adopt window (clk reset, TLR, and 3 cycles after either).
  assign publish = !adopt && (s_req_reg == s_ack_sync);

  // While the TAP resets, both handshake flops go to 0: the TCK side holds s_ack at 0 and copies
  // nothing until TLR_HOLD_EDGES after Test-Logic-Reset, longer than this change takes to reach
  // it. In clk reset alone s_req holds (publish is blocked), so no request is withdrawn.
  always @* begin
    if (tlr_sync) begin
      s_req_next = 1'b0;
    end else if (publish) begin
      s_req_next = ~s_req_reg;
    end else begin
      s_req_next = s_req_reg;
    end
  end

  always @(posedge clk) begin
    s_req_reg <= s_req_next;
  end

  always @(posedge clk) begin
    if (publish) begin
      snapshot_reg <= status_word;
    end
  end

  // ================================================================ status path, TCK side
  localparam integer TLR_HOLD_EDGES = 4;  // > 3 clk of flag lag + 2 TCK of s_req sync
  localparam integer TLR_HOLD_W = 3;
  reg [STATUS_WORD_W-1:0] status_copy_reg;
  wire s_req_tck_sync;

  alb_sync #(
      .WIDTH(1)
  ) u_sync_s_req (
      .clk(tck),
      .d  (s_req_reg),
      .q  (s_req_tck_sync)
  );

  reg [TLR_HOLD_W-1:0] tlr_hold_reg;  // rising edges left before copies resume after TLR

  always @(posedge tck) begin
    if (tlr) begin
      tlr_hold_reg <= TLR_HOLD_EDGES[TLR_HOLD_W-1:0];
    end else if (tlr_hold_reg != {TLR_HOLD_W{1'b0}}) begin
      tlr_hold_reg <= tlr_hold_reg - 1'b1;
    end
  end

  always @(posedge tck) begin
    if (tlr) begin
      s_ack_reg <= 1'b0;
      status_copy_reg <= {STATUS_WORD_W{1'b0}};
    end else if (tlr_hold_reg != {TLR_HOLD_W{1'b0}}) begin
      s_ack_reg <= 1'b0;  // the clk side's s_req = 0 from TLR may still be in flight
    end else if (s_req_tck_sync != s_ack_reg) begin
      s_ack_reg <= s_req_tck_sync;
      status_copy_reg <= snapshot_reg;
    end
  end

  assign tck_status_word = status_copy_reg;

  // ================================================================ progress, Gray coded
  reg [PATTERN_W-1:0] gray_reg;
  wire [PATTERN_W-1:0] gray_tck_sync;
  reg [PATTERN_W-1:0] gray_prev_reg;
  wire [PATTERN_W-1:0] progress_bin;
  reg [PATTERN_W-1:0] tck_progress_reg;
  wire [STATE_W-1:0] copy_state;
  wire run_shown;

  always @(posedge clk) begin
    if (!rst_n) begin
      gray_reg <= {PATTERN_W{1'b0}};
    end else begin
      gray_reg <= patterns_done ^ (patterns_done >> 1);
    end
  end

  alb_sync #(
      .WIDTH(PATTERN_W)
  ) u_sync_gray (
      .clk(tck),
      .d  (gray_reg),
      .q  (gray_tck_sync)
  );

  genvar i;
  generate
    for (i = 0; i < PATTERN_W; i = i + 1) begin : g_gray2bin
      assign progress_bin[i] = ^gray_tck_sync[PATTERN_W-1:i];
    end
  endgenerate

  // During a run the count steps by one, so every sample is whole; outside a run it may jump
  // (RUN, clk reset), so a value is taken only when two samples agree.
  assign copy_state = status_copy_reg[SW_STATE_LSB+:STATE_W];
  assign run_shown = ((copy_state >= ST_CHECK) && (copy_state <= ST_COMPARE)) ||
      (copy_state == ST_ABORT);

  always @(posedge tck) begin
    if (tlr) begin
      gray_prev_reg <= {PATTERN_W{1'b0}};
      tck_progress_reg <= {PATTERN_W{1'b0}};
    end else begin
      gray_prev_reg <= gray_tck_sync;
      if (run_shown || (gray_tck_sync == gray_prev_reg)) begin
        tck_progress_reg <= progress_bin;
      end
    end
  end

  assign tck_progress = tck_progress_reg;

endmodule
