module ost_seq #(
    parameter int unsigned LANES = ost_pkg::LANES
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // the limits go to the solver and build, order_apply to the ingress
    input ost_pkg::cfg_t cfg,
    input ost_pkg::command_t command,
    input logic [LANES-1:0] lane_mask,
    input logic [$clog2(LANES)-1:0] command_lane,
    input logic command_lane_valid,
    // verilator lint_on UNUSEDSIGNAL
    input logic cal_ack_sync,
    output logic cal_req,
    ost_map_if.sink map,
    ost_table_ctrl_if.seq table_ctrl,
    ost_hist_ctrl_if.seq hist_ctrl,
    ost_solve_ctrl_if.seq solve_ctrl,
    ost_build_ctrl_if.seq build_ctrl,
    ost_ingress_ctrl_if.seq ingress_ctrl,
    output ost_pkg::seq_state_e state,
    output logic [$clog2(LANES)-1:0] lane,
    output ost_pkg::result_e result,
    output logic busy,
    output ost_pkg::events_t events,
    output logic command_done,
    output ost_pkg::command_status_e command_code
);

  import ost_pkg::*;

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned TABLE_W = $clog2(LANES + 1);
  localparam int unsigned SPAN_W = solve_ctrl.CODE_W;
  localparam int unsigned TIMEOUT_W = $bits(cfg.ack_timeout);
  localparam int unsigned WINDOW = 2 * ACK_GUARD;
  localparam int unsigned RUN_W = $clog2(WINDOW + 1);
  localparam int unsigned QUIET_W = $clog2(CLEAR_SPACING + 1);

  // calibration steps, several per reported state
  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_CURVE_WAIT,
    STEP_PREPARE,
    STEP_CLEAR,
    STEP_ACCUMULATE,
    STEP_STATS,
    STEP_CLAIM,
    STEP_SOLVE,
    STEP_CURVE,
    STEP_ARM,
    STEP_WAIT_COMMIT
  } step_e;

  step_e step_q;
  step_e step_d;
  logic [LANE_W-1:0] lane_q;
  logic [LANE_W-1:0] lane_d;
  logic [LANES-1:0] mask_q;
  logic [LANES-1:0] mask_d;
  logic stop_q;
  logic stop_d;
  logic round_q;
  logic round_d;
  logic touched_q;
  logic touched_d;
  result_e result_q;
  logic pulse_q;
  logic [LOG2_W-1:0] record_log2_q;
  cal_mode_e mode_q;
  logic [SPAN_W-1:0] span_low_q;
  logic [SPAN_W-1:0] span_high_q;
  logic [TABLE_W-1:0] current_table_q;
  logic [QUIET_W-1:0] clear_quiet_q;

  // next enabled lane, registered because the lane never changes near its use
  logic [LANE_W-1:0] next_lane_q;
  logic next_valid_q;
  logic [LANE_W-1:0] first_lane;
  logic first_valid;

  // calibration end
  logic finish;
  result_e finish_result;

  // table operation port
  table_op_e schedule_op;
  table_op_e host_op;
  logic host_table_command;
  logic host_lane_legal;
  logic host_touch;
  logic init_busy;
  logic spare_free_for_record;

  // calibration sine handshake
  logic calibration_start;
  logic handshake_start;
  logic ack_wait_q;
  logic ack_waiting;
  logic request_go;
  logic cal_req_q;
  logic cal_req_d;
  logic request_rise_q;
  logic [RUN_W-1:0] ack_run_q;
  logic ack_window;
  logic [COUNT_W-1:0] record_limit_mask_q;
  logic record_full;
  logic request_open;

  // cal_ack timers, sampled at the calibration start
  logic timer_enabled;
  logic timer_enabled_q;
  logic timeout_is_one;
  logic timeout_is_one_q;
  logic [TIMEOUT_W-1:0] timeout_minus_one_q;
  logic [TIMEOUT_W-1:0] elapsed_q;
  logic elapsed_match_q;
  logic timer_restart;
  logic ack_timeout;

  // curve passes started and not yet done, kept across a calibration reset
  logic curve_start;
  logic solve_curve_busy_q;
  logic build_curve_busy_q;
  logic curve_running;
  logic curve_finished;

  // lane search
  always_comb begin
    first_lane  = '0;
    first_valid = 1'b0;
    for (int index = LANES - 1; index >= 0; index--) begin
      if (lane_mask[index]) begin
        first_lane  = LANE_W'(index);
        first_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_lane_q  <= '0;
      next_valid_q <= 1'b0;
    end else begin
      next_lane_q  <= '0;
      next_valid_q <= 1'b0;
      for (int index = LANES - 1; index >= 0; index--) begin
        if (mask_q[index] && index > int'(lane_q)) begin
          next_lane_q  <= LANE_W'(index);
          next_valid_q <= 1'b1;
        end
      end
    end
  end

  // host commands to the tables
  always_comb begin
    host_op = TABLE_OP_NONE;
    if (command.commit) begin
      host_op = TABLE_OP_HOST_COMMIT;
    end else if (command.revert) begin
      host_op = TABLE_OP_REVERT;
    end else if (command.cancel) begin
      host_op = TABLE_OP_CANCEL;
    end else if (command.claim) begin
      host_op = TABLE_OP_CLAIM;
    end else if (command.release_spare) begin
      host_op = TABLE_OP_RELEASE;
    end else if (command.discard) begin
      host_op = TABLE_OP_DISCARD;
    end
  end

  assign host_table_command = host_op != TABLE_OP_NONE;
  assign host_lane_legal = !command.commit || command_lane_valid;
  assign init_busy = table_ctrl.init_busy || hist_ctrl.init_busy;

  // scheduler operations win the port over host commands
  always_comb begin
    schedule_op = TABLE_OP_NONE;
    if (!command.cal_reset) begin
      case (step_q)
        STEP_CLAIM: begin
          if (!touched_q && !table_ctrl.host_write) begin
            schedule_op = TABLE_OP_BUILD_CLAIM;
          end
        end
        STEP_SOLVE: begin
          if (build_ctrl.done && !pulse_q && build_ctrl.result != RESULT_OK) begin
            schedule_op = TABLE_OP_BUILD_FAIL;
          end
        end
        STEP_ARM: schedule_op = TABLE_OP_ARM_BUILD;
        default:  schedule_op = TABLE_OP_NONE;
      endcase
    end
  end

  always_comb begin
    table_ctrl.op = schedule_op;
    table_ctrl.op_lane = lane_q;
    if (schedule_op == TABLE_OP_NONE && host_table_command && host_lane_legal && !init_busy) begin
      table_ctrl.op = host_op;
      table_ctrl.op_lane = command.commit ? command_lane : lane_q;
    end
  end

  assign table_ctrl.op_policy = cfg.commit_policy;
  assign table_ctrl.cal_reset = command.cal_reset;

  // command outcome
  always_comb begin
    command_done = 1'b0;
    command_code = COMMAND_OK;
    if (host_table_command) begin
      command_done = 1'b1;
      if (schedule_op != TABLE_OP_NONE || init_busy) begin
        command_code = COMMAND_BUSY;
      end else if (!host_lane_legal || !table_ctrl.op_accept) begin
        command_code = COMMAND_NOT_ALLOWED;
      end
    end else if (command.curve_clear) begin
      command_done = 1'b1;
      if (init_busy) begin
        command_code = COMMAND_BUSY;
      end else if (round_q || curve_running) begin
        command_code = COMMAND_NOT_ALLOWED;
      end
    end
  end

  assign build_ctrl.curve_clear = command.curve_clear && !round_q && !curve_running && !init_busy;

  // host activity that spoils a record
  assign host_touch = table_ctrl.host_write ||
      (schedule_op == TABLE_OP_NONE && table_ctrl.op_accept &&
       (host_op == TABLE_OP_CLAIM || host_op == TABLE_OP_HOST_COMMIT ||
        host_op == TABLE_OP_REVERT || host_op == TABLE_OP_CANCEL));

  // a host operation in the same cycle may arm a commit or take the spare, so the record waits
  assign spare_free_for_record = !table_ctrl.armed &&
      (table_ctrl.spare_state == SPARE_FREE || table_ctrl.spare_state == SPARE_PREVIOUS) &&
      !init_busy && !host_table_command && !table_ctrl.host_write;

  // calibration end
  always_comb begin
    finish = 1'b0;
    finish_result = RESULT_OK;
    case (step_q)
      STEP_PREPARE, STEP_CLEAR, STEP_ACCUMULATE: begin
        if (ack_timeout) begin
          finish = 1'b1;
          finish_result = RESULT_ACK_TIMEOUT;
        end
      end
      STEP_STATS: begin
        if (solve_ctrl.stats_done && !pulse_q && solve_ctrl.stats_result != RESULT_OK) begin
          finish = 1'b1;
          finish_result = solve_ctrl.stats_result;
        end
      end
      STEP_CLAIM: begin
        if (schedule_op == TABLE_OP_NONE || !table_ctrl.op_accept) begin
          finish = 1'b1;
          finish_result = RESULT_SPARE_BUSY;
        end
      end
      STEP_SOLVE: begin
        if (schedule_op == TABLE_OP_BUILD_FAIL) begin
          finish = 1'b1;
          finish_result = build_ctrl.result;
        end
      end
      STEP_ARM: begin
        if (!table_ctrl.op_accept) begin
          finish = 1'b1;
          finish_result = RESULT_SPARE_BUSY;
        end
      end
      STEP_WAIT_COMMIT: begin
        if (table_ctrl.commit_done) begin
          finish = 1'b1;
          finish_result = RESULT_OK;
        end else if (host_op == TABLE_OP_CANCEL && table_ctrl.op_accept) begin
          finish = 1'b1;
          finish_result = RESULT_CANCELLED;
        end
      end
      default: finish = 1'b0;
    endcase
  end

  // step sequencing
  always_comb begin
    step_d = step_q;
    lane_d = lane_q;
    mask_d = mask_q;
    stop_d = stop_q || command.stop;
    round_d = round_q;
    touched_d = touched_q || host_touch;

    case (step_q)
      STEP_IDLE: begin
        stop_d = command.start && command.stop;
        if (command.start) begin
          mask_d = lane_mask;
          if (first_valid) begin
            step_d  = curve_finished ? STEP_PREPARE : STEP_CURVE_WAIT;
            lane_d  = first_lane;
            round_d = 1'b1;
          end
        end
      end
      // a curve pass left running by a calibration reset ends before the next calibration starts
      STEP_CURVE_WAIT: begin
        if (curve_finished) begin
          step_d = STEP_PREPARE;
        end
      end
      // a clear left running by a calibration reset is never restarted
      STEP_PREPARE: begin
        if (spare_free_for_record && !hist_ctrl.clear_busy &&
            clear_quiet_q == QUIET_W'(CLEAR_SPACING)) begin
          step_d = STEP_CLEAR;
        end
      end
      STEP_CLEAR: begin
        if (!pulse_q && !hist_ctrl.clear_busy && spare_free_for_record &&
            (mode_q == MODE_RELATIVE || cal_req_q)) begin
          step_d = STEP_ACCUMULATE;
          touched_d = host_touch;
        end
      end
      STEP_ACCUMULATE: begin
        if (hist_ctrl.record_done) begin
          step_d = STEP_STATS;
        end
      end
      STEP_STATS: begin
        if (solve_ctrl.stats_done && !pulse_q && !finish) begin
          step_d = STEP_CLAIM;
        end
      end
      STEP_CLAIM: begin
        if (!finish) begin
          step_d = STEP_SOLVE;
        end
      end
      STEP_SOLVE: begin
        if (build_ctrl.done && !pulse_q && build_ctrl.result == RESULT_OK) begin
          step_d = mode_q == MODE_ABSOLUTE ? STEP_CURVE : STEP_ARM;
        end
      end
      STEP_CURVE: begin
        if (!pulse_q && curve_finished) begin
          step_d = STEP_ARM;
        end
      end
      STEP_ARM: begin
        if (!finish) begin
          step_d = STEP_WAIT_COMMIT;
        end
      end
      default: step_d = step_q;
    endcase

    // next lane, next round or idle
    if (finish) begin
      if (next_valid_q && !stop_d) begin
        step_d = STEP_PREPARE;
        lane_d = next_lane_q;
      end else if (!next_valid_q && cfg.continuous && !stop_d && first_valid) begin
        step_d = STEP_PREPARE;
        lane_d = first_lane;
        mask_d = lane_mask;
      end else begin
        step_d  = STEP_IDLE;
        round_d = 1'b0;
      end
    end

    if (command.cal_reset) begin
      step_d  = STEP_IDLE;
      lane_d  = lane_q;
      round_d = 1'b0;
      stop_d  = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q    <= STEP_IDLE;
      lane_q    <= '0;
      mask_q    <= '0;
      stop_q    <= 1'b0;
      round_q   <= 1'b0;
      touched_q <= 1'b0;
      pulse_q   <= 1'b0;
    end else begin
      step_q    <= step_d;
      lane_q    <= lane_d;
      mask_q    <= mask_d;
      stop_q    <= stop_d;
      round_q   <= round_d;
      touched_q <= touched_d;
      // an ACK_TIMEOUT in PREPARE moves on to the next lane in PREPARE, which must start afresh
      pulse_q   <= step_d != step_q || finish;
    end
  end

  // clear spacing
  always_ff @(posedge clk) begin
    if (!rst_n || hist_ctrl.clear_busy) begin
      clear_quiet_q <= '0;
    end else if (clear_quiet_q != QUIET_W'(CLEAR_SPACING)) begin
      clear_quiet_q <= clear_quiet_q + 1'b1;
    end
  end

  // results, where a commit selected in the reset cycle still counts as done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_q <= RESULT_OK;
    end else if (command.cal_reset && step_q != STEP_IDLE) begin
      result_q <= step_q == STEP_WAIT_COMMIT && table_ctrl.commit_done ? RESULT_OK :
          RESULT_RESET_ABORT;
    end else if (finish) begin
      result_q <= finish_result;
    end
  end

  // settings held for one calibration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_log2_q   <= '0;
      mode_q          <= MODE_RELATIVE;
      span_low_q      <= '0;
      span_high_q     <= '0;
      current_table_q <= '0;
    end else begin
      if (calibration_start) begin
        record_log2_q <= cfg.record_log2;
        mode_q <= cfg.mode;
      end
      if (step_q == STEP_STATS && solve_ctrl.stats_done) begin
        span_low_q  <= solve_ctrl.span_low;
        span_high_q <= solve_ctrl.span_high;
      end
      if (step_q == STEP_CLAIM) begin
        current_table_q <= map.table_of_lane[lane_q];
      end
    end
  end

  // histogram control
  assign hist_ctrl.clear = step_q == STEP_CLEAR && pulse_q;
  assign hist_ctrl.record_open = step_q == STEP_ACCUMULATE;
  assign hist_ctrl.record_log2 = record_log2_q;
  assign hist_ctrl.gate = mode_q == MODE_RELATIVE || ack_window;
  assign hist_ctrl.accumulating = step_q == STEP_ACCUMULATE;
  assign hist_ctrl.solving = step_q == STEP_STATS || step_q == STEP_CLAIM ||
      step_q == STEP_SOLVE || step_q == STEP_CURVE || curve_running;
  assign hist_ctrl.cal_reset = command.cal_reset;

  assign ingress_ctrl.target_lane = lane_q;
  assign ingress_ctrl.record_open = step_q == STEP_ACCUMULATE;

  // solver and build control
  assign solve_ctrl.stats_start = step_q == STEP_STATS && pulse_q;
  assign solve_ctrl.match_start = step_q == STEP_SOLVE && pulse_q;
  assign solve_ctrl.curve_start = curve_start;
  assign solve_ctrl.cal_reset = command.cal_reset;
  assign solve_ctrl.mode = mode_q;
  assign solve_ctrl.accepted = hist_ctrl.accepted;
  assign solve_ctrl.overrange = hist_ctrl.overrange;

  assign build_ctrl.start = step_q == STEP_SOLVE && pulse_q;
  assign build_ctrl.mode = mode_q;
  assign build_ctrl.curve_start = curve_start;
  assign build_ctrl.cal_reset = command.cal_reset;
  assign build_ctrl.current_table = current_table_q;
  assign build_ctrl.span_low = span_low_q;
  assign build_ctrl.span_high = span_high_q;

  // curve pass, after an accepted absolute build and before the arming
  assign curve_start = step_q == STEP_CURVE && pulse_q && !command.cal_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      solve_curve_busy_q <= 1'b0;
      build_curve_busy_q <= 1'b0;
    end else begin
      if (curve_start) begin
        solve_curve_busy_q <= 1'b1;
      end else if (solve_ctrl.curve_done) begin
        solve_curve_busy_q <= 1'b0;
      end
      if (curve_start) begin
        build_curve_busy_q <= 1'b1;
      end else if (build_ctrl.curve_done) begin
        build_curve_busy_q <= 1'b0;
      end
    end
  end

  assign curve_running = solve_curve_busy_q || build_curve_busy_q;
  assign curve_finished = (!solve_curve_busy_q || solve_ctrl.curve_done) &&
      (!build_curve_busy_q || build_ctrl.curve_done);

  // calibration sine handshake
  assign calibration_start = step_q == STEP_PREPARE && pulse_q;
  assign handshake_start = calibration_start && cfg.mode == MODE_ABSOLUTE;
  assign ack_waiting = handshake_start || ack_wait_q;
  assign request_go = ack_waiting && !cal_ack_sync && !finish && !command.cal_reset;

  // the record counts as full from the cycle its last eligible word is counted
  always_ff @(posedge clk) begin
    for (int bit_index = 0; bit_index < COUNT_W; bit_index++) begin
      record_limit_mask_q[bit_index] <= record_log2_q <= LOG2_W'(bit_index);
    end
  end

  assign record_full  = step_q == STEP_ACCUMULATE && |(hist_ctrl.eligible & record_limit_mask_q);
  assign request_open = cal_req_q && !record_full;

  always_comb begin
    cal_req_d = (cal_req_q && !record_full) || request_go;
    if (finish || command.cal_reset) begin
      cal_req_d = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_wait_q     <= 1'b0;
      cal_req_q      <= 1'b0;
      request_rise_q <= 1'b0;
    end else begin
      ack_wait_q     <= ack_waiting && cal_ack_sync && !finish && !command.cal_reset;
      cal_req_q      <= cal_req_d;
      request_rise_q <= request_go;
    end
  end

  assign cal_req = cal_req_q;

  // Consecutive cycles with ack high, saturating at the window. A word leaves the guard delay
  // line together with the ack of its own cycle + 16, so the 32 cycles before make up its window.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_run_q <= '0;
    end else if (!cal_ack_sync) begin
      ack_run_q <= '0;
    end else if (ack_run_q != RUN_W'(WINDOW)) begin
      ack_run_q <= ack_run_q + RUN_W'(1);
    end
  end

  assign ack_window = cal_ack_sync && ack_run_q == RUN_W'(WINDOW);

  // One timer serves both waits. It restarts at the calibration start, at the rise of cal_req
  // and with each eligible word, and the match with ACK_TIMEOUT is computed a cycle ahead.
  assign timer_restart = handshake_start || request_rise_q || hist_ctrl.eligible_word;
  assign timer_enabled = handshake_start ? cfg.ack_timeout != '0 : timer_enabled_q;
  assign timeout_is_one = handshake_start ? cfg.ack_timeout == TIMEOUT_W'(1) : timeout_is_one_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_enabled_q     <= 1'b0;
      timeout_is_one_q    <= 1'b0;
      timeout_minus_one_q <= '0;
      elapsed_q           <= '0;
      elapsed_match_q     <= 1'b0;
    end else begin
      if (handshake_start) begin
        timer_enabled_q     <= timer_enabled;
        timeout_is_one_q    <= timeout_is_one;
        timeout_minus_one_q <= cfg.ack_timeout - TIMEOUT_W'(1);
      end
      if (timer_restart) begin
        elapsed_q       <= TIMEOUT_W'(1);
        elapsed_match_q <= timeout_is_one;
      end else if (ack_wait_q || cal_req_q) begin
        elapsed_q       <= elapsed_q + TIMEOUT_W'(1);
        elapsed_match_q <= elapsed_q == timeout_minus_one_q;
      end
    end
  end

  assign ack_timeout = timer_enabled && elapsed_match_q && !timer_restart &&
      ((ack_wait_q && cal_ack_sync) || request_open);

  // reported state
  always_comb begin
    case (step_q)
      STEP_CURVE_WAIT, STEP_PREPARE, STEP_CLEAR: state = SEQ_CLEAR;
      STEP_ACCUMULATE: state = SEQ_ACCUMULATE;
      STEP_STATS: state = SEQ_STATS;
      STEP_CLAIM: state = SEQ_CLAIM;
      STEP_SOLVE: state = SEQ_SOLVE;
      STEP_CURVE: state = SEQ_CURVE;
      STEP_ARM, STEP_WAIT_COMMIT: state = SEQ_WAIT_COMMIT;
      default: state = curve_running ? SEQ_CURVE : SEQ_IDLE;
    endcase
  end

  assign lane   = lane_q;
  assign result = result_q;

  // a start is reported busy from its command cycle, so a status read right after it never sees idle
  assign busy   = round_q || (step_q == STEP_IDLE && command.start && first_valid);

  // events
  always_comb begin
    events = '0;
    if (command.cal_reset && step_q != STEP_IDLE) begin
      if (step_q == STEP_WAIT_COMMIT && table_ctrl.commit_done) begin
        events.cal_done = 1'b1;
      end else begin
        events.cal_refused = 1'b1;
      end
    end else if (finish) begin
      events.cal_done = finish_result == RESULT_OK;
      events.cal_refused = finish_result != RESULT_OK;
    end
    events.commit = table_ctrl.commit_done;
    events.boundary_timeout = table_ctrl.commit_timeout;
    events.command_refused = command_done && command_code != COMMAND_OK;
    events.round_done = (finish && !next_valid_q && !command.cal_reset) ||
        (step_q == STEP_IDLE && command.start && !first_valid && !command.cal_reset);
  end

endmodule
