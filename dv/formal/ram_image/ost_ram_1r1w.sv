module ost_ram_1r1w #(
    parameter int unsigned WORDS = 2048,
    parameter int unsigned WIDTH = 64
) (
    input logic clk,
    input logic read,
    input logic [$clog2(WORDS)-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input logic write,
    input logic [$clog2(WORDS)-1:0] waddr,
    input logic [WIDTH-1:0] wdata,
    input logic [WIDTH-1:0] wmask
);

  // every word kept in flops, as one vector that a harness can sum
  logic [WORDS-1:0][WIDTH-1:0] content;

  // a read of the word being written returns the old data, as in the macro model
  always_ff @(posedge clk) begin
    if (read) begin
      rdata <= content[raddr];
    end
    if (write) begin
      content[waddr] <= (content[waddr] & ~wmask) | (wdata & wmask);
    end
  end

endmodule
