module ost_skew_stats_acc #(
    parameter int unsigned IN_W  = 24,
    parameter int unsigned ACC_W = 48,
    parameter int unsigned LOW_W = 24
) (
    input logic clk,
    input logic rst_n,
    input logic add,
    input logic first,
    input logic signed [IN_W-1:0] value,
    output logic signed [ACC_W-1:0] total
);

  localparam int unsigned HIGH_W = ACC_W - LOW_W;

  logic [LOW_W-1:0] low_q;
  logic [HIGH_W-1:0] high_q;
  logic [LOW_W:0] low_sum;
  logic carry;
  logic up_q;
  logic down_q;

  // low half
  assign low_sum = {1'b0, low_q} + {1'b0, LOW_W'(value)};
  assign carry   = !first && low_sum[LOW_W];

  always_ff @(posedge clk) begin
    if (add) begin
      low_q <= first ? LOW_W'(value) : low_sum[LOW_W-1:0];
    end
  end

  // carry into the high half: +1, -1 or nothing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_q   <= 1'b0;
      down_q <= 1'b0;
    end else begin
      up_q   <= add && carry && !value[IN_W-1];
      down_q <= add && !carry && value[IN_W-1];
    end
  end

  // The high half is cleared with the first add of the low half and takes its carry a cycle
  // later, so the control signals only select at the register and stay off the carry chain.
  always_ff @(posedge clk) begin
    if (add && first) begin
      high_q <= '0;
    end else begin
      high_q <= high_q + {{(HIGH_W - 1) {down_q}}, up_q || down_q};
    end
  end

  // the two halves agree two cycles after the last add and hold until the next one
  assign total = {high_q, low_q};

endmodule
