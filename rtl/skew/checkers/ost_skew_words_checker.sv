module ost_skew_words_checker
  import ost_skew_pkg::BLOCK_LOG2_MAX, ost_skew_pkg::BLOCK_LOG2_RESET, ost_skew_pkg::WORD_COUNT_W;
  import ost_skew_pkg::STAT_W, ost_skew_pkg::SENS_W, ost_skew_pkg::LAGS;
#(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS,
    parameter int unsigned CLIPS_W = 5,
    parameter int unsigned SOURCES = 3
) (
    input logic clk,
    input logic rst_n,

    input logic primer,
    input logic last,
    input logic lag_add,
    input logic lag_first,
    input logic sens_add,
    input logic sens_first,
    input logic capture,
    input logic [$clog2(BLOCK_LOG2_MAX+1)-1:0] block_log2,
    input logic [WORD_COUNT_W-1:0] words,

    input logic odd,
    input logic signed [STAT_W:0] parity_value[SLOTS],
    input logic [CLIPS_W-1:0] clips,
    input logic sens_operands_valid,
    input logic signed [SENS_W-1:0] sens_operands[2][SOURCES][LAGS]
);

  localparam int unsigned LOG2_W = $clog2(BLOCK_LOG2_MAX + 1);

  logic [WORD_COUNT_W-1:0] lag_adds_q;
  logic [WORD_COUNT_W-1:0] sens_adds_q;
  logic [WORD_COUNT_W-1:0] whole_lag_adds_q;
  logic [WORD_COUNT_W-1:0] whole_sens_adds_q;
  logic [LOG2_W-1:0] log2_q;
  logic [LOG2_W-1:0] sampled_log2_q;
  logic [LOG2_W-1:0] whole_log2_q;
  logic restarted_q;
  logic capture_q;

  // Words summed since the last primer. A primer may come before the block ahead reaches its
  // snapshot, after an abandoned update, so the counts of that block are kept aside.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lag_adds_q <= '0;
      sens_adds_q <= '0;
      whole_lag_adds_q <= '0;
      whole_sens_adds_q <= '0;
      log2_q <= LOG2_W'(BLOCK_LOG2_RESET);
      sampled_log2_q <= '0;
      whole_log2_q <= '0;
      restarted_q <= 1'b0;
      capture_q <= 1'b0;
    end else begin
      log2_q <= block_log2;
      capture_q <= capture;
      if (last) begin
        restarted_q <= 1'b0;
      end else if (primer) begin
        restarted_q <= 1'b1;
      end
      if (primer) begin
        lag_adds_q <= '0;
        sens_adds_q <= '0;
        sampled_log2_q <= log2_q;
        if (!restarted_q) begin
          whole_lag_adds_q <= lag_adds_q;
          whole_sens_adds_q <= sens_adds_q + WORD_COUNT_W'(sens_add);
          whole_log2_q <= sampled_log2_q;
        end
      end else begin
        lag_adds_q <= lag_adds_q + WORD_COUNT_W'(lag_add);
        sens_adds_q <= sens_adds_q + WORD_COUNT_W'(sens_add);
      end
    end
  end

  // each sum restarts at the first word of a block and at no other
  lag_first_word :
  assert property (@(posedge clk) disable iff (!rst_n) lag_add |-> lag_first == (lag_adds_q == '0));

  sens_first_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      sens_add |-> sens_first == (sens_adds_q == '0));

  // the word count of a whole block is the number of words its sums took
  words_summed :
  assert property (@(posedge clk) disable iff (!rst_n) capture_q |->
      words == (restarted_q ? whole_lag_adds_q : lag_adds_q) &&
      words == (restarted_q ? whole_sens_adds_q : sens_adds_q) &&
      words == WORD_COUNT_W'(1) << (restarted_q ? whole_log2_q : sampled_log2_q));

  words_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      lag_adds_q <= WORD_COUNT_W'(1) << BLOCK_LOG2_MAX &&
      sens_adds_q <= WORD_COUNT_W'(1) << BLOCK_LOG2_MAX);

  // operands within the ranges that keep the sums from overflowing
  odd_by_index :
  assert property (@(posedge clk) disable iff (!rst_n) lag_add |-> odd == lag_adds_q[0]);

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    parity_range :
    assert property (@(posedge clk) disable iff (!rst_n) lag_add |->
        parity_value[s] >= (odd ? -2047 : -2048) && parity_value[s] <= (odd ? 2048 : 2047));
  end

  clips_range :
  assert property (@(posedge clk) disable iff (!rst_n) lag_add |-> 32'(clips) <= SLOTS);

  for (genvar half = 0; half < 2; half++) begin : g_half
    for (genvar source = 0; source < SOURCES; source++) begin : g_source
      for (genvar lag = 0; lag < LAGS; lag++) begin : g_lag
        sens_operand_range :
        assert property (@(posedge clk) disable iff (!rst_n) sens_operands_valid |->
            sens_operands[half][source][lag] >= -8191 && sens_operands[half][source][lag] <= 8191);
      end
    end
  end

endmodule

bind ost_skew_stats ost_skew_words_checker #(
    .SLOTS  (SLOTS),
    .CLIPS_W(CLIPS_W),
    .SOURCES(SOURCES)
) u_words_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .primer             (primer),
    .last               (last),
    .lag_add            (lag_add_q[1]),
    .lag_first          (lag_first_q[1]),
    .sens_add           (sens_add_q[SENS_STAGES-1]),
    .sens_first         (sens_first_q[SENS_STAGES-1]),
    .capture            (block.done && !block.cut),
    .block_log2         (ctrl.block_log2),
    .words              (block.words),
    .odd                (odd_q[1]),
    .parity_value       (parity_value),
    .clips              (sum_clips_q),
    .sens_operands_valid(sens_add_q[0]),
    .sens_operands      (pick_q)
);
