module ost_skew_fir_slot #(
    parameter int unsigned D_W = ost_skew_pkg::FILTER_W,
    parameter int unsigned E_W = ost_skew_pkg::FILTER_W
) (
    input logic clk,

    input logic [ost_skew_pkg::SAMPLE_W-1:0] sample,
    input logic signed [D_W-1:0] d_term,
    input logic signed [E_W-1:0] e_term,
    input logic signed [ost_skew_pkg::PARAM_W-1:0] gain,
    input logic signed [ost_skew_pkg::PARAM_W-1:0] delay,
    input logic signed [ost_skew_pkg::PARAM_W-1:0] bw,
    input logic bypass,

    output logic [ost_skew_pkg::SAMPLE_W-1:0] result
);

  // The slot arithmetic is cut for the proofs, and its result is free. The proofs check the set
  // at the slot's inputs, which its multiplies take in one register stage.

endmodule
