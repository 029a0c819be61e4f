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

  localparam int unsigned ADDR_W = $clog2(WORDS);

  // one watched word is kept, at an address that holds its free initial value; every other read
  // returns other_data, which is left undriven so that the proof may choose it in every cycle
  logic [ADDR_W-1:0] watch_addr;
  logic [WIDTH-1:0] other_data;
  logic [WIDTH-1:0] watch_word;

  always_ff @(posedge clk) begin
    watch_addr <= watch_addr;
  end

  // a read of the word being written returns the old data, as in the macro model
  always_ff @(posedge clk) begin
    if (read) begin
      rdata <= raddr == watch_addr ? watch_word : other_data;
    end
    if (write && waddr == watch_addr) begin
      watch_word <= (watch_word & ~wmask) | (wdata & wmask);
    end
  end

endmodule
