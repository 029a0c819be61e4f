// flat wrapper so that lint sees the interfaces driven
module ost_skew_stats_lint
  import ost_skew_pkg::GEN_W, ost_skew_pkg::SAMPLE_W, ost_skew_pkg::FILTER_W;
  import ost_skew_pkg::LAGS, ost_skew_pkg::LAG_ACC_W, ost_skew_pkg::SUM_ACC_W;
  import ost_skew_pkg::SENS_KINDS, ost_skew_pkg::SENS_ACC_W, ost_skew_pkg::CLIP_COUNT_W;
  import ost_skew_pkg::WORD_COUNT_W, ost_skew_pkg::BLOCK_LOG2_MAX;
#(
    parameter int unsigned WORD_SLOTS = ost_skew_pkg::SLOTS
) (
    input logic clk,
    input logic rst_n,
    input logic word_valid,
    input logic word_marker,
    input logic word_bypass,
    input logic [GEN_W-1:0] word_generation,
    input logic [WORD_SLOTS-1:0][SAMPLE_W-1:0] word_sample,
    input logic signed [WORD_SLOTS-1:0][FILTER_W-1:0] word_d_term,
    input logic signed [WORD_SLOTS-1:0][FILTER_W-1:0] word_e_term,
    input logic [WORD_SLOTS-1:0] word_clip,
    input logic armed,
    input logic [GEN_W-1:0] generation,
    input logic adapt,
    input logic bypass,
    input logic restart,
    input logic [$clog2(BLOCK_LOG2_MAX+1)-1:0] block_log2,
    input logic update_busy,
    output logic done,
    output logic cut,
    output logic running,
    output logic signed [LAGS-1:0][WORD_SLOTS-1:0][LAG_ACC_W-1:0] lag,
    output logic signed [WORD_SLOTS-1:0][SUM_ACC_W-1:0] sum,
    output logic signed [WORD_SLOTS-1:0][SUM_ACC_W-1:0] parity_sum,
    output logic signed [SENS_KINDS-1:0][SENS_ACC_W-1:0] sens,
    output logic [CLIP_COUNT_W-1:0] clip_count,
    output logic [WORD_COUNT_W-1:0] words,
    output logic [$clog2(BLOCK_LOG2_MAX+1)-1:0] words_log2
);

  ost_skew_word_if #(.SLOTS(WORD_SLOTS)) word ();
  ost_skew_commit_if #(.SLOTS(WORD_SLOTS)) commit ();
  ost_skew_ctrl_if ctrl ();
  ost_skew_block_if #(.SLOTS(WORD_SLOTS)) block ();

  assign word.valid = word_valid;
  assign word.marker = word_marker;
  assign word.bypass = word_bypass;
  assign word.generation = word_generation;
  assign word.sample = word_sample;
  assign word.d_term = word_d_term;
  assign word.e_term = word_e_term;
  assign word.clip = word_clip;
  assign commit.armed = armed;
  assign commit.generation = generation;
  assign ctrl.adapt = adapt;
  assign ctrl.bypass = bypass;
  assign ctrl.restart = restart;
  assign ctrl.block_log2 = block_log2;
  assign ctrl.update_busy = update_busy;

  ost_skew_stats #(
      .SLOTS(WORD_SLOTS)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .word(word.sink),
      .commit(commit.stats),
      .ctrl(ctrl.stats),
      .block(block.stats)
  );

  assign done = block.done;
  assign cut = block.cut;
  assign running = block.running;
  assign lag = block.lag;
  assign sum = block.sum;
  assign parity_sum = block.parity_sum;
  assign sens = block.sens;
  assign clip_count = block.clip_count;
  assign words = block.words;
  assign words_log2 = block.block_log2;

endmodule
