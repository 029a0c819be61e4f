interface ost_skew_word_if #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS
) ();
  import ost_skew_pkg::*;

  // the output word, with the filter terms it was corrected with
  logic valid;
  logic marker;
  logic bypass;
  logic [GEN_W-1:0] generation;
  logic [SLOTS-1:0][SAMPLE_W-1:0] sample;
  logic signed [SLOTS-1:0][FILTER_W-1:0] d_term;
  logic signed [SLOTS-1:0][FILTER_W-1:0] e_term;
  // input samples at or beyond the clip levels, or flagged overrange
  logic [SLOTS-1:0] clip;

  modport source(output valid, marker, bypass, generation, sample, d_term, e_term, clip);
  modport sink(input valid, marker, bypass, generation, sample, d_term, e_term, clip);
endinterface
