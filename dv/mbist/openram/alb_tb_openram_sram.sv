// Bench wrapper of the PDK's OpenRAM sky130_sram_2kbyte_1rw1r_32x512_8 to the specification's
// SRAM wrapper contract: port 0 as the single port, read latency 1, read data held until the
// next read.
`timescale 1ns / 1ps

module alb_tb_openram_sram (
    input wire clk,
    input wire ce,
    input wire we,
    input wire [8:0] addr,
    input wire [31:0] wdata,
    input wire [31:0] wmask,
    output wire [31:0] rdata
);

  wire [31:0] dout0;
  wire [31:0] dout1;  // the read-only port, unused
  wire [ 3:0] byte_mask;

  // The macro masks whole bytes; the contract's per-bit mask maps to it where each byte is all
  // ones or all zeros, which is all the controller writes.
  genvar k;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_byte
      assign byte_mask[k] = |wmask[8*k+:8];
    end
  endgenerate

  int mask_errors = 0;

  always @(posedge clk) begin
    if (ce === 1'b1 && we === 1'b1) begin
      for (int i = 0; i < 4; i++) begin
        assert (wmask[8*i+:8] === 8'h00 || wmask[8*i+:8] === 8'hFF)
        else begin
          mask_errors++;
          $error("alb_tb_openram_sram: write mask %h is not whole bytes", wmask);
        end
      end
    end
  end

  sky130_sram_2kbyte_1rw1r_32x512_8 #(
      .VERBOSE(0)
  ) u_macro (
      .clk0  (clk),
      .csb0  (~ce),
      .web0  (~we),
      .wmask0(byte_mask),
      .addr0 (addr),
      .din0  (wdata),
      .dout0 (dout0),
      .clk1  (clk),
      .csb1  (1'b1),
      .addr1 (9'd0),
      .dout1 (dout1)
  );

  // The macro drives its read data after the falling edge and X again just after the next
  // rising edge: the contract's sample point is that rising edge (read latency 1); a held copy
  // keeps the data until the next read.
  logic read_pending = 1'b0;  // a read was taken at the last rising edge
  logic [31:0] held;

  always @(posedge clk) begin
    if (read_pending) held <= dout0;
    read_pending <= (ce === 1'b1 && we === 1'b0);
  end

  assign rdata = read_pending ? dout0 : held;

endmodule
