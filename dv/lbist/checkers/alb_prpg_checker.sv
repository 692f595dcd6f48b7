// Bound checker of alb_prpg: the lock-up stage is 0 in reset and when disabled and takes the flush
// bits in a flush; the LFSR loads the seed, steps as specified and never falls to 0.

module alb_prpg_checker #(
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
    cfg_seed,
    cfg_poly,
    prpg_load,
    pattern_shift,
    si_enable,
    si_flush,
    flush_bits,
    chain_si,
    lfsr
);

  `include "alb_lbist_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [PRPG_W-1:0] cfg_seed;
  input wire [PRPG_W-1:0] cfg_poly;
  input wire prpg_load;
  input wire pattern_shift;
  input wire si_enable;
  input wire si_flush;
  input wire [NUM_CHAINS-1:0] flush_bits;
  input wire [NUM_CHAINS-1:0] chain_si;
  input wire [PRPG_W-1:0] lfsr;  // internal: the LFSR state

  // What the falling-edge lock-up stage saw, checked at the next rising edge.
  reg rst_at_fall = 1'b0;
  reg off_at_fall = 1'b0;
  reg flush_at_fall = 1'b0;
  reg [NUM_CHAINS-1:0] flush_bits_at_fall;

  always @(negedge clk) begin
    rst_at_fall <= !rst_n;
    off_at_fall <= !si_enable;
    flush_at_fall <= si_enable && si_flush;
    flush_bits_at_fall <= flush_bits;
  end

  a_si_zero_in_reset :
  assert property (@(posedge clk) rst_at_fall |-> (chain_si == '0));

  a_si_zero_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) off_at_fall |-> (chain_si == '0));

  a_si_flush_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_at_fall |-> (chain_si == flush_bits_at_fall));

  // ---------------------------------------------------------------- LFSR (Pattern source)
  function automatic [PRPG_W-1:0] lfsr_step(input [PRPG_W-1:0] s, input [PRPG_W-1:0] poly);
    lfsr_step = {s[PRPG_W-2:0], 1'b0} ^ (s[PRPG_W-1] ? poly : {PRPG_W{1'b0}});
  endfunction

  a_lfsr_load :
  assert property (@(posedge clk) disable iff (!rst_n) prpg_load |=> (lfsr == $past(cfg_seed)));

  a_lfsr_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prpg_load && pattern_shift |=> (lfsr == lfsr_step($past(lfsr), $past(cfg_poly))));

  a_lfsr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prpg_load && !pattern_shift |=> $stable(lfsr));

  // With c0 = 1 the step is invertible, so a nonzero state stays nonzero.
  a_lfsr_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lfsr != '0) && !prpg_load && (!pattern_shift || cfg_poly[0]) |=> (lfsr != '0));

  c_lfsr_step :
  cover property (@(posedge clk) disable iff (!rst_n) pattern_shift && si_enable && !si_flush);

endmodule
