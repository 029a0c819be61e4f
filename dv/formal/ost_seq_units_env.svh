// map, only the lanes' tables are read
assign map.table_of_lane = table_of_lane;
assign map.lane_of_table = '0;
assign map.table_live = '0;
assign map.spare_table = '0;
assign map.generation = '0;
assign map.lane_generation = '0;

// tables: one commit armed at a time, disarmed by its commit, a cancel or a calibration reset
logic table_init_q;
logic armed_q;
logic arm_accept;

assign arm_accept = op_accept && (table_ctrl.op == TABLE_OP_ARM_BUILD ||
    table_ctrl.op == TABLE_OP_HOST_COMMIT || table_ctrl.op == TABLE_OP_REVERT);

always_ff @(posedge clk) begin
  if (!rst_n) begin
    table_init_q <= 1'b1;
    armed_q <= 1'b0;
  end else begin
    if (table_init_end) begin
      table_init_q <= 1'b0;
    end
    if (commit_done || table_ctrl.cal_reset ||
        (table_ctrl.op == TABLE_OP_CANCEL && op_accept)) begin
      armed_q <= 1'b0;
    end else if (arm_accept) begin
      armed_q <= 1'b1;
    end
  end
end

assign table_ctrl.op_accept = op_accept;
assign table_ctrl.op_refuse = table_ctrl.op != TABLE_OP_NONE && !op_accept;
assign table_ctrl.spare_state = spare_state_e'(spare_state);
assign table_ctrl.spare_source = spare_source_e'(spare_source);
assign table_ctrl.spare_lane = spare_lane;
assign table_ctrl.armed = armed_q;
assign table_ctrl.init_busy = table_init_q;
assign table_ctrl.commit_done = commit_done;
assign table_ctrl.commit_lane = commit_lane;
assign table_ctrl.commit_timeout = commit_timeout;
assign table_ctrl.host_write = host_write;
assign table_ctrl.commit_index = '0;

// solver and build: a pass answers only after its start, and a calibration reset ends all
// but the curve passes
logic stats_pending_q;
logic build_pending_q;
logic solve_curve_pending_q;
logic build_curve_pending_q;

always_ff @(posedge clk) begin
  if (!rst_n) begin
    stats_pending_q <= 1'b0;
    build_pending_q <= 1'b0;
    solve_curve_pending_q <= 1'b0;
    build_curve_pending_q <= 1'b0;
  end else begin
    if (solve_ctrl.cal_reset || stats_done) begin
      stats_pending_q <= 1'b0;
    end else if (solve_ctrl.stats_start) begin
      stats_pending_q <= 1'b1;
    end
    if (build_ctrl.cal_reset || build_done) begin
      build_pending_q <= 1'b0;
    end else if (build_ctrl.start) begin
      build_pending_q <= 1'b1;
    end
    if (solve_ctrl.curve_start) begin
      solve_curve_pending_q <= 1'b1;
    end else if (solve_curve_done) begin
      solve_curve_pending_q <= 1'b0;
    end
    if (build_ctrl.curve_start) begin
      build_curve_pending_q <= 1'b1;
    end else if (build_curve_done) begin
      build_curve_pending_q <= 1'b0;
    end
  end
end

assign solve_ctrl.stats_done = stats_done;
assign solve_ctrl.stats_result = result_e'(stats_result);
assign solve_ctrl.span_low = span_low;
assign solve_ctrl.span_high = span_high;
assign solve_ctrl.match_done = 1'b0;
assign solve_ctrl.curve_done = solve_curve_done;
assign solve_ctrl.busy = stats_pending_q || solve_curve_pending_q;
assign build_ctrl.done = build_done;
assign build_ctrl.result = result_e'(build_result);
assign build_ctrl.curve_done = build_curve_done;
assign build_ctrl.busy = build_pending_q || build_curve_pending_q;
assign build_ctrl.curve_valid = curve_valid;

// the stand-ins answer only within their handshakes
always_comb begin
  if (op_accept) begin
    assume (table_ctrl.op != TABLE_OP_NONE);
  end
  if (arm_accept) begin
    assume (!armed_q);
  end
  if (table_ctrl.op == TABLE_OP_CANCEL && op_accept) begin
    assume (armed_q && !commit_done);
  end
  if (commit_done) begin
    assume (armed_q);
  end
  assume ((spare_state == SPARE_ARMED) == armed_q);
  assume (spare_state <= SPARE_ARMED);
  if (stats_done) begin
    assume (stats_pending_q);
  end
  if (build_done) begin
    assume (build_pending_q);
  end
  if (solve_curve_done) begin
    assume (solve_curve_pending_q);
  end
  if (build_curve_done) begin
    assume (build_curve_pending_q);
  end
  assume (result_e'(stats_result) inside {RESULT_OK, RESULT_CLIPPING, RESULT_AMPLITUDE_LOW,
      RESULT_TONE_LOCKED, RESULT_MISSING_CODE, RESULT_LOW_BIN_COUNT});
  assume (result_e'(build_result) inside {RESULT_OK, RESULT_NON_MONOTONIC, RESULT_INL_LIMIT});
end
