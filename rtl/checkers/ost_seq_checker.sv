module ost_seq_checker #(
    parameter int unsigned LANES = ost_pkg::LANES
) (
    input logic clk,
    input logic rst_n,
    input logic [5:0] host_commands,
    input logic cal_reset,
    input logic init_busy,
    input ost_pkg::seq_state_e state,
    input logic busy,
    input logic command_done,
    input ost_pkg::command_status_e command_code,
    input ost_pkg::table_op_e op,
    input logic op_accept,
    input logic armed,
    input ost_pkg::spare_state_e spare_state,
    input ost_pkg::spare_source_e spare_source,
    input logic commit_done,
    input logic [$clog2(LANES)-1:0] commit_lane,
    input logic [$clog2(LANES)-1:0] lane,
    input logic record_open,
    input logic clear,
    input logic clear_busy,
    input logic stats_start,
    input logic match_start,
    input logic build_start,
    input logic build_done,
    input ost_pkg::result_e build_result,
    input logic curve_clear
);

  import ost_pkg::*;

  logic host_table_command;
  logic schedule_op;

  assign host_table_command = |host_commands;
  assign schedule_op = op == TABLE_OP_BUILD_CLAIM || op == TABLE_OP_BUILD_FAIL ||
      op == TABLE_OP_ARM_BUILD;

  // state
  state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state inside {[SEQ_IDLE : SEQ_WAIT_COMMIT]});

  idle_when_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> state == SEQ_IDLE);

  // table operation port
  op_legal :
  assert property (@(posedge clk) disable iff (!rst_n) op inside {[TABLE_OP_NONE : TABLE_OP_DISCARD]});

  schedule_op_in_calibration :
  assert property (@(posedge clk) disable iff (!rst_n)
      schedule_op |-> state inside {SEQ_CLAIM, SEQ_SOLVE, SEQ_WAIT_COMMIT});

  host_command_answered :
  assert property (@(posedge clk) disable iff (!rst_n) host_table_command |-> command_done);

  host_command_loses_to_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_table_command && schedule_op |-> command_code == COMMAND_BUSY);

  host_command_ok_only_if_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_table_command && command_code == COMMAND_OK |-> !schedule_op && op_accept);

  busy_only_with_schedule_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_done && command_code == COMMAND_BUSY |-> schedule_op || init_busy);

  // init sweep
  nothing_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> op == TABLE_OP_NONE && !curve_clear);

  busy_during_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_busy && command_done |-> command_code == COMMAND_BUSY);

  // the calibration reset wins over every scheduler operation, the claim included
  reset_takes_no_operation :
  assert property (@(posedge clk) disable iff (!rst_n) cal_reset |-> !schedule_op);

  // a finished build is armed straight from BUILD in the next cycle
  no_build_done :
  assert property (@(posedge clk) disable iff (!rst_n) op != TABLE_OP_BUILD_DONE);

  arm_after_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_SOLVE && !build_start && build_done && build_result == RESULT_OK && !cal_reset
      |=> cal_reset || op == TABLE_OP_ARM_BUILD);

  arm_only_after_build :
  assert property (@(posedge clk) disable iff (!rst_n) op == TABLE_OP_ARM_BUILD |-> $past(
      build_done && build_result == RESULT_OK
  ));

  arm_from_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      op == TABLE_OP_ARM_BUILD |-> spare_state == SPARE_BUILD);

  // a record opens only with no commit armed and the spare in FREE or PREVIOUS
  record_without_armed_commit :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(record_open) |-> !armed);

  record_with_spare_free :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      record_open
  ) |-> $past(
      (spare_state == SPARE_FREE || spare_state == SPARE_PREVIOUS) && !armed
  ));

  // the commit waited for is the build result of the target
  commit_wait_holds_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_WAIT_COMMIT && armed |-> spare_source == SOURCE_BUILD);

  commit_of_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_WAIT_COMMIT && commit_done |-> commit_lane == lane);

  // one-cycle starts
  clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !clear);

  // a running clear is never restarted, so it always runs to its end
  clear_not_restarted :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !clear_busy);

  record_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(record_open) |-> !clear_busy);

  stats_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) stats_start |=> !stats_start);

  match_with_build :
  assert property (@(posedge clk) disable iff (!rst_n) match_start == build_start);

  build_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) build_start |=> !build_start);

endmodule

bind ost_seq ost_seq_checker #(
    .LANES(LANES)
) u_seq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .host_commands({
      command.commit,
      command.revert,
      command.cancel,
      command.claim,
      command.release_spare,
      command.discard
    }),
    .cal_reset(command.cal_reset),
    .init_busy(table_ctrl.init_busy || hist_ctrl.init_busy),
    .state(state),
    .busy(busy),
    .command_done(command_done),
    .command_code(command_code),
    .op(table_ctrl.op),
    .op_accept(table_ctrl.op_accept),
    .armed(table_ctrl.armed),
    .spare_state(table_ctrl.spare_state),
    .spare_source(table_ctrl.spare_source),
    .commit_done(table_ctrl.commit_done),
    .commit_lane(table_ctrl.commit_lane),
    .lane(lane),
    .record_open(hist_ctrl.record_open),
    .clear(hist_ctrl.clear),
    .clear_busy(hist_ctrl.clear_busy),
    .stats_start(solve_ctrl.stats_start),
    .match_start(solve_ctrl.match_start),
    .build_start(build_ctrl.start),
    .build_done(build_ctrl.done),
    .build_result(build_ctrl.result),
    .curve_clear(build_ctrl.curve_clear)
);
