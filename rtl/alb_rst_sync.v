// Reset synchronizer wrapper: asserts asynchronously, releases after two edges of clk.

module alb_rst_sync (
    input  wire clk,
    input  wire arst_n,
    output wire rst_n
);

  reg [1:0] sync_reg;

  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      sync_reg <= 2'b00;
    end else begin
      sync_reg <= {sync_reg[0], 1'b1};
    end
  end

  assign rst_n = sync_reg[1];

endmodule
