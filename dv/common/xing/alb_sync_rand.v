// Verification model of alb_sync for the crossing bench: each bit change takes STAGES or
// STAGES + 1 cycles at random (first flop metastable, resolving to the old value), seeded by
// +seed=<n>. A bit that settled before a later change of the same bus samples cleanly. A bench
// may pin the choice: force_late = 0 never late, 1 always late, -1 random.

module alb_sync #(
    parameter integer WIDTH  = 1,
    parameter integer STAGES = 2
) (
    input wire clk,
    input wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  reg [WIDTH-1:0] first_reg;
  reg [WIDTH*STAGES-1:0] stages_reg;
  reg [WIDTH-1:0] d_seen;
  realtime change_time[WIDTH];
  realtime latest_change;
  realtime last_edge;
  integer unsigned rng;
  int force_late = -1;

  function automatic integer unsigned name_hash(input string name);
    integer unsigned h;
    h = 32'h811C_9DC5;
    for (int i = 0; i < name.len(); i++) h = (h ^ {24'h0, name[i]}) * 32'h0100_0193;
    return h;
  endfunction

  initial begin
    integer seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = name_hash($sformatf("%m")) ^ (seed * 32'h9E37_79B9);
    if (rng == 0) rng = 1;
    d_seen = d;
    latest_change = -1.0;
    last_edge = 0.0;
    for (int i = 0; i < WIDTH; i++) change_time[i] = -1.0;
  end

  always @(d) begin
    for (int i = 0; i < WIDTH; i++)
      if (d[i] !== d_seen[i]) begin
        change_time[i] = $realtime;
        latest_change = $realtime;
      end
    d_seen = d;
  end

  // Only the newest change since the previous edge (a change at that edge included) can be
  // caught mid-transition; older changes of other bits have settled.
  always @(posedge clk) begin
    for (int i = 0; i < WIDTH; i++) begin
      if (d[i] !== first_reg[i] && change_time[i] >= last_edge &&
          change_time[i] == latest_change) begin
        rng = rng ^ (rng << 13);
        rng = rng ^ (rng >> 17);
        rng = rng ^ (rng << 5);
        if (force_late == 0 || (force_late < 0 && !rng[7])) first_reg[i] <= d[i];
        // else metastable: keeps the old value one cycle
      end else begin
        first_reg[i] <= d[i];
      end
    end
    last_edge = $realtime;
  end

  generate
    if (STAGES > 1) begin : g_chain
      always @(posedge clk) begin
        stages_reg <= {stages_reg[WIDTH*(STAGES-1)-1:0], first_reg};
      end
      assign q = stages_reg[WIDTH*(STAGES-1)-1-:WIDTH];
    end else begin : g_single
      assign q = first_reg;
    end
  endgenerate

endmodule
