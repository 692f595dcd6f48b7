// Reset synchronizer wrapper: asserts asynchronously, releases after two edges of clk.

module alb_rst_sync (
    input  wire clk,
    input  wire arst_n,
    output wire rst_n
);

  // Two separate flops: the second drives asynchronous resets, so it must not share a vector
  // with the metastable first stage.
  reg meta_reg;
  reg sync_reg;

  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      meta_reg <= 1'b0;
    end else begin
      meta_reg <= 1'b1;
    end
  end

  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      sync_reg <= 1'b0;
    end else begin
      sync_reg <= meta_reg;
    end
  end

  assign rst_n = sync_reg;

endmodule
