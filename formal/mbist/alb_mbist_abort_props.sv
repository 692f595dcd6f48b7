// Proof harness of alb_mbist_seq: a STOP strobe in CHECK..VERIFY or DRAIN stops op issue and test
// mode at once and reaches IDLE, every SRAM released, within ABORT_CYCLES_MAX clk cycles.

module alb_mbist_abort_props #(
    parameter integer NUM_MEMS = 1,
    parameter integer ADDR_W = 8,
    parameter integer DATA_W = 8,
    parameter integer ROW_W = 6,
    parameter integer SPARE_ROWS_MAX = 1,
    parameter integer SPARE_IOS_MAX = 1,
    parameter integer USER_ELEMENTS = 8,
    parameter integer FAIL_LOG_DEPTH = 4,
    parameter [8*NUM_MEMS-1:0] MEM_ADDR_W = 8'd8,
    parameter [8*NUM_MEMS-1:0] MEM_DATA_W = 8'd8
) (
    clk,
    rst_n,
    wr_config,
    wr_control,
    wr_payload,
    check_code,
    cur_elem,
    cur_last,
    next_elem,
    next_idx,
    next_last,
    credit_ret,
    collar_busy,
    log_busy
);

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire wr_config;
  input wire wr_control;
  input wire [PAYLOAD_W-1:0] wr_payload;
  input wire [ERR_W-1:0] check_code;
  input wire [ELEM_W-1:0] cur_elem;
  input wire cur_last;
  input wire [ELEM_W-1:0] next_elem;
  input wire [ELEM_IDX_W-1:0] next_idx;
  input wire next_last;
  input wire [2*NUM_MEMS-1:0] credit_ret;
  input wire [NUM_MEMS-1:0] collar_busy;
  input wire log_busy;

  wire [STATE_W-1:0] state;
  wire op_valid;
  wire op_cancel;
  wire [NUM_MEMS-1:0] test_en;
  wire mbist_active;

  alb_mbist_seq #(
      .NUM_MEMS(NUM_MEMS),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ROW_W(ROW_W),
      .SPARE_ROWS_MAX(SPARE_ROWS_MAX),
      .SPARE_IOS_MAX(SPARE_IOS_MAX),
      .USER_ELEMENTS(USER_ELEMENTS),
      .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH),
      .MEM_ADDR_W(MEM_ADDR_W),
      .MEM_DATA_W(MEM_DATA_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .wr_config(wr_config),
      .wr_control(wr_control),
      .wr_payload(wr_payload),
      .cfg_algo(),
      .cfg_mem_en(),
      .cfg_bg(),
      .cfg_bg_set(),
      .cfg_row_fast(),
      .cfg_pause(),
      .cfg_mode(),
      .cfg_log_all(),
      .cfg_applied(),
      .check_code(check_code),
      .state(state),
      .run_active(),
      .pass(),
      .run_start(),
      .check_fail(),
      .run_done(),
      .run_abort(),
      .progress(),
      .elem_idx(),
      .cur_elem(cur_elem),
      .cur_last(cur_last),
      .next_elem(next_elem),
      .next_idx(next_idx),
      .next_last(next_last),
      .op_valid(op_valid),
      .op_write(),
      .op_data(),
      .op_count(),
      .op_bg(),
      .op_elem(),
      .op_idx(),
      .op_pass(),
      .op_cancel(op_cancel),
      .test_en(test_en),
      .repair_off(),
      .mbist_active(mbist_active),
      .credit_ret(credit_ret),
      .collar_busy(collar_busy),
      .log_busy(log_busy)
  );

  // STOP acts in CHECK..VERIFY and DRAIN, and only as the one command bit of a CONTROL write
  // (specification, "Run sequence").
  localparam [CTL_LEN-1:0] CTL_STOP_ONLY = 1 << CTL_STOP_BIT;
  wire stoppable = (state >= ST_CHECK) && (state <= ST_VERIFY);
  wire stop_strobe = rst_n && wr_control && (wr_payload[CTL_LEN-1:0] == CTL_STOP_ONLY) && stoppable;

  reg reset_done = 1'b0;  // outputs are registered: checked from the first edge after a reset
  reg abort_pending = 1'b0;  // STOP strobe seen, IDLE not yet reached
  reg [3:0] abort_age = 4'd0;  // cycles since the STOP strobe, saturating

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_done <= 1'b1;
      abort_pending <= 1'b0;
      abort_age <= 4'd0;
    end else if (stop_strobe) begin
      abort_pending <= 1'b1;
      abort_age <= 4'd1;
    end else if (abort_pending) begin
      abort_pending <= (state != ST_IDLE);
      abort_age <= (abort_age == 4'hF) ? abort_age : abort_age + 4'd1;
    end
  end

  always @* begin
    if (reset_done && abort_pending) begin
      assert (!op_valid);
      assert (test_en == {NUM_MEMS{1'b0}});
      if (state != ST_IDLE) begin
        assert (op_cancel);
        assert (abort_age < ABORT_CYCLES_MAX);
      end else begin
        assert (!mbist_active);
      end
    end
  end

endmodule
