interface ost_skew_block_if #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS
) ();
  import ost_skew_pkg::*;

  // end of a block, whole or cut, with the statistics of the last whole block; ending is high in
  // the cycle after the last word of a whole block was on the output
  logic ending;
  logic done;
  logic cut;
  logic running;
  logic signed [LAGS-1:0][SLOTS-1:0][LAG_ACC_W-1:0] lag;
  logic signed [SLOTS-1:0][SUM_ACC_W-1:0] sum;
  logic signed [SLOTS-1:0][SUM_ACC_W-1:0] parity_sum;
  logic signed [SENS_KINDS-1:0][SENS_ACC_W-1:0] sens;
  logic [CLIP_COUNT_W-1:0] clip_count;
  logic [WORD_COUNT_W-1:0] words;
  logic [$clog2(BLOCK_LOG2_MAX+1)-1:0] block_log2;

  modport stats(
      output ending, done, cut, running, lag, sum, parity_sum, sens, clip_count, words, block_log2
  );
  modport update(
      input ending, done, cut, running, lag, sum, parity_sum, sens, clip_count, words, block_log2
  );
  modport monitor(
      input ending, done, cut, running, lag, sum, parity_sum, sens, clip_count, words, block_log2
  );
endinterface
