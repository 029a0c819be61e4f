module ost_skew_stats #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS
) (
    input logic clk,
    input logic rst_n,
    ost_skew_word_if.sink word,
    ost_skew_commit_if.stats commit,
    ost_skew_ctrl_if.stats ctrl,
    ost_skew_block_if.stats block
);

  import ost_skew_pkg::*;

  // decision cycle of the done and of the snapshot, counted from the decision of the last word
  localparam int unsigned CAPTURE = STATS_LATENCY - 1;

  localparam int unsigned HALF = SLOTS / 2;
  localparam int unsigned POSITION_W = $clog2(HALF);
  localparam int unsigned HISTORY = LAGS - 1;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned LOG2_W = $clog2(BLOCK_LOG2_MAX + 1);
  localparam int unsigned CLIPS_W = $clog2(SLOTS + 1);

  localparam int unsigned LAG_PRODUCT_W = 2 * STAT_W;
  localparam int unsigned SENS_PRODUCT_W = 2 * SENS_W;
  localparam int unsigned PAIR_W = SENS_PRODUCT_W + 1;
  localparam int unsigned PARITY_W = STAT_W + 1;

  // operand rounding and limits
  localparam int unsigned D_SHIFT = SAMPLE_FRAC_W;
  localparam int unsigned E_SHIFT = SAMPLE_FRAC_W - 2;
  localparam int STAT_MAX = 2 ** (STAT_W - 1) - 1;
  localparam int SENS_MAX = 2 ** (SENS_W - 1) - 1;

  // stages after the decision: operands, products (or the sums' operands)
  localparam int unsigned LAG_STAGES = 2;
  // sensitivity stages after the decision: pick, product, pair
  localparam int unsigned SENS_STAGES = 3;
  // accumulator parts, one cycle each
  localparam int unsigned LAG_PARTS = 3;
  localparam int unsigned SUM_PARTS = 2;
  localparam int unsigned SENS_PARTS = 3;
  localparam int unsigned CLIP_PARTS = 2;

  function automatic logic signed [STAT_W-1:0] output_operand(input logic [SAMPLE_W-1:0] sample);
    logic signed [SAMPLE_W:0] centred;
    logic signed [SAMPLE_W-SAMPLE_FRAC_W:0] whole;
    centred = $signed({1'b0, sample}) - $signed({1'b0, MID_SCALE}) +
        (SAMPLE_W + 1)'(2 ** (SAMPLE_FRAC_W - 1));
    whole = (SAMPLE_W - SAMPLE_FRAC_W + 1)'(centred >>> SAMPLE_FRAC_W);
    // the lower limit of the clamp is never reached
    if (int'(whole) > STAT_MAX) begin
      return STAT_W'(STAT_MAX);
    end
    return whole[STAT_W-1:0];
  endfunction

  function automatic logic signed [SENS_W-1:0] term_operand(input logic signed [FILTER_W-1:0] term,
                                                            input int unsigned shift);
    logic signed [FILTER_W:0] rounded;
    logic signed [FILTER_W:0] scaled;
    rounded = (FILTER_W + 1)'(term) + (FILTER_W + 1)'(2 ** (shift - 1));
    scaled  = rounded >>> shift;
    if (int'(scaled) > SENS_MAX) begin
      return SENS_W'(SENS_MAX);
    end
    if (int'(scaled) < -SENS_MAX) begin
      return SENS_W'(-SENS_MAX);
    end
    return scaled[SENS_W-1:0];
  endfunction

  // operands of the word on the port
  logic signed [STAT_W-1:0] word_v[SLOTS];
  logic signed [SENS_W-1:0] word_d[SLOTS];
  logic signed [SENS_W-1:0] word_e[SLOTS];
  logic [CLIPS_W-1:0] word_clips;

  // the same, one cycle later, with the settings of that cycle
  logic signed [STAT_W-1:0] op_v_q[SLOTS];
  logic signed [SENS_W-1:0] op_d_q[SLOTS];
  logic signed [SENS_W-1:0] op_e_q[SLOTS];
  logic [CLIPS_W-1:0] clips_q;
  logic word_valid_q;
  logic word_bypass_q;
  logic generation_match_q;
  logic adapt_q;
  logic bypass_q;
  logic restart_q;
  logic busy_q;
  logic armed_q;
  logic [LOG2_W-1:0] block_log2_q;

  // block state
  logic running_q;
  logic first_q;
  logic [WORD_COUNT_W-1:0] count_q;
  logic [WORD_COUNT_W-1:0] last_index_q;
  logic [LOG2_W-1:0] log2_q;
  logic [LOG2_W-1:0] whole_log2_q;
  logic [LOG2_W-1:0] log2_clamped;
  logic [WORD_COUNT_W-1:0] segment_mask_q;
  logic [POSITION_W-1:0] position_q;
  logic [STATS_LATENCY-1:0] last_q;
  logic armed_now;
  logic stop;
  logic draining;
  logic abandon;
  logic abandon_q;
  logic released_q;
  logic cut_q;
  logic primer;
  logic accumulate;
  logic cut;
  logic dropped;
  logic last;
  logic take;

  // top slots of the word taken before
  logic signed [STAT_W-1:0] prev_v_q[HISTORY];
  logic signed [SENS_W-1:0] prev_d_q[HISTORY];
  logic signed [SENS_W-1:0] prev_e_q[HISTORY];

  // operands reaching back into the word before, each source widened for the sensitivities
  logic signed [STAT_W-1:0] history_v[SLOTS+HISTORY];
  logic signed [SENS_W-1:0] history[SOURCES][SLOTS+HISTORY];

  // lag and slot sum operands, a stage behind the decision
  logic signed [STAT_W-1:0] lag_v_q[SLOTS+HISTORY];
  logic signed [STAT_W-1:0] sum_v_q[SLOTS];
  logic [CLIPS_W-1:0] lag_clips_q;
  logic [CLIPS_W-1:0] sum_clips_q;
  logic [LAG_STAGES-1:0] lag_add_q;
  logic [LAG_STAGES-1:0] lag_first_q;
  logic [LAG_STAGES-1:0] odd_q;

  // products
  logic signed [LAG_PRODUCT_W-1:0] lag_product_q[LAGS][SLOTS];
  logic signed [PARITY_W-1:0] parity_value[SLOTS];
  logic signed [SENS_W-1:0] pick[2][SOURCES][LAGS];
  logic signed [SENS_W-1:0] pick_q[2][SOURCES][LAGS];
  logic signed [SENS_PRODUCT_W-1:0] sens_product_q[2][SENS_KINDS];
  logic signed [PAIR_W-1:0] pair_q[SENS_KINDS];
  logic [SENS_STAGES-1:0] sens_add_q;
  logic [SENS_STAGES-1:0] sens_first_q;

  // sums
  logic signed [LAG_ACC_W-1:0] lag_total[LAGS][SLOTS];
  logic signed [SUM_ACC_W-1:0] sum_total[SLOTS];
  logic signed [SUM_ACC_W-1:0] parity_total[SLOTS];
  logic signed [SENS_ACC_W-1:0] sens_total[SENS_KINDS];
  logic signed [CLIP_COUNT_W-1:0] clip_total;
  logic capture;

  // snapshot
  logic signed [LAGS-1:0][SLOTS-1:0][LAG_ACC_W-1:0] lag_q;
  logic signed [SLOTS-1:0][SUM_ACC_W-1:0] sum_q;
  logic signed [SLOTS-1:0][SUM_ACC_W-1:0] parity_q;
  logic signed [SENS_KINDS-1:0][SENS_ACC_W-1:0] sens_q;
  logic [CLIP_COUNT_W-1:0] clip_count_q;
  logic [WORD_COUNT_W-1:0] words_q;
  logic [LOG2_W-1:0] words_log2_q;

  // operands
  always_comb begin
    word_clips = '0;
    for (int s = 0; s < SLOTS; s++) begin
      word_v[s] = output_operand(word.sample[s]);
      word_d[s] = term_operand($signed(word.d_term[s]), D_SHIFT);
      word_e[s] = term_operand($signed(word.e_term[s]), E_SHIFT);
      word_clips += CLIPS_W'(word.clip[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (word.valid) begin
      op_v_q  <= word_v;
      op_d_q  <= word_d;
      op_e_q  <= word_e;
      clips_q <= word_clips;
    end
  end

  // Every condition is registered and decided a cycle late, because commit.armed first shows
  // an arming in the cycle after the arming cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
      word_bypass_q <= 1'b0;
      generation_match_q <= 1'b0;
      adapt_q <= 1'b0;
      bypass_q <= 1'b0;
      restart_q <= 1'b0;
      busy_q <= 1'b0;
      armed_q <= 1'b0;
      block_log2_q <= LOG2_W'(BLOCK_LOG2_RESET);
    end else begin
      word_valid_q <= word.valid;
      word_bypass_q <= word.bypass;
      generation_match_q <= word.generation == commit.generation;
      adapt_q <= ctrl.adapt;
      bypass_q <= ctrl.bypass;
      restart_q <= ctrl.restart;
      busy_q <= ctrl.update_busy;
      armed_q <= commit.armed;
      block_log2_q <= ctrl.block_log2;
    end
  end

  // block start, words and cuts
  assign armed_now = armed_q || commit.armed;
  assign stop = !word_valid_q || word_bypass_q || restart_q || !adapt_q || bypass_q || armed_now;
  assign primer = !running_q && !stop && generation_match_q && !busy_q && !cut_q
      && !(draining && !released_q);
  assign accumulate = running_q && !stop;
  assign cut = running_q && stop;
  assign dropped = cut && first_q;
  assign last = accumulate && count_q == last_index_q;
  assign take = primer || accumulate;

  always_comb begin
    log2_clamped = block_log2_q;
    if (block_log2_q < LOG2_W'(BLOCK_LOG2_MIN)) begin
      log2_clamped = LOG2_W'(BLOCK_LOG2_MIN);
    end else if (block_log2_q > LOG2_W'(BLOCK_LOG2_MAX)) begin
      log2_clamped = LOG2_W'(BLOCK_LOG2_MAX);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      first_q <= 1'b0;
      count_q <= '0;
      last_index_q <= '0;
      log2_q <= '0;
      segment_mask_q <= '0;
      position_q <= '0;
      last_q <= '0;
      cut_q <= 1'b0;
    end else begin
      last_q <= {last_q[STATS_LATENCY-2:0], last};
      cut_q  <= cut && !dropped;
      if (primer) begin
        running_q <= 1'b1;
        first_q <= 1'b1;
        count_q <= '0;
        last_index_q <= (WORD_COUNT_W'(1) << log2_clamped) - WORD_COUNT_W'(1);
        log2_q <= log2_clamped;
        segment_mask_q <= (WORD_COUNT_W'(1) << (log2_clamped - LOG2_W'(POSITION_W)))
            - WORD_COUNT_W'(1);
        position_q <= '0;
      end else if (cut || last) begin
        running_q <= 1'b0;
      end
      if (accumulate) begin
        first_q <= 1'b0;
        count_q <= count_q + WORD_COUNT_W'(1);
        if ((count_q & segment_mask_q) == segment_mask_q) begin
          position_q <= position_q + POSITION_W'(1);
        end
      end
    end
  end

  // The next primer can restart the block state before the snapshot is taken.
  always_ff @(posedge clk) begin
    if (last) begin
      whole_log2_q <= log2_q;
    end
  end

  // The update of a whole block is in progress from the word after its last one, and the
  // unit holds the next primer off by itself until the update shows busy. A cause that abandons
  // the update frees the primer two cycles later, after the cycle of the update's result.
  assign draining = |last_q;
  assign abandon  = draining && (restart_q || !adapt_q || bypass_q || armed_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abandon_q  <= 1'b0;
      released_q <= 1'b0;
    end else begin
      abandon_q <= abandon;
      if (last) begin
        released_q <= 1'b0;
      end else if (abandon_q) begin
        released_q <= 1'b1;
      end
    end
  end

  // operand history across words
  always_comb begin
    for (int i = 0; i < HISTORY; i++) begin
      history_v[i] = prev_v_q[i];
      history[SOURCE_OUTPUT][i] = SENS_W'(prev_v_q[i]);
      history[SOURCE_D][i] = prev_d_q[i];
      history[SOURCE_E][i] = prev_e_q[i];
    end
    for (int s = 0; s < SLOTS; s++) begin
      history_v[s+HISTORY] = op_v_q[s];
      history[SOURCE_OUTPUT][s+HISTORY] = SENS_W'(op_v_q[s]);
      history[SOURCE_D][s+HISTORY] = op_d_q[s];
      history[SOURCE_E][s+HISTORY] = op_e_q[s];
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      for (int i = 0; i < HISTORY; i++) begin
        prev_v_q[i] <= op_v_q[SLOTS-HISTORY+i];
        prev_d_q[i] <= op_d_q[SLOTS-HISTORY+i];
        prev_e_q[i] <= op_e_q[SLOTS-HISTORY+i];
      end
    end
  end

  // lag operands, and the sums' operands a stage later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lag_add_q   <= '0;
      lag_first_q <= '0;
    end else begin
      lag_add_q   <= {lag_add_q[LAG_STAGES-2:0], accumulate};
      lag_first_q <= {lag_first_q[LAG_STAGES-2:0], first_q};
    end
  end

  always_ff @(posedge clk) begin
    if (accumulate) begin
      lag_v_q <= history_v;
      lag_clips_q <= clips_q;
      odd_q[0] <= count_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (lag_add_q[0]) begin
      for (int s = 0; s < SLOTS; s++) begin
        sum_v_q[s] <= lag_v_q[s+HISTORY];
      end
      sum_clips_q <= lag_clips_q;
      odd_q[1] <= odd_q[0];
    end
  end

  // lag products
  always_ff @(posedge clk) begin
    if (lag_add_q[0]) begin
      for (int l = 0; l < LAGS; l++) begin
        for (int s = 0; s < SLOTS; s++) begin
          lag_product_q[l][s] <= lag_v_q[s+HISTORY] * lag_v_q[s+HISTORY-l];
        end
      end
    end
  end

  // sensitivity operands at the slot pair of the segment
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int source = 0; source < SOURCES; source++) begin
        for (int l = 0; l < LAGS; l++) begin
          pick[h][source][l] = history[source][h*HALF+int'(position_q)+HISTORY-l];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accumulate) begin
      pick_q <= pick;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sens_add_q   <= '0;
      sens_first_q <= '0;
    end else begin
      sens_add_q   <= {sens_add_q[SENS_STAGES-2:0], accumulate};
      sens_first_q <= {sens_first_q[SENS_STAGES-2:0], first_q};
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    for (genvar k = 0; k < SENS_KINDS; k++) begin : g_kind
      always_ff @(posedge clk) begin
        if (sens_add_q[0]) begin
          sens_product_q[h][k] <= pick_q[h][SENS_SOURCE_A[k]][SENS_LAG_A[k]]
              * pick_q[h][SENS_SOURCE_B[k]][SENS_LAG_B[k]];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sens_add_q[1]) begin
      for (int k = 0; k < SENS_KINDS; k++) begin
        pair_q[k] <= PAIR_W'(sens_product_q[0][k]) + PAIR_W'(sens_product_q[1][k]);
      end
    end
  end

  // slot sums
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      parity_value[s] = odd_q[1] ? -PARITY_W'(sum_v_q[s]) : PARITY_W'(sum_v_q[s]);
    end
  end

  // accumulators
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    for (genvar l = 0; l < LAGS; l++) begin : g_lag
      ost_skew_stats_acc #(
          .IN_W (LAG_PRODUCT_W),
          .ACC_W(LAG_ACC_W),
          .PARTS(LAG_PARTS)
      ) u_lag (
          .clk  (clk),
          .rst_n(rst_n),
          .add  (lag_add_q[1]),
          .first(lag_first_q[1]),
          .value(lag_product_q[l][s]),
          .total(lag_total[l][s])
      );
    end

    ost_skew_stats_acc #(
        .IN_W (PARITY_W),
        .ACC_W(SUM_ACC_W),
        .PARTS(SUM_PARTS)
    ) u_sum (
        .clk  (clk),
        .rst_n(rst_n),
        .add  (lag_add_q[1]),
        .first(lag_first_q[1]),
        .value(PARITY_W'(sum_v_q[s])),
        .total(sum_total[s])
    );

    ost_skew_stats_acc #(
        .IN_W (PARITY_W),
        .ACC_W(SUM_ACC_W),
        .PARTS(SUM_PARTS)
    ) u_parity (
        .clk  (clk),
        .rst_n(rst_n),
        .add  (lag_add_q[1]),
        .first(lag_first_q[1]),
        .value(parity_value[s]),
        .total(parity_total[s])
    );
  end

  for (genvar k = 0; k < SENS_KINDS; k++) begin : g_sens
    ost_skew_stats_acc #(
        .IN_W (PAIR_W),
        .ACC_W(SENS_ACC_W),
        .PARTS(SENS_PARTS)
    ) u_sens (
        .clk  (clk),
        .rst_n(rst_n),
        .add  (sens_add_q[SENS_STAGES-1]),
        .first(sens_first_q[SENS_STAGES-1]),
        .value(pair_q[k]),
        .total(sens_total[k])
    );
  end

  ost_skew_stats_acc #(
      .IN_W (CLIPS_W + 1),
      .ACC_W(CLIP_COUNT_W),
      .PARTS(CLIP_PARTS)
  ) u_clip (
      .clk  (clk),
      .rst_n(rst_n),
      .add  (lag_add_q[1]),
      .first(lag_first_q[1]),
      .value({1'b0, sum_clips_q}),
      .total(clip_total)
  );

  // snapshot of a whole block, once the parts of every sum agree
  localparam bit LATE_SUM = LAG_STAGES + LAG_PARTS > CAPTURE || LAG_STAGES + SUM_PARTS > CAPTURE
      || LAG_STAGES + CLIP_PARTS > CAPTURE || SENS_STAGES + SENS_PARTS > CAPTURE;

  if (LATE_SUM) begin : g_capture_check
    $error("a sum settles after the snapshot");
  end

  assign capture = last_q[CAPTURE-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lag_q <= '0;
      sum_q <= '0;
      parity_q <= '0;
      sens_q <= '0;
      clip_count_q <= '0;
      words_q <= '0;
      words_log2_q <= '0;
    end else if (capture) begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int l = 0; l < LAGS; l++) begin
          lag_q[l][s] <= lag_total[l][s];
        end
        sum_q[s] <= sum_total[s];
        parity_q[s] <= parity_total[s];
      end
      for (int k = 0; k < SENS_KINDS; k++) begin
        sens_q[k] <= sens_total[k];
      end
      clip_count_q <= clip_total;
      words_q <= WORD_COUNT_W'(1) << whole_log2_q;
      words_log2_q <= whole_log2_q;
    end
  end

  assign block.lag = lag_q;
  assign block.sum = sum_q;
  assign block.parity_sum = parity_q;
  assign block.sens = sens_q;
  assign block.clip_count = clip_count_q;
  assign block.words = words_q;
  assign block.block_log2 = words_log2_q;

  // A cut ends its block in the cycle of the decision, the cycle after the cause on the port.
  // A block cut before its first word is dropped without a done.
  assign block.done = capture || (cut && !dropped);
  assign block.cut = cut && !dropped;
  assign block.running = running_q && !cut && !last;
  assign block.ending = last;

endmodule
