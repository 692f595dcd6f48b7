// Bound checker of alb_cmp, bound in alb_lbist, which also has the run state: no unknown on an
// unmasked scan-out bit entering the MISR, one mask entry per ADD strobe, MASK_FULL only for an
// ADD on a full table, and final_compared (the PASS condition) set only in COMPARE, cleared by RUN.

module alb_cmp_checker #(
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
    so_sample,
    misr_step,
    wr_mask,
    wr_payload,
    run_active,
    run_start,
    run_state,
    mask_full_err,
    final_compared,
    mask_vec,
    mask_count,
    ckpt_compare
);

  `include "alb_lbist_defs.vh"

  localparam integer COUNT_W = $clog2(MASK_ENTRIES + 1);

  input wire clk;
  input wire rst_n;
  input wire [NUM_CHAINS-1:0] so_sample;
  input wire misr_step;
  input wire wr_mask;
  input wire [PAYLOAD_W-1:0] wr_payload;
  input wire run_active;
  input wire run_start;
  input wire [STATE_W-1:0] run_state;  // alb_seq's
  input wire mask_full_err;
  input wire final_compared;
  // internal: mask vector of the current unload, mask table fill count, checkpoint compare stage
  input wire [NUM_CHAINS-1:0] mask_vec;
  input wire [COUNT_W-1:0] mask_count;
  input wire ckpt_compare;

  wire [NUM_CHAINS-1:0] so_unmasked = so_sample & ~mask_vec;  // X & 0 = 0
  wire [NUM_CHAINS-1:0] so_masked = so_sample & mask_vec;
  wire mask_add = wr_mask && !run_active && (wr_payload[MASK_OP_LSB+:MASK_OP_W] == MASK_OP_ADD);
  wire table_full = (mask_count == MASK_ENTRIES[COUNT_W-1:0]);

  // ---------------------------------------------------------------- unknowns (four-state only)
`ifdef __ICARUS__
  // Icarus has no concurrent assertions: the same check and cover as immediate ones.
  integer masked_x_hits = 0;

  always @(posedge clk) begin
    if (rst_n && misr_step) begin
      a_so_known_unmasked : assert (!$isunknown(so_unmasked))
      else $error("a_so_known_unmasked: unknown unmasked scan-out bit %b", so_unmasked);
      if ($isunknown(so_masked)) masked_x_hits = masked_x_hits + 1;
    end
  end

  final $display("alb_cmp_checker: c_masked_x hit %0d times", masked_x_hits);
`else
  a_so_known_unmasked :
  assert property (@(posedge clk) disable iff (!rst_n) misr_step |-> !$isunknown(so_unmasked));

  c_masked_x :
  cover property (@(posedge clk) disable iff (!rst_n) misr_step && $isunknown(so_masked));

  // ---------------------------------------------------------------- mask table
  a_one_add_per_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mask_count > $past(mask_count)) |->
          (mask_count == $past(mask_count) + 1'b1) && $past(mask_add));

  a_mask_full_only_on_add :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_full_err |-> $past(mask_add) && $past(table_full));

  a_mask_full_on_full_add :
  assert property (@(posedge clk) disable iff (!rst_n) mask_add && table_full |=> mask_full_err);

  // ---------------------------------------------------------------- verdict input
  // A register: the edge that sets it is taken in COMPARE (a STOP on that edge shows ABORT in
  // the cycle it rises).
  a_final_compared_rises_in_compare :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(final_compared) |-> ($past(run_state) == ST_COMPARE));

  a_final_compared_held_until_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(final_compared) |-> $past(run_start || !rst_n));

  c_final_compared :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(final_compared));

  // ---------------------------------------------------------------- cover points
  c_checkpoint_compare :
  cover property (@(posedge clk) disable iff (!rst_n) ckpt_compare);

  c_mask_full :
  cover property (@(posedge clk) disable iff (!rst_n) mask_full_err);
`endif

endmodule
