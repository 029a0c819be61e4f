module ost_skew_stats_formal
  import ost_skew_pkg::*;
#(
    parameter int unsigned SLOTS = 4
) (
    input logic clk,
    input logic rst_n,

    // output words, with their terms
    input logic word_valid,
    input logic word_bypass,
    input logic [GEN_W-1:0] word_generation,
    input logic [SLOTS-1:0][SAMPLE_W-1:0] word_sample,
    input logic [SLOTS-1:0][FILTER_W-1:0] word_d_term,
    input logic [SLOTS-1:0][FILTER_W-1:0] word_e_term,
    input logic [SLOTS-1:0] word_clip,

    // commit state and settings
    input logic armed,
    input logic [GEN_W-1:0] generation,
    input logic adapt,
    input logic bypass,
    input logic restart,
    input logic update_busy,
    input logic [$clog2(BLOCK_LOG2_MAX+1)-1:0] block_log2
);

  localparam int unsigned LOG2_W = $clog2(BLOCK_LOG2_MAX + 1);
  localparam int unsigned HALF = SLOTS / 2;

  ost_skew_word_if #(.SLOTS(SLOTS)) word_link ();
  ost_skew_commit_if #(.SLOTS(SLOTS)) commit_link ();
  ost_skew_ctrl_if ctrl_link ();
  ost_skew_block_if #(.SLOTS(SLOTS)) block_link ();

  ost_skew_stats #(.SLOTS(SLOTS)) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .word(word_link.sink),
      .commit(commit_link.stats),
      .ctrl(ctrl_link.stats),
      .block(block_link.stats)
  );

  assign word_link.valid = word_valid;
  assign word_link.marker = 1'b0;
  assign word_link.bypass = word_bypass;
  assign word_link.generation = word_generation;
  assign word_link.sample = word_sample;
  assign word_link.d_term = word_d_term;
  assign word_link.e_term = word_e_term;
  assign word_link.clip = word_clip;
  assign commit_link.armed = armed;
  assign commit_link.generation = generation;
  assign ctrl_link.adapt = adapt;
  assign ctrl_link.bypass = bypass;
  assign ctrl_link.restart = restart;
  assign ctrl_link.update_busy = update_busy;
  assign ctrl_link.block_log2 = block_log2;

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // the registers take 12 to 24 only
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (block_log2 >= LOG2_W'(BLOCK_LOG2_MIN) && block_log2 <= LOG2_W'(BLOCK_LOG2_MAX));
  end

  // words added to the lag, sum and clip accumulators, and to the sensitivity accumulators, since
  // the last primer, and the block size sampled at it
  logic lag_add;
  logic lag_first;
  logic sens_add;
  logic sens_first;
  logic [WORD_COUNT_W-1:0] lag_adds_q;
  logic [WORD_COUNT_W-1:0] sens_adds_q;
  logic [LOG2_W-1:0] block_log2_q;
  logic [LOG2_W-1:0] sampled_log2_q;
  logic capture_q;
  logic [WORD_COUNT_W-1:0] whole_lag_adds_q;
  logic [WORD_COUNT_W-1:0] whole_sens_adds_q;
  logic [LOG2_W-1:0] whole_log2_q;
  logic restarted_q;
  logic [WORD_COUNT_W-1:0] captured_lag_adds;
  logic [WORD_COUNT_W-1:0] captured_sens_adds;
  logic [LOG2_W-1:0] captured_log2;

  assign lag_add = u_stats.lag_add_q[1];
  assign lag_first = u_stats.lag_first_q[1];
  assign sens_add = u_stats.sens_add_q[2];
  assign sens_first = u_stats.sens_first_q[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lag_adds_q <= '0;
      sens_adds_q <= '0;
      block_log2_q <= LOG2_W'(BLOCK_LOG2_RESET);
      sampled_log2_q <= '0;
      capture_q <= 1'b0;
      restarted_q <= 1'b0;
      whole_lag_adds_q <= '0;
      whole_sens_adds_q <= '0;
      whole_log2_q <= '0;
    end else begin
      block_log2_q <= block_log2;
      // A primer may come while the block before is still on its way to the snapshot, after an
      // abandoned update, so the counts of that block are kept aside.
      if (u_stats.last) begin
        restarted_q <= 1'b0;
      end else if (u_stats.primer) begin
        restarted_q <= 1'b1;
      end
      if (u_stats.primer) begin
        lag_adds_q <= '0;
        sens_adds_q <= '0;
        sampled_log2_q <= block_log2_q;
        if (!restarted_q) begin
          whole_lag_adds_q <= lag_adds_q;
          whole_sens_adds_q <= sens_adds_q + WORD_COUNT_W'(sens_add);
          whole_log2_q <= sampled_log2_q;
        end
      end else begin
        lag_adds_q <= lag_adds_q + WORD_COUNT_W'(lag_add);
        sens_adds_q <= sens_adds_q + WORD_COUNT_W'(sens_add);
      end
      capture_q <= block_link.done && !block_link.cut;
    end
  end

  assign captured_lag_adds = restarted_q ? whole_lag_adds_q : lag_adds_q;
  assign captured_sens_adds = restarted_q ? whole_sens_adds_q : sens_adds_q;
  assign captured_log2 = restarted_q ? whole_log2_q : sampled_log2_q;

`ifdef PROOF_WORDS
  always_comb begin
    if (rst_n) begin
      // each accumulator is restarted by the first word of a block and by no other
      if (lag_add) begin
        assert (lag_first == (lag_adds_q == '0));
      end
      if (sens_add) begin
        assert (sens_first == (sens_adds_q == '0));
      end

      // the word count of a whole block is the number of words its sums took
      if (capture_q) begin
        assert (block_link.words == captured_lag_adds);
        assert (block_link.words == captured_sens_adds);
        assert (block_link.words == WORD_COUNT_W'(1) << captured_log2);
        assert (block_link.block_log2 == captured_log2);
      end
      assert (lag_adds_q <= WORD_COUNT_W'(1) << BLOCK_LOG2_MAX);
      assert (sens_adds_q <= WORD_COUNT_W'(1) << BLOCK_LOG2_MAX);

      // induction helpers: the block count runs ahead of the sums by the words in flight
      assert (u_stats.count_q == lag_adds_q + WORD_COUNT_W'(u_stats.lag_add_q[0]) +
              WORD_COUNT_W'(u_stats.lag_add_q[1]));
      assert (u_stats.count_q == sens_adds_q + WORD_COUNT_W'(u_stats.sens_add_q[0]) +
              WORD_COUNT_W'(u_stats.sens_add_q[1]) + WORD_COUNT_W'(u_stats.sens_add_q[2]));
      assert (u_stats.log2_q == sampled_log2_q);
      assert (u_stats.last_index_q == (WORD_COUNT_W'(1) << sampled_log2_q) - WORD_COUNT_W'(1));
      assert (u_stats.count_q <= WORD_COUNT_W'(1) << sampled_log2_q);
      if (u_stats.running_q) begin
        assert (u_stats.count_q <= u_stats.last_index_q);
      end
      if (u_stats.first_q && u_stats.running_q) begin
        assert (u_stats.count_q == '0);
      end
      if (|u_stats.last_q && !restarted_q) begin
        assert (u_stats.count_q == WORD_COUNT_W'(1) << sampled_log2_q);
        assert (u_stats.whole_log2_q == sampled_log2_q);
        assert (!u_stats.running_q);
      end
      if (|u_stats.last_q && restarted_q) begin
        assert (whole_lag_adds_q == WORD_COUNT_W'(1) << whole_log2_q);
        assert (u_stats.whole_log2_q == whole_log2_q);
      end
      if (|u_stats.last_q[STATS_LATENCY-1:2] && restarted_q) begin
        assert (whole_sens_adds_q == WORD_COUNT_W'(1) << whole_log2_q);
      end
      if (sampled_log2_q != '0) begin
        assert (sampled_log2_q >= LOG2_W'(BLOCK_LOG2_MIN) &&
                sampled_log2_q <= LOG2_W'(BLOCK_LOG2_MAX));
      end
    end
  end
`endif

`ifdef PROOF_BOUNDS
  // Every operand of the products lies within the ranges of the numerics, so a lag product lies in
  // -2048 * 2047 to 2048 squared and a sensitivity pair within twice 8191 squared. The products
  // themselves are left to the multipliers, which no solver bounds quickly.
  always_comb begin
    if (rst_n && u_stats.lag_add_q[0]) begin
      for (int index = 0; index < SLOTS + LAGS - 1; index++) begin
        assert (u_stats.lag_v_q[index] >= -STAT_W'(2048) && u_stats.lag_v_q[index] <= STAT_W'(2047));
      end
    end
    if (rst_n && lag_add) begin
      // the parity sum negates the words of odd index in the block, so those lie in -2047 to 2048
      assert (u_stats.odd_q[1] == lag_adds_q[0]);
      for (int s = 0; s < SLOTS; s++) begin
        if (u_stats.odd_q[1]) begin
          assert (u_stats.parity_value[s] >= -(STAT_W + 1)'(2047) &&
                  u_stats.parity_value[s] <= (STAT_W + 1)'(2048));
        end else begin
          assert (u_stats.parity_value[s] >= -(STAT_W + 1)'(2048) &&
                  u_stats.parity_value[s] <= (STAT_W + 1)'(2047));
        end
      end
      assert (32'(u_stats.sum_clips_q) <= SLOTS);
    end
    if (rst_n && u_stats.sens_add_q[0]) begin
      for (int h = 0; h < 2; h++) begin
        for (int source = 0; source < 3; source++) begin
          for (int l = 0; l < LAGS; l++) begin
            assert (u_stats.pick_q[h][source][l] >= -SENS_W'(8191) &&
                    u_stats.pick_q[h][source][l] <= SENS_W'(8191));
          end
        end
      end
    end
  end
`endif

endmodule
