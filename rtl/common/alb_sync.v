// Multi-flop synchronizer wrapper: the one place a signal enters another clock domain bit by bit.
// Not reset: it follows its input within STAGES cycles.

module alb_sync #(
    parameter integer WIDTH  = 1,
    parameter integer STAGES = 2
) (
    input wire clk,
    input wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  reg [WIDTH*STAGES-1:0] stages_reg;

  generate
    if (STAGES > 1) begin : g_chain
      always @(posedge clk) begin
        stages_reg <= {stages_reg[WIDTH*(STAGES-1)-1:0], d};
      end
    end else begin : g_single
      always @(posedge clk) begin
        stages_reg <= d;
      end
    end
  endgenerate

  assign q = stages_reg[WIDTH*STAGES-1-:WIDTH];

endmodule
