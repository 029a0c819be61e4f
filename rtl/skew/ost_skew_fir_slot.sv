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

  import ost_skew_pkg::*;

  localparam int unsigned X_LOW_W = SAMPLE_W / 2;
  localparam int unsigned D_LOW_W = (D_W + 1) / 2;
  localparam int unsigned E_LOW_W = (E_W + 1) / 2;

  localparam int unsigned GX_W = PARAM_W + SAMPLE_W;
  localparam int unsigned DD_W = PARAM_W + D_W;
  localparam int unsigned BE_W = PARAM_W + E_W;

  // each term brought to 2^-24 LSB
  localparam int unsigned GAIN_SHIFT = TERM_FRAC_W - GAIN_FRAC_W - SAMPLE_FRAC_W;
  localparam int unsigned DELAY_SHIFT = TERM_FRAC_W - DELAY_FRAC_W - SAMPLE_FRAC_W;
  localparam int unsigned BW_SHIFT = TERM_FRAC_W - BW_FRAC_W - SAMPLE_FRAC_W;
  localparam int unsigned ROUND_SHIFT = TERM_FRAC_W - SAMPLE_FRAC_W;
  localparam int unsigned CORRECTION_W = TERM_W - ROUND_SHIFT;
  localparam int unsigned WIDE_W = CORRECTION_W + 1;

  localparam logic signed [TERM_W-1:0] TERM_ROUND = TERM_W'(1) <<< (ROUND_SHIFT - 1);
  localparam logic signed [WIDE_W-1:0] SAMPLE_MAX = WIDE_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] SAMPLE_MIN = -WIDE_W'(1 << (SAMPLE_W - 1));

  typedef logic signed [SAMPLE_W-1:0] centred_t;

  centred_t x;
  centred_t x_product;
  centred_t x_sum;
  centred_t x_saturate;

  // multiply, low and high halves of the sample and filter operands
  logic signed [PARAM_W+X_LOW_W:0] gx_low;
  logic signed [GX_W-X_LOW_W-1:0] gx_high;
  logic signed [PARAM_W+D_LOW_W:0] dd_low;
  logic signed [DD_W-D_LOW_W-1:0] dd_high;
  logic signed [PARAM_W+E_LOW_W:0] be_low;
  logic signed [BE_W-E_LOW_W-1:0] be_high;

  logic signed [GX_W-1:0] gx;
  logic signed [DD_W-1:0] dd;
  logic signed [BE_W-1:0] be;

  logic signed [TERM_W-1:0] term;
  logic signed [CORRECTION_W-1:0] correction_next;
  logic [ROUND_SHIFT-1:0] unused_fraction;
  logic signed [CORRECTION_W-1:0] correction;
  logic signed [WIDE_W-1:0] wide;
  centred_t corrected;

  assign x = centred_t'(sample ^ MID_SCALE);

  always_ff @(posedge clk) begin
    x_product <= x;
    gx_low <= gain * $signed({1'b0, x[X_LOW_W-1:0]});
    gx_high <= gain * $signed(x[SAMPLE_W-1:X_LOW_W]);
    dd_low <= delay * $signed({1'b0, d_term[D_LOW_W-1:0]});
    dd_high <= delay * $signed(d_term[D_W-1:D_LOW_W]);
    be_low <= bw * $signed({1'b0, e_term[E_LOW_W-1:0]});
    be_high <= bw * $signed(e_term[E_W-1:E_LOW_W]);
  end

  always_ff @(posedge clk) begin
    x_sum <= x_product;
    gx <= (GX_W'(gx_high) <<< X_LOW_W) + GX_W'(gx_low);
    dd <= (DD_W'(dd_high) <<< D_LOW_W) + DD_W'(dd_low);
    be <= (BE_W'(be_high) <<< E_LOW_W) + BE_W'(be_low);
  end

  // correction sum at 2^-24 LSB, with the rounding constant
  assign term = (TERM_W'(gx) <<< GAIN_SHIFT) + (TERM_W'(dd) <<< DELAY_SHIFT) +
      (TERM_W'(be) <<< BW_SHIFT) + TERM_ROUND;
  assign {correction_next, unused_fraction} = term;

  always_ff @(posedge clk) begin
    x_saturate <= x_sum;
    correction <= correction_next;
  end

  // add the sample, saturate and leave the centred format
  assign wide = WIDE_W'(x_saturate) + WIDE_W'(correction);

  always_comb begin
    if (wide > SAMPLE_MAX) begin
      corrected = centred_t'(SAMPLE_MAX);
    end else if (wide < SAMPLE_MIN) begin
      corrected = centred_t'(SAMPLE_MIN);
    end else begin
      corrected = centred_t'(wide);
    end
  end

  always_ff @(posedge clk) begin
    if (bypass) begin
      result <= x_saturate ^ MID_SCALE;
    end else begin
      result <= corrected ^ MID_SCALE;
    end
  end

endmodule
