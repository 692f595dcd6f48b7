// Chain flush of alb_diag: the 0011 flush generator, one monitor per chain and the per-chain
// codes, reduced to the lowest-numbered failing chain (see the specification, "Chain flush").

module alb_diag_flush #(
    parameter integer NUM_CHAINS = 32,
    parameter integer MAX_CHAIN_LEN = 1024,
    parameter integer PRPG_W = 64,
    parameter integer MISR_W = 64,
    parameter integer NUM_DOMAINS = 4,
    parameter integer MASK_ENTRIES = 32,
    parameter integer CKPT_DEPTH = 16,
    parameter integer PATTERN_W = 16
) (
    clk,
    rst_n,
    exp_len_vec,
    flush_start,
    shift_pulse,
    so_sample,
    flush_bits,
    flush_done,
    flush_fail,
    fail_chain,
    fail_code,
    chain_len_vec,
    chain_code_vec
);

  `include "alb_lbist_defs.vh"
  `include "alb_chain_index.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_CHAINS*CHAIN_LEN_W-1:0] exp_len_vec;  // L_c of every chain, registered
  input wire flush_start;
  input wire shift_pulse;
  input wire [NUM_CHAINS-1:0] so_sample;
  output wire [NUM_CHAINS-1:0] flush_bits;
  output wire flush_done;
  output wire flush_fail;
  output wire [CHAIN_IDX_W-1:0] fail_chain;
  output wire [ERR_W-1:0] fail_code;
  output wire [NUM_CHAINS*MEAS_LEN_W-1:0] chain_len_vec;
  output wire [NUM_CHAINS*ERR_W-1:0] chain_code_vec;

  localparam integer POS_W = $clog2(FLUSH_PASS0_SHIFTS + 1);  // longest segment is pass 0
  localparam integer PASS_W = (FLUSH_POL_PASSES > 0) ? $clog2(FLUSH_POL_PASSES + 1) : 1;
  localparam integer CHK_CNT_W = $clog2(FLUSH_CHECK_BITS + 1);

  localparam [31:0] ZERO_LAST_32 = FLUSH_ZERO_SHIFTS - 1;
  localparam [31:0] PASS0_LAST_32 = FLUSH_PASS0_SHIFTS - 1;
  localparam [31:0] POL_LAST_32 = FLUSH_POL_SHIFTS - 1;
  localparam [31:0] POL_CHECK_32 = FLUSH_POL_SHIFTS - FLUSH_CHECK_BITS;  // MAX + 2
  localparam [31:0] PASSES_32 = FLUSH_POL_PASSES;
  localparam [31:0] CHECK_BITS_32 = FLUSH_CHECK_BITS;
  localparam [POS_W-1:0] ZERO_LAST = ZERO_LAST_32[POS_W-1:0];
  localparam [POS_W-1:0] PASS0_LAST = PASS0_LAST_32[POS_W-1:0];
  localparam [POS_W-1:0] POL_LAST = POL_LAST_32[POS_W-1:0];
  localparam [POS_W-1:0] POL_CHECK_FIRST = POL_CHECK_32[POS_W-1:0];
  localparam [PASS_W-1:0] LAST_PASS = PASSES_32[PASS_W-1:0];
  localparam [CHK_CNT_W-1:0] CHECK_BITS = CHECK_BITS_32[CHK_CNT_W-1:0];
  localparam [POS_W-1:0] POS_TWO = 2;
  localparam [NUM_CHAINS-1:0] CHAIN_ONE = 1;

  // Generator segments.
  localparam [1:0] GEN_IDLE = 2'd0;
  localparam [1:0] GEN_ZEROS = 2'd1;
  localparam [1:0] GEN_PASS0 = 2'd2;
  localparam [1:0] GEN_POL = 2'd3;

  // ---------------------------------------------------------------- generator
  // The registers describe the next pulse: its segment, position in the segment, polarity pass,
  // sequence index i mod 4 and the bits it carries.
  reg  [           1:0] mode_reg;
  reg  [           1:0] mode_next;
  reg  [     POS_W-1:0] pos_reg;
  reg  [     POS_W-1:0] pos_next;
  reg  [    PASS_W-1:0] pass_reg;
  reg  [    PASS_W-1:0] pass_next;
  reg  [           1:0] seq_reg;
  reg  [           1:0] seq_next;
  reg  [NUM_CHAINS-1:0] bits_reg;
  wire [NUM_CHAINS-1:0] bits_next;

  wire                  seg_end;
  wire                  last_pulse;
  wire                  data_next;

  assign seg_end = ((mode_reg == GEN_ZEROS) && (pos_reg == ZERO_LAST)) ||
      ((mode_reg == GEN_PASS0) && (pos_reg == PASS0_LAST)) ||
      ((mode_reg == GEN_POL) && (pos_reg == POL_LAST));

  assign last_pulse = seg_end && (((mode_reg == GEN_POL) && (pass_reg == LAST_PASS)) ||
      ((mode_reg == GEN_PASS0) && (LAST_PASS == {PASS_W{1'b0}})));

  always @* begin
    mode_next = mode_reg;
    pos_next  = pos_reg;
    pass_next = pass_reg;
    seq_next  = seq_reg;
    if (flush_start) begin
      mode_next = GEN_ZEROS;
      pos_next  = {POS_W{1'b0}};
      pass_next = {PASS_W{1'b0}};
      seq_next  = 2'd0;
    end else if (shift_pulse && (mode_reg != GEN_IDLE)) begin
      if (mode_reg != GEN_ZEROS) begin
        seq_next = seq_reg + 2'd1;
      end
      if (seg_end) begin
        pos_next = {POS_W{1'b0}};
        if (last_pulse) begin
          mode_next = GEN_IDLE;
        end else if (mode_reg == GEN_ZEROS) begin
          mode_next = GEN_PASS0;
        end else begin
          mode_next = GEN_POL;
          pass_next = pass_reg + 1'b1;
        end
      end else begin
        pos_next = pos_reg + 1'b1;
      end
    end
  end

  assign data_next = (mode_next == GEN_PASS0) || (mode_next == GEN_POL);

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg <= GEN_IDLE;
      pos_reg  <= {POS_W{1'b0}};
      pass_reg <= {PASS_W{1'b0}};
      seq_reg  <= 2'd0;
      bits_reg <= {NUM_CHAINS{1'b0}};
    end else begin
      mode_reg <= mode_next;
      pos_reg  <= pos_next;
      pass_reg <= pass_next;
      seq_reg  <= seq_next;
      bits_reg <= bits_next;
    end
  end

  assign flush_bits = bits_reg;

  // ---------------------------------------------------------------- sample stage
  // so_sample comes from a falling-edge flop; retime it with its pulse's tags so the monitors
  // get a whole cycle.
  reg                   samp_valid_reg;
  reg  [NUM_CHAINS-1:0] samp_bits_reg;
  reg                   samp_first_reg;  // t = 0
  reg                   samp_pass0_reg;  // t in pass 0
  reg  [MEAS_LEN_W-1:0] samp_len_reg;  // t - 2, floored at 0 (pass 0 only)
  reg  [           1:0] samp_seq_reg;  // t mod 4
  reg                   samp_polchk_reg;  // polarity check window of pass samp_pass_reg
  reg  [    PASS_W-1:0] samp_pass_reg;
  reg                   samp_last_reg;
  reg                   eval_reg;  // monitors final: compute the codes
  reg                   rank_reg;  // codes final: isolate the lowest failing chain
  reg                   enc_reg;  // encode it

  wire                  samp_take;
  wire [     POS_W-1:0] pos_minus2;

  assign samp_take  = shift_pulse && !flush_start &&
      ((mode_reg == GEN_PASS0) || (mode_reg == GEN_POL));
  assign pos_minus2 = pos_reg - POS_TWO;

  always @(posedge clk) begin
    if (!rst_n) begin
      samp_valid_reg <= 1'b0;
      eval_reg <= 1'b0;
      rank_reg <= 1'b0;
      enc_reg <= 1'b0;
    end else begin
      samp_valid_reg <= samp_take;
      eval_reg <= samp_valid_reg && samp_last_reg && !flush_start;
      rank_reg <= eval_reg && !flush_start;
      enc_reg <= rank_reg && !flush_start;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      samp_bits_reg <= {NUM_CHAINS{1'b0}};
      samp_first_reg <= 1'b0;
      samp_pass0_reg <= 1'b0;
      samp_len_reg <= {MEAS_LEN_W{1'b0}};
      samp_seq_reg <= 2'd0;
      samp_polchk_reg <= 1'b0;
      samp_pass_reg <= {PASS_W{1'b0}};
      samp_last_reg <= 1'b0;
    end else if (shift_pulse) begin
      samp_bits_reg <= so_sample;
      samp_first_reg <= (mode_reg == GEN_PASS0) && (pos_reg == {POS_W{1'b0}});
      samp_pass0_reg <= (mode_reg == GEN_PASS0);
      samp_len_reg <= (pos_reg >= POS_TWO) ? pos_minus2[MEAS_LEN_W-1:0] : {MEAS_LEN_W{1'b0}};
      samp_seq_reg <= seq_reg;
      samp_polchk_reg <= (mode_reg == GEN_POL) && (pos_reg >= POL_CHECK_FIRST);
      samp_pass_reg <= pass_reg;
      samp_last_reg <= last_pulse;
    end
  end

  // ---------------------------------------------------------------- per-chain monitors
  wire [NUM_CHAINS-1:0] fail_vec;

  genvar c;
  generate
    for (c = 0; c < NUM_CHAINS; c = c + 1) begin : g_chain
      localparam [CHAIN_IDX_W-1:0] C_IDX = c;

      // Inversion of this chain in pass s: index bit s - 1 (none in pass 0).
      wire [FLUSH_POL_PASSES:0] pol_of_pass;
      if (FLUSH_POL_PASSES > 0) begin : g_pol
        assign pol_of_pass = {C_IDX[FLUSH_POL_PASSES-1:0], 1'b0};
      end else begin : g_nopol
        assign pol_of_pass = 1'b0;
      end

      assign bits_next[c] = data_next && (seq_next[1] ^ pol_of_pass[pass_next]);  // b = i[1]

      reg                   r_reg;  // o(0): polarity of the chain
      reg                   all0_reg;
      reg                   all1_reg;
      reg                   found_reg;  // n_c seen
      reg  [MEAS_LEN_W-1:0] len_reg;  // n_c - 2
      reg  [           1:0] phase_reg;  // (n_c - 2) mod 4
      reg  [ CHK_CNT_W-1:0] chk_cnt_reg;  // pass-0 check samples seen
      reg                   bad_reg;  // a check sample was wrong
      reg  [     ERR_W-1:0] code_reg;
      reg  [     ERR_W-1:0] code_next;

      wire [MEAS_LEN_W-1:0] exp_len;  // L_c at the measured width
      wire                  so_bit;
      wire                  expect0_bit;  // pass-0 check: b_(t - n_c + 2)
      wire                  expect_pol_bit;  // polarity check: b_(t - L_c), L_c floored at 0
      wire                  detect;
      wire                  check0;
      wire                  miss;

      if (MEAS_LEN_W > CHAIN_LEN_W) begin : g_len_ext
        assign exp_len = {
          {(MEAS_LEN_W - CHAIN_LEN_W) {1'b0}}, exp_len_vec[c*CHAIN_LEN_W+:CHAIN_LEN_W]
        };
      end else begin : g_len_same
        assign exp_len = exp_len_vec[c*CHAIN_LEN_W+:CHAIN_LEN_W];
      end

      assign so_bit = samp_bits_reg[c];
      // b_(t - k) is bit 1 of the 2-bit difference (t - k) mod 4.
      assign expect0_bit = samp_seq_reg[1] ^ phase_reg[1] ^ (!samp_seq_reg[0] && phase_reg[0]) ^
          r_reg;
      assign expect_pol_bit = samp_seq_reg[1] ^ len_reg[1] ^ (!samp_seq_reg[0] && len_reg[0]) ^
          r_reg ^ pol_of_pass[samp_pass_reg];
      assign detect = samp_pass0_reg && !samp_first_reg && !found_reg && (so_bit != r_reg);
      assign check0 = found_reg && (chk_cnt_reg != CHECK_BITS);
      assign miss = (check0 && (so_bit != expect0_bit)) ||
          (samp_polchk_reg && (so_bit != expect_pol_bit));

      always @(posedge clk) begin
        if (!rst_n || flush_start) begin
          r_reg <= 1'b0;
          all0_reg <= 1'b1;
          all1_reg <= 1'b1;
          found_reg <= 1'b0;
          len_reg <= {MEAS_LEN_W{1'b0}};
          phase_reg <= 2'd0;
          chk_cnt_reg <= {CHK_CNT_W{1'b0}};
          bad_reg <= 1'b0;
        end else if (samp_valid_reg) begin
          if (samp_first_reg) begin
            r_reg <= so_bit;
          end
          if (samp_pass0_reg) begin
            all0_reg <= all0_reg && !so_bit;
            all1_reg <= all1_reg && so_bit;
          end
          if (detect) begin
            found_reg <= 1'b1;
            len_reg   <= samp_len_reg;
            phase_reg <= {~samp_seq_reg[1], samp_seq_reg[0]};  // t - 2 mod 4
          end
          if (check0) begin
            chk_cnt_reg <= chk_cnt_reg + 1'b1;
          end
          if (miss) begin
            bad_reg <= 1'b1;
          end
        end
      end

      // Codes in the specification's order; len_reg is floored at 0, so n_c - 2 < L_c and
      // n_c > L_c + 2 compare the same for every legal L_c >= 1.
      always @* begin
        if (all0_reg) begin
          code_next = ERR_STUCK0;
        end else if (all1_reg) begin
          code_next = ERR_STUCK1;
        end else if (r_reg) begin
          code_next = ERR_INVERTED;
        end else if (!found_reg || (len_reg > exp_len)) begin
          code_next = ERR_LONG;
        end else if (bad_reg || (chk_cnt_reg != CHECK_BITS)) begin
          code_next = ERR_BAD_SEQUENCE;
        end else if (len_reg < exp_len) begin
          code_next = ERR_SHORT;
        end else begin
          code_next = ERR_NONE;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || flush_start) begin
          code_reg <= ERR_NONE;
        end else if (eval_reg) begin
          code_reg <= code_next;
        end
      end

      assign fail_vec[c] = (code_reg != ERR_NONE);
      assign chain_len_vec[c*MEAS_LEN_W+:MEAS_LEN_W] = len_reg;
      assign chain_code_vec[c*ERR_W+:ERR_W] = code_reg;
    end
  endgenerate

  // ---------------------------------------------------------------- lowest failing chain
  reg [NUM_CHAINS-1:0] lowest_reg;  // one-hot
  reg any_fail_reg;
  reg done_reg;
  reg fail_reg;
  reg [CHAIN_IDX_W-1:0] fail_chain_reg;
  reg [ERR_W-1:0] fail_code_reg;

  wire [CHAIN_IDX_W-1:0] lowest_chain;
  wire [ERR_W-1:0] lowest_code;

  assign lowest_chain = onehot_chain_index(lowest_reg);

  genvar b;
  generate
    for (b = 0; b < ERR_W; b = b + 1) begin : g_enc_code
      wire [NUM_CHAINS-1:0] code_bit;
      for (c = 0; c < NUM_CHAINS; c = c + 1) begin : g_c
        assign code_bit[c] = chain_code_vec[c*ERR_W+b];
      end
      assign lowest_code[b] = |(lowest_reg & code_bit);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      lowest_reg <= {NUM_CHAINS{1'b0}};
      any_fail_reg <= 1'b0;
      done_reg <= 1'b0;
      fail_reg <= 1'b0;
      fail_chain_reg <= {CHAIN_IDX_W{1'b0}};
      fail_code_reg <= ERR_NONE;
    end else begin
      if (rank_reg) begin
        lowest_reg   <= fail_vec & (~fail_vec + CHAIN_ONE);  // lowest set bit
        any_fail_reg <= |fail_vec;
      end
      done_reg <= enc_reg && !flush_start;
      fail_reg <= enc_reg && !flush_start && any_fail_reg;
      if (enc_reg) begin
        fail_chain_reg <= lowest_chain;
        fail_code_reg  <= lowest_code;
      end
    end
  end

  assign flush_done = done_reg;
  assign flush_fail = fail_reg;
  assign fail_chain = fail_chain_reg;
  assign fail_code  = fail_code_reg;

endmodule
