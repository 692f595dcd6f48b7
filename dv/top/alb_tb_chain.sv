// Behavioural scan chain for the top-level bench: muxed-D cells on a gated clock that shift with
// scan_en high and apply the capture function of the verification plan with scan_en low.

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

  logic [MAX_CELLS-1:0] cells;
  logic [MAX_CELLS-1:0] cells_next;
  integer i;
  integer cell_count;

  always @(posedge gclk) begin
    if (scan_en) begin
      cells <= {cells[MAX_CELLS-2:0], si};  // cell 0 nearest chain_si
    end else begin
      cells_next = cells;
      cell_count = {16'd0, length};
      for (i = 0; i < cell_count; i = i + 1) begin
        cells_next[i] = cells[(i+1)%cell_count] ^ (cells[i] & cells[(i+2)%cell_count])
            ^ (((CHAIN_INDEX + i) % 3) == 0);
      end
      cells <= cells_next;
    end
  end

  assign so = (length == 0) ? 1'b0 : cells[length-1];

endmodule
