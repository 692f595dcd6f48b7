// Behavioural scan chain for the top-level bench: muxed-D cells on a gated clock that shift with
// scan_en high and apply the capture function of the verification plan with scan_en low, with
// scan-path defects, X sources and response errors selected by plusargs keyed by chain index.

// The few cell outputs that another chain's defect reads: a bridged cell, the cell before a
// neighbour-fed cell.
package alb_tb_chain_pkg;
  localparam integer CHAINS_MAX = 64;
  logic bridge_bit[CHAINS_MAX];  // stored value of the chain's bridged cell
  logic steal_bit[CHAINS_MAX];  // what the chain's cell I takes in shift, for a neighbour's cell I
endpackage

// Plusargs of chain C (absent means no defect):
//   +chainC_stuck=V +chainC_stuck_cell=I   cell I output stuck at V (default cell 0)
//   +chainC_break_pattern=P                the stuck fault appears after the capture of pattern P
//   +chainC_invert_cell=I                  inverter on the scan path into cell I
//   +chainC_bridge=D +chainC_bridge_cell=I +chainC_bridge_kind=and|or
//                                          cell I shorted to cell I of chain D (give it on both)
//   +chainC_steal=D:I +chainD_donor=I      cell I has SE stuck at 0; in shift it takes what chain
//                                          D's cell I takes (chain D's cell I-1, or D's scan-in)
//   +chainC_x_first=F +chainC_x_last=G     unknown scan-out in the unloads of patterns F..G:
//                                          a random stream seeded by +x_seed, 1'bx with +x_unknown
//   +chainC_flip_pattern=P +chainC_flip_cell=I   cell I's captured bit of pattern P inverted
// Patterns are counted by capture windows after the first flush (one run per simulation), so the
// random enables before reset do not count.
module alb_tb_chain #(
    parameter integer CHAIN_INDEX = 0,
    parameter integer MAX_CELLS   = 1100
) (
    input wire gclk,
    input wire scan_en,
    input wire si,
    input wire [15:0] length,  // cells in use, 1..MAX_CELLS, set by the bench at run time
    output wire so
);

  import alb_tb_chain_pkg::*;

  localparam integer NONE = -1;

  initial begin
    if (CHAIN_INDEX >= CHAINS_MAX)
      $fatal(1, "alb_tb_chain: chain %0d beyond the package", CHAIN_INDEX);
  end

  // ---------------------------------------------------------------- defect settings
  integer stuck_value = NONE;
  integer stuck_cell = 0;
  integer break_pattern = NONE;
  integer invert_cell = NONE;
  integer bridge_chain = NONE;
  integer bridge_cell = 0;
  logic bridge_or = 1'b0;
  integer steal_chain = NONE;
  integer steal_cell = 0;
  integer donor_cell = NONE;  // a neighbour's cell I steals from this chain: I, else NONE
  integer x_first = NONE;
  integer x_last = NONE;
  logic x_unknown = 1'b0;
  logic [31:0] x_state = 32'd1;
  integer flip_pattern = NONE;
  integer flip_cell = 0;
  logic stuck_on = 1'b0;  // stuck fault in effect

  function automatic string key(input string name);
    return $sformatf("chain%0d_%s=", CHAIN_INDEX, name);
  endfunction

  initial begin : read_plusargs
    string text;
    integer seed;
    integer n;
    void'($value$plusargs({key("stuck"), "%d"}, stuck_value));
    void'($value$plusargs({key("stuck_cell"), "%d"}, stuck_cell));
    void'($value$plusargs({key("break_pattern"), "%d"}, break_pattern));
    void'($value$plusargs({key("invert_cell"), "%d"}, invert_cell));
    void'($value$plusargs({key("bridge"), "%d"}, bridge_chain));
    void'($value$plusargs({key("bridge_cell"), "%d"}, bridge_cell));
    if ($value$plusargs({key("bridge_kind"), "%s"}, text)) bridge_or = (text == "or");
    if ($value$plusargs({key("steal"), "%s"}, text)) begin
      n = $sscanf(text, "%d:%d", steal_chain, steal_cell);
      if (n != 2) $fatal(1, "chain %0d: steal wants D:I, got %0s", CHAIN_INDEX, text);
    end
    void'($value$plusargs({key("donor"), "%d"}, donor_cell));
    void'($value$plusargs({key("x_first"), "%d"}, x_first));
    void'($value$plusargs({key("x_last"), "%d"}, x_last));
    x_unknown = $test$plusargs("x_unknown");
    seed = 1;
    void'($value$plusargs("x_seed=%d", seed));
    // one stream per chain; the runner's model starts from the same state
    x_state = seed[31:0] ^ (32'h9E37_79B9 * (CHAIN_INDEX + 1));
    if (x_state == 0) x_state = 32'd1;
    void'($value$plusargs({key("flip_pattern"), "%d"}, flip_pattern));
    void'($value$plusargs({key("flip_cell"), "%d"}, flip_cell));
    stuck_on = (stuck_value != NONE && break_pattern == NONE);
    if (stuck_value > 1 || stuck_cell >= MAX_CELLS || invert_cell >= MAX_CELLS ||
        bridge_cell >= MAX_CELLS || steal_cell >= MAX_CELLS || flip_cell >= MAX_CELLS ||
        bridge_chain >= CHAINS_MAX || steal_chain >= CHAINS_MAX)
      $fatal(1, "chain %0d: defect setting out of range", CHAIN_INDEX);
  end

  function automatic logic [31:0] xorshift32(input logic [31:0] s);
    logic [31:0] t;
    t = s ^ (s << 13);
    t = t ^ (t >> 17);
    return t ^ (t << 5);
  endfunction

  // ---------------------------------------------------------------- cell outputs
  logic [MAX_CELLS-1:0] cells;  // stored values
  logic [MAX_CELLS-1:0] eff;

  always @* begin
    eff = cells;
    if (bridge_chain != NONE) begin
      if (bridge_or) eff[bridge_cell] = cells[bridge_cell] | bridge_bit[bridge_chain];
      else eff[bridge_cell] = cells[bridge_cell] & bridge_bit[bridge_chain];
    end
    if (stuck_on) eff[stuck_cell] = stuck_value[0];
  end

  always @* if (bridge_chain != NONE) bridge_bit[CHAIN_INDEX] = cells[bridge_cell];
  always @* begin
    if (donor_cell == 0) steal_bit[CHAIN_INDEX] = si;
    else if (donor_cell > 0) steal_bit[CHAIN_INDEX] = eff[donor_cell-1];
  end

  // ---------------------------------------------------------------- shift and capture
  localparam integer ARM_SHIFTS = 16;  // a flush has at least MAX_CHAIN_LEN + 16 shifts in a row
  integer shift_run = 0;
  logic armed = 1'b0;  // a flush was seen: capture windows are patterns
  integer pattern = NONE;  // pattern of the latest capture window
  logic in_capture = 1'b0;
  integer capture_edge = 0;  // edges of this capture window: launch, capture
  integer unload_left = 0;  // shifts left in the unload of that pattern
  logic x_on = 1'b0;
  logic x_bit = 1'b0;

  always @(posedge gclk) begin : cells_update
    logic [MAX_CELLS-1:0] next;
    integer i;
    integer cell_count;
    cell_count = {16'd0, length};
    next = eff;
    if (scan_en === 1'b1) begin
      if (shift_run < ARM_SHIFTS) shift_run <= shift_run + 1;
      else armed <= 1'b1;
      next = {eff[MAX_CELLS-2:0], si};  // cell 0 nearest chain_si
      if (invert_cell != NONE) next[invert_cell] = ~next[invert_cell];
      if (steal_chain != NONE) next[steal_cell] = steal_bit[steal_chain];
      in_capture <= 1'b0;
      if (unload_left > 0) begin
        unload_left <= unload_left - 1;
        if (unload_left == 1) begin
          x_on <= 1'b0;
        end else if (x_on) begin
          x_state = xorshift32(x_state);
          x_bit <= x_unknown ? 1'bx : x_state[0];
        end
      end
    end else if (scan_en === 1'b0) begin
      shift_run <= 0;
      for (i = 0; i < cell_count; i = i + 1) begin
        next[i] = eff[(i+1)%cell_count] ^ (eff[i] & eff[(i+2)%cell_count])
            ^ (((CHAIN_INDEX + i) % 3) == 0);
      end
      if (!in_capture && armed) begin
        // launch edge: a new pattern's capture window; its unload follows
        pattern <= pattern + 1;
        in_capture <= 1'b1;
        capture_edge <= 1;
        unload_left <= cell_count;
        if (x_first != NONE && pattern + 1 >= x_first && pattern + 1 <= x_last) begin
          x_state = xorshift32(x_state);
          x_on  <= 1'b1;
          x_bit <= x_unknown ? 1'bx : x_state[0];
        end
      end else if (in_capture) begin
        capture_edge <= capture_edge + 1;
        if (capture_edge == 1) begin  // capture edge of this pattern
          if (pattern == flip_pattern) next[flip_cell] = ~next[flip_cell];
          if (stuck_value != NONE && pattern == break_pattern) stuck_on <= 1'b1;
        end
      end
    end
    cells <= next;
  end

  assign so = (length == 0) ? 1'b0 : x_on ? x_bit : eff[length-1];

endmodule
