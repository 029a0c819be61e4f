module ost_ram_sp #(
    parameter int unsigned WORDS = 2048,
    parameter int unsigned WIDTH = 39
) (
    input logic clk,
    input logic enable,
    input logic write,
    input logic [$clog2(WORDS)-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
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

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        if (addr == watch_addr) begin
          watch_word <= wdata;
        end
      end else begin
        rdata <= addr == watch_addr ? watch_word : other_data;
      end
    end
  end

endmodule
