// The proof cuts both designs at the macro pins, which carry the same names in each, so the
// histogram logic is proven for any read data. This stand-in only has to be simulated once
// through reset, where a black box cannot be.
module fakeregfile_128x64 (
    input logic rclk,
    input logic wclk,
    input logic ren_in,
    input logic [6:0] raddr_in,
    output logic [63:0] rdata_out,
    input logic wen_in,
    input logic [6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= {wdata_in[63:7] & wmask_in[63:7], raddr_in ^ waddr_in ^ {6'd0, wen_in}};
    end
  end

endmodule
