module ost_divider #(
    parameter int unsigned DIVISOR_W = 32,
    parameter int unsigned FRACTION_W = ost_pkg::FRACTION_W,
    parameter int unsigned TAG_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic in_valid,
    input logic [DIVISOR_W:0] dividend,
    input logic [DIVISOR_W-1:0] divisor,
    input logic [TAG_W-1:0] in_tag,
    output logic out_valid,
    output logic [FRACTION_W-1:0] fraction,
    output logic [TAG_W-1:0] out_tag
);

  // one restoring stage per quotient bit; the dividend must be below twice the divisor
  localparam int unsigned STAGES = FRACTION_W;
  localparam int unsigned LOW_W = DIVISOR_W / 2;
  localparam int unsigned HIGH_W = DIVISOR_W + 2 - LOW_W;

  logic [STAGES:0] stage_valid;
  logic [DIVISOR_W:0] stage_dividend;
  logic [DIVISOR_W-1:0] stage_remainder[STAGES+1];
  logic [DIVISOR_W-1:0] stage_divisor[STAGES+1];
  logic [FRACTION_W-1:0] stage_quotient[STAGES+1];
  logic [TAG_W-1:0] stage_tag[STAGES+1];

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      stage_valid <= '0;
      out_valid   <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:0], in_valid};
      out_valid   <= stage_valid[STAGES];
    end
  end

  // operand register
  always_ff @(posedge clk) begin
    stage_dividend <= dividend;
    stage_divisor[0] <= divisor;
    stage_quotient[0] <= '0;
    stage_tag[0] <= in_tag;
  end

  assign stage_remainder[0] = '0;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic [DIVISOR_W:0] partial;
    logic [DIVISOR_W+1:0] difference;
    logic [LOW_W:0] low_difference;
    logic [HIGH_W-1:0] high_no_borrow;
    logic [HIGH_W-1:0] high_borrow;
    logic quotient_bit;

    // the first stage takes the whole dividend and yields the top bit of the fraction
    if (stage == 0) begin : g_first
      assign partial = stage_dividend;
    end else begin : g_next
      assign partial = {stage_remainder[stage], 1'b0};
    end

    // carry select on the upper half to keep the subtract within one cycle
    assign low_difference = {1'b0, partial[LOW_W-1:0]} - {1'b0, stage_divisor[stage][LOW_W-1:0]};
    assign high_no_borrow = HIGH_W'(partial[DIVISOR_W:LOW_W])
        - HIGH_W'(stage_divisor[stage][DIVISOR_W-1:LOW_W]);
    assign high_borrow = HIGH_W'(partial[DIVISOR_W:LOW_W])
        + ~HIGH_W'(stage_divisor[stage][DIVISOR_W-1:LOW_W]);
    assign difference = {
      low_difference[LOW_W] ? high_borrow : high_no_borrow, low_difference[LOW_W-1:0]
    };
    assign quotient_bit = !difference[DIVISOR_W+1];

    always_ff @(posedge clk) begin
      stage_remainder[stage+1] <= quotient_bit ? difference[DIVISOR_W-1:0] : partial[DIVISOR_W-1:0];
      stage_divisor[stage+1] <= stage_divisor[stage];
      stage_quotient[stage+1] <= {stage_quotient[stage][FRACTION_W-2:0], quotient_bit};
      stage_tag[stage+1] <= stage_tag[stage];
    end
  end

  always_ff @(posedge clk) begin
    fraction <= stage_quotient[STAGES];
    out_tag  <= stage_tag[STAGES];
  end

endmodule
