// Checker on a collar's compare inputs (its read register): no X or Z in the read data or the
// expected word of a valid read. Counts the reads it saw, so a run that compares nothing shows.
`timescale 1ns / 1ps

module alb_tb_compare_x_checker #(
    parameter integer WIDTH = 32
) (
    input wire clk,
    input wire rst_n,
    input wire valid,
    input wire [WIDTH-1:0] read_data,
    input wire [WIDTH-1:0] expected
);

  int reads = 0;
  int violations = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      assert (!$isunknown(valid))
      else begin
        violations++;
        $error("compare: read register valid is unknown");
      end
      if (valid === 1'b1) begin
        reads++;
        assert (!$isunknown(read_data) && !$isunknown(expected))
        else begin
          violations++;
          $error("compare: X or Z reaches the compare, read %h expected %h", read_data, expected);
        end
      end
    end
  end

endmodule
