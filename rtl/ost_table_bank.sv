module ost_table_bank #(
    parameter int unsigned ADDR_W = ost_pkg::CODE_W - 1,
    parameter int unsigned DATA_W = 2 * ost_pkg::ENTRY_W
) (
    input logic clk,

    // write into both copies
    input logic write,
    input logic [ADDR_W-1:0] write_addr,
    input logic [DATA_W-1:0] write_data,

    // lane copy read
    input logic lane_enable,
    input logic [ADDR_W-1:0] lane_addr,
    output logic [DATA_W-1:0] lane_data,

    // host copy read
    input logic host_enable,
    input logic [ADDR_W-1:0] host_addr,
    output logic [DATA_W-1:0] host_data
);

  localparam int unsigned WORDS = 2 ** ADDR_W;
  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned MACRO_WIDTH = 39;
  // full-size tables map onto the macro
  localparam int unsigned RAM_W = (WORDS == MACRO_WORDS) ? MACRO_WIDTH : DATA_W;

  logic [RAM_W-1:0] ram_wdata;
  // the macro's spare bits are written 0 and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RAM_W-1:0] lane_rdata;
  logic [RAM_W-1:0] host_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lane_port_enable;
  logic [ADDR_W-1:0] lane_port_addr;
  logic host_port_enable;
  logic [ADDR_W-1:0] host_port_addr;

  assign ram_wdata = RAM_W'(write_data);

  // a write takes the port over any read
  assign lane_port_enable = write | lane_enable;
  assign lane_port_addr = write ? write_addr : lane_addr;
  assign host_port_enable = write | host_enable;
  assign host_port_addr = write ? write_addr : host_addr;

  assign lane_data = lane_rdata[DATA_W-1:0];
  assign host_data = host_rdata[DATA_W-1:0];

  ost_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(RAM_W)
  ) u_lane_copy (
      .clk   (clk),
      .enable(lane_port_enable),
      .write (write),
      .addr  (lane_port_addr),
      .wdata (ram_wdata),
      .rdata (lane_rdata)
  );

  ost_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(RAM_W)
  ) u_host_copy (
      .clk   (clk),
      .enable(host_port_enable),
      .write (write),
      .addr  (host_port_addr),
      .wdata (ram_wdata),
      .rdata (host_rdata)
  );

endmodule
