module ost_solve_checker #(
    parameter int unsigned CODE_W = ost_pkg::CODE_W,
    parameter int unsigned READ_DEPTH = 8,
    parameter int unsigned STREAM_DEPTH = 4,
    parameter int unsigned OUT_DEPTH = 32,
    parameter int unsigned LEVEL_DEPTH = 32,
    parameter int unsigned DIVISOR_W = ost_pkg::BIN_W
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input logic stats_start,
    input logic match_start,
    input logic curve_start,
    input logic cal_reset,
    input logic stats_done,
    input logic match_done,
    input logic curve_done,
    input logic busy,
    input logic absolute_mode,
    input logic start_absolute,
    input ost_pkg::result_e stats_result,
    input logic [CODE_W-1:0] span_low,
    input logic [CODE_W-1:0] span_high,

    input logic target_valid,
    input logic target_ready,
    input logic [CODE_W-2:0] target_addr,
    input logic reference_valid,
    input logic reference_ready,
    input logic [CODE_W-2:0] reference_addr,
    input logic target_push,
    input logic [$clog2(READ_DEPTH+1)-1:0] target_stored,
    input logic target_pop,
    input logic reference_push,
    input logic [$clog2(READ_DEPTH+1)-1:0] reference_stored,
    input logic reference_pop,

    input logic centre_push,
    input logic [$clog2(STREAM_DEPTH+1)-1:0] centre_count,
    input logic centre_pop,
    input logic bin_push,
    input logic [$clog2(STREAM_DEPTH+1)-1:0] bin_count,
    input logic bin_pop,

    input logic [$clog2(OUT_DEPTH+1)-1:0] out_credit,
    input logic [$clog2(OUT_DEPTH+1)-1:0] out_count,
    input logic quotient_valid,

    input logic divide_valid,
    input logic divide_beyond,
    input logic [DIVISOR_W:0] dividend,
    input logic [DIVISOR_W-1:0] divisor,

    input logic match_valid,
    input logic match_ready,
    input logic [CODE_W-1:0] match_code,
    input logic [CODE_W-1:0] match_bin,
    input logic [ost_pkg::FRACTION_W-1:0] match_fraction,
    input logic match_last,
    input logic [ost_pkg::LEVEL_W-1:0] match_level,

    input logic prepass_start,
    input logic prepass_done,
    input logic stream_operand,
    input logic prepass_operand,
    input logic level_operand,
    input logic level_full,
    input logic gain_operand,
    input logic [DIVISOR_W:0] sine_dividend,
    input logic [DIVISOR_W-1:0] sine_divisor,
    input logic [$clog2(LEVEL_DEPTH+1)-1:0] level_credit,
    input logic [$clog2(LEVEL_DEPTH+1)-1:0] level_count,
    input logic level_push
);

  localparam logic [CODE_W-1:0] LAST_CODE = '1;

  // histogram requests hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && target_valid && !target_ready && !abort |=> target_valid && $stable(
      target_addr
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && reference_valid && !reference_ready && !abort |=> reference_valid && $stable(
      reference_addr
  ));

  // word queues never overflow, by the read credit
  assert property (@(posedge clk) disable iff (!rst_n)
      target_push |-> 32'(target_stored) < READ_DEPTH || target_pop);
  assert property (@(posedge clk) disable iff (!rst_n)
      reference_push |-> 32'(reference_stored) < READ_DEPTH || reference_pop);
  assert property (@(posedge clk) disable iff (!rst_n)
      centre_push |-> 32'(centre_count) < STREAM_DEPTH || centre_pop);
  assert property (@(posedge clk) disable iff (!rst_n)
      bin_push |-> 32'(bin_count) < STREAM_DEPTH || bin_pop);

  // divider credit covers the output queue
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(out_credit) <= OUT_DEPTH && out_count <= out_credit);
  assert property (@(posedge clk) disable iff (!rst_n) quotient_valid |-> 32'(out_count) < OUT_DEPTH);

  // divider operands in range, unless the centre passed the top of the last bin
  assert property (@(posedge clk) disable iff (!rst_n)
      divide_valid && !divide_beyond |-> dividend < {divisor, 1'b0});

  // an accepted span leaves out code 0 and is not empty
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_done && stats_result == ost_pkg::RESULT_OK |-> span_low != '0 && span_low <= span_high);

  // match stream
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && match_valid && !match_ready && !abort |=> match_valid
      && $stable(
      {match_code, match_bin, match_fraction, match_last, match_level}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      match_valid |-> match_last == (match_code == (absolute_mode ? LAST_CODE : span_high)));

  logic [CODE_W-1:0] next_code;
  logic matching;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      matching  <= 1'b0;
      next_code <= '0;
    end else if (match_start && !busy) begin
      matching  <= 1'b1;
      next_code <= start_absolute ? CODE_W'(1) : span_low;
    end else if (curve_start && !cal_reset && !busy) begin
      matching  <= 1'b1;
      next_code <= CODE_W'(1);
    end else if (match_valid && match_ready) begin
      next_code <= match_code + CODE_W'(1);
      if (match_last) begin
        matching <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || abort)
      match_valid && matching |-> match_code == next_code);
  assert property (@(posedge clk) disable iff (!rst_n || abort) match_valid |-> matching);

  // done pulses and busy
  assert property (@(posedge clk) disable iff (!rst_n) stats_done |=> !stats_done);
  assert property (@(posedge clk) disable iff (!rst_n) match_done |=> !match_done);
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      rst_n && stats_start && !busy |=> busy until stats_done);
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> !busy);

  // absolute prepass before the statistics result, and the sine path's operands
  logic prepass_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || stats_start) begin
      prepass_seen <= 1'b0;
    end else if (prepass_done) begin
      prepass_seen <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) prepass_start |-> busy && absolute_mode);
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_done && absolute_mode |-> prepass_seen);
  assert property (@(posedge clk) disable iff (!rst_n) !(stream_operand && prepass_operand));
  assert property (@(posedge clk) disable iff (!rst_n)
      level_operand && !level_full |-> sine_dividend < {sine_divisor, 1'b0});
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(level_credit) <= LEVEL_DEPTH && level_count <= level_credit);
  assert property (@(posedge clk) disable iff (!rst_n) level_push |-> 32'(level_count) < LEVEL_DEPTH);

  // the gain divisor D is above one unit whenever the result can be OK
  logic gain_in_range;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || stats_start) begin
      gain_in_range <= 1'b1;
    end else if (gain_operand) begin
      gain_in_range <= sine_dividend < {sine_divisor, 1'b0};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      stats_done && absolute_mode && stats_result == ost_pkg::RESULT_OK |-> gain_in_range);

  // a curve pass runs to its end through the calibration reset, with busy high
  logic curve_running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      curve_running <= 1'b0;
    end else if (curve_start && !cal_reset && !busy) begin
      curve_running <= 1'b1;
    end else if (curve_done) begin
      curve_running <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) curve_running && !curve_done |-> busy);
  assert property (@(posedge clk) disable iff (!rst_n) curve_done |-> curve_running);
  assert property (@(posedge clk) disable iff (!rst_n) curve_done |=> !curve_done);
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && curve_running && cal_reset |=> busy || curve_done);
  assert property (@(posedge clk) disable iff (!rst_n) match_done |-> !curve_running);

