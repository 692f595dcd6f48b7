// Bound checker of alb_mbist_collar, on its ports: the functional mux out of test mode, no system
// request at m_ in test mode, and the fail FIFO's occupancy against the specification's full rule.

module alb_mbist_collar_checker #(
    parameter integer NUM_MEMS = 4,
    parameter integer ADDR_W = 12,
    parameter integer DATA_W = 32,
    parameter integer ROW_W = 9,
    parameter integer SPARE_ROWS_MAX = 2,
    parameter integer SPARE_IOS_MAX = 1,
    parameter integer USER_ELEMENTS = 16,
    parameter integer FAIL_LOG_DEPTH = 16,
    parameter integer MEM_ADDR_W = 12,
    parameter integer MEM_DATA_W = 32
) (
    clk,
    rst_n,
    s_ce,
    s_we,
    s_addr,
    s_wdata,
    s_wmask,
    s_rdata,
    m_ce,
    m_we,
    m_addr,
    m_wdata,
    m_wmask,
    m_rdata,
    test_en,
    op_valid,
    op_cancel,
    run_start,
    credit_ret,
    busy,
    fail_valid,
    fifo_drop,
    fifo_valid,
    fifo_pop
);

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire s_ce;
  input wire s_we;
  input wire [MEM_ADDR_W-1:0] s_addr;
  input wire [MEM_DATA_W-1:0] s_wdata;
  input wire [MEM_DATA_W-1:0] s_wmask;
  input wire [MEM_DATA_W-1:0] s_rdata;
  input wire m_ce;
  input wire m_we;
  input wire [MEM_ADDR_W-1:0] m_addr;
  input wire [MEM_DATA_W-1:0] m_wdata;
  input wire [MEM_DATA_W-1:0] m_wmask;
  input wire [MEM_DATA_W-1:0] m_rdata;
  input wire test_en;
  input wire op_valid;
  input wire op_cancel;
  input wire run_start;
  input wire [1:0] credit_ret;
  input wire busy;
  input wire fail_valid;
  input wire fifo_drop;
  input wire fifo_valid;
  input wire fifo_pop;

  localparam integer COUNT_W = 8;

  // ---------------------------------------------------------------- test mode
  // The test-mode flop loads test_en each cycle and resets with rst_n ("The collar").
  logic test_mode = 1'b0;
  always @(posedge clk) test_mode <= rst_n && test_en;

  a_transparent :
  assert property (@(posedge clk) disable iff (!rst_n)
      !test_mode |-> (m_ce == s_ce) && (m_we == s_we) && (m_addr == s_addr) &&
                     (m_wdata == s_wdata) && (m_wmask == s_wmask) && (s_rdata == m_rdata));

  a_rdata_zero_in_test_mode :
  assert property (@(posedge clk) disable iff (!rst_n) test_mode |-> (s_rdata == '0));

  // An access at m_ in test mode is a test op: the op bus carried it two cycles before
  // (collar input register, then the test op register).
  a_no_system_request_in_test_mode :
  assert property (@(posedge clk) disable iff (!rst_n) test_mode && m_ce |-> $past(
      op_valid && test_en && !op_cancel, 2
  ));

  // a cancel clears every valid bit: no test op at m_ from the next cycle on
  a_cancel_empties_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) test_mode && $past(op_cancel) |-> !m_ce);

  // ---------------------------------------------------------------- fail FIFO
  // Occupancy from the ports: a fail at the compare register enters at the next edge if, after
  // that edge's pop, there is room, else it is dropped; the FIFO is emptied by rst_n, a cancel
  // and RUN. Never above FIFO_DEPTH, no pop when empty, no push when full, a drop only when full.
  reg [COUNT_W-1:0] count = '0;
  wire clear = op_cancel || run_start;
  wire take = fifo_pop && fifo_valid;
  wire room = (count - (take ? 1 : 0)) < FIFO_DEPTH;
  wire push = fail_valid && !fifo_drop && !clear;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count <= '0;
    end else begin
      count <= count + (push ? 1 : 0) - (take ? 1 : 0);
    end
  end

  a_fifo_not_above_depth :
  assert property (@(posedge clk) disable iff (!rst_n) count <= FIFO_DEPTH);

  a_fifo_valid_is_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_valid == (count != '0));

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_valid);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || clear) push |-> room);

  a_drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || clear) fifo_drop == (fail_valid && !room));

  a_busy_with_records :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_valid || fail_valid |-> busy);

  a_credit_ret_legal :
  assert property (@(posedge clk) disable iff (!rst_n) credit_ret <= 2);

  // ---------------------------------------------------------------- cover points
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == FIFO_DEPTH);

  c_fifo_drop :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_drop);

endmodule
