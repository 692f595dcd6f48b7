// Algorithm store of the MBIST controller: the built-in March algorithms as a constant table and
// the user element table in flops. Presents the element at the controller's index and the one
// after it (wrapping to element 0), so element, background and pass changes cost no cycle.

module alb_mbist_algo #(
    /* verilator lint_off UNUSEDPARAM */  // every unit takes the configuration maxima
    parameter integer NUM_MEMS = 4,
    parameter integer ADDR_W = 12,
    parameter integer DATA_W = 32,
    parameter integer ROW_W = 9,
    parameter integer SPARE_ROWS_MAX = 2,
    parameter integer SPARE_IOS_MAX = 1,
    parameter integer USER_ELEMENTS = 16,
    parameter integer FAIL_LOG_DEPTH = 16
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    wr_algo,
    wr_payload,
    cfg_applied,
    run_active,
    run_algo,
    run_pause,
    elem_idx,
    cur_elem,
    cur_last,
    next_elem,
    next_idx,
    next_last,
    user_len,
    user_bad
);

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  localparam integer USER_LEN_W = USER_IDX_W + 1;  // n = 0 .. USER_ELEMENTS
  localparam integer OPF_W = 2;  // one op of an element: write bit, data bit

  input wire clk;
  input wire rst_n;
  input wire wr_algo;  // ALGO strobe from the crossing
  input wire [PAYLOAD_W-1:0] wr_payload;
  input wire cfg_applied;  // an applied CONFIG clears the user table
  input wire run_active;  // CHECK .. ABORT: ALGO writes are not applied
  input wire [ALGO_W-1:0] run_algo;  // CONFIG.algo, static during a run
  input wire [PAUSE_W-1:0] run_pause;  // CONFIG.pause: p of the Retention pauses
  input wire [ELEM_IDX_W-1:0] elem_idx;  // controller's current element index
  output reg [ELEM_W-1:0] cur_elem;  // element at elem_idx
  output wire cur_last;  // elem_idx is the algorithm's last element
  output reg [ELEM_W-1:0] next_elem;  // element at next_idx
  output wire [ELEM_IDX_W-1:0] next_idx;  // elem_idx + 1, or 0 after the last element
  output wire next_last;  // next_idx is the last element
  output wire [USER_LEN_W-1:0] user_len;  // n of the user table
  output wire user_bad;  // a user pause element below n has p > PAUSE_MAX

  // ---------------------------------------------------------------- built-in table
  localparam ORDER_UP = 1'b0;
  localparam ORDER_DOWN = 1'b1;
  localparam [OPF_W-1:0] OPF_WRITE = 1 << OPF_WRITE_BIT;
  localparam [OPF_W-1:0] OPF_ONE = 1 << OPF_DATA_BIT;
  localparam [OPF_W-1:0] OP_R0 = {OPF_W{1'b0}};
  localparam [OPF_W-1:0] OP_W0 = OPF_WRITE;
  localparam [OPF_W-1:0] OP_R1 = OPF_ONE;
  localparam [OPF_W-1:0] OP_W1 = OPF_WRITE | OPF_ONE;

  localparam [OP_IDX_W-1:0] ONE_OP = 0;  // the element's op count - 1
  localparam [OP_IDX_W-1:0] TWO_OPS = 1;
  localparam [OP_IDX_W-1:0] FOUR_OPS = 3;
  localparam [OP_IDX_W-1:0] FIVE_OPS = 4;

  // A March element, op0 first; op slots past the last stay 0.
  function [ELEM_W-1:0] march_elem;
    input order;
    input [OP_IDX_W-1:0] last_op;
    input [OPF_W-1:0] op0;
    input [OPF_W-1:0] op1;
    input [OPF_W-1:0] op2;
    input [OPF_W-1:0] op3;
    input [OPF_W-1:0] op4;
    begin
      march_elem = {ELEM_W{1'b0}};
      march_elem[ELEM_DOWN_BIT] = order;
      march_elem[ELEM_NOPS_LSB+:OP_IDX_W] = last_op;
      march_elem[ELEM_OPS_LSB+:5*OPF_W] = {op4, op3, op2, op1, op0};
    end
  endfunction

  // The elements of the built-in algorithms; the any-order elements run up.
  localparam [ELEM_W-1:0] ANY_W0 = march_elem(ORDER_UP, ONE_OP, OP_W0, OP_R0, OP_R0, OP_R0, OP_R0);
  localparam [ELEM_W-1:0] ANY_R0 = march_elem(ORDER_UP, ONE_OP, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0);
  localparam [ELEM_W-1:0] UP_R1 = march_elem(ORDER_UP, ONE_OP, OP_R1, OP_R0, OP_R0, OP_R0, OP_R0);
  localparam [ELEM_W-1:0] UP_R0_W1 = march_elem(
      ORDER_UP, TWO_OPS, OP_R0, OP_W1, OP_R0, OP_R0, OP_R0
  );
  localparam [ELEM_W-1:0] UP_R1_W0 = march_elem(
      ORDER_UP, TWO_OPS, OP_R1, OP_W0, OP_R0, OP_R0, OP_R0
  );
  localparam [ELEM_W-1:0] DOWN_R0_W1 = march_elem(
      ORDER_DOWN, TWO_OPS, OP_R0, OP_W1, OP_R0, OP_R0, OP_R0
  );
  localparam [ELEM_W-1:0] DOWN_R1_W0 = march_elem(
      ORDER_DOWN, TWO_OPS, OP_R1, OP_W0, OP_R0, OP_R0, OP_R0
  );
  localparam [ELEM_W-1:0] UP_R0_R0_W0_R0_W1 = march_elem(
      ORDER_UP, FIVE_OPS, OP_R0, OP_R0, OP_W0, OP_R0, OP_W1
  );
  localparam [ELEM_W-1:0] UP_R1_R1_W1_R1_W0 = march_elem(
      ORDER_UP, FIVE_OPS, OP_R1, OP_R1, OP_W1, OP_R1, OP_W0
  );
  localparam [ELEM_W-1:0] DOWN_R0_R0_W0_R0_W1 = march_elem(
      ORDER_DOWN, FIVE_OPS, OP_R0, OP_R0, OP_W0, OP_R0, OP_W1
  );
  localparam [ELEM_W-1:0] DOWN_R1_R1_W1_R1_W0 = march_elem(
      ORDER_DOWN, FIVE_OPS, OP_R1, OP_R1, OP_W1, OP_R1, OP_W0
  );
  localparam [ELEM_W-1:0] UP_R1_W0_R0_W1 = march_elem(
      ORDER_UP, FOUR_OPS, OP_R1, OP_W0, OP_R0, OP_W1, OP_R0
  );
  localparam [ELEM_W-1:0] UP_R0_W1_R1_W0 = march_elem(
      ORDER_UP, FOUR_OPS, OP_R0, OP_W1, OP_R1, OP_W0, OP_R0
  );

  localparam [ELEM_IDX_W-1:0] ELEM_0 = 0;
  localparam [ELEM_IDX_W-1:0] ELEM_1 = 1;
  localparam [ELEM_IDX_W-1:0] ELEM_2 = 2;
  localparam [ELEM_IDX_W-1:0] ELEM_3 = 3;
  localparam [ELEM_IDX_W-1:0] ELEM_4 = 4;
  localparam [ELEM_IDX_W-1:0] ELEM_5 = 5;

  // Retention's pause element: 2^p cycles, p from CONFIG.
  reg [ELEM_W-1:0] retention_pause;
  always @* begin
    retention_pause = {ELEM_W{1'b0}};
    retention_pause[ELEM_PAUSE_BIT] = 1'b1;
    retention_pause[ELEM_P_LSB+:PAUSE_W] = run_pause;
  end

  function [ELEM_W-1:0] builtin_elem;
    input [ALGO_W-1:0] algo;
    input [ELEM_IDX_W-1:0] idx;
    input [ELEM_W-1:0] pause_elem;
    begin
      case ({
        algo, idx
      })
        // MATS+: any(w0); up(r0,w1); down(r1,w0)
        {ALGO_MATS_PLUS, ELEM_0} : builtin_elem = ANY_W0;
        {ALGO_MATS_PLUS, ELEM_1} : builtin_elem = UP_R0_W1;
        {ALGO_MATS_PLUS, ELEM_2} : builtin_elem = DOWN_R1_W0;
        // March C-: any(w0); up(r0,w1); up(r1,w0); down(r0,w1); down(r1,w0); any(r0)
        {ALGO_MARCH_C_MINUS, ELEM_0} : builtin_elem = ANY_W0;
        {ALGO_MARCH_C_MINUS, ELEM_1} : builtin_elem = UP_R0_W1;
        {ALGO_MARCH_C_MINUS, ELEM_2} : builtin_elem = UP_R1_W0;
        {ALGO_MARCH_C_MINUS, ELEM_3} : builtin_elem = DOWN_R0_W1;
        {ALGO_MARCH_C_MINUS, ELEM_4} : builtin_elem = DOWN_R1_W0;
        {ALGO_MARCH_C_MINUS, ELEM_5} : builtin_elem = ANY_R0;
        // March SS
        {ALGO_MARCH_SS, ELEM_0} : builtin_elem = ANY_W0;
        {ALGO_MARCH_SS, ELEM_1} : builtin_elem = UP_R0_R0_W0_R0_W1;
        {ALGO_MARCH_SS, ELEM_2} : builtin_elem = UP_R1_R1_W1_R1_W0;
        {ALGO_MARCH_SS, ELEM_3} : builtin_elem = DOWN_R0_R0_W0_R0_W1;
        {ALGO_MARCH_SS, ELEM_4} : builtin_elem = DOWN_R1_R1_W1_R1_W0;
        {ALGO_MARCH_SS, ELEM_5} : builtin_elem = ANY_R0;
        // March LR: any(w0); down(r0,w1); up(r1,w0,r0,w1); up(r1,w0); up(r0,w1,r1,w0); any(r0)
        {ALGO_MARCH_LR, ELEM_0} : builtin_elem = ANY_W0;
        {ALGO_MARCH_LR, ELEM_1} : builtin_elem = DOWN_R0_W1;
        {ALGO_MARCH_LR, ELEM_2} : builtin_elem = UP_R1_W0_R0_W1;
        {ALGO_MARCH_LR, ELEM_3} : builtin_elem = UP_R1_W0;
        {ALGO_MARCH_LR, ELEM_4} : builtin_elem = UP_R0_W1_R1_W0;
        {ALGO_MARCH_LR, ELEM_5} : builtin_elem = ANY_R0;
        // Retention: any(w0); pause; up(r0,w1); pause; up(r1)
        {ALGO_RETENTION, ELEM_0} : builtin_elem = ANY_W0;
        {ALGO_RETENTION, ELEM_1} : builtin_elem = pause_elem;
        {ALGO_RETENTION, ELEM_2} : builtin_elem = UP_R0_W1;
        {ALGO_RETENTION, ELEM_3} : builtin_elem = pause_elem;
        {ALGO_RETENTION, ELEM_4} : builtin_elem = UP_R1;
        default: builtin_elem = {ELEM_W{1'b0}};
      endcase
    end
  endfunction

  function [ELEM_IDX_W-1:0] builtin_last;
    input [ALGO_W-1:0] algo;
    begin
      case (algo)
        ALGO_MATS_PLUS: builtin_last = ELEM_2;
        ALGO_MARCH_C_MINUS, ALGO_MARCH_SS, ALGO_MARCH_LR: builtin_last = ELEM_5;
        ALGO_RETENTION: builtin_last = ELEM_4;
        default: builtin_last = ELEM_0;  // USER is separate; 6 and 7 fail CHECK
      endcase
    end
  endfunction

  // ---------------------------------------------------------------- user table
  localparam [31:0] USER_ELEMENTS_32 = USER_ELEMENTS;
  localparam [USER_LEN_W-1:0] USER_ELEMENTS_L = USER_ELEMENTS_32[USER_LEN_W-1:0];
  localparam [31:0] PAUSE_MAX_32 = PAUSE_MAX;
  localparam [PAUSE_W-1:0] PAUSE_MAX_P = PAUSE_MAX_32[PAUSE_W-1:0];

  reg [USER_ELEMENTS*ELEM_W-1:0] user_table_reg;
  reg [USER_LEN_W-1:0] user_len_reg;
  reg [USER_IDX_W-1:0] user_last_reg;  // n - 1 (0 while n = 0)
  reg user_bad_reg;
  integer e;

  wire [ALGO_OP_W-1:0] wr_op = wr_payload[ALG_OP_LSB+:ALGO_OP_W];
  wire [USER_IDX_W-1:0] wr_index = wr_payload[ALG_INDEX_LSB+:USER_IDX_W];
  wire wr_last = wr_payload[ALG_LAST_BIT];
  wire [ELEM_W-1:0] wr_elem = wr_payload[ALG_ELEM_LSB+:ELEM_W];
  wire wr_index_ok = ({1'b0, wr_index} < USER_ELEMENTS_L);
  wire table_write = wr_algo & ~run_active & (wr_op == ALGO_OP_WRITE) & wr_index_ok;
  wire table_clear = cfg_applied | (wr_algo & ~run_active & (wr_op == ALGO_OP_CLEAR));

  always @(posedge clk) begin
    if (!rst_n || table_clear) begin
      user_table_reg <= {(USER_ELEMENTS * ELEM_W) {1'b0}};
      user_len_reg   <= {USER_LEN_W{1'b0}};
      user_last_reg  <= {USER_IDX_W{1'b0}};
    end else if (table_write) begin
      for (e = 0; e < USER_ELEMENTS; e = e + 1) begin
        if (wr_index == e[USER_IDX_W-1:0]) begin
          user_table_reg[e*ELEM_W+:ELEM_W] <= wr_elem;
        end
      end
      if (wr_last) begin
        user_len_reg  <= {1'b0, wr_index} + 1'b1;
        user_last_reg <= wr_index;
      end
    end
  end

  // A pause past PAUSE_MAX among elements 0 .. n-1; the table is static during a run.
  reg user_bad_now;
  integer i;

  always @* begin
    user_bad_now = 1'b0;
    for (i = 0; i < USER_ELEMENTS; i = i + 1) begin
      if ((i < user_len_reg) && user_table_reg[i*ELEM_W+ELEM_PAUSE_BIT] &&
          (user_table_reg[i*ELEM_W+ELEM_P_LSB+:PAUSE_W] > PAUSE_MAX_P)) begin
        user_bad_now = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      user_bad_reg <= 1'b0;
    end else begin
      user_bad_reg <= user_bad_now;
    end
  end

  // ---------------------------------------------------------------- lookups
  wire run_user = (run_algo == ALGO_USER);
  /* verilator lint_off UNUSEDSIGNAL */  // zero extension to the element index
  wire [31:0] user_last_32 = {{(32 - USER_IDX_W) {1'b0}}, user_last_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ELEM_IDX_W-1:0] last_idx = run_user ? user_last_32[ELEM_IDX_W-1:0] : builtin_last(run_algo);

  assign cur_last  = (elem_idx == last_idx);
  assign next_idx  = cur_last ? {ELEM_IDX_W{1'b0}} : elem_idx + 1'b1;
  assign next_last = (next_idx == last_idx);

  // User entries by index: a decoded mux; an index past the table reads 0.
  reg [ELEM_W-1:0] cur_user;
  reg [ELEM_W-1:0] next_user;
  integer u;

  always @* begin
    cur_user  = {ELEM_W{1'b0}};
    next_user = {ELEM_W{1'b0}};
    for (u = 0; u < USER_ELEMENTS; u = u + 1) begin
      if (elem_idx == u[ELEM_IDX_W-1:0]) begin
        cur_user = user_table_reg[u*ELEM_W+:ELEM_W];
      end
      if (next_idx == u[ELEM_IDX_W-1:0]) begin
        next_user = user_table_reg[u*ELEM_W+:ELEM_W];
      end
    end
  end

  always @* begin
    if (run_user) begin
      cur_elem  = cur_user;
      next_elem = next_user;
    end else begin
      cur_elem  = builtin_elem(run_algo, elem_idx, retention_pause);
      next_elem = builtin_elem(run_algo, next_idx, retention_pause);
    end
  end

  assign user_len = user_len_reg;
  assign user_bad = user_bad_reg;

endmodule
