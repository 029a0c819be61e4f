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
    input ost_pkg::result_e result,
    input logic cal_done,
    input logic cal_refused,
    input ost_pkg::cal_mode_e mode,
    input logic [31:0] ack_timeout,
    input logic cal_req,
    input logic cal_req_next,
    input logic cal_ack_sync,
    input logic gate,
    input logic eligible_word,
    input logic [ost_pkg::COUNT_W-1:0] eligible,
    input logic [ost_pkg::LOG2_W-1:0] record_log2,
    input logic record_open,
    input logic clear,
    input logic clear_busy,
    input logic stats_start,
    input logic match_start,
    input logic build_start,
    input logic build_done,
    input ost_pkg::result_e build_result,
    input logic solve_curve_start,
    input logic build_curve_start,
    input logic solve_curve_done,
    input logic build_curve_done,
    input logic curve_clear,
    input logic curve_clear_command
);

  import ost_pkg::*;

  localparam int unsigned WINDOW = 2 * ACK_GUARD + 1;
  // cycles from the last eligible word's slot to the fall of cal_req, from the 32 cycles after
  // the word is presented less the 18 it takes to leave the guard delay line
  localparam int unsigned REQUEST_FALL = 2 * ACK_GUARD - (ACK_GUARD + 2);

  logic host_table_command;
  logic schedule_op;
  table_op_e host_op;
  logic arm_owed_q;

  // calibration start and mode, found from the state and the events alone
  logic state_was_clear_q;
  logic ended_q;
  logic pending_was_q;
  logic start;
  cal_mode_e mode_q;
  logic [31:0] timeout_q;
  logic absolute;

  // handshake model
  logic [WINDOW-2:0] ack_history_q;

  // cycles since the histograms left the init sweep or a clear
  int unsigned quiet_q;
  logic cal_req_q;
  logic cal_ack_q;
  logic requested_q;
  logic waiting;
  logic [COUNT_W-1:0] record_mask;
  logic record_full;
  logic last_word;
  logic watched;
  logic restart;
  logic [32:0] since_q;
  logic [32:0] elapsed;
  logic timer_due;

  // curve passes
  logic solve_pending_q;
  logic build_pending_q;
  logic curve_ended;
  logic curve_complete_q;

  assign host_table_command = |host_commands;

  always_comb begin
    host_op = TABLE_OP_NONE;
    if (host_commands[5]) begin
      host_op = TABLE_OP_HOST_COMMIT;
    end else if (host_commands[4]) begin
      host_op = TABLE_OP_REVERT;
    end else if (host_commands[3]) begin
      host_op = TABLE_OP_CANCEL;
    end else if (host_commands[2]) begin
      host_op = TABLE_OP_CLAIM;
    end else if (host_commands[1]) begin
      host_op = TABLE_OP_RELEASE;
    end else if (host_commands[0]) begin
      host_op = TABLE_OP_DISCARD;
    end
  end

  assign schedule_op = op == TABLE_OP_BUILD_CLAIM || op == TABLE_OP_BUILD_FAIL ||
      op == TABLE_OP_ARM_BUILD;

  // calibration start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_was_clear_q <= 1'b0;
      ended_q <= 1'b0;
      pending_was_q <= 1'b0;
      mode_q <= MODE_RELATIVE;
      timeout_q <= '0;
    end else begin
      state_was_clear_q <= state == SEQ_CLEAR;
      ended_q <= cal_done || cal_refused;
      pending_was_q <= solve_pending_q || build_pending_q;
      if (start) begin
        mode_q <= mode;
        timeout_q <= ack_timeout;
      end
    end
  end

  // a calibration that waits for a curve pass starts when the pass ends
  assign start = state == SEQ_CLEAR && !solve_pending_q && !build_pending_q &&
      (!state_was_clear_q || ended_q || pending_was_q);
  assign absolute = mode_q == MODE_ABSOLUTE && state != SEQ_IDLE && !start;

  // handshake model
  always_comb begin
    for (int bit_index = 0; bit_index < COUNT_W; bit_index++) begin
      record_mask[bit_index] = record_log2 <= LOG2_W'(bit_index);
    end
  end

  assign record_full = state == SEQ_ACCUMULATE && |(eligible & record_mask);
  assign last_word   = eligible_word && |((eligible + COUNT_W'(1)) & record_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_history_q <= '0;
      cal_req_q <= 1'b0;
      cal_ack_q <= 1'b0;
      requested_q <= 1'b0;
    end else begin
      ack_history_q <= {ack_history_q[WINDOW-3:0], cal_ack_sync};
      cal_req_q <= cal_req;
      cal_ack_q <= cal_ack_sync;
      if (start) begin
        requested_q <= 1'b0;
      end else if (cal_req) begin
        requested_q <= 1'b1;
      end
    end
  end

  // waiting for ack low, then for eligible words until the record is full
  assign waiting = (start ? mode == MODE_ABSOLUTE : absolute) && !requested_q && !cal_req &&
      state == SEQ_CLEAR;
  assign watched = waiting || (cal_req && !record_full);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_q <= '0;
    end else if (elapsed != '1) begin
      since_q <= elapsed + 33'd1;
    end
  end

  // cycles since the later of the start, the rise of cal_req and the last eligible word
  assign restart   = start || (cal_req && !cal_req_q) || eligible_word;
  assign elapsed   = restart ? '0 : since_q;
  assign timer_due = watched && !start && timeout_q != '0 && elapsed == 33'(timeout_q);

  // The request crosses to the front end from its register alone, so the reset takes it low one
  // cycle late. In the first reset cycle it shows the value loaded at the last edge before it.
  request_held_into_reset :
  assert property (@(posedge clk) rst_n ##1 !rst_n |-> cal_req == $past(cal_req_next));

  request_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !cal_req);

  request_low_after_cal_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(cal_reset) |-> !cal_req);

  request_rises_on_ack_low :
  assert property (@(posedge clk) disable iff (!rst_n) cal_req && !cal_req_q |-> !cal_ack_q);

  // also in a calibration that starts in PREPARE right after one that ended there
  request_after_ack_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && waiting && !cal_ack_sync && !cal_reset |=> cal_req);

  request_only_in_absolute :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_req |-> absolute && state inside {SEQ_CLEAR, SEQ_ACCUMULATE});

  record_only_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) record_open && !$past(
      record_open
  ) && absolute |-> cal_req);

  gate_is_guard_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      absolute && record_open |-> gate == (cal_ack_sync && &ack_history_q));

  // A word reaches the histograms in absolute mode only with ack high in the 33 cycles up to its
  // slot, which is cal_ack at the port from 16 cycles before the word to 16 after it.
  eligible_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      absolute && eligible_word |-> cal_ack_sync && &ack_history_q);

  gate_open_relative :
  assert property (@(posedge clk) disable iff (!rst_n) record_open && !absolute |-> gate);

  request_falls_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && absolute && last_word |-> ##[1:REQUEST_FALL] !cal_req);

  // every wait ends within ACK_TIMEOUT, by the handshake or with ACK_TIMEOUT
  wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched && !start && timeout_q != '0 |-> elapsed <= 33'(timeout_q));

  ack_high_times_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && timer_due && (waiting ? cal_ack_sync : 1'b1) && !cal_reset |->
      cal_refused ##1 result == RESULT_ACK_TIMEOUT && !cal_req);

  ack_timeout_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cal_refused && !cal_reset ##1 result == RESULT_ACK_TIMEOUT |-> $past(
      timer_due
  ));

  // curve pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      solve_pending_q  <= 1'b0;
      build_pending_q  <= 1'b0;
      curve_complete_q <= 1'b0;
    end else begin
      if (solve_curve_start) begin
        solve_pending_q <= 1'b1;
      end else if (solve_curve_done) begin
        solve_pending_q <= 1'b0;
      end
      if (build_curve_start) begin
        build_pending_q <= 1'b1;
      end else if (build_curve_done) begin
        build_pending_q <= 1'b0;
      end
      if (start || build_start) begin
        curve_complete_q <= 1'b0;
      end else if (curve_ended) begin
        curve_complete_q <= 1'b1;
      end
    end
  end

  assign curve_ended = (solve_pending_q || build_pending_q) &&
      (!solve_pending_q || solve_curve_done) && (!build_pending_q || build_curve_done);

  curve_starts_together :
  assert property (@(posedge clk) disable iff (!rst_n) solve_curve_start == build_curve_start);

  curve_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && solve_curve_start |=> !solve_curve_start);

  curve_after_absolute_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      solve_curve_start |-> absolute && state == SEQ_CURVE && !cal_reset &&
      $past(
      build_done && build_result == RESULT_OK
  ));

  curve_follows_absolute_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && state == SEQ_SOLVE && !build_start && build_done && build_result == RESULT_OK &&
      absolute && !cal_reset |=> cal_reset || solve_curve_start);

  curve_state_in_absolute :
  assert property (@(posedge clk) disable iff (!rst_n) state == SEQ_CURVE |-> absolute);

  curve_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      solve_curve_start |-> !solve_pending_q && !build_pending_q);

  arm_after_curve :
  assert property (@(posedge clk) disable iff (!rst_n)
      op == TABLE_OP_ARM_BUILD && absolute |->
      curve_complete_q && !solve_pending_q && !build_pending_q);

  arm_right_after_curve :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && curve_ended && state == SEQ_CURVE && busy && !cal_reset |=> cal_reset || op == TABLE_OP_ARM_BUILD);

  // a clear would overwrite the histograms that a curve pass reads
  no_clear_in_curve :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> !solve_pending_q && !build_pending_q);

  always_ff @(posedge clk) begin
    if (!rst_n || clear_busy) begin
      quiet_q <= 0;
    end else if (quiet_q < CLEAR_SPACING) begin
      quiet_q <= quiet_q + 1;
    end
  end

  // a window read that waited for one clear completes before the next
  clear_spaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> quiet_q >= CLEAR_SPACING);

  curve_clear_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      curve_clear |-> !busy && !solve_pending_q && !build_pending_q);

  // an accepted build is armed once, unless a calibration reset comes first
  always_ff @(posedge clk) begin
    if (!rst_n || cal_reset || op == TABLE_OP_ARM_BUILD) begin
      arm_owed_q <= 1'b0;
    end else if (state == SEQ_SOLVE && !build_start && build_done && build_result == RESULT_OK) begin
      arm_owed_q <= 1'b1;
    end
  end

  arm_at_most_once :
  assert property (@(posedge clk) disable iff (!rst_n) op == TABLE_OP_ARM_BUILD |-> arm_owed_q);

  arm_before_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm_owed_q && (cal_done || cal_refused) |-> cal_reset || op == TABLE_OP_ARM_BUILD);

  // state
  state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state inside {[SEQ_IDLE : SEQ_CURVE]});

  idle_when_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy |-> state == (solve_pending_q || build_pending_q ? SEQ_CURVE : SEQ_IDLE));

  // table operation port
  op_legal :
  assert property (@(posedge clk) disable iff (!rst_n) op inside {[TABLE_OP_NONE : TABLE_OP_DISCARD]});

  schedule_op_in_calibration :
  assert property (@(posedge clk) disable iff (!rst_n)
      schedule_op |-> state inside {SEQ_CLAIM, SEQ_SOLVE, SEQ_WAIT_COMMIT});

  host_command_answered :
  assert property (@(posedge clk) disable iff (!rst_n) host_table_command |-> command_done);

  command_done_only_for_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_done == (host_table_command || curve_clear_command));

  host_op_from_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      op != TABLE_OP_NONE && !schedule_op |-> op == host_op);

  host_command_ok_when_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_table_command && op == host_op && op_accept |-> command_code == COMMAND_OK);

  curve_clear_ok_when_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      curve_clear_command |-> (command_code == COMMAND_OK) == curve_clear);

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
      rst_n && state == SEQ_SOLVE && !build_start && build_done && build_result == RESULT_OK &&
      !absolute && !cal_reset |=> cal_reset || op == TABLE_OP_ARM_BUILD);

  arm_only_after_build :
  assert property (@(posedge clk) disable iff (!rst_n) op == TABLE_OP_ARM_BUILD |-> $past(
      absolute ? curve_ended : build_done && build_result == RESULT_OK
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
    .result(result),
    .cal_done(events.cal_done),
    .cal_refused(events.cal_refused),
    .mode(cfg.mode),
    .ack_timeout(cfg.ack_timeout),
    .cal_req(cal_req),
    .cal_req_next(cal_req_d),
    .cal_ack_sync(cal_ack_sync),
    .gate(hist_ctrl.gate),
    .eligible_word(hist_ctrl.eligible_word),
    .eligible(hist_ctrl.eligible),
    .record_log2(hist_ctrl.record_log2),
    .record_open(hist_ctrl.record_open),
    .clear(hist_ctrl.clear),
    .clear_busy(hist_ctrl.clear_busy),
    .stats_start(solve_ctrl.stats_start),
    .match_start(solve_ctrl.match_start),
    .build_start(build_ctrl.start),
    .build_done(build_ctrl.done),
    .build_result(build_ctrl.result),
    .solve_curve_start(solve_ctrl.curve_start),
    .build_curve_start(build_ctrl.curve_start),
    .solve_curve_done(solve_ctrl.curve_done),
    .build_curve_done(build_ctrl.curve_done),
    .curve_clear(build_ctrl.curve_clear),
    .curve_clear_command(command.curve_clear)
);
