// Per-chain expected lengths of alb_diag: the CHAINLEN table, each chain's L_c for the flush
// codes and the CHECK flag for an entry over L (see the specification, "JTAG registers").

module alb_diag_len #(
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
    cfg_chain_len,
    cfg_applied,
    run_active,
    wr_chain_len,
    wr_chain,
    wr_len,
    exp_len_vec,
    len_over,
    len_over_chain
);

  `include "alb_lbist_defs.vh"
  `include "alb_chain_index.vh"

  input wire clk;
  input wire rst_n;
  input wire [CHAIN_LEN_W-1:0] cfg_chain_len;
  input wire cfg_applied;
  input wire run_active;
  input wire wr_chain_len;
  input wire [CHAIN_IDX_W-1:0] wr_chain;
  input wire [CHAIN_LEN_W-1:0] wr_len;
  output wire [NUM_CHAINS*CHAIN_LEN_W-1:0] exp_len_vec;  // reg, L_c of every chain
  output wire len_over;  // reg, some entry > L
  output wire [CHAIN_IDX_W-1:0] len_over_chain;  // reg, the lowest such chain (0 if none)

  localparam [NUM_CHAINS-1:0] CHAIN_ONE = 1;

  wire table_write;

  assign table_write = wr_chain_len && !run_active;  // a write in a run only sets WRITE_BUSY

  wire [NUM_CHAINS-1:0] over_vec;

  genvar c;
  generate
    for (c = 0; c < NUM_CHAINS; c = c + 1) begin : g_chain
      localparam [CHAIN_IDX_W-1:0] C_IDX = c;

      reg [CHAIN_LEN_W-1:0] entry_reg;  // 0: the configured length L
      reg [CHAIN_LEN_W-1:0] entry_next;
      reg [CHAIN_LEN_W-1:0] exp_len_reg;
      reg over_reg;  // entry > L

      // An index >= NUM_CHAINS matches no entry and is ignored.
      always @* begin
        entry_next = entry_reg;
        if (cfg_applied) begin
          entry_next = {CHAIN_LEN_W{1'b0}};
        end else if (table_write && (wr_chain == C_IDX)) begin
          entry_next = wr_len;
        end
      end

      // Entries and L are static in a run, so both results are registered and a cycle late.
      always @(posedge clk) begin
        if (!rst_n) begin
          entry_reg <= {CHAIN_LEN_W{1'b0}};
          exp_len_reg <= {CHAIN_LEN_W{1'b0}};
          over_reg <= 1'b0;
        end else begin
          entry_reg <= entry_next;
          exp_len_reg <= (entry_reg == {CHAIN_LEN_W{1'b0}}) ? cfg_chain_len : entry_reg;
          over_reg <= (entry_reg > cfg_chain_len);
        end
      end

      assign exp_len_vec[c*CHAIN_LEN_W+:CHAIN_LEN_W] = exp_len_reg;
      assign over_vec[c] = over_reg;
    end
  endgenerate

  // ---------------------------------------------------------------- lowest chain over L
  wire [ NUM_CHAINS-1:0] lowest_over;  // one-hot
  wire [CHAIN_IDX_W-1:0] lowest_chain;

  assign lowest_over  = over_vec & (~over_vec + CHAIN_ONE);
  assign lowest_chain = onehot_chain_index(lowest_over);

  reg len_over_reg;
  reg [CHAIN_IDX_W-1:0] len_over_chain_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      len_over_reg <= 1'b0;
      len_over_chain_reg <= {CHAIN_IDX_W{1'b0}};
    end else begin
      len_over_reg <= |over_vec;
      len_over_chain_reg <= lowest_chain;
    end
  end

  assign len_over = len_over_reg;
  assign len_over_chain = len_over_chain_reg;

endmodule
