// TCK-to-clk crossing, shared by the blocks: config bundle (held, toggle req/ack) with one write
// strobe per target, status snapshot with its run flag (held, toggle req/ack) and the Gray-coded
// progress counter.

module alb_xing #(
    parameter integer TGT_W = 3,
    parameter integer NUM_TGT = 6,  // write strobes, one per target 0..NUM_TGT-1
    parameter integer PAYLOAD_W = 165,
    parameter integer STATUS_W = 130,
    parameter integer PROGRESS_W = 16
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
    wr_strobe,
    wr_payload,
    wr_lost_write,
    tap_reset,
    status_word,
    status_run,
    progress
);

  // Adopt window after the TLR flag or rst_n releases (Alphecca-LBIST specification, "The
  // crossing").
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
  output wire [STATUS_W-1:0] tck_status_word;
  output wire [PROGRESS_W-1:0] tck_progress;

  // ---------------------------------------------------------------- clk side
  input wire clk;
  input wire rst_n;
  output wire [NUM_TGT-1:0] wr_strobe;
  output wire [PAYLOAD_W-1:0] wr_payload;
  output wire wr_lost_write;
  output wire tap_reset;
  input wire [STATUS_W-1:0] status_word;
  input wire status_run;  // a run is in progress: progress steps by one
  input wire [PROGRESS_W-1:0] progress;

  // Elaboration check: every strobe has a target code.
  generate
    if (NUM_TGT < 1 || NUM_TGT > (1 << TGT_W)) begin : g_bad_num_tgt
      initial $error("alb_xing: NUM_TGT must be 1..2^TGT_W");
    end
  endgenerate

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
  reg [NUM_TGT-1:0] wr_strobe_reg;
  wire [NUM_TGT-1:0] hold_target_onehot;  // a target of NUM_TGT or more strobes nothing
  reg [PAYLOAD_W-1:0] wr_payload_reg;
  reg wr_lost_write_reg;
  wire capture;

  assign capture = !adopt && (req_sync != ack_reg);

  // Adopting and acknowledging both end with ack = req_sync; only capture takes the bundle.
  always @(posedge clk) begin
    ack_reg <= req_sync;
  end

  genvar t;
  generate
    for (t = 0; t < NUM_TGT; t = t + 1) begin : g_target
      assign hold_target_onehot[t] = (hold_target_reg == t);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_strobe_reg <= {NUM_TGT{1'b0}};
    end else begin
      wr_strobe_reg <= capture ? hold_target_onehot : {NUM_TGT{1'b0}};
    end
  end

  // Data, qualified by the strobes: not reset.
  always @(posedge clk) begin
    if (capture) begin
      wr_payload_reg <= hold_payload_reg;
      wr_lost_write_reg <= hold_lost_write_reg;
    end
  end

  assign wr_strobe = wr_strobe_reg;
  assign wr_payload = wr_payload_reg;
  assign wr_lost_write = wr_lost_write_reg;

  // ================================================================ status path, clk side
  reg s_req_next;
  reg [STATUS_W-1:0] snapshot_reg;  // never reset, loads only on publish
  reg snapshot_run_reg;  // status_run, crossing with the word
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
      snapshot_run_reg <= status_run;
    end
  end

  // ================================================================ status path, TCK side
  localparam integer TLR_HOLD_EDGES = 4;  // > 3 clk of flag lag + 2 TCK of s_req sync
  localparam integer TLR_HOLD_W = 3;
  reg [STATUS_W-1:0] status_copy_reg;
  reg copy_run_reg;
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
      status_copy_reg <= {STATUS_W{1'b0}};
      copy_run_reg <= 1'b0;
    end else if (tlr_hold_reg != {TLR_HOLD_W{1'b0}}) begin
      s_ack_reg <= 1'b0;  // the clk side's s_req = 0 from TLR may still be in flight
    end else if (s_req_tck_sync != s_ack_reg) begin
      s_ack_reg <= s_req_tck_sync;
      status_copy_reg <= snapshot_reg;
      copy_run_reg <= snapshot_run_reg;
    end
  end

  assign tck_status_word = status_copy_reg;

  // ================================================================ progress, Gray coded
  reg [PROGRESS_W-1:0] gray_reg;
  wire [PROGRESS_W-1:0] gray_tck_sync;
  reg [PROGRESS_W-1:0] gray_prev_reg;
  wire [PROGRESS_W-1:0] progress_bin;
  reg [PROGRESS_W-1:0] tck_progress_reg;
  wire run_shown;

  always @(posedge clk) begin
    if (!rst_n) begin
      gray_reg <= {PROGRESS_W{1'b0}};
    end else begin
      gray_reg <= progress ^ (progress >> 1);
    end
  end

  alb_sync #(
      .WIDTH(PROGRESS_W)
  ) u_sync_gray (
      .clk(tck),
      .d  (gray_reg),
      .q  (gray_tck_sync)
  );

  genvar i;
  generate
    for (i = 0; i < PROGRESS_W; i = i + 1) begin : g_gray2bin
      assign progress_bin[i] = ^gray_tck_sync[PROGRESS_W-1:i];
    end
  endgenerate

  // During a run the count steps by one, so every sample is whole; outside a run it may jump
  // (a new run, clk reset), so a value is taken only when two samples agree. The run flag is
  // that of the status copy.
  assign run_shown = copy_run_reg;

  always @(posedge tck) begin
    if (tlr) begin
      gray_prev_reg <= {PROGRESS_W{1'b0}};
      tck_progress_reg <= {PROGRESS_W{1'b0}};
    end else begin
      gray_prev_reg <= gray_tck_sync;
      if (run_shown || (gray_tck_sync == gray_prev_reg)) begin
        tck_progress_reg <= progress_bin;
      end
    end
  end

  assign tck_progress = tck_progress_reg;

endmodule
