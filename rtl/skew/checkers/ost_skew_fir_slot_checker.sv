module ost_skew_fir_slot_checker #(
    parameter int unsigned D_W = ost_skew_pkg::FILTER_W,
    parameter int unsigned E_W = ost_skew_pkg::FILTER_W,
    parameter int unsigned WIDE_W = 20
) (
    input logic clk,

    input logic signed [ost_skew_pkg::SAMPLE_W-1:0] x,
    input logic signed [D_W-1:0] d_term,
    input logic signed [E_W-1:0] e_term,
    input logic signed [ost_skew_pkg::PARAM_W-1:0] gain,
    input logic signed [ost_skew_pkg::PARAM_W-1:0] delay,
    input logic signed [ost_skew_pkg::PARAM_W-1:0] bw,
    input logic signed [ost_skew_pkg::PARAM_W+ost_skew_pkg::SAMPLE_W-1:0] gx,
    input logic signed [ost_skew_pkg::PARAM_W+D_W-1:0] dd,
    input logic signed [ost_skew_pkg::PARAM_W+E_W-1:0] be,

    input logic bypass,
    input logic signed [ost_skew_pkg::SAMPLE_W-1:0] x_saturate,
    input logic signed [WIDE_W-1:0] wide,
    input logic [ost_skew_pkg::SAMPLE_W-1:0] result
);

  import ost_skew_pkg::*;

  localparam int SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam int SAMPLE_MIN = -(1 << (SAMPLE_W - 1));

  logic signed [PARAM_W+SAMPLE_W-1:0] gx_full;
  logic signed [PARAM_W+D_W-1:0] dd_full;
  logic signed [PARAM_W+E_W-1:0] be_full;
  logic signed [SAMPLE_W-1:0] result_centred;

  // the slot has no reset, so its history counts from the first clocks
  int unsigned clocks;
  logic settled;
  logic signed [1:0][PARAM_W+SAMPLE_W-1:0] gx_past;
  logic signed [1:0][PARAM_W+D_W-1:0] dd_past;
  logic signed [1:0][PARAM_W+E_W-1:0] be_past;
  logic bypass_past;
  logic signed [WIDE_W-1:0] wide_past;
  logic signed [SAMPLE_W-1:0] x_past;

  assign gx_full = gain * x;
  assign dd_full = delay * d_term;
  assign be_full = bw * e_term;
  assign result_centred = result ^ MID_SCALE;

  // a plain always, because the count starts from an initial value
  initial clocks = 0;

  always @(posedge clk) begin
    if (clocks < 3) begin
      clocks <= clocks + 1;
    end
  end

  always_ff @(posedge clk) begin
    gx_past <= {gx_past[0], gx_full};
    dd_past <= {dd_past[0], dd_full};
    be_past <= {be_past[0], be_full};
    bypass_past <= bypass;
    wide_past <= wide;
    x_past <= x_saturate;
  end

  assign settled = clocks >= 3;

  // the split multiplies give the whole products two cycles on
  a_gain_product :
  assert property (@(posedge clk) settled |-> gx == gx_past[1]);
  a_delay_product :
  assert property (@(posedge clk) settled |-> dd == dd_past[1]);
  a_bw_product :
  assert property (@(posedge clk) settled |-> be == be_past[1]);

  // saturation
  a_in_range :
  assert property (@(posedge clk) settled && !bypass_past && int'(wide_past) <= SAMPLE_MAX &&
      int'(wide_past) >= SAMPLE_MIN |-> int'(result_centred) == int'(wide_past));
  a_saturate_high :
  assert property (@(posedge clk)
      settled && !bypass_past && int'(wide_past) > SAMPLE_MAX |-> result == '1);
  a_saturate_low :
  assert property (@(posedge clk)
      settled && !bypass_past && int'(wide_past) < SAMPLE_MIN |-> result == '0);
  a_bypass :
  assert property (@(posedge clk) settled && bypass_past |-> result_centred == x_past);

  c_saturate_high :
  cover property (@(posedge clk) settled && !bypass_past && int'(wide_past) > SAMPLE_MAX);
  c_saturate_low :
  cover property (@(posedge clk) settled && !bypass_past && int'(wide_past) < SAMPLE_MIN);

endmodule

bind ost_skew_fir_slot ost_skew_fir_slot_checker #(
    .D_W   (D_W),
    .E_W   (E_W),
    .WIDE_W(WIDE_W)
) u_slot_checker (
    .clk       (clk),
    .x         (x),
    .d_term    (d_term),
    .e_term    (e_term),
    .gain      (gain),
    .delay     (delay),
    .bw        (bw),
    .gx        (gx),
    .dd        (dd),
    .be        (be),
    .bypass    (bypass),
    .x_saturate(x_saturate),
    .wide      (wide),
    .result    (result)
);
