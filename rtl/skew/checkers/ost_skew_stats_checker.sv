module ost_skew_stats_checker
  import ost_skew_pkg::STAT_W, ost_skew_pkg::SENS_W, ost_skew_pkg::LAGS, ost_skew_pkg::GEN_W;
  import ost_skew_pkg::LAG_ACC_W, ost_skew_pkg::SUM_ACC_W, ost_skew_pkg::SENS_KINDS;
  import ost_skew_pkg::SENS_ACC_W, ost_skew_pkg::CLIP_COUNT_W, ost_skew_pkg::WORD_COUNT_W;
  import ost_skew_pkg::BLOCK_LOG2_MIN, ost_skew_pkg::BLOCK_LOG2_MAX;
  import ost_skew_pkg::SENS_SOURCE_A, ost_skew_pkg::SENS_LAG_A;
  import ost_skew_pkg::SENS_SOURCE_B, ost_skew_pkg::SENS_LAG_B;
#(
    parameter int unsigned WORD_SLOTS = ost_skew_pkg::SLOTS,
    parameter int unsigned STATS_LATENCY = ost_skew_pkg::STATS_LATENCY
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic word_valid,
    input logic word_bypass,
    input logic [GEN_W-1:0] word_generation,
    input logic commit_armed,
    input logic [GEN_W-1:0] commit_generation,
    input logic adapt,
    input logic bypass,
    input logic restart,
    input logic update_busy,

    // decisions, one cycle after the word on the port
    input logic primer,
    input logic accumulate,
    input logic last,
    input logic [$clog2(BLOCK_LOG2_MAX+1)-1:0] log2,
    input logic signed [STAT_W-1:0] op_v[WORD_SLOTS],
    input logic signed [SENS_W-1:0] op_d[WORD_SLOTS],
    input logic signed [SENS_W-1:0] op_e[WORD_SLOTS],
    input logic [$clog2(WORD_SLOTS+1)-1:0] clips,

    // block results
    input logic done,
    input logic cut,
    input logic running,
    input logic signed [LAGS-1:0][WORD_SLOTS-1:0][LAG_ACC_W-1:0] lag,
    input logic signed [WORD_SLOTS-1:0][SUM_ACC_W-1:0] sum,
    input logic signed [WORD_SLOTS-1:0][SUM_ACC_W-1:0] parity_sum,
    input logic signed [SENS_KINDS-1:0][SENS_ACC_W-1:0] sens,
    input logic [CLIP_COUNT_W-1:0] clip_count,
    input logic [WORD_COUNT_W-1:0] words,
    input logic [$clog2(BLOCK_LOG2_MAX+1)-1:0] block_log2
);

  localparam int unsigned HALF = WORD_SLOTS / 2;
  localparam int unsigned HALF_LOG2 = $clog2(HALF);
  localparam int unsigned HISTORY = LAGS - 1;
  localparam longint STAT_MAX = 2 ** (STAT_W - 1) - 1;
  localparam longint SENS_MAX = 2 ** (SENS_W - 1) - 1;
  localparam longint MAX_WORDS = 64'(1) << BLOCK_LOG2_MAX;

  // Largest sums of the longest block. A lag product peaks at (-2^(STAT_W-1))^2, a parity sum
  // at 2^(STAT_W-1) on odd words and STAT_MAX on even ones, a sensitivity word at two products
  // of SENS_MAX squared.
  localparam longint LAG_PEAK = MAX_WORDS * (STAT_MAX + 1) * (STAT_MAX + 1);
  localparam longint PARITY_PEAK = MAX_WORDS / 2 * (2 * STAT_MAX + 1);
  localparam longint SENS_PEAK = MAX_WORDS * 2 * SENS_MAX * SENS_MAX;
  localparam longint CLIP_PEAK = MAX_WORDS * WORD_SLOTS;

  if (WORD_SLOTS < 4 || (WORD_SLOTS & (WORD_SLOTS - 1)) != 0) begin : g_slots_check
    $error("SLOTS must be a power of two of at least 4");
  end
  if (LAG_PEAK > (64'(1) << (LAG_ACC_W - 1)) - 1) begin : g_lag_width_check
    $error("lag sums can overflow");
  end
  if (PARITY_PEAK > (64'(1) << (SUM_ACC_W - 1)) - 1) begin : g_sum_width_check
    $error("slot sums can overflow");
  end
  if (SENS_PEAK > (64'(1) << (SENS_ACC_W - 1)) - 1) begin : g_sens_width_check
    $error("sensitivity sums can overflow");
  end
  if (CLIP_PEAK > (64'(1) << CLIP_COUNT_W) - 1) begin : g_clip_width_check
    $error("clip count can overflow");
  end
  if (MAX_WORDS > (64'(1) << WORD_COUNT_W) - 1) begin : g_words_width_check
    $error("word count can overflow");
  end

  // sums of the block in progress, wide enough to show any wrap of the unit's own
  longint expected_lag[LAGS][WORD_SLOTS];
  longint expected_sum[WORD_SLOTS];
  longint expected_parity[WORD_SLOTS];
  longint expected_sens[SENS_KINDS];
  longint expected_clips;
  longint expected_words;
  longint final_lag[LAGS][WORD_SLOTS];
  longint final_sum[WORD_SLOTS];
  longint final_parity[WORD_SLOTS];
  longint final_sens[SENS_KINDS];
  longint final_clips;
  longint final_words;
  int final_log2;
  longint previous[3][WORD_SLOTS];
  longint current[3][WORD_SLOTS+HISTORY];
  longint sens_step[SENS_KINDS];
  int slot_offset;
  logic open;
  logic in_block;
  logic port_cause;
  logic abandon_cause;
  logic last_d;
  logic cut_d;
  logic primer_due;
  longint now;
  longint free_at;
  longint last_at;

  // the port one cycle back, as the decisions see it
  logic word_valid_d;
  logic word_bypass_d;
  logic restart_d;
  logic adapt_d;
  logic bypass_d;
  logic armed_d;
  logic busy_d;
  logic generation_match_d;

  always_ff @(posedge clk) begin
    word_valid_d <= word_valid;
    word_bypass_d <= word_bypass;
    restart_d <= restart;
    adapt_d <= adapt;
    bypass_d <= bypass;
    armed_d <= commit_armed;
    busy_d <= update_busy;
    generation_match_d <= word_generation == commit_generation;
  end

  assign abandon_cause = restart_d || !adapt_d || bypass_d || armed_d || commit_armed;
  assign port_cause = !word_valid_d || word_bypass_d || abandon_cause;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      in_block <= 1'b0;
      last_d <= 1'b0;
      cut_d <= 1'b0;
    end else begin
      in_block <= primer || (accumulate && !last);
      last_d <= last;
      cut_d <= done && cut;
      if (primer) begin
        open <= 1'b1;
      end else if (last || (in_block && port_cause)) begin
        open <= 1'b0;
      end
    end
  end

  // The update of a whole block holds the next primer through the STATS_LATENCY cycles after
  // the last word, or until the cycle after the result of an abandoning cause.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= 0;
      free_at <= 0;
      last_at <= -longint'(STATS_LATENCY);
    end else begin
      now <= now + 1;
      if (last) begin
        last_at <= now;
        free_at <= now + longint'(STATS_LATENCY) + 1;
      end else if (now < free_at && abandon_cause && now + 2 < free_at) begin
        free_at <= now + 2;
      end
    end
  end

  assign primer_due = !open && !cut_d && now >= free_at && word_valid_d && !word_bypass_d
      && generation_match_d && !abandon_cause && !busy_d;

  // operands of the word being decided, reaching back into the word taken before it
  always_ff @(posedge clk) begin
    if (primer || accumulate) begin
      for (int s = 0; s < WORD_SLOTS; s++) begin
        previous[0][s] <= longint'(op_v[s]);
        previous[1][s] <= longint'(op_d[s]);
        previous[2][s] <= longint'(op_e[s]);
      end
    end
  end

  assign slot_offset = int'(expected_words >> (int'(log2) - HALF_LOG2));

  always_comb begin
    for (int source = 0; source < 3; source++) begin
      for (int i = 0; i < HISTORY; i++) begin
        current[source][i] = previous[source][WORD_SLOTS-HISTORY+i];
      end
    end
    for (int s = 0; s < WORD_SLOTS; s++) begin
      current[0][s+HISTORY] = longint'(op_v[s]);
      current[1][s+HISTORY] = longint'(op_d[s]);
      current[2][s+HISTORY] = longint'(op_e[s]);
    end
  end

  // sensitivity products of the word, at its two rotating slots
  always_comb begin
    for (int k = 0; k < SENS_KINDS; k++) begin
      sens_step[k] = 0;
      for (int h = 0; h < 2; h++) begin
        sens_step[k] += current[SENS_SOURCE_A[k]][h*HALF+slot_offset+HISTORY-SENS_LAG_A[k]]
            * current[SENS_SOURCE_B[k]][h*HALF+slot_offset+HISTORY-SENS_LAG_B[k]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (primer) begin
      expected_lag <= '{default: '0};
      expected_sum <= '{default: '0};
      expected_parity <= '{default: '0};
      expected_sens <= '{default: '0};
      expected_clips <= 0;
      expected_words <= 0;
    end else if (accumulate) begin
      for (int s = 0; s < WORD_SLOTS; s++) begin
        for (int l = 0; l < LAGS; l++) begin
          expected_lag[l][s] <= expected_lag[l][s]
              + current[0][s+HISTORY] * current[0][s+HISTORY-l];
        end
        expected_sum[s] <= expected_sum[s] + current[0][s+HISTORY];
        expected_parity[s] <= expected_parity[s]
            + (expected_words[0] ? -current[0][s+HISTORY] : current[0][s+HISTORY]);
      end
      for (int k = 0; k < SENS_KINDS; k++) begin
        expected_sens[k] <= expected_sens[k] + sens_step[k];
      end
      expected_clips <= expected_clips + longint'(clips);
      expected_words <= expected_words + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (last_d) begin
      final_lag <= expected_lag;
      final_sum <= expected_sum;
      final_parity <= expected_parity;
      final_sens <= expected_sens;
      final_clips <= expected_clips;
      final_words <= expected_words;
      final_log2 <= int'(log2);
    end
  end

  // operands within their limits
  for (genvar s = 0; s < WORD_SLOTS; s++) begin : g_operand
    a_d_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      accumulate |-> longint'(op_d[s]) >= -SENS_MAX && longint'(op_d[s]) <= SENS_MAX);
    a_e_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      accumulate |-> longint'(op_e[s]) >= -SENS_MAX && longint'(op_e[s]) <= SENS_MAX);
  end

  // one done for every block that took a word, and none without one
  a_primer_between_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) primer |-> !open);
  a_running_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> open && !cut);

  // block start, exactly when every condition holds
  a_primer_exact :
  assert property (@(posedge clk) disable iff (!rst_n) primer == primer_due);

  // A block in progress is cut in the cycle after a cause on the port, and only then, unless no
  // word was taken yet. An arming shows on commit_armed a cycle late, so it is seen in the cycle
  // of the cut.
  a_cut_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_block && port_cause && expected_words != 0 |-> done && cut);
  a_drop_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_block && port_cause && expected_words == 0 |-> !done);
  a_cut_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    done && cut |-> in_block && port_cause && expected_words != 0);
  a_word_taken :
  assert property (@(posedge clk) disable iff (!rst_n) in_block && !port_cause |-> accumulate);
  a_word_clean :
  assert property (@(posedge clk) disable iff (!rst_n) accumulate |-> in_block && !port_cause);

  // whole blocks
  a_whole_latency :
  assert property (@(posedge clk) disable iff (!rst_n) last |-> ##(STATS_LATENCY-1) done && !cut);
  a_whole_from_last :
  assert property (@(posedge clk) disable iff (!rst_n) done && !cut |-> $past(
      last, STATS_LATENCY - 1
  ));
  a_word_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      done && !cut
  ) |-> longint'(words) == final_words && longint'(words) == (64'(1) << block_log2) &&
      int'(block_log2) == final_log2);
  a_block_log2_range :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      done && !cut
  ) |-> int'(block_log2) >= BLOCK_LOG2_MIN && int'(block_log2) <= BLOCK_LOG2_MAX);

  // no sum wrapped: the snapshot, taken at the end of the done cycle, equals the wide sums
  a_no_overflow_clip :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      done && !cut
  ) |-> longint'(clip_count) == final_clips);
  for (genvar s = 0; s < WORD_SLOTS; s++) begin : g_slot
    for (genvar l = 0; l < LAGS; l++) begin : g_lag
      a_no_overflow_lag :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          done && !cut
      ) |-> longint'($signed(
          lag[l][s]
      )) == final_lag[l][s]);
    end
    a_no_overflow_sum :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        done && !cut
    ) |-> longint'($signed(
        sum[s]
    )) == final_sum[s]);
    a_no_overflow_parity :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        done && !cut
    ) |-> longint'($signed(
        parity_sum[s]
    )) == final_parity[s]);
  end
  for (genvar k = 0; k < SENS_KINDS; k++) begin : g_sens
    a_no_overflow_sens :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        done && !cut
    ) |-> longint'($signed(
        sens[k]
    )) == final_sens[k]);
  end

  // the snapshot moves only with a whole block's done
  a_snapshot_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      done && !cut
  ) |-> $stable(
      lag
  ) && $stable(
      sum
  ) && $stable(
      parity_sum
  ) && $stable(
      sens
  ) && $stable(
      clip_count
  ) && $stable(
      words
  ) && $stable(
      block_log2
  ));

  c_whole :
  cover property (@(posedge clk) disable iff (!rst_n) done && !cut);
  c_cut_by_arming :
  cover property (@(posedge clk) disable iff (!rst_n) done && cut && commit_armed && !armed_d);
  c_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) in_block && port_cause && expected_words == 0);
  c_primer_in_update_window :
  cover property (@(posedge clk) disable iff (!rst_n)
    primer && now <= last_at + longint'(STATS_LATENCY));
  c_cut_at_last_word :
  cover property (@(posedge clk) disable iff (!rst_n)
    done && cut && longint'(expected_words) == (64'(1) << log2) - 1);

endmodule

bind ost_skew_stats ost_skew_stats_checker #(
    .WORD_SLOTS(SLOTS),
    .STATS_LATENCY(STATS_LATENCY)
) u_stats_checker (
    .clk(clk),
    .rst_n(rst_n),
    .word_valid(word.valid),
    .word_bypass(word.bypass),
    .word_generation(word.generation),
    .commit_armed(commit.armed),
    .commit_generation(commit.generation),
    .adapt(ctrl.adapt),
    .bypass(ctrl.bypass),
    .restart(ctrl.restart),
    .update_busy(ctrl.update_busy),
    .primer(primer),
    .accumulate(accumulate),
    .last(last),
    .log2(log2_q),
    .op_v(op_v_q),
    .op_d(op_d_q),
    .op_e(op_e_q),
    .clips(clips_q),
    .done(block.done),
    .cut(block.cut),
    .running(block.running),
    .lag(block.lag),
    .sum(block.sum),
    .parity_sum(block.parity_sum),
    .sens(block.sens),
    .clip_count(block.clip_count),
    .words(block.words),
    .block_log2(block.block_log2)
);
