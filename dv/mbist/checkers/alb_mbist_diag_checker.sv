// Bound checker of alb_mbist_diag, on its ports: the drain takes one record a cycle from the
// lowest-index non-empty FIFO, never pops an empty one, and nothing is dropped in log mode all.

module alb_mbist_diag_checker #(
    parameter integer NUM_MEMS = 4,
    parameter integer ADDR_W = 12,
    parameter integer DATA_W = 32,
    parameter integer ROW_W = 9,
    parameter integer SPARE_ROWS_MAX = 2,
    parameter integer SPARE_IOS_MAX = 1,
    parameter integer USER_ELEMENTS = 16,
    parameter integer FAIL_LOG_DEPTH = 16
) (
    clk,
    rst_n,
    cfg_log_all,
    state,
    fifo_drop,
    fifo_valid,
    fifo_pop
);

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_log_all;
  input wire [STATE_W-1:0] state;
  input wire [NUM_MEMS-1:0] fifo_drop;
  input wire [NUM_MEMS-1:0] fifo_valid;
  input wire [NUM_MEMS-1:0] fifo_pop;

  wire [NUM_MEMS-1:0] lowest_valid = fifo_valid & ~(fifo_valid - 1'b1);
  wire in_run = (state >= ST_CHECK) && (state <= ST_VERIFY);

  a_pop_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fifo_pop));

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_pop & ~fifo_valid) == '0);

  a_pop_lowest_index :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_pop != '0) |-> (fifo_pop == lowest_valid));

  a_no_drop_in_log_all :
  assert property (@(posedge clk) disable iff (!rst_n) in_run && cfg_log_all |-> (fifo_drop == '0));

  c_pop_while_other_waits :
  cover property (@(posedge clk) disable iff (!rst_n) (fifo_pop != '0) && (fifo_valid != lowest_valid));

endmodule
