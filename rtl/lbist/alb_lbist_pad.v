// Alphecca-LBIST, pad configuration: binds the parameters of alb_lbist.

module alb_lbist_pad (
    input wire clk,
    input wire rst_n,
    input wire tck,
    input wire tms,
    input wire tdi,
    input wire trst_n,
    output wire tdo,
    output wire tdo_en,
    output wire scan_en,
    output wire [0:0] clk_en,
    output wire [3:0] chain_si,
    input wire [3:0] chain_so,
    output wire lbist_active
);

  alb_lbist #(
      .NUM_CHAINS(4),
      .MAX_CHAIN_LEN(64),
      .PRPG_W(32),
      .MISR_W(32),
      .NUM_DOMAINS(1),
      .MASK_ENTRIES(4),
      .CKPT_DEPTH(8),
      .PATTERN_W(16),
      .IDCODE(32'h1A1B_0001)
  ) u_lbist (
      .clk(clk),
      .rst_n(rst_n),
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .scan_en(scan_en),
      .clk_en(clk_en),
      .chain_si(chain_si),
      .chain_so(chain_so),
      .lbist_active(lbist_active)
  );

endmodule
