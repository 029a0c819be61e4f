interface ost_table_host_if #(
    parameter int unsigned TABLES = ost_pkg::LANES + 1,
    parameter int unsigned ADDR_W = ost_pkg::CODE_W - 1,
    parameter int unsigned DATA_W = 2 * ost_pkg::ENTRY_W
) ();
  localparam int unsigned TABLE_W = $clog2(TABLES);

  logic request;
  logic write;
  logic [TABLE_W-1:0] table_index;
  logic [ADDR_W-1:0] addr;
  logic [DATA_W-1:0] wdata;
  // one-cycle completion; error refuses a write and changes nothing
  logic done;
  logic error;
  logic [DATA_W-1:0] rdata;

  modport regs(output request, write, table_index, addr, wdata, input done, error, rdata);
  modport tables(input request, write, table_index, addr, wdata, output done, error, rdata);
endinterface
