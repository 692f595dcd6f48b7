// Pattern source: Galois LFSR with run-time seed and polynomial, three-tap phase shifter per
// chain, and the falling-edge lock-up stage that drives chain_si.

module alb_prpg #(
    /* verilator lint_off UNUSEDPARAM */  // every unit takes the full configuration
    parameter integer NUM_CHAINS = 32,
    parameter integer MAX_CHAIN_LEN = 1024,
    parameter integer PRPG_W = 64,
    parameter integer MISR_W = 64,
    parameter integer NUM_DOMAINS = 4,
    parameter integer MASK_ENTRIES = 32,
    parameter integer CKPT_DEPTH = 16,
    parameter integer PATTERN_W = 16
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    cfg_seed,
    cfg_poly,
    prpg_load,
    pattern_shift,
    si_enable,
    si_flush,
    flush_bits,
    chain_si
);

  `include "alb_lbist_defs.vh"
  `include "alb_ps_taps.vh"

  input wire clk;
  input wire rst_n;
  input wire [PRPG_W-1:0] cfg_seed;
  input wire [PRPG_W-1:0] cfg_poly;
  input wire prpg_load;
  input wire pattern_shift;
  input wire si_enable;
  input wire si_flush;
  input wire [NUM_CHAINS-1:0] flush_bits;
  output wire [NUM_CHAINS-1:0] chain_si;

  // ---------------------------------------------------------------- LFSR, multiply by x
  reg [PRPG_W-1:0] lfsr_reg;
  reg [PRPG_W-1:0] lfsr_next;

  always @* begin
    if (prpg_load) begin
      lfsr_next = cfg_seed;
    end else if (pattern_shift) begin
      lfsr_next = {lfsr_reg[PRPG_W-2:0], 1'b0} ^ (lfsr_reg[PRPG_W-1] ? cfg_poly : {PRPG_W{1'b0}});
    end else begin
      lfsr_next = lfsr_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg <= {PRPG_W{1'b0}};
    end else begin
      lfsr_reg <= lfsr_next;
    end
  end

  // ---------------------------------------------------------------- phase shifter
  localparam integer TAP_IDX_W = $clog2(PRPG_W);  // table taps are below PRPG_W
  wire [NUM_CHAINS-1:0] ps_bits;

  genvar c;
  generate
    for (c = 0; c < NUM_CHAINS; c = c + 1) begin : g_chain
      localparam [TAP_IDX_W-1:0] TAP_A = PS_TAPS[24*c+16+:TAP_IDX_W];
      localparam [TAP_IDX_W-1:0] TAP_B = PS_TAPS[24*c+8+:TAP_IDX_W];
      localparam [TAP_IDX_W-1:0] TAP_E = PS_TAPS[24*c+:TAP_IDX_W];
      assign ps_bits[c] = lfsr_reg[TAP_A] ^ lfsr_reg[TAP_B] ^ lfsr_reg[TAP_E];
    end
  endgenerate

  // ---------------------------------------------------------------- lock-up stage
  // Falling edge: half a cycle of hold margin against the clock gates' insertion delay. The
  // falling edge inside shift t's pulse cycle sees s_t, as the LFSR steps at that cycle's end.
  reg [NUM_CHAINS-1:0] chain_si_reg;
  wire [NUM_CHAINS-1:0] chain_si_next = si_enable ? (si_flush ? flush_bits : ps_bits) :
      {NUM_CHAINS{1'b0}};

  always @(negedge clk) begin
    if (!rst_n) begin
      chain_si_reg <= {NUM_CHAINS{1'b0}};
    end else begin
      chain_si_reg <= chain_si_next;
    end
  end

  assign chain_si = chain_si_reg;

endmodule
