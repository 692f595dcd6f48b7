// X-mask window table {valid, chain, first, last} in flops, and the per-pattern mask vector:
// stage 1 compares every entry with pat_idx in parallel, stage 2 ORs the hits per chain.

module alb_cmp_mask #(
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
    wr_mask,
    mask_payload,
    run_active,
    cfg_applied,
    capture_start,
    pat_idx,
    mask_vec,
    mask_full_err
);

  `include "alb_lbist_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire wr_mask;
  input wire [MASK_LEN-1:0] mask_payload;
  input wire run_active;
  input wire cfg_applied;
  input wire capture_start;
  input wire [PATTERN_W-1:0] pat_idx;
  output wire [NUM_CHAINS-1:0] mask_vec;
  output wire mask_full_err;

  localparam integer COUNT_W = $clog2(MASK_ENTRIES + 1);  // 0..MASK_ENTRIES entries in use
  localparam [31:0] ENTRIES_32 = MASK_ENTRIES;
  localparam [COUNT_W-1:0] COUNT_FULL = ENTRIES_32[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  // ---------------------------------------------------------------- write decode
  wire [MASK_OP_W-1:0] wr_op;
  wire [CHAIN_IDX_W-1:0] wr_chain;
  wire [PATTERN_W-1:0] wr_first;
  wire [PATTERN_W-1:0] wr_last;
  wire mask_write;
  wire table_full;
  wire add_req;
  wire add_ok;
  wire clear_req;

  assign wr_op = mask_payload[MASK_OP_LSB+:MASK_OP_W];
  assign wr_chain = mask_payload[MASK_CHAIN_LSB+:CHAIN_IDX_W];
  assign wr_first = mask_payload[MASK_FIRST_LSB+:PATTERN_W];
  assign wr_last = mask_payload[MASK_LAST_LSB+:PATTERN_W];
  assign mask_write = wr_mask && !run_active;
  assign add_req = mask_write && (wr_op == MASK_OP_ADD);
  assign add_ok = add_req && !table_full;
  assign clear_req = cfg_applied || (mask_write && (wr_op == MASK_OP_CLEAR));

  // Entries fill in order and empty all at once, so the fill count is the next free entry.
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg mask_full_err_reg;
  reg mask_full_err_next;
  reg mask_load_reg;  // stage 2 strobe, the cycle after capture_start
  reg [NUM_CHAINS-1:0] mask_vec_reg;
  reg [NUM_CHAINS-1:0] mask_vec_next;

  assign table_full = (count_reg == COUNT_FULL);

  always @(*) begin
    count_next = count_reg;
    if (clear_req) begin
      count_next = {COUNT_W{1'b0}};
    end else if (add_ok) begin
      count_next = count_reg + COUNT_ONE;
    end
    mask_full_err_next = add_req && table_full;
  end

  // ---------------------------------------------------------------- entries and stage 1
  // entry_sel[e*NUM_CHAINS + c]: entry e hit the current pattern and names chain c.
  wire [MASK_ENTRIES*NUM_CHAINS-1:0] entry_sel;
  wire [NUM_CHAINS-1:0] chain_hit;  // some hit entry names chain c

  genvar e;
  genvar c;
  generate
    for (e = 0; e < MASK_ENTRIES; e = e + 1) begin : g_entry
      localparam [COUNT_W-1:0] ENTRY_ID = e;

      reg valid_reg;
      reg valid_next;
      reg [CHAIN_IDX_W-1:0] chain_reg;
      reg [CHAIN_IDX_W-1:0] chain_next;
      reg [PATTERN_W-1:0] first_reg;
      reg [PATTERN_W-1:0] first_next;
      reg [PATTERN_W-1:0] last_reg;
      reg [PATTERN_W-1:0] last_next;
      reg hit_reg;
      reg hit_next;
      wire store;

      assign store = add_ok && (count_reg == ENTRY_ID);

      always @(*) begin
        valid_next = valid_reg;
        chain_next = chain_reg;
        first_next = first_reg;
        last_next  = last_reg;
        if (clear_req) begin
          valid_next = 1'b0;
        end else if (store) begin
          valid_next = 1'b1;
          chain_next = wr_chain;
          first_next = wr_first;
          last_next  = wr_last;
        end
        hit_next = hit_reg;
        if (capture_start) begin
          hit_next = valid_reg && (first_reg <= pat_idx) && (pat_idx <= last_reg);
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
          chain_reg <= {CHAIN_IDX_W{1'b0}};
          first_reg <= {PATTERN_W{1'b0}};
          last_reg  <= {PATTERN_W{1'b0}};
          hit_reg   <= 1'b0;
        end else begin
          valid_reg <= valid_next;
          chain_reg <= chain_next;
          first_reg <= first_next;
          last_reg  <= last_next;
          hit_reg   <= hit_next;
        end
      end

      for (c = 0; c < NUM_CHAINS; c = c + 1) begin : g_chain
        localparam [CHAIN_IDX_W-1:0] CHAIN_ID = c;
        assign entry_sel[e*NUM_CHAINS+c] = hit_reg && (chain_reg == CHAIN_ID);
      end
    end

    // ---------------------------------------------------------------- stage 2 OR per chain
    for (c = 0; c < NUM_CHAINS; c = c + 1) begin : g_vec
      wire [MASK_ENTRIES-1:0] column;
      for (e = 0; e < MASK_ENTRIES; e = e + 1) begin : g_column
        assign column[e] = entry_sel[e*NUM_CHAINS+c];
      end
      assign chain_hit[c] = |column;
    end
  endgenerate

  always @(*) begin
    mask_vec_next = mask_vec_reg;
    if (mask_load_reg) begin
      mask_vec_next = chain_hit;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      mask_full_err_reg <= 1'b0;
      mask_load_reg <= 1'b0;
      mask_vec_reg <= {NUM_CHAINS{1'b0}};
    end else begin
      count_reg <= count_next;
      mask_full_err_reg <= mask_full_err_next;
      mask_load_reg <= capture_start;
      mask_vec_reg <= mask_vec_next;
    end
  end

  assign mask_vec = mask_vec_reg;
  assign mask_full_err = mask_full_err_reg;

endmodule
