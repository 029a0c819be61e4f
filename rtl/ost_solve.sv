module ost_solve
  import ost_pkg::COUNT_W, ost_pkg::LIMIT_W, ost_pkg::LOG2_W, ost_pkg::LEVEL_W;
  import ost_pkg::count_add;
  import ost_pkg::result_e, ost_pkg::RESULT_OK, ost_pkg::RESULT_CLIPPING;
  import ost_pkg::RESULT_AMPLITUDE_LOW, ost_pkg::RESULT_TONE_LOCKED;
  import ost_pkg::RESULT_MISSING_CODE, ost_pkg::RESULT_LOW_BIN_COUNT;
#(
    parameter int unsigned CODE_W = ost_pkg::CODE_W,
    parameter int unsigned BIN_W  = ost_pkg::BIN_W
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the statistics limits are read here
    input ost_pkg::cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic [CODE_W:0] limit_min_span,
    ost_solve_ctrl_if.solver ctrl,
    ost_hist_read_if.solver read,
    ost_match_if.solver match
);

  localparam int unsigned ADDR_W = CODE_W - 1;
  localparam int unsigned WORD_W = 2 * BIN_W;
  localparam int unsigned SPAN_W = CODE_W + 1;
  localparam int unsigned PRODUCT_W = COUNT_W + LIMIT_W;
  localparam int unsigned STATS_DEPTH = 5;
  localparam int unsigned READ_DEPTH = 8;
  localparam int unsigned MIN_SPAN_W = $bits(limit_min_span);
  localparam int unsigned WIDTH_W = SPAN_W > MIN_SPAN_W ? SPAN_W : MIN_SPAN_W;
  localparam int unsigned STREAM_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 32;
  localparam int unsigned LEVEL_DEPTH = 32;

  typedef enum logic [2:0] {
    SOLVE_IDLE    = 3'd0,
    SOLVE_STATS   = 3'd1,
    SOLVE_PREPASS = 3'd2,
    SOLVE_FINISH  = 3'd3,
    SOLVE_MATCH   = 3'd4,
    SOLVE_CURVE   = 3'd5,
    SOLVE_DRAIN   = 3'd6
  } solve_state_e;

  solve_state_e state;

  logic abort;
  logic absolute_mode;
  logic curve_pass;
  logic stats_begin;
  logic match_begin;
  logic curve_begin;

  // calibration inputs, held for the pass
  logic [COUNT_W-1:0] accepted;
  logic [COUNT_W-1:0] overrange;
  logic [BIN_W-1:0] min_bin;
  logic [MIN_SPAN_W-1:0] min_span;

  // histogram readers
  logic target_start;
  logic reference_start;
  logic target_stop;
  logic reference_stop;
  logic match_target_stop;
  logic match_reference_stop;
  logic [WORD_W-1:0] target_word;
  logic [WORD_W-1:0] reference_word;
  logic target_word_valid;
  logic reference_word_valid;
  logic target_word_pop;
  logic reference_word_pop;
  logic target_busy;
  logic reference_busy;
  logic match_target_pop;
  logic match_reference_pop;
  logic match_done;

  // The curve pass runs to its end, so the calibration reset is ignored once it has started. A
  // reset in the cycle of the start wins, and no pass starts.
  assign abort = ctrl.cal_reset && !curve_pass;
  assign stats_begin = state == SOLVE_IDLE && ctrl.stats_start;
  assign match_begin = state == SOLVE_IDLE && !ctrl.stats_start && ctrl.match_start;
  assign curve_begin = state == SOLVE_IDLE && !ctrl.stats_start && !ctrl.match_start
      && ctrl.curve_start && !ctrl.cal_reset;
  assign target_start = stats_begin || match_begin;
  assign reference_start = stats_begin || (match_begin && ctrl.mode != ost_pkg::MODE_ABSOLUTE)
      || curve_begin;
  assign target_stop = state == SOLVE_DRAIN
      || (state == SOLVE_MATCH && !absolute_mode && match_target_stop);
  assign reference_stop = state == SOLVE_DRAIN
      || (state == SOLVE_MATCH && !absolute_mode && match_reference_stop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      absolute_mode <= 1'b0;
    end else if (stats_begin || match_begin) begin
      absolute_mode <= ctrl.mode == ost_pkg::MODE_ABSOLUTE;
    end else if (curve_begin) begin
      absolute_mode <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      curve_pass <= 1'b0;
    end else if (curve_begin) begin
      curve_pass <= 1'b1;
    end else if (state == SOLVE_IDLE) begin
      curve_pass <= 1'b0;
    end
  end

  ost_solve_reader #(
      .ADDR_W(ADDR_W),
      .DATA_W(WORD_W),
      .DEPTH (READ_DEPTH)
  ) u_target_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (abort),
      .start         (target_start),
      .stop          (target_stop),
      .request_valid (read.target_valid),
      .request_ready (read.target_ready),
      .request_addr  (read.target_addr),
      .response_valid(read.target_data_valid),
      .response_data (read.target_data),
      .word          (target_word),
      .word_valid    (target_word_valid),
      .word_pop      (target_word_pop),
      .busy          (target_busy)
  );

  ost_solve_reader #(
      .ADDR_W(ADDR_W),
      .DATA_W(WORD_W),
      .DEPTH (READ_DEPTH)
  ) u_reference_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (abort),
      .start         (reference_start),
      .stop          (reference_stop),
      .request_valid (read.reference_valid),
      .request_ready (read.reference_ready),
      .request_addr  (read.reference_addr),
      .response_valid(read.reference_data_valid),
      .response_data (read.reference_data),
      .word          (reference_word),
      .word_valid    (reference_word_valid),
      .word_pop      (reference_word_pop),
      .busy          (reference_busy)
  );

  // pass control
  logic stats_pop;
  logic stats_last_pop;
  logic [ADDR_W-1:0] stats_word;
  logic [STATS_DEPTH-1:0] stats_valid;
  logic [STATS_DEPTH-1:0] stats_last;

  logic stats_word_pending;
  logic limits_ready;
  logic match_target_valid;
  logic match_reference_valid;
  logic sine_word_valid;
  logic sine_word_pop;
  logic prepass_done;
  logic endpoints_close;
  logic sine_done;

  assign stats_pop = state == SOLVE_STATS && target_word_valid && reference_word_valid
      && stats_word_pending && limits_ready;
  assign stats_last_pop = stats_pop && stats_word == '1;
  assign target_word_pop = stats_pop || match_target_pop || (sine_word_pop && !curve_pass);
  assign reference_word_pop = stats_pop || match_reference_pop || (sine_word_pop && curve_pass);
  assign match_target_valid = target_word_valid && state == SOLVE_MATCH && !absolute_mode;
  assign match_reference_valid = reference_word_valid && state == SOLVE_MATCH && !absolute_mode;
  assign sine_word_valid = curve_pass ? reference_word_valid && state == SOLVE_CURVE
      : target_word_valid && state == SOLVE_MATCH && absolute_mode;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state <= SOLVE_IDLE;
      stats_word <= '0;
      stats_word_pending <= 1'b0;
    end else begin
      case (state)
        SOLVE_IDLE: begin
          if (stats_begin) begin
            state <= SOLVE_STATS;
            stats_word <= '0;
            stats_word_pending <= 1'b1;
          end else if (match_begin) begin
            state <= SOLVE_MATCH;
          end else if (curve_begin) begin
            state <= SOLVE_CURVE;
          end
        end
        SOLVE_STATS: begin
          if (stats_pop) begin
            stats_word <= stats_word + ADDR_W'(1);
          end
          if (stats_last_pop) begin
            stats_word_pending <= 1'b0;
          end
          if (stats_valid[STATS_DEPTH-1] && stats_last[STATS_DEPTH-1]) begin
            state <= absolute_mode ? SOLVE_PREPASS : SOLVE_FINISH;
          end
        end
        SOLVE_PREPASS: begin
          if (prepass_done) begin
            state <= SOLVE_FINISH;
          end
        end
        SOLVE_FINISH: begin
          state <= SOLVE_IDLE;
        end
        SOLVE_MATCH: begin
          if (match_done) begin
            state <= SOLVE_DRAIN;
          end
        end
        SOLVE_CURVE: begin
          if (sine_done) begin
            state <= SOLVE_DRAIN;
          end
        end
        SOLVE_DRAIN: begin
          if (!target_busy && !reference_busy) begin
            state <= SOLVE_IDLE;
          end
        end
        default: begin
          state <= SOLVE_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted  <= '0;
      overrange <= '0;
      min_bin   <= '0;
      min_span  <= '0;
    end else if (stats_begin || match_begin) begin
      accepted  <= ctrl.accepted;
      overrange <= ctrl.overrange;
      min_bin   <= cfg.limit_min_bin;
      min_span  <= limit_min_span;
    end
  end

  // limit products and the span's tail bounds, before the first word is taken
  localparam int unsigned LIMITS = 4;
  localparam int unsigned LIMIT_CLIP = 0;
  localparam int unsigned LIMIT_DIST = 1;
  localparam int unsigned LIMIT_TAIL = 2;
  localparam int unsigned LIMIT_END = 3;

  logic [LIMITS-1:0][PRODUCT_W-1:0] limit_product;
  logic [COUNT_W-1:0] tail_count;
  logic [COUNT_W-1:0] tail_ceiling;
  logic tail_ceiling_valid;

  ost_solve_limits #(
      .LIMITS    (LIMITS),
      .LIMIT_TAIL(LIMIT_TAIL)
  ) u_limits (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (abort),
      .start             (stats_begin),
      .start_accepted    (ctrl.accepted),
      .accepted          (accepted),
      .factor            ({cfg.limit_end, cfg.limit_tail, cfg.limit_dist, cfg.limit_clip}),
      .product           (limit_product),
      .tail_count        (tail_count),
      .tail_ceiling      (tail_ceiling),
      .tail_ceiling_valid(tail_ceiling_valid),
      .ready             (limits_ready)
  );

  // statistics stage 1: both words, pair sums and bin flags
  logic [1:0][BIN_W-1:0] s1_target;
  logic [1:0][BIN_W-1:0] s1_reference;
  logic [ADDR_W-1:0] s1_word;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      stats_valid <= '0;
      stats_last  <= '0;
    end else begin
      stats_valid <= {stats_valid[STATS_DEPTH-2:0], stats_pop};
      stats_last  <= {stats_last[STATS_DEPTH-2:0], stats_last_pop};
    end
  end

  always_ff @(posedge clk) begin
    if (stats_pop) begin
      s1_target <= target_word;
      s1_reference <= reference_word;
      s1_word <= stats_word;
    end
  end

  // statistics stage 2: word sums and flags
  logic [BIN_W-1:0] s2_target_even;
  logic [BIN_W-1:0] s2_reference_even;
  logic [COUNT_W-1:0] s2_target_pair;
  logic [COUNT_W-1:0] s2_reference_pair;
  logic [1:0] s2_target_nonzero;
  logic [1:0] s2_reference_nonzero;
  logic [1:0] s2_target_low;
  logic [ADDR_W-1:0] s2_word;

  always_ff @(posedge clk) begin
    s2_target_even <= s1_target[0];
    s2_reference_even <= s1_reference[0];
    s2_target_pair <= count_add(COUNT_W'(s1_target[0]), COUNT_W'(s1_target[1]));
    s2_reference_pair <= count_add(COUNT_W'(s1_reference[0]), COUNT_W'(s1_reference[1]));
    s2_word <= s1_word;
    for (int unsigned half = 0; half < 2; half++) begin
      s2_target_nonzero[half] <= s1_target[half] != '0;
      s2_reference_nonzero[half] <= s1_reference[half] != '0;
      s2_target_low[half] <= s1_target[half] < min_bin;
    end
  end

  // statistics stage 3: cumulative counts
  logic [COUNT_W-1:0] target_sum;
  logic [COUNT_W-1:0] reference_sum;
  logic [COUNT_W-1:0] s3_target_before;
  logic [1:0][COUNT_W-1:0] s3_target_cumulative;
  logic [1:0][COUNT_W-1:0] s3_reference_cumulative;
  logic [1:0] s3_target_zero;
  logic [1:0] s3_target_low;
  logic [ADDR_W-1:0] s3_word;

  always_ff @(posedge clk) begin
    if (!rst_n || stats_begin) begin
      target_sum <= '0;
      reference_sum <= '0;
    end else if (stats_valid[1]) begin
      target_sum <= count_add(target_sum, s2_target_pair);
      reference_sum <= count_add(reference_sum, s2_reference_pair);
    end
  end

  always_ff @(posedge clk) begin
    s3_target_before <= target_sum;
    s3_target_cumulative[0] <= count_add(target_sum, COUNT_W'(s2_target_even));
    s3_target_cumulative[1] <= count_add(target_sum, s2_target_pair);
    s3_reference_cumulative[0] <= count_add(reference_sum, COUNT_W'(s2_reference_even));
    s3_reference_cumulative[1] <= count_add(reference_sum, s2_reference_pair);
    s3_target_zero <= ~s2_target_nonzero;
    s3_target_low <= s2_target_low;
    s3_word <= s2_word;
  end

  // occupied range of both histograms
  logic target_found;
  logic reference_found;
  logic [CODE_W-1:0] reference_first;
  logic [CODE_W-1:0] reference_last;
  logic [CODE_W-1:0] even_code;
  logic [CODE_W-1:0] odd_code;

  assign even_code = {s2_word, 1'b0};
  assign odd_code  = {s2_word, 1'b1};

  always_ff @(posedge clk) begin
    if (!rst_n || stats_begin) begin
      target_found <= 1'b0;
      reference_found <= 1'b0;
      reference_first <= '0;
      reference_last <= '0;
    end else if (stats_valid[1]) begin
      target_found <= target_found || (|s2_target_nonzero);
      reference_found <= reference_found || (|s2_reference_nonzero);
      if (!reference_found) begin
        reference_first <= s2_reference_nonzero[0] ? even_code : odd_code;
      end
      if (s2_reference_nonzero[1]) begin
        reference_last <= odd_code;
      end else if (s2_reference_nonzero[0]) begin
        reference_last <= even_code;
      end
    end
  end

  // end bins and the reference's cumulative counts at both ends, for absolute mode
  localparam int unsigned END_BINS = 4;
  localparam int unsigned END_TARGET_LOW = 0;
  localparam int unsigned END_TARGET_HIGH = 1;
  localparam int unsigned END_REFERENCE_LOW = 2;
  localparam int unsigned END_REFERENCE_HIGH = 3;

  logic [END_BINS-1:0][BIN_W-1:0] end_bin;
  logic [END_BINS-1:0] end_short;
  logic [COUNT_W-1:0] first_cumulative;
  logic [COUNT_W-1:0] last_cumulative;

  always_ff @(posedge clk) begin
    if (stats_valid[0] && s1_word == '0) begin
      end_bin[END_TARGET_LOW] <= s1_target[0];
      end_bin[END_REFERENCE_LOW] <= s1_reference[0];
    end
    if (stats_valid[0] && s1_word == '1) begin
      end_bin[END_TARGET_HIGH] <= s1_target[1];
      end_bin[END_REFERENCE_HIGH] <= s1_reference[1];
    end
    if (stats_valid[2] && s3_word == '0) begin
      first_cumulative <= s3_reference_cumulative[0];
    end
    if (stats_valid[2] && s3_word == '1) begin
      last_cumulative <= s3_reference_cumulative[0];
    end
  end

  // h(e) * 2^16 < LIM_END * N, while the prepass runs
  always_ff @(posedge clk) begin
    for (int unsigned bin = 0; bin < END_BINS; bin++) begin
      end_short[bin] <= PRODUCT_W'({end_bin[bin], LIMIT_W'(0)}) < limit_product[LIMIT_END];
    end
  end

  // statistics stage 4: each code against both tail bounds
  logic [1:0] s4_above_tail;
  logic [1:0] s4_below_ceiling;
  logic [1:0] s4_target_zero;
  logic [1:0] s4_target_low;
  logic [ADDR_W-1:0] s4_word;

  always_ff @(posedge clk) begin
    s4_above_tail[0] <= s3_target_before >= tail_count;
    s4_above_tail[1] <= s3_target_cumulative[0] >= tail_count;
    for (int unsigned half = 0; half < 2; half++) begin
      s4_below_ceiling[half] <= tail_ceiling_valid && s3_target_cumulative[half] <= tail_ceiling;
    end
    s4_target_zero <= s3_target_zero;
    s4_target_low <= s3_target_low;
    s4_word <= s3_word;
  end

  // span and holes inside it
  // C_t is monotonic, so k_lo <= k <= k_hi holds exactly when C_t(k-1) >= t and C_t(k) <= N - t.
  logic [1:0] s4_in_span;
  logic span_low_found;
  logic span_high_found;
  logic [CODE_W-1:0] span_low;
  logic [CODE_W-1:0] span_high;
  logic zero_in_span;
  logic low_in_span;

  assign s4_in_span = s4_above_tail & s4_below_ceiling;

  always_ff @(posedge clk) begin
    if (!rst_n || stats_begin) begin
      span_low_found <= 1'b0;
      span_high_found <= 1'b0;
      span_low <= '0;
      span_high <= '0;
      zero_in_span <= 1'b0;
      low_in_span <= 1'b0;
    end else if (stats_valid[3]) begin
      if (!span_low_found && |s4_above_tail) begin
        span_low_found <= 1'b1;
        span_low <= {s4_word, !s4_above_tail[0]};
      end
      if (|s4_below_ceiling) begin
        span_high_found <= 1'b1;
        span_high <= {s4_word, s4_below_ceiling[1]};
      end
      if (|(s4_in_span & s4_target_zero)) begin
        zero_in_span <= 1'b1;
      end
      if (|(s4_in_span & s4_target_low)) begin
        low_in_span <= 1'b1;
      end
    end
  end

  // statistics stage 4 and 5: lane-distribution distance
  logic [1:0][COUNT_W-1:0] s4_difference;
  logic [COUNT_W-1:0] s5_difference;
  logic [COUNT_W-1:0] distance;

  always_ff @(posedge clk) begin
    for (int unsigned half = 0; half < 2; half++) begin
      if (s3_target_cumulative[half] >= s3_reference_cumulative[half]) begin
        s4_difference[half] <= s3_target_cumulative[half] - s3_reference_cumulative[half];
      end else begin
        s4_difference[half] <= s3_reference_cumulative[half] - s3_target_cumulative[half];
      end
    end
    s5_difference <= s4_difference[0] > s4_difference[1] ? s4_difference[0] : s4_difference[1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stats_begin) begin
      distance <= '0;
    end else if (stats_valid[STATS_DEPTH-1] && s5_difference > distance) begin
      distance <= s5_difference;
    end
  end

  // checks in their order of precedence
  logic [SPAN_W-1:0] reference_width;
  logic clipping;
  logic amplitude_low;
  logic tone_locked;
  result_e result;

  assign reference_width = reference_found
      ? SPAN_W'(reference_last) - SPAN_W'(reference_first) + SPAN_W'(1) : '0;
  assign clipping = overrange > limit_product[LIMIT_CLIP][PRODUCT_W-1:LIMIT_W]
      || (absolute_mode && accepted != '0 && endpoints_close);
  assign amplitude_low = WIDTH_W'(reference_width) < WIDTH_W'(min_span) || !target_found
      || !span_low_found || !span_high_found || span_low > span_high
      || (absolute_mode && |end_short);
  assign tone_locked = distance > limit_product[LIMIT_DIST][PRODUCT_W-1:LIMIT_W];

  always_comb begin
    if (clipping) begin
      result = RESULT_CLIPPING;
    end else if (amplitude_low) begin
      result = RESULT_AMPLITUDE_LOW;
    end else if (tone_locked) begin
      result = RESULT_TONE_LOCKED;
    end else if (zero_in_span) begin
      result = RESULT_MISSING_CODE;
    end else if (low_in_span) begin
      result = RESULT_LOW_BIN_COUNT;
    end else begin
      result = RESULT_OK;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      ctrl.stats_done <= 1'b0;
      ctrl.stats_result <= RESULT_OK;
      ctrl.span_low <= '0;
      ctrl.span_high <= '0;
    end else begin
      ctrl.stats_done <= state == SOLVE_FINISH;
      if (state == SOLVE_FINISH) begin
        ctrl.stats_result <= result;
        ctrl.span_low <= span_low;
        ctrl.span_high <= span_high;
      end
    end
  end

  // sine path: prepass after the statistics, then the table and curve passes
  logic prepass_start;
  logic level_valid;
  logic [CODE_W-1:0] level_code;
  logic [LEVEL_W-1:0] level;
  logic level_last;
  logic sine_start;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      prepass_start <= 1'b0;
    end else begin
      prepass_start <= state == SOLVE_STATS && absolute_mode && stats_valid[STATS_DEPTH-1]
          && stats_last[STATS_DEPTH-1];
    end
  end

  assign sine_start = (match_begin && ctrl.mode == ost_pkg::MODE_ABSOLUTE) || curve_begin;

  ost_solve_sine #(
      .CODE_W   (CODE_W),
      .BIN_W    (BIN_W),
      .OUT_DEPTH(LEVEL_DEPTH)
  ) u_sine (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .accepted        (accepted),
      .prepass_start   (prepass_start),
      .first_cumulative(first_cumulative),
      .last_cumulative (last_cumulative),
      .prepass_done    (prepass_done),
      .endpoints_close (endpoints_close),
      .pass_start      (sine_start),
      .word            (curve_pass ? reference_word : target_word),
      .word_valid      (sine_word_valid),
      .word_pop        (sine_word_pop),
      .level_valid     (level_valid),
      .level_ready     (match.ready),
      .level_code      (level_code),
      .level           (level),
      .level_last      (level_last),
      .done            (sine_done)
  );

  // matching and division
  logic relative_valid;
  logic [CODE_W-1:0] relative_code;
  logic relative_last;
  logic relative_done;

  ost_solve_match #(
      .CODE_W      (CODE_W),
      .BIN_W       (BIN_W),
      .STREAM_DEPTH(STREAM_DEPTH),
      .OUT_DEPTH   (OUT_DEPTH)
  ) u_match (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .start          (match_begin && ctrl.mode != ost_pkg::MODE_ABSOLUTE),
      .span_low       (ctrl.span_low),
      .span_high      (ctrl.span_high),
      .target_word    (target_word),
      .target_valid   (match_target_valid),
      .target_pop     (match_target_pop),
      .target_stop    (match_target_stop),
      .reference_word (reference_word),
      .reference_valid(match_reference_valid),
      .reference_pop  (match_reference_pop),
      .reference_stop (match_reference_stop),
      .match_valid    (relative_valid),
      .match_ready    (match.ready),
      .match_code     (relative_code),
      .match_bin      (match.reference_bin),
      .match_fraction (match.fraction),
      .match_last     (relative_last),
      .done           (relative_done)
  );

  // one of the two sources runs at a time
  assign match.valid = relative_valid || level_valid;
  assign match.code  = absolute_mode ? level_code : relative_code;
  assign match.last  = absolute_mode ? level_last : relative_last;
  assign match.level = level;
  assign match_done  = relative_done || (sine_done && !curve_pass);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl.curve_done <= 1'b0;
    end else begin
      ctrl.curve_done <= state == SOLVE_DRAIN && curve_pass && !target_busy && !reference_busy;
    end
  end

  assign ctrl.match_done = match_done;
  assign ctrl.busy = state != SOLVE_IDLE;

endmodule
