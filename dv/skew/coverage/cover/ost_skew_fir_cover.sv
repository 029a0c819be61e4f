module ost_skew_fir_cover (
    input logic clk,
    input logic rst_n,
    input logic s_axis_tvalid
);

  localparam int unsigned GAP_W = 8;

  // idle cycles since the last word, saturating; none before the first word after reset
  logic [GAP_W-1:0] gap;
  logic seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap  <= '0;
      seen <= 1'b0;
    end else if (s_axis_tvalid) begin
      gap  <= '0;
      seen <= 1'b1;
    end else if (gap != '1) begin
      gap <= gap + 1'b1;
    end
  end

  gap_one_word: cover property (@(posedge clk) rst_n && seen && s_axis_tvalid && gap == 1);
  gap_many_words: cover property (@(posedge clk) rst_n && seen && s_axis_tvalid && gap > 1);

endmodule

bind ost_skew_fir ost_skew_fir_cover u_fir_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid)
);
