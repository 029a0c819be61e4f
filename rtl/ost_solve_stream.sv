module ost_solve_stream
  import ost_pkg::COUNT_W, ost_pkg::count_add;
#(
    parameter int unsigned CODE_W = ost_pkg::CODE_W,
    parameter int unsigned BIN_W = ost_pkg::BIN_W,
    // pop the word of the last code also when that code is even
    parameter bit POP_LAST = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic start,
    input logic finish,
    input logic [CODE_W-1:0] last_code,
    input logic credit,

    // histogram words, two bins each
    input logic [1:0][BIN_W-1:0] word,
    input logic word_valid,
    output logic word_pop,

    // one bin a cycle in code order, with the sums of the bins before and through it
    output logic active,
    output logic issue,
    output logic [CODE_W-1:0] code,
    output logic bin_valid,
    output logic [CODE_W-1:0] bin_code,
    output logic [BIN_W-1:0] bin,
    output logic [COUNT_W-1:0] sum,
    output logic [COUNT_W-1:0] sum_next
);

  logic last;

  assign last = code == last_code;
  assign issue = active && word_valid && credit;
  assign word_pop = issue && (code[0] || (POP_LAST && last));

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      active <= 1'b0;
      code <= '0;
      bin_valid <= 1'b0;
    end else if (start) begin
      active <= 1'b1;
      code <= '0;
      bin_valid <= 1'b0;
    end else begin
      bin_valid <= issue;
      if (issue) begin
        code <= code + CODE_W'(1);
        if (last) begin
          active <= 1'b0;
        end
      end
      if (finish) begin
        active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      bin <= word[code[0]];
      bin_code <= code;
    end
  end

  assign sum_next = count_add(sum, COUNT_W'(bin));

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      sum <= '0;
    end else if (bin_valid) begin
      sum <= sum_next;
    end
  end

endmodule
