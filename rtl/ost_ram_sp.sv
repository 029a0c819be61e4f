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

  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned MACRO_WIDTH = 39;

  if (WORDS == MACRO_WORDS && WIDTH <= MACRO_WIDTH) begin : g_macro
    logic [MACRO_WIDTH-1:0] macro_wdata;
    // the macro's bits above WIDTH are written 0 and never used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MACRO_WIDTH-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_wdata = MACRO_WIDTH'(wdata);
    assign rdata = macro_rdata[WIDTH-1:0];

    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write),
        .addr_in(addr),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[WORDS];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
