module ost_skew_fir_filter #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS,
    parameter int unsigned HALF_TAPS = ost_skew_pkg::HALF_TAPS,
    parameter int unsigned D_SUM_W = 32,
    parameter int unsigned E_SUM_W = 28,
    parameter int unsigned D_W = 19,
    parameter int unsigned E_W = 15
) (
    input logic clk,

    input logic [SLOTS-1:0][ost_skew_pkg::SAMPLE_W-1:0] previous_word,
    input logic [SLOTS-1:0][ost_skew_pkg::SAMPLE_W-1:0] current_word,
    input logic [SLOTS-1:0][ost_skew_pkg::SAMPLE_W-1:0] next_word,
    input logic previous_valid,
    input logic next_valid,
    input logic bypass,

    output logic [SLOTS-1:0][D_W-1:0] d_term,
    output logic [SLOTS-1:0][E_W-1:0] e_term
);

  // The constant filters are cut for the proofs. Their terms are left undriven, so that the proof
  // may choose any value in every cycle.

endmodule
