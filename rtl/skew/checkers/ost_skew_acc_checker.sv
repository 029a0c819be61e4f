module ost_skew_acc_checker #(
    parameter int unsigned IN_W  = 24,
    parameter int unsigned ACC_W = 48,
    parameter int unsigned PARTS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic add,
    input logic first,
    input logic signed [IN_W-1:0] value,
    input logic signed [ACC_W-1:0] total
);

  localparam int unsigned REF_W = 64;
  localparam logic signed [REF_W-1:0] TOP = (REF_W'(1) <<< (ACC_W - 1)) - REF_W'(1);
  localparam logic signed [REF_W-1:0] BOTTOM = -(REF_W'(1) <<< (ACC_W - 1));

  logic signed [REF_W-1:0] sum_q;
  logic begun_q;
  logic [PARTS-1:0] add_line_q;

  // exact sum of the inputs since the first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_q <= '0;
      begun_q <= 1'b0;
      add_line_q <= '0;
    end else begin
      add_line_q <= {add_line_q[PARTS-2:0], add};
      if (add && first) begin
        sum_q <= REF_W'(value);
        begun_q <= 1'b1;
      end else if (add) begin
        sum_q <= sum_q + REF_W'(value);
      end
    end
  end

  first_add_first :
  assert property (@(posedge clk) disable iff (!rst_n) add |-> first || begun_q);

  sum_fits :
  assert property (@(posedge clk) disable iff (!rst_n) begun_q |-> sum_q <= TOP && sum_q >= BOTTOM);

  sum_settles :
  assert property (@(posedge clk) disable iff (!rst_n)
      begun_q && add_line_q == '0 |-> total == ACC_W'(sum_q));

endmodule

bind ost_skew_stats_acc ost_skew_acc_checker #(
    .IN_W (IN_W),
    .ACC_W(ACC_W),
    .PARTS(PARTS)
) u_acc_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .add  (add),
    .first(first),
    .value(value),
    .total(total)
);
