// Chain and fixture harness of tb_alb_top: the clk generator, a clock gate per domain, and behind
// chain_so the behavioural chain models or, with +fixture, the multiplier fixture (both are built,
// so one binary runs either).

  wire [NUM_DOMAINS-1:0] gclk;
  logic [15:0] chain_cells[NUM_CHAINS];
  logic use_fixture;  // +fixture, read with the case file
  wire [NUM_CHAINS-1:0] model_so;
  wire [NUM_CHAINS-1:0] fixture_so;
  wire [NUM_DOMAINS-1:0] model_gclk;
  wire [NUM_DOMAINS-1:0] fixture_gclk;

  // The harness not in use gets no clock, so it costs no simulation time.
  assign model_gclk = use_fixture ? {NUM_DOMAINS{1'b0}} : gclk;
  assign fixture_gclk = use_fixture ? gclk : {NUM_DOMAINS{1'b0}};
  assign chain_so = use_fixture ? fixture_so : model_so;

  genvar gd;
  genvar gc;
  generate
    for (gd = 0; gd < NUM_DOMAINS; gd = gd + 1) begin : g_icg
      alb_tb_icg u_icg (
          .clk (clk),
          .en  (clk_en[gd]),
          .gclk(gclk[gd])
      );
    end

    for (gc = 0; gc < NUM_CHAINS; gc = gc + 1) begin : g_chain
      alb_tb_chain #(
          .CHAIN_INDEX(gc),
          .MAX_CELLS  (MAX_CELLS)
      ) u_chain (
          .gclk(model_gclk[gc%NUM_DOMAINS]),
          .scan_en(scan_en),
          .si(chain_si[gc]),
          .length(chain_cells[gc]),
          .so(model_so[gc])
      );
    end

    if (HAS_FIXTURE) begin : g_fixture
      alb_fx_top #(
          .WIDTH(FX_WIDTH),
          .NUM_CHAINS(NUM_CHAINS),
          .CHAIN_LEN(FX_CHAIN_LEN),
          .NUM_DOMAINS(NUM_DOMAINS)
      ) u_fixture (
          .gclk(fixture_gclk),
          .scan_en(scan_en),
          .chain_si(chain_si),
          .chain_so(fixture_so)
      );
    end else begin : g_no_fixture
      assign fixture_so = {NUM_CHAINS{1'b0}};
    end
  endgenerate

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_NS) clk = ~clk;
  end