endmodule

bind ost_solve ost_solve_checker #(
    .CODE_W      (CODE_W),
    .READ_DEPTH  (READ_DEPTH),
    .STREAM_DEPTH(STREAM_DEPTH),
    .OUT_DEPTH   (OUT_DEPTH),
    .LEVEL_DEPTH (LEVEL_DEPTH)
) u_solve_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .abort           (abort),
    .stats_start     (ctrl.stats_start),
    .match_start     (ctrl.match_start),
    .curve_start     (ctrl.curve_start),
    .cal_reset       (ctrl.cal_reset),
    .stats_done      (ctrl.stats_done),
    .match_done      (ctrl.match_done),
    .curve_done      (ctrl.curve_done),
    .busy            (ctrl.busy),
    .absolute_mode   (absolute_mode),
    .start_absolute  (ctrl.mode == ost_pkg::MODE_ABSOLUTE),
    .stats_result    (ctrl.stats_result),
    .span_low        (ctrl.span_low),
    .span_high       (ctrl.span_high),
    .target_valid    (read.target_valid),
    .target_ready    (read.target_ready),
    .target_addr     (read.target_addr),
    .reference_valid (read.reference_valid),
    .reference_ready (read.reference_ready),
    .reference_addr  (read.reference_addr),
    .target_push     (u_target_reader.response_taken),
    .target_stored   (u_target_reader.stored),
    .target_pop      (u_target_reader.word_pop),
    .reference_push  (u_reference_reader.response_taken),
    .reference_stored(u_reference_reader.stored),
    .reference_pop   (u_reference_reader.word_pop),
    .centre_push     (u_match.target_push),
    .centre_count    (u_match.target_count),
    .centre_pop      (u_match.target_head_pop),
    .bin_push        (u_match.reference_bin_valid),
    .bin_count       (u_match.reference_count),
    .bin_pop         (u_match.reference_head_pop),
    .out_credit      (u_match.out_credit),
    .out_count       (u_match.out_count),
    .quotient_valid  (u_match.quotient_valid),
    .divide_valid    (u_match.operand_valid),
    .divide_beyond   (u_match.operand_tag[0]),
    .dividend        (u_match.numerator),
    .divisor         (u_match.denominator),
    .match_valid     (match.valid),
    .match_ready     (match.ready),
    .match_code      (match.code),
    .match_bin       (match.reference_bin),
    .match_fraction  (match.fraction),
    .match_last      (match.last),
    .match_level     (match.level),
    .prepass_start   (prepass_start),
    .prepass_done    (prepass_done),
    .stream_operand  (u_sine.sum_valid),
    .prepass_operand (u_sine.divide_issue),
    .level_operand   (u_sine.sum_valid),
    .level_full      (u_sine.cumulative >= u_sine.accepted),
    .gain_operand    (u_sine.gain_issue),
    .sine_dividend   (u_sine.dividend),
    .sine_divisor    (u_sine.divisor),
    .level_credit    (u_sine.out_credit),
    .level_count     (u_sine.out_count),
    .level_push      (u_sine.scaled_valid)
);
