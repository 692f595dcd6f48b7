// Latch-based clock-gate model for the top-level bench: the enable is latched while clk is low,
// so a pulse on en in cycle t gates the clk edge that ends cycle t.

module alb_tb_icg (
    input  wire clk,
    input  wire en,
    output wire gclk
);

  logic en_latched;

  always_latch begin
    if (!clk) en_latched = en;  // transparent low, closed while clk is high
  end

  assign gclk = clk & en_latched;

endmodule
