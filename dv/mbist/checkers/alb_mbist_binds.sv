// Binds the MBIST unit checkers into every instance of their units, on the units' ports.

`default_nettype none  // a renamed unit port is an error, not a new net

// The sequencer's checker also reads the algorithm store's user table, so it is bound where both
// are seen, on the sequencer's ports.
bind alb_mbist alb_mbist_seq_checker #(
    .NUM_MEMS(NUM_MEMS),
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W),
    .ROW_W(ROW_W),
    .SPARE_ROWS_MAX(SPARE_ROWS_MAX),
    .SPARE_IOS_MAX(SPARE_IOS_MAX),
    .USER_ELEMENTS(USER_ELEMENTS),
    .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH),
    .MEM_ADDR_W(MEM_ADDR_W)
) u_seq_checker (
    .clk(u_seq.clk),
    .rst_n(u_seq.rst_n),
    .wr_control(u_seq.wr_control),
    .wr_payload(u_seq.wr_payload),
    .cfg_algo(u_seq.cfg_algo),
    .cfg_mem_en(u_seq.cfg_mem_en),
    .cfg_pause(u_seq.cfg_pause),
    .cfg_log_all(u_seq.cfg_log_all),
    .state(u_seq.state),
    .run_start(u_seq.run_start),
    .run_abort(u_seq.run_abort),
    .op_valid(u_seq.op_valid),
    .op_write(u_seq.op_write),
    .op_count(u_seq.op_count),
    .op_bg(u_seq.op_bg),
    .op_elem(u_seq.op_elem),
    .op_cancel(u_seq.op_cancel),
    .test_en(u_seq.test_en),
    .mbist_active(u_seq.mbist_active),
    .credit_ret(u_seq.credit_ret),
    .user_table(u_algo.user_table_reg),
    .user_len(u_algo.user_len)
);

bind alb_mbist_collar alb_mbist_collar_checker #(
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
) u_collar_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_ce(s_ce),
    .s_we(s_we),
    .s_addr(s_addr),
    .s_wdata(s_wdata),
    .s_wmask(s_wmask),
    .s_rdata(s_rdata),
    .m_ce(m_ce),
    .m_we(m_we),
    .m_addr(m_addr),
    .m_wdata(m_wdata),
    .m_wmask(m_wmask),
    .m_rdata(m_rdata),
    .test_en(test_en),
    .op_valid(op_valid),
    .op_cancel(op_cancel),
    .run_start(run_start),
    .credit_ret(credit_ret),
    .busy(busy),
    .fail_valid(fail_valid),
    .fifo_drop(fifo_drop),
    .fifo_valid(fifo_valid),
    .fifo_pop(fifo_pop)
);

bind alb_mbist_diag alb_mbist_diag_checker #(
    .NUM_MEMS(NUM_MEMS),
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W),
    .ROW_W(ROW_W),
    .SPARE_ROWS_MAX(SPARE_ROWS_MAX),
    .SPARE_IOS_MAX(SPARE_IOS_MAX),
    .USER_ELEMENTS(USER_ELEMENTS),
    .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH)
) u_diag_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_log_all(cfg_log_all),
    .state(state),
    .fifo_drop(fifo_drop),
    .fifo_valid(fifo_valid),
    .fifo_pop(fifo_pop)
);

`default_nettype wire
