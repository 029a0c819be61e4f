module ost_build_walk #(
    parameter int unsigned WIDTH = ost_pkg::CODE_W
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic start,
    input logic start_active,
    input logic step,
    output logic active,
    output logic [WIDTH-1:0] index
);

  // every index from zero to all ones, one a step
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      active <= 1'b0;
      index  <= '0;
    end else if (start) begin
      active <= start_active;
      index  <= '0;
    end else if (step) begin
      index <= index + WIDTH'(1);
      if (index == '1) begin
        active <= 1'b0;
      end
    end
  end

endmodule
