module ost_seq_cover
  import ost_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cal_done,
    input logic cal_refused,
    input result_e finish_result,
    input logic finish,
    input logic cal_reset,
    input seq_state_e state
);

  result_e ended;

  // the reset of a calibration reports RESET_ABORT unless its commit is selected in that cycle
  assign ended = finish && !(cal_reset && state != SEQ_IDLE) ? finish_result :
      cal_done ? RESULT_OK : RESULT_RESET_ABORT;

  covergroup result_cg @(posedge clk);
    option.per_instance = 1;
    result: coverpoint ended iff (rst_n && (cal_done || cal_refused)) {
      bins ok = {RESULT_OK};
      bins reset_abort = {RESULT_RESET_ABORT};
      bins ack_timeout = {RESULT_ACK_TIMEOUT};
      bins clipping = {RESULT_CLIPPING};
      bins amplitude_low = {RESULT_AMPLITUDE_LOW};
      bins tone_locked = {RESULT_TONE_LOCKED};
      bins missing_code = {RESULT_MISSING_CODE};
      bins low_bin_count = {RESULT_LOW_BIN_COUNT};
      bins spare_busy = {RESULT_SPARE_BUSY};
      bins non_monotonic = {RESULT_NON_MONOTONIC};
      bins inl_limit = {RESULT_INL_LIMIT};
      bins cancelled = {RESULT_CANCELLED};
    }
  endgroup

  result_cg result = new();

endmodule

bind ost_seq ost_seq_cover u_seq_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .cal_done     (events.cal_done),
    .cal_refused  (events.cal_refused),
    .finish_result(finish_result),
    .finish       (finish),
    .cal_reset    (command.cal_reset),
    .state        (state)
);
