// Index of the set bit of a one-hot chain vector (0 when none is set), included inside alb_diag's
// units after alb_lbist_defs.vh: an OR of the indices of the set bits, so no priority logic.

function automatic [CHAIN_IDX_W-1:0] onehot_chain_index;
  input [NUM_CHAINS-1:0] onehot;
  integer chain;
  begin
    onehot_chain_index = {CHAIN_IDX_W{1'b0}};
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin
      onehot_chain_index = onehot_chain_index |
          ({CHAIN_IDX_W{onehot[chain]}} & chain[CHAIN_IDX_W-1:0]);
    end
  end
endfunction
